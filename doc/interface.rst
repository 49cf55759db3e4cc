Babbler-LLC interface specification
===================================

Babbler-LLC is the home node and shared last-level cache of the SoC. Four
slices each hold the directory and data of one quarter of the physical lines
and talk to the sixteen agents over three credit-based NoC planes (request,
forward, response) and to DDR over their own AXI4 master. The agent side of
the protocol is delivered as two more modules: ``bbl_mesi_tu``, which puts a
MESI L2 on the NoC, and ``bbl_acc_cache``, the word-owning private cache of an
accelerator.

This document specifies what you see at the ports and registers of
``bbl_llc``, ``bbl_mesi_tu`` and ``bbl_acc_cache``. Every constant named here
is defined in ``rtl/include/bbl_defs.vh``, and software sees the registers
through ``sw/bbl_llc_regs.h``. The protocol is the heterogeneous protocol of
"Hardware Implementation and Evaluation of the Spandex Cache Coherence
Protocol" (sections 2.6, 3.3 and 3.4) with the encodings given below.

Addresses and agents
--------------------

Addresses are 40-bit physical byte addresses. A line is 64 bytes, sixteen
32-bit words, so every word mask has 16 bits and word *w* holds byte
addresses ``line*64 + 4w`` to ``line*64 + 4w + 3``. Messages carry the 34-bit
line address (byte address bits 39 to 6).

Lines are interleaved over the slices by line-address bits 1 and 0 (byte
address bits 7 and 6). In a slice of 512 KiB, byte address bits 16 to 8 select
one of 512 sets and bits 39 to 17 are the tag. A slice of *S* sets uses
``log2(S)`` set bits above bit 8.

NoC nodes have 5-bit IDs. Agents are nodes 0 to 15 and slice *s* is node
``16 + s``. The agent ID is the low four bits of its node ID.

============  ==========  ====================================================
agents        class       coherence style
============  ==========  ====================================================
0 to 3        CPU (0)     MESI L2 behind ``bbl_mesi_tu``, line-granular
4 to 11       CU (1)      write-through compute unit, self-invalidating
12 to 15      ACC (2)     ``bbl_acc_cache``, word-owning, self-invalidating
============  ==========  ====================================================

The class of each agent comes from the ``CLASS_MAP`` register, whose reset
value is the table above.

Clock and reset
---------------

Every module has one clock ``clk`` (384 MHz) and one synchronous, active-high
reset ``rst``. Every output of ``bbl_llc`` and ``bbl_mesi_tu`` is driven
straight from a flop, so no output depends on an input in the same cycle and
you can constrain every output path as a clock-to-output delay.

Because those flops take the reset at a clock edge, the outputs still show
the values of the cycle before in the first cycle that ``rst`` is high. From
the second cycle of reset until reset ends, every output that starts a
transfer (``valid`` on the links, ``arvalid``, ``awvalid``, ``wvalid``, the
L2-side ``valid`` outputs) and every ready output (the link levels,
``rready``, ``bready``, ``pready``, the L2-side ``ready`` outputs) is low, so
no port accepts a transfer while the logic behind it is in reset. A transfer
that completes in the first cycle of reset is lost in the reset. A credit
pulse of ``bbl_llc`` can still leave in the second cycle of its reset, and
the sender clears it with the rest of its credits when it sees ``rx_ready``
low.

Links
-----

Every plane link between two nodes has these signals.

==============  ==========  ==================================================
signal          driven by   meaning
==============  ==========  ==================================================
``valid``       sender      a flit is on ``flit`` this cycle
``flit``        sender      the flit
``pool``        sender      request plane only: credit pool of the flit
``tx_ready``    sender      level, the sender is out of reset
``credit``      receiver    one pulse returns one credit (one bit per pool)
``rx_ready``    receiver    level, the receiver is out of reset and accepting
==============  ==========  ==================================================

Both levels are low from the second cycle of reset and rise in the first
cycle after reset ends (the second cycle for ``bbl_llc``, whose slices take a
registered copy of ``rst``). Each end registers the other end's level before
using it, and counts the link as up in a cycle when its own level was high in
that cycle and the one before and the other end's level was high in the cycle
before. While an end counts the link down, the sender holds its credit
counters at zero and sends nothing, and the receiver counts as owed every
free place in its buffer. Once the link is up, the receiver returns its owed
credits at one per cycle per pool, and afterwards one credit for every place
it frees, in the cycle it frees it. A credit pulse leaves from a flop in the
cycle after the receiver decides it. The sender may spend a credit in the
cycle its pulse arrives, and the flit then leaves from a flop in the next
cycle. A receiver always samples ``valid`` in the cycle it is driven, so
there is no other handshake.

Because the sender sees ``rx_ready`` one cycle late and its flit leaves one
cycle after it is sent, a flit can still arrive in the cycle ``rx_ready``
falls and in the cycle after. The receiver takes such a flit into the place
that it reserved for it, or drops it if it is in reset. No flit arrives
while ``tx_ready`` is low. When both ends leave reset together, the link
starts as below, counted from the first cycle with ``rst`` low.

=====  ==========================================================
cycle  event
=====  ==========================================================
0      ``rst`` is low
1      ``tx_ready`` and ``rx_ready`` rise
2      both ends count the link up, and the receiver decides its
       first credit
3      the first ``credit`` pulse reaches the sender, which may
       spend it
4      the first flit is on ``valid``
=====  ==========================================================

When one end is ``bbl_llc``, every event from cycle 1 on is one cycle later.

Because both ends clear their credit state whenever either level is low,
either end can be reset alone, and a sender that is reset alone gets its
credits back when it leaves reset.

======================  ==============================  ==========================
link                    credits                         pools
======================  ==============================  ==========================
request plane to slice  ``BBL_REQ_POOL_CREDITS`` (8)    3, one per class, which
                        per pool                        the router sets from the
                                                        sender's class
forward plane           ``BBL_FWD_CREDITS`` (4)         1
response plane          ``BBL_RSP_CREDITS`` (4)         1
======================  ==============================  ==========================

An agent's request injection link takes up to 8 credits, and its response
and forward injection links up to 4.

Responses are always sinkable: an agent or slice never withholds a response
credit to wait for anything but its own buffer draining. Forwards may be
nacked but never wait on a request. Messages between one pair of nodes on one
plane arrive in the order sent; there is no other ordering.

Flit formats
------------

Every flit starts with an 84-bit header. Request flits then carry a whole
line, and forward and response flits carry one half-line.

===========  ========  =======================================================
bits         field     meaning
===========  ========  =======================================================
4:0          type      message type
9:5          src       sending node
14:10        dst       receiving node
48:15        addr      line address
64:49        mask      words the message concerns
68:65        req       agent that issued the original request
73:69        txn       requester's transaction tag
78:74        htxn      home's transaction tag (TSB entry)
82:79        amo       atomic operation (ReqWTdata), error code (RspErr)
83           half      forward and response flits: 0 carries words 0 to 7,
                       1 carries words 8 to 15
===========  ========  =======================================================

A request flit is 612 bits: header, 512 bits of data (word *w* at bits
``84 + 32w``) and 16 bits of per-word poison at bits 611 to 596. Requests
without data carry zeros there.

A forward or response flit is 348 bits: header, 256 bits of data (word *w* of
the half at bits ``84 + 32w``) and 8 bits of per-word poison at bits 347 to
340. A message that carries data is sent as one flit for each half-line its
mask touches, the half with words 0 to 7 first, each flit repeating the whole
header except ``half``. A message without data is one flit with ``half`` 0 and
zero payload. The two flits of one message are never separated by another
message on the same link from the same sender.

``txn`` is chosen by the requester and returned unchanged in every response
and forward that belongs to the request. ``htxn`` is chosen by the home for a
forward and returned unchanged in the answers that go to the home
(RspInvAck, RspRvkO). An agent must keep ``txn`` values of its outstanding
requests distinct.

Message types
-------------

