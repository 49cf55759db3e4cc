// Accelerator cache testbench

`include "bbl_defs.vh"

module tb_acc_cache #(
    parameter int PRED_EN = 1
);

  localparam int AGENT = 12;
  localparam int WATCHDOG_CYCLES = 4000000;
  localparam int WAIT_LIMIT = 20000;
  localparam int FLIT_W = `BBL_HALF_FLIT_W;
  localparam int REQ_W = `BBL_REQ_FLIT_W;
  localparam int OWNER_HOME = -1;
  localparam int OWNER_RECALL = -2;
  localparam int LINES = 24;
  localparam int RECORDS = 32;
  localparam int DP_LOAD = 0;
  localparam int DP_STORE = 1;
  localparam int DP_AMO = 2;
  localparam int DP_FENCE = 3;
  localparam int EXP_NONE = 0;
  localparam int EXP_EXACT = 1;
  localparam int EXP_SEEN = 2;
  localparam int EXP_FENCE = 3;
  localparam logic [15:0] LOW_HALF = 16'h00FF;

  typedef logic [FLIT_W-1:0] flit_t;
  typedef logic [REQ_W-1:0] req_flit_t;
  typedef int unsigned word_t;

  typedef struct {
    flit_t  flit;
    longint ready_at;
  } queued_t;

  typedef struct {
    req_flit_t flit;
    longint    ready_at;
  } request_t;

  typedef struct {
    bit          active;
    int          kind;
    longint      line;
    logic [15:0] mask;
    int          x;
    logic [15:0] x_left;
    logic [15:0] h_left;
    bit          busy;
    word_t       sent[16];
  } record_t;

  typedef struct {
    int         op;
    longint     addr;
    word_t      wdata;
    int         amo;
    bit         aq;
    bit         rl;
    logic [1:0] pred;
    logic [1:0] succ;
    int         gap;
    bit         error;
  } dp_op_t;

  typedef struct {
    int     kind;
    longint key;
    word_t  value;
    int     lb;
    longint accepted;
    int     release_id;
    bit     error;
  } expect_t;

  typedef struct {
    longint key;
    int     x;
    longint release_at;
  } hold_t;

  typedef struct {
    int          type_code;
    longint      line;
    logic [15:0] mask;
    int          txn;
    longint      at;
  } logged_t;

  // ---------------------------------------------------------------------
  // Clock, reset and bookkeeping

  logic        clk = 1'b0;
  logic        rst = 1'b1;
  logic        tb_rst = 1'b1;
  longint      cycle = 0;
  int          errors = 0;
  int          passed = 0;
  int          failed = 0;
  int          seed = 1;
  int unsigned rng_state = 32'h1234_5678;

  always #1 clk = ~clk;

  function automatic void error(string message);
    errors++;
    $display("ERROR [%0d] %s", cycle, message);
  endfunction

  function automatic void report(string name, int start_errors);
    if (errors == start_errors) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - start_errors);
    end
  endfunction

  // Draw from the seeded generator
  function automatic int unsigned random32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int below(int limit);
    if (limit <= 1) return 0;
    return int'(random32() % limit);
  endfunction

  // ---------------------------------------------------------------------
  // Device under test

  logic                        m_req_valid;
  req_flit_t                   m_req_flit;
  logic                        m_req_tx_ready;
  logic                        m_req_credit;
  logic                        m_req_rx_ready;
  logic                        s_fwd_valid;
  flit_t                       s_fwd_flit;
  logic                        s_fwd_tx_ready;
  logic                        s_fwd_credit;
  logic                        s_fwd_rx_ready;
  logic                        s_rsp_valid;
  flit_t                       s_rsp_flit;
  logic                        s_rsp_tx_ready;
  logic                        s_rsp_credit;
  logic                        s_rsp_rx_ready;
  logic                        m_rsp_valid;
  flit_t                       m_rsp_flit;
  logic                        m_rsp_tx_ready;
  logic                        m_rsp_credit;
  logic                        m_rsp_rx_ready;
  logic                        m_fwd_valid;
  flit_t                       m_fwd_flit;
  logic                        m_fwd_tx_ready;
  logic                        m_fwd_credit;
  logic                        m_fwd_rx_ready;
  logic                        quiesce_req = 1'b0;
  logic                        quiesce_ack;
  logic                        apb_psel = 1'b0;
  logic                        apb_penable = 1'b0;
  logic                        apb_pwrite = 1'b0;
  logic      [            3:0] apb_paddr = 4'd0;
  logic      [           31:0] apb_pwdata = 32'd0;
  logic      [            3:0] apb_pstrb = 4'hF;
  logic      [           31:0] apb_prdata;
  logic                        apb_pready;
  logic                        apb_pslverr;
  logic                        s_dp_valid = 1'b0;
  logic                        s_dp_ready;
  logic      [            2:0] s_dp_op = 3'd0;
  logic      [`BBL_ADDR_W-1:0] s_dp_addr = '0;
  logic      [           31:0] s_dp_wdata = 32'd0;
  logic      [            3:0] s_dp_amo = 4'd0;
  logic                        s_dp_aq = 1'b0;
  logic                        s_dp_rl = 1'b0;
  logic      [            1:0] s_dp_pred = 2'd0;
  logic      [            1:0] s_dp_succ = 2'd0;
  logic                        m_dp_valid;
  logic      [           31:0] m_dp_rdata;
  logic                        m_dp_error;

  bbl_acc_cache #(
      .PRED_EN(PRED_EN)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .agent_id      (4'(AGENT)),
      .m_req_valid   (m_req_valid),
      .m_req_flit    (m_req_flit),
      .m_req_tx_ready(m_req_tx_ready),
      .m_req_credit  (m_req_credit),
      .m_req_rx_ready(m_req_rx_ready),
      .s_fwd_valid   (s_fwd_valid),
      .s_fwd_flit    (s_fwd_flit),
      .s_fwd_tx_ready(s_fwd_tx_ready),
      .s_fwd_credit  (s_fwd_credit),
      .s_fwd_rx_ready(s_fwd_rx_ready),
      .s_rsp_valid   (s_rsp_valid),
      .s_rsp_flit    (s_rsp_flit),
      .s_rsp_tx_ready(s_rsp_tx_ready),
      .s_rsp_credit  (s_rsp_credit),
      .s_rsp_rx_ready(s_rsp_rx_ready),
      .m_rsp_valid   (m_rsp_valid),
      .m_rsp_flit    (m_rsp_flit),
      .m_rsp_tx_ready(m_rsp_tx_ready),
      .m_rsp_credit  (m_rsp_credit),
      .m_rsp_rx_ready(m_rsp_rx_ready),
      .m_fwd_valid   (m_fwd_valid),
      .m_fwd_flit    (m_fwd_flit),
      .m_fwd_tx_ready(m_fwd_tx_ready),
      .m_fwd_credit  (m_fwd_credit),
      .m_fwd_rx_ready(m_fwd_rx_ready),
      .quiesce_req   (quiesce_req),
      .quiesce_ack   (quiesce_ack),
      .s_apb_psel    (apb_psel),
      .s_apb_penable (apb_penable),
      .s_apb_pwrite  (apb_pwrite),
      .s_apb_paddr   (apb_paddr),
      .s_apb_pwdata  (apb_pwdata),
      .s_apb_pstrb   (apb_pstrb),
      .s_apb_prdata  (apb_prdata),
      .s_apb_pready  (apb_pready),
      .s_apb_pslverr (apb_pslverr),
      .s_dp_valid    (s_dp_valid),
      .s_dp_ready    (s_dp_ready),
      .s_dp_op       (s_dp_op),
      .s_dp_addr     (s_dp_addr),
      .s_dp_wdata    (s_dp_wdata),
      .s_dp_amo      (s_dp_amo),
      .s_dp_aq       (s_dp_aq),
      .s_dp_rl       (s_dp_rl),
      .s_dp_pred     (s_dp_pred),
      .s_dp_succ     (s_dp_succ),
      .m_dp_valid    (m_dp_valid),
      .m_dp_rdata    (m_dp_rdata),
      .m_dp_error    (m_dp_error)
  );

  // ---------------------------------------------------------------------
  // Link ends of the network model

  logic req_freed = 1'b0;
  logic rsp_freed = 1'b0;
  bit req_credit_hold = 1'b0;
  bit rsp_credit_hold = 1'b0;
  int req_owed = 0;
  int rsp_owed = 0;
  logic fwd_out_freed = 1'b0;
  logic fwd_offer = 1'b0;
  flit_t fwd_offer_flit = '0;
  logic fwd_offer_ready;
  logic rsp_offer = 1'b0;
  flit_t rsp_offer_flit = '0;
  logic rsp_offer_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_link_up[5];
  logic unused_credits_a[3];
  logic unused_credits_b[3];
  logic unused_fwd_m_valid;
  logic unused_rsp_m_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  bbl_credit_rx #(
      .POOLS(1),
      .DEPTH(`BBL_REQ_POOL_CREDITS)
  ) req_sink (
      .clk        (clk),
      .rst        (tb_rst),
      .s_valid    (m_req_valid),
      .s_pool     (1'b0),
      .s_tx_ready (m_req_tx_ready),
      .s_rx_ready (m_req_rx_ready),
      .s_credit   (m_req_credit),
      .entry_freed(req_freed),
      .link_up    (unused_link_up[0])
  );

  bbl_credit_rx #(
      .POOLS(1),
      .DEPTH(`BBL_RSP_CREDITS)
  ) rsp_sink (
      .clk        (clk),
      .rst        (tb_rst),
      .s_valid    (m_rsp_valid),
      .s_pool     (1'b0),
      .s_tx_ready (m_rsp_tx_ready),
      .s_rx_ready (m_rsp_rx_ready),
      .s_credit   (m_rsp_credit),
      .entry_freed(rsp_freed),
      .link_up    (unused_link_up[1])
  );

  bbl_credit_rx #(
      .POOLS(1),
      .DEPTH(`BBL_FWD_CREDITS)
  ) fwd_out_sink (
      .clk        (clk),
      .rst        (tb_rst),
      .s_valid    (m_fwd_valid),
      .s_pool     (1'b0),
      .s_tx_ready (m_fwd_tx_ready),
      .s_rx_ready (m_fwd_rx_ready),
      .s_credit   (m_fwd_credit),
      .entry_freed(fwd_out_freed),
      .link_up    (unused_link_up[2])
  );

  bbl_credit_tx #(
      .POOLS  (1),
      .CREDITS(`BBL_FWD_CREDITS)
  ) fwd_source (
      .clk       (clk),
      .rst       (tb_rst),
      .s_valid   (fwd_offer),
      .s_pool    (1'b0),
      .s_ready   (fwd_offer_ready),
      .m_valid   (s_fwd_valid),
      .m_tx_ready(s_fwd_tx_ready),
      .m_credit  (s_fwd_credit),
      .m_rx_ready(s_fwd_rx_ready),
      .link_up   (unused_link_up[3]),
      .credits   ({unused_credits_a[0], unused_credits_a[1], unused_credits_a[2]})
  );

  bbl_credit_tx #(
      .POOLS  (1),
      .CREDITS(`BBL_RSP_CREDITS)
  ) rsp_source (
      .clk       (clk),
      .rst       (tb_rst),
      .s_valid   (rsp_offer),
      .s_pool    (1'b0),
      .s_ready   (rsp_offer_ready),
      .m_valid   (s_rsp_valid),
      .m_tx_ready(s_rsp_tx_ready),
      .m_credit  (s_rsp_credit),
      .m_rx_ready(s_rsp_rx_ready),
      .link_up   (unused_link_up[4]),
      .credits   ({unused_credits_b[0], unused_credits_b[1], unused_credits_b[2]})
  );

  assign s_fwd_flit = fwd_offer_flit;
  assign s_rsp_flit = rsp_offer_flit;

  // ---------------------------------------------------------------------
  // Word model

  longint lines             [LINES];
  int     salt = 0;
  word_t  home_val          [longint];
  int     owner             [longint];
  word_t  xval              [longint];
  word_t  acc_hist          [longint] [$];
  int     acc_index         [longint];
  int     home_idx          [longint];
  word_t  ext_hist          [longint] [$];
  int     ext_index         [longint];
  int     ext_cur           [longint];
  int     acq_snap          [longint];
  int     last_seen         [longint];
  word_t  value_counter = 1;

  function automatic longint word_key(longint line, int word);
    return line * 16 + word;
  endfunction

  function automatic longint value_key(longint key, word_t value);
    return (key << 32) | longint'(value);
  endfunction

  function automatic bit acc_word(int word);
    return (word % 2) == 0;
  endfunction

  function automatic word_t initial_value(longint key);
    return 32'hC000_0000 | ((word_t'(key) * 32'd2654435761 + word_t'(salt)) & 32'h0FFF_FFFF);
  endfunction

  // Create the model entry of a word on first use
  function automatic void touch(longint key);
    word_t value;
    if (owner.exists(key)) return;
    value = initial_value(key);
    owner[key] = OWNER_HOME;
    home_val[key] = value;
    acc_hist[key].push_back(value);
    acc_index[value_key(key, value)] = 0;
    home_idx[key] = 0;
    ext_hist[key].push_back(value);
    ext_index[value_key(key, value)] = 0;
    ext_cur[key] = 0;
  endfunction

  function automatic word_t acc_latest(longint key);
    touch(key);
    return acc_hist[key][$];
  endfunction

  function automatic void acc_write(longint key, word_t value);
    touch(key);
    acc_hist[key].push_back(value);
    acc_index[value_key(key, value)] = acc_hist[key].size() - 1;
  endfunction

  function automatic word_t fresh_value();
    value_counter++;
    return value_counter;
  endfunction

  // A virtual agent's write to an odd word becomes visible
  function automatic void ext_write(longint key, word_t value);
    touch(key);
    ext_hist[key].push_back(value);
    ext_index[value_key(key, value)] = ext_hist[key].size() - 1;
    ext_cur[key] = ext_hist[key].size() - 1;
  endfunction

  function automatic void set_home(longint key, word_t value);
    if (key / 16 == trace_line && key % 16 == 1) begin
      $display("  trace [%0d] home word1 %08h -> %08h owner %0d", cycle, home_val[key], value,
               owner[key]);
    end
    home_val[key] = value;
    if (acc_word(int'(key % 16)) && acc_index.exists(value_key(key, value))) begin
      home_idx[key] = acc_index[value_key(key, value)];
    end
  endfunction

  // Check a word that the cache gave away as an owner
  function automatic void check_owner_data(longint key, word_t value, string what,
                                           word_t odd_expected);
    touch(key);
    if (acc_word(int'(key % 16))) begin
      if (!acc_index.exists(value_key(key, value))) begin
        error($sformatf("%s: word %0h value %08h was never written", what, key, value));
      end else if (acc_index[value_key(key, value)] < home_idx[key]) begin
        error($sformatf("%s: word %0h value %08h older than the home copy", what, key, value));
      end
    end else if (value != odd_expected) begin
      error($sformatf("%s: word %0h value %08h, expected %08h", what, key, value, odd_expected));
    end
  endfunction

  function automatic logic [15:0] acc_owned_mask(longint line);
    logic [15:0] mask = '0;
    for (int word = 0; word < 16; word++) begin
      longint key = word_key(line, word);
      if (owner.exists(key) && owner[key] == AGENT) mask[word] = 1'b1;
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------
  // Flits

  function automatic int field(flit_t flit, int lsb, int msb);
    return int'((flit >> lsb) & ((64'd1 << (msb - lsb + 1)) - 1));
  endfunction

  function automatic flit_t make_flit(int type_code, int src, int dst, longint line,
                                      logic [15:0] mask, int req, int txn, int htxn, bit half,
                                      word_t values[16], logic [15:0] poison);
    flit_t flit = '0;
    flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] = type_code[4:0];
    flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB] = src[4:0];
    flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB] = dst[4:0];
    flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB] = line[33:0];
    flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB] = mask;
    flit[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB] = req[3:0];
    flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB] = txn[4:0];
    flit[`BBL_HDR_HTXN_MSB:`BBL_HDR_HTXN_LSB] = htxn[4:0];
    flit[`BBL_HDR_HALF_BIT] = half;
    for (int word = 0; word < 8; word++) begin
      int index = word + (half ? 8 : 0);
      if (mask[index]) begin
        flit[`BBL_FLIT_DATA_LSB+32*word+:32] = values[index];
        flit[`BBL_FLIT_POISON_LSB+word] = poison[index];
      end
    end
    return flit;
  endfunction

  // ---------------------------------------------------------------------
  // Queues toward the cache, one per sending node

  queued_t fwd_q            [32] [$];
  queued_t rsp_q            [32] [$];
  bit      hold_fwd         [32];
  bit      hold_rsp         [32];
  bit      hold_grant_line  [longint];
  queued_t held_grants      [$];
  longint  trace_line = -1;
  int      fwd_current = -1;
  int      rsp_current = -1;
  int      latency_max = 6;

  function automatic bit data_type(int type_code);
    return type_code == `BBL_RSP_V || type_code == `BBL_RSP_S || type_code == `BBL_RSP_ODATA ||
        type_code == `BBL_RSP_RVK_O || type_code == `BBL_RSP_WTDATA ||
        type_code == `BBL_FWD_WTFWD;
  endfunction

  // Queue one message, split into half-line flits when it carries data
  logic [15:0] send_poison = 16'h0000;

  function automatic void send(bit forward, int src, int type_code, longint line, logic [15:0] mask,
                               int req, int txn, int htxn, word_t values[16]);
    longint  ready = cycle + 1 + below(latency_max);
    queued_t entry;
    if (forward && fwd_q[src].size() > 0 && fwd_q[src][$].ready_at > ready) begin
      ready = fwd_q[src][$].ready_at;
    end
    if (!forward && rsp_q[src].size() > 0 && rsp_q[src][$].ready_at > ready) begin
      ready = rsp_q[src][$].ready_at;
    end
    entry.ready_at = ready;
    if (line == trace_line) begin
      $display("  trace [%0d] %s %0h from %0d mask %h txn %0d htxn %0d word1 %08h", cycle,
               forward ? "fwd" : "rsp", type_code, src, mask, txn, htxn, values[1]);
    end
    for (int half = 0; half < 2; half++) begin
      logic [15:0] part = half ? (mask & ~LOW_HALF) : (mask & LOW_HALF);
      if (data_type(type_code) ? (part != 0) : (half == 0)) begin
        entry.flit = make_flit(type_code, src, AGENT, line, mask, req, txn, htxn, half[0], values,
                               send_poison);
        if (forward) fwd_q[src].push_back(entry);
        else if (hold_grant_line.exists(line)) held_grants.push_back(entry);
        else rsp_q[src].push_back(entry);
      end
    end
  endfunction

  function automatic int pick_source(bit forward);
    int start = below(32);
    for (int step = 0; step < 32; step++) begin
      int src = (start + step) % 32;
      if (forward) begin
        if (!hold_fwd[src] && fwd_q[src].size() > 0 && fwd_q[src][0].ready_at <= cycle) return src;
      end else begin
        if (!hold_rsp[src] && rsp_q[src].size() > 0 && rsp_q[src][0].ready_at <= cycle) return src;
      end
    end
    return -1;
  endfunction

  // Offer one flit per plane; a flit leaves when the link takes it
  function automatic void offer_step();
    if (fwd_offer && fwd_offer_ready && fwd_current >= 0) begin
      void'(fwd_q[fwd_current].pop_front());
      fwd_current = -1;
    end
    if (rsp_offer && rsp_offer_ready && rsp_current >= 0) begin
      void'(rsp_q[rsp_current].pop_front());
      rsp_current = -1;
    end
    if (fwd_current >= 0 && hold_fwd[fwd_current]) fwd_current = -1;
    if (rsp_current >= 0 && hold_rsp[rsp_current]) rsp_current = -1;
    if (fwd_current < 0) fwd_current = pick_source(1'b1);
    if (rsp_current < 0) rsp_current = pick_source(1'b0);
    fwd_offer <= (fwd_current >= 0);
    rsp_offer <= (rsp_current >= 0);
    if (fwd_current >= 0) fwd_offer_flit <= fwd_q[fwd_current][0].flit;
    if (rsp_current >= 0) rsp_offer_flit <= rsp_q[rsp_current][0].flit;
  endfunction

  // Send the held responses of every line, as if the home sent them now
  function automatic void release_grants();
    foreach (held_grants[index]) begin
      int src = field(held_grants[index].flit, `BBL_HDR_SRC_LSB, `BBL_HDR_SRC_MSB);
      rsp_q[src].push_back(held_grants[index]);
    end
    held_grants.delete();
    hold_grant_line.delete();
  endfunction

  // Send the held responses of one line, and optionally keep holding later ones
  function automatic void release_line(longint line, bit keep_holding = 1'b0);
    int index = 0;
    while (index < held_grants.size()) begin
      if (longint'(held_grants[index].flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB]) == line) begin
        int src = field(held_grants[index].flit, `BBL_HDR_SRC_LSB, `BBL_HDR_SRC_MSB);
        rsp_q[src].push_back(held_grants[index]);
        held_grants.delete(index);
      end else begin
        index++;
      end
    end
    if (!keep_holding) hold_grant_line.delete(line);
  endfunction

  function automatic bit line_held(longint line);
    foreach (held_grants[index]) begin
      if (longint'(held_grants[index].flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB]) == line) return 1;
    end
    return 0;
  endfunction

  function automatic bit queues_empty();
    for (int src = 0; src < 32; src++) begin
      if (fwd_q[src].size() > 0 || rsp_q[src].size() > 0) return 0;
    end
    return 1;
  endfunction

  // ---------------------------------------------------------------------
  // Forward records

  typedef struct {
    int          x;
    int          type_code;
    longint      line;
    logic [15:0] mask;
    int          txn;
  } owed_t;

  record_t records    [RECORDS];
  owed_t   owed       [      $];
  int      busy_lines [longint];
  hold_t   holds      [      $];
  logged_t request_log[      $];
  logged_t answer_log [      $];

  function automatic int free_record();
    for (int id = 0; id < RECORDS; id++) begin
      if (!records[id].active) return id;
    end
    return -1;
  endfunction

  function automatic int active_records();
    int count = 0;
    for (int id = 0; id < RECORDS; id++) begin
      if (records[id].active) count++;
    end
    return count;
  endfunction

  function automatic bit line_busy(longint line);
    return busy_lines.exists(line) && busy_lines[line] > 0;
  endfunction

  function automatic int home_node(longint line);
    return 16 + int'(line % 4);
  endfunction

  // Send a forward to the cache and open its record
  function automatic int forward(int kind, longint line, logic [15:0] mask, int x,
                                 word_t values[16], int from = -1);
    int id = free_record();
    int src;
    if (id < 0) return -1;
    records[id].active = 1'b1;
    records[id].kind = kind;
    records[id].line = line;
    records[id].mask = mask;
    records[id].x = x;
    records[id].x_left = '0;
    records[id].h_left = '0;
    records[id].busy = 1'b0;
    for (int word = 0; word < 16; word++) begin
      touch(word_key(line, word));
      records[id].sent[word] = home_val[word_key(line, word)];
    end
    src = (from < 0) ? home_node(line) : from;
    case (kind)
      `BBL_FWD_INV: records[id].h_left = mask;
      `BBL_FWD_RVK_O: records[id].h_left = mask;
      `BBL_FWD_REQ_S: begin
        records[id].h_left = mask;
        records[id].x_left = mask;
      end
      default: records[id].x_left = mask;
    endcase
    if (kind == `BBL_FWD_RVK_O || kind == `BBL_FWD_REQ_S) begin
      records[id].busy = 1'b1;
      busy_lines[line] = line_busy(line) ? busy_lines[line] + 1 : 1;
    end
    for (int word = 0; word < 16; word++) begin
      longint key = word_key(line, word);
      if (!mask[word]) continue;
      touch(key);
      if (kind == `BBL_FWD_RVK_O || kind == `BBL_FWD_REQ_S) owner[key] = OWNER_RECALL;
      if (kind == `BBL_FWD_REQ_O || kind == `BBL_FWD_REQ_ODATA) owner[key] = x;
    end
    send(1'b1, src, kind, line, mask, x, id, id, values);
    return id;
  endfunction

  // Virtual owner keeps the words a while, then returns them to the home
  function automatic void hold_words(longint line, logic [15:0] mask, int x);
    for (int word = 0; word < 16; word++) begin
      if (mask[word]) begin
        hold_t hold;
        hold.key = word_key(line, word);
        hold.x = x;
        hold.release_at = cycle + 20 + below(200);
        holds.push_back(hold);
      end
    end
  endfunction

  // Words that agent x has been granted but not yet received
  function automatic bit in_transfer_mask(longint line, logic [15:0] mask, int x);
    for (int id = 0; id < RECORDS; id++) begin
      if (records[id].active && records[id].line == line && (records[id].mask & mask) != 0 &&
          records[id].x == x &&
          (records[id].kind == `BBL_FWD_REQ_O || records[id].kind == `BBL_FWD_REQ_ODATA)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void close_if_done(int id);
    if (records[id].x_left != 0 || records[id].h_left != 0) return;
    if (records[id].busy) busy_lines[records[id].line]--;
    if (records[id].kind == `BBL_FWD_REQ_O || records[id].kind == `BBL_FWD_REQ_ODATA) begin
      // The new owner writes an odd word it took without data
      for (int word = 0; word < 16; word++) begin
        longint key = word_key(records[id].line, word);
        if (records[id].mask[word] && records[id].kind == `BBL_FWD_REQ_O) begin
          xval[key] = fresh_value();
          ext_write(key, xval[key]);
        end
      end
      hold_words(records[id].line, records[id].mask, records[id].x);
    end
    records[id].active = 1'b0;

    // The new owner now answers what it was asked while it waited
    for (int index = owed.size() - 1; index >= 0; index--) begin
      if (owed[index].x == records[id].x && owed[index].line == records[id].line &&
          !in_transfer_mask(
              owed[index].line, owed[index].mask, owed[index].x
          )) begin
        word_t values[16];
        for (int word = 0; word < 16; word++) begin
          longint key = word_key(owed[index].line, word);
          values[word] = xval.exists(key) ? xval[key] : 0;
          if (owed[index].mask[word]) begin
            set_home(key, values[word]);
            for (int other = 0; other < RECORDS; other++) begin
              if (records[other].active && records[other].line == owed[index].line) begin
                records[other].sent[word] = values[word];
              end
            end
          end
        end
        send(1'b0, owed[index].x, owed[index].type_code, owed[index].line, owed[index].mask, AGENT,
             owed[index].txn, 0, values);
        owed.delete(index);
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // Home model

  request_t requests                [$];
  bit       home_hold = 1'b0;
  bit       wback_hold = 1'b0;
  bit       wb_request_hold = 1'b0;
  queued_t  wback_held              [$];
  int       nack_percent = 0;
  bit       nack_all = 1'b0;
  int       race_percent = 0;
  bit       error_next = 1'b0;
  bit       error_write_next = 1'b0;
  bit       error_wb_next = 1'b0;
  longint   poison_key = -1;

  // Virtual owners of other accelerators, as targets of forwarded writes and
  // of the cache's predictions
  int       predict_target = -1;
  bit       target_refuses = 1'b0;
  bit       refuse_once             [longint];
  bit       pred_hold_line          [longint];
  flit_t    pred_held               [$];

  function automatic bit accelerator_agent(int x);
    return x >= 12 && x <= 15;
  endfunction

  // Owner x answers a valid-read or applies a write for the words it owns
  function automatic void virtual_owner(int x, int type_code, longint line, logic [15:0] words,
                                        int txn, word_t data[16], bit refuse_all);
    logic  [15:0] give = '0;
    logic  [15:0] refuse = '0;
    logic  [15:0] left = words;
    word_t        values       [16];
    int           answers      [ $];
    for (int word = 0; word < 16; word++) values[word] = 0;
    // Visit the asked words one by one; a while loop keeps the model small in C++
    while (left != 0) begin
      int     word = lowest_word(left);
      longint key = word_key(line, word);
      left[word] = 1'b0;
      touch(key);
      if (owner[key] == x && !refuse_all && !refuse_once.exists(
              key
          ) && !in_transfer_mask(
              line, 16'(1) << word, x
          )) begin
        give[word] = 1'b1;
        if (type_code == `BBL_FWD_WTFWD) begin
          if (!acc_word(word)) error($sformatf("forwarded write of odd word %0h", key));
          else if (!acc_index.exists(value_key(key, data[word]))) begin
            error($sformatf("forwarded write of word %0h with %08h, never written", key, data[word]
                  ));
          end
          xval[key] = data[word];
        end
        values[word] = xval[key];
      end else begin
        refuse[word] = 1'b1;
        if (refuse_once.exists(key)) refuse_once.delete(key);
      end
    end
    if (give != 0) answers.push_back((type_code == `BBL_FWD_WTFWD) ? `BBL_RSP_WT : `BBL_RSP_V);
    if (refuse != 0) answers.push_back(`BBL_RSP_NACK);
    while (answers.size() > 0) begin
      int answer = answers.pop_front();
      send(1'b0, x, answer, line, (answer == `BBL_RSP_NACK) ? refuse : give, AGENT, txn, 0, values);
    end
  endfunction

  function automatic int lowest_word(logic [15:0] mask);
    for (int word = 0; word < 16; word++) begin
      if (mask[word]) return word;
    end
    return 0;
  endfunction

  // A predicted forward from the cache reaches its target
  function automatic void predicted_arrival(flit_t flit);
    int type_code = field(flit, `BBL_HDR_TYPE_LSB, `BBL_HDR_TYPE_MSB);
    int dst = field(flit, `BBL_HDR_DST_LSB, `BBL_HDR_DST_MSB);
    longint line = longint'(flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB]);
    logic [15:0] mask = flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB];
    int txn = field(flit, `BBL_HDR_TXN_LSB, `BBL_HDR_TXN_MSB);
    bit half = flit[`BBL_HDR_HALF_BIT];
    logic   [15:0] words = (type_code == `BBL_FWD_WTFWD) ? (mask & (half ? ~LOW_HALF : LOW_HALF)) : mask;
    word_t data[16];
    for (int word = 0; word < 16; word++) begin
      data[word] = (words[word] && (word / 8) == int'(half)) ?
          flit[`BBL_FLIT_DATA_LSB+32*(word%8)+:32] : 0;
    end
    virtual_owner(dst, type_code, line, words, txn, data, target_refuses);
  endfunction

  function automatic void predicted_forward(flit_t flit);
    int            type_code = field(flit, `BBL_HDR_TYPE_LSB, `BBL_HDR_TYPE_MSB);
    int            src = field(flit, `BBL_HDR_SRC_LSB, `BBL_HDR_SRC_MSB);
    int            dst = field(flit, `BBL_HDR_DST_LSB, `BBL_HDR_DST_MSB);
    longint        line = longint'(flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB]);
    logic   [15:0] mask = flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB];
    int            req = field(flit, `BBL_HDR_REQ_LSB, `BBL_HDR_REQ_MSB);
    int            txn = field(flit, `BBL_HDR_TXN_LSB, `BBL_HDR_TXN_MSB);
    int            htxn = field(flit, `BBL_HDR_HTXN_LSB, `BBL_HDR_HTXN_MSB);
    bit            half = flit[`BBL_HDR_HALF_BIT];
    if (line == trace_line) begin
      $display("  trace [%0d] predicted %0h to %0d mask %h txn %0d half %0b", cycle, type_code,
               dst, mask, txn, half);
    end
    if (PRED_EN == 0) error($sformatf("forward %0h sent without prediction built", type_code));
    if (src != AGENT || req != AGENT || htxn != 0 || txn >= 8) begin
      error($sformatf(
            "predicted forward header: src %0d req %0d txn %0d htxn %0d", src, req, txn, htxn));
    end
    if (!accelerator_agent(
            dst
        ) || dst == AGENT || (predict_target >= 0 && dst != predict_target)) begin
      error($sformatf("predicted forward to agent %0d", dst));
    end
    if (type_code != `BBL_FWD_REQ_V && type_code != `BBL_FWD_WTFWD) begin
      error($sformatf("predicted forward of type %0h", type_code));
    end
    if (mask == 0) error("predicted forward with an empty mask");
    if (type_code == `BBL_FWD_REQ_V && half) error("FwdReqV on a high half flit");
    // Log a message once, at its first flit
    if (!half || (type_code == `BBL_FWD_WTFWD && mask[7:0] == 0)) begin
      log_request(type_code, line, mask, txn);
    end
    pred_held.push_back(flit);
    serve_predictions();
  endfunction

  // The target answers every prediction whose line it does not hold back
  function automatic void serve_predictions();
    int index = 0;
    while (index < pred_held.size()) begin
      if (pred_hold_line.exists(
              longint'(pred_held[index][`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB])
          )) begin
        index++;
      end else begin
        predicted_arrival(pred_held[index]);
        pred_held.delete(index);
      end
    end
  endfunction

  function automatic void release_predictions(longint line);
    pred_hold_line.delete(line);
    serve_predictions();
  endfunction

  function automatic void log_request(int type_code, longint line, logic [15:0] mask, int txn);
    logged_t entry;
    entry.type_code = type_code;
    entry.line = line;
    entry.mask = mask;
    entry.txn = txn;
    entry.at = cycle;
    request_log.push_back(entry);
  endfunction

  // Carry out one request of the cache
  function automatic void home_request(req_flit_t flit);
    int            type_code = int'(flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB]);
    int            src = int'(flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB]);
    int            dst = int'(flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB]);
    longint        line = longint'(flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB]);
    logic   [15:0] mask = flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB];
    int            req = int'(flit[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB]);
    int            txn = int'(flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB]);
    int            home = home_node(line);
    logic   [15:0] home_mask = '0;
    logic   [15:0] x_mask                                                      [16];
    logic   [15:0] x_nack                                                      [16];
    word_t         values                                                      [16];
    word_t         data                                                        [16];
    int            forwarded                                                   [ $];
    for (int x = 0; x < 16; x++) begin
      x_mask[x] = '0;
      x_nack[x] = '0;
    end
    for (int word = 0; word < 16; word++) begin
      data[word]   = flit[`BBL_REQ_DATA_LSB+32*word+:32];
      values[word] = 0;
    end
    log_request(type_code, line, mask, txn);
    if (line == trace_line) begin
      $display("  trace [%0d] req %0h mask %h txn %0d data0 %08h", cycle, type_code, mask, txn,
               data[0]);
    end
    if (src != AGENT || req != AGENT || dst != home) begin
      error($sformatf("request header: src %0d req %0d dst %0d line %0h", src, req, dst, line));
    end
    if (mask == 0) error("request with an empty mask");
    if (PRED_EN == 0 && type_code == `BBL_REQ_WTFWD)
      error("ReqWTfwd sent without prediction built");
    if (flit[`BBL_REQ_POISON_MSB:`BBL_REQ_POISON_LSB] != 0) error("request carries poison");
    case (type_code)
      `BBL_REQ_V: begin
        if (error_next) begin
          error_next = 1'b0;
          send(1'b0, home, `BBL_RSP_ERR, line, mask, AGENT, txn, 0, values);
          return;
        end
        for (int word = 0; word < 16; word++) begin
          longint key = word_key(line, word);
          if (!mask[word]) continue;
          touch(key);
          if (owner[key] >= 0 && owner[key] != AGENT) begin
            if (nack_all || below(
                    100
                ) < nack_percent || in_transfer_mask(
                    line, 16'(1) << word, owner[key]
                )) begin
              x_nack[owner[key]][word] = 1'b1;
            end else begin
              x_mask[owner[key]][word] = 1'b1;
              values[word] = xval[key];
            end
          end else begin
            if (owner[key] == AGENT) error($sformatf("ReqV for owned word %0h", key));
            home_mask[word] = 1'b1;
            values[word] = home_val[key];
          end
        end
        if (poison_key >= 0 && poison_key / 16 == line) begin
          send_poison[poison_key%16] = 1'b1;
          poison_key = -1;
        end
        if (home_mask != 0) send(1'b0, home, `BBL_RSP_V, line, home_mask, AGENT, txn, 0, values);
        send_poison = 16'h0000;
        for (int x = 0; x < 16; x++) begin
          if (x_mask[x] != 0) send(1'b0, x, `BBL_RSP_V, line, x_mask[x], AGENT, txn, 0, values);
          if (x_nack[x] != 0) send(1'b0, x, `BBL_RSP_NACK, line, x_nack[x], AGENT, txn, 0, values);
        end
      end
      `BBL_REQ_O, `BBL_REQ_ODATA: begin
        int rsp_type = (type_code == `BBL_REQ_O) ? `BBL_RSP_O : `BBL_RSP_ODATA;
        if (type_code == `BBL_REQ_O && error_write_next) begin
          error_write_next = 1'b0;
          send(1'b0, home, `BBL_RSP_ERR, line, mask, AGENT, txn, 0, values);
          return;
        end
        for (int word = 0; word < 16; word++) begin
          longint key = word_key(line, word);
          if (!mask[word]) continue;
          touch(key);
          if (owner[key] == AGENT || owner[key] == OWNER_RECALL) begin
            error($sformatf("ownership request for word %0h owned %0d", key, owner[key]));
          end else if (owner[key] >= 0) begin
            x_mask[owner[key]][word] = 1'b1;
            values[word] = xval.exists(key) ? xval[key] : 0;
            if (!in_transfer_mask(line, 16'(1) << word, owner[key])) set_home(key, values[word]);
            for (int index = holds.size() - 1; index >= 0; index--) begin
              if (holds[index].key == key) holds.delete(index);
            end
          end else begin
            home_mask[word] = 1'b1;
            values[word] = home_val[key];
          end
          owner[key] = AGENT;
        end
        if (home_mask != 0) send(1'b0, home, rsp_type, line, home_mask, AGENT, txn, 0, values);
        for (int x = 0; x < 16; x++) begin
          if (x_mask[x] != 0 && in_transfer_mask(line, x_mask[x], x)) begin
            owed_t entry;
            entry.x = x;
            entry.type_code = rsp_type;
            entry.line = line;
            entry.mask = x_mask[x];
            entry.txn = txn;
            owed.push_back(entry);
          end else if (x_mask[x] != 0) begin
            send(1'b0, x, rsp_type, line, x_mask[x], AGENT, txn, 0, values);
          end
        end
        // Let a forward race the grant on its way back
        if (below(100) < race_percent) begin
          word_t none[16];
          logic [15:0] part = mask & 16'(random32());
          if (part == 0) part = mask;
          for (int word = 0; word < 16; word++) none[word] = 0;
          void'(forward(
              below(2) ? `BBL_FWD_RVK_O : `BBL_FWD_REQ_ODATA, line, part, below(4), none
          ));
        end
      end
      `BBL_REQ_WT, `BBL_REQ_WTFWD: begin
        if (error_write_next) begin
          error_write_next = 1'b0;
          send(1'b0, home, `BBL_RSP_ERR, line, mask, AGENT, txn, 0, values);
          return;
        end
        for (int word = 0; word < 16; word++) begin
          longint key = word_key(line, word);
          if (!mask[word]) continue;
          touch(key);
          if (!acc_word(word)) error($sformatf("write-through of odd word %0h", key));
          if (owner[key] == AGENT || owner[key] == OWNER_RECALL) begin
            error($sformatf("write-through of owned word %0h", key));
          end
          // Another accelerator's words are forwarded to it
          if (type_code == `BBL_REQ_WTFWD && owner[key] >= 0 && accelerator_agent(owner[key])) begin
            x_mask[owner[key]][word] = 1'b1;
            continue;
          end
          home_mask[word] = 1'b1;
          if (owner[key] >= 0) begin
            for (int index = holds.size() - 1; index >= 0; index--) begin
              if (holds[index].key == key) holds.delete(index);
            end
            owner[key] = OWNER_HOME;
          end
          check_owner_data(key, data[word], "ReqWT", home_val[key]);
          set_home(key, data[word]);
        end
        if (home_mask != 0) send(1'b0, home, `BBL_RSP_WT, line, home_mask, AGENT, txn, 0, values);
        // Collect the owners first, so that the owner model is built once
        for (int x = 0; x < 16; x++) begin
          if (x_mask[x] != 0) forwarded.push_back(x);
        end
        while (forwarded.size() > 0) begin
          int x = forwarded.pop_front();
          virtual_owner(x, `BBL_FWD_WTFWD, line, x_mask[x], txn, data, nack_all || below(100
                        ) < nack_percent);
        end
      end
      `BBL_REQ_WB: begin
        if (txn < 8 || txn > 11) error($sformatf("ReqWB txn %0d", txn));
        if (error_wb_next) begin
          error_wb_next = 1'b0;
          send(1'b0, home, `BBL_RSP_ERR, line, mask, AGENT, txn, 0, values);
          return;
        end
        for (int word = 0; word < 16; word++) begin
          longint key = word_key(line, word);
          if (!mask[word]) continue;
          touch(key);
          if (owner[key] == AGENT) begin
            check_owner_data(key, data[word], "ReqWB", home_val[key]);
            set_home(key, data[word]);
            owner[key] = OWNER_HOME;
          end
        end
        if (wback_hold) begin
          queued_t entry;
          entry.flit = make_flit(`BBL_FWD_WB_ACK, home, AGENT, line, mask, AGENT, txn, 0, 1'b0,
                                 values, 16'h0000);
          entry.ready_at = cycle;
          wback_held.push_back(entry);
        end else begin
          send(1'b1, home, `BBL_FWD_WB_ACK, line, mask, AGENT, txn, 0, values);
        end
      end
      default: error($sformatf("unexpected request type %0h", type_code));
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // Answers from the cache

  function automatic void cache_answer(flit_t flit);
    int             type_code = field(flit, `BBL_HDR_TYPE_LSB, `BBL_HDR_TYPE_MSB);
    int             src = field(flit, `BBL_HDR_SRC_LSB, `BBL_HDR_SRC_MSB);
    int             dst = field(flit, `BBL_HDR_DST_LSB, `BBL_HDR_DST_MSB);
    longint         line = longint'(flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB]);
    logic    [15:0] mask = flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB];
    int             req = field(flit, `BBL_HDR_REQ_LSB, `BBL_HDR_REQ_MSB);
    int             txn = field(flit, `BBL_HDR_TXN_LSB, `BBL_HDR_TXN_MSB);
    int             htxn = field(flit, `BBL_HDR_HTXN_LSB, `BBL_HDR_HTXN_MSB);
    bit             half = flit[`BBL_HDR_HALF_BIT];
    logic    [15:0] half_words = half ? ~LOW_HALF : LOW_HALF;
    logic    [15:0] words = data_type(type_code) ? (mask & half_words) : mask;
    int             id;
    logged_t        entry;
    entry.type_code = type_code;
    entry.line = line;
    entry.mask = words;
    entry.txn = dst;
    entry.at = cycle;
    answer_log.push_back(entry);
    record_watched(flit);
    if (line == trace_line) begin
      $display("  trace [%0d] ans %0h to %0d words %h txn %0d htxn %0d", cycle, type_code, dst,
               words, txn, htxn);
    end
    if (src != AGENT) error($sformatf("answer from node %0d", src));
    if (flit[`BBL_FLIT_POISON_MSB:`BBL_FLIT_POISON_LSB] != 0) error("answer carries poison");
    id = (dst >= 16) ? htxn : txn;
    if (id >= RECORDS || !records[id].active || records[id].line != line) begin
      error($sformatf(
            "answer %0h to %0d for line %0h matches no forward (id %0d)", type_code, dst, line, id
            ));
      return;
    end
    if ((words & ~records[id].mask) != 0) error("answer covers words that were not asked");
    if (dst >= 16) begin
      if (dst != home_node(line)) error("home answer to the wrong slice");
      if ((words & ~records[id].h_left) != 0) error("home answer repeats words");
      case (type_code)
        `BBL_RSP_INV_ACK: begin
          if (records[id].kind != `BBL_FWD_INV || mask != records[id].mask) error("bad RspInvAck");
        end
        `BBL_RSP_RVK_O: begin
          if (records[id].kind != `BBL_FWD_RVK_O && records[id].kind != `BBL_FWD_REQ_S) begin
            error("RspRvkO for the wrong forward");
          end
          for (int word = 0; word < 16; word++) begin
            if (words[word]) begin
              longint key = word_key(line, word);
              word_t  value = flit[`BBL_FLIT_DATA_LSB+32*(word%8)+:32];
              check_owner_data(key, value, "RspRvkO", records[id].sent[word]);
              set_home(key, value);
              owner[key] = OWNER_HOME;
            end
          end
        end
        default: error($sformatf("answer type %0h to the home", type_code));
      endcase
      records[id].h_left &= ~words;
    end else begin
      if (dst != records[id].x || req != records[id].x) error("answer to the wrong requester");
      if ((words & ~records[id].x_left) != 0) error("requester answer repeats words");
      case (type_code)
        `BBL_RSP_V, `BBL_RSP_S, `BBL_RSP_ODATA: begin
          int want = (type_code == `BBL_RSP_V) ? `BBL_FWD_REQ_V :
              (type_code == `BBL_RSP_S) ? `BBL_FWD_REQ_S : `BBL_FWD_REQ_ODATA;
          if (records[id].kind != want)
            error($sformatf("answer %0h for forward %0h", type_code, records[id].kind));
          for (int word = 0; word < 16; word++) begin
            if (words[word]) begin
              longint key = word_key(line, word);
              word_t  value = flit[`BBL_FLIT_DATA_LSB+32*(word%8)+:32];
              check_owner_data(key, value, "data answer", records[id].sent[word]);
              if (type_code == `BBL_RSP_ODATA) xval[key] = value;
            end
          end
        end
        `BBL_RSP_O: begin
          if (records[id].kind != `BBL_FWD_REQ_O) error("RspO for the wrong forward");
        end
        `BBL_RSP_NACK: begin
          if (records[id].kind != `BBL_FWD_REQ_V && records[id].kind != `BBL_FWD_WTFWD) begin
            error("RspNack for a forward that cannot be nacked");
          end
        end
        `BBL_RSP_WT: begin
          if (records[id].kind != `BBL_FWD_WTFWD) error("RspWT for the wrong forward");
        end
        default: error($sformatf("answer type %0h to an agent", type_code));
      endcase
      records[id].x_left &= ~words;
    end
    close_if_done(id);
  endfunction

  // ---------------------------------------------------------------------
  // Background traffic of the other agents

  bit background = 1'b0;
  int background_rate = 40;
  int background_max = 4;

  function automatic int other_agent();
    int x = below(15);
    return (x >= AGENT) ? x + 1 : x;
  endfunction

  function automatic void background_step();
    word_t         none   [16];
    int            action;
    longint        line;
    logic   [15:0] owned;
    logic   [15:0] part;
    for (int word = 0; word < 16; word++) none[word] = 0;

    // Return held words
    for (int index = holds.size() - 1; index >= 0; index--) begin
      if (holds[index].release_at <= cycle) begin
        longint key = holds[index].key;
        if (owner[key] == holds[index].x) begin
          set_home(key, xval[key]);
          owner[key] = OWNER_HOME;
        end
        holds.delete(index);
      end
    end

    if (!background || below(1000) >= background_rate || active_records() >= background_max) return;
    action = below(100);
    line   = lines[below(LINES)];
    if (action < 15) begin
      void'(forward(`BBL_FWD_INV, line, 16'(random32()) | 16'h1, other_agent(), none));
    end else if (action < 60) begin
      if (line_busy(line)) return;
      owned = acc_owned_mask(line);
      if (owned == 0) return;
      part = owned & 16'(random32());
      if (part == 0) part = owned;
      case (below(
          5
      ))
        0: void'(forward(`BBL_FWD_RVK_O, line, part, AGENT, none));
        1: void'(forward(`BBL_FWD_REQ_S, line, part, below(4), none));
        2: void'(forward(`BBL_FWD_REQ_ODATA, line, part, other_agent(), none));
        3: begin
          part = part & 16'hAAAA;
          if (part != 0) void'(forward(`BBL_FWD_REQ_O, line, part, other_agent(), none));
        end
        default: void'(forward(`BBL_FWD_REQ_V, line, part, other_agent(), none));
      endcase
    end else if (action < 85) begin
      int     word = 2 * below(8) + 1;
      longint key = word_key(line, word);
      touch(key);
      if (owner[key] == OWNER_HOME) begin
        word_t value = fresh_value();
        ext_write(key, value);
        set_home(key, value);
      end
    end else begin
      void'(forward(`BBL_FWD_REQ_V, line, 16'(random32()) | 16'h1, other_agent(), none));
    end
  endfunction

  // ---------------------------------------------------------------------
  // Network step

  function automatic void network_step();
    // Answers and requests from the cache
    if (m_rsp_valid) cache_answer(m_rsp_flit);

    // Return each credit at once, or keep it while a test holds the link full
    if (m_rsp_valid) rsp_owed++;
    if (m_req_valid) req_owed++;
    rsp_freed <= !rsp_credit_hold && rsp_owed > 0;
    req_freed <= !req_credit_hold && req_owed > 0;
    if (!rsp_credit_hold && rsp_owed > 0) rsp_owed--;
    if (!req_credit_hold && req_owed > 0) req_owed--;
    fwd_out_freed <= m_fwd_valid;
    if (m_fwd_valid) predicted_forward(m_fwd_flit);
    if (PRED_EN == 0 && m_fwd_tx_ready && !rst) error("forward injection link raised");
    if (m_req_valid) begin
      request_t entry;
      entry.flit = m_req_flit;
      entry.ready_at = cycle + 1 + below(latency_max);
      requests.push_back(entry);
    end

    // Serve the oldest request when its line is free
    if (!home_hold && requests.size() > 0 && requests[0].ready_at <= cycle && !line_busy(
            longint'(requests[0].flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB])
        ) && !(wb_request_hold &&
               requests[0].flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] == `BBL_REQ_WB)) begin
      request_t head = requests.pop_front();
      home_request(head.flit);
    end

    background_step();
    offer_step();
  endfunction

  // ---------------------------------------------------------------------
  // Datapath driver and completion check

  bit      error_ok          [longint];
  dp_op_t  dp_program        [$];
  expect_t expected          [$];
  int      dp_gap = 0;
  int      gap_max = 2;
  int      last_latency = 0;
  int      completions = 0;
  longint  release_keys      [int]     [$];
  int      release_index     [int]     [$];
  int      release_count = 0;
  longint  written_keys      [longint];

  function automatic word_t amo_result(int amo, word_t old_value, word_t operand);
    case (amo)
      `BBL_AMO_SWAP: return operand;
      `BBL_AMO_ADD:  return old_value + operand;
      `BBL_AMO_AND:  return old_value & operand;
      `BBL_AMO_OR:   return old_value | operand;
      `BBL_AMO_XOR:  return old_value ^ operand;
      `BBL_AMO_MIN:  return ($signed(old_value) < $signed(operand)) ? old_value : operand;
      `BBL_AMO_MAX:  return ($signed(old_value) < $signed(operand)) ? operand : old_value;
      `BBL_AMO_MINU: return (old_value < operand) ? old_value : operand;
      default:       return (old_value < operand) ? operand : old_value;
    endcase
  endfunction

  // Compute what an accepted request must return, in dp_program order
  function automatic void accept_op(dp_op_t op);
    expect_t entry;
    longint  key = op.addr >> 2;
    int      word = int'(key % 16);
    entry.kind = EXP_NONE;
    entry.key = key;
    entry.value = 0;
    entry.lb = 0;
    entry.accepted = cycle;
    entry.release_id = -1;
    entry.error = op.error;
    touch(key);
    if (key / 16 == trace_line) begin
      $display("  trace [%0d] dp op %0d word %0d wdata %08h", cycle, op.op, key % 16, op.wdata);
    end
    case (op.op)
      DP_LOAD: begin
        if (acc_word(word)) begin
          entry.kind  = EXP_EXACT;
          entry.value = acc_latest(key);
        end else begin
          entry.kind = EXP_SEEN;
          entry.lb   = acq_snap.exists(key) ? acq_snap[key] : 0;
        end
      end
      DP_STORE: begin
        acc_write(key, op.wdata);
        written_keys[key] = 1;
      end
      DP_AMO: begin
        entry.kind  = EXP_EXACT;
        entry.value = acc_latest(key);
        acc_write(key, amo_result(op.amo, entry.value, op.wdata));
        written_keys[key] = 1;
        if (op.aq) acq_snap = ext_cur;
      end
      default: begin
        entry.kind = EXP_FENCE;
        if (op.succ[0]) acq_snap = ext_cur;
        if (op.pred[1]) begin
          entry.release_id = release_count;
          foreach (written_keys[written]) begin
            release_keys[release_count].push_back(written);
            release_index[release_count].push_back(acc_hist[written].size() - 1);
          end
          release_count++;
        end
      end
    endcase
    expected.push_back(entry);
  endfunction

  // Words whose transfer to another agent is still being answered
  function automatic bit in_transfer(longint key);
    for (int id = 0; id < RECORDS; id++) begin
      if (records[id].active && records[id].line == key / 16 && records[id].mask[key%16]) return 1;
    end
    return 0;
  endfunction

  // Every write before a release must have reached its owner
  function automatic void check_release(int id);
    for (int index = 0; index < release_keys[id].size(); index++) begin
      longint key = release_keys[id][index];
      int     need = release_index[id][index];
      word_t  value;
      if (owner[key] == AGENT || owner[key] == OWNER_RECALL || in_transfer(key)) continue;
      value = (owner[key] == OWNER_HOME) ? home_val[key] : xval[key];
      if (!acc_index.exists(value_key(key, value)) || acc_index[value_key(key, value)] < need) begin
        error($sformatf("release: word %0h holds %08h, older than the released write", key, value));
      end
    end
    release_keys.delete(id);
    release_index.delete(id);
  endfunction

  function automatic void complete_op(word_t data, bit data_error);
    expect_t entry;
    if (expected.size() == 0) begin
      error("completion without a request");
      return;
    end
    entry = expected.pop_front();
    completions++;
    last_latency = int'(cycle - entry.accepted);
    if (entry.kind == EXP_FENCE && !error_ok.exists(entry.key)) begin
      if (data_error != entry.error) begin
        error($sformatf("fence completed with error %0b, expected %0b", data_error, entry.error));
      end
      // A release that reports a lost write is not checked against the home
      if (entry.release_id >= 0 && !entry.error) check_release(entry.release_id);
      return;
    end
    if (data_error && !error_ok.exists(entry.key)) begin
      error($sformatf("completion error on word %0h", entry.key));
    end
    if (error_ok.exists(entry.key)) begin
      if (!data_error) error($sformatf("no completion error on word %0h", entry.key));
      return;
    end
    case (entry.kind)
      EXP_EXACT: begin
        if (data != entry.value) begin
          error($sformatf("word %0h returned %08h, expected %08h", entry.key, data, entry.value));
        end
      end
      EXP_SEEN: begin
        longint vkey = value_key(entry.key, data);
        if (!ext_index.exists(vkey)) begin
          error($sformatf("word %0h returned %08h, never written", entry.key, data));
        end else begin
          int index = ext_index[vkey];
          if (index < entry.lb) begin
            error($sformatf("word %0h returned %08h, stale after an acquire", entry.key, data));
          end
          if (last_seen.exists(entry.key) && index < last_seen[entry.key]) begin
            error($sformatf("word %0h went back to %08h", entry.key, data));
          end
          last_seen[entry.key] = index;
        end
      end
      EXP_FENCE: begin
        if (entry.release_id >= 0) check_release(entry.release_id);
      end
      default: ;
    endcase
  endfunction

  function automatic void dp_step();
    if (m_dp_valid) complete_op(m_dp_rdata, m_dp_error);
    if (s_dp_valid && s_dp_ready) begin
      accept_op(dp_program.pop_front());
      dp_gap = (dp_program.size() > 0) ? dp_program[0].gap : 0;
    end
    if (dp_gap > 0) begin
      dp_gap--;
      s_dp_valid <= 1'b0;
    end else if (dp_program.size() > 0) begin
      s_dp_valid <= 1'b1;
      s_dp_op    <= 3'(dp_program[0].op);
      s_dp_addr  <= dp_program[0].addr[`BBL_ADDR_W-1:0];
      s_dp_wdata <= dp_program[0].wdata;
      s_dp_amo   <= 4'(dp_program[0].amo);
      s_dp_aq    <= dp_program[0].aq;
      s_dp_rl    <= dp_program[0].rl;
      s_dp_pred  <= dp_program[0].pred;
      s_dp_succ  <= dp_program[0].succ;
    end else begin
      s_dp_valid <= 1'b0;
    end
  endfunction

  // Internal events of the traced line
  always @(posedge clk) begin
    if (trace_line >= 0 && !rst) begin
      if (dut.p1_valid && longint'(dut.p1_line) == trace_line) begin
        $display("  trace [%0d] p1 kind %0d idx %0d op %0d fwd %0h accept %b defer %b reject %b",
                 cycle, dut.p1_kind, dut.p1_idx, dut.p1_op, dut.fwd_type, dut.fwd_accept,
                 dut.fwd_defer, dut.dp_reject);
      end
      if (dut.wb_alloc_en && longint'(dut.wb_alloc_line) == trace_line) begin
        $display("  trace [%0d] copy %0d mask %h", cycle, dut.wb_alloc_idx, dut.wb_alloc_mask);
      end
      if (dut.array.data_wr_en && dut.array.data_wr_addr[7:2] == 6'(trace_line)) begin
        $display("  trace [%0d] data write way %0d mask %h word1 %08h p2 %b", cycle,
                 dut.array.data_wr_addr[1:0], dut.array.data_wr_mask,
                 dut.array.data_wr_row[33+:32], dut.p2_data_wr_en);
      end
      if (dut.tag_wr_en && dut.p1_line[5:0] == 6'(trace_line)) begin
        $display("  trace [%0d] state write line %0h", cycle, dut.p1_line);
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog: no finish after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog expired");
    end
    if (!tb_rst) begin
      network_step();
      dp_step();
    end
  end

  // ---------------------------------------------------------------------
  // Stimulus helpers

  function automatic longint byte_address(longint line, int word);
    return line * 64 + word * 4;
  endfunction

  function automatic dp_op_t make_op(int op, longint line, int word);
    dp_op_t entry;
    entry.op = op;
    entry.addr = byte_address(line, word);
    entry.wdata = 0;
    entry.amo = 0;
    entry.aq = 1'b0;
    entry.rl = 1'b0;
    entry.pred = 2'b00;
    entry.succ = 2'b00;
    entry.gap = 0;
    entry.error = 1'b0;
    return entry;
  endfunction

  task automatic load(longint line, int word);
    dp_program.push_back(make_op(DP_LOAD, line, word));
  endtask

  task automatic store(longint line, int word);
    dp_op_t entry = make_op(DP_STORE, line, word);
    entry.wdata = fresh_value();
    dp_program.push_back(entry);
  endtask

  task automatic amo(longint line, int word, int code, word_t operand, bit aq, bit rl);
    dp_op_t entry = make_op(DP_AMO, line, word);
    entry.amo = code;
    entry.wdata = operand;
    entry.aq = aq;
    entry.rl = rl;
    dp_program.push_back(entry);
  endtask

  task automatic fence(logic [1:0] pred, logic [1:0] succ, bit expect_error = 1'b0);
    dp_op_t entry = make_op(DP_FENCE, 0, 0);
    entry.pred  = pred;
    entry.succ  = succ;
    entry.error = expect_error;
    dp_program.push_back(entry);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Print the cache state when something hangs
  task automatic dump_state();
    $display("  dump: mshr valid %b install %b send %b backoff %0d", dut.mshr.valid_reg,
             dut.mshr.installing_reg, dut.mshr.send_reg, dut.mshr.backoff_reg);
    for (int entry = 0; entry < 8; entry++) begin
      if (dut.mshr.valid_reg[entry]) begin
        $display("  dump: mshr %0d kind %0d line %0h req %h own %h out %h ref %h got %h err %h",
                 entry, dut.mshr.kind_reg[entry], dut.mshr.line_reg[entry],
                 dut.mshr.req_reg[entry], dut.mshr.own_reg[entry], dut.mshr.out_reg[entry],
                 dut.mshr.refused_reg[entry], dut.mshr.got_reg[entry], dut.mshr.err_reg[entry]);
      end
    end
    for (int entry = 0; entry < 8; entry++) begin
      $display("  dump: wcb %0d state %0d line %0h mask %h / deferred %0d state %0d wait %0d",
               entry, dut.wcb.state_reg[entry], dut.wcb.line_reg[entry], dut.wcb.mask_reg[entry],
               entry, dut.fwd.state_reg[entry], dut.fwd.wait_reg[entry]);
    end
    $display("  dump: wcb request %b inflight %b backoff %0d, fwd count %0d inflight %b",
             dut.wcb.request_reg, dut.wcb.inflight_reg, dut.wcb.backoff_reg, dut.fwd.count,
             dut.fwd.inflight_reg);
    $display("  dump: dpq head %0d issue %0d tail %0d, wb valid %b, epoch %0d sweep %b",
             dut.dpq.head_reg, dut.dpq.issue_reg, dut.dpq.tail_reg, dut.wb.valid_reg,
             dut.epoch_unit.epoch_reg, dut.epoch_unit.sweep_reg);
  endtask

  // Wait until every queued request has completed
  task automatic drain(string what, int limit = WAIT_LIMIT);
    int waited = 0;
    while ((dp_program.size() > 0 || expected.size() > 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (dp_program.size() > 0 || expected.size() > 0) begin
      dump_state();
      error($sformatf("%s: %0d requests not completed within %0d cycles", what,
                      expected.size() + dp_program.size(), limit));
      dp_program.delete();
      expected.delete();
    end
  endtask

  task automatic wait_records(string what, int limit = WAIT_LIMIT);
    int waited = 0;
    while (active_records() > 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (active_records() > 0) begin
      for (int id = 0; id < RECORDS; id++) begin
        if (records[id].active) begin
          error($sformatf(
                "%s: forward %0h on line %0h not answered within %0d cycles (left %h/%h)",
                what,
                records[id].kind,
                records[id].line,
                limit,
                records[id].x_left,
                records[id].h_left
                ));
          records[id].active = 1'b0;
        end
      end
    end
  endtask

  task automatic apb_write(logic [3:0] address, logic [31:0] data);
    @(posedge clk);
    apb_psel   <= 1'b1;
    apb_pwrite <= 1'b1;
    apb_paddr  <= address;
    apb_pwdata <= data;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    while (!apb_pready) @(posedge clk);
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b0;
  endtask

  task automatic apb_read(logic [3:0] address, output logic [31:0] data, output logic slverr);
    @(posedge clk);
    apb_psel   <= 1'b1;
    apb_pwrite <= 1'b0;
    apb_paddr  <= address;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    while (!apb_pready) @(posedge clk);
    data   = apb_prdata;
    slverr = apb_pslverr;
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  function automatic int count_requests(int type_code, longint line, longint since);
    int count = 0;
    foreach (request_log[index]) begin
      if (request_log[index].at >= since &&
          (type_code < 0 || request_log[index].type_code == type_code) &&
          (line < 0 || request_log[index].line == line)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int count_answers(int type_code, longint since);
    int count = 0;
    foreach (answer_log[index]) begin
      if (answer_log[index].at >= since && answer_log[index].type_code == type_code) count++;
    end
    return count;
  endfunction

  // Expected BUILD value: no home atomics, cache present, prediction by build
  function automatic logic [31:0] build_word();
    logic [31:0] value = '0;
    value[`BBL_BUILD_ACC_BIT] = 1'b1;
    value[`BBL_BUILD_PRED_BIT] = (PRED_EN != 0);
    value[`BBL_BUILD_MINOR_MSB:`BBL_BUILD_MINOR_LSB] = `BBL_RELEASE_MINOR;
    value[`BBL_BUILD_MAJOR_MSB:`BBL_BUILD_MAJOR_LSB] = `BBL_RELEASE_MAJOR;
    return value;
  endfunction

  // Start from a clean model and a freshly reset cache
  task automatic fresh_start(logic [31:0] config_word);
    rst <= 1'b1;
    background = 1'b0;
    home_hold = 1'b0;
    wback_hold = 1'b0;
    wb_request_hold = 1'b0;
    req_credit_hold = 1'b0;
    rsp_credit_hold = 1'b0;
    req_owed = 0;
    rsp_owed = 0;
    nack_all = 1'b0;
    nack_percent = 0;
    race_percent = 0;
    quiesce_req <= 1'b0;
    wait_cycles(4);
    dp_program.delete();
    expected.delete();
    requests.delete();
    holds.delete();
    owed.delete();
    wback_held.delete();
    busy_lines.delete();
    for (int src = 0; src < 32; src++) begin
      fwd_q[src].delete();
      rsp_q[src].delete();
      hold_fwd[src] = 1'b0;
      hold_rsp[src] = 1'b0;
    end
    fwd_current = -1;
    rsp_current = -1;
    for (int id = 0; id < RECORDS; id++) records[id].active = 1'b0;
    home_val.delete();
    owner.delete();
    xval.delete();
    acc_hist.delete();
    acc_index.delete();
    home_idx.delete();
    ext_hist.delete();
    ext_index.delete();
    ext_cur.delete();
    acq_snap.delete();
    last_seen.delete();
    written_keys.delete();
    error_ok.delete();
    error_next = 1'b0;
    error_write_next = 1'b0;
    error_wb_next = 1'b0;
    poison_key = -1;
    predict_target = -1;
    target_refuses = 1'b0;
    refuse_once.delete();
    pred_hold_line.delete();
    pred_held.delete();
    hold_grant_line.delete();
    held_grants.delete();
    latency_max = 6;
    salt = int'(random32());
    wait_cycles(2);
    rst <= 1'b0;
    wait_cycles(2);
    apb_write(`BBL_ACC_REG_CONFIG, config_word);
    // Let the reset walk finish
    wait_cycles(80);
  endtask

  // Working set: six lines in each of four sets, one set per slice
  task automatic make_lines();
    for (int index = 0; index < LINES; index++) begin
      lines[index] = 34'h0_1000 + (index % 4) + 64 * (index / 4) + 4 * 3;
    end
  endtask

  // ---------------------------------------------------------------------
  // Directed tests

  task automatic test_read_hit_miss();
    int            start_errors = errors;
    longint        since;
    logic   [31:0] value;
    logic          slverr;
    fresh_start(32'h0);
    apb_read(`BBL_ACC_REG_CTRL, value, slverr);
    if (value != 32'h8 || slverr) error($sformatf("CTRL reset value %08h", value));
    apb_read(`BBL_ACC_REG_BUILD, value, slverr);
    if (slverr || value != build_word()) begin
      error($sformatf("BUILD reads %08h, expected %08h", value, build_word()));
    end
    apb_write(`BBL_ACC_REG_CONFIG, 32'hFFFF_FFFF);
    apb_read(`BBL_ACC_REG_CONFIG, value, slverr);
    if (slverr || value != (PRED_EN != 0 ? 32'h0000_FFFF : 32'h0000_0D0D)) begin
      error($sformatf("CONFIG reads back %08h", value));
    end
    apb_write(`BBL_ACC_REG_CONFIG, 32'h0);
    since = cycle;
    load(lines[0], 1);
    drain("read miss");
    if (count_requests(`BBL_REQ_V, lines[0], since) != 1) error("miss did not send one ReqV");
    since = cycle;
    load(lines[0], 1);
    drain("read hit");
    if (last_latency != 4) error($sformatf("hit latency %0d cycles", last_latency));
    $display("  load hit latency %0d cycles", last_latency);
    load(lines[0], 6);
    load(lines[0], 15);
    drain("line hit");
    if (count_requests(`BBL_REQ_V, -1, since) != 0) error("hit sent a request");

    // An unknown operation completes with an error and changes nothing
    error_ok[word_key(lines[0], 7)] = 1'b1;
    dp_program.push_back(make_op(5, lines[0], 7));
    dp_program[$].wdata = 32'hDEAD_0001;
    drain("unknown operation");
    error_ok.delete();
    load(lines[0], 7);
    drain("word after the unknown operation");
    if (count_requests(`BBL_REQ_V, -1, since) != 0) error("unknown operation sent a request");
    report("read hit and miss", start_errors);
  endtask

  task automatic test_store_coalescing();
    int     start_errors = errors;
    longint since;
    fresh_start(32'h0);
    since = cycle;
    store(lines[1], 0);
    store(lines[1], 4);
    store(lines[1], 10);
    store(lines[1], 4);
    load(lines[1], 4);
    drain("coalesce");
    if (count_requests(`BBL_REQ_O, -1, since) != 0)
      error("stores left the buffer before a release");
    fence(2'b10, 2'b10);
    drain("release");
    if (count_requests(`BBL_REQ_O, lines[1], since) != 1) error("release did not send one ReqO");
    else if (request_log[$].mask != 16'h0411) error($sformatf("ReqO mask %h", request_log[$].mask));
    if (acc_owned_mask(lines[1]) != 16'h0411) error("words not owned after RspO");

    // Stores to owned words stay in the cache
    since = cycle;
    store(lines[1], 0);
    store(lines[1], 10);
    load(lines[1], 0);
    fence(2'b10, 2'b10);
    load(lines[1], 10);
    drain("owned stores");
    if (count_requests(`BBL_REQ_O, -1, since) != 0) error("owned store sent a request");
    report("store coalescing and release of a partial line", start_errors);
  endtask

  task automatic test_write_through();
    int     start_errors = errors;
    longint since;
    fresh_start(32'h0000_0100);
    since = cycle;
    store(lines[2], 2);
    store(lines[2], 14);
    fence(2'b10, 2'b00);
    drain("write-through release");
    if (count_requests(`BBL_REQ_WT, lines[2], since) != 1) error("release did not send one ReqWT");
    if (home_val[word_key(lines[2], 14)] != acc_latest(word_key(lines[2], 14))) begin
      error("ReqWT data not at the home");
    end
    load(lines[2], 2);
    load(lines[2], 14);
    drain("write-through load");
    report("write-through release", start_errors);
  endtask

  task automatic test_forwards();
    int     start_errors = errors;
    word_t  none                  [16];
    longint line = lines[3];
    longint since;
    for (int word = 0; word < 16; word++) none[word] = 0;
    fresh_start(32'h0);

    // Word 0 owned, the rest valid
    store(line, 0);
    fence(2'b10, 2'b10);
    load(line, 2);
    drain("setup");
    if (acc_owned_mask(line) != 16'h0001) error("setup did not own word 0");

    void'(forward(`BBL_FWD_INV, line, 16'hFFFF, AGENT, none));
    wait_records("FwdInv");
    since = cycle;
    void'(forward(`BBL_FWD_REQ_V, line, 16'h0017, 5, none));
    wait_records("FwdReqV");
    if (count_answers(`BBL_RSP_NACK, since) != 1) error("FwdReqV did not nack the unowned words");
    if (count_answers(`BBL_RSP_V, since) != 1) error("FwdReqV did not answer the owned word");
    void'(forward(`BBL_FWD_RVK_O, line, 16'h0001, AGENT, none));
    wait_records("FwdRvkO");
    since = cycle;
    load(line, 0);
    drain("load after revoke");
    if (count_requests(`BBL_REQ_V, line, since) != 0) error("revoked word not kept valid");

    // Own again, then give away with data and by a shared read
    store(line, 0);
    store(line, 6);
    fence(2'b10, 2'b10);
    drain("own again");
    void'(forward(`BBL_FWD_REQ_ODATA, line, 16'h0040, 7, none));
    void'(forward(`BBL_FWD_REQ_S, line, 16'h0001, 1, none));
    wait_records("FwdReqOdata and FwdReqS");
    since = cycle;
    load(line, 6);
    load(line, 0);
    drain("load after transfer");
    if (count_requests(`BBL_REQ_V, line, since) != 1) error("expected one miss after the transfer");

    // Reads that take ownership, then FwdReqO takes an odd word away
    apb_write(`BBL_ACC_REG_CONFIG, 32'h0000_0005);
    load(lines[10], 1);
    drain("owning read");
    if (acc_owned_mask(lines[10]) != 16'hFFFF) error("owning read did not own the line");
    void'(forward(`BBL_FWD_REQ_O, lines[10], 16'h0002, 6, none));
    wait_records("FwdReqO");
    since = cycle;
    load(lines[10], 3);
    load(lines[10], 1);
    drain("load after FwdReqO");
    if (count_requests(`BBL_REQ_ODATA, lines[10], since) != 1) error("expected one owning miss");

    // An invalidation and a valid-read for a line that is not present
    void'(forward(`BBL_FWD_INV, lines[20], 16'h8001, AGENT, none));
    void'(forward(`BBL_FWD_REQ_V, lines[21], 16'h00F0, 9, none));
    wait_records("forwards to an absent line");
    report("forwards in every word state", start_errors);
  endtask

  task automatic test_deferred();
    int     start_errors = errors;
    word_t  none                   [16];
    longint line = lines[5];
    int     home = home_node(line);
    longint since;
    for (int word = 0; word < 16; word++) none[word] = 0;
    fresh_start(32'h0);

    // The grant is held back while forwards for the same word arrive
    hold_rsp[home] = 1'b1;
    amo(line, 4, `BBL_AMO_ADD, 32'd5, 1'b0, 1'b0);
    wait_cycles(40);
    if (acc_owned_mask(line) != 16'h0010) error("home did not grant the atomic's word");
    since = cycle;
    void'(forward(`BBL_FWD_REQ_V, line, 16'h0010, 8, none));
    wait_records("FwdReqV before the data");
    if (count_answers(`BBL_RSP_NACK, since) != 1) error("valid-read was not nacked");
    void'(forward(`BBL_FWD_RVK_O, line, 16'h0010, AGENT, none));
    wait_cycles(60);
    if (count_answers(`BBL_RSP_RVK_O, since) != 0) error("owner forward answered before the data");
    hold_rsp[home] = 1'b0;
    drain("atomic");
    wait_records("deferred revoke");
    if (home_val[word_key(line, 4)] != acc_latest(word_key(line, 4))) begin
      error("deferred revoke did not carry the atomic result");
    end
    report("nack and deferral before the data arrives", start_errors);
  endtask

  task automatic test_escalation(int limit);
    int     start_errors = errors;
    longint line = lines[6];
    longint since;
    longint key = word_key(line, 3);
    longint other = word_key(line, 5);
    fresh_start(32'h0);
    if (limit != 8) apb_write(`BBL_ACC_REG_CTRL, limit);

    // Two owners nack in every round, and a round counts once
    touch(key);
    touch(other);
    owner[key] = 2;
    owner[other] = 3;
    xval[key] = home_val[key];
    xval[other] = home_val[other];
    nack_all = 1'b1;
    since = cycle;
    load(line, 3);
    drain("escalated read");
    if (count_requests(`BBL_REQ_V, line, since) != limit) begin
      error(
          $sformatf(
          "%0d ReqV before escalation, expected %0d", count_requests(`BBL_REQ_V, line, since), limit
          ));
    end
    if (count_requests(`BBL_REQ_ODATA, line, since) != 1) error("no ReqOdata after the limit");
    else if (request_log[$].mask != 16'h0028) error("escalation asked for other words");

    // The escalated words are owned, so the home's valid-read is answered with data
    nack_all = 1'b0;
    begin
      word_t none[16];
      for (int word = 0; word < 16; word++) none[word] = 0;
      since = cycle;
      void'(forward(`BBL_FWD_REQ_V, line, 16'h0028, 6, none));
      wait_records("valid-read after escalation");
      if (count_answers(`BBL_RSP_V, since) != 1 || count_answers(`BBL_RSP_NACK, since) != 0) begin
        error("escalated words not owned after ReqOdata");
      end
    end
    report($sformatf("escalation after %0d retries", limit), start_errors);
  endtask

  task automatic test_epoch_wrap();
    int            start_errors = errors;
    longint        flag = lines[7];
    longint        data_line = lines[8];
    longint        key = word_key(data_line, 1);
    logic   [31:0] status;
    logic          slverr;
    int            sweeps = 0;
    fresh_start(32'h0);
    load(data_line, 1);
    amo(flag, 0, `BBL_AMO_SWAP, 32'd1, 1'b1, 1'b0);
    drain("warm up");
    for (int round = 0; round < 24; round++) begin
      // Another agent writes, then the spin acquires and reads
      word_t value = fresh_value();
      ext_write(key, value);
      set_home(key, value);
      amo(flag, 0, `BBL_AMO_SWAP, 32'(round), 1'b1, 1'b0);
      load(data_line, 1);
      if (round % 3 == 0) begin
        amo(flag, 0, `BBL_AMO_ADD, 32'd1, 1'b1, 1'b0);
        amo(flag, 0, `BBL_AMO_ADD, 32'd1, 1'b1, 1'b0);
      end
      drain("acquire storm");
      apb_read(`BBL_ACC_REG_STATUS, status, slverr);
      if (status[1]) sweeps++;
    end
    $display("  sweep seen running in %0d of 24 rounds", sweeps);

    // Words loaded eight acquires earlier sit in the last sets of the walk;
    // the epoch is back at their tag, so only the sweep keeps them from hitting
    for (int round = 0; round < 6; round++) begin
      for (int set = 56; set < 64; set++) load(34'h0_2000 + set, 1 + 2 * (round % 8));
      drain("bystander loads");
      for (int set = 56; set < 64; set++) begin
        longint bystander = word_key(34'h0_2000 + set, 1 + 2 * (round % 8));
        word_t  value = fresh_value();
        ext_write(bystander, value);
        set_home(bystander, value);
      end
      for (int spin = 0; spin < 8; spin++) begin
        amo(flag, 0, `BBL_AMO_ADD, 32'd1, 1'b1, 1'b0);
      end
      for (int set = 56; set < 64; set++) load(34'h0_2000 + set, 1 + 2 * (round % 8));
      drain("bystander reloads");
    end
    report("epoch wrap under an acquire storm", start_errors);
  endtask

  task automatic test_fill_across_acquire();
    int     start_errors = errors;
    longint line = lines[9];
    longint key = word_key(line, 3);
    longint since;
    fresh_start(32'h0);
    touch(key);
    owner[key]  = 4;
    xval[key]   = home_val[key];
    hold_rsp[4] = 1'b1;
    load(line, 1);
    drain("load before acquire");
    fence(2'b01, 2'b01);
    drain("acquire");
    hold_rsp[4] = 1'b0;
    wait_cycles(40);
    since = cycle;
    load(line, 5);
    drain("load after acquire");
    if (count_requests(`BBL_REQ_V, line, since) != 1) error("stale fill was installed valid");
    report("fill across an acquire installed invalid", start_errors);
  endtask

  task automatic test_writeback_copy();
    int     start_errors = errors;
    word_t  none                  [16];
    longint victim = -1;
    longint since_copy;
    int     waited = 0;
    for (int word = 0; word < 16; word++) none[word] = 0;
    fresh_start(32'h0);
    wback_hold = 1'b1;
    wb_request_hold = 1'b1;

    // Five owned lines in one set of four ways
    for (int index = 0; index < 5; index++) begin
      store(lines[4*index], 2);
      fence(2'b10, 2'b10);
    end
    drain("fill the set");
    while (victim < 0 && waited < 200) begin
      @(posedge clk);
      waited++;
      for (int index = 0; index < requests.size(); index++) begin
        req_flit_t flit = requests[index].flit;
        if (int'(flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB]) == `BBL_REQ_WB) begin
          victim = longint'(flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB]);
        end
      end
    end
    since_copy = cycle;
    if (victim < 0) begin
      error("no write-back after five owned lines in one set");
    end else begin
      // The home still sees the words owned and recalls them from the copy
      // A forwarded write-through and a predicted valid-read are refused in
      // the window, while the home's valid-read is answered from the copy
      void'(forward(`BBL_FWD_WTFWD, victim, 16'h0004, 5, none));
      void'(forward(`BBL_FWD_REQ_V, victim, 16'h0004, 6, none, 6));
      void'(forward(`BBL_FWD_WTFWD, victim, 16'h0004, 13, none, 13));
      wait_records("write-throughs and predicted read to the copy");
      if (count_answers(`BBL_RSP_NACK, since_copy) != 3) error("copy words not nacked");
      void'(forward(`BBL_FWD_REQ_V, victim, 16'h0004, 7, none));
      wait_records("home valid-read from the copy");
      if (count_answers(`BBL_RSP_V, since_copy) != 1)
        error("home valid-read not served by the copy");
      void'(forward(`BBL_FWD_REQ_ODATA, victim, 16'h0004, 3, none));
      wait_records("forward answered from the copy");
      if (xval[word_key(victim, 2)] != acc_latest(word_key(victim, 2))) begin
        error("copy answered with the wrong value");
      end
    end
    wb_request_hold = 1'b0;
    wait_cycles(40);
    if (wback_held.size() != 1) error("write-back not acknowledged by the home");
    wback_hold = 1'b0;
    for (int index = 0; index < wback_held.size(); index++) begin
      int src = field(wback_held[index].flit, `BBL_HDR_SRC_LSB, `BBL_HDR_SRC_MSB);
      fwd_q[src].push_back(wback_held[index]);
    end
    wback_held.delete();
    wait_cycles(60);
    for (int index = 0; index < 5; index++) load(lines[4*index], 2);
    drain("reload");
    report("eviction with write-back copy", start_errors);
  endtask

  task automatic test_quiesce_and_reset();
    int           start_errors = errors;
    word_t        none                  [16];
    int           waited;
    logic  [31:0] status;
    logic         slverr;
    for (int word = 0; word < 16; word++) none[word] = 0;
    fresh_start(32'h0000_0100);

    // Traffic that owns nothing: valid reads and write-through stores
    background = 1'b1;
    for (int index = 0; index < 200; index++) begin
      longint line = lines[below(LINES)];
      int     word = below(16);
      if (acc_word(word) && below(3) == 0) store(line, word);
      else load(line, word);
    end
    fence(2'b11, 2'b11);
    drain("traffic before quiesce");
    background = 1'b0;
    wait_records("forwards before quiesce");

    // Quiesce while forwards keep arriving
    quiesce_req <= 1'b1;
    void'(forward(`BBL_FWD_INV, lines[0], 16'h00FF, AGENT, none));
    waited = 0;
    while (!quiesce_ack && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!quiesce_ack) error("no quiesce_ack");
    if (s_fwd_rx_ready) error("forward rx_ready high while quiesced");
    apb_read(`BBL_ACC_REG_STATUS, status, slverr);
    if (!status[0]) error("STATUS.idle low while quiesced");
    void'(forward(`BBL_FWD_INV, lines[1], 16'h0F00, AGENT, none));
    void'(forward(`BBL_FWD_REQ_V, lines[2], 16'h0003, 5, none));
    void'(forward(`BBL_FWD_WTFWD, lines[4], 16'h0101, 6, none));

    // A datapath request waits while quiesced, then across the reset
    load(lines[3], 1);
    wait_cycles(10);
    if (expected.size() != 0) error("datapath request taken while quiesced");

    // Reset alone with forwards waiting and a request on the datapath
    rst <= 1'b1;
    wait_cycles(8);
    if (s_dp_ready || s_fwd_rx_ready || s_rsp_rx_ready || m_req_valid || m_rsp_valid) begin
      error("a port is live during reset");
    end
    quiesce_req <= 1'b0;
    expected.delete();
    rst <= 1'b0;
    // The request is presented in the first cycle after reset
    if (!s_dp_valid) error("no request on the datapath at reset exit");
    drain("access after reset");
    wait_records("forwards after reset");
    for (int index = 0; index < 20; index++) load(lines[below(LINES)], below(16));
    drain("traffic after reset");
    report("quiesce and reset alone", start_errors);
  endtask

  task automatic test_write_forward();
    int     start_errors = errors;
    word_t  values                [16];
    longint line = lines[11];
    longint since;
    for (int word = 0; word < 16; word++) values[word] = 0;
    fresh_start(32'h0000_0005);
    load(line, 1);
    drain("owning read");
    void'(forward(`BBL_FWD_REQ_O, line, 16'h0008, 6, values));
    wait_records("FwdReqO");

    // Words 1 and 9 are owned and take the data, word 3 is refused
    values[1] = fresh_value();
    values[3] = fresh_value();
    values[9] = fresh_value();
    since = cycle;
    void'(forward(`BBL_FWD_WTFWD, line, 16'h020A, 4, values));
    wait_records("FwdWTfwd");
    if (count_answers(`BBL_RSP_WT, since) != 2)
      error("owned words not written, one RspWT per half");
    if (count_answers(`BBL_RSP_NACK, since) != 1) error("unowned word not nacked");
    for (int word = 1; word < 16; word += 8) begin
      ext_write(word_key(line, word), values[word]);
      set_home(word_key(line, word), values[word]);
    end
    fence(2'b01, 2'b11);
    load(line, 1);
    load(line, 9);
    drain("loads after the forwarded write");
    report("forwarded write-through", start_errors);
  endtask

  task automatic test_errors();
    int     start_errors = errors;
    longint line = lines[12];
    fresh_start(32'h0);

    // A refused request completes with an error and leaves nothing behind
    error_next = 1'b1;
    error_ok[word_key(line, 5)] = 1'b1;
    load(line, 5);
    drain("RspErr");
    error_ok.delete();

    // A poisoned word is reported on every read, and a store replaces it
    poison_key = word_key(line, 3);
    error_ok[word_key(line, 3)] = 1'b1;
    load(line, 3);
    load(line, 3);
    drain("poisoned word");
    error_ok.delete();
    load(line, 4);
    store(line, 2);
    load(line, 2);
    drain("clean words of the poisoned line");
    report("error response and poison", start_errors);
  endtask

  task automatic test_throughput();
    int     start_errors = errors;
    longint line = lines[13];
    longint start;
    int     elapsed;
    fresh_start(32'h0);
    load(line, 0);
    drain("warm up");
    start = cycle;
    for (int index = 0; index < 64; index++) load(line, index % 16);
    drain("back-to-back hits");
    elapsed = int'(cycle - start);
    $display("  64 back-to-back hits in %0d cycles", elapsed);
    if (elapsed > 64 + 8) error("hits do not stream at one per cycle");
    report("hit throughput", start_errors);
  endtask

  // ---------------------------------------------------------------------
  // Owner prediction, forwarded write-through, flush and write errors

  function automatic logic [15:0] last_request_mask(int type_code);
    for (int index = request_log.size() - 1; index >= 0; index--) begin
      if (request_log[index].type_code == type_code) return request_log[index].mask;
    end
    return '0;
  endfunction

  function automatic longint last_request_line(int type_code);
    for (int index = request_log.size() - 1; index >= 0; index--) begin
      if (request_log[index].type_code == type_code) return request_log[index].line;
    end
    return -1;
  endfunction

  function automatic void give_to(longint line, logic [15:0] mask, int x);
    for (int word = 0; word < 16; word++) begin
      longint key = word_key(line, word);
      if (!mask[word]) continue;
      touch(key);
      owner[key] = x;
      xval[key]  = home_val[key];
    end
  endfunction

  task automatic read_status(output logic [31:0] value);
    logic slverr;
    apb_read(`BBL_ACC_REG_STATUS, value, slverr);
    if (slverr) error("STATUS answered with an error");
  endtask

  task automatic test_predicted_read();
    int     start_errors = errors;
    longint line = lines[14];
    longint since;
    fresh_start(32'h0000_00D3);
    predict_target = 13;

    // Hit: the target owns words 2, 4 and 7 and refuses the rest
    give_to(line, 16'h0094, 13);
    since = cycle;
    load(line, 2);
    drain("predicted read");
    // The load completes with the target's word, before the re-send is answered
    wait_cycles(40);
    if (PRED_EN == 0) begin
      // Without prediction the whole line goes to the home
      if (count_requests(`BBL_FWD_REQ_V, -1, since) != 0) error("FwdReqV sent");
      if (count_requests(`BBL_REQ_V, line, since) != 1) error("miss did not send one ReqV");
      else if (last_request_mask(`BBL_REQ_V) != 16'hFFFF) begin
        error($sformatf("ReqV asked for %h", last_request_mask(`BBL_REQ_V)));
      end
    end else begin
      if (count_requests(`BBL_FWD_REQ_V, line, since) != 1) error("no predicted FwdReqV");
      else if (last_request_mask(`BBL_FWD_REQ_V) != 16'hFFFF)
        error("FwdReqV did not ask for the line");
      if (count_requests(`BBL_REQ_V, line, since) != 1)
        error("refused words not read from the home");
      else if (last_request_mask(`BBL_REQ_V) != 16'hFF6B) begin
        error($sformatf("ReqV after the prediction asked for %h", last_request_mask(`BBL_REQ_V)));
      end
    end
    since = cycle;
    load(line, 4);
    load(line, 7);
    load(line, 9);
    drain("hits after the prediction");
    if (count_requests(-1, -1, since) != 0) error("hits sent requests");

    // Miss: the target owns nothing
    since = cycle;
    load(lines[15], 6);
    drain("mispredicted read");
    wait_cycles(40);
    if (count_requests(
            `BBL_FWD_REQ_V, lines[15], since
        ) != (PRED_EN != 0 ? 1 : 0) || count_requests(
            `BBL_REQ_V, lines[15], since
        ) != 1) begin
      error("mispredicted read not re-sent to the home once");
    end

    // Predictions naming the cache itself, a compute unit or a CPU go to the home
    for (int index = 16; index <= 18; index++) begin
      apb_write(`BBL_ACC_REG_CONFIG,
                (index == 16) ? 32'h0000_00C3 : (index == 17) ? 32'h0000_0053 : 32'h0000_0023);
      since = cycle;
      load(lines[index], 3);
      drain("prediction not sent");
      if (count_requests(
              `BBL_FWD_REQ_V, -1, since
          ) != 0 || count_requests(
              `BBL_REQ_V, lines[index], since
          ) != 1) begin
        error($sformatf("prediction of an agent that is not another accelerator (line %0d)", index
              ));
      end
    end
    report("owner-predicted read, hit and miss", start_errors);
  endtask

  task automatic test_predicted_retry(int limit);
    int     start_errors = errors;
    longint line = lines[17];
    longint since;
    fresh_start(32'h0000_00D3);
    if (limit != 8) apb_write(`BBL_ACC_REG_CTRL, limit);
    predict_target = 13;

    // Reads: the target refuses everything and the home's owners nack
    give_to(line, 16'h0008, 2);
    give_to(line, 16'h0020, 3);
    nack_all = 1'b1;
    target_refuses = 1'b1;
    since = cycle;
    load(line, 3);
    drain("predicted read to the limit");
    // Without prediction the first round goes to the home as well
    if (count_requests(
            `BBL_FWD_REQ_V, line, since
        ) != (PRED_EN != 0 ? 1 : 0) || count_requests(
            `BBL_REQ_V, line, since
        ) != (PRED_EN != 0 ? limit - 1 : limit) || count_requests(
            `BBL_REQ_ODATA, line, since
        ) != 1) begin
      error($sformatf(
            "read rounds: %0d predicted, %0d ReqV, %0d ReqOdata (limit %0d)",
            count_requests(
                `BBL_FWD_REQ_V, line, since
            ),
            count_requests(
                `BBL_REQ_V, line, since
            ),
            count_requests(
                `BBL_REQ_ODATA, line, since
            ),
            limit
            ));
    end

    // Writes: predicted to 14, word 2 owned by 15, which refuses the forwards
    apb_write(`BBL_ACC_REG_CONFIG, 32'h0000_E700);
    predict_target = 14;
    line = lines[18];
    give_to(line, 16'h0004, 15);
    since = cycle;
    store(line, 0);
    store(line, 2);
    fence(2'b10, 2'b00);
    drain("predicted write to the limit");
    if (PRED_EN == 0) begin
      // ReqWTfwd becomes ReqWT, which the home never refuses
      if (count_requests(
              `BBL_FWD_WTFWD, -1, since
          ) != 0 || count_requests(
              `BBL_REQ_WTFWD, -1, since
          ) != 0 || count_requests(
              `BBL_REQ_WT, line, since
          ) != 1) begin
        error("write not sent once as ReqWT");
      end else if (last_request_mask(`BBL_REQ_WT) != 16'h0005) begin
        error($sformatf("ReqWT carries %h", last_request_mask(`BBL_REQ_WT)));
      end
    end else if (count_requests(
            `BBL_FWD_WTFWD, line, since
        ) != 1 || count_requests(
            `BBL_REQ_WTFWD, line, since
        ) != limit - 1 || count_requests(
            `BBL_REQ_WT, line, since
        ) != 1) begin
      error($sformatf(
            "write rounds: %0d predicted, %0d ReqWTfwd, %0d ReqWT (limit %0d)",
            count_requests(
                `BBL_FWD_WTFWD, line, since
            ),
            count_requests(
                `BBL_REQ_WTFWD, line, since
            ),
            count_requests(
                `BBL_REQ_WT, line, since
            ),
            limit
            ));
    end else if (last_request_mask(`BBL_REQ_WT) != 16'h0004) begin
      error("escalated ReqWT carries other words");
    end
    if (home_val[word_key(line, 2)] != acc_latest(word_key(line, 2))) error("escalated write lost");
    report($sformatf("predicted retries and escalation at limit %0d", limit), start_errors);
  endtask

  task automatic test_write_forward_home();
    int     start_errors = errors;
    longint line = lines[19];
    longint since;
    fresh_start(32'h0000_0500);

    // Word 2 owned by ACC14, word 4 by CPU1, word 6 by ACC15, which nacks once
    give_to(line, 16'h0004, 14);
    give_to(line, 16'h0010, 1);
    give_to(line, 16'h0040, 15);
    refuse_once[word_key(line, 6)] = 1'b1;
    since = cycle;
    for (int word = 0; word < 8; word += 2) store(line, word);
    fence(2'b10, 2'b00);
    drain("ReqWTfwd release");
    if (PRED_EN == 0) begin
      // Sent as ReqWT, so the home revokes every owner and writes every word
      if (count_requests(
              `BBL_REQ_WTFWD, -1, since
          ) != 0 || count_requests(
              `BBL_REQ_WT, line, since
          ) != 1) begin
        error("write not sent once as ReqWT");
      end
      for (int word = 0; word < 8; word += 2) begin
        if (home_val[word_key(line, word)] != acc_latest(word_key(line, word))) begin
          error($sformatf("word %0d not written at the home", word));
        end
      end
      report("ReqWTfwd sent as ReqWT without prediction", start_errors);
      return;
    end
    if (count_requests(
            `BBL_REQ_WTFWD, line, since
        ) != 2 || count_requests(
            `BBL_REQ_WT, line, since
        ) != 0)
      error("ReqWTfwd not re-sent once after the nack");
    else if (last_request_mask(`BBL_REQ_WTFWD) != 16'h0040)
      error("re-sent ReqWTfwd carries other words");
    if (xval[word_key(
            line, 2
        )] != acc_latest(
            word_key(line, 2)
        ) || xval[word_key(
            line, 6
        )] != acc_latest(
            word_key(line, 6)
        )) begin
      error("forwarded owner did not take the write");
    end
    if (home_val[word_key(line, 4)] != acc_latest(word_key(line, 4)))
      error("revoked word not written");
    report("ReqWTfwd with forwarded owners and a nack", start_errors);
  endtask

  task automatic test_predicted_target();
    int     start_errors = errors;
    word_t  values                 [16];
    longint line = lines[20];
    int     home = home_node(line);
    longint since;
    for (int word = 0; word < 16; word++) values[word] = 0;
    fresh_start(32'h0);

    // Word 0 owned, word 4 requested by an atomic whose grant is held back
    store(line, 0);
    fence(2'b10, 2'b10);
    drain("own word 0");
    hold_rsp[home] = 1'b1;
    amo(line, 4, `BBL_AMO_ADD, 32'd3, 1'b0, 1'b0);
    wait_cycles(40);

    // Predicted forwards from ACC13 are answered at once, never deferred
    since = cycle;
    void'(forward(`BBL_FWD_REQ_V, line, 16'h0011, 13, values, 13));
    values[0] = fresh_value();
    values[4] = fresh_value();
    void'(forward(`BBL_FWD_WTFWD, line, 16'h0011, 13, values, 13));
    wait_records("predicted forwards before the grant");
    if (count_answers(
            `BBL_RSP_V, since
        ) != 1 || count_answers(
            `BBL_RSP_WT, since
        ) != 1 || count_answers(
            `BBL_RSP_NACK, since
        ) != 2) begin
      error("owned word not answered or pending word not nacked");
    end
    acc_write(word_key(line, 0), values[0]);
    hold_rsp[home] = 1'b0;
    drain("atomic after the forwards");
    load(line, 0);
    drain("forwarded write in place");
    report("predicted forwards to an owner whose data has not arrived", start_errors);
  endtask

  // Without prediction a full buffer and a release write every line as ReqWT
  task automatic release_home_write(longint line_a, longint line_b);
    longint        since;
    logic   [15:0] mask_a = '0;
    int            writes_a = 0;
    give_to(line_b, 16'h0005, 14);
    store(line_b, 0);
    store(line_b, 2);
    for (int index = 1; index < 8; index++) store(line_b + index, 2);
    drain("fill the buffer");
    since = cycle;
    store(line_a, 0);
    store(line_a, 6);
    fence(2'b10, 2'b00);
    drain("release after the buffer drains");
    foreach (request_log[index]) begin
      if (request_log[index].at >= since && request_log[index].line == line_a) begin
        writes_a++;
        mask_a = request_log[index].mask;
      end
    end
    if (count_requests(`BBL_FWD_WTFWD, -1, since) != 0) error("FwdWTfwd sent");
    if (count_requests(`BBL_REQ_WT, line_b, since) != 1) error("B was not written out once");
    if (writes_a != 1 || mask_a != 16'h0041) error($sformatf("partial line A sent %h", mask_a));
    for (int word = 0; word < 4; word += 2) begin
      if (home_val[word_key(line_b, word)] != acc_latest(word_key(line_b, word))) begin
        error($sformatf("word %0d of B not written at the home", word));
      end
    end
  endtask

  task automatic test_release_predicted_write();
    int     start_errors = errors;
    longint line_b = 34'h0_3100;
    longint line_a = 34'h0_3200;
    longint since;
    int     waited = 0;
    fresh_start(32'h0000_E300);
    predict_target = 14;
    if (PRED_EN == 0) begin
      release_home_write(line_a, line_b);
      report("release of a partial line without prediction", start_errors);
      return;
    end

    // ACC14 owns line B's words; its answers wait until the test lets them go
    give_to(line_b, 16'h0005, 14);
    pred_hold_line[line_b] = 1'b1;
    for (int index = 1; index < 8; index++) pred_hold_line[line_b+index] = 1'b1;
    store(line_b, 0);
    store(line_b, 2);
    for (int index = 1; index < 8; index++) store(line_b + index, 2);
    drain("fill the buffer");

    // A ninth line writes out B and then the others while its store waits
    since = cycle;
    store(line_a, 0);
    store(line_a, 6);
    fence(2'b10, 2'b00);
    wait_cycles(80);
    if (count_requests(`BBL_FWD_WTFWD, line_b, since) != 1) error("B was not written out first");
    release_predictions(line_b);

    // The release drains the partial line A, and waits for every held write
    while (count_requests(
        `BBL_REQ_WTFWD, line_a, since
    ) == 0 && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(100);
    if (expected.size() == 0) error("release completed with predicted writes in flight");
    if (last_request_mask(`BBL_REQ_WTFWD) != 16'h0041) error("partial line A sent other words");
    for (int index = 1; index < 8; index++) release_predictions(line_b + index);
    drain("release after the held writes");
    if (xval[word_key(
            line_b, 0
        )] != acc_latest(
            word_key(line_b, 0)
        ) || xval[word_key(
            line_b, 2
        )] != acc_latest(
            word_key(line_b, 2)
        )) begin
      error("predicted owner did not take the write");
    end
    report("release of a partial line with predicted writes in flight", start_errors);
  endtask

  task automatic test_release_same_line_predicted();
    int            start_errors = errors;
    longint        line_b = 34'h0_3300;
    longint        since;
    logic   [15:0] masks                 [$];
    logic   [15:0] expect_masks          [$] = '{16'h0101, 16'h0100, 16'h0011, 16'h0010};
    logic   [15:0] home_masks            [$] = '{16'h0101, 16'h0011};
    fresh_start(32'h0000_E300);
    predict_target = 14;
    if (PRED_EN == 0) begin
      // Both writes of the line go to the home, in program order
      give_to(line_b, 16'h0005, 14);
      since = cycle;
      store(line_b, 0);
      store(line_b, 8);
      fence(2'b10, 2'b00);
      store(line_b, 4);
      store(line_b, 0);
      fence(2'b10, 2'b00);
      drain("releases of one line");
      foreach (request_log[index]) begin
        if (request_log[index].at >= since && request_log[index].line == line_b) begin
          masks.push_back(request_log[index].mask);
          if (request_log[index].type_code != `BBL_REQ_WT) error("write of the line not a ReqWT");
        end
      end
      if (masks != home_masks) begin
        error($sformatf("writes of the line in order %p, expected 0101 then 0011", masks));
      end
      if (home_val[word_key(line_b, 0)] != acc_latest(word_key(line_b, 0))) begin
        error("home did not end with the last write of word 0");
      end
      report("two releases of one line without prediction", start_errors);
      return;
    end

    // ACC14 owns words 0 and 2 and holds its answers
    give_to(line_b, 16'h0005, 14);
    pred_hold_line[line_b] = 1'b1;
    since = cycle;
    store(line_b, 0);
    store(line_b, 8);
    fence(2'b10, 2'b00);
    wait_cycles(40);

    // Queue a partial line and a second release behind the held write
    store(line_b, 4);
    store(line_b, 0);
    fence(2'b10, 2'b00);
    wait_cycles(120);
    if (count_requests(-1, line_b, since) != 1)
      error("line written again while its write was held");
    if (expected.size() + dp_program.size() < 4)
      error("release or store completed during the held write");

    // Let the first write finish, then the second leaves
    release_predictions(line_b);
    drain("releases after the held write");
    foreach (request_log[index]) begin
      if (request_log[index].at >= since && request_log[index].line == line_b) begin
        masks.push_back(request_log[index].mask);
      end
    end
    if (masks != expect_masks) begin
      error($sformatf("writes of the line in order %p, expected %p", masks, expect_masks));
    end
    if (xval[word_key(line_b, 0)] != acc_latest(word_key(line_b, 0))) begin
      error("owner did not end with the last write of word 0");
    end
    report("release of a line whose predicted write is in flight", start_errors);
  endtask

  task automatic test_flush();
    int            start_errors = errors;
    logic   [31:0] value;
    logic          slverr;
    longint        since;
    int            done_at;
    int            waited = 0;
    fresh_start(32'h0);

    // Owned words in three ways of one set, a line owned by a read, two open lines
    store(lines[0], 0);
    store(lines[0], 2);
    store(lines[4], 4);
    store(lines[8], 6);
    fence(2'b10, 2'b10);
    drain("owned stores");
    apb_write(`BBL_ACC_REG_CONFIG, 32'h0000_0005);
    load(lines[1], 1);
    drain("owning read");
    apb_write(`BBL_ACC_REG_CONFIG, 32'h0000_0000);
    store(lines[2], 8);
    store(lines[3], 10);
    store(lines[0], 12);
    drain("open lines");
    if (acc_owned_mask(lines[1]) != 16'hFFFF) error("setup did not own line 1");

    // FLUSH reads 1 while it runs, and the datapath waits
    since   = cycle;
    done_at = completions;
    apb_write(`BBL_ACC_REG_CTRL, 32'h0000_0108);
    load(lines[4], 4);
    apb_read(`BBL_ACC_REG_CTRL, value, slverr);
    if (!value[8] || value[7:0] != 8'd8) error($sformatf("CTRL %08h while flushing", value));
    while (value[8] && waited < WAIT_LIMIT) begin
      if (completions != done_at) error("datapath request completed during the flush");
      apb_read(`BBL_ACC_REG_CTRL, value, slverr);
      waited++;
    end
    if (value[8]) error("FLUSH never cleared");
    foreach (lines[index]) begin
      if (acc_owned_mask(lines[index]) != 0) begin
        error($sformatf("line %0d still owned after FLUSH", index));
      end
    end
    for (int word = 0; word < 16; word += 2) begin
      if (home_val[word_key(
              lines[1], word
          )] != acc_latest(
              word_key(lines[1], word)
          ) || home_val[word_key(
              lines[0], word
          )] != acc_latest(
              word_key(lines[0], word)
          )) begin
        error("flushed word not at the home");
      end
    end
    $display("  FLUSH sent %0d ReqWB", count_requests(`BBL_REQ_WB, -1, since));
    if (count_requests(`BBL_REQ_WB, -1, since) != 6) error("FLUSH did not write back six lines");
    drain("load behind the flush");

    // Quiesce and reset alone, then read the flushed words from the home
    quiesce_req <= 1'b1;
    waited = 0;
    while (!quiesce_ack && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!quiesce_ack) error("no quiesce_ack after FLUSH");
    rst <= 1'b1;
    wait_cycles(6);
    quiesce_req <= 1'b0;
    rst <= 1'b0;
    wait_cycles(80);
    since = cycle;
    for (int word = 0; word < 16; word += 2) load(lines[0], word);
    load(lines[1], 4);
    load(lines[3], 10);
    drain("loads after the reset");
    if (count_requests(`BBL_REQ_V, -1, since) != 3) error("flushed lines still cached after reset");
    report("FLUSH with owned words and open lines, then reset alone", start_errors);
  endtask

  task automatic test_write_errors();
    int            start_errors = errors;
    logic   [31:0] value;
    longint        victim = -1;
    fresh_start(32'h0);

    // A write-back refused by the home is reported on the next fence
    wb_request_hold = 1'b1;
    for (int index = 0; index < 5; index++) begin
      store(lines[4*index], 2);
      fence(2'b10, 2'b10);
    end
    drain("fill the set");
    foreach (requests[index]) begin
      if (int'(requests[index].flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB]) == `BBL_REQ_WB) begin
        victim = longint'(requests[index].flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB]);
      end
    end
    if (victim < 0) error("no write-back to refuse");
    error_wb_next   = 1'b1;
    wb_request_hold = 1'b0;
    wait_cycles(40);
    read_status(value);
    if (!value[2]) error("STATUS.WRITE_ERROR not set by a refused write-back");
    fence(2'b00, 2'b00, 1'b1);
    fence(2'b10, 2'b00);
    drain("fences after the refused write-back");
    if (victim >= 0) begin
      owner[word_key(victim, 2)] = OWNER_HOME;
      written_keys.delete(word_key(victim, 2));
    end
    apb_write(`BBL_ACC_REG_CTRL, 32'h0000_0208);
    read_status(value);
    if (value[2]) error("CLEAR_ERROR did not clear STATUS.WRITE_ERROR");

    // A refused write-through fails the release that waits for it
    apb_write(`BBL_ACC_REG_CONFIG, 32'h0000_0100);
    error_write_next = 1'b1;
    store(lines[21], 4);
    fence(2'b10, 2'b00, 1'b1);
    drain("refused write-through");
    written_keys.delete(word_key(lines[21], 4));
    store(lines[22], 4);
    fence(2'b10, 2'b00);
    drain("release after a refused write-through");
    read_status(value);
    if (!value[2]) error("STATUS.WRITE_ERROR not set by a refused write-through");
    report("write errors reported on the fence", start_errors);
  endtask

  // Buffer entries: a new line takes the lowest free one, and a full buffer
  // writes lines out in turn starting after the last one written out
  task automatic test_buffer_order();
    int     start_errors = errors;
    longint base = 34'h0_3400;
    longint since;
    int     evicted;
    int     seen;
    longint expect_line;
    fresh_start(32'h0000_0100);
    latency_max = 1;
    for (int index = 0; index < 8; index++) store(base + index, 0);
    drain("fill the buffer");

    // The ninth line writes out entries from 0 until one is free again
    since = cycle;
    store(base + 8, 0);
    drain("ninth line");
    wait_cycles(60);
    evicted = count_requests(`BBL_REQ_WT, -1, since);
    $display("  the ninth line wrote out %0d lines", evicted);
    seen = 0;
    foreach (request_log[index]) begin
      if (request_log[index].at < since || request_log[index].type_code != `BBL_REQ_WT) continue;
      if (request_log[index].line != base + seen) error("lines not written out in entry order");
      seen++;
    end

    // Refill the freed entries, then the next line writes out the entry after them
    for (int index = 1; index < evicted; index++) store(base + 8 + index, 0);
    drain("refill");
    since = cycle;
    store(base + 16, 0);
    drain("next line");
    expect_line = (evicted % 8 == 0) ? base + 8 : base + evicted;
    foreach (request_log[index]) begin
      if (request_log[index].at >= since && request_log[index].type_code == `BBL_REQ_WT) begin
        if (request_log[index].line != expect_line) begin
          error($sformatf("line %0h written out, expected %0h", request_log[index].line, expect_line
                ));
        end
        break;
      end
    end
    fence(2'b10, 2'b00);
    drain("release");
    report("write-coalescing buffer drain order", start_errors);
  endtask

  // Ways fill empty first, then the tree pseudo-LRU chooses
  task automatic test_replacement_order();
    int     start_errors = errors;
    longint set_lines             [5];
    longint since;
    fresh_start(32'h0000_0005);
    for (int index = 0; index < 5; index++) set_lines[index] = 34'h0_3800 + 64 * index + 7;
    for (int index = 0; index < 4; index++) begin
      load(set_lines[index], 1);
      drain("fill a way");
    end
    load(set_lines[0], 3);
    drain("touch the first line");
    since = cycle;
    load(set_lines[4], 1);
    drain("fifth line");
    wait_cycles(40);
    if (count_requests(`BBL_REQ_WB, -1, since) != 1) error("fifth line did not evict one line");
    else if (last_request_line(`BBL_REQ_WB) != set_lines[2]) begin
      error($sformatf(
            "victim %0h is not the line the pseudo-LRU names", last_request_line(`BBL_REQ_WB)));
    end
    report("replacement order of a set", start_errors);
  endtask

  // ---------------------------------------------------------------------
  // Random traffic

  task automatic test_random(int run_seed, logic [31:0] config_word, int operations);
    int start_errors = errors;
    int start_completions;
    rng_state = 32'h9E37_79B9 ^ run_seed;
    if (rng_state == 0) rng_state = 1;
    fresh_start(config_word);
    background = 1'b1;
    nack_percent = 20;
    race_percent = 30;
    start_completions = completions;
    for (int index = 0; index < operations; index++) begin
      int     kind = below(100);
      longint line = lines[below(LINES)];
      int     word = below(16);
      dp_op_t entry;
      if (kind < 50) begin
        load(line, word);
      end else if (kind < 78) begin
        store(line, word & ~1);
      end else if (kind < 86) begin
        amo(line, word & ~1, below(9), random32() % 64, below(3) == 0, below(3) == 0);
      end else if (kind < 94) begin
        fence(2'(below(4)), 2'(below(4)));
      end else begin
        load(line, word);
        dp_program[$].gap = below(10);
      end
      if (below(4) == 0) dp_program[$].gap = below(gap_max + 1);
      if (index % 250 == 249) begin
        drain("random block");
        $display("  seed %0d: %0d operations done", run_seed, index + 1);
      end
    end
    fence(2'b11, 2'b11);
    drain("random end");
    background = 1'b0;
    wait_records("random forwards");
    $display("  seed %0d config %08h: %0d completions", run_seed, config_word,
             completions - start_completions);
    report($sformatf("random traffic seed %0d config %08h", run_seed, config_word), start_errors);
  endtask

  // Forwards behind a deferred owner forward are answered while it waits
  task automatic test_deferred_behind();
    int     start_errors = errors;
    word_t  none                   [16];
    longint line = lines[5];
    int     home = home_node(line);
    longint since;
    for (int word = 0; word < 16; word++) none[word] = 0;
    fresh_start(32'h0);

    // Hold the grant, so that a revoke of the pending word is deferred
    hold_rsp[home] = 1'b1;
    amo(line, 4, `BBL_AMO_ADD, 32'd7, 1'b0, 1'b0);
    wait_cycles(40);
    void'(forward(`BBL_FWD_RVK_O, line, 16'h0010, AGENT, none));
    wait_cycles(20);

    // Send an invalidation of an absent line behind it
    since = cycle;
    void'(forward(`BBL_FWD_INV, lines[20], 16'h8001, AGENT, none));
    wait_cycles(60);
    if (count_answers(`BBL_RSP_INV_ACK, since) != 1) begin
      error("forward behind a deferred one not answered while the grant is held");
    end
    if (count_answers(`BBL_RSP_RVK_O, since) != 0) error("owner forward answered before the data");

    // Release the grant and let the deferred revoke finish
    hold_rsp[home] = 1'b0;
    drain("atomic");
    wait_records("deferred revoke and invalidation");
    report("forward behind a deferred one", start_errors);
  endtask

  // Quiesce with a forward landing around the fall of rx_ready
  task automatic test_quiesce_landing();
    int    start_errors = errors;
    word_t none                  [16];
    int    waited;
    for (int word = 0; word < 16; word++) none[word] = 0;
    fresh_start(32'h0000_0100);
    latency_max = 1;

    for (int lead = -5; lead <= 3; lead++) begin
      longint line = lines[(lead+5)%LINES];

      // Queue the forward lead cycles after quiesce_req rises
      if (lead < 0) begin
        void'(forward(`BBL_FWD_INV, line, 16'h00FF, AGENT, none));
        wait_cycles(-lead);
        quiesce_req <= 1'b1;
      end else begin
        quiesce_req <= 1'b1;
        wait_cycles(lead);
        void'(forward(`BBL_FWD_INV, line, 16'h00FF, AGENT, none));
      end

      // Wait for the ack, then hold the quiesce and watch the link
      waited = 0;
      while (!quiesce_ack && waited < WAIT_LIMIT) begin
        @(negedge clk);
        waited++;
      end
      if (!quiesce_ack) error($sformatf("lead %0d: no quiesce_ack", lead));
      for (int step = 0; step < 12; step++) begin
        if (!quiesce_ack) error($sformatf("lead %0d: quiesce_ack fell while held", lead));
        if (s_fwd_valid) error($sformatf("lead %0d: forward landed after quiesce_ack", lead));
        @(negedge clk);
      end

      // Reopen and let a forward still in the network finish
      quiesce_req <= 1'b0;
      wait_records($sformatf("lead %0d: forward around quiesce", lead));
      wait_cycles(10);
    end
    report("forward landing as quiesce closes the link", start_errors);
  endtask

  `include "tb_acc_cache_closure.svh"
  `include "tb_acc_cache_held_ways.svh"
  `include "tb_acc_cache_pipeline.svh"

  // ---------------------------------------------------------------------
  // Main

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace_line=%h", trace_line)) trace_line = -1;
    rng_state = 32'hA5A5_0001 ^ seed;
    $display("tb_acc_cache: seed %0d", seed);
    make_lines();
    for (int src = 0; src < 32; src++) begin
      hold_fwd[src] = 1'b0;
      hold_rsp[src] = 1'b0;
    end
    wait_cycles(3);
    tb_rst <= 1'b0;

    test_read_hit_miss();
    test_store_coalescing();
    test_write_through();
    test_forwards();
    test_deferred();
    test_escalation(8);
    test_escalation(2);
    test_epoch_wrap();
    test_fill_across_acquire();
    test_writeback_copy();
    test_write_forward();
    test_errors();
    test_throughput();
    test_quiesce_and_reset();
    test_predicted_read();
    test_predicted_retry(8);
    test_predicted_retry(3);
    test_write_forward_home();
    test_predicted_target();
    test_release_predicted_write();
    test_release_same_line_predicted();
    test_flush();
    test_write_errors();
    test_buffer_order();
    test_replacement_order();
    test_random(seed, 32'h0000_0000, 1500);
    test_random(seed + 1, 32'h0000_0005, 1500);
    test_random(seed + 2, 32'h0000_0100, 1500);
    test_random(seed + 3, 32'h0000_0505, 1500);
    test_random(seed + 4, 32'h0000_E7D3, 1500);
    test_random(seed + 5, 32'h0000_0500, 1500);
    test_deferred_behind();
    test_quiesce_landing();
    test_full_response_queue();
    test_install_without_victim();
    test_resend_request_link_full();
    test_second_write_back();
    test_nack_count_limit();
    test_partial_register_writes();
    test_deferred_behind_waiting();
    test_pinned_lines_given_away(4, 1'b0);
    test_pinned_lines_given_away(4, 1'b1);
    test_pinned_lines_given_away(3, 1'b0);
    test_pinned_lines_given_away(2, 1'b0);
    test_pinned_lines_given_away(2, 1'b1);
    test_pinned_lines_swept(3, 4, 1'b0);
    test_pinned_lines_swept(7, 4, 1'b0);
    test_pinned_lines_swept(3, 4, 1'b1);
    test_pinned_lines_swept(3, 3, 1'b0);
    test_pinned_lines_swept(3, 2, 1'b0);
    test_pinned_lines_swept(3, 2, 1'b1);
    test_deferred_install_request_link_full();
    test_retry_request_link_full();
    test_held_ways(`BBL_FWD_RVK_O, MISS_AMO_FIRST, 1'b0);
    test_held_ways(`BBL_FWD_RVK_O, MISS_AMO_FIRST, 1'b1);
    test_held_ways(`BBL_FWD_REQ_ODATA, MISS_AMO_FIRST, 1'b0);
    test_held_ways(`BBL_FWD_REQ_S, MISS_AMO_FIRST, 1'b0);
    test_held_ways(`BBL_FWD_RVK_O, MISS_LOADS_FIRST, 1'b0);
    test_held_ways(`BBL_FWD_RVK_O, MISS_WRITE_OUT_FIRST, 1'b0);
    test_held_ways(`BBL_FWD_RVK_O, MISS_LOADS_BEFORE_WRITE_OUT, 1'b0);
    test_held_way_limit();
    test_pipeline();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_acc_cache failed");
    $finish;
  end

endmodule
