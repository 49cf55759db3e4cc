// Accelerator request injection

`include "bbl_defs.vh"

module bbl_acc_reqq #(
    parameter DEPTH   = 8,
    parameter CREDITS = `BBL_REQ_POOL_CREDITS,
    parameter IDX_W   = 3,
    parameter WB_W    = 2,
    parameter COUNT_W = $clog2(DEPTH + 1),
    parameter LANE_W  = `BBL_WORD_W + 1,
    parameter ROW_W   = LANE_W * `BBL_WORDS
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire [    `BBL_AGENT_W-1:0] agent_id,
    // Request header, with the buffer that holds its data
    input  wire                        s_valid,
    output wire                        s_ready,
    input  wire [      `BBL_MSG_W-1:0] s_type,
    input  wire [`BBL_LINE_ADDR_W-1:0] s_line,
    input  wire [     `BBL_MASK_W-1:0] s_mask,
    input  wire [      `BBL_TXN_W-1:0] s_txn,
    input  wire [                 1:0] s_src,
    input  wire [           IDX_W-1:0] s_buffer,
    // Data built in P2, sent at once when nothing waits ahead of it
    input  wire [     `BBL_LINE_W-1:0] s_data,
    input  wire [     `BBL_MASK_W-1:0] s_poison,
    output wire [         COUNT_W-1:0] count,
    // Buffer rows, one cycle after the index
    output wire [           IDX_W-1:0] wcb_read_idx,
    input  wire [     `BBL_LINE_W-1:0] wcb_read_row,
    output wire [            WB_W-1:0] wb_read_idx,
    input  wire [           ROW_W-1:0] wb_read_row,
    // Request injection link
    output wire                        m_req_valid,
    output wire [ `BBL_REQ_FLIT_W-1:0] m_req_flit,
    output wire                        m_req_tx_ready,
    input  wire                        m_req_credit,
    input  wire                        m_req_rx_ready,
    output wire                        empty
);

  localparam [1:0] FROM_WCB = 2'd1;
  localparam [1:0] FROM_VICTIM = 2'd2;
  localparam HDR_W = `BBL_MSG_W + `BBL_LINE_ADDR_W + `BBL_MASK_W + `BBL_TXN_W + 2 + IDX_W;

  wire    [           HDR_W-1:0] head_hdr;
  wire                           head_valid;
  wire                           head_pop;
  wire                           direct;
  wire                           push;
  reg                            fetch_valid_reg;
  reg     [           HDR_W-1:0] fetch_hdr_reg;
  wire                           fetch_move;
  wire    [           IDX_W-1:0] read_idx;
  wire                           direct_want;
  wire                           load_want;
  /* verilator lint_off UNUSEDSIGNAL */
  // The load strobe is seen only by the checker
  wire                           load;
  /* verilator lint_on UNUSEDSIGNAL */

  wire    [      `BBL_MSG_W-1:0] fetch_type;
  wire    [`BBL_LINE_ADDR_W-1:0] fetch_line;
  wire    [     `BBL_MASK_W-1:0] fetch_mask;
  wire    [      `BBL_TXN_W-1:0] fetch_txn;
  wire    [                 1:0] fetch_src;
  wire    [           IDX_W-1:0] fetch_buffer;
  wire    [           IDX_W-1:0] head_buffer;
  reg     [     `BBL_LINE_W-1:0] flit_data;
  reg     [     `BBL_MASK_W-1:0] flit_poison;
  reg     [ `BBL_REQ_FLIT_W-1:0] flit;
  reg     [ `BBL_REQ_FLIT_W-1:0] direct_flit;
  wire    [ `BBL_REQ_FLIT_W-1:0] send_flit;
  wire                           send_ready;

  integer                        word;

  // Take a request from P2 straight to the send stage, with the data P2 read,
  // when nothing waits ahead of it and a credit is free; otherwise queue its header
  assign direct_want = s_valid && !head_valid && !fetch_valid_reg;
  assign direct = direct_want && send_ready;
  assign push = s_valid && !direct;

  bbl_fifo #(
      .WIDTH(HDR_W),
      .DEPTH(DEPTH)
  ) hdr_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push),
      .s_data ({s_type, s_line, s_mask, s_txn, s_src, s_buffer}),
      .s_ready(s_ready),
      .m_valid(head_valid),
      .m_data (head_hdr),
      .m_ready(head_pop),
      .count  (count)
  );

  // Move the head into the fetch stage, which reads the buffer row of its data
  assign fetch_move = fetch_valid_reg && send_ready;
  assign head_pop = head_valid && (!fetch_valid_reg || fetch_move);
  assign head_buffer = head_hdr[IDX_W-1:0];
  assign {fetch_type, fetch_line, fetch_mask, fetch_txn, fetch_src, fetch_buffer} = fetch_hdr_reg;

  // Read every cycle for the entry that holds the fetch stage next. A victim
  // row is written in the cycle its header is pushed, and it is read one
  // cycle later at the earliest, so the read sees the new row.
  assign read_idx = head_pop ? head_buffer : fetch_buffer;
  assign wcb_read_idx = read_idx;
  assign wb_read_idx = read_idx[WB_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      fetch_valid_reg <= 1'b0;
    end else if (head_pop) begin
      fetch_valid_reg <= 1'b1;
    end else if (fetch_move) begin
      fetch_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (head_pop) begin
      fetch_hdr_reg <= head_hdr;
    end
  end

  // Build the flit from the header and the row
  always @* begin
    flit_data   = {`BBL_LINE_W{1'b0}};
    flit_poison = {`BBL_MASK_W{1'b0}};
    for (word = 0; word < `BBL_WORDS; word = word + 1) begin
      if (fetch_mask[word]) begin
        if (fetch_src == FROM_WCB) begin
          flit_data[word*`BBL_WORD_W+:`BBL_WORD_W] = wcb_read_row[word*`BBL_WORD_W+:`BBL_WORD_W];
        end else if (fetch_src == FROM_VICTIM) begin
          flit_data[word*`BBL_WORD_W+:`BBL_WORD_W] = wb_read_row[word*LANE_W+:`BBL_WORD_W];
          flit_poison[word] = wb_read_row[word*LANE_W+`BBL_WORD_W];
        end
      end
    end
    flit = {`BBL_REQ_FLIT_W{1'b0}};
    flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] = fetch_type;
    flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB] = {1'b0, agent_id};
    flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB] = {
      1'b1, {(`BBL_NODE_W - 1 - `BBL_SLICE_W) {1'b0}}, fetch_line[`BBL_SLICE_W-1:0]
    };
    flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB] = fetch_line;
    flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB] = fetch_mask;
    flit[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB] = agent_id;
    flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB] = fetch_txn;
    flit[`BBL_REQ_DATA_MSB:`BBL_REQ_DATA_LSB] = flit_data;
    flit[`BBL_REQ_POISON_MSB:`BBL_REQ_POISON_LSB] = flit_poison;
  end

  // Build the flit of a request sent at once
  always @* begin
    direct_flit = {`BBL_REQ_FLIT_W{1'b0}};
    direct_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] = s_type;
    direct_flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB] = {1'b0, agent_id};
    direct_flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB] = {
      1'b1, {(`BBL_NODE_W - 1 - `BBL_SLICE_W) {1'b0}}, s_line[`BBL_SLICE_W-1:0]
    };
    direct_flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB] = s_line;
    direct_flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB] = s_mask;
    direct_flit[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB] = agent_id;
    direct_flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB] = s_txn;
    direct_flit[`BBL_REQ_DATA_MSB:`BBL_REQ_DATA_LSB] = s_data;
    direct_flit[`BBL_REQ_POISON_MSB:`BBL_REQ_POISON_LSB] = s_poison;
  end

  // Load the send stage from P2 or from the fetch stage, which never offer together
  assign load_want = fetch_valid_reg || direct_want;
  assign send_flit = direct_want ? direct_flit : flit;

  bbl_send_stage #(
      .WIDTH  (`BBL_REQ_FLIT_W),
      .CREDITS(CREDITS)
  ) send_stage (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (load_want),
      .s_flit    (send_flit),
      .s_ready   (send_ready),
      .load      (load),
      .m_valid   (m_req_valid),
      .m_flit    (m_req_flit),
      .m_tx_ready(m_req_tx_ready),
      .m_credit  (m_req_credit),
      .m_rx_ready(m_req_rx_ready)
  );

  assign empty = !head_valid && !fetch_valid_reg && !m_req_valid;

endmodule
