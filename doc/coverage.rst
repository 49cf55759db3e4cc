Coverage
========

Coverage is collected by Verilator from every unit test and from the system
tests. Line, branch and toggle coverage are reported per RTL file and per
unit, and functional coverage per covergroup. You run it with::

   make coverage JOBS=2

The target builds each unit testbench and the system testbench with line,
toggle and user coverage, runs every unit test at seed 1 and each system test
at the first seed listed for it in ``dv/tb/tests.txt`` and at the further
seeds of ``dv/tests/cases/coverage_seeds.txt``, merges the data and prints one
row per RTL file and one per unit, then one per covergroup. The figures of the current tree
are given under "Measured run" below.

What is counted
---------------

A line point is one block of statements as Verilator counts it, and a branch
point is one arm of an ``if``, a ``case`` item or a conditional operator. The
line figure of a unit contains both. A toggle point is one bit of a signal
going from 0 to 1 or from 1 to 0. A user point is a ``cover property`` of a
bound checker under ``dv/sva/``, and it counts toward the unit of the module
that its checker is bound into.

Every instance of a module shares its points, and a point is hit when any
instance in any run hit it. The unit of each RTL file is taken from
``dv/mutants/units.tsv``. The files it does not list form the row "other",
which holds ``bbl_llc.v``, ``bbl_mesi_tu_skid.v`` and ``bbl_send_stage.v``.

Testbench code is kept out of line and toggle coverage by
``dv/coverage.vlt``. The cover properties of the checkers still count.
Verilator gives no toggle points to a signal wider than 256 bits (its
``--coverage-max-width`` default), so the widest data and mask buses of the
RTL are not in the toggle figures.

Runs and results
----------------

A run counts when its test passes or is listed in ``dv/known_failures.txt``.
A known failure that stops the testbench with ``$fatal`` writes no coverage
data, and the report lists it as not included. Any other failing run, and a
run that leaves no data, makes ``make coverage`` fail after the report is
printed. You find these files under ``build/coverage/``:

=================  ==========================================================
file               contents
=================  ==========================================================
``report.txt``     figures per RTL file and per unit
``missed.txt``     every line, branch and cover point that no run reached
``runs.txt``       the runs included and those left out, with the reason
``merged.info``    the merged data for lcov or ``verilator_coverage``
``logs/``          one log and verdict per run
=================  ==========================================================

Coverage runs have a time limit of their own, ``COVERAGE_TIMEOUT`` (3,600 s
by default), because toggle coverage slows the longest system tests past the
1,200 s of ``scripts/run_test.sh``. The cycle watchdog of the testbench is
unchanged. In the measured run below, the longest runs were
``reader_progress`` (424 s), ``quota_flood`` (220 s), ``mixed_soak`` (213 s
and 169 s) and ``class_share`` (191 s). On a machine loaded by other jobs a
run can take several times as long, and an earlier run under a load average
of 25 to 45 saw ``reader_progress`` exceed 3,420 s. The target is not part
of ``make ci``.

Exclusions
----------

Points are left out of the line figures only through
``dv/coverage_exclusions.tsv``, one range of lines a row with the reason. The
report checks the first and last line of every range against the text given
in the table and fails when they no longer match, so a range cannot drift
onto other code after an edit.

The table leaves out the two constant functions of the SECDED encoder and
of its bit flip (``group_mask`` and ``data_position``), whose statements run
only during elaboration.

Measured run
------------

The figures in this document come from one whole run of ``make -j4 coverage
COVERAGE_TIMEOUT=7200`` on four cores, on the current RTL and tests, with the
error monitor that samples a directory error in the cycle of its pulse. The
run limit was raised from 3,600 s to 7,200 s because the machine was shared
with other jobs. No run came near either limit. The run took 1,400 s from
start to report, of which the system testbench build took 413 s. The report
then failed on one bin not hit that had no reason in this document. The
reason is now given below, and the report step (``scripts/coverage.sh``) run
again on the same data passes.

