// Accelerator cache top-level checker

module bbl_acc_cache_sva (
    input logic       clk,
    input logic       rst,
    input logic       m_req_valid,
    input logic       m_rsp_valid,
    input logic       m_fwd_valid,
    input logic       s_dp_ready,
    input logic       s_apb_pready,
    input logic       s_fwd_rx_ready,
    input logic       s_rsp_rx_ready,
    input logic       quiesce_req,
    input logic       quiesce_ack,
    input logic       idle,
    input logic       p1_data_wr_en,
    input logic       p2_data_wr_en,
    input logic       req_push,
    input logic       req_fifo_ready,
    input logic       p2_job,
    input logic [2:0] job_count,
    input logic [3:0] reserved_count,
    input logic [2:0] wb_free_count
);

  // Nothing starts or is accepted in reset
  quiet_in_reset :
  assert property (@(posedge clk) rst |-> !m_req_valid && !m_rsp_valid && !s_dp_ready &&
                   !s_apb_pready && !s_fwd_rx_ready && !s_rsp_rx_ready);

  // Owner prediction is not built
  no_prediction :
  assert property (@(posedge clk) disable iff (rst) !m_fwd_valid);

  // The data array has one write port shared by P1 and P2
  one_data_write :
  assert property (@(posedge clk) disable iff (rst) !(p1_data_wr_en && p2_data_wr_en));

  // Reserved queue space is always there
  request_fits :
  assert property (@(posedge clk) disable iff (rst) req_push |-> req_fifo_ready);

  response_fits :
  assert property (@(posedge clk) disable iff (rst) p2_job |-> job_count < 3'd4);

  // A write-back slot exists for every ownership request that holds one
  reservations_covered :
  assert property (@(posedge clk) disable iff (rst) {1'b0, wb_free_count} >= reserved_count);

  // Quiesce
  quiesced_closed :
  assert property (@(posedge clk) disable iff (rst) quiesce_ack |-> !s_fwd_rx_ready && idle);

  quiesce_stops_datapath :
  assert property (@(posedge clk) disable iff (rst) quiesce_req |-> !s_dp_ready);

endmodule

bind bbl_acc_cache bbl_acc_cache_sva cache_sva (
    .clk           (clk),
    .rst           (rst),
    .m_req_valid   (m_req_valid),
    .m_rsp_valid   (m_rsp_valid),
    .m_fwd_valid   (m_fwd_valid),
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
    .p2_job        (p2_job),
    .job_count     (job_count),
    .reserved_count(reserved_count),
    .wb_free_count (wb_free_count)
);