=================  ======  ======  ===========================================
message            code    plane   from, to
=================  ======  ======  ===========================================
ReqV               0x01    req     CU, ACC to home
ReqS               0x02    req     CPU, CU to home (whole line)
ReqWT              0x03    req     CU, ACC to home, with data
ReqWTdata          0x04    req     CU to home, atomic operand
ReqO               0x05    req     ACC to home
ReqOdata           0x06    req     CPU (whole line), ACC to home
ReqWB              0x07    req     CPU (whole line), ACC to home, with data
ReqWTfwd           0x08    req     CU, ACC to home, with data
FwdReqV            0x09    fwd     home or predicting agent to owner
FwdReqS            0x0A    fwd     home to owner
FwdReqO            0x0B    fwd     home to owner
FwdReqOdata        0x0C    fwd     home to owner
FwdInv             0x0D    fwd     home to sharer
FwdRvkO            0x0E    fwd     home to owner
FwdWBAck           0x0F    fwd     home to writer of a ReqWB
FwdWTfwd           0x10    fwd     home or predicting agent to owner, data
RspV               0x11    rsp     home or owner to requester, data
RspS               0x12    rsp     home or owner to requester, data
RspO               0x13    rsp     home or former owner to requester
RspOdata           0x14    rsp     home or former owner to requester, data
RspInvAck          0x15    rsp     sharer to home
RspNack            0x16    rsp     forward target to requester
RspRvkO            0x17    rsp     owner to home, data
RspWT              0x18    rsp     home or forward target to requester
RspWTdata          0x19    rsp     home to requester, old value
RspErr             0x1A    rsp     home to requester of an illegal message
=================  ======  ======  ===========================================

A requester completes a request when the masks of the responses it received
cover the request's mask. RspNack covers its words as refused, and the
requester retries them.

Atomic operations use the ``amo`` field of ReqWTdata with codes SWAP 0, ADD
1, AND 2, OR 3, XOR 4, MIN 5, MAX 6, MINU 7, MAXU 8. The mask selects one word
(32-bit operation) or an aligned pair of words 2k and 2k+1 (64-bit operation,
low word at 2k). The operand is in the data of the masked words.

Ports of ``bbl_llc``
--------------------

Ports that exist once per slice are packed vectors with slice *s* at
``[s*W +: W]``. The two response injection links of slice *s* are indices
``2s`` and ``2s + 1``. A slice sends a response to agent *a* on its link
``a[0]``, so responses to one agent leave in order.

=========================  ====  ==========  =================================
port                       dir   width       meaning
=========================  ====  ==========  =================================
``clk``, ``rst``           in    1
``s_req_valid``            in    4           request plane ejection
``s_req_flit``             in    4 x 612
``s_req_pool``             in    4 x 2       class of the flit (CPU 0, CU 1,
                                             ACC 2)
``s_req_tx_ready``         in    4
``s_req_credit``           out   4 x 3       one bit per pool
``s_req_rx_ready``         out   4
``m_fwd_valid``            out   4           forward plane injection
``m_fwd_flit``             out   4 x 348
``m_fwd_tx_ready``         out   4
``m_fwd_credit``           in    4
``m_fwd_rx_ready``         in    4
``s_rsp_valid``            in    4           response plane ejection
``s_rsp_flit``             in    4 x 348
``s_rsp_tx_ready``         in    4
``s_rsp_credit``           out   4
``s_rsp_rx_ready``         out   4
``m_rsp_valid``            out   8           response plane injection
``m_rsp_flit``             out   8 x 348
``m_rsp_tx_ready``         out   8
``m_rsp_credit``           in    8
``m_rsp_rx_ready``         in    8
``m_axi_*``                      4 x         AXI4 master per slice, below
``s_apb_psel``             in    1           APB4 slave
``s_apb_penable``          in    1
``s_apb_pwrite``           in    1
``s_apb_paddr``            in    12          byte address
``s_apb_pwdata``           in    32
``s_apb_pstrb``            in    4
``s_apb_prdata``           out   32
``s_apb_pready``           out   1
``s_apb_pslverr``          out   1           unmapped address
``irq``                    out   1           error interrupt, level
=========================  ====  ==========  =================================

The AXI4 master of each slice uses 4-bit IDs, 40-bit addresses and 256-bit
data. Every burst is one line: ``len`` 1 (two beats), ``size`` 5, ``burst``
INCR, address aligned to 64 bytes, beat 0 carrying words 0 to 7. ``wstrb`` is
all ones. ``wuser`` and ``ruser`` carry 8 bits of per-word poison for the
beat. A slice has at most 16 reads and 8 writes outstanding. Read data may
return out of order across IDs. A read with ``rresp`` SLVERR or DECERR
poisons the words of that beat and is logged. A write with an error response
is logged.

==================  ====  =======  =====  ==================  ====  =======
port                dir   width    ..     port                dir   width
==================  ====  =======  =====  ==================  ====  =======
``m_axi_awid``      out   4               ``m_axi_arid``      out   4
``m_axi_awaddr``    out   40              ``m_axi_araddr``    out   40
``m_axi_awlen``     out   8               ``m_axi_arlen``     out   8
``m_axi_awsize``    out   3               ``m_axi_arsize``    out   3
``m_axi_awburst``   out   2               ``m_axi_arburst``   out   2
``m_axi_awvalid``   out   1               ``m_axi_arvalid``   out   1
``m_axi_awready``   in    1               ``m_axi_arready``   in    1
``m_axi_wdata``     out   256             ``m_axi_rid``       in    4
``m_axi_wstrb``     out   32              ``m_axi_rdata``     in    256
``m_axi_wuser``     out   8               ``m_axi_rresp``     in    2
``m_axi_wlast``     out   1               ``m_axi_ruser``     in    8
``m_axi_wvalid``    out   1               ``m_axi_rlast``     in    1
``m_axi_wready``    in    1               ``m_axi_rvalid``    in    1
``m_axi_bid``       in    4               ``m_axi_rready``    out   1
``m_axi_bresp``     in    2
``m_axi_bvalid``    in    1
``m_axi_bready``    out   1
==================  ====  =======  =====  ==================  ====  =======

Each ``m_axi_*`` port of ``bbl_llc`` is the four slices' signals packed as
above. ``bbl_slice`` has the same ports for one slice, a ``slice_id`` input
(2 bits) and the register fields as inputs.

Ports of ``bbl_mesi_tu``
------------------------

The translation unit connects one cluster's MESI L2 to the NoC. Its NoC side
has a request injection link (one pool), a forward ejection link, a response
ejection link and a response injection link, each with the link signals
above and the prefixes ``m_req_``, ``s_fwd_``, ``s_rsp_`` and ``m_rsp_``
(``m_req_flit`` is 612 bits, the others 348). ``agent_id`` (4 bits) is a
strap that must be stable out of reset.

The L2 side has four valid/ready channels.

==========================  ====  =====  =====================================
port                        dir   width  meaning
==========================  ====  =====  =====================================
``s_l2req_valid``           in    1      L2 request
``s_l2req_ready``           out   1
``s_l2req_type``            in    2      GetS 0, GetM 1, PutS 2, PutM 3
``s_l2req_addr``            in    34     line address
``s_l2req_data``            in    512    PutM data
``s_l2req_poison``          in    16     per-word poison of the PutM data
``m_l2rsp_valid``           out   1      answer to an L2 request
``m_l2rsp_ready``           in    1
``m_l2rsp_type``            out   2      Data 0, PutAck 1
``m_l2rsp_addr``            out   34
``m_l2rsp_data``            out   512    whole line for Data
``m_l2rsp_poison``          out   16
``m_l2rsp_inv``             out   1      Data that must be used once and
                                         not installed (invalidated in IS)
``m_l2fwd_valid``           out   1      forward to the L2
``m_l2fwd_ready``           in    1
``m_l2fwd_type``            out   2      FwdGetS 0, FwdGetM 1, FwdInv 2,
                                         FwdGetV 3