93 of the 94 runs are counted. ``tag_error_one_lookup`` failed as listed in
``dv/known_failures.txt`` and wrote no data. No other run failed.

==========  ======================  ==========================
unit        line and branch         toggle
==========  ======================  ==========================
acc_cache   98.6% (721 of 731)      98.4% (38,481 of 39,118)
common      100% (82 of 82)         98.0% (25,620 of 26,130)
datapath    100% (150 of 150)       99.9% (10,615 of 10,628)
fwd_engine  100% (48 of 48)         99.3% (3,020 of 3,040)
mem_unit    100% (160 of 160)       97.3% (11,478 of 11,798)
mesi_tu     99.6% (276 of 277)      99.1% (7,704 of 7,772)
regs        100% (161 of 161)       94.0% (12,016 of 12,782)
slice       100% (509 of 509)       97.5% (27,383 of 28,092)
tsb         100% (110 of 110)       99.1% (18,902 of 19,078)
other       100% (19 of 19)         84.3% (3,446 of 4,086)
all         99.5% (2,236 of 2,247)  97.6% (158,665 of 162,524)
==========  ======================  ==========================

The table leaves out 12 line and branch points through
``dv/coverage_exclusions.tsv``. All 8 cover properties were hit (two in
common, four in mem_unit, one in slice and one in acc_cache), and 462 of the
523 covergroup bins.

Lines and branches not reached
------------------------------

These are the line and branch points that no counted run reached. The line
numbers are those of the current RTL. "Reachable" means that a legal stimulus
can produce the case and a test is missing.

=============================  ==============  ==========  ====================================================
file and line                  point           reachable   case
=============================  ==============  ==========  ====================================================
``bbl_acc_fwd.v:220``          ``if``          yes         A woken deferred forward that is deferred again,
                                                           because the words it needs are pending on a
                                                           further miss. The unit test now reaches the
                                                           ``else`` arm (woken, then neither taken nor
                                                           deferred).
``bbl_acc_line.v:348``         ``else``        no          An install that places owned words and finds no way
                                                           or no room to write its victim back, so it is
                                                           rejected. At most three ways of a set are held,
                                                           every entry that can own words holds a write-back
                                                           slot, and the request queue keeps a place for the
                                                           ReqWB of each slot, so no install is rejected. The
                                                           checkers ``unpinned_install_has_way``,
                                                           ``pinned_install_done`` and
                                                           ``writeback_finds_place`` assert the three parts.
``bbl_acc_line.v:354``         ``if``          no          The rejection of such an install, as above.
``bbl_acc_mshr.v:483``         ``if``          no          The back-off of a rejected install, which no
                                                           install now takes.
``bbl_acc_mshr.v:485``         ``if``          no          The end of that back-off, as above.
``bbl_acc_mshr.v:485``         ``else``        no          The count of that back-off, as above.
``bbl_acc_mshr.v:502``         ``else``        no          The nack count of one miss entry saturating at 255.
                                                           The retry limit is eight bits and the entry
                                                           escalates at its limit-th nacked round, and an
                                                           escalated ReqOdata or ReqWT is never nacked, so no
                                                           entry takes a 256th nack. ``test_nack_count_limit``
                                                           runs the limit of 255 to its escalation.
``bbl_acc_mshr.v:542``         ``if``          no          The entry of a rejected install, as for
                                                           ``bbl_acc_line.v:348``.
``bbl_acc_snoop.v:109``        ``else``        no          A FwdWBAck whose transaction number names no
                                                           write-back slot. The home only echoes numbers that
                                                           the cache sent, so this is a defensive check.
``bbl_acc_snoop.v:199``        ``default``     no          A forward of an unknown type. The home sends none, so
                                                           this is a defensive default.
``bbl_mesi_tu_fwd.v:642``      ``if``          no          An owner forward that the L2 answers without data
                                                           while no write-back entry, request stage entry or
                                                           L2 port holds a PutM of its line, whose words the
                                                           unit then returns poisoned. The home sends an
                                                           owner forward only for words that the unit owns,
                                                           and an L2 that gave them up with PutM left them
                                                           in one of these copies, which the unit searches.
