Slice microarchitecture
=======================

This document gives the internal interfaces of ``bbl_slice`` and of the shared
primitives. Every name below is a port name. Encodings, field positions and
widths come from ``rtl/include/bbl_defs.vh``. Clock is ``clk``, reset is
``rst`` (synchronous, active high) on every module.

Shared primitives
-----------------

Credit links
~~~~~~~~~~~~

Every plane link is ``valid``, ``flit`` (and ``pool`` on the request plane)
from the sender, a ``credit`` pulse per pool from the receiver, and two
levels: ``tx_ready`` driven by the sender and ``rx_ready`` driven by the
receiver. Both levels come from flops that reset low and rise in the first
cycle after reset ends. Each end registers the other end's level and counts
the link up while its own level has been high for two cycles and the
registered level is high.

While the link is down the sender holds its credit counters at zero and sends
nothing. The receiver keeps a count of credits it owes: while the link is
down the count is the free space of its buffer, and once the link is up it
returns one credit per cycle per pool until the count is zero, then one for
every entry it frees, in the cycle it frees it. The credit pulse leaves from
a flop, and the sender may spend it in the cycle it arrives. The module that
holds ``bbl_credit_tx`` registers ``m_valid`` and the flit before its port, so
a flit can still arrive in the two cycles after ``rx_ready`` falls. The
receiver counts it in the occupancy and the consumer takes it. So either end
can be reset alone, and a flit sent in a cycle when the link is up is always
accepted.

``bbl_credit_tx`` (parameters ``POOLS``, ``CREDITS``)

==================  ======  ===================================================
port                dir     meaning
==================  ======  ===================================================
``s_valid``         in      sender logic offers a flit (flit wires bypass)
``s_pool``          in      pool of the offered flit (width ``$clog2(POOLS)``, min 1)
``s_ready``         out     link up and a credit is held for ``s_pool``
``m_valid``         out     ``s_valid && s_ready``, registered by the user
``m_tx_ready``      out     level flop, high from the first cycle after reset
``m_credit``        in      ``POOLS`` bits, one pulse per credit
``m_rx_ready``      in      level from the receiver
``link_up``         out     link counted up, as above
``credits``         out     ``POOLS * CREDIT_W`` current counts (for assertions)
==================  ======  ===================================================

``bbl_credit_rx`` (parameters ``POOLS``, ``DEPTH``)

==================  ======  ===================================================
port                dir     meaning
==================  ======  ===================================================
``s_valid``         in      flit arrives (sampled by the consumer this cycle)
``s_pool``          in      its pool
``s_tx_ready``      in      level from the sender
``s_rx_ready``      out     level flop, high from the first cycle after reset
``s_credit``        out     ``POOLS`` bits, credit pulses from flops
``entry_freed``     in      ``POOLS`` bits, the consumer freed one entry
``link_up``         out     link counted up, as above
==================  ======  ===================================================

A flit that arrives more than two cycles after ``s_rx_ready`` falls is a
protocol error and is caught by an assertion.

Other primitives
~~~~~~~~~~~~~~~~

=========================  ====================================================
module                     ports
=========================  ====================================================
``bbl_fifo``               ``WIDTH``, ``DEPTH``; ``s_valid``, ``s_data``,
                           ``s_ready``, ``m_valid``, ``m_data``, ``m_ready``,
                           ``count``. First-word fall-through, flops.
``bbl_ram_1rw``            ``WIDTH``, ``DEPTH``, ``MACRO`` (string, "" for
                           flops); ``en``, ``we``, ``addr``, ``wdata``,
                           ``rdata``. Read data registered, valid the cycle
                           after ``en && !we``.
``bbl_ram_1r1w``           ``WIDTH``, ``DEPTH``, ``WMASK_W``, ``FLOP_LIMIT``
                           (4,096); ``rd_en``, ``rd_addr``, ``rd_data``
                           (valid the cycle after ``rd_en``, undefined after
                           a cycle without it), ``wr_en``, ``wr_addr``,
                           ``wr_data``, ``wr_mask`` (``WMASK_W`` bits, each
                           covering ``WIDTH/WMASK_W`` bits). A read and a
                           write of the same address in one cycle return the
                           old data.
``bbl_ram_2r1w``           ``WIDTH``, ``DEPTH``, ``WMASK_W``; the ports of
                           ``bbl_ram_1r1w`` and a second read port
                           ``rd2_en``, ``rd2_addr``, ``rd2_data`` with the
                           same timing. Always flops, for eight entries or
                           fewer.
``bbl_ram_fifo``           ``WIDTH``, ``DEPTH``, ``FLOP_LIMIT`` (0),
                           ``BYPASS`` (1); the ports of ``bbl_fifo``, with the
                           same cycle behaviour. The entries are in a
                           ``bbl_ram_1r1w``.
``bbl_secded_enc``         ``DATA_W``; ``data``, ``check``. Check width is
                           ``$clog2(DATA_W + $clog2(DATA_W) + 1) + 1``.
``bbl_secded_dec``         ``DATA_W``; ``data``, ``check``, ``data_out``,
                           ``single`` (corrected), ``double``
                           (uncorrectable), ``syndrome``.
``bbl_secded_syndrome``    ``DATA_W``; ``data``, ``check``, ``syndrome``,
                           ``single``, ``double``. The classifying half of
                           ``bbl_secded_dec``.
``bbl_secded_correct``     ``DATA_W``; ``data``, ``position`` (the Hamming
                           part of the syndrome), ``enable``, ``data_out``.
                           The flipping half of ``bbl_secded_dec``.
=========================  ====================================================

Arrays of more than ``FLOP_LIMIT`` bits and more than eight entries map to
the ASAP7 macros when the synthesis define ``BBL_ASAP7_MACROS`` is set. An
array of eight entries or fewer is always kept in flops, because it would use
only a few rows of each register file, and a 32x46 file with its halo takes
more floor than the same bits in flops. Without the define the wrappers use
behavioural models. The flop arrays keep the read timing of the macros: read
data is registered and valid in the cycle after the read enable. The tests of the common primitives and of the memory unit
set the define and use the macro models in ``dv/unit/common/``, which follow
the LEF pin lists and give undefined read data after a cycle without a read.

``bbl_ram_fifo`` reads next cycle's head from the RAM in every cycle, because
a register file does not hold its output. A push that lands on that head in
the same cycle is not seen by the read, so it is kept in a bypass register of
``WIDTH`` flops that drives ``m_data`` for one cycle. The register loads
``s_data`` in every cycle without an enable, because it is read only in the
cycle after the push that it keeps. Data pushed into an
empty queue is at the head in the next cycle, and one push and one pop can
happen in every cycle, exactly as in ``bbl_fifo``. With ``BYPASS`` 0 the
register is left out, and ``m_data`` is not valid in the cycle after a push
that lands on the head. The user must then hold that entry itself, as the
response links do.

Operations in the pipeline
--------------------------

Every lookup in the directory pipeline is an operation with a kind.

=============  ====  ==========================================================
kind           code  meaning
=============  ====  ==========================================================
``OP_REQ``     0     new request from an ingress class slot
``OP_WAKE``    1     replay of a TSB waiter
``OP_DONE``    2     TSB entry whose responses and fill are complete
``OP_MAINT``   3     pass of a maintenance walk over one set
``OP_SCRUB``   4     read pass of a scrub of a corrected data word
``OP_AMO``     5     write pass of an atomic or a scrub, four cycles after its
                     read
=============  ====  ==========================================================

Ingress registers its selection into S0, so an operation selected in cycle 1
is in S0 in cycle 2, and the hazard compare at selection time covers the
operations then in S0 to S3. Ingress gives one set per candidate
(``cand_set``, in the order replay, TSB, CPU, CU, ACC) and the pipe returns
``pipe_set_busy_mask``. A DONE carries its entry's way (``tsb_op_way``, from the TSB's
entry read port, which shows the offered entry). A tag error corrected in S1 is written back in S4 and
the operation is replayed through a small FIFO in ingress (``replay_*``),
which comes before every candidate but a write pass and keeps
its reservations. After reset the tag array is cleared by a walk of ``SETS``
cycles (``pipe_init``), during which ingress selects nothing.

