// Home node and NoC model for one line set

`include "bbl_defs.vh"

module tb_mesi_home
  import tb_mesi_tu_pkg::*;
(
    input logic clk,
    input logic rst,

    input  logic                       m_req_valid,
    input  logic [`BBL_REQ_FLIT_W-1:0] m_req_flit,
    input  logic                       m_req_tx_ready,
    output logic                       m_req_credit,
    output logic                       m_req_rx_ready,

    output logic                        s_fwd_valid,
    output logic [`BBL_HALF_FLIT_W-1:0] s_fwd_flit,
    output logic                        s_fwd_tx_ready,
    input  logic                        s_fwd_credit,
    input  logic                        s_fwd_rx_ready,

    output logic                        s_rsp_valid,
    output logic [`BBL_HALF_FLIT_W-1:0] s_rsp_flit,
    output logic                        s_rsp_tx_ready,
    input  logic                        s_rsp_credit,
    input  logic                        s_rsp_rx_ready,

    input  logic                        m_rsp_valid,
    input  logic [`BBL_HALF_FLIT_W-1:0] m_rsp_flit,
    input  logic                        m_rsp_tx_ready,
    output logic                        m_rsp_credit,
    output logic                        m_rsp_rx_ready
);

  localparam logic [4:0] DUT_NODE = 5'(DUT_AGENT);

  // Messages
  typedef struct {
    int                          src;
    longint                      due;
    int                          flits;
    logic [`BBL_HALF_FLIT_W-1:0] first;
    logic [`BBL_HALF_FLIT_W-1:0] second;
  } packet_t;

  typedef struct {
    int          kind;
    int          src;
    int          dst;
    int          line;
    logic [15:0] mask;
    int          req;
    int          txn;
    int          htxn;
    line_t       data;
    logic [15:0] poison;
    longint      at;
  } message_t;

  // Expected answers to peers
  localparam int EXPECT_RSP_O = 0;
  localparam int EXPECT_RSP_ODATA = 1;
  localparam int EXPECT_RSP_S = 2;
  localparam int EXPECT_READ = 3;
  localparam int EXPECT_NACK = 4;

  typedef struct {
    int          kind;
    int          agent;
    int          line;
    logic [15:0] mask;
    bit          flag;
  } command_t;

  typedef struct {
    int          agent;
    int          txn;
    int          line;
    logic [15:0] mask;
    int          kind;
    longint      since;
  } expect_t;

  // Link state
  packet_t  fwd_queue            [    $];
  packet_t  rsp_queue            [    $];
  packet_t  fwd_current;
  packet_t  rsp_current;
  bit       fwd_busy;
  bit       rsp_busy;
  bit       fwd_second;
  bit       rsp_second;
  int       fwd_credits;
  int       rsp_credits;
  int       req_owed;
  int       out_owed;
  logic     fwd_offer;
  logic     rsp_offer;
  logic     req_credit_offer;
  logic     out_credit_offer;

  // Home state
  int       owner                [LINES] [WORDS];
  bit       pending              [LINES] [WORDS];
  bit       dut_sharer           [LINES];
  bit       peer_sharer          [LINES];
  message_t requests             [    $];
  command_t commands             [    $];
  int       commands_done;
  message_t home_inbox           [    $];
  expect_t  expects              [    $];
  message_t assembling;
  bit       assembling_open;
  bit       busy;
  int       next_htxn;
  int       next_txn;

  // Controls
  bit       auto_service = 1;
  bit       random_ops = 0;
  int       op_percent = 4;
  int       delay_max = 12;
  int       credit_percent = 100;
  int       fwd_delay = -1;
  int       rsp_delay = -1;
  bit       answer_error = 0;
  bit       answer_wb_error = 0;
  int       source_delay         [   32];

  // Held requests to serve at once, with no delay, in the time step this is set
  int       grant_count = 0;

  // Observations
  int       dut_messages         [LINES];
  int       dut_flits            [LINES];
  int       acks_seen;
  int       nacks_seen;
  int       reads_seen;
  int       ops_done;
  int       poison_seen          [   32];
  int       requests_of          [LINES] [32];
  message_t last_writeback       [LINES];

  function automatic void clear();
    for (int line = 0; line < LINES; line++) begin
      for (int word = 0; word < WORDS; word++) begin
        owner[line][word]   = HOME;
        pending[line][word] = 0;
      end
      dut_sharer[line]   = 0;
      peer_sharer[line]  = 0;
      dut_messages[line] = 0;
      dut_flits[line]    = 0;
      fill_expected[line] = 0;
      for (int kind = 0; kind < 32; kind++) requests_of[line][kind] = 0;
    end
    fwd_queue.delete();
    rsp_queue.delete();
    requests.delete();
    home_inbox.delete();
    expects.delete();
    fwd_busy = 0;
    rsp_busy = 0;
    for (int node = 0; node < 32; node++) source_delay[node] = -1;
    grant_count = 0;
    assembling_open = 0;
    busy            = 0;
    commands.delete();
    commands_done = 0;
    next_htxn     = 0;
    next_txn      = 0;
    acks_seen     = 0;
    nacks_seen    = 0;
    reads_seen    = 0;
    ops_done      = 0;
    for (int kind = 0; kind < 32; kind++) poison_seen[kind] = 0;
  endfunction

  function automatic bit quiet();
    return !busy && commands.size() == 0 && requests.size() == 0 && home_inbox.size() == 0 && expects.size() == 0 &&
        fwd_queue.size() == 0 && rsp_queue.size() == 0 && !fwd_busy && !rsp_busy &&
        !assembling_open;
  endfunction

  function automatic logic [15:0] owned_by(int line, int agent);
    logic [15:0] mask = '0;
    for (int word = 0; word < WORDS; word++) mask[word] = (owner[line][word] == agent);
    return mask;
  endfunction

  function automatic logic [15:0] pending_mask(int line);
    logic [15:0] mask = '0;
    for (int word = 0; word < WORDS; word++) mask[word] = pending[line][word];
    return mask;
  endfunction

  function automatic int take_htxn();
    next_htxn = (next_htxn + 1) % 32;
    return next_htxn;
  endfunction

  function automatic int take_txn();
    next_txn = (next_txn + 1) % 32;
    return next_txn;
  endfunction

  // Build and queue messages toward the unit
  function automatic logic [`BBL_HALF_FLIT_W-1:0] header(
      int kind, int src, int line, logic [15:0] mask, int req, int txn, int htxn, bit half);
    logic [`BBL_HALF_FLIT_W-1:0] flit = '0;
    flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] = 5'(kind);
    flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB] = 5'(src);
    flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB] = DUT_NODE;
    flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB] = line_addr(line);
    flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB] = mask;
    flit[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB] = 4'(req);
    flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB] = 5'(txn);
    flit[`BBL_HDR_HTXN_MSB:`BBL_HDR_HTXN_LSB] = 5'(htxn);
    flit[`BBL_HDR_HALF_BIT] = half;
    return flit;
  endfunction

  function automatic packet_t packet(int kind, int src, int line, logic [15:0] mask, int req,
                                     int txn, int htxn, bit with_data, line_t data,
                                     logic [15:0] poison, int delay);
    packet_t result;
    bit low = (mask[7:0] != 0);
    bit high = (mask[15:8] != 0);
    result.src = src;
    result.due = cycle + longint'((delay >= 0) ? delay : rnd_below(delay_max + 1));
    if (!with_data || (low && !high)) begin
      result.flits = 1;
      result.first = header(kind, src, line, mask, req, txn, htxn, 0);
      if (with_data) begin
        result.first[`BBL_FLIT_DATA_MSB:`BBL_FLIT_DATA_LSB] = data[255:0];
        result.first[`BBL_FLIT_POISON_MSB:`BBL_FLIT_POISON_LSB] = poison[7:0];
      end
    end else if (!low) begin
      result.flits = 1;
      result.first = header(kind, src, line, mask, req, txn, htxn, 1);
      result.first[`BBL_FLIT_DATA_MSB:`BBL_FLIT_DATA_LSB] = data[511:256];
      result.first[`BBL_FLIT_POISON_MSB:`BBL_FLIT_POISON_LSB] = poison[15:8];
    end else begin
      result.flits = 2;
      result.first = header(kind, src, line, mask, req, txn, htxn, 0);
      result.first[`BBL_FLIT_DATA_MSB:`BBL_FLIT_DATA_LSB] = data[255:0];
      result.first[`BBL_FLIT_POISON_MSB:`BBL_FLIT_POISON_LSB] = poison[7:0];
      result.second = header(kind, src, line, mask, req, txn, htxn, 1);
      result.second[`BBL_FLIT_DATA_MSB:`BBL_FLIT_DATA_LSB] = data[511:256];
      result.second[`BBL_FLIT_POISON_MSB:`BBL_FLIT_POISON_LSB] = poison[15:8];
    end
    return result;
  endfunction

  function automatic void send_fwd(int kind, int src, int line, logic [15:0] mask, int req, int txn,
                                   int htxn);
    bit with_data = (kind == `BBL_FWD_WTFWD);
    line_t data = '0;
    for (int word = 0; word < WORDS; word++) data[word*32+:32] = rnd();
    fwd_queue.push_back(packet(kind, src, line, mask, req, txn, htxn, with_data, data, '0, fwd_delay
                        ));
  endfunction

  function automatic void send_rsp(int kind, int src, int line, logic [15:0] mask, int txn,
                                   int delay);
    bit with_data = (kind == `BBL_RSP_S) || (kind == `BBL_RSP_ODATA);
    if (source_delay[src] >= 0) delay = source_delay[src];
    rsp_queue.push_back(packet(
                        kind,
                        src,
                        line,
                        mask,
                        DUT_AGENT,
                        txn,
                        0,
                        with_data,
                        truth_line(
                            line
                        ),
                        poison_truth[line] & mask,
                        delay
                        ));
  endfunction

  // Pick the next packet, keeping order per source
  function automatic int pick(ref packet_t queue[$]);
    for (int index = 0; index < queue.size(); index++) begin
      bit blocked = 0;
      for (int older = 0; older < index; older++) begin
        if (queue[older].src == queue[index].src) blocked = 1;
      end
      if (!blocked && queue[index].due <= cycle) return index;
    end
    return -1;
  endfunction

  // Senders toward the unit. Everything the unit samples is driven with
  // nonblocking assignments so that the order of the clocked blocks does not
  // matter.
  logic [`BBL_HALF_FLIT_W-1:0] fwd_drive;
  logic [`BBL_HALF_FLIT_W-1:0] rsp_drive;
  logic                        fwd_credit_ok;
  logic                        rsp_credit_ok;

  assign s_fwd_valid = fwd_offer && s_fwd_tx_ready && s_fwd_rx_ready && fwd_credit_ok;
  assign s_fwd_flit  = fwd_drive;
  assign s_rsp_valid = rsp_offer && s_rsp_tx_ready && s_rsp_rx_ready && rsp_credit_ok;
  assign s_rsp_flit  = rsp_drive;

  // Receivers from the unit. They see the unit's level one cycle late, as a
  // receiver of the block does, so that no credit goes out before the unit
  // counts its link up.
  logic req_tx_seen;
  logic rsp_tx_seen;
  logic req_up;
  logic out_up;

  assign req_up       = m_req_rx_ready && req_tx_seen;
  assign out_up       = m_rsp_rx_ready && rsp_tx_seen;
  assign m_req_credit = req_credit_offer && req_up;
  assign m_rsp_credit = out_credit_offer && out_up;

  always @(posedge clk) begin
    if (rst) begin
      req_tx_seen <= 1'b0;
      rsp_tx_seen <= 1'b0;
    end else begin
      req_tx_seen <= m_req_tx_ready;
      rsp_tx_seen <= m_rsp_tx_ready;
    end
  end

  // Advance one sender after its flit was taken, then offer the next flit
  function automatic void advance(ref packet_t queue[$], ref packet_t current, ref bit busy_flag,
                                  ref bit second, input bit taken);
    if (taken) begin
      if (current.flits == 2 && !second) begin
        second = 1;
      end else begin
        busy_flag = 0;
        second = 0;
      end
    end
    if (!busy_flag) begin
      int index = pick(queue);
      if (index >= 0) begin
        current = queue[index];
        queue.delete(index);
        busy_flag = 1;
        second = 0;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      fwd_offer     <= 1'b0;
      rsp_offer     <= 1'b0;
      fwd_credit_ok <= 1'b0;
      rsp_credit_ok <= 1'b0;
      fwd_second  = 0;
      rsp_second  = 0;
      fwd_credits = 0;
      rsp_credits = 0;
      req_owed    = `BBL_REQ_POOL_CREDITS;
      out_owed    = `BBL_RSP_CREDITS;
      req_credit_offer <= 1'b0;
      out_credit_offer <= 1'b0;
      s_fwd_tx_ready   <= 1'b0;
      s_rsp_tx_ready   <= 1'b0;
      m_req_rx_ready   <= 1'b0;
      m_rsp_rx_ready   <= 1'b0;
    end else begin
      s_fwd_tx_ready <= 1'b1;
      s_rsp_tx_ready <= 1'b1;
      m_req_rx_ready <= 1'b1;
      m_rsp_rx_ready <= 1'b1;

      // Forward plane
      if (!(s_fwd_tx_ready && s_fwd_rx_ready)) fwd_credits = 0;
      else fwd_credits = fwd_credits + int'(s_fwd_credit) - int'(s_fwd_valid);
      advance(fwd_queue, fwd_current, fwd_busy, fwd_second, s_fwd_valid);
      fwd_offer     <= fwd_busy;
      fwd_drive     <= fwd_second ? fwd_current.second : fwd_current.first;
      fwd_credit_ok <= (fwd_credits > 0);

      // Response plane
      if (s_rsp_valid) begin
        dut_flits[line_index(s_rsp_flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB])]++;
        if (!s_rsp_flit[`BBL_HDR_HALF_BIT] || s_rsp_flit[`BBL_HDR_MASK_LSB+:8] == 0) begin
          dut_messages[line_index(s_rsp_flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB])]++;
        end
      end
      if (!(s_rsp_tx_ready && s_rsp_rx_ready)) rsp_credits = 0;
      else rsp_credits = rsp_credits + int'(s_rsp_credit) - int'(s_rsp_valid);
      advance(rsp_queue, rsp_current, rsp_busy, rsp_second, s_rsp_valid);
      rsp_offer     <= rsp_busy;
      rsp_drive     <= rsp_second ? rsp_current.second : rsp_current.first;
      rsp_credit_ok <= (rsp_credits > 0);

      // Request plane credits
      if (!req_up) begin
        req_owed = `BBL_REQ_POOL_CREDITS;
      end else begin
        req_owed = req_owed - int'(m_req_credit) + int'(m_req_valid);
      end
      req_credit_offer <= (req_owed > 0) && chance(credit_percent);
      if (m_req_valid) take_request();

      // Response plane credits from the unit
      if (!out_up) begin
        out_owed = `BBL_RSP_CREDITS;
      end else begin
        out_owed = out_owed - int'(m_rsp_credit) + int'(m_rsp_valid);
      end
      out_credit_offer <= (out_owed > 0) && chance(credit_percent);
      if (m_rsp_valid) take_flit();
    end
  end

  // Requests from the unit
  function automatic void take_request();
    message_t request;
    request.kind   = int'(m_req_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB]);
    request.src    = int'(m_req_flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB]);
    request.dst    = int'(m_req_flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB]);
    request.line   = line_index(m_req_flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB]);
    request.mask   = m_req_flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB];
    request.req    = int'(m_req_flit[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB]);
    request.txn    = int'(m_req_flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB]);
    request.data   = m_req_flit[`BBL_REQ_DATA_MSB:`BBL_REQ_DATA_LSB];
    request.poison = m_req_flit[`BBL_REQ_POISON_MSB:`BBL_REQ_POISON_LSB];
    request.at     = cycle;
    if (request.line < 0) begin
      fail("request for a line outside the set");
      return;
    end
    if (request.src != DUT_AGENT || request.req != DUT_AGENT || request.mask != FULL ||
        request.dst != int'(home_node(
            request.line
        ))) begin
      fail($sformatf(
           "request header src %0d req %0d mask %h dst %0d",
           request.src,
           request.req,
           request.mask,
           request.dst
           ));
    end
    if (request.kind != `BBL_REQ_S && request.kind != `BBL_REQ_ODATA &&
        request.kind != `BBL_REQ_WB) begin
      fail($sformatf("request type %h", request.kind));
    end
    requests_of[request.line][request.kind & 31]++;
    if (request.kind == `BBL_REQ_WB) last_writeback[request.line] = request;
    requests.push_back(request);
  endfunction

  // Messages from the unit
  function automatic void take_flit();
    int kind = int'(m_rsp_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB]);
    bit half = m_rsp_flit[`BBL_HDR_HALF_BIT];
    logic [15:0] mask = m_rsp_flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB];
    bit with_data = (kind == `BBL_RSP_S) || (kind == `BBL_RSP_ODATA) || (kind == `BBL_RSP_V) ||
        (kind == `BBL_RSP_RVK_O);
    bit last;
    if (!assembling_open) begin
      assembling.kind   = kind;
      assembling.src    = int'(m_rsp_flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB]);
      assembling.dst    = int'(m_rsp_flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB]);
      assembling.line   = line_index(m_rsp_flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB]);
      assembling.mask   = mask;
      assembling.req    = int'(m_rsp_flit[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB]);
      assembling.txn    = int'(m_rsp_flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB]);
      assembling.htxn   = int'(m_rsp_flit[`BBL_HDR_HTXN_MSB:`BBL_HDR_HTXN_LSB]);
      assembling.data   = '0;
      assembling.poison = '0;
      assembling.at     = cycle;
      assembling_open   = 1;
      if (with_data && half && mask[7:0] != 0) fail("second half arrived first");
      if (!with_data && half) fail("data-free message with half set");
    end else if (kind != assembling.kind || !half) begin
      fail("message flits were split");
    end
    if (with_data) begin
      assembling.data[(half?256 : 0)+:256] = m_rsp_flit[`BBL_FLIT_DATA_MSB:`BBL_FLIT_DATA_LSB];
      assembling.poison[(half?8 : 0)+:8]   = m_rsp_flit[`BBL_FLIT_POISON_MSB:`BBL_FLIT_POISON_LSB];
    end
    last = !with_data || half || (mask[15:8] == 0);
    if (!last) return;
    assembling_open = 0;
    if (assembling.src != DUT_AGENT || assembling.line < 0) begin
      fail($sformatf("message from %0d for line %0d", assembling.src, assembling.line));
      return;
    end
    if (assembling.dst >= 16) begin
      if (assembling.dst != int'(home_node(assembling.line))) begin
        fail($sformatf("home message to node %0d for line %0d", assembling.dst, assembling.line));
      end
      if (assembling.kind == `BBL_RSP_RVK_O) begin
        held_take(assembling.line, assembling.mask, assembling.data, assembling.poison);
      end
      home_inbox.push_back(assembling);
    end else begin
      peer_message(assembling);
    end
  endfunction

  // Check an answer to a peer
  function automatic void peer_message(message_t message);
    int found = -1;
    for (int index = 0; index < expects.size(); index++) begin
      if (expects[index].agent == message.dst && expects[index].txn == message.txn) found = index;
    end
    if (found < 0) begin
      fail($sformatf(
           "unexpected type %h to agent %0d txn %0d", message.kind, message.dst, message.txn));
      return;
    end
    begin
      expect_t wanted = expects[found];
      expects.delete(found);
      if (message.line != wanted.line) fail("peer answer for the wrong line");
      if (message.kind == `BBL_RSP_NACK) nacks_seen++;
      if (message.kind == `BBL_RSP_V) reads_seen++;
      if (wanted.kind == EXPECT_RSP_ODATA && message.kind == `BBL_RSP_ODATA) begin
        held_take(message.line, message.mask, message.data, message.poison);
      end
      if (wanted.kind == EXPECT_RSP_O) held_lose(message.line, wanted.mask);
      case (wanted.kind)
        EXPECT_RSP_O:
        if (message.kind != `BBL_RSP_O) fail($sformatf("RspO expected, got %h", message.kind));
        EXPECT_RSP_ODATA:
        if (message.kind != `BBL_RSP_ODATA)
          fail($sformatf("RspOdata expected, got %h", message.kind));
        EXPECT_RSP_S:
        if (message.kind != `BBL_RSP_S) fail($sformatf("RspS expected, got %h", message.kind));
        EXPECT_NACK:
        if (message.kind != `BBL_RSP_NACK)
          fail($sformatf("RspNack expected, got %h", message.kind));
        default:
        if (message.kind != `BBL_RSP_V && message.kind != `BBL_RSP_NACK) begin
          fail($sformatf("RspV or RspNack expected, got %h", message.kind));
        end
      endcase
      if (message.mask != wanted.mask) begin
        fail($sformatf("peer answer mask %h, expected %h", message.mask, wanted.mask));
      end
      for (int word = 0; word < WORDS; word++) begin
        logic [31:0] value = word_of(message.data, word);
        if (!message.mask[word]) continue;
        if (!check_poison(message, word)) begin
          if (wanted.kind == EXPECT_RSP_O || wanted.kind == EXPECT_RSP_ODATA) begin
            pending[message.line][word] = 0;
          end
          continue;
        end
        if (message.kind == `BBL_RSP_S || message.kind == `BBL_RSP_ODATA) begin
          if (value !== truth[message.line][word]) begin
            fail($sformatf(
                 "line %0d word %0d sent %h, model %h",
                 message.line,
                 word,
                 value,
                 truth[message.line][word]
                 ));
          end
        end else if (message.kind == `BBL_RSP_V) begin
          if (!value_seen(message.line, word, value, wanted.since)) begin
            fail($sformatf(
                 "line %0d word %0d read %h, never held since %0d, model %h",
                 message.line,
                 word,
                 value,
                 wanted.since,
                 truth[message.line][word]
                 ));
          end
        end
        if (wanted.kind == EXPECT_RSP_O || wanted.kind == EXPECT_RSP_ODATA) begin
          pending[message.line][word] = 0;
        end
      end
    end
  endfunction

  // Wait helpers
  task automatic tick();
    @(posedge clk);
  endtask

  task automatic wait_home(int kind, int htxn, int line, output message_t message);
    int found;
    forever begin
      found = -1;
      for (int index = 0; index < home_inbox.size(); index++) begin
        if (home_inbox[index].kind == kind && home_inbox[index].htxn == htxn) found = index;
      end
      if (found >= 0 || abort) break;
      tick();
    end
    if (found < 0) return;
    message = home_inbox[found];
    home_inbox.delete(found);
    if (message.line != line) fail("home answer for the wrong line");
    if (kind == `BBL_RSP_INV_ACK) acks_seen++;
  endtask

  task automatic wait_unpending(int line, logic [15:0] mask);
    while ((pending_mask(line) & mask) != 0 && !abort) tick();
  endtask

  // A data word from the unit carries the poison mark of the model; its value
  // is checked only when it is not poisoned
  function automatic bit check_poison(message_t message, int word);
    bit with_data = (message.kind == `BBL_RSP_S) || (message.kind == `BBL_RSP_ODATA) ||
        (message.kind == `BBL_RSP_V) || (message.kind == `BBL_RSP_RVK_O) ||
        (message.kind == `BBL_REQ_WB);
    if (!with_data) return 1;
    if (message.poison[word] !== poison_truth[message.line][word]) begin
      fail($sformatf(
           "type %h line %0d word %0d poison %b, model %b",
           message.kind,
           message.line,
           word,
           message.poison[word],
           poison_truth[message.line][word]
           ));
    end
    if (message.poison[word]) poison_seen[message.kind]++;
    return !poison_truth[message.line][word];
  endfunction

  // Check words the unit returned to the home
  function automatic void check_returned(message_t message, logic [15:0] wanted);
    if (message.mask != wanted) begin
      fail($sformatf("RspRvkO mask %h, expected %h", message.mask, wanted));
    end
    for (int word = 0; word < WORDS; word++) begin
      if (message.mask[word] && check_poison(
              message, word
          ) && word_of(
              message.data, word
          ) !== truth[message.line][word]) begin
        fail($sformatf(
             "line %0d word %0d returned %h, model %h",
             message.line,
             word,
             word_of(
                 message.data, word
             ),
             truth[message.line][word]
             ));
        break;
      end
    end
  endfunction

  // Invalidate the unit as a sharer
  task automatic invalidate_dut(int line, int req, int txn);
    message_t answer;
    int htxn;
    if (!dut_sharer[line]) return;
    htxn = take_htxn();
    send_fwd(`BBL_FWD_INV, home_node(line), line, FULL, req, txn, htxn);
    wait_home(`BBL_RSP_INV_ACK, htxn, line, answer);
    dut_sharer[line] = 0;
  endtask

  // Serve a request of the unit
  task automatic serve(message_t request);
    int line = request.line;
    logic [15:0] dut_words = owned_by(line, DUT_AGENT);
    case (request.kind)
      `BBL_REQ_S, `BBL_REQ_ODATA: begin
        bit shared = (request.kind == `BBL_REQ_S);
        int kind = shared ? `BBL_RSP_S : `BBL_RSP_ODATA;
        logic [15:0] home_words = owned_by(line, HOME);
        if (dut_words != 0) fail($sformatf("line %0d requested while the unit owns it", line));
        wait_unpending(line, ~home_words);
        if (answer_error) begin
          rsp_queue.push_back(packet(
                              `BBL_RSP_ERR,
                              home_node(
                                  line
                              ),
                              line,
                              FULL,
                              DUT_AGENT,
                              request.txn,
                              0,
                              0,
                              '0,
                              '0,
                              rsp_delay
                              ));
          fill_expected[line] = 1;
          fill_data[line] = '0;
          fill_poison[line] = FULL;
          return;
        end
        fill_expected[line] = 1;
        fill_data[line] = truth_line(line);
        fill_poison[line] = poison_truth[line];
        for (int agent = 0; agent < 16; agent++) begin
          logic [15:0] words = owned_by(line, agent);
          if (words != 0) send_rsp(kind, agent, line, words, request.txn, rsp_delay);
        end
        if (home_words != 0)
          send_rsp(kind, home_node(line), line, home_words, request.txn, rsp_delay);
        if (shared) begin
          for (int word = 0; word < WORDS; word++) owner[line][word] = HOME;
          dut_sharer[line] = 1;
        end else begin
          for (int word = 0; word < WORDS; word++) owner[line][word] = DUT_AGENT;
          dut_sharer[line]  = 0;
          peer_sharer[line] = 0;
        end
      end
      default: begin
        // A write-back that reached a slice which does not home its line
        if (answer_wb_error) begin
          answer_wb_error = 0;
          rsp_queue.push_back(packet(
                              `BBL_RSP_ERR,
                              home_node(
                                  line
                              ) ^ 5'd1,
                              line,
                              FULL,
                              DUT_AGENT,
                              request.txn,
                              0,
                              0,
                              '0,
                              '0,
                              rsp_delay
                              ));
          return;
        end
        for (int word = 0; word < WORDS; word++) begin
          if (dut_words[word]) begin
            if (check_poison(
                    request, word
                ) && word_of(
                    request.data, word
                ) !== truth[line][word]) begin
              fail($sformatf(
                   "line %0d word %0d written back as %h, model %h",
                   line,
                   word,
                   word_of(
                       request.data, word
                   ),
                   truth[line][word]
                   ));
            end
            owner[line][word] = HOME;
          end
        end
        held_take(line, dut_words, request.data, request.poison);
        fwd_queue.push_back(packet(
                            `BBL_FWD_WB_ACK,
                            home_node(
                                line
                            ),
                            line,
                            FULL,
                            DUT_AGENT,
                            request.txn,
                            0,
                            0,
                            '0,
                            '0,
                            fwd_delay
                            ));
      end
    endcase
  endtask

  task automatic serve_next();
    while (requests.size() == 0 && !abort) tick();
    if (abort) return;
    serve(requests.pop_front());
  endtask

  // A compute unit writes through
  task automatic cu_write(int line, logic [15:0] mask);
    message_t answer;
    int txn = take_txn();
    logic [15:0] dut_words;
    dut_words = owned_by(line, DUT_AGENT);
    if ((mask & dut_words) != 0) begin
      int htxn = take_htxn();
      send_fwd(`BBL_FWD_RVK_O, home_node(line), line, mask & dut_words, CU_PEER, txn, htxn);
      wait_home(`BBL_RSP_RVK_O, htxn, line, answer);
      check_returned(answer, dut_words);
      for (int word = 0; word < WORDS; word++) if (dut_words[word]) owner[line][word] = HOME;
    end
    invalidate_dut(line, CU_PEER, txn);
    wait_unpending(line, mask);
    peer_sharer[line] = 0;
    for (int word = 0; word < WORDS; word++) begin
      if (mask[word]) begin
        owner[line][word] = HOME;
        outside_write(line, word, rnd());
      end
    end
    ops_done++;
  endtask

  // An accelerator takes ownership
  task automatic acc_own(int agent, int line, logic [15:0] mask, bit with_data);
    message_t answer;
    int txn = take_txn();
    logic [15:0] dut_words;
    logic [15:0] part;
    invalidate_dut(line, agent, txn);
    dut_words = owned_by(line, DUT_AGENT);
    part = mask & dut_words;
    if (part != 0) begin
      int htxn = take_htxn();
      logic [15:0] rest = dut_words & ~part;
      send_fwd(with_data ? `BBL_FWD_REQ_ODATA : `BBL_FWD_REQ_O, home_node(line), line, part, agent,
               txn, htxn);
      expects.push_back('{agent: agent, txn: txn, line: line, mask: part,
                        kind: with_data ? EXPECT_RSP_ODATA : EXPECT_RSP_O, since: cycle});
      for (int word = 0; word < WORDS; word++) begin
        if (part[word]) begin
          owner[line][word]   = agent;
          pending[line][word] = 1;
        end
      end
      if (rest != 0) begin
        wait_home(`BBL_RSP_RVK_O, htxn, line, answer);
        check_returned(answer, rest);
        for (int word = 0; word < WORDS; word++) if (rest[word]) owner[line][word] = HOME;
      end
    end
    wait_unpending(line, mask & ~part);
    for (int word = 0; word < WORDS; word++) if (mask[word]) owner[line][word] = agent;
    peer_sharer[line] = 0;
    ops_done++;
  endtask

  // A peer reads through the home
  task automatic acc_read(int agent, int line, logic [15:0] mask, bit must_nack);
    int txn = take_txn();
    logic [15:0] part;
    part = mask & owned_by(line, DUT_AGENT);
    if (part != 0) begin
      send_fwd(`BBL_FWD_REQ_V, home_node(line), line, part, agent, txn, take_htxn());
      expects.push_back('{agent: agent, txn: txn, line: line, mask: part,
                        kind: must_nack ? EXPECT_NACK : EXPECT_READ, since: cycle});
    end
    ops_done++;
  endtask

  // A peer predicts the unit as owner
  task automatic predicted_read(int agent, int line, logic [15:0] mask);
    int txn = take_txn();
    send_fwd(`BBL_FWD_REQ_V, agent, line, mask, agent, txn, 0);
    expects.push_back('{agent: agent, txn: txn, line: line, mask: mask, kind: EXPECT_READ,
                      since: cycle});
    ops_done++;
  endtask

  task automatic predicted_write(int agent, int line, logic [15:0] mask);
    int txn = take_txn();
    send_fwd(`BBL_FWD_WTFWD, agent, line, mask, agent, txn, 0);
    expects.push_back('{agent: agent, txn: txn, line: line, mask: mask, kind: EXPECT_NACK,
                      since: cycle});
    ops_done++;
  endtask

  // Another cluster reads the line
  task automatic cpu_read(int line);
    message_t answer;
    int txn = take_txn();
    logic [15:0] dut_words;
    dut_words = owned_by(line, DUT_AGENT);
    if (dut_words != 0) begin
      int htxn = take_htxn();
      send_fwd(`BBL_FWD_REQ_S, home_node(line), line, dut_words, CPU_PEER, txn, htxn);
      expects.push_back('{agent: CPU_PEER, txn: txn, line: line, mask: dut_words,
                        kind: EXPECT_RSP_S, since: cycle});
      wait_home(`BBL_RSP_RVK_O, htxn, line, answer);
      check_returned(answer, FULL);
      for (int word = 0; word < WORDS; word++) if (dut_words[word]) owner[line][word] = HOME;
      dut_sharer[line] = 1;
    end
    wait_unpending(line, FULL);
    for (int word = 0; word < WORDS; word++) owner[line][word] = HOME;
    peer_sharer[line] = 1;
    ops_done++;
  endtask

  // The home recalls the line
  task automatic recall(int line, logic [15:0] mask);
    message_t answer;
    logic [15:0] dut_words;
    dut_words = owned_by(line, DUT_AGENT);
    if ((mask & dut_words) != 0) begin
      int htxn = take_htxn();
      send_fwd(`BBL_FWD_RVK_O, home_node(line), line, mask & dut_words, 0, 0, htxn);
      wait_home(`BBL_RSP_RVK_O, htxn, line, answer);
      check_returned(answer, dut_words);
      for (int word = 0; word < WORDS; word++) if (dut_words[word]) owner[line][word] = HOME;
    end
    invalidate_dut(line, 0, 0);
    ops_done++;
  endtask

  // Peer writes to words it owns
  function automatic void peer_store();
    int line = rnd_below(TRAFFIC_LINES);
    int word = rnd_below(WORDS);
    if ((owner[line][word] == ACC_A || owner[line][word] == ACC_B) && !pending[line][word]) begin
      outside_write(line, word, rnd());
    end
  endfunction

  always @(posedge clk) begin
    if (!rst && !abort && random_ops && chance(20)) peer_store();
  end

  function automatic logic [15:0] random_mask();
    case (rnd_below(
        4
    ))
      0: return FULL;
      1: return 16'h00FF << (8 * rnd_below(2));
      default: begin
        logic [15:0] mask = 16'(rnd());
        return (mask == 0) ? 16'h0001 : mask;
      end
    endcase
  endfunction

  function automatic command_t random_command();
    command_t command;
    command.line  = rnd_below(TRAFFIC_LINES);
    command.agent = chance(50) ? ACC_A : ACC_B;
    command.mask  = random_mask();
    command.flag  = chance(50);
    case (rnd_below(
        9
    ))
      0, 8: command.kind = CMD_CU_WRITE;
      1, 2: command.kind = CMD_ACC_OWN;
      3: begin
        command.kind = CMD_ACC_READ;
        command.flag = 0;
      end
      4: command.kind = CMD_PRED_READ;
      5: command.kind = CMD_PRED_WRITE;
      6: command.kind = CMD_CPU_READ;
      default: begin
        command.kind = CMD_RECALL;
        if (command.flag) command.mask = FULL;
      end
    endcase
    return command;
  endfunction

  // Queue a home operation for the executor
  function automatic void post(int kind, int agent, int line, logic [15:0] mask, bit flag);
    commands.push_back('{kind: kind, agent: agent, line: line, mask: mask, flag: flag});
  endfunction

  task automatic execute(command_t command);
    case (command.kind)
      CMD_SERVE: serve_next();
      CMD_CU_WRITE: cu_write(command.line, command.mask);
      CMD_ACC_OWN: acc_own(command.agent, command.line, command.mask, command.flag);
      CMD_ACC_READ: acc_read(command.agent, command.line, command.mask, command.flag);
      CMD_PRED_READ: predicted_read(command.agent, command.line, command.mask);
      CMD_PRED_WRITE: predicted_write(command.agent, command.line, command.mask);
      CMD_CPU_READ: cpu_read(command.line);
      default: recall(command.line, command.mask);
    endcase
  endtask

  // Serve held requests together, apart from the executor, so that their
  // grants leave in the cycle asked for
  initial begin
    forever begin
      int delay;
      wait (grant_count != 0);
      delay = rsp_delay;
      rsp_delay = 0;
      while (grant_count != 0 && requests.size() != 0 && !abort) begin
        serve(requests.pop_front());
        grant_count--;
      end
      rsp_delay = delay;
      grant_count = 0;
    end
  end

  // The home serves one operation at a time, as a TSB entry would serialize
  // one line: posted operations first, then requests of the unit, then peer
  // traffic.
  initial begin
    forever begin
      command_t next;
      bit have;
      tick();
      have = 0;
      if (!rst && !abort) begin
        if (commands.size() != 0) begin
          next = commands.pop_front();
          have = 1;
        end else if (auto_service && requests.size() != 0) begin
          next = '{kind: CMD_SERVE, agent: 0, line: 0, mask: '0, flag: 0};
          have = 1;
        end else if (random_ops && chance(op_percent)) begin
          next = random_command();
          have = 1;
        end
      end
      if (have) begin
        busy = 1;
        execute(next);
        busy = 0;
        commands_done++;
      end
    end
  end

endmodule