=============================  ==============  ==========  ====================================================

``way_mask_zero`` reaches the fill under a way mask of zero
(``bbl_dir_way_choice.v:84``). The arm of ``bbl_ingress.v`` that maps an agent
class code of 3 to ACC counts as reached, but its one count per run comes from
the random state before the first reset. The register block already stores a
written code of 3 as ACC, so ingress never sees 3 and the arm is a defensive
check. ``class_code_three`` moves two agents to code 3 and checks that their
requests count as ACC. ``odata_half_fatal`` reaches
the ReqOdata to a fatal line, and the runs counted also reach the atomic and
the ReqO to a fatal line in ``bbl_protocol.v``. The unit cases of
the accelerator cache reach the full request link, the response queue under FwdInv and FwdWTfwd, the
partial ``CONFIG`` writes, the read of an unused APB offset and the second
write-back copy of a line. The new case of the translation unit reaches the
write-back answered with RspErr (``bbl_mesi_tu_mshr.v:432``).

Functional coverage
-------------------

Covergroups count the decisions of the home, the translation unit and the
accelerator cache in the system testbench. Each group sits in a small monitor
under ``dv/cov/`` that ``dv/cov/bbl_cov_bind.sv`` binds into an RTL module,
and ``dv/tb/tb.f`` lists the files through ``dv/cov/cov.f``. The monitors
read RTL signals and drive nothing.

Every monitor and every bind statement is inside ``ifdef BBL_FCOV``, and
only ``VFLAGS_COVERAGE`` sets the define. The build of ``make test`` and
``make ci`` therefore contains no covergroup and runs at its usual speed, and
only the coverage builds sample the groups. The unit testbenches of the
translation unit and the accelerator cache list their own unit's monitors and
the bind file in their ``tb.f``, and Verilator ignores a bind into a module
that the testbench does not contain. The other unit testbenches contain no
monitors.

Verilator returns 0 from ``get_coverage()`` and ignores ``binsof``, so every
cross is a plain cross of all its coverpoint bins, and the report counts the
bins in the coverage data file. A bin is one bin of a coverpoint or one
combination of a cross, and both count. A bin is hit when any instance of its
monitor hit it in any run. Combinations that the design cannot produce stay in
the crosses and are listed below with their reason.

=====================  ======================  ==========================================  ======================================
covergroup             bound into              sampled                                     bins
=====================  ======================  ==========================================  ======================================
``cg_home_lookup``     ``bbl_dir_pipe``        first pass of each legal agent request in   request type x line state x hit
                                               S3 (REQ or WAKE), not replayed
``cg_home_owner``      ``bbl_dir_pipe``        as above, on a hit of a line that is not    request type x owner situation
                                               fatal
``cg_home_mask``       ``bbl_dir_pipe``        as ``cg_home_lookup``                       request type x mask shape
``cg_home_fwd``        ``bbl_dir_pipe``        each forward job at ``fwd_job_valid``       forward type x number of targets
``cg_home_retry``      ``bbl_dir_pipe``        waits and wakes in S3, replays in S4        event x class
``cg_home_walk``       ``bbl_dir_pipe``        first pass of a walk over a way that        operation x line state x held
                                               holds a line
``cg_home_amo``        ``bbl_amo_alu``         each atomic at ``in_valid``                 operation x width x poisoned
``cg_errors``          ``bbl_slice``           each error pulse of the three arrays        array x correctable x owned words
``cg_tsb_quota``       ``bbl_slice``           each TSB allocation                         occupancy x quota reached, per class
``cg_tsb_wake``        ``bbl_tsb``             each retirement that wakes a waiter         wake kind
``cg_mesi_l2``         ``bbl_mesi_tu_mshr``    each L2 request taken                       L2 request x unit state
``cg_mesi_fwd``        ``bbl_mesi_tu_fwd``     each forward as the unit decides it         forward type x unit state
``cg_acc_op``          ``bbl_acc_lookup``      each datapath operation in P1               operation x word state
``cg_acc_wcb``         ``bbl_acc_wcb``         each store into the buffer                  occupancy x coalesce or allocate
``cg_acc_escalation``  ``bbl_acc_mshr``        each escalated re-send                      read as ReqOdata, write as ReqWT
``cg_acc_predict``     ``bbl_acc_cache``       answers to a predicted forward and the      read or write x applied, nacked,
                                               re-send of its refused words, at the ports  re-sent through the home