``m_l2fwd_addr``            out   34
``s_l2ans_valid``           in    1      L2 answer to a forward, in order
``s_l2ans_ready``           out   1
``s_l2ans_data``            in    512
``s_l2ans_poison``          in    16     per-word poison of the answer data
``s_l2ans_has_data``        in    1      1 when the L2 held the line in M and
                                         returns it in ``s_l2ans_data``
``s_l2ans_dirty``           in    1      the L2 copy was modified
``quiesce_req``             in    1      stop taking forwards
``quiesce_ack``             out   1      idle: no forward held, nothing
                                         outstanding, forward rx_ready low
==========================  ====  =====  =====================================

Poison crosses the translation unit in both directions. A word poisoned in a
response reaches the L2 on ``m_l2rsp_poison``, and the L2 keeps the mark with
the word. A word that the L2 gives back poisoned, by PutM or in the answer to
a forward, leaves in the ReqWB, RspS, RspOdata, RspV or RspRvkO with its poison
bit set.

The L2 answers every forward, in the order the forwards were given, and applies
a response before a forward that it takes in the same cycle. The L2 keeps M
data until the answer to a FwdGetM or FwdInv is taken. The L2 must not send a
request for a line until it has taken the answer to its previous request for
that line. An L2 whose PutM for the line is not yet answered may answer a
forward for it without data. A PutM counts as sent from the first cycle in
which the L2 presents it, even while ``s_l2req_ready`` is low, and the L2 must
keep presenting it until it is taken. The unit answers such a forward from
the PutM's words wherever the PutM waits at that moment: at the port, in the
request stage or in its MSHR entry. The PutM then leaves as ReqWB as usual,
and the home drops the words that the answer gave away. The unit can take one
L2 request and one answer in every cycle. Both readies come from flops, and
each stays high while the unit has room for one more item in a two-entry
stage behind it, so it falls only when two requests, or two answers, wait
inside the unit. ``s_l2req_ready`` is
also low in the cycle after ``quiesce_req`` is high, and ``s_l2ans_ready`` is
high only while the L2 holds a forward, taken in an earlier cycle, that it has
not answered. The request injection link of an agent has one pool and no
``pool`` signal, and the router sets the pool at the slice from the agent's
class.

Ports of ``bbl_acc_cache``
--------------------------

The accelerator cache has the same four NoC links as the translation unit
plus a forward injection link ``m_fwd_`` for owner prediction, the
``agent_id`` strap, the quiesce pair, an APB4 slave ``s_apb_*`` (4-bit
address, registers below) and the datapath port. Its one build parameter is
``PRED_EN``. With ``PRED_EN`` 0 the ``m_fwd_`` link stays down: ``valid``,
``flit`` and ``tx_ready`` are held low and ``credit`` and ``rx_ready`` are
ignored.

==========================  ====  =====  =====================================
port                        dir   width  meaning
==========================  ====  =====  =====================================
``s_dp_valid``              in    1      datapath request
``s_dp_ready``              out   1
``s_dp_op``                 in    3      LOAD 0, STORE 1, AMO 2, FENCE 3
``s_dp_addr``               in    40     word-aligned byte address
``s_dp_wdata``              in    32     store data, AMO operand
``s_dp_amo``                in    4      AMO code as in ReqWTdata
``s_dp_aq``                 in    1      AMO acquire
``s_dp_rl``                 in    1      AMO release
``s_dp_pred``               in    2      FENCE predecessor set (bit 0 R,
                                         bit 1 W)
``s_dp_succ``               in    2      FENCE successor set
``m_dp_valid``              out   1      completion, in request order
``m_dp_rdata``              out   32     load data, AMO old value
``m_dp_error``              out   1      poisoned word or RspErr
==========================  ====  =====  =====================================

The accelerator cache uses ``txn`` 0 to 7 (its MSHR entry) for requests and
8 plus the write-back slot (8 to 11) for ReqWB, and it serves one miss per
line at a time: a younger request to a line with a miss pending waits for the
install, except loads of words already being fetched. A forward is answered
from the first source that holds its words, in this order: the write-back
copy, a pending ownership request (deferred), the cache's owned words, and
otherwise as not owned. A read miss asks for every word of the line that the
cache does not own. Only requested words are ever pending, so a flush
writes the words it already owns in place and requests only the rest. An AMO
runs on the arriving word before any deferred forward is answered.
The request queue holds four requests and, beyond them, the ReqWB of every
write-back slot, so a fill that evicts owned words always finds room for its
ReqWB. An install, and any forward deferred on it, therefore never waits for
the request link, whose credits the home may hold until that forward is
answered. ``STATUS.idle`` is set when no miss, write-back, forward, queued
request, response or datapath request is outstanding. Open lines of the
write-coalescing buffer do not count.

Every datapath request gets exactly one completion, in order. An ``s_dp_op``
code above 3 completes at once with ``m_dp_error`` set and changes nothing. A store
completes when it is in the write-coalescing buffer. A FENCE completes when
its actions of the reference's Table 3.4 are done.

The write-coalescing buffer has eight entries of one line each, and a store to
a line that is not in the buffer takes the lowest free entry. When a store
finds every entry open, it waits, and one open line is written out. The line is
chosen round robin over the entries, starting after the entry chosen last in
this way, and each further try of a waiting store that finds no free entry
writes out the next one. The first line chosen in this way after reset is entry
0. A release writes out its open lines lowest entry first.

A line that is written out keeps its buffer entry until the write is
acknowledged in full, which includes the predicted FwdWTfwd and every re-send
of nacked words. A store to that line waits in the datapath queue and takes a
new entry once the old one is freed. One line therefore never has two writes
outstanding, and writes to a word reach the home or the owner in program
order. A release (FENCE with W in its predecessor set, or AMO with ``rl``)
waits at the head of the datapath queue until the buffer is empty, that is,
until every earlier write-out, predicted ones included, has been acknowledged.
Only then does the FENCE complete or the AMO issue. A release that is accepted
while a predicted write of a line is in flight, with further stores to the
line waiting, writes those stores out after the predicted write is
acknowledged and completes after its own write-out is acknowledged.

The cache has 64 sets of four ways. The set of a line is line-address bits 5 to
0. A line is placed in the lowest empty way of its set, otherwise in the lowest
way that holds no word in a current state (Valid in the current epoch, or
owned), and otherwise in the way that a tree pseudo-LRU names. The root bit of
the tree points away from the pair of ways (0 and 1, or 2 and 3) used last, and
each pair bit points away from the way of its pair used last. A hit, a fill and
a store to an owned word count as a use. Ways held by a pending miss are
skipped. From reset the four ways of a set therefore fill in order 0 to 3, and
after lines A, B, C and D fill them and A is used again, the next line replaces
C. A miss that starts while its line is in the cache holds the way of that
line, and its fill goes to that way even when a forward or the epoch sweep has
emptied it in the meantime.

At most three ways of a set are held by pending misses. While three are held,
a datapath request or a buffer write-out that would start a miss in that set
waits, as it does when every MSHR entry is busy, and is tried again until one
of those misses installs. A fill that must place owned words therefore
always finds a way that no other miss holds, and an install, its atomic and
any forward deferred on it never wait for another miss of the same set.

Registers of ``bbl_llc``
------------------------

The APB4 slave takes 32-bit accesses at word-aligned byte offsets, with zero
wait states. A read returns the register as it stood in the cycle before the
access completed, because ``prdata`` and ``pslverr`` are registered. ``pready``
rises in the second cycle after reset ends, so an access whose setup phase is
the first cycle after reset completes without a wait state. ``pstrb`` is
honoured on writable registers. An access to an unmapped offset completes with
``pslverr`` and reads as zero. Reserved bits read as zero. A write to a
read-only register completes without ``pslverr`` and changes nothing, and
``MAINT_CMD`` reads as zero. Global registers apply to all four slices.
Weights, quotas and way masks may change at any time and apply from the next
arbitration or allocation. The class map may change only for an agent that is
quiesced and owns nothing.

