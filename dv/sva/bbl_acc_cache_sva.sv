// Accelerator cache top-level checker

`include "bbl_defs.vh"

module bbl_acc_cache_sva #(
    parameter int PRED_EN = 1
) (
    input logic                        clk,
    input logic                        rst_in,
    input logic [    `BBL_AGENT_W-1:0] agent_id,
    input logic                        m_req_valid,
    input logic [ `BBL_REQ_FLIT_W-1:0] m_req_flit,
    input logic                        m_rsp_valid,
    input logic                        m_fwd_valid,
    input logic                        m_fwd_tx_ready,
    input logic [`BBL_HALF_FLIT_W-1:0] m_fwd_flit,
    input logic                        s_dp_ready,
    input logic                        s_apb_pready,
    input logic                        s_fwd_rx_ready,
    input logic                        s_rsp_rx_ready,
    input logic                        quiesce_req,
    input logic                        quiesce_ack,
    input logic                        idle,
    input logic                        p1_data_wr_en,
    input logic                        p2_data_wr_en,
    input logic                        req_push,
    input logic                        req_fifo_ready,
    input logic [                 3:0] req_count,
    input logic                        p2_wb,
    input logic                        p1_valid,
    input logic [                 2:0] p1_kind,
    input logic                        p1_writeback,
    input logic                        p1_req_space,
    input logic                        wb_free_any,
    input logic [                 3:0] wb_valid,
    input logic                        queue_pop,
    input logic [      `BBL_MSG_W-1:0] queue_pop_type,
    input logic [                 1:0] queue_pop_slot,
    input logic                        p2_job,
    input logic [                 2:0] job_count,
    input logic [                 3:0] reserved_count,
    input logic [                 2:0] wb_free_count,
    input logic                        flush_busy,
    input logic                        clean_take,
    input logic                        dpq_empty,
    input logic                        mshr_empty,
    input logic                        wcb_empty,
    input logic                        fwdq_push,
    input logic [                 1:0] fwdq_count,
    input logic                        fwd_rx_ready,
    input logic                        fwd_stop_reg,
    input logic [                 2:0] p1_idx,
    input logic [                 2:0] mshr_entry_idx
);

  // Hold the checks off until the first reset
  logic rst;
  logic reset_seen;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen(reset_seen)
  );

  logic [ `BBL_NODE_W-1:0] fwd_src;
  logic [ `BBL_NODE_W-1:0] fwd_dst;
  logic [`BBL_AGENT_W-1:0] fwd_req;
  logic [  `BBL_TXN_W-1:0] fwd_txn;

  assign fwd_src = m_fwd_flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB];
  assign fwd_dst = m_fwd_flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB];
  assign fwd_req = m_fwd_flit[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB];
  assign fwd_txn = m_fwd_flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB];

  // Nothing is accepted in reset, and no flit leaves after its first cycle
  quiet_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst_in |-> !s_dp_ready && !s_apb_pready);

  quiet_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst_in |=> !m_req_valid && !m_rsp_valid && !m_fwd_valid);

  // The link receivers drive their levels from flops, which fall a cycle later
  levels_low_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst_in |=> !s_fwd_rx_ready && !s_rsp_rx_ready);

  // A predicted forward goes from this agent to another agent, under an MSHR tag
  predicted_header :
  assert property (@(posedge clk) disable iff (rst) m_fwd_valid |->
                   fwd_src == {1'b0, agent_id} && fwd_req == agent_id &&
                   !fwd_dst[`BBL_NODE_SLICE_BIT] && fwd_dst != {1'b0, agent_id} && fwd_txn < 8);

  predicted_fits :
  assert property (@(posedge clk) disable iff (rst) fwdq_push |-> fwdq_count < 2'd2);

  // Without prediction the forward link stays down and no ReqWTfwd leaves
  generate
    if (PRED_EN == 0) begin : no_predict_gen
      forward_link_idle :
      assert property (@(posedge clk) !m_fwd_valid && !m_fwd_tx_ready);

      no_forwarded_write :
      assert property (@(posedge clk) disable iff (rst) m_req_valid |->
                       m_req_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] != `BBL_REQ_WTFWD);
    end
  endgenerate

  // A flush holds the datapath, and its walk starts with nothing that could
  // bring back ownership
  flush_holds_datapath :
  assert property (@(posedge clk) disable iff (rst) flush_busy |-> !s_dp_ready);

  flush_walk_alone :
  assert property (@(posedge clk) disable iff (rst) clean_take |->
                   dpq_empty && mshr_empty && wcb_empty);

  // The data array has one write port shared by P1 and P2
  one_data_write :
  assert property (@(posedge clk) disable iff (rst) !(p1_data_wr_en && p2_data_wr_en));

  // Reserved queue space is always there
  request_fits :
  assert property (@(posedge clk) disable iff (rst) req_push |-> req_fifo_ready);

  // Only a ReqWB, which holds a write-back slot, goes beyond the fourth place
  request_within_four :
  assert property (@(posedge clk) disable iff (rst) req_push && !p2_wb |-> req_count < 4'd4);

  queued_writeback_holds_slot :
  assert property (@(posedge clk) disable iff (rst) queue_pop && queue_pop_type == `BBL_REQ_WB |->
                   wb_valid[queue_pop_slot]);

  // The deeper bound is for an install or a flush walk in P1, and either one
  // finds a place for its ReqWB whenever a write-back slot is free
  writeback_bound_in_p1 :
  assert property (@(posedge clk) disable iff (rst) p1_valid |->
                   p1_writeback == (p1_kind == 3'd1 || p1_kind == 3'd6));

  writeback_finds_place :
  assert property (@(posedge clk) disable iff (rst) p1_valid && p1_writeback && wb_free_any
                   |-> p1_req_space);

  response_fits :
  assert property (@(posedge clk) disable iff (rst) p2_job |-> job_count < 3'd4);

  // A write-back slot exists for every ownership request that holds one
  reservations_covered :
  assert property (@(posedge clk) disable iff (rst) {1'b0, wb_free_count} >= reserved_count);

  // Quiesce
  quiesced_closed :
  assert property (@(posedge clk) disable iff (rst) quiesce_ack |-> !s_fwd_rx_ready && idle);

  // A forward can land up to a cycle after rx_ready falls, so the ack waits
  // three cycles, until such a forward shows in idle
  logic [2:0] rx_ready_history_reg;

  always_ff @(posedge clk) begin
    rx_ready_history_reg <= {rx_ready_history_reg[1:0], s_fwd_rx_ready};
  end

  quiesce_after_landing :
  assert property (@(posedge clk) disable iff (rst) quiesce_ack |-> rx_ready_history_reg == 3'b000);

  quiesce_stops_datapath :
  assert property (@(posedge clk) disable iff (rst) quiesce_req |-> !s_dp_ready);

  // The registered rx_ready is the link's own, closed by the quiesce stop
  rx_ready_follows_link :
  assert property (@(posedge clk) disable iff (!reset_seen)
      s_fwd_rx_ready == (fwd_rx_ready && !fwd_stop_reg));

  // The MSHR's copy of the P1 entry follows the pipeline
  mshr_entry_in_p1 :
  assert property (@(posedge clk) disable iff (rst) mshr_entry_idx == p1_idx);

endmodule

bind bbl_acc_cache bbl_acc_cache_sva #(
    .PRED_EN(PRED_EN)
) cache_sva (
    .clk           (clk),
    .rst_in        (rst),
    .agent_id      (agent_id),
    .m_req_valid   (m_req_valid),
    .m_req_flit    (m_req_flit),
    .m_rsp_valid   (m_rsp_valid),
    .m_fwd_valid   (m_fwd_valid),
    .m_fwd_tx_ready(m_fwd_tx_ready),
    .m_fwd_flit    (m_fwd_flit),
    .s_dp_ready    (s_dp_ready),
    .s_apb_pready  (s_apb_pready),
    .s_fwd_rx_ready(s_fwd_rx_ready),
    .s_rsp_rx_ready(s_rsp_rx_ready),
    .quiesce_req   (quiesce_req),
    .quiesce_ack   (quiesce_ack),
    .idle          (idle),
    .p1_data_wr_en (p1_data_wr_en),
    .p2_data_wr_en (p2_data_wr_en),
    .req_push      (req_push),
    .req_fifo_ready(req_fifo_ready),
    .req_count     (req_count),
    .p2_wb         (p2_wb),
    .p1_valid      (p1_valid),
    .p1_kind       (p1_kind),
    .p1_writeback  (p1_writeback_reg),
    .p1_req_space  (p1_req_space),
    .wb_free_any   (wb_free_any),
    .wb_valid      (wb.valid_reg),
    .queue_pop     (reqq.head_pop),
    .queue_pop_type(reqq.head_hdr[reqq.HDR_W-1-:`BBL_MSG_W]),
    .queue_pop_slot(reqq.head_buffer[1:0]),
    .p2_job        (p2_job),
    .job_count     (job_count),
    .reserved_count(reserved_count),
    .wb_free_count (wb_free_count),
    .flush_busy    (flush_busy),
    .clean_take    (clean_take),
    .dpq_empty     (dpq_empty),
    .mshr_empty    (mshr_empty),
    .wcb_empty     (wcb_empty),
    .fwdq_push     (fwdq_push),
    .fwdq_count    (fwdq_count),
    .fwd_rx_ready  (fwd_rx_ready),
    .fwd_stop_reg  (fwd_stop_reg),
    .p1_idx        (p1_idx),
    .mshr_entry_idx(mshr.entry_idx_reg)
);