=====================  ======================  ==========================================  ======================================

Bin definitions
~~~~~~~~~~~~~~~

The request types are the eight agent requests, ReqV to ReqWTfwd. Illegal
requests, scrubs, walks and atomic write passes are not sampled as requests.

=========================  ===============================================================
coverpoint                 bins
=========================  ===============================================================
line state                 ``valid``, ``shared``, ``owned`` from the directory entry read
                           in S3. On a miss the entry is that of the victim way, and
                           ``none`` means the victim way is free or no way was found
                           (a set waiter).
owner situation            ``none`` (no owned word), ``requester`` (only the requester
                           owns words), ``cpu`` (another owner is of class CPU),
                           ``one_other`` and ``several`` (other owners, none of class
                           CPU). The whole line is classified, not only the mask.
mask shape                 ``one_word``, ``one_half`` (two to eight words, all in one
                           half), ``both_halves`` (words in both halves, not all 16),
                           ``whole_line``
number of targets          agents reached by one forward job: the sharers of a
                           multicast, the distinct owners of the mask for a split, one
                           for a single forward. Bins ``one``, ``two``, ``several``.
retry event                ``line_wait`` (the line is held by a TSB entry),
                           ``set_wait`` (no permitted way is free), ``wake`` (a woken
                           waiter in S3), ``replay`` (an operation sent back after a
                           corrected tag or directory entry), ``escalation`` (ReqOdata
                           from an ACC-class agent or ReqS from a CU-class agent)
walk line state            ``clean`` and ``dirty`` Valid lines, ``shared``, ``owned``,
                           ``fatal``
owned words (errors)       the directory entry of the line names an owned word. For a
                           tag or directory error the entry is the one in S3 when the
                           operation that found the error arrives there, and for a data
                           error the entry of the S4 pass that read the words.
TSB occupancy              ``busy_count`` as the entry is allocated: ``empty``,
                           ``low`` 1 to 8, ``mid`` 9 to 16, ``high`` 17 to 28,
                           ``reserved`` 29 to 32
quota reached              ingress holds as many entries for the class as its capped
                           quota (``held_reg`` >= ``quota_cap``)
unit state (L2 request)    state of the translation unit's entry for the line:
                           ``none``, ``wait_data``, ``done``, ``handed``, ``replay``,
                           ``write_back``, ``write_back_acked``
unit state (forward)       ``none``, ``invalid_to_shared`` (GetS outstanding),
                           ``to_modified`` (GetM outstanding), ``write_back_owned`` and
                           ``write_back_released`` (PutM outstanding, with or without
                           the words still owned). A forward to a busy entry stalls and
                           is sampled when it is decided.
word state                 ``pending`` (a miss is outstanding for the line),
                           ``buffered`` (the word is in the write-coalescing buffer),
                           ``owned``, ``valid``, ``invalid`` (line present, word not
                           valid in this epoch), ``miss``, in this order of priority
prediction outcome         a predicted FwdReqV or FwdWTfwd marks its ``txn``. An
                           RspV or RspWT for a marked ``txn`` is ``applied``, an
                           RspNack ``nacked``, and the next request to the home with
                           that ``txn`` after a nack ``re-sent``. The miss entry keeps
                           no record of a predicted round, so the ports are used.
=========================  ===============================================================

Signals the monitors use
~~~~~~~~~~~~~~~~~~~~~~~~

Most monitors read ports or the pipeline stage registers. When an RTL change
renames one of these, you re-point the connection in ``dv/cov/bbl_cov_bind.sv``.

