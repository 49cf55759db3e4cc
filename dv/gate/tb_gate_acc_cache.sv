// Accelerator cache netlist from X

`timescale 1ns / 1ps

`include "bbl_defs.vh"

module tb_gate_acc_cache;

`include "gate_reset.vh"

  wire                        m_req_valid;
  wire [`BBL_REQ_FLIT_W-1:0]  m_req_flit;
  wire                        m_req_tx_ready;
  wire                        s_fwd_credit;
  wire                        s_fwd_rx_ready;
  wire                        s_rsp_credit;
  wire                        s_rsp_rx_ready;
  wire                        m_rsp_valid;
  wire [`BBL_HALF_FLIT_W-1:0] m_rsp_flit;
  wire                        m_rsp_tx_ready;
  wire                        m_fwd_valid;
  wire [`BBL_HALF_FLIT_W-1:0] m_fwd_flit;
  wire                        m_fwd_tx_ready;
  wire                        quiesce_ack;
  wire [                31:0] s_apb_prdata;
  wire                        s_apb_pready;
  wire                        s_apb_pslverr;
  wire                        s_dp_ready;
  wire                        m_dp_valid;
  wire [     `BBL_WORD_W-1:0] m_dp_rdata;
  wire                        m_dp_error;

  // Idle accelerator: links come up after reset, nothing is sent
  bbl_acc_cache dut (
      .clk           (clk),
      .rst           (rst),
      .agent_id      (4'd12),
      .m_req_valid   (m_req_valid),
      .m_req_flit    (m_req_flit),
      .m_req_tx_ready(m_req_tx_ready),
      .m_req_credit  (1'b0),
      .m_req_rx_ready(link_up),
      .s_fwd_valid   (1'b0),
      .s_fwd_flit    ({`BBL_HALF_FLIT_W{1'b0}}),
      .s_fwd_tx_ready(link_up),
      .s_fwd_credit  (s_fwd_credit),
      .s_fwd_rx_ready(s_fwd_rx_ready),
      .s_rsp_valid   (1'b0),
      .s_rsp_flit    ({`BBL_HALF_FLIT_W{1'b0}}),
      .s_rsp_tx_ready(link_up),
      .s_rsp_credit  (s_rsp_credit),
      .s_rsp_rx_ready(s_rsp_rx_ready),
      .m_rsp_valid   (m_rsp_valid),
      .m_rsp_flit    (m_rsp_flit),
      .m_rsp_tx_ready(m_rsp_tx_ready),
      .m_rsp_credit  (1'b0),
      .m_rsp_rx_ready(link_up),
      .m_fwd_valid   (m_fwd_valid),
      .m_fwd_flit    (m_fwd_flit),
      .m_fwd_tx_ready(m_fwd_tx_ready),
      .m_fwd_credit  (1'b0),
      .m_fwd_rx_ready(link_up),
      .quiesce_req   (1'b0),
      .quiesce_ack   (quiesce_ack),
      .s_apb_psel    (1'b0),
      .s_apb_penable (1'b0),
      .s_apb_pwrite  (1'b0),
      .s_apb_paddr   (4'd0),
      .s_apb_pwdata  (32'd0),
      .s_apb_pstrb   (4'd0),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pready  (s_apb_pready),
      .s_apb_pslverr (s_apb_pslverr),
      .s_dp_valid    (1'b0),
      .s_dp_ready    (s_dp_ready),
      .s_dp_op       (3'd0),
      .s_dp_addr     ({`BBL_ADDR_W{1'b0}}),
      .s_dp_wdata    ({`BBL_WORD_W{1'b0}}),
      .s_dp_amo      ({`BBL_AMO_W{1'b0}}),
      .s_dp_aq       (1'b0),
      .s_dp_rl       (1'b0),
      .s_dp_pred     (2'd0),
      .s_dp_succ     (2'd0),
      .m_dp_valid    (m_dp_valid),
      .m_dp_rdata    (m_dp_rdata),
      .m_dp_error    (m_dp_error)
  );

  // Check the control outputs
  always @(negedge clk) begin
    `CHECK_KNOWN(m_req_valid)
    `CHECK_KNOWN(m_req_tx_ready)
    `CHECK_KNOWN(s_fwd_credit)
    `CHECK_KNOWN(s_fwd_rx_ready)
    `CHECK_KNOWN(s_rsp_credit)
    `CHECK_KNOWN(s_rsp_rx_ready)
    `CHECK_KNOWN(m_rsp_valid)
    `CHECK_KNOWN(m_rsp_tx_ready)
    `CHECK_KNOWN(m_fwd_valid)
    `CHECK_KNOWN(m_fwd_tx_ready)
    `CHECK_KNOWN(quiesce_ack)
    `CHECK_KNOWN(s_apb_pready)
    `CHECK_KNOWN(s_apb_pslverr)
    `CHECK_KNOWN(s_dp_ready)
    `CHECK_KNOWN(m_dp_valid)
    `CHECK_KNOWN(m_dp_error)
  end

endmodule