==========  ============  ======  ============  ================================
offset      name          access  reset         fields
==========  ============  ======  ============  ================================
0x000       ID            RO      0xBB110100    block identifier
0x004       CTRL          RW      0x00000001    0 IRQ_EN
0x008       CLASS_MAP     RW      0xAA555500    2 bits per agent, agent *a* at
                                                bits 2a+1:2a (CPU 0, CU 1,
                                                ACC 2, and 3 reads back as
                                                ACC)
0x00C       WEIGHTS       RW      0x00040804    7:0 CPU, 15:8 CU, 23:16 ACC
0x010       QUOTAS        RW      0x000C0C0C    5:0 CPU, 13:8 CU, 21:16 ACC
0x014       WAYS_CPU      RW      0x0000FFFF    15:0 ways the class may fill
0x018       WAYS_CU       RW      0x0000FFFF    15:0
0x01C       WAYS_ACC      RW      0x0000FFFF    15:0
0x020       IRQ_STATUS    RO      0x00000000    3:0 slice *s* has an enabled
                                                cause in its ``IRQ_CAUSE``
0x024       ERR_INJECT    RW      0x00000000    1:0 SLICE, 3:2 ARRAY (data 0,
                                                tag 1, dir 2), 4 DOUBLE, 5
                                                ARMED, 14:8 BIT, 19:16 WORD
0x028       IRQ_ENABLE    RW      0x0000001E    one bit per cause, as in
                                                ``IRQ_CAUSE``
0x02C       CNT_CTRL      RW      0x00000000    0 FREEZE, 1 CLEAR (reads 0)
0x030       MAINT_BASE_L  RW      0x00000000    byte address 31:0 of the first
                                                line of the range
0x034       MAINT_BASE_H  RW      0x00000000    7:0 byte address 39:32
0x038       MAINT_LAST_L  RW      0x00000000    byte address 31:0 of the last
                                                line of the range
0x03C       MAINT_LAST_H  RW      0x00000000    7:0 byte address 39:32
0x040       MAINT_CMD     WO      0x00000000    1:0 OP (FLUSH 1, INVALIDATE
                                                2), 7:4 SLICES
0x044       MAINT_STATUS  RO      0x00000000    3:0 BUSY, 7:4 DONE, one bit
                                                per slice
0x048       BUILD         RO      by build      0 AMO_EN, 1 ACC_EN, 2 PRED_EN,
                                                15:8 release minor, 23:16
                                                release major
==========  ============  ======  ============  ================================

Weights are the lookups that a class may take per arbitration round, counted
by a deficit counter. A class with weight zero is served only when no other
class is eligible. The arbiter is work-conserving: a class with nothing
eligible never holds back another class. A lookup that a class takes beyond its
deficit, because every class with deficit left is blocked, is charged to its
later rounds. Such a lookup goes to the eligible class with the least debt, and
a debt saturates at 256 lookups.

The weights divide lookups among classes with requests waiting at the slice.
While the slice keeps up with its request link, the router's choice among the
pools decides the shares.

A class of weight *w* that is eligible in every cycle is granted before the
other classes together take 3\ *N* + 2 lookups. Here *K* is 257 / *w* rounded
up, the most refills that the class needs to climb from the deepest debt, and
*N* adds (*K* + 1) · *v* + 256 over every other class of nonzero weight *v*.
Cycles that S0 gives to replays, TSB completions and atomic write passes are
not counted in the bound.

A quota is the number of TSB entries that a class may hold, including waiters.
Requests from all classes share 28 of the 32 entries, and four are kept for
operations of the slice itself. A quota above 28 acts as 28. A quota must be
at least 1, because a quota of zero leaves the class's misses waiting until it
is raised.

A way mask of zero acts as all ones. A class fills only ways in its mask. A
line in any way can hit for any class.

``irq`` is ``CTRL.IRQ_EN`` and any bit of ``IRQ_STATUS``, one cycle later.
Bit *s* of ``IRQ_STATUS`` is set while slice *s* has a bit of its ``IRQ_CAUSE`` set that
``IRQ_ENABLE`` enables, so you clear an interrupt by writing 1 to the cause
bit in the slice's ``IRQ_CAUSE``. The causes are CORRECTED (bit 0, a
corrected data, tag or directory error), UNCORRECTABLE (bit 1, an
uncorrectable data word), FATAL (bit 2, an uncorrectable tag or directory
entry), AXI (bit 3, an AXI error response) and MAINT_DONE (bit 4, a
maintenance walk ended). A cause bit is set whether or not it is enabled.

Error injection
~~~~~~~~~~~~~~~

Writing ``ERR_INJECT`` with ``ARMED`` set arms one injection in slice
``SLICE``. The next write to the chosen array flips bit ``BIT`` of the stored
code word, and also bit ``BIT + 1`` when ``DOUBLE`` is set, then ``ARMED``
reads 0 again. For the data array the write must write word ``WORD`` of a
line, and the code word is that word's 39 bits (data bits 0 to 31, then the
seven check bits). For the tag array the write must write way ``WORD``, and
for the directory array it is the next write of any entry. ``BIT`` counts
from bit 0 of the stored code word and must lie inside it, with ``BIT + 1``
inside it too for a double flip. The injected error is found, corrected or
reported, and counted as any other error the next time the entry is read.
Writing ``ERR_INJECT`` while an injection is armed replaces it. A write in the
cycle the injection is applied or in either of the two cycles after keeps the
written value, and a write that sets ``ARMED`` in any of these cycles arms a
new injection. ``ARMED`` reads 0 from the third cycle after the flipped write.

The tag code word holds the tag in its low bits (23 bits in a 512-set slice),
the valid bit above it and then the check bits. The directory code word holds
the 100-bit entry in bits 99 to 0 and eight check bits above it, so
``BIT`` may be 0 to 107. With ``ACC_EN`` 0 the directory code word holds the
24-bit entry in bits 23 to 0 and six check bits above it, so ``BIT`` may be 0
to 29, and its syndrome in ``ERR_INFO`` is the overall parity error in bit 5
above the five-bit Hamming syndrome. An ``ARRAY``
value of 3 names no array, so ``ARMED`` stays set until the register is
written again.

Per-class counters
~~~~~~~~~~~~~~~~~~

Each slice counts six events per requester class. The class is the one
``CLASS_MAP`` gives the requester at the time of the event.

============  =====  =========================================================
counter       index  event
============  =====  =========================================================
LOOKUPS       0      a legal request of the class, counted once at its first
                     pass through the pipeline (waiting and replay add nothing)
HITS          1      a lookup whose line was present at its first pass
MISSES        2      a lookup whose line was not present at its first pass
FORWARDS      3      a forward message sent by the home whose ``req`` is an
                     agent of the class (invalidations and recalls of a
                     victim count for the request that evicted it, and
                     FwdWBAck counts)
RETRIES       4      a replay of a waiting request of the class (every pass
                     of a waiter after its first)
ERRORS        5      a RspErr sent to an agent of the class, and every
                     response message to it that carries a poisoned word
============  =====  =========================================================

A line counts as present once its fill is written, so a request that reaches
its first pass while an older miss on the same line still waits for memory
counts as a miss, and its replay as a retry. A request that an agent sends
again for words refused with RspNack is a new request with a lookup of its
own, and only a replay inside the slice counts as a retry. The forwards of a
maintenance walk carry ``req`` = 0, so they count as FORWARDS of the class of
agent 0.

Counter *k* of class *c* in slice *s* is at ``0x100*(s+1) + 0x40 + 0x20*c +
4*k``. Counters are 32 bits and saturate at ``0xFFFFFFFF``. While
``CNT_CTRL.FREEZE`` is set no event is counted. Writing 1 to ``CNT_CTRL.CLEAR``
zeroes every counter of every slice in the next cycle, and an event in that
cycle is lost. A read returns zero from the second cycle after the write.
``CLEAR`` works while ``FREEZE`` is set, and it does not touch ``CE_COUNT``,
``UE_COUNT`` or ``ILLEGAL_COUNT``. Offsets in the counter range that name no
counter (index 6 and 7 of a class) are unmapped.

