// Scrub queue

`include "bbl_defs.vh"

module bbl_scrub #(
    parameter DEPTH  = 4,
    parameter KIND_W = 3,
    parameter SLOT_W = 3,
    parameter WAY_W  = 4
) (
    input wire clk,
    input wire rst,

    // Word corrected for a response
    input wire                        req_valid,
    input wire [`BBL_LINE_ADDR_W-1:0] req_addr,
    input wire [ `BBL_WORD_IDX_W-1:0] req_word,

    // The scrub in the pipeline was dropped or wrote its word
    input wire scrub_end,

    // Completions and wakeups from the TSB
    input  wire                        s_op_valid,
    input  wire [          KIND_W-1:0] s_op_kind,
    input  wire [      `BBL_MSG_W-1:0] s_op_type,
    input  wire [    `BBL_AGENT_W-1:0] s_op_src,
    input  wire [    `BBL_CLASS_W-1:0] s_op_class,
    input  wire [      `BBL_TXN_W-1:0] s_op_txn,
    input  wire [`BBL_LINE_ADDR_W-1:0] s_op_addr,
    input  wire [     `BBL_MASK_W-1:0] s_op_mask,
    input  wire [      `BBL_AMO_W-1:0] s_op_amo,
    input  wire [  `BBL_TSB_IDX_W-1:0] s_op_tsb,
    input  wire [          SLOT_W-1:0] s_op_slot,
    input  wire                        s_op_has_slot,
    input  wire [           WAY_W-1:0] s_op_way,
    output wire                        s_op_ready,

    // Internal operations offered to ingress
    output wire                        m_op_valid,
    output wire [          KIND_W-1:0] m_op_kind,
    output wire [      `BBL_MSG_W-1:0] m_op_type,
    output wire [    `BBL_AGENT_W-1:0] m_op_src,
    output wire [    `BBL_CLASS_W-1:0] m_op_class,
    output wire [      `BBL_TXN_W-1:0] m_op_txn,
    output wire [`BBL_LINE_ADDR_W-1:0] m_op_addr,
    output wire [     `BBL_MASK_W-1:0] m_op_mask,
    output wire [      `BBL_AMO_W-1:0] m_op_amo,
    output wire [  `BBL_TSB_IDX_W-1:0] m_op_tsb,
    output wire [          SLOT_W-1:0] m_op_slot,
    output wire                        m_op_has_slot,
    output wire [           WAY_W-1:0] m_op_way,
    input  wire                        m_op_ready
);

  localparam [KIND_W-1:0] OP_SCRUB = `BBL_OP_SCRUB;
  localparam [`BBL_CLASS_W-1:0] INTERNAL_CLASS = 2'd3;
  localparam ENTRY_W = `BBL_LINE_ADDR_W + `BBL_WORD_IDX_W;
  localparam COUNT_W = $clog2(DEPTH + 1);

  // Queue the corrected words. A request that finds the queue full is
  // dropped, and the word is corrected again at its next read.
  wire                        queue_valid;
  wire [         ENTRY_W-1:0] queue_head;
  wire                        queue_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker
  wire                        queue_ready;
  wire [         COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`BBL_LINE_ADDR_W-1:0] head_addr;
  wire [ `BBL_WORD_IDX_W-1:0] head_word;

  bbl_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(req_valid),
      .s_data ({req_addr, req_word}),
      .s_ready(queue_ready),
      .m_valid(queue_valid),
      .m_data (queue_head),
      .m_ready(queue_pop),
      .count  (queue_count)
  );

  assign head_addr = queue_head[`BBL_WORD_IDX_W+:`BBL_LINE_ADDR_W];
  assign head_word = queue_head[`BBL_WORD_IDX_W-1:0];

  // Keep one scrub in the pipeline at a time, so that it needs only one of
  // the entries kept for internal operations
  reg  busy_reg;
  wire scrub_offer;

  assign scrub_offer = queue_valid && !busy_reg && !s_op_valid;
  assign queue_pop   = scrub_offer && m_op_ready;

  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
    end else if (queue_pop) begin
      busy_reg <= 1'b1;
    end else if (scrub_end) begin
      busy_reg <= 1'b0;
    end
  end

  // Offer the operations ahead of the scrub first
  assign s_op_ready    = s_op_valid && m_op_ready;
  assign m_op_valid    = s_op_valid || scrub_offer;
  assign m_op_kind     = s_op_valid ? s_op_kind : OP_SCRUB;
  assign m_op_type     = s_op_valid ? s_op_type : {`BBL_MSG_W{1'b0}};
  assign m_op_src      = s_op_valid ? s_op_src : {`BBL_AGENT_W{1'b0}};
  assign m_op_class    = s_op_valid ? s_op_class : INTERNAL_CLASS;
  assign m_op_txn      = s_op_valid ? s_op_txn : {`BBL_TXN_W{1'b0}};
  assign m_op_addr     = s_op_valid ? s_op_addr : head_addr;
  assign m_op_mask     = s_op_valid ? s_op_mask : ({{(`BBL_MASK_W - 1) {1'b0}}, 1'b1} << head_word);
  assign m_op_amo      = s_op_valid ? s_op_amo : {`BBL_AMO_W{1'b0}};
  assign m_op_tsb      = s_op_valid ? s_op_tsb : {`BBL_TSB_IDX_W{1'b0}};
  assign m_op_slot     = s_op_valid ? s_op_slot : {SLOT_W{1'b0}};
  assign m_op_has_slot = s_op_valid && s_op_has_slot;
  assign m_op_way      = s_op_valid ? s_op_way : {WAY_W{1'b0}};

endmodule
