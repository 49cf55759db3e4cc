Code coverage
=============

Coverage is collected by Verilator from every unit test and from the system
tests, and is reported per RTL file and per unit. You run it with::

   make coverage JOBS=2

The target builds each unit testbench and the system testbench with line,
toggle and user coverage, runs every unit test at seed 1 and each system test
at the first seed listed for it in ``dv/tb/tests.txt``, merges the data and
prints one row per RTL file and one per unit. The figures of the current tree
are in the coverage table of the README.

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
``dv/mutants/units.tsv``. The files it does not list, of which only
``bbl_llc.v`` has points, form the row "other".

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

The time of a whole run is given in the README results. The run is not part
of ``make ci``.

Exclusions
----------

Points are left out of the line figures only through
``dv/coverage_exclusions.tsv``, one range of lines a row with the reason. The
report checks the first and last line of every range against the text given
in the table and fails when they no longer match, so a range cannot drift
onto other code after an edit.

The table leaves out the two constant functions of the SECDED encoder and
decoder (``group_mask`` and ``data_position``), whose statements run only
during elaboration.

Lines and branches not reached
------------------------------

These are the 27 line and branch points that no run reached in the measured
tree. The line numbers are those of the RTL at that point. "Reachable" means
that a legal stimulus can produce the case and a test is missing.

acc_cache
~~~~~~~~~

=========================  ===========  ==========  ==========================================================
file and line              point        reachable   case
=========================  ===========  ==========  ==========================================================
``bbl_acc_fwd.v:196``      both arms    yes         A deferred forward that is woken and then neither
                                                    taken nor deferred again. Every woken forward was
                                                    taken at once.
``bbl_acc_lookup.v:683``   both arms    yes         An install that finds no usable victim, or an owned
                                                    victim while the write-back buffer has no room.
``bbl_acc_lookup.v:689``   ``if``       yes         The rejected install that follows from the case above.
                                                    The tests never fill every way of a set with pinned
                                                    or owned lines at once.
``bbl_acc_mshr.v:365``     ``if``       yes         The back-off timer after a rejected install. Reached
``bbl_acc_mshr.v:367``     both arms    yes         with the rejected install above.
``bbl_acc_mshr.v:424``     ``if``       yes         Recording a rejected install, as above.
``bbl_acc_mshr.v:384``     ``else``     yes         The nack count of one entry saturating at 255. It
                                                    needs an entry that is refused 255 times without
                                                    escalating, which no test drives.
``bbl_acc_lookup.v:787``   ``else``     yes         A re-send of refused write-through words while the
                                                    request link is full.
``bbl_acc_lookup.v:830``   ``else``     yes         A FwdInv taken while the response queue is full.
``bbl_acc_lookup.v:917``   ``else``     yes         A FwdWTfwd taken while the response queue is full.
``bbl_acc_lookup.v:840``   ``else``     no          A FwdWBAck whose transaction number names no
                                                    write-back slot. The home only echoes numbers that
                                                    the cache sent, so this is a defensive check.
``bbl_acc_lookup.v:937``   ``default``  no          A forward of an unknown type. The home sends none, so
                                                    this is a defensive default.
``bbl_acc_regs.v:64``      ``else``     yes         A ``CONFIG`` write with byte 0 or byte 1 of
``bbl_acc_regs.v:67``      ``else``     yes         ``pstrb`` clear. No test writes ``CONFIG`` in part.
``bbl_acc_wb.v:96``        ``if``       yes         A second write-back of a line allocated while an older
                                                    copy of the same line still waits for its FwdWBAck.
=========================  ===========  ==========  ==========================================================

No test fills the response queue of an accelerator cache while forwards keep
arriving, which the three full-queue cases above need.

mesi_tu
~~~~~~~

===========================  ========  ==========  ========================================================
file and line                point     reachable   case
===========================  ========  ==========  ========================================================
``bbl_mesi_tu_mshr.v:383``   ``if``    yes         A write-back answered with RspErr. The system NoC model
                                                   can misroute one write-back (``knob_misroute_wb``), but
                                                   ``reset_agents`` uses it on accelerator 13 only.
``bbl_mesi_tu_fwd.v:463``    ``if``    no          An owner forward that finds no M copy in the L2. This is
                                                   a protocol error that a correct home never causes, and
                                                   the words are answered poisoned so that the home can
                                                   still retire the request.
===========================  ========  ==========  ========================================================

slice
~~~~~

===========================  ==============  ==========  ======================================================
file and line                point           reachable   case
===========================  ==============  ==========  ======================================================
``bbl_ingress.v:211``        ``?`` then      yes         A request from an agent whose ``CLASS_MAP`` code is 3,
                                                         which ingress treats as ACC. The registers test writes
                                                         code 3 but sends no request under it.
``bbl_dir_pipe.v:466``       ``?`` then      yes         A fill under a way mask of zero, which acts as all
                                                         ones. No test fills while a mask is zero.
``bbl_protocol.v:407``       ``case`` items  yes         ReqWT or ReqWTfwd, ReqWTdata, ReqO and ReqOdata to a
``bbl_protocol.v:411``                                   fatal line. Only ReqV, ReqS and ReqWB reached a fatal
``bbl_protocol.v:415``                                   line in the measured runs.
``bbl_protocol.v:419``
``bbl_protocol.v:315``       ``else``        unclear     The last pass of a walked line that no longer hits.
                                                         A way held by a TSB entry is never a victim
                                                         (``tsb_held_ways``), and the walk holds an entry on
                                                         the line between its passes, so this arm is expected
                                                         to be unreachable. It has not been proved.
===========================  ==============  ==========  ======================================================

Every line and branch of common, datapath, fwd_engine, mem_unit, regs and tsb
was reached. ``bbl_llc.v`` has toggle points only.