Maintenance by range
~~~~~~~~~~~~~~~~~~~~

Writing ``MAINT_CMD`` with ``OP`` FLUSH or INVALIDATE starts a walk over the
byte range from ``MAINT_BASE`` to ``MAINT_LAST`` (the lines holding those byte
addresses, both included) in every slice whose bit is set in ``SLICES`` and
that is not already busy. A busy slice ignores the command, and an ``OP`` of
0 or 3 starts nothing. The slice sets ``BUSY``, clears ``DONE``, and
visits each set once as a low-priority internal operation, after the
requests then waiting. Each valid way whose line lies in the range is
handled as a victim: every sharer gets FwdInv, every owned word is recalled
with FwdRvkO, and the line is written to memory if it is dirty or had owned
words. FLUSH keeps the line Valid and clean in the LLC. INVALIDATE drops it
and also returns to use every retired way of the visited sets, whatever its
address. A line held by a TSB entry is waited for and then handled. When the
last set is done the slice clears ``BUSY``, sets ``DONE`` and raises its
MAINT_DONE cause.

``MAINT_STATUS`` shows a command from the second cycle after its write. A
read that starts in the cycle right after the write returns the previous
``BUSY`` and ``DONE``, so wait a cycle before you poll ``DONE``. A walk takes
one pipeline pass per way, and an INVALIDATE of a whole idle 512 KiB slice
takes about 49,700 cycles.

Requests keep being served during a walk. A flush guarantees that every word
released to the home before the walk started (its write or write-back
acknowledged) is in memory when ``DONE`` is set. It does not guarantee that
the range holds no dirty or shared line at that moment, because requests
during the walk can fetch and write lines of the range again.

Each slice *s* has a block of registers at ``0x100 + 0x100*s``.

==============  =============  ======  ======  ===============================
offset          name           access  reset   fields
==============  =============  ======  ======  ===============================
0x00            STATUS         RO      0       5:0 TSB entries in use
0x04            ERR_ADDR_LO    RO      0       byte address 31:0 of the
                                               logged error
0x08            ERR_ADDR_HI    RO      0       7:0 byte address 39:32
0x0C            ERR_INFO       RW1C    0       0 VALID, 1 OVERFLOW, 3:2
                                               array (data 0, tag 1, dir 2,
                                               AXI 3), 4 UNCORRECTABLE, 5
                                               FATAL, 15:8 syndrome, 19:16
                                               word
0x10            CE_COUNT       RO      0       corrected errors, saturating
0x14            UE_COUNT       RO      0       uncorrectable errors,
                                               saturating
0x18            ILLEGAL_COUNT  RO      0       illegal requests, saturating
0x1C            IRQ_CAUSE      W1C     0       0 CORRECTED, 1 UNCORRECTABLE,
                                               2 FATAL, 3 AXI, 4 MAINT_DONE
0x20            ERR_LOC        RO      0       15:0 set, 19:16 way of the
                                               logged error
0x40 to 0x9C    counters       RO      0       per-class counters, below
==============  =============  ======  ======  ===============================

The error log keeps the first error after ``VALID`` was cleared and sets
``OVERFLOW`` on every later one. When several errors arrive in one cycle the
worst is logged (fatal, then uncorrectable, then AXI, then corrected) and
``OVERFLOW`` is set. Writing 1 to bit 0 of ``ERR_INFO`` clears ``VALID`` and
``OVERFLOW``. ``CE_COUNT`` and ``UE_COUNT`` count words, plus one for each tag
or directory error. When one tag read finds a single-bit error and an
uncorrectable tag in the same set, the uncorrectable tag is retired and counted
first, and the single-bit error is corrected and counted when the request is
replayed. An AXI error response is logged as array 3 with UNCORRECTABLE set,
raises the AXI cause and is not counted in ``UE_COUNT``. A read burst that
fails is reported once with its line address. ``ERR_LOC`` holds the set and way
of the logged entry for data, tag and directory errors. For a data error
``ERR_ADDR`` holds the byte address of the word. A directory error logs the
byte address of its line (word 0). A tag error has no trustworthy address, so
``ERR_ADDR`` then holds zero. A new event in the same cycle as a write that
clears its ``IRQ_CAUSE`` bit leaves the bit set. A misaligned APB offset is
unmapped.

Registers of ``bbl_acc_cache``
------------------------------

The APB4 slave follows the rules of the ``bbl_llc`` register block. Reserved
bits read as zero, a write to a read-only register completes without
``pslverr`` and changes nothing, and ``pstrb`` is honoured on CONFIG and CTRL.

==============  ======  ======  ============  ================================
offset          name    access  reset         fields
==============  ======  ======  ============  ================================
0x0             CONFIG  RW      0x00000000    accelerator configuration word
0x4             CTRL    RW      0x00000008    7:0 retry limit (0 acts as
                                              1), 8 FLUSH, 9 CLEAR_ERROR
                                              (reads 0)
0x8             STATUS  RO      0             0 idle, 1 sweep running, 2
                                              WRITE_ERROR
0xC             BUILD   RO      by build      0 reads 0, 1 reads 1, 2
                                              PRED_EN, 15:8 release minor,
                                              23:16 release major
==============  ======  ======  ============  ================================

After reset the cache clears its tags, one set per cycle, and
``STATUS.idle`` reads 0 until it is done, about 68 cycles. Datapath requests
taken meanwhile wait.

Writing 1 to ``CTRL.FLUSH`` drains the write-coalescing buffer and writes back
every owned word with ReqWB. The bit reads 1 until every write-through and
write-back of the flush is acknowledged, and the cache owns no word then.
Datapath requests wait while a flush runs. The flush first lets the requests
already accepted complete and drains the buffer, then visits every set and
sends one ReqWB for each line with owned words. The written-back words stay
in the cache as Valid words of the current epoch. A write of 1 to FLUSH while
it reads 1 is ignored. The quiesce sequence before a reset of the cache alone
is ``CTRL.FLUSH``, wait for it to read 0, then ``quiesce_req``.

A RspErr answering a write-through, a ReqO for buffered stores, an atomic or
a write-back sets ``STATUS.WRITE_ERROR``, which stays set until you write 1 to
``CTRL.CLEAR_ERROR``. The words of that write are dropped, and a RspErr for a
ReqWB ends its write-back window as FwdWBAck would. The first FENCE
or release (AMO with ``rl``) that completes after such a RspErr completes
with ``m_dp_error`` set, so the datapath learns that a release did not reach
the home.

CONFIG follows Table 3.6 of the reference. With ``PRED_EN`` 0 the fields
R_OP, R_CID, W_OP and W_CID are not stored and read as zero, and the other
fields read back as written. R_TYPE values 2 and 3 and W_TYPE value 3 are
reserved and must not be written.

=======  ===========  =======================================================
bits     field        meaning
=======  ===========  =======================================================
0        R_EN         reads use the word-owning protocol (0: ReqV always)
1        R_OP         read owner prediction enable
3:2      R_TYPE       read request: ReqV 0, ReqOdata 1
7:4      R_CID        predicted owner for reads
8        W_EN         writes use the configured type (0: ReqO)
9        W_OP         write owner prediction enable
11:10    W_TYPE       write request: ReqWT 0, ReqWTfwd 1, ReqO 2
15:12    W_CID        predicted owner for writes
31:16    reserved     read as zero
=======  ===========  =======================================================

Home protocol
-------------

A slice keeps one directory entry per line that it holds. The line state is
Valid (every word valid at home, no sharers, no owners), Shared (a non-empty
sharer vector, no owned words) or Owned (at least one word has an owner, no
sharers, every other word valid at home). A line that is not present is
Invalid. The sharer vector is a superset: a MESI cluster drops a Shared copy
without telling the home. Copies held Valid by agents are never tracked, and
agents discard them at every acquire.

