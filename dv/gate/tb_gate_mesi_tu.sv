// Translation unit netlist from X

`timescale 1ns / 1ps

`include "bbl_defs.vh"

module tb_gate_mesi_tu;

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
  wire                        s_l2req_ready;
  wire                        m_l2rsp_valid;
  wire [                 1:0] m_l2rsp_type;
  wire [`BBL_LINE_ADDR_W-1:0] m_l2rsp_addr;
  wire [     `BBL_LINE_W-1:0] m_l2rsp_data;
  wire [     `BBL_MASK_W-1:0] m_l2rsp_poison;
  wire                        m_l2rsp_inv;
  wire                        m_l2fwd_valid;
  wire [                 1:0] m_l2fwd_type;
  wire [`BBL_LINE_ADDR_W-1:0] m_l2fwd_addr;
  wire                        s_l2ans_ready;
  wire                        quiesce_ack;

  // Idle agent: links come up after reset, nothing is sent
  bbl_mesi_tu dut (
      .clk             (clk),
      .rst             (rst),
      .agent_id        (4'd1),
      .m_req_valid     (m_req_valid),
      .m_req_flit      (m_req_flit),
      .m_req_tx_ready  (m_req_tx_ready),
      .m_req_credit    (1'b0),
      .m_req_rx_ready  (link_up),
      .s_fwd_valid     (1'b0),
      .s_fwd_flit      ({`BBL_HALF_FLIT_W{1'b0}}),
      .s_fwd_tx_ready  (link_up),
      .s_fwd_credit    (s_fwd_credit),
      .s_fwd_rx_ready  (s_fwd_rx_ready),
      .s_rsp_valid     (1'b0),
      .s_rsp_flit      ({`BBL_HALF_FLIT_W{1'b0}}),
      .s_rsp_tx_ready  (link_up),
      .s_rsp_credit    (s_rsp_credit),
      .s_rsp_rx_ready  (s_rsp_rx_ready),
      .m_rsp_valid     (m_rsp_valid),
      .m_rsp_flit      (m_rsp_flit),
      .m_rsp_tx_ready  (m_rsp_tx_ready),
      .m_rsp_credit    (1'b0),
      .m_rsp_rx_ready  (link_up),
      .s_l2req_valid   (1'b0),
      .s_l2req_ready   (s_l2req_ready),
      .s_l2req_type    (2'd0),
      .s_l2req_addr    ({`BBL_LINE_ADDR_W{1'b0}}),
      .s_l2req_data    ({`BBL_LINE_W{1'b0}}),
      .s_l2req_poison  ({`BBL_MASK_W{1'b0}}),
      .m_l2rsp_valid   (m_l2rsp_valid),
      .m_l2rsp_ready   (link_up),
      .m_l2rsp_type    (m_l2rsp_type),
      .m_l2rsp_addr    (m_l2rsp_addr),
      .m_l2rsp_data    (m_l2rsp_data),
      .m_l2rsp_poison  (m_l2rsp_poison),
      .m_l2rsp_inv     (m_l2rsp_inv),
      .m_l2fwd_valid   (m_l2fwd_valid),
      .m_l2fwd_ready   (link_up),
      .m_l2fwd_type    (m_l2fwd_type),
      .m_l2fwd_addr    (m_l2fwd_addr),
      .s_l2ans_valid   (1'b0),
      .s_l2ans_ready   (s_l2ans_ready),
      .s_l2ans_data    ({`BBL_LINE_W{1'b0}}),
      .s_l2ans_poison  ({`BBL_MASK_W{1'b0}}),
      .s_l2ans_has_data(1'b0),
      .s_l2ans_dirty   (1'b0),
      .quiesce_req     (1'b0),
      .quiesce_ack     (quiesce_ack)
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
    `CHECK_KNOWN(s_l2req_ready)
    `CHECK_KNOWN(m_l2rsp_valid)
    `CHECK_KNOWN(m_l2fwd_valid)
    `CHECK_KNOWN(s_l2ans_ready)
    `CHECK_KNOWN(quiesce_ack)
  end

endmodule