======================  =================================================================
module                  signals
======================  =================================================================
``bbl_dir_pipe``        ``s3_valid_reg``, ``s3_fix_reg``, ``s3_dir_fatal_reg``,
                        ``s3_op_reg`` (fields ``O_KIND``, ``O_TYPE``, ``O_SRC``,
                        ``O_CLASS``, ``O_MASK``, ``O_ILLEGAL``, ``O_AMO``),
                        ``s3_hit_reg``, ``s3_victim_found_reg``,
                        ``s3_victim_valid_reg``, ``s3_dir_reg``, ``s3_maint``,
                        ``s3_pick_found``, ``s3_pick_held``, ``p_wait_line``,
                        ``p_wait_set``, ``s4_hit_reg``, ``s4_dir_old_reg``, and the
                        ports ``class_map``, ``replay_valid``, ``replay_class``,
                        ``s4_data_en`` and ``fwd_job_*``
``bbl_slice``           ports ``tag_ce_pulse``, ``tag_ue_pulse``, ``dir_ce_pulse``,
                        ``dir_ue_pulse``, ``data_ce_pulse``, ``data_ue_pulse``;
                        ``tsb.s4_tsb_alloc``, ``tsb.busy_count``,
                        ``ingress.held_reg``, ``ingress.quota_cap``
``bbl_tsb``             ``wake_line_member``, ``wake_victim_member``,
                        ``victim_has_ready``, ``wake_set_member``
``bbl_amo_alu``         ports ``in_valid``, ``in_code``, ``in_wide``, ``in_odd``,
                        ``in_old_poison``, ``in_operand_poison``
``bbl_mesi_tu_mshr``    ports ``s_l2req_*``, ``state_flat``, ``addr_flat``
``bbl_mesi_tu_fwd``     ``dec_fire``, ``from_replay``, ``cand_type`` and the ports
                        ``lookup_hit``, ``lookup_gets``, ``lookup_getm``,
                        ``lookup_wb``, ``lookup_owned``
``bbl_acc_lookup``      ``hit``, ``owned``, ``valid_now`` and the ports ``p1_valid``,
                        ``p1_kind``, ``p1_op``, ``p1_word``, ``mshr_hit``,
                        ``wcb_hit``, ``wcb_mask``
``bbl_acc_wcb``         ``busy_vector`` and the ports ``store_en``, ``store_alloc``
``bbl_acc_mshr``        ``schedule_go``, ``schedule_idx``, ``schedule_escalate``,
                        ``schedule_limit``, ``write_kind``
``bbl_acc_cache``       ports ``m_fwd_valid``, ``m_fwd_flit``, ``m_req_valid``,
                        ``m_req_flit``, ``s_rsp_valid``, ``s_rsp_flit`` (type and
                        ``txn`` of the header)
======================  =================================================================

Further seeds
~~~~~~~~~~~~~

Some bins are reached only by seeds of the random tests other than the first
one in ``dv/tb/tests.txt``. ``make coverage`` also runs every row of
``dv/tests/cases/coverage_seeds.txt`` (test and seed, as in
``dv/tb/tests.txt``). Apart from mixed_soak 103, the rows there are the
directed tests of ``dv/tb/tb_sys_coverage.svh`` that ``dv/tb/tests.txt`` does
not list. They take 20 s or more each, so only ``make coverage`` runs them.

Report
~~~~~~

``make coverage`` prints the bins hit and the total of every covergroup after
the line and toggle table, then every bin not hit by its full name
(``group.coverpoint.bin`` or ``group.cross.bin``). The same names go to
``build/coverage/bins_missed.txt``. The report fails when the data file cannot
be parsed, when a covergroup declared under ``dv/cov/`` has no bins in the
data, and when a bin that was not hit is not named in the tables below, alone
or by a pattern with ``*``.

Bins not hit
~~~~~~~~~~~~

These are the bins of the measured run above. "Reachable" means that a legal
stimulus can produce the bin and a test is missing.

