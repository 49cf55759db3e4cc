// Write-through compute unit model

`include "bbl_defs.vh"

module bbl_cu_bfm
  import bbl_tb_pkg::*;
#(
    parameter int AGENT = 4
) (
    input  logic                        clk,
    input  logic                        rst,
    output logic                        m_req_valid,
    output logic [ `BBL_REQ_FLIT_W-1:0] m_req_flit,
    output logic                        m_req_tx_ready,
    input  logic                        m_req_credit,
    input  logic                        m_req_rx_ready,
    input  logic                        s_fwd_valid,
    input  logic [`BBL_HALF_FLIT_W-1:0] s_fwd_flit,
    input  logic                        s_fwd_tx_ready,
    output logic                        s_fwd_credit,
    output logic                        s_fwd_rx_ready,
    input  logic                        s_rsp_valid,
    input  logic [`BBL_HALF_FLIT_W-1:0] s_rsp_flit,
    input  logic                        s_rsp_tx_ready,
    output logic                        s_rsp_credit,
    output logic                        s_rsp_rx_ready,
    output logic                        m_rsp_valid,
    output logic [`BBL_HALF_FLIT_W-1:0] m_rsp_flit,
    output logic                        m_rsp_tx_ready,
    input  logic                        m_rsp_credit,
    input  logic                        m_rsp_rx_ready
);

  localparam int KIND_READ = 0;
  localparam int KIND_WRITE = 1;
  localparam int KIND_AMO = 2;
  localparam int KIND_COUNT = 3;
  localparam int KIND_ATOMIC = 4;
  localparam int TXNS = 32;

  typedef struct {
    bit          busy;
    int          kind;
    logic [4:0]  mtype;
    laddr_t      line;
    mask_t       mask;
    mask_t       covered;
    mask_t       nacked;
    line_t       wdata;
    logic [3:0]  amo;
    bit          wide;
    longint      seq;
    int          epoch;
    longint      start;
    int          retries;
    bit          inv_seen;
    bit          reported;
    logic [63:0] expected;
    logic [39:0] addr;
  } txn_t;

  typedef struct {
    logic [39:0] addr;
    logic [31:0] expected;
    int          txn;
    longint      start;
  } load_t;

  // Link ends
  bbl_tb_link_tx #(
      .WIDTH(`BBL_REQ_FLIT_W)
  ) u_req_tx (
      .clk       (clk),
      .rst       (rst),
      .m_valid   (m_req_valid),
      .m_flit    (m_req_flit),
      .m_tx_ready(m_req_tx_ready),
      .m_credit  (m_req_credit),
      .m_rx_ready(m_req_rx_ready)
  );

  bbl_tb_link_tx #(
      .WIDTH(`BBL_HALF_FLIT_W)
  ) u_rsp_tx (
      .clk       (clk),
      .rst       (rst),
      .m_valid   (m_rsp_valid),
      .m_flit    (m_rsp_flit),
      .m_tx_ready(m_rsp_tx_ready),
      .m_credit  (m_rsp_credit),
      .m_rx_ready(m_rsp_rx_ready)
  );

  bbl_tb_link_rx #(
      .WIDTH(`BBL_HALF_FLIT_W),
      .DEPTH(`BBL_FWD_CREDITS),
      .NAME ($sformatf("cu%0d forward", AGENT))
  ) u_fwd_rx (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (s_fwd_valid),
      .s_flit    (s_fwd_flit),
      .s_tx_ready(s_fwd_tx_ready),
      .s_credit  (s_fwd_credit),
      .s_rx_ready(s_fwd_rx_ready),
      .hold      (1'b0)
  );

  bbl_tb_link_rx #(
      .WIDTH(`BBL_HALF_FLIT_W),
      .DEPTH(`BBL_RSP_CREDITS),
      .NAME ($sformatf("cu%0d response", AGENT))
  ) u_rsp_rx (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (s_rsp_valid),
      .s_flit    (s_rsp_flit),
      .s_tx_ready(s_rsp_tx_ready),
      .s_credit  (s_rsp_credit),
      .s_rx_ready(s_rsp_rx_ready),
      .hold      (1'b0)
  );

  // Local state
  txn_t                   txns            [   TXNS];
  load_t                  loads           [      $];
  logic            [31:0] cache_value     [waddr_t];
  longint                 cache_wseq      [waddr_t];
  int                     own_epoch       [waddr_t];
  bit                     shared_line     [laddr_t];
  longint                 seq;
  int                     epoch;
  int                     next_txn;
  int                     max_outstanding;
  bit                     wcb_valid;
  laddr_t                 wcb_line;
  mask_t                  wcb_mask;
  bit                     wcb_wtfwd;
  line_t                  wcb_data;
  longint                 wcb_since;
  longint unsigned        rng;
  int                     ops_done;
  int                     escalations;
  int                     nacks_seen;
  int                     errors_seen;
  bit                     expect_errors;
  logic            [ 3:0] last_error;

  initial begin
    rng = rng_seed(AGENT);
    max_outstanding = 12;
    expect_errors = 0;
  end

  function automatic int node();
    return AGENT;
  endfunction

  function automatic int busy_count(bit writes_only);
    int count = 0;
    for (int t = 0; t < TXNS; t++)
    if (txns[t].busy && (!writes_only || txns[t].kind != KIND_READ)) count++;
    return count;
  endfunction

  function automatic int alloc_txn();
    for (int k = 0; k < TXNS; k++) begin
      int t = (next_txn + k) % TXNS;
      if (!txns[t].busy) begin
        next_txn = (t + 1) % TXNS;
        return t;
      end
    end
    return -1;
  endfunction

  // Build and queue one request
  function automatic void send_request(int t, logic [4:0] mtype, laddr_t line, mask_t mask,
                                       line_t data, logic [3:0] amo);
    msg_t msg;
    msg.hdr.mtype = mtype;
    msg.hdr.src = 5'(AGENT);
    msg.hdr.dst = 5'(AGENTS + home_of(line));
    msg.hdr.addr = line;
    msg.hdr.mask = mask;
    msg.hdr.req = 4'(AGENT);
    msg.hdr.txn = 5'(t);
    msg.hdr.htxn = '0;
    msg.hdr.amo = amo;
    msg.hdr.half = 0;
    msg.data = data;
    msg.poison = '0;
    txns[t].busy = 1;
    txns[t].mtype = mtype;
    txns[t].line = line;
    txns[t].mask = mask;
    txns[t].covered = '0;
    txns[t].nacked = '0;
    txns[t].wdata = data;
    txns[t].amo = amo;
    txns[t].seq = seq++;
    txns[t].epoch = epoch;
    txns[t].start = cycle;
    txns[t].inv_seen = 0;
    txns[t].reported = 0;
    u_req_tx.push(make_req_flit(msg));
  endfunction

  function automatic void send_answer(logic [4:0] mtype, hdr_t fwd, mask_t mask, int dst);
    msg_t msg;
    half_flit_t flits[$];
    msg.hdr = fwd;
    msg.hdr.mtype = mtype;
    msg.hdr.src = 5'(AGENT);
    msg.hdr.dst = 5'(dst);
    msg.hdr.mask = mask;
    msg.hdr.amo = '0;
    msg.hdr.half = 0;
    msg.data = '0;
    msg.poison = '0;
    split_msg(msg, flits);
    foreach (flits[i]) u_rsp_tx.push(flits[i]);
  endfunction

  // Write-coalescing buffer to a ReqWT
  task automatic flush_wcb();
    int t;
    if (!wcb_valid) return;
    t = alloc_txn();
    while (t < 0 || busy_count(
        0
    ) >= max_outstanding) begin
      @(posedge clk);
      t = alloc_txn();
    end
    txns[t].kind = KIND_WRITE;
    txns[t].retries = 0;
    send_request(t, (wcb_wtfwd || (knob_wtfwd && rng_pct(rng, 30))) ? `BBL_REQ_WTFWD : `BBL_REQ_WT,
                 wcb_line, wcb_mask, wcb_data, '0);
    for (int w = 0; w < 16; w++) if (wcb_mask[w]) cache_wseq[{wcb_line, 4'(w)}] = txns[t].seq;
    wcb_valid = 0;
  endtask

  task automatic wait_txn_slot(output int t);
    t = alloc_txn();
    while (t < 0 || busy_count(
        0
    ) >= max_outstanding) begin
      @(posedge clk);
      t = alloc_txn();
    end
  endtask

  // Program operations
  task automatic do_load(op_t op);
    waddr_t waddr = waddr_of(op.addr);
    laddr_t line = line_of(op.addr);
    load_t load;
    int t;
    load.addr = op.addr;
    load.expected = bbl_ref_pkg::expect_load(AGENT, op.addr);
    load.start = cycle;
    if (verbose)
      note($sformatf(
           "cu%0d load %h expects %h, cached %0d",
           AGENT,
           op.addr,
           load.expected,
           cache_value.exists(
               waddr
           )
           ));
    if (cache_value.exists(
            waddr
        ) && (op.variant != VAR_SHARED || (own_epoch.exists(
            waddr
        ) && own_epoch[waddr] == epoch))) begin
      bbl_ref_pkg::check_load(AGENT, op.addr, load.expected, cache_value[waddr], 0,
                              "load (local hit)");
      return;
    end
    wait_txn_slot(t);
    load.txn = t;
    txns[t].kind = KIND_READ;
    txns[t].retries = 0;
    if (op.variant == VAR_SHARED) begin
      send_request(t, `BBL_REQ_S, line, '1, '0, '0);
    end else begin
      mask_t mask = mask_t'(1) << word_of(op.addr);
      if (op.variant != VAR_WORD) begin
        if (op.variant == VAR_FULL || rng_pct(rng, 30)) mask = '1;
        else if (rng_pct(rng, 40)) mask |= mask_t'(rng_next(rng));
      end
      send_request(t, `BBL_REQ_V, line, mask, '0, '0);
    end
    loads.push_back(load);
  endtask

  // A store waits for older loads of its word, whose retries would otherwise see it
  task automatic wait_older_loads(logic [39:0] addr);
    bit found = 1;
    while (found) begin
      found = 0;
      foreach (loads[i]) if (waddr_of(loads[i].addr) == waddr_of(addr)) found = 1;
      if (found) @(posedge clk);
    end
  endtask

  task automatic do_store(op_t op);
    laddr_t line = line_of(op.addr);
    int w = word_of(op.addr);
    wait_older_loads(op.addr);
    bbl_ref_pkg::note_store(AGENT, op.addr, op.data);
    if (verbose) note($sformatf("cu%0d store %h value %h", AGENT, op.addr, op.data));
    cache_value[waddr_of(op.addr)] = op.data;

    // Fills skip this word until its write has been sent
    cache_wseq[waddr_of(op.addr)]  = 64'h7FFF_FFFF_FFFF_FFFF;
    own_epoch[waddr_of(op.addr)]   = epoch;
    if (wcb_valid && wcb_line != line) flush_wcb();
    if (!wcb_valid) begin
      wcb_valid = 1;
      wcb_line  = line;
      wcb_mask  = '0;
      wcb_wtfwd = 0;
      wcb_since = cycle;
    end
    if (op.variant == VAR_WTFWD) wcb_wtfwd = 1;
    wcb_mask[w] = 1'b1;
    wcb_data[w*32+:32] = op.data;
    if (op.variant != VAR_COALESCE) flush_wcb();
  endtask

  // An atomic waits for older ReqWTfwd writes of its words, because an owner
  // may refuse a forwarded word, which is then written only by its re-send
  task automatic wait_older_wtfwd(laddr_t line, mask_t mask);
    bit found = 1;
    while (found) begin
      found = 0;
      foreach (txns[t])
      if (txns[t].busy && txns[t].kind == KIND_WRITE && txns[t].mtype == `BBL_REQ_WTFWD &&
          txns[t].line == line && (txns[t].mask & mask) != '0)
        found = 1;
      if (found) @(posedge clk);
    end
  endtask

  task automatic do_amo(op_t op, bit count);
    int t;
    line_t data = '0;
    int w = word_of(op.addr);
    mask_t mask = op.wide ? (mask_t'(3) << w) : (mask_t'(1) << w);
    wait_older_loads(op.addr);
    if (op.wide) wait_older_loads(op.addr + 4);
    if (wcb_valid && wcb_line == line_of(op.addr)) flush_wcb();
    wait_older_wtfwd(line_of(op.addr), mask);
    wait_txn_slot(t);
    txns[t].addr = op.addr;
    txns[t].wide = op.wide;
    if (op.kind == OP_ATOMIC) begin
      txns[t].kind = KIND_ATOMIC;
      txns[t].expected = 64'(bbl_ref_pkg::note_atomic_issue(AGENT, op.addr, op.amo, {
                                                               op.data_hi, op.data}, op.wide));
      data[w*32+:32] = op.data;
      if (op.wide) data[(w+1)*32+:32] = op.data_hi;
      send_request(t, `BBL_REQ_WTDATA, line_of(op.addr), mask, data, op.amo);
    end else if (count) begin
      bbl_ref_pkg::note_count_issue(AGENT, op.addr);
      txns[t].kind   = KIND_COUNT;
      data[w*32+:32] = 32'd1;
      send_request(t, `BBL_REQ_WTDATA, line_of(op.addr), mask, data, `BBL_AMO_ADD);
    end else begin
      txns[t].kind = KIND_AMO;
      txns[t].expected =
          bbl_ref_pkg::note_amo(AGENT, op.addr, op.amo, {op.data_hi, op.data}, op.wide);
      data[w*32+:32] = op.data;
      if (op.wide) data[(w+1)*32+:32] = op.data_hi;
      send_request(t, `BBL_REQ_WTDATA, line_of(op.addr), mask, data, op.amo);
    end
    for (int k = 0; k < (op.wide ? 2 : 1); k++) begin
      cache_value.delete(waddr_of(op.addr) + k);
      cache_wseq[waddr_of(op.addr)+k] = seq++;
    end
  endtask

  task automatic do_release();
    flush_wcb();
    while (busy_count(0) != 0 || loads.size() != 0) @(posedge clk);
  endtask

  function automatic void do_acquire();
    cache_value.delete();
    shared_line.delete();
    epoch++;
  endfunction

  // Program thread
  initial begin
    op_t op;
    seq = 0;
    epoch = 0;
    next_txn = 0;
    wcb_valid = 0;
    ops_done = 0;
    escalations = 0;
    nacks_seen = 0;
    errors_seen = 0;
    forever begin
      @(posedge clk);
      while (rst || prog[AGENT].size() == 0) @(posedge clk);
      op = prog[AGENT].pop_front();
      case (op.kind)
        OP_LOAD: do_load(op);
        OP_STORE: do_store(op);
        OP_AMO: do_amo(op, 0);
        OP_COUNT: do_amo(op, 1);
        OP_ATOMIC: do_amo(op, 0);
        OP_RELEASE: do_release();
        OP_ACQUIRE: do_acquire();
        OP_BARRIER: barrier_wait(AGENT);
        OP_IDLE: repeat (op.delay) @(posedge clk);
        OP_FLUSH: do_release();
        OP_POINT: begin
          do_release();
          at_point[AGENT] = 1;
          wait (!at_point[AGENT]);
        end
        OP_END: agent_done[AGENT] = 1;
        default: fail($sformatf("cu%0d: operation %0d not supported", AGENT, op.kind));
      endcase
      ops_done++;
    end
  end

  // Words arriving for a read
  function automatic void fill_words(int t, hdr_t hdr, logic [255:0] data, logic [7:0] poison);
    mask_t words = flit_words(hdr);
    for (int w = 0; w < 16; w++) begin
      waddr_t waddr = {hdr.addr, 4'(w)};
      logic [31:0] value = data[(w%8)*32+:32];
      if (!words[w]) continue;
      for (int i = 0; i < loads.size(); i++) begin
        if (loads[i].txn == t && waddr_of(loads[i].addr) == waddr) begin
          bbl_ref_pkg::check_load(AGENT, loads[i].addr, loads[i].expected, value, poison[w%8],
                                  $sformatf("load (%s)", type_name(hdr.mtype)));
          loads.delete(i);
          i--;
        end
      end
      if (txns[t].epoch == epoch && !txns[t].inv_seen && !poison[w%8] && (!cache_wseq.exists(
              waddr
          ) || cache_wseq[waddr] < txns[t].seq))
        cache_value[waddr] = value;
    end
  endfunction

  // A read that finished with refused words is retried, then escalated
  function automatic void retry_read(int t);
    int retry = alloc_txn();
    if (retry < 0) begin
      fail($sformatf("cu%0d: no txn free to retry line %h", AGENT, txns[t].line));
      return;
    end
    txns[retry].kind = KIND_READ;
    txns[retry].retries = txns[t].retries + 1;
    bbl_ref_pkg::progress_retry(AGENT, t, retry);
    if (txns[retry].retries >= knob_retry_limit) begin
      escalations++;
      send_request(retry, `BBL_REQ_S, txns[t].line, '1, '0, '0);
    end else begin
      send_request(retry, `BBL_REQ_V, txns[t].line, txns[t].nacked, '0, '0);
    end
    foreach (loads[i]) if (loads[i].txn == t) loads[i].txn = retry;
  endfunction

  function automatic void retry_write(int t);
    int retry = alloc_txn();
    mask_t resend = txns[t].nacked;
    if (retry < 0) begin
      fail($sformatf("cu%0d: no txn free to retry write to line %h", AGENT, txns[t].line));
      return;
    end

    // Drop nacked words that a younger write has replaced, or the retry would undo it
    for (int w = 0; w < 16; w++) begin
      waddr_t waddr = {txns[t].line, 4'(w)};
      if (resend[w] && cache_wseq.exists(waddr) && cache_wseq[waddr] != txns[t].seq) resend[w] = 0;
    end
    if (resend == 0) return;
    txns[retry].kind = KIND_WRITE;
    txns[retry].retries = txns[t].retries + 1;
    bbl_ref_pkg::progress_retry(AGENT, t, retry);
    send_request(retry, (txns[retry].retries >= knob_retry_limit) ? `BBL_REQ_WT : txns[t].mtype,
                 txns[t].line, resend, txns[t].wdata, '0);
    for (int w = 0; w < 16; w++)
    if (resend[w]) cache_wseq[{txns[t].line, 4'(w)}] = txns[retry].seq;
  endfunction

  // Responses to this unit
  function automatic void take_response(half_flit_t flit);
    hdr_t hdr = unpack_hdr(flit[`BBL_HDR_W-1:0]);
    int t = int'(hdr.txn);
    mask_t words = flit_words(hdr);
    logic [255:0] data = flit[`BBL_FLIT_DATA_MSB:`BBL_FLIT_DATA_LSB];
    logic [7:0] poison = flit[`BBL_FLIT_POISON_MSB:`BBL_FLIT_POISON_LSB];
    if (!txns[t].busy || txns[t].line != hdr.addr) begin
      fail($sformatf("cu%0d: response for no request: %s", AGENT, hdr_text(hdr)));
      return;
    end
    case (hdr.mtype)
      `BBL_RSP_V, `BBL_RSP_S: begin
        if (txns[t].kind != KIND_READ)
          fail($sformatf("cu%0d: read data for a write: %s", AGENT, hdr_text(hdr)));
        fill_words(t, hdr, data, poison);
        if (hdr.mtype == `BBL_RSP_S && txns[t].epoch == epoch && !txns[t].inv_seen)
          shared_line[hdr.addr] = 1;
      end
      `BBL_RSP_NACK: begin
        nacks_seen++;
        if (txns[t].mtype == `BBL_REQ_S || txns[t].mtype == `BBL_REQ_WT ||
            txns[t].mtype == `BBL_REQ_WTDATA)
          fail($sformatf("cu%0d: %s nacked: %s", AGENT, type_name(txns[t].mtype), hdr_text(hdr)));
        txns[t].nacked |= words;
      end
      `BBL_RSP_WT: begin
        if (txns[t].kind != KIND_WRITE)
          fail($sformatf("cu%0d: RspWT for a %s: %s", AGENT, type_name(txns[t].mtype), hdr_text(hdr)
               ));
      end
      `BBL_RSP_WTDATA: begin
        int w = int'(txns[t].addr[5:2]);
        logic [63:0] old_value;
        logic [1:0] old_poison;
        old_value[31:0]  = data[(w%8)*32+:32];
        old_value[63:32] = txns[t].wide ? data[((w+1)%8)*32+:32] : 32'b0;
        old_poison = {txns[t].wide ? poison[(w+1)%8] : 1'b0, poison[w%8]};
        if (txns[t].kind == KIND_COUNT) begin
          bbl_ref_pkg::note_count_result(AGENT, txns[t].addr, old_value[31:0]);
        end else if (txns[t].kind == KIND_AMO) begin
          bbl_ref_pkg::check_amo_old(AGENT, txns[t].addr, txns[t].wide, txns[t].expected, old_value,
                                     old_poison);
        end else if (txns[t].kind == KIND_ATOMIC) begin
          bbl_ref_pkg::note_atomic_result(AGENT, txns[t].addr, int'(txns[t].expected), old_value,
                                          old_poison != 0);
        end else begin
          fail($sformatf("cu%0d: RspWTdata for a %s", AGENT, type_name(txns[t].mtype)));
        end
      end
      `BBL_RSP_ERR: begin
        errors_seen++;
        last_error = hdr.amo;
        if (!expect_errors)
          fail($sformatf("cu%0d: %s answered %s", AGENT, type_name(txns[t].mtype), hdr_text(hdr)));
        words = txns[t].mask & ~txns[t].covered;
        for (int i = 0; i < loads.size(); i++) begin
          if (loads[i].txn == t) begin
            loads.delete(i);
            i--;
          end
        end
      end
      default: fail($sformatf("cu%0d: unexpected response %s", AGENT, hdr_text(hdr)));
    endcase
    txns[t].covered |= words;
    if ((txns[t].covered & txns[t].mask) == txns[t].mask) begin
      txns[t].busy = 0;
      if (txns[t].nacked != 0 && hdr.mtype != `BBL_RSP_ERR) begin
        if (txns[t].kind == KIND_READ) retry_read(t);
        else retry_write(t);
      end
    end
  endfunction

  // Forwards to this unit
  function automatic void take_forward(half_flit_t flit);
    hdr_t hdr = unpack_hdr(flit[`BBL_HDR_W-1:0]);
    case (hdr.mtype)
      `BBL_FWD_INV: begin
        // Words written here since the last acquire are the newest copy and stay
        for (int w = 0; w < 16; w++) begin
          waddr_t waddr = {hdr.addr, 4'(w)};
          if (!own_epoch.exists(waddr) || own_epoch[waddr] != epoch) cache_value.delete(waddr);
        end
        shared_line.delete(hdr.addr);
        for (int t = 0; t < TXNS; t++)
        if (txns[t].busy && txns[t].line == hdr.addr && txns[t].mtype == `BBL_REQ_S)
          txns[t].inv_seen = 1;
        send_answer(`BBL_RSP_INV_ACK, hdr, hdr.mask, int'(hdr.src));
      end
      `BBL_FWD_REQ_V, `BBL_FWD_WTFWD: begin
        if (hdr.mtype == `BBL_FWD_REQ_V || hdr.half == 0 || hdr.mask[7:0] == 0)
          send_answer(`BBL_RSP_NACK, hdr, hdr.mask, int'(hdr.req));
      end
      default:
      fail($sformatf("cu%0d: a compute unit owns nothing but gets %s", AGENT, hdr_text(hdr)));
    endcase
  endfunction

  // Response and forward processing, with random stalls for backpressure
  always @(posedge clk) begin
    if (!rst) begin
      if (u_rsp_rx.size() != 0 && rng_pct(rng, knob_agent_ready_pct)) take_response(u_rsp_rx.pop());
      if (u_fwd_rx.size() != 0 && rng_pct(rng, knob_agent_ready_pct)) take_forward(u_fwd_rx.pop());
      for (int t = 0; t < TXNS; t++) begin
        if (txns[t].busy && !txns[t].reported && cycle - txns[t].start > longint'(knob_req_bound)) begin
          txns[t].reported = 1;
          fail($sformatf(
               "cu%0d: %s line %h txn %0d open for %0d cycles",
               AGENT,
               type_name(
                   txns[t].mtype
               ),
               txns[t].line,
               t,
               knob_req_bound
               ));
        end
      end
    end
  end

  // Any request, legal or not, for the error tests; waits for its answer
  task automatic send_raw(input logic [4:0] mtype, input laddr_t line, input mask_t mask,
                          input int dst, input logic [3:0] amo, output logic [3:0] code);
    int   t;
    msg_t msg;
    wait_txn_slot(t);
    txns[t].kind = KIND_WRITE;
    txns[t].retries = 0;
    send_request(t, mtype, line, mask, '0, amo);
    msg = parse_req_flit(u_req_tx.queue[u_req_tx.queue.size()-1]);
    msg.hdr.dst = 5'(dst);
    u_req_tx.queue[u_req_tx.queue.size()-1] = make_req_flit(msg);
    errors_seen = 0;
    while (txns[t].busy) @(posedge clk);
    code = (errors_seen != 0) ? last_error : 4'h0;
  endtask

  // A ReqV whose data no load checks, for a line whose answer is not specified
  task automatic probe_read(input laddr_t line, input mask_t mask);
    int t;
    wait_txn_slot(t);
    txns[t].kind = KIND_READ;
    txns[t].retries = 0;
    send_request(t, `BBL_REQ_V, line, mask, '0, '0);
    while (txns[t].busy) @(posedge clk);
    do_acquire();
  endtask

  // State for a reset of this unit alone
  function automatic void clear();
    for (int t = 0; t < TXNS; t++) txns[t].busy = 0;
    loads.delete();
    cache_value.delete();
    cache_wseq.delete();
    own_epoch.delete();
    shared_line.delete();
    wcb_valid = 0;
  endfunction

endmodule
