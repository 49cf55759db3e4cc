// Forward engine checker

`include "bbl_defs.vh"

module bbl_fwd_engine_sva #(
    parameter int PTR_W   = 3,
    parameter int PRED_EN = 1
) (
    input logic                        clk,
    input logic                        rst_in,
    input logic [    `BBL_SLICE_W-1:0] slice_id,
    input logic                        fwd_job_valid,
    input logic [                 1:0] fwd_job_kind,
    input logic                        queue_ready,
    input logic                        job_valid,
    input logic                        job_done,
    input logic                        fwd_slot_free,
    input logic                        m_fwd_valid,
    input logic [`BBL_HALF_FLIT_W-1:0] m_fwd_flit,
    input logic [      `BBL_WORDS-1:0] served_reg,
    input logic [      `BBL_WORDS-1:0] served_next,
    input logic                        pay_loaded,
    input logic [           PTR_W-1:0] pay_wr_ptr,
    input logic [           PTR_W-1:0] pay_rd_ptr,
    input logic [           PTR_W-1:0] queue_wr_ptr,
    input logic [           PTR_W-1:0] queue_rd_ptr
);

  // Hold the checks off until the first reset
  logic rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen()
  );

  logic [`BBL_MSG_W-1:0] flit_type;
  logic [`BBL_NODE_W-1:0] flit_src;
  logic [`BBL_NODE_W-1:0] flit_dst;
  logic [`BBL_MASK_W-1:0] flit_mask;
  logic [`BBL_FLIT_POISON_MSB:`BBL_FLIT_DATA_LSB] flit_payload;

  assign flit_type = m_fwd_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB];
  assign flit_src = m_fwd_flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB];
  assign flit_dst = m_fwd_flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB];
  assign flit_mask = m_fwd_flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB];
  assign flit_payload = m_fwd_flit[`BBL_FLIT_POISON_MSB:`BBL_FLIT_DATA_LSB];

  // Slots are reserved upstream, so the queue always has room
  job_has_slot :
  assert property (@(posedge clk) disable iff (rst) fwd_job_valid |-> queue_ready);

  job_kind_known :
  assert property (@(posedge clk) disable iff (rst) fwd_job_valid |-> fwd_job_kind <= 2'd2);

  // Every flit is a forward from this home to one agent
  flit_is_forward :
  assert property (@(posedge clk) disable iff (rst)
      m_fwd_valid |-> flit_type >= `BBL_FWD_REQ_V && flit_type <= `BBL_FWD_WTFWD);

  flit_from_home :
  assert property (@(posedge clk) disable iff (rst)
      m_fwd_valid |-> flit_src == ((1 << `BBL_NODE_SLICE_BIT) | slice_id));

  flit_to_agent :
  assert property (@(posedge clk) disable iff (rst) m_fwd_valid |-> !flit_dst[`BBL_NODE_SLICE_BIT]);

  flit_has_words :
  assert property (@(posedge clk) disable iff (rst) m_fwd_valid |-> flit_mask != 0);

  // Only FwdWTfwd carries a payload
  payload_only_wtfwd :
  assert property (@(posedge clk) disable iff (rst)
      m_fwd_valid && flit_type != `BBL_FWD_WTFWD |-> flit_payload == 0);

  // A FwdWTfwd leaves with the data of its own job
  wtfwd_data_loaded :
  assert property (@(posedge clk) disable iff (rst)
      m_fwd_valid && flit_type == `BBL_FWD_WTFWD |-> pay_loaded);

  // The payload RAM exists only with owner prediction, and without it no
  // FwdWTfwd leaves
  if (PRED_EN != 0) begin : pred_gen
    payload_follows_queue :
    assert property (@(posedge clk) disable iff (rst)
        pay_wr_ptr == queue_wr_ptr && pay_rd_ptr == queue_rd_ptr);
  end else begin : pred_none_gen
    no_wtfwd :
    assert property (@(posedge clk) disable iff (rst) m_fwd_valid |-> flit_type != `BBL_FWD_WTFWD);
  end

  // A job finishes only at the head, and progress never goes back
  done_at_head :
  assert property (@(posedge clk) disable iff (rst) job_done |-> job_valid);

  served_grows :
  assert property (@(posedge clk) disable iff (rst)
      !job_done |-> (served_next & served_reg) == served_reg);

  // Its slot is freed in the next cycle, exactly once
  free_after_done :
  assert property (@(posedge clk) disable iff (rst) job_done |=> fwd_slot_free);

  free_only_after_done :
  assert property (@(posedge clk) disable iff (rst) fwd_slot_free |-> $past(job_done));

endmodule

bind bbl_fwd_engine bbl_fwd_engine_sva #(
    .PTR_W  (PTR_W),
    .PRED_EN(PRED_EN)
) fwd_engine_sva (
    .clk          (clk),
    .rst_in       (rst),
    .slice_id     (slice_id),
    .fwd_job_valid(fwd_job_valid),
    .fwd_job_kind (fwd_job_kind),
    .queue_ready  (queue_ready),
    .job_valid    (job_valid),
    .job_done     (job_done),
    .fwd_slot_free(fwd_slot_free),
    .m_fwd_valid  (m_fwd_valid),
    .m_fwd_flit   (m_fwd_flit),
    .served_reg   (served_reg),
    .served_next  (served_next),
    .pay_loaded   (data_loaded),
    .pay_wr_ptr   (pay_wr_ptr),
    .pay_rd_ptr   (pay_rd_ptr),
    .queue_wr_ptr (job_queue.wr_ptr_reg),
    .queue_rd_ptr (job_queue.rd_ptr_reg)
);
