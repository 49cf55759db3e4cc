Design review
=============

The plan was read by reviewers who had no part in it and were given only the
requirements and the plan. They worked concrete cases by hand and reported
only faults that they could show. Cases raised by a second reading of the
plan, and every fault found later, were run through the two rumur models
(``make model``) where the table says so. Every fix below is in the
architecture and the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 44 9 24 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - CPU0 and CPU1 share a line. A CU write-through invalidates both and
       waits for two acks, CPU0 upgrades behind it, and CPU0's unit holds the
       FwdInv until its upgrade is answered. Neither side moves.
     - high
     - FwdInv is acknowledged at once in every state. The requester of an
       operation never gets FwdInv for the line it asked for. Only forwards
       that name the agent as owner are deferred.
     - ``make model`` (bbl_messages, old rule deadlocks); mesi_tu unit test
       ``case_inv_upgrade``; system test ``inv_in_is``
   * - R2
     - Two lookups to one line one cycle apart. The younger one's TSB match in
       S0 cannot see the entry that the older one allocates in S4, so two
       entries hold the line or home data goes out under a pending revoke.
     - high
     - S0 holds a lookup while an older one to the same set is in S1 to S4
       (see C1).
     - ``make model`` (bbl_pipeline); TSB proof in ``make formal``; system
       test ``same_line``
   * - R3
     - With one CU entry left under quota, four CU misses pass S0 on
       consecutive cycles because entries were charged only in S4. The retry
       slot overflows, and stalling S4 blocks the completions that free
       entries.
     - high
     - Every resource is reserved in S0 and released in S4 if unused. Nothing
       after S0 stalls.
     - system test ``quota_flood``; ``make model`` (bbl_pipeline reserves the
       TSB entry in S0)
   * - R4
     - ACC12 writes word 5 back and keeps its copy. A FwdWTfwd for word 5
       arrives before FwdWBAck and is applied to the copy, then the older
       write-back lands at the home and the write is lost.
     - high
     - An agent with a ReqWB outstanding nacks FwdWTfwd for those words.
     - ``make model`` (bbl_messages, old rule loses the write); system test
       ``wb_race``; the home's FwdWTfwd (words, data, ``htxn`` zero, never to
       a CPU) in the slice unit test; system tests ``wtfwd_in_writeback``
       and ``model_wtfwd_during_writeback`` (home and predicted FwdWTfwd
       nacked while the ReqWB or the FwdWBAck is held)
   * - R5
     - Two AMOADDs to one word in consecutive cycles both read the old value
       in S4 and both store old + 1. The same happens to a ReqWT that lands
       between a scrub's read and its write.
     - high
     - An operation that writes after its own read holds the line through a
       TSB entry and writes by re-entering S0. A scrub re-reads and writes
       only if the error remains.
     - ``make model`` (bbl_pipeline, atomics re-enter S0); slice unit test
       (eight back-to-back AMOADDs from one unit, and 32 racing AMOADDs from
       eight units returning every old value once); slice unit tests of a
       scrub racing a ReqWT, a ReqWB and a ReqWTdata; system test
       ``scrub_race``
   * - R6
     - An agent unit is reset alone. The router keeps its old credits and gets
       the initial credits again, so it overruns the forward FIFO, while the
       unit's counters restart at zero and nothing refills them.
     - high
     - Link levels at both ends (see C4). Forwards wait in the NoC during
       reset. After reset the agent acks every FwdInv and nacks the nackable
       forwards.
     - system test ``reset_agents``
   * - R7
     - A full forward queue stalled S4 and so S0, which was also the only path
       for revoke data into the home. Agents stop taking forwards because
       their RspRvkO cannot be sunk, and forward credits never return.
     - high
     - Responses to the home are sunk straight into their TSB entry. Forward
       slots are reserved in S0.
     - system test ``fwd_starvation``
   * - R8
     - An accelerator spins on AMOSWAP.AQ until the epoch wraps onto a value
       that a stale line still carries, and the line hits. A fill requested
       before an acquire is installed Valid after it.
     - high
     - A sweep runs on each flip of the epoch's top bit, and an acquire that
       would reuse an epoch value waits for it. Fills carry their issue epoch,
       and a stale fill is installed Invalid.
     - acc_cache unit tests ``test_epoch_wrap`` and
       ``test_fill_across_acquire``
   * - R9
     - With 256-bit request flits, a 70/30 mix whose writes carry a whole line
       needs 1.3 request flits per lookup, which caps the slice at 0.77
       lookups per cycle.
     - high
     - Request flits carry a 512-bit payload.
     - system test ``perf_throughput``
   * - R10
     - Responses leave from fixed stages onto a link fixed by destination, so
       two responses collide on one link about 35% of the time and the
       pipeline stalls to 0.74 lookups per cycle.
     - high
     - A FIFO of at least four flits on each response link, with space
       reserved in S0.
     - system test ``perf_throughput``
   * - R11
     - A directory read issued in S2 leaves S3 with the macro access, SECDED
       correction and the protocol decision, about 2.9 ns against 2.604 ns.
     - medium
     - The directory row of the set is read in S1, the entry of the hit way
       or victim is selected and corrected in S2, and S3 decides on it. The
       read address is the S1 set from a flop, so the way choice reaches no
       register-file pin.
     - ``make synth`` timing report
   * - R12
     - The write data of requests waiting in the TSB had no storage. Held in
       flops, it adds about 40,000 cells and breaks the 64 KiB slice's cell
       budget.
     - medium
     - A 32-entry payload RAM indexed by TSB entry.
     - ``make -C syn synth-flow`` cell count
   * - C1
     - An older ReqO hit on line A is in S2 when a younger miss to line B of
       the same set picks A as its victim in S1. It reads A's directory entry
       before the hit writes it, and recalls A from the former owner. A
       write-through hit that allocates its revoke entry in S4 leaves two
       entries holding A.
     - high
     - S0 holds a lookup while any older lookup to the same set is in S1 to
       S4.
     - ``make model`` (bbl_pipeline, old rule fails within seconds);
       directed test from ``model_victim_during_hit.txt`` not written yet
   * - C2
     - CPU0 shares line X, and its own miss on line Y evicts X. Because the
       requester was exempt from FwdInv, CPU0 keeps X Shared, and a later
       owner of X writes a word that CPU0 still reads stale.
     - high
     - The exemption covers only invalidations of the line the requester
       asked for. Victim and maintenance invalidations go to every sharer.
     - ``make model`` (bbl_messages); directed test from
       ``model_victim_exempt_sharer.txt`` not written yet
   * - C3
     - A miss finds every permitted way held by TSB entries and has no way to
       be woken, so it never completes.
     - high
     - It waits in its entry as a set waiter, and the oldest set waiter is
       woken when an entry that holds a way in that set retires.
     - ``make model`` (bbl_pipeline); TSB unit test ``test_set_waiter``;
       directed test from ``model_set_waiter_sleeps.txt`` not written yet
   * - C4
     - A sender is reset alone. Its credit counter restarts at zero while the
       receiver, whose level stayed high, never returns the credits, so the
       link stays idle. Worked by hand.
     - high
     - A sender-driven ``tx_ready`` level beside the receiver's ``rx_ready``.
       Both ends clear their credit state while either level is low.
     - system test ``reset_agents``
   * - C5
     - An agent with nothing outstanding has accepted a FwdInv but not yet
       answered it when it is reset. The ack is lost and the home entry waits
       forever. Worked by hand.
     - high
     - Quiesce handshake: the unit lowers ``rx_ready`` on its forward link,
       answers every forward it holds, and then reports idle. Reset is allowed
       only after that.
     - system test ``reset_agents``; acc_cache unit test
       ``test_quiesce_and_reset``
   * - C6
     - A ReqWTdata on a word that ACC12 owns revokes it, but the revoked value
       was merged only into words that the request does not write. The ALU
       adds to the home's stale copy and ACC12's write is lost.
     - high
     - The atomic's operand is kept in its own TSB field, and the revoked
       words are merged into the payload as the ALU's old value.
     - ``make model`` (bbl_messages); slice unit test (ACC12 owns word 3 =
       10 with 4 at home, and AMOADD 1 from CU4 returns 10 and leaves 11);
       system tests ``amo_on_owned_word`` (the same example) and
       ``model_amo_on_owned_word``
   * - M1
     - CPU0 writes a line back, and the home accepts the ReqWB and then a
       newer write-through from CU4. An owner-predicted FwdReqV from ACC12
       reaches CPU0 before FwdWBAck and is answered from the write-back copy
       with the old value.
     - high
     - In the write-back window only a FwdReqV sent by the home is answered
       from the copy. One sent by an agent is nacked. A prediction that
       names a CPU is never sent, so a legal sender reaches this case only
       at an accelerator.
     - ``make model`` (bbl_messages); system test
       ``model_wb_copy_predicted_read`` (ACC14 predicts ACC13 in its window)
   * - M2
     - A request for line A waits behind a miss that holds A as its victim.
       The miss retires and wakes only the waiters on its own line, so the
       request for A sleeps forever.
     - high
     - Every retirement also wakes the oldest waiter on the entry's victim
       line.
     - ``make model`` (bbl_pipeline, old rule deadlocks); system test
       ``model_victim_waiter_sleeps``
   * - M3
     - A retirement wakes the set waiter only if no line waiter exists. The
       woken line waiter hits and retires without holding a way, so it wakes
       nobody and the set waiter sleeps. Worked by hand, because the pipeline
       model has only two requesters.
     - high
     - Every retirement wakes the oldest line waiter, the oldest victim-line
       waiter and the oldest set waiter.
     - system test ``model_set_waiter_behind_line_waiter``
   * - M4
     - CPU0 is in its write-back window and answers a FwdReqS from the copy,
       so the home lists it as a sharer. A later eviction sends it FwdInv
       before FwdWBAck. A unit that treats FwdInv as impossible for a line it
       is writing back fails here.
     - medium
     - The unit acknowledges the FwdInv and changes nothing. The window ends
       with FwdWBAck, and a FwdInv never reaches a line that the L2 holds in
       M.
     - ``make model`` (bbl_messages); system test
       ``model_inv_in_writeback_window``
   * - M5
     - CPU0's L2 takes the Data of its GetM for A and presents PutM A while
       its translation unit holds eight misses and two requests, so the PutM
       waits at the port. The home's FwdReqS for A finds no MSHR entry and
       goes to the L2, which answers without data. The unit answered with
       every word poisoned, and the home kept the poisoned line.
     - high
     - The copy search also reads the port, where the L2 keeps presenting the
       PutM, and the mark of words given away follows the PutM into the
       request stage.
     - mesi_tu unit test ``writeback_at_port`` and ``putm_port_*`` (every
       owner forward, and a sweep of the PutM from the port to its entry);
       system test ``putm_at_port``
   * - M6
     - With ``WAYS_ACC`` 0x0001, ACC12 has stale lines in all four ways of a
       set and an atomic on a fifth line of the set pending. Four loads of the
       stale lines each hold their way. The home takes the fifth line as the
       victim of the first load's ReqV and sends FwdRvkO, which waits for the
       atomic's install, and the install waits for a way that only a load's
       answer frees.
     - high
     - At most three ways of a set are held by pending misses. A fourth miss
       waits until one of them installs, so an install always finds a way.
     - acc_cache unit test ``tb_acc_cache_held_ways.svh`` (eight orders and
       forward types); system test ``acc_held_ways``
   * - M7
     - ACC12's atomic fill must evict a way with owned words, and its request
       queue is full of requests that the home cannot take, because a class
       at its quota holds its waiting requests behind the entry whose
       FwdRvkO waits for that install. The install waits for queue room for
       its ReqWB.
     - high
     - The request queue keeps room for the ReqWB of every write-back slot
       beyond its four requests, so an install never waits for the request
       link.
     - acc_cache unit test ``test_deferred_install_request_link_full``