Every operation except a write pass reserves two response flits
in S0, and S4 releases the flits it did not use. A WAKE also reserves a
write-back slot, because a replayed request can miss and evict. The first pass
of an operation that must wait sends its forwards and takes its TSB entry
without touching the directory or data. Its DONE then carries out the whole
action from the unchanged directory, which is safe because the entry locks the
line in between. A ReqWTfwd sends its FwdWTfwd job (accelerator owners' words,
with the request's data and ``htxn`` zero) when it carries out its action, in
its first pass or, when it first had to invalidate sharers or revoke a CPU
owner, in its DONE.

Operation fields travel from S0 to S4 in flops: ``kind`` (3), ``type`` (5),
``src`` (4), ``class`` (2), ``txn`` (5), ``addr`` (34, line address),
``mask`` (16), ``amo`` (4), ``tsb`` (5, entry for WAKE and DONE), ``slot``
(3, ingress payload slot), ``has_slot`` (1), ``illegal`` (4, error code, zero
when legal). Payloads never travel down the pipeline. S3 issues the reads of
the ingress payload RAM (by class and slot) and of the TSB payload RAM (by
entry), and S4 uses their data.

Atomics
~~~~~~~

An atomic (ReqWTdata) reads its old value in S4 of a read pass and stores its
result in S4 of a write pass (``OP_AMO``) exactly four cycles later, when the
result leaves the ALU. The read pass is the first pass when the line hits and
nothing must be waited for, and otherwise the DONE of the atomic's entry. In
both cases the entry stays allocated and taken, so it is never offered again,
and the write pass retires it. Revoked and filled words come from the TSB
payload, the other words from the data array, and RspWTdata is sent by the read
pass with the same words.

While a pass that will read for a write pass is in S3, the pipe asks ingress
for the next S0 slot (``amo_slot_valid``), which ingress grants ahead of every
other candidate. The protocol decides in S3, which is too late to steer the
selection in the same cycle, so S2 works out the same answer from the
corrected directory entry and registers it. An atomic's first pass reads when
it hits, no TSB entry holds its line, no other agent shares the line and no
other agent owns a word of its mask. Its DONE always reads. A pass that
waits, misses or sends forwards asks for no slot, so no S0 slot is lost. A
bound assertion checks that the S2 answer equals the S3 decision. A write pass
takes the entry, way and type of its read pass as it enters S1, reserves
nothing, sends no message and is never replayed, because the ALU result
cannot wait. The set stays held
from the read pass until the write pass leaves S3, so a younger lookup of the
line either waits in the TSB or reads the stored result.

=========================  ===========================================
event                      cycle
=========================  ===========================================
read pass in S0            0
write pass asked for       3 (read pass in S3)
read pass in S4            4 (write pass in S0)
old value and operand      5 (S5, registered for the ALU)
ALU stages                 6 and 7
write pass in S4           8 (result written, entry retired)
next lookup of the set     9 in S0, at the earliest
=========================  ===========================================

The operand (one word or a pair, with its poison) moves from the ingress
payload into the entry's operand field when the first pass allocates the
entry, and the ingress slot is freed then. Later passes read it by entry in S3.

Atomics to one line follow each other every nine cycles, because each holds
its set from its read pass until its write pass leaves S3. Atomics to
different lines take two pipeline slots each, so the pipeline carries at most
one every two cycles. The issue rates of the specification are measured by
``make test-unit-slice`` (16 sets, every atomic a hit on a Valid line):

==============================================  ==================  ==========
figure                                          measured            target
==============================================  ==================  ==========
eight AMOADDs outstanding to one word           one per 9.0 cycles  one per 24
eight units, eight AMOADDs each, to 64 lines    0.495 per cycle     0.33
==============================================  ==================  ==========

Scrub
~~~~~

When S5 corrects a single-bit error in a word that a response uses, the data
path asks for a scrub of the lowest such word of the read (``scrub_req_*``,
registered in S6). The scrub queue (``bbl_scrub``) keeps ``BBL_SCRUB_DEPTH``
(4) requests of a line address and a word in a ``bbl_fifo``. A request that
finds the queue full is dropped. Words read for a victim are not scrubbed,
because the victim leaves its way.

The queue offers its head to ingress on the TSB's candidate port while
neither the TSB nor the maintenance walk offers anything, so a scrub goes
ahead of new requests but behind every DONE, WAKE and walk pass. It is an ``OP_SCRUB`` operation of the internal class (3) with type
zero, requester 0 and a one-word mask. Like a walk pass, it therefore waits
for and reserves response link 0 only (``bbl_scrub_sva`` checks the requester).
Only one scrub is in the pipeline at a time, and the
queue offers the next one after ``scrub_end``, so a scrub needs only one of the
four TSB entries kept for internal operations.

The read pass reads when the line hits, no TSB entry holds the line or has it
as its victim, and the word is not owned by an agent. It then allocates an
owner entry taken, exactly as an atomic's read pass does, reads the data
array, and asks for the write pass's S0 slot from S3. In S5 the data path
keeps the corrected word and whether it still has a single-bit error. The
write pass carries the scrub's type, so S3 decides ``scrub_write`` for it, and
in S4 it writes the kept word, unpoisoned, under its mask and retires the
entry. When the re-read found the word clean or uncorrectable, the data path
leaves the array untouched. A read pass that does not read retires nothing,
and its S4 releases the forward slot and response flits as any first pass
does. ``scrub_end`` pulses in S4 of a dropped read pass and of the scrub's
write pass.

``bbl_scrub`` ports:

=======================  ===  ==================================================
port                     dir  meaning
=======================  ===  ==================================================
``req_valid``            in   the data path corrected a word for a response
``req_addr``             in   its line address
``req_word``             in   the lowest corrected word
``scrub_end``            in   the scrub in the pipeline was dropped or wrote
``s_op_*``               in   DONE, WAKE or walk pass offered ahead of it
``s_op_ready``           out  taken by ingress this cycle
``m_op_*``               out  that offer, or else the scrub at the head
``m_op_ready``           in   ingress takes the offer
=======================  ===  ==================================================

A scrub never loses an update. The set is held from the read pass until the
write pass leaves S3, so nothing reaches the line between the re-read and
the write. A write, write-back or atomic that reached the word before the
re-read left a clean code word, which the scrub does not write. An atomic's
read and write passes hold the set in the same way, so a scrub meets its old
value or its result, never the window between them.

Ingress (``bbl_ingress``)
-------------------------

Each class has eight slots. A request takes a slot on arrival. A request
without data frees its slot when it leaves S0. A request with data (ReqWT,
ReqWB, ReqWTfwd) keeps it until the pipeline frees it in S4, either because
the operation completed or because its TSB entry retired. A ReqWTdata frees
its slot in S4 of its first pass, where its operand moves into its TSB entry.
The pool credit is returned when the slot is freed.

The slots of a class wait in two arrival-order queues, one per response link
(the requester's agent number is even or odd). Every request of an agent uses
the link of its parity, so the agent's order is kept. The class offers the
head of a queue whose link has room for two flits, and when both links have
room it takes the queues in turn. A full link therefore never holds back the
class's requests for the other link.

Selection reads only the set index and the data flag of each class head, so
only those stay in flops. The header of a granted request is read from a
register file in the cycle of the grant and is shown on ``s0_op_*`` in S0,
where it replaces the fields of the S0 register. The S0 register keeps the set
of every operation, so ``s0_set`` never waits for the register file.

==================  ==============  =============  ==========================
storage             entries x bits  kept in        register files
==================  ==============  =============  ==========================
set and data flag   24 x 10         flops          none (``SET_W`` + 1 bits,
                                                   7 at 64 sets)
request headers     24 x 72         register file  two 32x46
payloads            24 x 528        register file  twelve 32x46
replay queue        8 x 90          register file  two 32x46
                                                   (``bbl_ram_fifo``)
==================  ==============  =============  ==========================

S0 selects one operation per cycle. The write pass of an atomic or a scrub
comes first, then replays, then TSB completions and wakeups, then maintenance
passes, then scrubs, then fills (none today: fills go to the TSB payload
directly), then the weighted deficit arbiter over the three class heads.
Maintenance passes and scrubs share the TSB candidate and are offered only
while nothing ahead of them is. A
candidate is not eligible while an older operation to the same set is in S1
to S4 (``pipe_set_busy``). A class head is not eligible while its class has no
TSB entry under quota, the forward queue has no free slot, the response link
of its requester has fewer than two free flits, or the write-back buffer has
no free slot. Internal operations reserve the response flits and forward slot,
and a WAKE or a maintenance pass also a write-back slot. DONE and WAKE already
hold their entry, and a maintenance pass takes one of the entries kept for the
slice itself.

The arbiter keeps a signed deficit per class (``WEIGHT_W`` + 1 bits). A round
ends when no class with a waiting head has deficit left. The refill adds each
class's weight to its debt, or sets the deficit to the weight where nothing is
owed. When every class with deficit left is
blocked, the eligible class with the least debt is granted and charged as
well (in turn on a tie), so its deficit goes negative and the debt is repaid
from its later refills. A debt saturates at
-256. A class of weight zero is never charged.

``bbl_ingress`` ports toward the pipeline and TSB:

=======================  ===  ==================================================
port                     dir  meaning
=======================  ===  ==================================================
``s0_valid``             out  an operation is issued into S0 this cycle
``s0_op_*``              out  the operation fields listed above
``s0_set``               out  set index of ``s0_op_addr`` (for the hazard)
``pipe_set_busy_mask``   in   per candidate, set matches an op in S1 to S4
``tsb_op_valid``         in   TSB offers a DONE or WAKE operation
``tsb_op_*``             in   its fields
``tsb_op_ready``         out  taken this cycle
``amo_slot_valid``       in   the next S0 slot goes to an atomic's write pass
``amo_slot_addr``        in   its line address
``amo_slot_mask``        in   its words
``rel_tsb_valid``        in   S4 releases an unused TSB reservation
``rel_tsb_class``        in   of this class (``3`` is the internal pool)
``tsb_retire_valid``     in   TSB retired an entry
``tsb_retire_class``     in   charged to this class
``rel_fwd``              in   S4 releases an unused forward slot
``fwd_slot_free``        in   forward engine freed a slot
``rel_rsp_valid``        in   S4 releases response flits
``rel_rsp_link``         in   link 0 or 1
``rel_rsp_count``        in   0, 1 or 2 flits
``rsp_flit_sent``        in   2 bits, a flit is on a response link port
``rel_wb``               in   S4 releases an unused write-back reservation
``wb_slot_free``         in   memory unit freed a write-back slot
``slot_free_valid``      in   S4 frees an ingress slot
``slot_free_class``      in   its class
``slot_free_index``      in   its slot
``pay_rd_en``            in   S3 reads an ingress payload
``pay_rd_class``         in
``pay_rd_slot``          in
``pay_rd_data``          out  512 bits, valid in S4
``pay_rd_poison``        out  16 bits, valid in S4
``err_rsp_*``            out  none: illegal requests go down the pipe with
                              ``illegal`` set and are answered in S4
=======================  ===  ==================================================

Directory pipeline (``bbl_dir_pipe``)
-------------------------------------

S0 issues the tag and NRU reads. S1 compares tags, checks tag SECDED, asks the
TSB which ways of the set it holds (``tsb_held_ways``), chooses the victim
within the class's way mask, looks up the TSB by line address, and reads the
directory row of the set. S2 takes the entry of the hit way or the victim way
from the row and corrects it, and when it held a single-bit error that the
operation does not overwrite, S4 writes the corrected entry back. S3 decides the protocol action and issues the payload reads. S4 writes
tags, directory and NRU, performs the one data-array access and hands the
actions to the TSB, forward engine, data path and memory unit.

Two parts are modules of their own. In S1, ``bbl_dir_way_choice`` finds the
hit way, masks the ways by class, picks the victim (``bbl_victim_select``) or
checks the walked way (``bbl_maint_pick``) and registers the S1 way and the
victim tag. ``bbl_dir_set_hazard`` holds back every S0 candidate whose set
matches an operation in S0 to S3.

``bbl_dir_array`` keeps the 16 entries of a set in one row of a
``bbl_ram_1r1w`` with one write-mask lane per way. The read address is then
the S1 set, which comes from a flop, and the S2 way register selects the entry
from the row at the register file outputs, ahead of the SECDED decoder. The
way is known only at the end of S1, after the tag compares, the TSB lookup
and the victim choice, and when it addressed the register files it had to
reach the address pins of every file in the array within that cycle. A write
addresses the set in S4 and enables the lane of its way.

The write lanes of S4 are decoded in S3 and registered one-hot, one register
for the tag lane (the corrected way after a tag fix, else the operation's way)
and one for the directory lane and the fatal mark. The NRU bits written in S4
are also formed in S3. When the way was decoded in S4, its decoder drove
every lane of the directory row as well as the tag register files, and that
path missed the cycle.

Toward the TSB:

=======================  ===  ==================================================
port                     dir  meaning
=======================  ===  ==================================================
``s1_lookup_addr``       out  line address of the op in S1
``s1_lookup_set``        out  its set
``tsb_held_ways``        in   ways of that set held as line or victim
``tsb_match``            in   some entry holds the line (owner or waiter)
``tsb_match_owner``      in   an owner entry holds the line or its victim
``tsb_match_idx``        in   that entry (for the op's own entry check)
``s4_tsb_alloc``         out  S4 writes an entry (new owner or waiter)
``s4_tsb_idx``           out  for WAKE/DONE the op's entry; for REQ and
                              SCRUB the entry the TSB chose
                              (``tsb_free_idx``)
``tsb_free_idx``         in   lowest free entry, valid when reserved
``s4_tsb_waiter``        out  1 waiter on a line, 0 owner
``s4_tsb_set_waiter``    out  waiter on a set with no free way
``s4_tsb_fields``        out  op fields, ``count`` (5), ``wait_mem``,
                              ``has_victim``, ``victim_addr`` (34),
                              ``victim_way`` (4), ``way`` (4), ``wb_slot``
                              (3), ``write_mask`` (16), ``rvk_class_cpu``
``s4_tsb_done_rsp``      out  the DONE of this owner will answer the request
``s4_tsb_retire``        out  the op's entry (WAKE or DONE) retires
``s4_tsb_retire_idx``    out
``s4_tsb_way_free``      out  a walk clears the op's way, which wakes a set
                              waiter of ``s4_tsb_set``
``tsb_done_rsp``         in   ``done_rsp`` of every entry, read in S2 by a DONE
``tsb_pay_rd_en``        out  S3 reads a TSB payload
``tsb_pay_rd_idx``       out
``tsb_pay_rd_data``      in   512 bits, S4
``tsb_pay_rd_poison``    in   16 bits, S4
``s4_tsb_taken``         out  the entry is allocated taken (an atomic or a scrub
                              that reads now), so it is never offered
``s4_tsb_operand_*``     out  operand pair (64) and its poison (2), written with
                              a fresh entry when ``_valid``
``tsb_operand_rd_*``     out  S3 reads an atomic's operand by entry, data in S4
=======================  ===  ==================================================

Toward the forward engine, one job at most per operation:

=======================  ===  ==================================================
port                     dir  meaning
=======================  ===  ==================================================
``fwd_job_valid``        out  S4 enqueues a job (slot reserved in S0)
``fwd_job_kind``         out  0 multicast to ``sharers``, 1 split by owner
                              over ``mask``, 2 single message to ``dst``
``fwd_job_type``         out  forward message type
``fwd_job_addr``         out  line address
``fwd_job_mask``         out  words concerned
``fwd_job_sharers``      out  16-bit sharer vector (already excludes the
                              requester where the rule says so)
``fwd_job_owners``       out  16 x 4-bit owner table
``fwd_job_dst``          out  agent for a single message
``fwd_job_req``          out  requester agent for the header
``fwd_job_txn``          out  requester transaction
``fwd_job_htxn``         out  TSB entry the answers go to, zero for FwdWTfwd
``fwd_job_data``         out  512 bits, the request's data for FwdWTfwd
``fwd_job_poison``       out  16 bits, its poison
=======================  ===  ==================================================

Toward the data path, at most one response per operation, and the victim
read:

=======================  ===  ==================================================
port                     dir  meaning
=======================  ===  ==================================================
``s4_rsp_valid``         out  S4 sends a response (space reserved in S0)
``s4_rsp_type``          out
``s4_rsp_dst``           out  agent
``s4_rsp_txn``           out
``s4_rsp_addr``          out
``s4_rsp_mask``          out  words answered; data flits only for halves
                              that the mask touches
``s4_rsp_code``          out  error code for RspErr
``s4_rsp_src_array``     out  1 data from this cycle's data-array read,
                              0 from ``s4_line_data``
``s4_rsp_line_words``    out  words taken from ``s4_line_data`` although
                              ``s4_rsp_src_array`` is set (revoked words)
``s4_amo_read``          out  the old value of this response goes to the ALU
``s4_amo_*``             out  code, ``wide``, ``odd``, ``pair`` (3), operand
                              pair and its poison
``s4_amo_write``         out  the array write takes the ALU result pair
``s4_scrub_read``        out  this cycle's read is a scrub's re-read of the
                              word named by ``s4_data_wmask``
``s4_scrub_write``       out  the array write takes the word kept by the
                              scrub's read pass, if it still had an error
``scrub_end``            out  a scrub was dropped or wrote its word
``s4_line_data``         out  512 bits merged line written this cycle
``s4_line_poison``       out  16 bits
``s4_victim_valid``      out  this cycle's array read is a victim for
                              write-back slot ``s4_victim_wb_slot``
``s4_victim_mask``       out  words valid at home (not owned elsewhere)
``s4_victim_wb_slot``    out
=======================  ===  ==================================================

The data array (sixteen 39-bit word banks) is driven by the data path:
``s4_data_en``, ``s4_data_we``, ``s4_data_addr`` ({set, way}),
``s4_data_wmask`` (16), ``s4_line_data``, ``s4_line_poison`` from the pipe.
The data path encodes, writes, reads, checks and corrects in S5, and puts
response flits in S6 and S7 into the link FIFO chosen by ``dst[0]``. A victim
leaves the data path in S6, from registers.

Toward the memory unit:

=======================  ===  ==================================================
port                     dir  meaning
=======================  ===  ==================================================
``mem_rd_valid``         out  S4 misses: fetch this line for this entry
``mem_rd_addr``          out
``mem_rd_tsb``           out
``wb_alloc_idx``         in   lowest free write-back slot (reserved in S0)
``s4_wb_alloc``          out  S4 uses it for a victim
``s4_wb_addr``           out  victim line address
``s4_wb_dirty``          out  victim must be written to memory
=======================  ===  ==================================================

Transient-state buffer (``bbl_tsb``)
------------------------------------

An entry is free, an owner (of a line, with an optional victim) or a waiter
(on a line, or on a set whose permitted ways are all held). Age order is kept
in an age matrix of 496 pair bits, which gives the oldest member of a subset
in one cycle. It answers four queries in every cycle: the three wakeups below
and the offer. Every retirement, of an owner or of a replayed waiter, marks
up to three entries ready: the oldest waiter of either kind on its line, the
oldest on its victim line, and the oldest set waiter of its set that is on
neither line. Waking only set waiters when no line waiter exists stalls them,
because a woken set waiter that hits and retires would then wake nobody. A
walk pass that clears a way (``s4_tsb_way_free``) retires no entry, so it
marks the oldest set waiter of its set ready through the same set query. This
wakes a miss whose permitted ways were all retired or fatal, which no
retirement would ever wake. The line
and victim-line wakeups are each skipped while that line already has a ready
entry, so a younger waiter never replays ahead of an older one. A line can
have a ready entry and a holder at once, because a victim choice or a walk
pass can take the line after its oldest waiter was woken and before that
waiter replays. The waiter then replays behind the holder and waits again, so
the holder's retirement wakes it, or it replays after the holder has retired.
Either way it keeps its line, and its retirement wakes the next waiter. Ready entries
are offered to ingress as WAKE operations, oldest first. An owner entry whose
``count`` is zero, whose ``wait_mem`` is clear and whose victim has been
handed to the memory unit (``wb_ready`` sent) is offered as a DONE operation,
and DONE wins over WAKE. The offer query therefore runs on the DONE
candidates when there are any and on the ready entries otherwise. An entry
allocated with ``s4_tsb_taken`` set, and the entry of an atomic whose DONE
read its old value, stay taken and are never offered again. The write pass
of the atomic or scrub retires them.

The operands of atomics sit in a RAM of their own (32 entries of a word pair
and two poison bits, behind ``bbl_ram_1r1w``) beside the payload RAM. An
operand is written with a fresh entry and read by entry in S3.

=========================================  ======================
event                                      cycles after its cause
=========================================  ======================
woken entry offered as ready               3 after the retirement
payload write, ``fill_ready`` low          1 after the flit
new ``count``                              2 after the flit
DONE offered, at the earliest              2 after the flit that
                                           ends the count
``wb_ready``                               3 after the flit that
                                           ends the count
``wbd_*``                                  1 after the flit
``retire_valid``                           1 after S4
``sink_err_pulse``                         1 after the flit
=========================================  ======================

The lookup compares the S1 line with every entry. ``tsb_held_ways`` answers
in the same cycle, for the victim choice in S1. The match results
(``tsb_match``, ``tsb_match_owner`` and ``tsb_match_idx``) leave ``bbl_tsb``
from flops and answer for the previous cycle's ``s1_lookup_addr``, so the
pipe reads them in S2. ``tsb_match_idx`` names the owner entry when
``tsb_match_owner`` is set and is zero otherwise, because the pipe reads it
only together with ``tsb_match_owner``.

The entry read port shows the fields of the offered entry (``op_tsb``) in
the cycle of the offer: ``ent_kind``, ``ent_set``, ``ent_way``,
``ent_has_victim``, ``ent_victim_addr``, ``ent_victim_way``, ``ent_wb_slot``,
``ent_write_mask`` and ``ent_rvk_class_cpu``. The pipe takes ``ent_way``
with a DONE. The S4 fields are separate ``s4_tsb_<field>`` ports.

Storage that is read by index is kept in 32x46 register files with one row
per entry, so every depth is ``BBL_TSB_ENTRIES`` (32). Fields that are
compared or updated in every cycle stay in flops. A field written at
allocation is loaded through an enable decoded per entry, and a field read by
index from flops is an OR of the entries gated by a decoded or one-hot index,
so that neither becomes a shifter across the whole array.

A victim is always a line of its owner's set, so it shares the set and slice
bits of the owner's line, and only its tag is stored (``LINE_W - SET_LSB -
SET_W`` bits, 26 at ``SET_W`` 6). The set of an entry is read from its line
address (``SET_LSB`` is ``BBL_SLICE_W``), and each lookup and wake compare
tests the set and slice bits once for both the line and the victim.

======================  ==============  =============  ==========================
storage                 entries x bits  kept in        reason
======================  ==============  =============  ==========================
line and victim tag     32 x 60         flops          compared with the S1
                        at ``SET_W`` 6                 lookup and the retired
                                                       entry in every cycle, and
                                                       with a response flit
way and victim way      32 x 8          flops          give the held ways of the
                                                       S1 set in every cycle
state, ``count`` and    32 x 15         flops          updated or compared in
flags                                                  every cycle
age matrix              496 pair bits   flops          queried in every cycle
write mask              32 x 16         flops          read by the fill in the
                                                       cycle its index arrives
write-back slot         32 x 3          flops          read for ``wb_ready``
``done_rsp``            32 x 1          flops          read by the pipe in S2
offered fields          32 x 149        register file  read only for the offer
                                                       and the entry read port
retired fields          32 x 62         register file  line, victim tag and class,
                        at ``SET_W`` 6                 read at retirement for the
                                                       wake stage and
                                                       ``retire_class``
sink fields             32 x 20         register file  copy flag, write mask and
                                                       write-back slot, read
                                                       with a response flit
atomic operand          32 x 66         register file  read by entry in S3
payload                 32 x 528        register file  read by entry in S3
======================  ==============  =============  ==========================

The offered fields are the request fields (``type``, ``src``, ``txn``,
``mask``, ``amo``, ``slot`` and ``has_slot``), the line and class, and copies
of the fields shown at the entry read port, 149 bits at ``SET_W`` 9 in four
register files. The fields that the slice uses (the request fields, line,
class and way, 78 bits) sit in the lowest two, and the upper two drive only
ports that the slice leaves open. The TSB chooses each offer a cycle ahead:
from the next state of every entry it picks next cycle's DONE or WAKE,
registers the choice and reads that entry's fields in the same cycle. The fields
therefore appear with the offer, and every cycle count in the event table is
the same as with the fields in flops. An entry allocated in the cycle of the
choice becomes the youngest, so it is picked only when no other entry is a
candidate. Its fields are not yet readable, so they are kept for one cycle in
a bypass register. The register file is read in every cycle, because it does
not hold its output.

The candidates are taken from the next state of every entry before the S4
retirement and write are applied, because the S4 entry index arrives late in
the cycle. The pipe retires only an offered entry and writes only a free or an
offered one, so neither entry was a candidate. The written entry is then added
as a DONE candidate of its own when it owns the line with nothing left to
wait for and is not taken. A rewritten entry keeps its age in the query, and a
fresh one is the sole candidate when no other entry is a DONE candidate. The
bound TSB checker asserts both rules of the pipe (``alloc_free_or_taken``,
``retire_taken``).

The write mask stays in flops because the fill port applies it in the cycle
a beat arrives, and no earlier index of that beat is known to the TSB.

The wake stage reads the line, victim tag and class of the retiring entry
from the retired-fields register file at ``s4_tsb_retire_idx``, so they
appear in the cycle after the retirement, when the wake compares need them.
An allocation never shares that cycle with a retirement, so the read needs no
bypass.

The wake stage registers the entries it picks (``wake_pend_reg``), and they
turn ready one cycle later, two cycles after the retirement. The register
keeps the three wake queries and the offer query of the age matrix in
separate cycles. Without it, the register file read, the compares with every
entry, both queries in series and the fields read address formed one path,
which missed the clock after detailed placement. A picked entry keeps its
waiting state for that cycle, so the next wake stage must treat it as
ready. It is not a member of any wake query, and it counts as a ready entry
of its line when the line and victim wakeups are checked. A second retirement in the
next cycle therefore never picks it again, which would lose a wakeup, and
never wakes a younger entry on its line, which would reorder them. Every
pick lies in the set of its retired entry, so only two retirements of one set
in consecutive cycles can meet. The slice's pipe spaces the operations of
one set (``pipe_set_busy``), but the TSB does not rely on that. The pick
always lands, because a waiting entry is never offered and so is neither
retired nor rewritten while its pick is held. The rules that order wakeups
and offers are unchanged, and only the wakeup row of the event table moves.

The response sink takes every flit from the response-plane ejection link in
the cycle it arrives. ``htxn`` selects the entry. In that cycle the flit's
line address is compared with the entry's line and victim tag in flops, and
the entry's sink fields are read from the register file. The flit and the
result of the compare are registered, and the flit is checked against the
entry's state and count in the next cycle, which is the cycle its payload
write and count decrement are applied. The compare is made in the cycle of the
flit, because behind the register file read it left too little of the next
cycle for ``fill_ready`` and ``wbd_valid``. A flit
whose line address is the entry's victim goes to the write-back slot of the
entry, merged under its mask; any other goes to the entry's payload, merged
under its mask less the entry's ``write_mask``. The count is decremented once per message, on the flit
of the last half that the message mask touches. When a victim's count reaches
zero the TSB tells the memory unit (``wb_ready``, ``wb_ready_slot``).

The fill port writes one half-line beat into the payload, merged under the
words not in ``write_mask``, and clears ``wait_mem`` on the second beat. The
sink has the payload write port first, so ``fill_ready`` is low in the cycle after a flit that writes revoked words into the payload. RspInvAck carries ``half`` 0, and a flit whose mask
touches neither half is an error (``sink_err_pulse``).

A write-back slot is complete when both the victim data (``victim_valid``,
exactly once per allocation, even with an empty mask) and ``wb_ready`` have
arrived. Recalled words mark the slot dirty. A line evicted again while its
first write-back waits for its B response is written after it, and fetches are
served from the newest slot.

=======================  ===  ==================================================
port                     dir  meaning
=======================  ===  ==================================================
``rsp_valid``            in   response flit from the ejection link
``rsp_flit``             in   348 bits
``wbd_valid``            out  recalled words for a write-back slot
``wbd_slot``             out
``wbd_half``             out
``wbd_mask``             out  8 bits
``wbd_data``             out  256 bits
``wbd_poison``           out  8 bits
``wb_ready``             out  victim of this slot complete
``wb_ready_slot``        out
``fill_valid``           in   fill beat
``fill_tsb``             in
``fill_half``            in
``fill_data``            in   256 bits
``fill_poison``          in   8 bits
``fill_ready``           out
``op_valid``/``op_*``    out  DONE or WAKE offered to ingress
``op_ready``             in
``retire_valid``         out  an entry retired (for quotas)
``retire_class``         out
=======================  ===  ==================================================

Forward engine (``bbl_fwd_engine``)
-----------------------------------

A queue of ``FWD_JOBS`` (8) jobs. A multicast job sends one FwdInv per set bit
of ``sharers``, lowest first. A split job sends one message per distinct owner
among the words of ``mask``, carrying exactly that owner's words, lowest word
first. A single job sends one message. One message leaves per cycle when the
forward link holds a credit, and a FwdWTfwd message is one flit per half-line
it touches. ``fwd_slot_free`` pulses from a flop in the cycle after a job
finishes, so ingress may see a slot free one cycle late but never early.

The data and poison of a FwdWTfwd job are kept in a RAM of ``FWD_JOBS`` lines
behind ``bbl_ram_1r1w``, in the slot that moves with the job queue. The head's
slot is read one cycle ahead, so a FwdWTfwd job waits one cycle only when it
was enqueued in the cycle its slot was read, that is into an empty queue or
behind a job that finished in that cycle.

Jobs are read only at the head, so both stores are register files. Their
depth is ``FWD_JOBS``, the number of forward slots that ingress hands out, so
a job never finds the queue full.

======================  ==============  =============  ==========================
storage                 entries x bits  kept in        register files
======================  ==============  =============  ==========================
job fields              8 x 155         register file  four 32x46
                                                       (``bbl_ram_fifo``), 8 x 95
                                                       in three with ``ACC_EN`` 0
FwdWTfwd data, poison   8 x 528         register file  twelve 32x46, only with
                                                       ``PRED_EN``
job bypass register     1 x 155 (95)    flops
progress of the head    1 x 17          flops
======================  ==============  =============  ==========================

Data path (``bbl_datapath``)
----------------------------

Merge, SECDED and response assembly as above, plus ``victim_data`` (512),
``victim_poison`` (16), ``victim_mask``, ``victim_slot``, ``victim_valid`` to
the memory unit in S6, and the two response links. It reports
``rsp_flit_sent`` and the corrected and uncorrectable counts.

The corrected words of a victim are registered with its valid bit, slot, mask
and poison at the port, so the memory unit takes the victim two cycles after
its S4 read. The SECDED correction of the read takes most of S5 and would
otherwise leave too little of the cycle for the wire to the memory unit.

Each response link (``bbl_rsp_links``) holds ``RSP_FIFO_DEPTH`` = 17 flits
ahead of a ``bbl_credit_tx``. A message takes one row of a ``bbl_ram_fifo``
without bypass, so both flits are written in the cycle the message arrives.
Every message has at least one flit, so 17 rows always hold the 17 reserved
flits. A row keeps the masked line once and the header fields once, and the
links build each flit's header as it leaves. The source node, ``req`` (a copy
of the destination) and ``htxn`` (zero) are not stored.

==============  ====  ========================================================
row field       bits  meaning
==============  ====  ========================================================
data            512   masked words of both halves
poison          16    masked poison of both halves
header fields   68    ``type`` (5), ``dst`` (4), ``txn`` (5), ``addr`` (34),
                      ``mask`` (16), ``amo`` (4)
first high      1     the first flit carries half 1
two             1     the message has two flits
==============  ====  ========================================================

The 598-bit row fills exactly thirteen 32x46 register files per link. A flit
is sent in S6 at the earliest, the cycle after S5 writes it. The register file
shows a row one cycle after its write, so when a message arrives at an empty
link (or at one whose last row leaves in that cycle), its first flit is sent
from a copy in flops (the fields, flags and the first half, 334 bits). S5
hands over at most one message per cycle, so both links share one copy, which
is taken in every cycle. A second flit is sent from the row, one cycle later.

Each link registers the flit it sends, and the flit is on the slice port in
the next cycle. The valid flop also drives ``rsp_flit_sent``, so no output of
the data path depends on ``m_rsp_credit`` or ``rst`` in the same cycle. The
valid flop takes the slice's port reset (``port_rst``) as well as the unit
reset, so it falls with the other transfer outputs of the slice.

The S5 registers of the response, the victim and the atomic, the S6 victim
registers, and the stage registers of the ALU, take their inputs in every
cycle without an enable,
because each is read only in the cycle after it is written, under its own
valid bit. The write data of an atomic's or a scrub's write pass is chosen as
one word pair before it is spread across the line. A scrub's read pass takes
its word through the mux that picks the atomic's old pair, because the two
are never in S5 together, and its S5 takes no words from the line.

The depth covers the reservation loop of ingress. A place is taken at
selection, two per operation, and is given back when S4 releases an unused
flit or in the cycle after the flit is on the port, two cycles after it is
sent. One-flit answers issued to one link in every cycle therefore hold 13
places (two for the five cycles to S4, then one for three cycles), and
ingress admits an operation only while at most 15 places are taken. Because
ingress counts a place as taken until its flit has left the port register,
its count never falls below the flits that the link still holds, and it
exceeds them by at most the one flit in the port register. With 16 rows the
requests of a full link would wait that cycle for their places. The
seventeenth row admits an operation in every cycle in which 16 rows and a
place given back in the cycle after the flit is sent would admit it, and the
rows fit the same 32x46 register files.

A masked write reads the banks outside its mask in the same access, so the
read pass of an atomic can write revoked words and read the others at once.
Response words named in ``s4_rsp_line_words`` are taken from ``s4_line_data``
instead of the array, and errors are counted only in the words that were read
and used.

The atomic ALU (``bbl_amo_alu``) has two pipeline stages of its own, each with
one 32-bit carry chain, so that each half of a 64-bit add or compare has a
whole cycle. The first stage works the low words, the second the high words
and the result. A 32-bit operation runs as a 64-bit one on its word extended
by sign (min, max) or by zero. The old pair is taken from the response words
in S5 and registered, and the result pair leaves the ALU in the cycle of the
write pass's S4, where it replaces the write data of every word pair. A
poisoned old value comes back unchanged with its poison, and a poisoned
operand poisons the result.

Memory unit (``bbl_mem_unit``)
------------------------------

A 32-deep queue of fetches, a 16-entry read tracker (AXI ID = tracker index),
eight write-back slots and the AXI master. A fetch that matches a write-back
slot is served from the slot through the fill port. A slot is written to
memory when ``wb_ready`` arrives for it and the victim was dirty, and freed at
the B response (or at once if clean). AXI error responses poison the fill and
are reported on ``axi_err_valid`` with the address.

Storage that is read by index is kept in register files (32x46, one read and
one write port). Slot addresses and slot state stay in flops, because they are
compared in every cycle.

=======================  ==============  =============  ========================
storage                  entries x bits  kept in        size set by
=======================  ==============  =============  ========================
fetch queue              32 x 39         register file  one fetch per TSB entry,
                                                        since S4 is never
                                                        stalled
read tracker entries     16 x 39         register file  ``BBL_AXI_READS``
R beat buffer            2 x 269         flops          one beat per cycle with
                                                        ``rready`` from the
                                                        buffer count
victim words             8 x 528         register file  ``BBL_AXI_WRITES``
recalled words           16 x 264        register file  ``BBL_AXI_WRITES``, two
                                                        halves
last writer per word     8 x 16          flops          read with every half
slot addresses           8 x 34          flops          compared every cycle
W order queue            8 x 3           flops          ``BBL_AXI_WRITES``
=======================  ==============  =============  ========================

The R beat buffer stays in flops because a RAM-backed queue keeps a bypass
register of the full width, which would save only one of its two entries.

The fetch queue is a ``bbl_ram_fifo``. The read tracker reads the entry of
next cycle's head beat a cycle ahead, by the ID of the arriving beat or of
the second beat in the buffer. An entry is written only while no beat of its
ID can arrive, so that read never meets a write.

Victim words and recalled words go to separate RAMs, because both can arrive
in one cycle. Each word and its poison bit form one 33-bit lane. A flag per
word records which write came last, and a recalled word wins a tie, so a read
returns the newest copy of every word. A read returns one merged half-line in
the next cycle, and the fill and the W channel share the read port:

- The fill reads the half that it will offer in the next cycle, and only when
  the slot will then be complete. It has the port first.
- A W beat is read in the cycle before it is offered, and its data is held in
  flops while ``wready`` is low. When the fill takes the port, the W beat is
  read one cycle later.

No word of a slot may be written after its ``wb_ready``, and ``wb_ready`` must
come at least one cycle after the last victim or recall write of the slot.
The TSB sends ``wb_ready`` two cycles after the last ``wbd_*`` and, for a
victim without recalled words, two cycles after S4, which is the cycle the
victim leaves the data path. The slice therefore registers ``wb_ready`` and
``wb_ready_slot`` once more on the way to the memory unit, so a read of a
complete slot never meets a write of its row. Bound assertions check that no
complete slot is written, that ``wb_ready`` follows the victim write and that
no read meets a write.

Maintenance walk (``bbl_maint_walk``)
-------------------------------------

Each slice has one walker. A ``maint_start`` pulse loads the operation and the
last line, and the walker steps through the lines homed at the slice from the
first one at or after ``maint_base``, four line addresses at a time, so that it
meets each set once with the lowest tag of the range in that set. It stops
after ``SETS`` sets or at the first line past ``maint_last``. For the set in
hand it keeps the first and last tag of the range in two registers
(``tag_first``, ``tag_last``), written one cycle before the set's first pass
so that the tag compares in S1 start at flops.

A pass is an ``OP_MAINT`` operation with type ``BBL_MSG_MAINT``, class 3,
requester 0, the set in its address, the operation (FLUSH 1, INVALIDATE 2) in
its ``amo`` field and the way it checks in its ``way`` field. It enters ingress on
the TSB candidate in any cycle that the TSB offers no DONE or WAKE, and it
reserves a forward slot, two response flits on link 0 and a write-back slot
like a WAKE. The walker has one pass in flight and at most two TSB entries,
which leaves two of the four internal entries for other internal operations.

In S1 the pass looks at its own way only, in place of a victim, and takes it
when it is valid with a tag inside ``tag_first`` to ``tag_last``. A pass
replayed as a WAKE takes its way only while the way still holds the line it
slept on. A FLUSH skips a fatal line. An INVALIDATE also takes a retired way,
whatever its address. A way with an uncorrectable tag is left to the tag
retirement, which replays the pass. The walk is not on a throughput path, so
one way per pass keeps the S1 check to one tag mux, two compares and the hit
bit of the way, and a set takes 16 passes.
The directory is read at the pass's way, and S3 decides with the entry:

========================================  ===================================================
way                                       action
========================================  ===================================================
not taken                                 the walker moves to the next way
held by a TSB owner                       the pass waits in a TSB entry on that line and is
                                          replayed as a WAKE when the holder retires
retired, or a fatal line (INVALIDATE)     the tag is cleared and the fatal mark dropped, with
                                          no message and no write-back
Valid and clean                           FLUSH leaves it, INVALIDATE clears the tag
dirty, Shared or Owned                    handled as a victim: FwdInv to every sharer,
                                          FwdRvkO split by owner, the line to a write-back
                                          slot (written when dirty or owned), and an owner
                                          entry whose line and victim are both this line
========================================  ===================================================

A pass waits only on a way held by an owner entry, not on waiters of the
line, so it can take a line whose oldest waiter has been woken and has not yet
replayed. That waiter stays ready, and the TSB wakes no other waiter of the
line until it has replayed (see the TSB's wakeups above).

A sleeping pass can itself be such a waiter. A miss may then put another line
of the range in its way before the pass replays, with the pass's line as its
victim. The pass's own entry holds back the wakeups of its line, so the
replayed pass does not take the new line onto that entry. It finds its way
without its line, retires its entry, which wakes the next waiter of its line,
and the walker moves on. The new line was fetched during the walk, so it
needs no flush.

The DONE of that entry finishes the line. An INVALIDATE clears the tag. A FLUSH
writes the directory entry Valid, clean, with no sharers or owners, and stores
the recalled words, because the sink writes the recalled words of a FLUSH entry
(``copy_victim``) into the TSB payload as well as into the write-back slot. A
request to the line waits behind the entry from the first pass to the DONE,
as it would behind a victim.

Every pass reports in S4 to the walker (``maint_report_valid``) and says
whether it went to sleep in the TSB (``maint_report_sleep``). The walker then
issues the pass of the following way, moves to the next set after way 15, or
waits for the WAKE's report. When the last set is done it waits until its entries have
retired and until every write-back slot that was live in that cycle has been
freed (``wb_slot_live`` from the write-back buffer). This covers the walk's
own write-backs and victims of the range that requests evicted during the
walk. The mask of slots it waits for holds only slots that were live, or
being allocated to a pass of the walk, in the cycle before. Only then does it
clear ``maint_busy`` and pulse ``maint_done``, so that the flushed words are in
memory when software sees ``DONE``.

A pass that is replayed after a tag correction or a fatal directory entry
sends no report, and its replay reports in its place.

Fatal lines and retired ways
----------------------------

An uncorrectable directory entry is found in S2 for the hit line or the
victim. S4 then writes the entry back correctly encoded with only its
``FATAL`` bit set, sets the way's bit in the fatal mark RAM, and replays the
operation. The marks (one bit per way) are read with the tags in S0, because
the victim is chosen in S1, before the directory entry is selected. A way is
fatal while its mark is set and its tag is valid.

``bbl_tag_array`` keeps the tags, the NRU bits and the fatal marks of a set in
one row of a ``bbl_ram_1r1w`` with a bit write mask. A row is 16 SECDED-coded
tag entries, then 16 NRU bits, then 16 marks (576 bits at 64 sets), so the NRU
bits and marks fill the spare columns of the tag register files and take no
flops. The tag, NRU and mark writes of S4 all address the set of the operation
in S4 (``wr_set``) and share the write port in one cycle, each under its own
part of the mask. The reset walk writes whole rows of zeros.

Every way of the row read in S0 gets its own ``bbl_secded_syndrome`` in S1.
The lowest way with a single-bit error is picked for the scrub, and only that
way passes through one ``bbl_secded_correct``.

An uncorrectable tag is found in S1. S4 writes the reserved entry, valid 0
with every tag bit set, correctly encoded over the way, through the port that
writes corrected tags, and the operation is replayed. A way is retired while
its tag holds that entry. The reset walk and a cleared way hold tag 0, so the
two never meet.

Fatal and retired ways are left out of victim choice. A retired way never hits
because its valid bit is clear. A hit on a fatal line is answered with the
usual response type for the request's mask, with the data taken from the line
data and every word poisoned (``rsp_poison_all``). Writes are dropped, a ReqWB
gets FwdWBAck, and no forward is sent. Each error is therefore logged once.

A DONE that meets a fatal line cannot tell from the directory which words its
first pass and the former owners have already sent. The first pass of a
request that waits therefore stores ``done_rsp`` in its entry, set when the
completion is to answer the request. That is the case for a write, an atomic,
and a ReqO or ReqOdata that waits only for FwdInv acks. It is clear for a ReqS,
whose home words went out with the first pass, and for a ReqO or ReqOdata
whose words a CPU cluster answers, because a CPU cluster owns the whole line.
A fatal DONE answers the whole mask, poisoned, only when ``done_rsp`` is set.

Slice reset
-----------

``bbl_slice`` registers ``rst`` for its own logic (``rst_reg``) and once more
for each unit (``rst_ingress_reg``, ``rst_tsb_reg`` and so on), so no unit
takes the port to its control flops and each unit's reset tree starts at a
flop of its own. The copies are equal flops, so they carry the ``keep``
attribute to stop synthesis from merging them. With one flop for the whole
512 KiB slice, the buffer tree of its fanout cost the full-size synthesis
86 ps on the path into the TSB. The units enter and leave reset one cycle
after the port. The transfer outputs of the slice (``valid``,
``tx_ready``, ``rx_ready`` and credits on the links, ``awvalid``, ``wvalid``,
``arvalid``, ``bready`` and ``rready``) are also gated with the port's
``rst``, so they are low from the first cycle of reset. The response links
and the memory unit hold their own port flops and take the port's ``rst``
for them on a second reset input, ``port_rst``. In the cycle after
the port falls the units are still in reset, so every link is still down and
nothing is accepted. Hold ``rst`` for at least two cycles.

Register-side ports of the slice
--------------------------------

``bbl_slice`` has a group of ports toward ``bbl_regs`` for error injection,
maintenance walks, error locations and the per-class counters. The
injection fields come straight from ``ERR_INJECT``. A flip written in cycle
*T* is reported by a one-cycle pulse on ``inject_applied`` in cycle *T* + 2,
and ``bbl_regs`` clears ``ARMED`` at the end of that cycle. The tag and
directory arrays flag their flip in the cycle of the write, and the slice
passes the flag through two flops. The data path flags its flip from a flop in
cycle *T* + 1, because the flag depends on the write mask, which arrives late
in the cycle, and the slice registers it once more.

The enable that the slice gives the arrays is ``inject_armed`` held low by
either of its two flops. In cycle *T* + 1 the data path does not yet see the
slice's enable fall, so it gates its own array with a flop that is set by the
flip and cleared once the enable has fallen. An injection therefore flips
exactly one write, also when writes of the chosen word come back to back.
``bbl_regs`` counts a pulse that meets an arming write of either of the two
cycles before as the report of the old injection, because a new injection is
reported three cycles after its arming write at the earliest.

=======================  ===  ==================================================
port                     dir  meaning
=======================  ===  ==================================================
``inject_armed``         in   an injection is armed for this slice
``inject_array``         in   data 0, tag 1, directory 2
``inject_double``        in   flip ``inject_bit + 1`` as well
``inject_bit``           in   7 bits, bit of the stored code word
``inject_word``          in   data word, or tag way
``inject_applied``       out  one-cycle pulse, the armed array wrote the
                              flipped code word two cycles before
``maint_start``          in   one-cycle pulse, start a walk
``maint_op``             in   FLUSH 1, INVALIDATE 2, valid with the start
``maint_base``           in   34-bit line address of the first line
``maint_last``           in   34-bit line address of the last line
``maint_busy``           out  a walk is running
``maint_done``           out  one-cycle pulse, the walk ended
``tag_err_set``          out  set of the tag error, with ``tag_*_pulse``
``tag_err_way``          out  lowest uncorrectable way, else the corrected one
``dir_err_set``          out  set of the directory error, with ``dir_*_pulse``
``dir_err_way``          out  its way
``dir_err_addr``         out  line address of the entry (hit or victim line)
``tag_err_syndrome``     out  8 bits, syndrome of that tag in the log format
``dir_err_syndrome``     out  8 bits, syndrome of that directory entry
``data_err_index``       out  {set, way} of the logged data error
``count_lookup``         out  S4 first pass of a legal request
``count_retry``          out  S4 pass of a replayed waiter
``count_src``            out  requester of that operation
``count_hit``            out  the line was present at that pass
=======================  ===  ==================================================

Every output of this group leaves from a flop. The tag error events and
their set, way and syndrome come out one cycle after S1, the directory error
events and their fields one cycle after S2, and the counter events with S4,
decided in S3. The illegal-request pulse and the AXI error are registered
once in the slice. ``bbl_regs`` samples each event together with its fields,
so the extra cycle changes nothing that software reads.

The per-class counters live in ``bbl_class_counters`` beside the error log. They
take the S4 events above and the headers of the slice's own forward and
response injection links. A forward message is counted on its first flit,
and a response message is counted as an error once, on its first poisoned
flit or on its RspErr flit.

Accelerator cache
-----------------

``bbl_acc_cache`` runs every operation through a three-stage pipeline. In P0
``bbl_acc_issue`` picks one operation and reads the tags and word states of
its set. The order is the reset walk, an install, a forward, a write-through
re-send, a buffer write-out, a ``CTRL.FLUSH`` set visit, and then the epoch
sweep and datapath requests in turn. In P1 ``bbl_acc_lookup`` decides the
protocol action, writes tags and states, reads or writes the data array,
reads the write-coalescing buffer and the write-back copies, and allocates
MSHR entries. In P2 ``bbl_acc_finish`` builds the completion word, the atomic
result, the install row, the predicted forward flit and the response job from
the rows read in P1, and a request header is queued.

``bbl_acc_lookup`` contains three units, one for each group of operation
kinds:

===================  ==========================================================
Unit                 Decides
===================  ==========================================================
``bbl_acc_access``   loads, stores, atomics, buffer flushes and write-through
                     re-sends, from the configuration word and its prediction
                     fields
``bbl_acc_line``     installs, the flush walk, the set walk and the state
                     change of a forward, with every tag and state write and
                     the P2 register
``bbl_acc_reply``    the answer to a forward, its response job for P2 and the
                     data-array write row
===================  ==========================================================

``bbl_acc_line`` takes the hit, the word states, the victim and the flush
walk's way from ``bbl_acc_match``, and ``bbl_acc_reply`` takes the answer to a
forward (response job, state change, write-back copy update) from
``bbl_acc_snoop``. Only one operation is in P1, so the access unit leaves every
shared field (array enables, buffer read, request and completion) idle unless
its own kind is in P1, and the line unit starts from those values.

A deferred forward is held in ``bbl_acc_fwd`` until its MSHR entry retires
after the install, which has already run the entry's atomic or merged its
buffered stores. It then issues as a forward, which the issue stage takes
ahead of datapath requests. It does not wait for a datapath request that
waited for the same install, and such a request that issues after the answer
finds the words gone and requests them again.

The MSHR searches its entries in P0 for the line that the issue stage picks
(``p0_line``) and keeps one line match and one pinned-set match per entry for
P1. The lookup then reads the entry's kind and masks and the pinned ways of
the set from flops. An entry allocated in the same cycle is matched on the
line it is allocated for, and an entry that retires in that cycle drops out
in P1 by its valid bit, so the result in P1 is the one a search in P1 would
give. The MSHR checker compares the two in every cycle. A miss allocated on
a hit pins the way of its line, and no other install takes that way. A
forward answer or the sweep can still empty it before the fill, so the
entry's own install takes the pinned way as its only victim. The MSHR also
keeps its own copy of the P1 entry index, and it registers the header of each
response flit from ``s_rsp_flit`` beside the cache's flit register. The
payload goes from that register to the datapath queue and to the MSHR line
buffer. Every output of ``bbl_acc_mshr`` therefore leaves a flop, and no path
crosses the unit from an input to an output.

The P0 search also counts the entries that pin a way of the set, and a flag
is registered when three or more do, an allocation in the same cycle
included. The flag clears ``free_any`` in P1, so a datapath request or buffer
write-out that would start a miss in that set is rejected and tried again, as
when every entry is busy. An entry that retires between P0 and P1 still
counts, which delays such a miss by a cycle. An install of an entry without a
pin therefore always has an unpinned way to take, and it waits only for
request space and a write-back slot.

An install, a buffer write-out, a flush set visit and an atomic write data or
make a write-back copy in P2, so the issue stage leaves P1 empty behind each
of them. A data-array read in P1 therefore never comes with a write, which
lets the array merge a write that is still in its write register from that
register alone, and a write-back copy is never read in the cycle it is
written.

Storage
~~~~~~~

The data array and the tag and state arrays sit in register files behind
``bbl_ram_1r1w``. Every other array holds eight entries or fewer and is kept
in flops by the same wrappers. Each line of data is held once. The request
queue holds headers only, and the data of a ReqWB or a write-through is read
from the write-back copy or the coalescing buffer entry when the header
leaves the queue.

=======================  ===============  ==============  ==========================
storage                  entries x bits   kept in         read
=======================  ===============  ==============  ==========================
data array               256 x 528        register file   by set and way in P1
tags, word states        64 x 112,        register files  by set in P0
                         64 x 256
replacement bits         64 x 3           flops           by set in P1
MSHR line buffer         8 x 528          flops           by entry in P1
MSHR install fields      8 x 49           flops           by the entry chosen in P0
MSHR lines and masks     8 x 154          flops           compared with the P0 line
buffer data              8 x 512          flops           by entry in P1, one word
                                                          written per store, and by
                                                          the request queue
buffer lines and masks   8 x 52           flops           compared every cycle
write-back copies        16 x (4 x 33)    flops           one bank per word, each
                                                          word by its own copy, and
                                                          whole by the request queue
datapath payload         8 x 70           flops           next issue entry
request queue            8 x 65           flops           head
response job queue       4 x 632          flops           head
forward queue            4 x 331          flops           head
forward injection queue  2 x 612          flops           head, ``PRED_EN`` 1 only
deferred forwards        8 x 82           flops           by ready entry
=======================  ===============  ==============  ==========================

The datapath payload (line, store data, atomic code) is read one cycle ahead
at the next issue pointer, so the entry that issues is at the RAM output. An
entry written in the cycle it is read ahead is kept in a bypass register for
that cycle, as in ``bbl_ram_fifo``. The MSHR install fields (epoch, buffer
entry, datapath entry, atomic code, operand and word) are read by the entry
that P0 picks for an install or a re-send, and are at the RAM output in P1.
An entry is never picked in the cycle it is allocated.

Queues
~~~~~~

P1 claims a place in a queue before it pushes in P2, counting the queue, the
push in P2 and, for the request queue, a retry taken in the same cycle. One
push per cycle while the link sends one message per cycle needs three places:
the head that leaves in the cycle, the push in P2 and the push that P1
decides. The request queue has a fourth place for the retry, and the response
job queue a fourth that keeps P1 going while the head job sends its second
flit. The request queue has four more places, one for the ReqWB of each
write-back slot. A request or a retry is taken only while fewer than four
headers are queued. Only an install or a flush walk, whose ReqWB holds a slot,
uses the deeper bound, which a flop selects as the operation enters P1. A slot
is freed by the FwdWBAck or RspErr that answers its ReqWB, so at most four
ReqWBs are queued and an install that has a slot always finds a place. An
install is then never held up by request credits, which the home may keep
until a forward deferred on that install has been answered. The forward queue
takes every flit that the link has a credit for, so its depth is
``BBL_FWD_CREDITS`` (4). The forward injection queue takes only predicted
forwards, at most one per read miss or buffer write-out, and has two places. A
P1 operation that finds no place waits or is retried, as for any other
resource.

A request that finds the request queue and its fetch stage empty and the
send stage free goes from P2 straight into the send stage, with the data that
P2 read, and is on the link in the next cycle. Any other request queues its
header (type, line, mask, transaction, data source and buffer entry). A
header leaves the queue for a fetch stage, which reads its write-back copy or
coalescing buffer entry through the second read port of that array. The next
cycle the flit is built from the header and the row and is held in the send
stage until the link takes it, and one flit can leave in every cycle. The
data cannot change while the header waits. A write-back copy is freed only by the FwdWBAck or
RspErr that answers its ReqWB, and a store to a buffer entry in flight is
refused until the install that answers its write-through releases it. A
write-back copy is written in the cycle its header is queued, and the fetch
stage reads it at the earliest one cycle later.

Every flit output (``m_req_flit``, ``m_rsp_flit``, ``m_fwd_flit``) and its
``valid`` come from the send stage of its queue, one ``bbl_send_stage`` each.
A send stage is a valid and a flit register behind a credit sender, which
spends a credit in the cycle the stage is loaded, so each flit leaves one
cycle after its credit is spent. ``s_apb_prdata`` and ``s_apb_pslverr`` are registered in every
cycle of an APB transfer before its last, which APB allows because the
address is held from the setup phase, so a read returns the value of the
register one cycle before the transfer ends. ``s_dp_ready``, the forward
``rx_ready``, ``quiesce_ack`` and the ``m_dp_`` outputs come from flops. The
registered ``s_dp_ready`` takes a ``CTRL.FLUSH`` start into account one cycle
ahead, so it is low in the first cycle of the flush. Two inputs still gate
outputs directly: ``rst`` holds every ready and ``tx_ready`` low from the
first cycle of reset, and ``quiesce_req`` closes ``s_dp_ready`` in the cycle
it rises, because no datapath request may be taken while it is high.

With ``PRED_EN`` 0 the forward injection queue, the prediction fields of
``CONFIG`` and the P2 target of a predicted forward are not built, and the
lookup never chooses a predicted forward or ReqWTfwd.

Synthesis
~~~~~~~~~

``syn/unit_timing.sh bbl_acc_cache`` synthesizes the default build alone,
with the ASAP7 macros selected, and times it at the slow corner with only
data pins timed. A macro counts as one cell. The area is the sum of the cell
and macro areas that Yosys reports, without halos or placement.

=================  =======  ======  ======================  ==========  ============
build              cells    flops   macros                  area (um2)  setup slack
=================  =======  ======  ======================  ==========  ============
``PRED_EN`` 1      162,685  28,797  18 x 128x64, 6 x 64x64  28,966      +595 ps
=================  =======  ======  ======================  ==========  ============

The arrays of eight entries or fewer would otherwise take 94 32x46 register
files. Each of them is 102 square microns and takes about 349 square microns
of floor with a 4 um halo. Note that a ``bbl_ram_fifo`` built in flops keeps
the wrapper's read register and its bypass register, so the response job,
forward and forward injection queues carry 3,150 bits of such registers.

Translation unit (``bbl_mesi_tu``)
----------------------------------

The translation unit has an MSHR of eight entries (``ENTRIES``), and the
index of an entry is the ``txn`` of its request. An L2 request waits at the
head of a two-entry request stage until it finds a free entry and no entry
holds its line, and its request flit leaves in the same cycle as the entry is
allocated. The second entry catches the request that the registered
``s_l2req_ready`` lets in while the head still waits, so the port takes one
request per cycle as long as the head leaves in every cycle. A GetS or GetM entry collects the response flits in its line of
the line buffer and hands the whole line to the L2 once every word has
arrived. A PutM entry keeps its line in the line buffer through the
write-back window, until FwdWBAck or RspErr closes it, and then answers the
L2 with PutAck. Responses to the L2 leave one at a time through the L2 response
register.

Forwards pass through the forward queue and are decoded one per cycle against
the MSHR. At most one live entry holds a line, so each lookup result is an OR
of the entry matches gated by that entry's flag. An owner forward that meets a
pending GetS or GetM is deferred in its entry, one per entry, and replayed
after the data has reached the L2. A forward that needs the L2 goes through
the dispatch stage to the L2, and its answer message is built when the L2
answers. An owner forward that finds its line in the write-back window is
answered from the line buffer, and a FwdInv is acknowledged once the L2 has
taken it, without waiting for its answer. An answer taken from the L2 leaves
the answer queue with its forward's fields and waits in a two-entry answer
stage until the answer builder is free. When the stage is empty and the
builder is free, the answer goes straight into the builder in the cycle it is
taken, as a discarded answer always does.

The L2 can give a line up with PutM while an owner forward for the line is on
its way to the L2, either replayed or decoded while no entry held the line.
The L2 then answers the forward without data. Such forwards, and FwdReqV from
the home, are marked at the decode. A marked answer without data waits at the
head of the answer stage while the MSHR is searched for its line through the
decode's lookup port, which holds the decode for that cycle. An entry that
still owns the words is read like the copy for a forward in the write-back
window, and an owner forward answered from it gives up the entry's words. A
PutM of the line that waits at the L2 port or in either entry of the request
stage gives its words in the next cycle from where it is then: from the port
when the port did not take it, because the L2 keeps presenting it, through a
mux with a registered select, and otherwise from the head or the spare entry.
It is allocated without ownership when an owner forward took its words, and
the mark of a PutM at the port follows it into the stage. The answer does not
wait for the PutM to be allocated, because a free entry can depend on a
FwdWBAck held behind the answer. A PutM that is allocated during the search is
found by a second search. When no copy is found, an owner forward is answered
with every word poisoned and a FwdReqV with RspNack. A replayed forward never
meets a write-back entry at the decode, because the PutM of its line waits in
the request stage until the replaying entry is free.

A PutM entry keeps its copy until such an answer has been built, even when
FwdWBAck or RspErr closes the window first. The forward unit counts the
marked forwards that it hands toward the L2 and the marked answers that it
builds, and a PutM entry records the first count plus one when it is
allocated. The entry is not handed back to the L2 until the second count
reaches that mark or every marked forward has been answered. The extra one
covers a forward decoded in the cycle of the allocation, which missed the
entry too. At most seven marked forwards wait between the decode and the
builder (one in the dispatch stage, four at the L2 and two in the answer
stage), so four-bit counts are enough.

Storage that is read by index is kept in 32x46 register files behind
``bbl_ram_1r1w``. Fields that are compared or updated in every cycle stay in
flops.

======================  ==============  =============  ==========================
storage                 entries x bits  kept in        reason
======================  ==============  =============  ==========================
line buffer             8 x 512         register file  read by entry, for the L2
                                        (twelve        and for a copy from the
                                        32x46)         write-back window
deferred forward        8 x 35          register file  read by the replaying
                                        (one 32x46)    entry
entry fields            8 x 79          flops          compared with every
                                                       request and forward, or
                                                       updated by the sink
request stage           2 x 564         flops          the request flit carries
                                                       the line in the next
                                                       cycle
response sink           1 x 289         flops          one flit, written into
                                                       the line buffer in the
                                                       next cycle
L2 response register    1 x 565         flops          held while
                                                       ``m_l2rsp_ready`` is low
forward queue           4 x 71          flops          ``BBL_FWD_CREDITS``
dispatch stage          1 x 81          flops          one forward
answer queue            4 x 71          flops          forwards at the L2
answer stage            2 x 600         flops          answers taken while the
                                                       builder is busy
answer builder line     1 x 528         flops          the flits of one answer
======================  ==============  =============  ==========================

The entry fields are the state, the kind, the line, the words received, their
poison, three flags and the hold mark of a PutM entry with its flag. The line buffer has one read and one write port. The
response sink writes every data flit in the cycle after it arrives and has the
write port first, so a PutM request, whose line is written as its entry is
allocated, waits in the cycle after a response flit. The read port serves the
L2 response and the copy of a line in the write-back window. The copy is read
when the answer builder takes it, and the L2 response waits in that cycle. A
FwdWBAck can close the window while the owner forward still waits in the
dispatch stage, so an entry is not handed back to the L2 until its copy has
been read. Otherwise the entry could be freed and refilled before the read. A
register file does not hold its output, so every read is used in the next
cycle only.

The deferred forwards are read in every cycle at next cycle's replaying
entry, the lowest entry whose next state is the replay state, so the fields
appear with the replay offer. A forward is deferred while its entry still
waits for data, at least two cycles before the entry can replay, so the read
never meets the write of its entry.

Four structures in flops hold whole lines besides the line buffer. The
request stage holds a PutM line for its request flit, which leaves in the
cycle after the L2 hands the request over at the earliest, when the line
buffer can be written but not yet read. The answer stage holds the lines of
up to two answers that the L2 has handed over while the answer builder was
busy. The L2 response register holds the line while the L2 is not ready,
which a register file output cannot do. The answer builder holds the line of one
answer, from the L2 or copied from the line buffer, for up to four flits.
Building those flits from the line buffer at send time would need its read
port in every cycle of the answer, so the read of an L2 response would then
wait for the answer to finish.

The forward queue has one place per credit of the forward link, which the
link requires. The answer queue has one entry per forward that the L2 holds
unanswered, and a forward goes to the L2 only when an entry is free. Its four
entries, the credit count of the forward link, let the L2 take as many
forwards as the link can carry at once before the first answer. In the unit
test (seeds 1 and 3) the queue held at most three entries and never held a
forward back, before the ``l2_port_rate`` case was added, which fills it on
purpose. Both queues stay in flops, because as register files each would
take two 32x46 macros, more area than its 284 flops.

The unit test builds the register files from their models, whose output is
random in a cycle after no read, so a read used a cycle late fails the test.
The system testbench builds the arrays in flops.

Build options
-------------

``bbl_llc`` passes ``AMO_EN``, ``ACC_EN`` and ``PRED_EN`` to every slice and
to ``bbl_regs``, and ``bbl_slice`` hands them to the units below. Each unit
builds the logic and storage of a feature inside a generate block and drives
the feature's outputs to their idle values in the other branch, so a build
without the feature contains none of it whatever the synthesis tool does.
Ports stay the same in every build. ``bbl_slice`` stops elaboration when an
option is not 0 or 1 or when ``PRED_EN`` is 1 with ``ACC_EN`` 0. It calls
``$fatal`` with the reason and also instantiates a module that does not exist
(``bbl_build_pred_en_needs_acc_en``), because Verilator reports an elaboration
``$fatal`` only as a warning and keeps going under ``-Wno-fatal``.

======================  =======  ===============================================
unit                    option   built only with the option
======================  =======  ===============================================
``bbl_ingress``         AMO_EN   mask and code check of ReqWTdata (ERR_AMO)
``bbl_dir_pipe``        AMO_EN   atomic decode, word pair and size registers,
                                 operand transfer to and from the TSB entry,
                                 ``s4_amo_*`` outputs
``bbl_protocol``        AMO_EN   read and write pass of an atomic
``bbl_datapath``        AMO_EN   S5 and ALU operand registers, ``bbl_amo_alu``
``bbl_protocol``        PRED_EN  words left with accelerator owners for FwdWTfwd
``bbl_dir_pipe``        PRED_EN  ``htxn`` 0 of a FwdWTfwd job
``bbl_fwd_engine``      PRED_EN  FwdWTfwd payload RAM and its pointers, the
                                 second flit of a two-half message, flit data
``bbl_dir_pipe``        ACC_EN   per-word directory storage (one owner per line
                                 otherwise)
``bbl_fwd_engine``      ACC_EN   per-word owners in the job queue (one owner per
                                 job otherwise)
``bbl_ingress``         ACC_EN   ReqO, partial ReqOdata and ReqWB from
                                 non-CPU classes, the accelerator class's own
                                 request set (the compute units' set otherwise)
======================  =======  ===============================================

Without ``AMO_EN`` ingress decodes ReqWTdata as no request type, so it is
answered with RspErr ERR_TYPE in S4 like every other illegal request and
counted in ``ILLEGAL_COUNT``. The write pass in S0 (``amo_slot_*``) stays,
because the scrub writes a corrected word through it. The operand store of
``bbl_tsb`` (32 x 66) is never written or read in this build, but it is still
built, because ``bbl_tsb`` takes no option yet.

Without ``PRED_EN`` the protocol takes ReqWTfwd exactly as ReqWT, so every
owner of a written word is revoked with FwdRvkO and no FwdWTfwd job is made.
Every forward is then a single flit without data.

Without ``ACC_EN`` only CPU clusters own words, and they own whole lines,
because ReqO is not a request type and ReqOdata and ReqWB must carry a full
mask from every class. The directory array word is the 24-bit ``BBL_DIRC_*``
entry with six check bits (30 bits against 108). The pipe keeps this narrow
form from the array through S3 and into the S4 write registers. It expands an
entry to the per-word form in S2 and before the protocol decision in S3 (every
word owned, each naming the stored owner, in state O, and none otherwise) and
compresses the decision's new entry at the end of S3 by keeping the owner of
word 0. The forward engine queues the owner of word 0 with a job (4 bits
instead of 64) and gives it to every word of the job at the head. The
checker of the pipe (``bbl_dir_pipe_sva``) asserts at every write of a new
entry that the line is owned whole or not at all and that every owned word
names the same owner. ``bbl_dir_array`` takes the entry width as a parameter,
so the check bits, the range of ``inject_bit`` (0 to 29) and the syndrome
(parity error in bit 5) follow the narrow word.

The accelerator class keeps its own weight, quota and way mask in every build.

The flow's synthesis step (``make -C syn synth-flow`` with ``SETS 64`` and the
options added to ``VERILOG_TOP_PARAMS``) gave these figures for one 64 KiB
slice.

==========================  =================  =================
figure                      default (1, 1, 1)  off (0, 0, 0)
==========================  =================  =================
cells                       140,603            126,852
flops                       15,451             14,629
macros                      136                113
directory array bits        110,592 (x 108)    30,720 (x 30)
directory macros (128x64)   16                 8
32x46 register files        95                 80
area (um2)                  85,777             80,854
==========================  =================  =================

In the build without options the 32x46 count drops by the twelve files of the
FwdWTfwd payload, one file of the forward job queue and the two files of the
TSB operand store, which synthesis removes because nothing reads it.

The figures were taken while the directory array held one entry per address
(1,024 entries of 108 or 30 bits in 128x64 files). It now holds one set per
row, 64 rows of 1,728 or 480 bits, which the wrapper tiles into 27 and 8
64x64 files, so the directory macros and the macro totals differ from the
table (147 and 113 macros by the same tiling). The flow's synthesis step was
not run again for these builds.