==========================  ========  =====
covergroup                  bins hit  total
==========================  ========  =====
``cg_acc_escalation``              2      2
``cg_acc_op``                     27     27
``cg_acc_predict``                11     11
``cg_acc_wcb``                    15     17
``cg_errors``                     18     19
``cg_home_amo``                   49     49
``cg_home_fwd``                   33     35
``cg_home_lookup``                70     78
``cg_home_mask``                  39     44
``cg_home_owner``                 52     53
``cg_home_retry``                 22     23
``cg_home_walk``                  27     29
``cg_mesi_fwd``                   42     53
``cg_mesi_l2``                    11     39
``cg_tsb_quota``                  41     41
``cg_tsb_wake``                    3      3
all                              462    523
==========================  ========  =====

The system tests hit ``req_wb_x_none_x_miss``, ``req_wb_x_shared_x_miss``,
``req_wb_x_owned_x_miss`` and ``req_wtfwd_x_valid_x_miss`` of
``cg_home_lookup`` (``wb_miss_victims`` and ``miss_victim_states``),
``req_odata_x_one_half`` of ``cg_home_mask`` (``odata_half_fatal``),
``replay_x_acc`` of ``cg_home_retry`` (``acc_replay``), and
``flush_x_owned_x_held`` and ``invalidate_x_owned_x_held`` of
``cg_home_walk`` (``walk_owned_held``). ``tag_error_clean_set`` hits the two
``tag_x_*_x_no_owned_words`` bins of ``cg_errors``, and
``error_unowned_lines`` the two ``directory_x_*_x_no_owned_words`` bins.
``amo_miss_valid_victim`` hits ``req_wtdata_x_valid_x_miss`` of
``cg_home_lookup``. ``drf_stress`` at seed 11 hits ``req_s_x_requester`` of
``cg_home_owner`` once: a cluster that answers FwdRvkO gives up its whole line
and can send GetS for it at once, and the home still lists it as owner until
the revoking request retires, so its ReqS is looked up, waits behind that
request and is served on its replay. ``walk_fatal_held`` hits
``invalidate_x_fatal_x_held`` of ``cg_home_walk``, ``tsb_reserved`` the three
``reserved_x_open`` bins of ``cg_tsb_quota``, and
``model_inv_during_upgrade`` hits ``set_wait_x_cpu`` of ``cg_home_retry``.

61 bins are not hit, each listed below with its reason.

cg_acc_wcb
^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 50 10 40

   * - bins
     - reachable
     - case
   * - ``cg_acc_wcb.x_used_store.empty_x_coalesce``
     - no
     - A store coalesces only into the open entry of its own line. With no
       entry in use its line is not in the buffer, so it takes the lowest
       free entry.
   * - ``cg_acc_wcb.x_used_store.full_x_allocate``
     - no
     - A store that needs a new entry waits while all eight entries are
       held, open or written out and not yet acknowledged, and is stored
       only once one is free. It therefore finds seven or fewer in use.

cg_errors
^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 50 10 40

   * - bins
     - reachable
     - case
   * - ``cg_errors.x_array_kind_owned.directory_x_correctable_x_owned_words``
     - yes
     - A corrected directory error on a line with owned words. In the
       counted runs every corrected directory error fell on a line with no
       owned word, and the errors on owned lines were uncorrectable. A test
       that arms a single flip in the directory entry of an owned line is
       missing.

cg_home_fwd
^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 50 10 40

   * - bins
     - reachable
     - case
   * - ``cg_home_fwd.x_type_targets.fwd_wb_ack_x_several``,
       ``cg_home_fwd.x_type_targets.fwd_wb_ack_x_two``
     - no
     - FwdWBAck is a single forward to the sender of the ReqWB.

cg_home_lookup
^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 50 10 40

   * - bins
     - reachable
     - case
   * - ``cg_home_lookup.x_type_state_hit.*_x_none_x_hit``
     - no
     - A hit reads a directory entry in Valid, Shared or Owned, so ``none``
       goes only with a miss.