Build options
-------------

The build options were read the same way by a reviewer who had no part in
them, with the requirements and the options and closure parts of the plan.
The tests named below run in the build with every option off (``off``) unless
the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 44 9 24 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - B1
     - ``ACC_EN`` off. CPU0 and CPU1 fight over a line while ACC12, which has
       no cache, reads a word with ReqV and is nacked eight times. Its only
       escalations are a partial ReqOdata, which the build makes illegal, or
       ReqS, which its class may not send. A whole-line ReqOdata would make an
       agent without a cache an owner that can never answer FwdRvkO.
     - high
     - The ACC class takes the compute units' request set and escalates a
       starving ReqV to ReqS. ReqO, and ReqOdata or ReqWB with a partial mask,
       are illegal.
     - ``illegal_requests``; ``reader_progress`` of the ``off`` build, in
       which the write-through ACC12 reads under four CPU writers and every
       read completes within its retry limit and one ReqS escalation
   * - B2
     - ``AMO_EN`` off. A corrected data word is queued for a scrub, whose
       write pass needs the S0 slot of the atomic write pass. With that slot
       removed the scrub's entry never retires and its set hangs.
     - high
     - The option removes only the ALU, the operand storage and acceptance of
       ReqWTdata. The write pass stays.
     - ``error_single`` (the word is read twice and ``CE_COUNT`` is 1)
   * - B3
     - Every option off. CU4 sends ReqWTfwd, which is in the compute units'
       request set. The home answers with an error and drops the write, so a
       released value is lost.
     - high
     - ReqWTfwd stays legal in every build. With ``PRED_EN`` off the home
       carries it out as ReqWT.
     - ``drf_random`` seeds 1 to 5, which require ReqWTfwd from the
       write-through agents, and a reference model that fails on any
       FwdWTfwd from the home
   * - B4
     - The release step builds each option off alone. ``ACC_EN`` off with
       ``PRED_EN`` at its default stops elaboration, and the legal build with
       only ``PRED_EN`` off is never linted.
     - medium
     - Six legal builds are listed. CI lints and elaborates all six and checks
       that the illegal one stops with its message, tests the default and the
       ``off`` build, and the other four run their release set before each
       release.
     - ``make lint``, ``make elab``, ``make ci``, ``make test-options``
   * - B5
     - Every option off. A test arms ``ERR_INJECT`` at bit 60 of the
       directory code word, which is 30 bits wide in this build, so nothing is
       flipped and the fatal mark never comes.
     - medium
     - The specification gives the directory code word of each ``ACC_EN``
       value. The reference model and the tests take the layout from
       ``BUILD``.
     - ``error_single`` (bit 27), ``error_tag_fatal`` (bits 28 and 29),
       ``error_double_owned``