In the tables, *M* is the request's mask, *R* the requester, and "others'
words" are words of *M* owned by an agent other than *R*. A forward "split by
owner" is one message for each distinct owner, carrying exactly that owner's
words of the set named. Every forward carries *R* in ``req``, *R*'s ``txn``,
and, when the home expects an answer, the TSB entry in ``htxn``.

A request whose line is held by a TSB entry (as its line or as the victim of a
miss) waits in its own entry behind it and is replayed when it becomes the
oldest waiter for that line after the holder retires. Waiters for one line are
served in the order they reached S0.

=============  =====================================================================  ==========================
request        home action on a hit                                                   response and completion
=============  =====================================================================  ==========================
ReqV           V, S: data for *M*. O: data for the words of *M* no one owns, and      non-blocking, no TSB
               FwdReqV split by owner over the owned words of *M*. No state change.   entry. Owners answer *R*
                                                                                      with RspV or RspNack.
ReqS           V: state S, sharers {*R*}. S: sharers plus *R*. O: data for unowned    RspS from the home for
               words at once, FwdReqS to every owner for all its words. When every    words it has, and from
               owner's RspRvkO is in, the words are written, the line is dirty and    owners for theirs.
               Shared, sharers are *R* plus every CPU-class former owner.
ReqWT          Sharers other than *R* get FwdInv. Others' words are revoked with      RspWT for *M* when every
               FwdRvkO split by owner (a CPU-class owner is asked for every word it   ack and revoke is in.
               owns). Then *M* is written under mask and the line is dirty. Words of
               *M* that *R* owned become unowned. State afterwards: O if owned words
               remain, S with sharers {*R*} if *R* was a sharer, else V.
ReqO           Sharers other than *R* get FwdInv and are counted. Owners of *M* are   RspO from the home for
               set to *R* at once. Former owners get FwdReqO split by owner. A CPU-   words no one else owned,
               class former owner that keeps other words returns them with RspRvkO,   and from each former
               which the home counts; those words become unowned. State O.            owner for its words.
ReqOdata       As ReqO, with FwdReqOdata to former owners and data from the home.     RspOdata, as ReqO.
ReqWB          Words of *M* that the sender still owns are written and become         FwdWBAck for *M* on the
               unowned. Other words are dropped. Line dirty if any word was written.  forward plane, at once.
               State O while owned words remain, else S if the line had sharers,
               else V. A ReqWB that misses is only acknowledged.
ReqWTdata      As ReqWT, then the atomic on the old value (see Atomics at the home).  RspWTdata with the old
                                                                                      value, as ReqWT.
ReqWTfwd       Words owned by ACC-class agents other than *R* get FwdWTfwd split by   RspWT from the home for
               owner with their data. The rest of *M* is handled as ReqWT (see        its words as ReqWT, and
               Forwarded write-through).                                              from each forwarded owner.
=============  =====================================================================  ==========================

The home sends FwdInv to every sharer except *R* for invalidations caused by
*R*'s request on that line. A FwdInv carries the full mask. Invalidations of a
victim go to every sharer, including *R*. An operation that waits for acks or
revoke data holds a TSB entry, and its response is sent when the last answer is
in.

A miss allocates a TSB entry, reads the line from memory and chooses a
victim way among the ways of the requester's class that no TSB entry holds,
invalid ways first, then not-recently-used ways. The victim's sharers all get
FwdInv and every owned word of the victim is recalled with FwdRvkO split by
owner. The victim's data, merged with the recalled words, is written to memory
if the line was dirty or had owned words. When the fill and every victim
answer are in, the request is carried out as a hit on a Valid line. A miss
that finds no permitted way free of TSB entries waits in its entry and is
replayed when an entry that holds a way in its set retires. A miss whose
permitted ways are all retired or hold fatal lines also waits, and is replayed
when an INVALIDATE walk over its set returns one of those ways to use. It does
not take a way outside its class's mask. Waiters hold no way, so the victim may
be a line that has only waiters, and a woken waiter then misses. A miss keeps
its victim until its entry retires, and waiters on the victim line are replayed
then.

Lookups to one set are spaced five cycles apart in the pipeline, because a
lookup is held in S0 while an older lookup to the same set is in S1 to S4.
Random traffic over 512 sets barely sees this, but a test on a few sets will.

A write-back buffer of eight lines holds victims until memory accepts them. A
miss on a line in that buffer takes its data from the buffer. While all eight
are taken, the slice holds every lookup until memory accepts a write.

Atomics at the home
~~~~~~~~~~~~~~~~~~~

A ReqWTdata carries a RISC-V AMO on one 32-bit word or on an aligned pair of
words 2k and 2k+1 (a 64-bit operation, low word at 2k). The operand is in the
masked words of the request's data. The home treats it as a ReqWT for the
sharers and owners of *M*: sharers other than *R* get FwdInv, and words of *M*
owned by another agent are revoked with FwdRvkO (a CPU-class owner is asked
for every word it owns). Once every ack and revoked word is in, the home reads
the old value, computes the result, writes it under *M*, and answers *R* with
RspWTdata carrying the old value in the masked words. Words of *M* that *R*
owned become unowned. The line state afterwards follows the ReqWT rule, and
the line is dirty.

A revoked word's value is the old value the operation uses, so the result is
computed on the owner's value and never on the home's stale copy. For
example, when ACC12 owns word 3 with value 10 and the home copy holds 4, an
AMOADD of 1 from CU4 returns 10 and leaves 11.

The atomic holds its line through a TSB entry from its first pass until its
result is written, so every younger request to the line waits behind it and
no update is lost. Its operand is kept in the entry beside the payload, so a
revoked value merged into the payload never overwrites it. Atomics to
different lines are pipelined.

Min and max compare signed two's-complement values, minu and maxu unsigned
ones, at the operation's size. Add wraps. A 64-bit operation treats word 2k+1
as the high half.

When any word of the old value is poisoned, the operation writes nothing. The
RspWTdata carries the stored old value with the poisoned words marked in the
flit's poison bits, and the words stay poisoned at home. When the old value is
clean and any word of the operand is poisoned, every word of *M* is written
poisoned, because no word of the result can be trusted.

A ReqWTdata whose mask is not one word or an aligned pair, or whose ``amo``
code is above 8, is illegal (``ERR_AMO``).

Forwarded write-through
~~~~~~~~~~~~~~~~~~~~~~~

A ReqWTfwd carries data for the words of *M*, like a ReqWT. The home splits
*M* by the words' current state:

* Words owned by an ACC-class agent other than *R* are forwarded to that
  owner with FwdWTfwd, split by owner, carrying the words' data. The owner
  applies them to its owned words and answers *R* with RspWT for them, or
  answers RspNack for words it refuses. Ownership does not change at the
  home, and the home does not wait for these answers.
* Words owned by a CPU-class agent are revoked as for ReqWT. The home never
  forwards a write-through to a CPU-class owner.
* Every other word of *M* (unowned, or owned by *R*) is written at home as
  for ReqWT, after the sharers other than *R* are invalidated and the revoked
  words are in. The home answers RspWT for exactly these words, and sends no
  response when every word of *M* is forwarded.

The requester completes the ReqWTfwd when the RspWT and RspNack masks cover
*M*. A FwdWTfwd from the home carries ``req`` = *R* and *R*'s ``txn``, and its
``htxn`` is zero because no answer goes to the home. An agent with a ReqWB
outstanding for a word nacks a FwdWTfwd for it, because a write applied to
the write-back copy would be lost when the older write-back lands.

The requester re-sends nacked words to the home as ReqWTfwd. Every nacked
round counts toward the retry limit, and after the limit the words are sent
as ReqWT, which is never nacked. A requester sends no ReqWTdata for a word
while a ReqWTfwd of that word is incomplete, because a refused word is
written only by its re-send, and the atomic would read the value from before
the write.

Owner prediction
~~~~~~~~~~~~~~~~

