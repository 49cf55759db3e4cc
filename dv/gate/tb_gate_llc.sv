// LLC netlist from X

`timescale 1ns / 1ps

`include "bbl_defs.vh"

module tb_gate_llc;

`include "gate_reset.vh"

  localparam SLICES = `BBL_SLICES;
  localparam HALF_W = `BBL_HALF_FLIT_W;
  localparam ID_W = `BBL_AXI_ID_W;
  localparam DATA_W = `BBL_AXI_DATA_W;
  localparam USER_W = `BBL_AXI_USER_W;

  wire [ SLICES*`BBL_CLASSES-1:0] s_req_credit;
  wire [              SLICES-1:0] s_req_rx_ready;
  wire [              SLICES-1:0] m_fwd_valid;
  wire [       SLICES*HALF_W-1:0] m_fwd_flit;
  wire [              SLICES-1:0] m_fwd_tx_ready;
  wire [              SLICES-1:0] s_rsp_credit;
  wire [              SLICES-1:0] s_rsp_rx_ready;
  wire [            2*SLICES-1:0] m_rsp_valid;
  wire [     2*SLICES*HALF_W-1:0] m_rsp_flit;
  wire [            2*SLICES-1:0] m_rsp_tx_ready;
  wire [         SLICES*ID_W-1:0] m_axi_awid;
  wire [ SLICES*`BBL_ADDR_W-1:0]  m_axi_awaddr;
  wire [            SLICES*8-1:0] m_axi_awlen;
  wire [            SLICES*3-1:0] m_axi_awsize;
  wire [            SLICES*2-1:0] m_axi_awburst;
  wire [              SLICES-1:0] m_axi_awvalid;
  wire [       SLICES*DATA_W-1:0] m_axi_wdata;
  wire [     SLICES*DATA_W/8-1:0] m_axi_wstrb;
  wire [       SLICES*USER_W-1:0] m_axi_wuser;
  wire [              SLICES-1:0] m_axi_wlast;
  wire [              SLICES-1:0] m_axi_wvalid;
  wire [              SLICES-1:0] m_axi_bready;
  wire [         SLICES*ID_W-1:0] m_axi_arid;
  wire [ SLICES*`BBL_ADDR_W-1:0]  m_axi_araddr;
  wire [            SLICES*8-1:0] m_axi_arlen;
  wire [            SLICES*3-1:0] m_axi_arsize;
  wire [            SLICES*2-1:0] m_axi_arburst;
  wire [              SLICES-1:0] m_axi_arvalid;
  wire [              SLICES-1:0] m_axi_rready;
  wire [    `BBL_APB_DATA_W-1:0] s_apb_prdata;
  wire                            s_apb_pready;
  wire                            s_apb_pslverr;
  wire                            irq;

  // Idle network and memory: links come up after reset, nothing is sent
  bbl_llc dut (
      .clk           (clk),
      .rst           (rst),
      .s_req_valid   ({SLICES{1'b0}}),
      .s_req_flit    ({(SLICES * `BBL_REQ_FLIT_W) {1'b0}}),
      .s_req_pool    ({(SLICES * `BBL_CLASS_W) {1'b0}}),
      .s_req_tx_ready({SLICES{link_up}}),
      .s_req_credit  (s_req_credit),
      .s_req_rx_ready(s_req_rx_ready),
      .m_fwd_valid   (m_fwd_valid),
      .m_fwd_flit    (m_fwd_flit),
      .m_fwd_tx_ready(m_fwd_tx_ready),
      .m_fwd_credit  ({SLICES{1'b0}}),
      .m_fwd_rx_ready({SLICES{link_up}}),
      .s_rsp_valid   ({SLICES{1'b0}}),
      .s_rsp_flit    ({(SLICES * HALF_W) {1'b0}}),
      .s_rsp_tx_ready({SLICES{link_up}}),
      .s_rsp_credit  (s_rsp_credit),
      .s_rsp_rx_ready(s_rsp_rx_ready),
      .m_rsp_valid   (m_rsp_valid),
      .m_rsp_flit    (m_rsp_flit),
      .m_rsp_tx_ready(m_rsp_tx_ready),
      .m_rsp_credit  ({(2 * SLICES) {1'b0}}),
      .m_rsp_rx_ready({(2 * SLICES) {link_up}}),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready ({SLICES{link_up}}),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wuser   (m_axi_wuser),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  ({SLICES{link_up}}),
      .m_axi_bid     ({(SLICES * ID_W) {1'b0}}),
      .m_axi_bresp   ({(SLICES * 2) {1'b0}}),
      .m_axi_bvalid  ({SLICES{1'b0}}),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready ({SLICES{link_up}}),
      .m_axi_rid     ({(SLICES * ID_W) {1'b0}}),
      .m_axi_rdata   ({(SLICES * DATA_W) {1'b0}}),
      .m_axi_rresp   ({(SLICES * 2) {1'b0}}),
      .m_axi_ruser   ({(SLICES * USER_W) {1'b0}}),
      .m_axi_rlast   ({SLICES{1'b0}}),
      .m_axi_rvalid  ({SLICES{1'b0}}),
      .m_axi_rready  (m_axi_rready),
      .s_apb_psel    (1'b0),
      .s_apb_penable (1'b0),
      .s_apb_pwrite  (1'b0),
      .s_apb_paddr   ({`BBL_APB_ADDR_W{1'b0}}),
      .s_apb_pwdata  ({`BBL_APB_DATA_W{1'b0}}),
      .s_apb_pstrb   ({(`BBL_APB_DATA_W / 8) {1'b0}}),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pready  (s_apb_pready),
      .s_apb_pslverr (s_apb_pslverr),
      .irq           (irq)
  );

  // Check the control outputs
  always @(negedge clk) begin
    `CHECK_KNOWN(s_req_credit)
    `CHECK_KNOWN(s_req_rx_ready)
    `CHECK_KNOWN(m_fwd_valid)
    `CHECK_KNOWN(m_fwd_tx_ready)
    `CHECK_KNOWN(s_rsp_credit)
    `CHECK_KNOWN(s_rsp_rx_ready)
    `CHECK_KNOWN(m_rsp_valid)
    `CHECK_KNOWN(m_rsp_tx_ready)
    `CHECK_KNOWN(m_axi_awvalid)
    `CHECK_KNOWN(m_axi_wvalid)
    `CHECK_KNOWN(m_axi_bready)
    `CHECK_KNOWN(m_axi_arvalid)
    `CHECK_KNOWN(m_axi_rready)
    `CHECK_KNOWN(s_apb_pready)
    `CHECK_KNOWN(s_apb_pslverr)
    `CHECK_KNOWN(irq)
  end

endmodule