Model runs
----------

``make model`` generates, compiles (``cc -O2 -mcx16``) and runs both models.
Deadlock detection is in stuck mode. Each model has a point after which no
new request is issued, and from then on every outstanding request must
drain, or the run reports a deadlock. Cover statements in the message model
check that every request class, owner prediction in both directions, both
escalations, deferral at both kinds of owner, and FwdInv in Invalid-to-Shared
and during an upgrade are all reached. A cover that is never reached fails the
run. Each old rule above is kept in the models as a constant that is false.
You set it true to replay its counterexample.

=============  ===========================================  ==========  ========
model          size                                         states      time
=============  ===========================================  ==========  ========
bbl_messages   one line of two words, CPU0 behind its       4,984,199   189 s
               translation unit, one compute unit, one
               accelerator cache, one home, links two
               messages deep, four issued operations
bbl_pipeline   one set of two ways (or one way under a      963,484     68 s
               partition), three lines, two requesters,
               a three-entry TSB, S0 to S4 cycle by cycle
=============  ===========================================  ==========  ========

The times were measured on an eight-thread machine. The message model was cut
down to fit the five-minute limit. It leaves out the following:

- local stores to words already owned, so each store is one request
- Valid copies in the compute unit and the accelerator (a load is checked when
  it retires)
- the accelerator's direct ReqWT and its owner-predicted writes to CPU0
- histories longer than four issued requests

A load must return at least the version that each word had when the load was
issued. This is stronger than the check at acquire that the requirements ask
for. The pipeline model leaves out the protocol's word masks, sharers, reads
and maintenance.