An accelerator cache whose configuration word enables read or write owner
prediction sends FwdReqV (reads) or FwdWTfwd (write-throughs, with data)
directly to the predicted owner on its forward injection link, with
``src`` and ``req`` its own node and agent, its own ``txn``, and ``htxn``
zero. The target answers what it owns (RspV, or RspWT after applying the
words) and nacks the rest with RspNack, to the requester. The requester
re-sends the nacked words to the home, as ReqV for reads and as ReqWTfwd for
write-throughs. A nacked round of a predicted request counts toward the
retry limit like any other. A prediction that names the requester itself,
or an agent that is not an accelerator in the reset class map, is not sent
and the request goes to the home. A CPU-class target nacks every predicted
FwdWTfwd, and a compute unit nacks every predicted forward.

In the accelerator cache, R_OP takes effect when R_EN is set and R_TYPE
selects ReqV, and every read miss is then sent to R_CID first. W_OP takes
effect when W_EN is set and W_TYPE selects ReqWT or ReqWTfwd, and every line
written out of the buffer is then sent to W_CID first. The predicted message
asks for the same words that the request to the home would carry. With a
retry limit of *L*, a request whose every round is nacked goes out once as
the predicted forward, *L* - 1 times to the home, and then once as ReqOdata
(reads) or ReqWT (writes). The cache answers predicted forwards from other
accelerators as the agent rules below say.

The home is not told about predicted transfers. A predicted FwdWTfwd that
an owner applies is a write to an owned word, which the owner writes back or
answers from as for its own stores.

Issue rates
~~~~~~~~~~~

==============================================  =================  =========================
figure                                          target             definition
==============================================  =================  =========================
back-to-back atomics to one word                one per 24 cycles  one compute unit keeps
                                                or faster          eight AMOADDs to one word
                                                                   outstanding, on a line in
                                                                   Valid state
atomics to different lines                      0.33 per cycle     eight compute units, each
                                                per slice or       with eight AMOADDs
                                                faster             outstanding to distinct
                                                                   lines of one slice, all hits
==============================================  =================  =========================

Build options
-------------

Three features are chosen when the block is built. Each is a parameter, 1
by default, and every module of one SoC must be built with the same values.
A feature that is off generates none of its logic or storage. Every port
stays, and the outputs of a removed feature hold their idle values. The
``BUILD`` register of ``bbl_llc`` and of ``bbl_acc_cache`` reports the
values, so software and the testbench can check that the modules agree. This
release is 1.0.

=========  ===========================  ==================================================
option     parameter of                 with the option 0
=========  ===========================  ==================================================
AMO_EN     ``bbl_llc``, ``bbl_slice``   ReqWTdata is illegal (ERR_TYPE)
ACC_EN     ``bbl_llc``, ``bbl_slice``   ownership is line-granular, one owner per line;
                                        the ACC class takes the CU request set; ReqO is
                                        illegal (ERR_TYPE); ReqOdata and ReqWB with a
                                        partial mask are illegal (ERR_MASK)
PRED_EN    ``bbl_llc``, ``bbl_slice``,  the accelerator cache sends no FwdReqV or
           ``bbl_acc_cache``            FwdWTfwd, keeps ``m_fwd_`` idle, reads the
                                        prediction fields of ``CONFIG`` as zero and sends
                                        ReqWT where ``W_TYPE`` asks for ReqWTfwd; the home
                                        carries out ReqWTfwd as ReqWT
=========  ===========================  ==================================================

``PRED_EN`` 1 with ``ACC_EN`` 0 is not a legal build, and elaboration stops
with an error. The six legal builds are ``AMO_EN`` 0 or 1 with (``ACC_EN``,
``PRED_EN``) at (1, 1), (1, 0) or (0, 0).

With ``ACC_EN`` 0 the accelerators attach without the cache, as write-through
agents like the compute units: they read with ReqV, escalate a starving ReqV
to ReqS and acknowledge every FwdInv. They keep the ACC class's own weight,
quota and way mask. Only CPU clusters own words, and a CPU cluster owns a
whole line, so the directory keeps one owner per line. Its entry is 24 bits.

======  ==========================================
bits    field
======  ==========================================
1:0     line state (V 0, S 1, O 2)
2       dirty
6:3     owner, meaningful in state O
22:7    sharers
23      fatal
======  ==========================================

A ReqWTfwd stays legal in every build for every class that may send it. With
``PRED_EN`` 0 the home revokes the words of every owner as for ReqWT and sends
no FwdWTfwd. A FwdWTfwd or a predicted FwdReqV that still reaches an
accelerator cache built with ``PRED_EN`` 0 is nacked for the words it does
not own and served otherwise, as in every build.

Request types allowed per class and build:

================  ===================  ===================================
class             ``ACC_EN`` 1         ``ACC_EN`` 0
================  ===================  ===================================
CPU               ReqS, ReqOdata,      ReqS, ReqOdata, ReqWB (whole line)
                  ReqWB (whole line)
CU                ReqV, ReqS, ReqWT,   ReqV, ReqS, ReqWT, ReqWTdata,
                  ReqWTdata, ReqWTfwd  ReqWTfwd
ACC               ReqV, ReqWT, ReqO,   ReqV, ReqS, ReqWT, ReqWTdata,
                  ReqOdata, ReqWB,     ReqWTfwd
                  ReqWTfwd
================  ===================  ===================================

ReqWTdata is in these sets only with ``AMO_EN`` 1.

Illegal requests
----------------

A request is illegal if its type is not a request type of the build, its mask
is empty, a line-granular request (ReqS; ReqOdata and ReqWB from a CPU-class
sender, or from every sender with ``ACC_EN`` 0) has a partial mask, the type is
not allowed for the sender's class, its line is not homed at the receiving
slice, or a ReqWTdata has a mask other than one word or an aligned pair or an
``amo`` code above 8. The slice drops it, answers RspErr to the sender with
the request's ``txn`` and ``mask`` and the error code in ``amo``, and counts it
in ``ILLEGAL_COUNT``. When several causes apply, the first in the table below
is reported.

===============  ======  ================================================
error            code    cause
===============  ======  ================================================
ERR_TYPE         1       not a request type (with ``AMO_EN`` 0 also
                         ReqWTdata, with ``ACC_EN`` 0 also ReqO)
ERR_MASK         2       empty mask, or partial mask on a line request
ERR_CLASS        3       type not allowed for the sender's class
ERR_HOME         4       line not homed at this slice
ERR_AMO          5       bad atomic mask or code
===============  ======  ================================================

Agent protocol
--------------

Every agent acknowledges FwdInv at once with RspInvAck to the home, in every
state, including transient ones. FwdRvkO, FwdReqS, FwdReqO and FwdReqOdata
name the agent as owner and are never nacked. When one of them arrives for
words whose ownership the agent has requested but whose response has not yet
arrived, the agent records it with the pending request and answers when the
response arrives. The home sends at most one such forward per word of a
pending request. FwdReqV is answered with RspV for the words the agent owns
and RspNack for the rest, and is never deferred.

While a ReqWB is outstanding, the agent keeps the written-back words and
answers FwdRvkO, FwdReqS, FwdReqO and FwdReqOdata for them from that copy.
Answering one of these gives up the words, and later forwards for them in the
window are nacked or answered as for words not owned. A FwdReqV sent by the
home is answered from the copy while the words are still held. A FwdReqV sent
by another agent (owner prediction) is nacked in the window, because a write
through the home may already have replaced the written-back value. FwdWBAck
ends the window.

=============  ================================================================
forward        owner's answer
=============  ================================================================
FwdReqV        RspV to ``req`` for owned words, RspNack for the rest
FwdReqS        RspS to ``req`` and RspRvkO to the home, words become Valid
               (a MESI cluster keeps the line Shared)
FwdReqO        RspO to ``req``, words become Invalid
FwdReqOdata    RspOdata to ``req``, words become Invalid
FwdRvkO        RspRvkO to the home, words become Valid
FwdInv         RspInvAck to the home
FwdWBAck       ends the write-back window
=============  ================================================================