cg_home_mask
^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 50 10 40

   * - bins
     - reachable
     - case
   * - ``cg_home_mask.x_type_shape.req_s_x_both_halves``,
       ``cg_home_mask.x_type_shape.req_s_x_one_half``,
       ``cg_home_mask.x_type_shape.req_s_x_one_word``
     - no
     - A translation unit asks for whole lines, and a compute unit escalates
       with a ReqS for the whole line. No agent sends a ReqS for part of a
       line.
   * - ``cg_home_mask.x_type_shape.req_wtdata_x_both_halves``,
       ``cg_home_mask.x_type_shape.req_wtdata_x_whole_line``
     - no
     - A ReqWTdata covers one word or an aligned pair, which is one half. Any
       other mask is illegal and is not sampled.

cg_home_owner
^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 50 10 40

   * - bins
     - reachable
     - case
   * - ``cg_home_owner.x_type_owner.req_wtdata_x_requester``
     - no
     - Only the compute units send ReqWTdata (the accelerator cache runs its
       atomics on owned words), and a compute unit owns no words.

cg_home_retry
^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 50 10 40

   * - bins
     - reachable
     - case
   * - ``cg_home_retry.x_event_class.escalation_x_cpu``
     - no
     - An escalation is defined as a ReqOdata from an ACC-class agent or a
       ReqS from a CU-class agent.

cg_home_walk
^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 50 10 40

   * - bins
     - reachable
     - case
   * - ``cg_home_walk.x_op_line_held.flush_x_fatal_x_free``,
       ``cg_home_walk.x_op_line_held.flush_x_fatal_x_held``
     - no
     - A FLUSH pass never picks a fatal line, because ``bbl_maint_pick``
       takes a fatal way only for INVALIDATE. The pass that first reads an
       uncorrectable entry is replayed and not sampled, and its replay no
       longer picks the line. The specification asks nothing of a FLUSH at a
       fatal line, whose sharers and owners are unknown and whose words are
       lost. ``walk_fatal`` and the FLUSH round of ``walk_fatal_held`` check
       that the line stays fatal and reads poisoned.

cg_mesi_fwd
^^^^^^^^^^^

The home model of the translation unit's unit test also sends predicted
FwdReqV and FwdWTfwd to the unit, which the specification tells the unit how
to answer, although an accelerator never predicts a CPU-class agent. The
FwdWTfwd bins and those of a predicted FwdReqV in the Invalid-to-Shared state
or in a released write-back window are hit only by that stimulus.

.. list-table::
   :header-rows: 1
   :widths: 50 10 40

   * - bins
     - reachable
     - case
   * - ``cg_mesi_fwd.x_type_unit.fwd_req_o_x_invalid_to_shared``,
       ``cg_mesi_fwd.x_type_unit.fwd_req_odata_x_invalid_to_shared``,
       ``cg_mesi_fwd.x_type_unit.fwd_req_s_x_invalid_to_shared``,
       ``cg_mesi_fwd.x_type_unit.fwd_rvk_o_x_invalid_to_shared``
     - no
     - The home sends these forwards only for words that its directory names
       the unit as owner of. The L2 sends GetS only for a line in I. If the
       unit owned the line before, it gave it up either with a ReqWB, which
       the home took before its FwdWBAck, or by answering an owner forward,
       which returns every word of the line because a MESI cluster owns whole
       lines. Only a ReqWB answered with RspErr leaves words named, and a
       correct NoC never misroutes a write-back.
   * - ``cg_mesi_fwd.x_type_unit.fwd_req_o_x_write_back_released``,
       ``cg_mesi_fwd.x_type_unit.fwd_req_odata_x_write_back_released``,
       ``cg_mesi_fwd.x_type_unit.fwd_req_s_x_write_back_released``,
       ``cg_mesi_fwd.x_type_unit.fwd_rvk_o_x_write_back_released``
     - no
     - The unit releases its write-back copy by answering the first owner
       forward in the window, and that answer returns every word of the line
       to the requester or the home. The directory then names the unit as
       owner of no word until its next ReqOdata, which the unit sends only
       after the window has closed, so the home sends it no other owner
       forward in the window. ``writeback_released`` reaches the released
       window with a predicted FwdReqV and FwdWTfwd and with FwdInv.
   * - ``cg_mesi_fwd.x_type_unit.fwd_wb_ack_x_invalid_to_shared``,
       ``cg_mesi_fwd.x_type_unit.fwd_wb_ack_x_to_modified``,
       ``cg_mesi_fwd.x_type_unit.fwd_wb_ack_x_none``
     - no
     - FwdWBAck answers the unit's own ReqWB, so its entry is in the
       write-back window.

