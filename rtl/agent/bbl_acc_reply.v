// Accelerator forward reply and write data

`include "bbl_defs.vh"

module bbl_acc_reply #(
    parameter STATE_W = 4 * `BBL_WORDS,
    parameter EPOCH_W = 3,
    parameter WB_W    = 2,
    parameter WB_N    = 4,
    parameter LANE_W  = `BBL_WORD_W + 1,
    parameter ROW_W   = LANE_W * `BBL_WORDS
) (
    input  wire                        clk,
    input  wire                        rst,
    // Operation in P1 and the words it meets
    input  wire                        p1_valid,
    input  wire [                 2:0] p1_kind,
    input  wire [`BBL_LINE_ADDR_W-1:0] p1_line,
    input  wire [     `BBL_WORD_W-1:0] p1_wdata,
    input  wire [         EPOCH_W-1:0] epoch,
    input  wire [     `BBL_MASK_W-1:0] owned,
    input  wire [         STATE_W-1:0] hit_state,
    input  wire                        mshr_hit,
    input  wire [     `BBL_MASK_W-1:0] mshr_own_mask,
    input  wire [     `BBL_MASK_W-1:0] copy_mask,
    input  wire                        rsp_space,
    // Forward in P1
    input  wire [      `BBL_MSG_W-1:0] fwd_type,
    input  wire [     `BBL_NODE_W-1:0] fwd_src,
    input  wire [     `BBL_MASK_W-1:0] fwd_mask,
    input  wire [    `BBL_AGENT_W-1:0] fwd_req,
    input  wire [      `BBL_TXN_W-1:0] fwd_txn,
    input  wire [      `BBL_TXN_W-1:0] fwd_htxn,
    input  wire                        fwd_half,
    input  wire [     `BBL_HALF_W-1:0] fwd_data,
    input  wire                        fwd_defer_ok,
    // Write data in P1
    output reg  [           ROW_W-1:0] data_wr_row,
    // Forward result
    output wire                        fwd_result_valid,
    output wire                        fwd_accept,
    output wire                        fwd_defer,
    output wire                        wb_clear_en,
    output wire [     `BBL_MASK_W-1:0] wb_clear_mask,
    output wire                        wb_ack_en,
    output wire [            WB_W-1:0] wb_ack_idx,
    // Forward answer for the line operation
    output wire                        answer_read,
    output wire                        answer_write,
    output wire [     `BBL_MASK_W-1:0] answer_write_mask,
    output wire                        answer_state_write,
    output wire [         STATE_W-1:0] answer_state,
    // Response job in P2
    output reg                         p2_job,
    output reg                         p2_job_a_valid,
    output reg  [      `BBL_MSG_W-1:0] p2_job_a_type,
    output reg  [     `BBL_NODE_W-1:0] p2_job_a_dst,
    output reg  [     `BBL_MASK_W-1:0] p2_job_a_mask,
    output reg                         p2_job_a_data,
    output reg                         p2_job_b_valid,
    output reg  [      `BBL_MSG_W-1:0] p2_job_b_type,
    output reg  [     `BBL_NODE_W-1:0] p2_job_b_dst,
    output reg  [     `BBL_MASK_W-1:0] p2_job_b_mask,
    output reg                         p2_job_b_data,
    output reg  [`BBL_LINE_ADDR_W-1:0] p2_job_line,
    output reg  [    `BBL_AGENT_W-1:0] p2_job_req,
    output reg  [      `BBL_TXN_W-1:0] p2_job_txn,
    output reg  [      `BBL_TXN_W-1:0] p2_job_htxn,
    output reg  [     `BBL_MASK_W-1:0] p2_job_cache,
    output reg  [     `BBL_MASK_W-1:0] p2_job_copy
);

  localparam [2:0] KIND_FORWARD = 3'd3;

  wire    [            3:0] valid_code;
  wire    [`BBL_MASK_W-1:0] pending;
  wire    [`BBL_MASK_W-1:0] own_words;
  wire    [`BBL_MASK_W-1:0] copy_words;
  wire                      is_forward;

  // P2 next values
  wire                      job_next;
  wire                      job_a_valid_next;
  wire    [ `BBL_MSG_W-1:0] job_a_type_next;
  wire    [`BBL_NODE_W-1:0] job_a_dst_next;
  wire    [`BBL_MASK_W-1:0] job_a_mask_next;
  wire                      job_a_data_next;
  wire                      job_b_valid_next;
  wire    [ `BBL_MSG_W-1:0] job_b_type_next;
  wire    [`BBL_NODE_W-1:0] job_b_dst_next;
  wire    [`BBL_MASK_W-1:0] job_b_mask_next;
  wire                      job_b_data_next;
  wire    [`BBL_MASK_W-1:0] job_cache_next;
  wire    [`BBL_MASK_W-1:0] job_copy_next;

  integer                   word;

  assign valid_code = {1'b1, epoch};
  assign is_forward = p1_valid && (p1_kind == KIND_FORWARD);
  assign fwd_result_valid = is_forward;

  // A word still in a write-back copy can only be asked about its old owner,
  // because FwdWBAck follows every earlier forward for it
  assign copy_words = copy_mask;
  assign pending = (mshr_hit ? mshr_own_mask : {`BBL_MASK_W{1'b0}}) & ~copy_words;
  assign own_words = owned & ~pending & ~copy_words;

  bbl_acc_snoop #(
      .STATE_W(STATE_W),
      .WB_W   (WB_W),
      .WB_N   (WB_N)
  ) snoop (
      .forward    (is_forward),
      .type_code  (fwd_type),
      .src        (fwd_src),
      .mask       (fwd_mask),
      .req        (fwd_req),
      .txn        (fwd_txn),
      .half       (fwd_half),
      .defer_ok   (fwd_defer_ok),
      .own_words  (own_words),
      .copy_words (copy_words),
      .pending    (pending),
      .hit_state  (hit_state),
      .valid_code (valid_code),
      .rsp_space  (rsp_space),
      .accept     (fwd_accept),
      .defer      (fwd_defer),
      .read_en    (answer_read),
      .write_en   (answer_write),
      .write_mask (answer_write_mask),
      .state_write(answer_state_write),
      .new_state  (answer_state),
      .clear_en   (wb_clear_en),
      .clear_mask (wb_clear_mask),
      .ack_en     (wb_ack_en),
      .ack_idx    (wb_ack_idx),
      .job        (job_next),
      .job_a_valid(job_a_valid_next),
      .job_a_type (job_a_type_next),
      .job_a_dst  (job_a_dst_next),
      .job_a_mask (job_a_mask_next),
      .job_a_data (job_a_data_next),
      .job_b_valid(job_b_valid_next),
      .job_b_type (job_b_type_next),
      .job_b_dst  (job_b_dst_next),
      .job_b_mask (job_b_mask_next),
      .job_b_data (job_b_data_next),
      .job_cache  (job_cache_next),
      .job_copy   (job_copy_next)
  );

  // Write data: a forwarded half on both halves, or the store word in every
  // lane, with the mask choosing the words
  always @* begin
    for (word = 0; word < `BBL_WORDS; word = word + 1) begin
      if (is_forward) begin
        data_wr_row[word*LANE_W+:LANE_W] = {
          1'b0, fwd_data[(word%`BBL_HALF_WORDS)*`BBL_WORD_W+:`BBL_WORD_W]
        };
      end else begin
        data_wr_row[word*LANE_W+:LANE_W] = {1'b0, p1_wdata};
      end
    end
  end

  // Register the response job
  always @(posedge clk) begin
    if (rst) begin
      p2_job <= 1'b0;
    end else begin
      p2_job <= job_next;
    end
    p2_job_a_valid <= job_a_valid_next;
    p2_job_a_type <= job_a_type_next;
    p2_job_a_dst <= job_a_dst_next;
    p2_job_a_mask <= job_a_mask_next;
    p2_job_a_data <= job_a_data_next;
    p2_job_b_valid <= job_b_valid_next;
    p2_job_b_type <= job_b_type_next;
    p2_job_b_dst <= job_b_dst_next;
    p2_job_b_mask <= job_b_mask_next;
    p2_job_b_data <= job_b_data_next;
    p2_job_line <= p1_line;
    p2_job_req <= fwd_req;
    p2_job_txn <= fwd_txn;
    p2_job_htxn <= fwd_htxn;
    p2_job_cache <= job_cache_next;
    p2_job_copy <= job_copy_next;
  end

endmodule