A MESI cluster owns whole lines. When it is asked for part of its line by
FwdReqO or FwdReqOdata, it answers the asked words as above and returns every
other word it owns to the home with RspRvkO. A FwdRvkO is answered with one
RspRvkO carrying every word it owns. For FwdReqS it sends RspS for the asked
words and RspRvkO with the whole line. A MESI cluster nacks every FwdWTfwd.

The translation unit never grants E. A FwdInv that reaches it while a GetS is
outstanding (Invalid-to-Shared) is acknowledged at once and recorded. When the
data arrives the load is served with ``m_l2rsp_inv`` set, so the L2 uses the
line once and does not keep it. A FwdInv that reaches it during an upgrade
from Shared is acknowledged and passed to the L2, which drops its copy and
takes the whole line from the RspOdata.

A requester that receives RspNack retries the refused words. The retry count
is kept per request and counts nacked rounds. After ``CTRL`` retry limit
nacked rounds the accelerator cache sends one ReqOdata for the refused words,
and the compute unit one ReqS for the whole line. Neither is ever nacked. A
nacked ReqWTfwd or owner-predicted FwdWTfwd is re-sent to the home as ReqWTfwd
and, after the same limit, as ReqWT.

An owner forward that covers any word still pending at the agent is deferred
whole. It is answered as soon as the response has been applied together with
the operation that the request was sent for. In the accelerator cache that
operation is the atomic or load of a ReqOdata or the buffered stores of a
ReqO. The translation unit replays the forward to the L2 once the line has
reached the L2. The forward does not wait for younger requests of the agent
that wait for the same response, and such a request that runs after the
answer requests the words again. Otherwise a deferred forward, and the home
entry that sent it, could wait behind an unbounded stream of the agent's own
requests to the line.

A FwdInv that reaches the translation unit in its write-back window, or
during an upgrade whose ownership request has been ordered before it (a stale
FwdInv), is acknowledged and changes nothing else.

Ordering and races
------------------

=====================================================  ============================
requests that meet                                     outcome
=====================================================  ============================
two requests from one agent to one line                served in the order sent
requests from different agents to one line             served in the order they
                                                       reach S0, which arbitration
                                                       decides; that order is free
a request and a TSB entry on its line                  the request waits; waiters
                                                       are served oldest first
a response and a forward for one line at one agent     either order; the agent rules
                                                       above give the same result
ReqWB and a forward for the same words                 the forward is answered from
                                                       the write-back copy; the
                                                       ReqWB drops words the sender
                                                       no longer owns
ReqV and a transfer of ownership                       the ReqV may be nacked and is
                                                       retried, then escalated
two misses in one set with every permitted way held    the later one waits and is
                                                       replayed when a way frees
=====================================================  ============================

Errors
------

Tags, directory entries and data words carry SECDED codes. Each is a Hamming
code with an overall parity bit: data bit *j* takes the *j*-th codeword
position that is not a power of two (3, 5, 6, 7, 9 and so on), check bit *k*
is the parity of the positions with bit *k* set, and the top check bit is the
parity of the whole code word. The syndrome in ``ERR_INFO`` is the overall
parity error in bit 6 above the Hamming syndrome in bits 5 to 0, which is the
position of a single flipped bit (0 for the parity bit itself). A directory
entry needs seven bits for the position, so its parity error is in bit 7
(bit 5 in the narrow entry of ``ACC_EN`` 0, as described under Error
injection). The
syndrome is logged for data, tag and directory errors. A single-bit error is
corrected on the fly and counted in ``CE_COUNT``. An uncorrectable data
word is returned poisoned, only that word, and counted in ``UE_COUNT`` with
its address logged. A word recalled from an owner keeps its own value and is
never poisoned by an error in the home's stale copy. An uncorrectable tag or
directory entry is logged as fatal and raises the FATAL cause.

A data word corrected for a response is written back by a scrub, so
``CE_COUNT`` counts a flipped bit once however often you read the word
afterwards. Each slice queues up to four scrubs and carries them out one at a
time, ahead of new requests. A scrub re-reads the word and writes it only if
the error is still there, so a write, write-back or atomic that reaches the
word first is never undone, and a request to the line waits while the scrub
holds it. A scrub is dropped when the queue is full, when the line has left
the slice or is held by a pending request, or when an agent owns the word by
then, because the owner's copy will replace the home copy. The word is then
corrected and counted again at its next read. When one read corrects several
words of a line, only the lowest of them is scrubbed. Words read for a victim
are not scrubbed.

When a directory entry is uncorrectable, the line's tag is still known but
its sharers and owners are not. The line stays in its way, marked fatal, and
is never chosen as a victim. Every later request to it is answered with its
usual response type, with every word poisoned where the response carries
data, and writes to it are dropped. A request that the home was already
answering when its line turned fatal is answered the same way, but only for the
words it is still owed. The sharers and owners are not recalled, because no
entry names them. When a tag is uncorrectable, the line in that way is
unknown. The way is retired: it never hits and is never
chosen as a victim, and a request for the line it held misses and takes the
copy in memory. In both cases the words of the line are lost, and the FATAL
cause tells software so. An INVALIDATE walk that visits the set drops a
fatal line without writing it back and returns a retired way to use. A FLUSH
walk leaves a fatal line in its way, including a line that turns fatal while
the walk waits for its answers. Poison travels with
data in every flit and in ``wuser``/``ruser``, so a poisoned word written back
to memory stays poisoned. An AXI read error poisons the beat it belongs to.

Reset
-----

Resetting ``bbl_llc`` loses the directory. The SoC resets every agent with it,
and software flushes the LLC first if DDR must keep its dirty data. A reset
of ``bbl_llc`` drops its AXI valids and burst state, so a burst in flight is
cut. Reset the AXI slaves of the four masters together with ``bbl_llc``.

After reset a slice clears its tags, one set per cycle, before its first
lookup. Requests taken meanwhile wait, so at 512 sets the first answer comes
about 580 cycles after reset.

``bbl_mesi_tu`` and ``bbl_acc_cache`` may be reset alone once software has
flushed the agent (every owned word written back and acknowledged) and the unit
has raised ``quiesce_ack`` in answer to ``quiesce_req``. ``bbl_mesi_tu`` can
still take an L2 request in the first cycle that ``quiesce_req`` is high, and
finishes it before ``quiesce_ack``. ``bbl_acc_cache`` takes no datapath request
while it is high. Once nothing is outstanding (an open write-back still needs
its FwdWBAck from the forward link) it keeps its forward ``rx_ready`` low, so
new forwards wait in the NoC, finishes every forward it has accepted, and
raises ``quiesce_ack``. The ack comes at least three cycles after ``rx_ready``
falls, so a forward that lands in the cycle ``rx_ready`` falls or in the cycle
after is finished first. After reset it acknowledges every FwdInv, including
one for a line it does not hold, and nacks FwdReqV and FwdWTfwd for words it
does not own. Its links come up again as described under Links.

Performance figures
-------------------

===================================  ======  ==================================
figure                               target  definition
===================================  ======  ==================================
shared-read hit latency              10      cycles from the cycle a ReqS flit
                                             is accepted at a slice's request
                                             port to the cycle its second
                                             response flit leaves the slice's
                                             response port, unloaded
lookups per cycle                    0.85    one slice, sixteen agents, 70%
                                             reads (ReqS from CPUs, ReqV from
                                             CUs and accelerators) and 30%
                                             one-word ReqWT from CUs, every
                                             request a hit on a line that no
                                             agent owns and, for ReqWT, that no
                                             agent shares
CPU latency under a CU flood         4x      99.9th percentile CPU miss latency
                                             with eight CUs saturating one
                                             slice, against the unloaded value
class share                          ±5%     delivered lookups per class against
                                             the programmed weights
ReqV progress                        limit   every read completes within the
                                     + 1     retry limit plus one escalation
===================================  ======  ==================================