cg_mesi_l2
^^^^^^^^^^

The specification lets the L2 send a request for a line only once it has
taken the answer to its previous request for that line (Ports of
``bbl_mesi_tu`` in the interface specification). As a MESI cache it sends
GetS from I, GetM from I or S, PutS from S and PutM from M. The unit test
prints the entry states with ``+verbose``. A GetS or GetM entry goes from
``wait_data`` through ``done`` to ``handed`` and is freed in the cycle that
the L2 takes the Data, unless a forward was deferred in it (below). A PutM
entry goes from ``write_back`` through ``write_back_acked`` to ``handed`` and
is freed as the L2 takes the PutAck, and a PutS takes no entry. In
``request_after_answer`` and ``request_after_use_once`` the L2 model sends its
next request in the cycle after each answer, and every one of these requests
found no entry for its line.

These 28 bins are unreachable.

.. list-table::
   :header-rows: 1
   :widths: 50 10 40

   * - bins
     - reachable
     - case
   * - ``cg_mesi_l2.cp_state.wait_data``,
       ``cg_mesi_l2.cp_state.done``,
       ``cg_mesi_l2.cp_state.handed``,
       ``cg_mesi_l2.cp_state.write_back``,
       ``cg_mesi_l2.cp_state.write_back_acked``,
       ``cg_mesi_l2.x_request_state.gets_x_wait_data``,
       ``cg_mesi_l2.x_request_state.getm_x_wait_data``,
       ``cg_mesi_l2.x_request_state.puts_x_wait_data``,
       ``cg_mesi_l2.x_request_state.putm_x_wait_data``,
       ``cg_mesi_l2.x_request_state.gets_x_done``,
       ``cg_mesi_l2.x_request_state.getm_x_done``,
       ``cg_mesi_l2.x_request_state.puts_x_done``,
       ``cg_mesi_l2.x_request_state.putm_x_done``,
       ``cg_mesi_l2.x_request_state.gets_x_handed``,
       ``cg_mesi_l2.x_request_state.getm_x_handed``,
       ``cg_mesi_l2.x_request_state.puts_x_handed``,
       ``cg_mesi_l2.x_request_state.putm_x_handed``,
       ``cg_mesi_l2.x_request_state.gets_x_write_back``,
       ``cg_mesi_l2.x_request_state.getm_x_write_back``,
       ``cg_mesi_l2.x_request_state.puts_x_write_back``,
       ``cg_mesi_l2.x_request_state.putm_x_write_back``,
       ``cg_mesi_l2.x_request_state.gets_x_write_back_acked``,
       ``cg_mesi_l2.x_request_state.getm_x_write_back_acked``,
       ``cg_mesi_l2.x_request_state.puts_x_write_back_acked``,
       ``cg_mesi_l2.x_request_state.putm_x_write_back_acked``
     - no
     - The entry is in this state only while the L2 waits for the answer to
       its request, and the L2 must not send another request for the line
       before it has taken that answer.
   * - ``cg_mesi_l2.x_request_state.getm_x_replay``,
       ``cg_mesi_l2.x_request_state.gets_x_replay``,
       ``cg_mesi_l2.x_request_state.puts_x_replay``
     - no
     - Only a GetM entry defers a forward. It replays from the cycle that the
       L2 takes the Data until the cycle that the L2 takes the replayed
       forward, and in that time the L2 holds the line in M, so it can send
       only PutM (``request_after_replay`` does). The GetS, GetM or PutS that
       the L2 sends once it has taken the forward finds no entry.
