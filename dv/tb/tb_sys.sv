// Babbler-LLC system testbench

`include "bbl_defs.vh"

`ifndef TB_SETS
`define TB_SETS 64
`endif

module tb_sys #(
    parameter int AMO_EN  = 1,
    parameter int ACC_EN  = 1,
    parameter int PRED_EN = 1
);

  import bbl_tb_pkg::*;

  localparam int REQ_W = `BBL_REQ_FLIT_W;
  localparam int HALF_W = `BBL_HALF_FLIT_W;
  localparam int SETS = `TB_SETS;
  localparam int SET_BITS = $clog2(SETS);

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // Cycle count moves between edges so every process sees one value per edge
  always @(negedge clk) cycle++;

  // Resets
  logic noc_rst;
  logic llc_rst;
  logic [3:0] tu_rst;
  logic [3:0] acc_rst;
  logic [7:0] cu_rst;

  // Resets as the blocks sampled them at the last edge. A synchronous reset takes hold at the
  // first edge that samples it, so the reset checks start one edge after the reset rises.
  logic llc_rst_seen = 1'b0;
  logic [3:0] tu_rst_seen = '0;
  logic [3:0] acc_rst_seen = '0;
  always @(posedge clk) begin
    llc_rst_seen <= llc_rst;
    tu_rst_seen  <= tu_rst;
    acc_rst_seen <= acc_rst;
  end

  // Agent side of the NoC
  logic [AGENTS-1:0] agent_req_valid;
  logic [AGENTS*REQ_W-1:0] agent_req_flit;
  logic [AGENTS-1:0] agent_req_tx_ready;
  logic [AGENTS-1:0] agent_req_credit;
  logic [AGENTS-1:0] agent_req_rx_ready;
  logic [AGENTS-1:0] agent_fwd_valid;
  logic [AGENTS*HALF_W-1:0] agent_fwd_flit;
  logic [AGENTS-1:0] agent_fwd_tx_ready;
  logic [AGENTS-1:0] agent_fwd_credit;
  logic [AGENTS-1:0] agent_fwd_rx_ready;
  logic [AGENTS-1:0] agent_fwdi_valid;
  logic [AGENTS*HALF_W-1:0] agent_fwdi_flit;
  logic [AGENTS-1:0] agent_fwdi_tx_ready;
  logic [AGENTS-1:0] agent_fwdi_credit;
  logic [AGENTS-1:0] agent_fwdi_rx_ready;
  logic [AGENTS-1:0] agent_rsp_valid;
  logic [AGENTS*HALF_W-1:0] agent_rsp_flit;
  logic [AGENTS-1:0] agent_rsp_tx_ready;
  logic [AGENTS-1:0] agent_rsp_credit;
  logic [AGENTS-1:0] agent_rsp_rx_ready;
  logic [AGENTS-1:0] agent_rspi_valid;
  logic [AGENTS*HALF_W-1:0] agent_rspi_flit;
  logic [AGENTS-1:0] agent_rspi_tx_ready;
  logic [AGENTS-1:0] agent_rspi_credit;
  logic [AGENTS-1:0] agent_rspi_rx_ready;

  // Slice side of the NoC
  logic [SLICES-1:0] slice_req_valid;
  logic [SLICES*REQ_W-1:0] slice_req_flit;
  logic [SLICES*2-1:0] slice_req_pool;
  logic [SLICES-1:0] slice_req_tx_ready;
  logic [SLICES*3-1:0] slice_req_credit;
  logic [SLICES-1:0] slice_req_rx_ready;
  logic [SLICES-1:0] slice_fwd_valid;
  logic [SLICES*HALF_W-1:0] slice_fwd_flit;
  logic [SLICES-1:0] slice_fwd_tx_ready;
  logic [SLICES-1:0] slice_fwd_credit;
  logic [SLICES-1:0] slice_fwd_rx_ready;
  logic [SLICES-1:0] slice_rsp_valid;
  logic [SLICES*HALF_W-1:0] slice_rsp_flit;
  logic [SLICES-1:0] slice_rsp_tx_ready;
  logic [SLICES-1:0] slice_rsp_credit;
  logic [SLICES-1:0] slice_rsp_rx_ready;
  logic [2*SLICES-1:0] slice_rspi_valid;
  logic [2*SLICES*HALF_W-1:0] slice_rspi_flit;
  logic [2*SLICES-1:0] slice_rspi_tx_ready;
  logic [2*SLICES-1:0] slice_rspi_credit;
  logic [2*SLICES-1:0] slice_rspi_rx_ready;

  // AXI, one port per slice
  logic [SLICES*4-1:0] axi_awid;
  logic [SLICES*40-1:0] axi_awaddr;
  logic [SLICES*8-1:0] axi_awlen;
  logic [SLICES*3-1:0] axi_awsize;
  logic [SLICES*2-1:0] axi_awburst;
  logic [SLICES-1:0] axi_awvalid;
  logic [SLICES-1:0] axi_awready;
  logic [SLICES*256-1:0] axi_wdata;
  logic [SLICES*32-1:0] axi_wstrb;
  logic [SLICES*8-1:0] axi_wuser;
  logic [SLICES-1:0] axi_wlast;
  logic [SLICES-1:0] axi_wvalid;
  logic [SLICES-1:0] axi_wready;
  logic [SLICES*4-1:0] axi_bid;
  logic [SLICES*2-1:0] axi_bresp;
  logic [SLICES-1:0] axi_bvalid;
  logic [SLICES-1:0] axi_bready;
  logic [SLICES*4-1:0] axi_arid;
  logic [SLICES*40-1:0] axi_araddr;
  logic [SLICES*8-1:0] axi_arlen;
  logic [SLICES*3-1:0] axi_arsize;
  logic [SLICES*2-1:0] axi_arburst;
  logic [SLICES-1:0] axi_arvalid;
  logic [SLICES-1:0] axi_arready;
  logic [SLICES*4-1:0] axi_rid;
  logic [SLICES*256-1:0] axi_rdata;
  logic [SLICES*2-1:0] axi_rresp;
  logic [SLICES*8-1:0] axi_ruser;
  logic [SLICES-1:0] axi_rlast;
  logic [SLICES-1:0] axi_rvalid;
  logic [SLICES-1:0] axi_rready;

  // APB of the LLC
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic llc_irq;

  bbl_noc_model u_noc (
      .clk                 (clk),
      .rst                 (noc_rst),
      .s_req_agent_valid   (agent_req_valid),
      .s_req_agent_flit    (agent_req_flit),
      .s_req_agent_tx_ready(agent_req_tx_ready),
      .s_req_agent_credit  (agent_req_credit),
      .s_req_agent_rx_ready(agent_req_rx_ready),
      .m_req_slice_valid   (slice_req_valid),
      .m_req_slice_flit    (slice_req_flit),
      .m_req_slice_pool    (slice_req_pool),
      .m_req_slice_tx_ready(slice_req_tx_ready),
      .m_req_slice_credit  (slice_req_credit),
      .m_req_slice_rx_ready(slice_req_rx_ready),
      .s_fwd_slice_valid   (slice_fwd_valid),
      .s_fwd_slice_flit    (slice_fwd_flit),
      .s_fwd_slice_tx_ready(slice_fwd_tx_ready),
      .s_fwd_slice_credit  (slice_fwd_credit),
      .s_fwd_slice_rx_ready(slice_fwd_rx_ready),
      .s_fwd_agent_valid   (agent_fwdi_valid),
      .s_fwd_agent_flit    (agent_fwdi_flit),
      .s_fwd_agent_tx_ready(agent_fwdi_tx_ready),
      .s_fwd_agent_credit  (agent_fwdi_credit),
      .s_fwd_agent_rx_ready(agent_fwdi_rx_ready),
      .m_fwd_agent_valid   (agent_fwd_valid),
      .m_fwd_agent_flit    (agent_fwd_flit),
      .m_fwd_agent_tx_ready(agent_fwd_tx_ready),
      .m_fwd_agent_credit  (agent_fwd_credit),
      .m_fwd_agent_rx_ready(agent_fwd_rx_ready),
      .s_rsp_slice_valid   (slice_rspi_valid),
      .s_rsp_slice_flit    (slice_rspi_flit),
      .s_rsp_slice_tx_ready(slice_rspi_tx_ready),
      .s_rsp_slice_credit  (slice_rspi_credit),
      .s_rsp_slice_rx_ready(slice_rspi_rx_ready),
      .s_rsp_agent_valid   (agent_rspi_valid),
      .s_rsp_agent_flit    (agent_rspi_flit),
      .s_rsp_agent_tx_ready(agent_rspi_tx_ready),
      .s_rsp_agent_credit  (agent_rspi_credit),
      .s_rsp_agent_rx_ready(agent_rspi_rx_ready),
      .m_rsp_agent_valid   (agent_rsp_valid),
      .m_rsp_agent_flit    (agent_rsp_flit),
      .m_rsp_agent_tx_ready(agent_rsp_tx_ready),
      .m_rsp_agent_credit  (agent_rsp_credit),
      .m_rsp_agent_rx_ready(agent_rsp_rx_ready),
      .m_rsp_slice_valid   (slice_rsp_valid),
      .m_rsp_slice_flit    (slice_rsp_flit),
      .m_rsp_slice_tx_ready(slice_rsp_tx_ready),
      .m_rsp_slice_credit  (slice_rsp_credit),
      .m_rsp_slice_rx_ready(slice_rsp_rx_ready)
  );

  bbl_llc #(
      .SETS   (SETS),
      .AMO_EN (AMO_EN),
      .ACC_EN (ACC_EN),
      .PRED_EN(PRED_EN)
  ) u_llc (
      .clk           (clk),
      .rst           (llc_rst),
      .s_req_valid   (slice_req_valid),
      .s_req_flit    (slice_req_flit),
      .s_req_pool    (slice_req_pool),
      .s_req_tx_ready(slice_req_tx_ready),
      .s_req_credit  (slice_req_credit),
      .s_req_rx_ready(slice_req_rx_ready),
      .m_fwd_valid   (slice_fwd_valid),
      .m_fwd_flit    (slice_fwd_flit),
      .m_fwd_tx_ready(slice_fwd_tx_ready),
      .m_fwd_credit  (slice_fwd_credit),
      .m_fwd_rx_ready(slice_fwd_rx_ready),
      .s_rsp_valid   (slice_rsp_valid),
      .s_rsp_flit    (slice_rsp_flit),
      .s_rsp_tx_ready(slice_rsp_tx_ready),
      .s_rsp_credit  (slice_rsp_credit),
      .s_rsp_rx_ready(slice_rsp_rx_ready),
      .m_rsp_valid   (slice_rspi_valid),
      .m_rsp_flit    (slice_rspi_flit),
      .m_rsp_tx_ready(slice_rspi_tx_ready),
      .m_rsp_credit  (slice_rspi_credit),
      .m_rsp_rx_ready(slice_rspi_rx_ready),
      .m_axi_awid    (axi_awid),
      .m_axi_awaddr  (axi_awaddr),
      .m_axi_awlen   (axi_awlen),
      .m_axi_awsize  (axi_awsize),
      .m_axi_awburst (axi_awburst),
      .m_axi_awvalid (axi_awvalid),
      .m_axi_awready (axi_awready),
      .m_axi_wdata   (axi_wdata),
      .m_axi_wstrb   (axi_wstrb),
      .m_axi_wuser   (axi_wuser),
      .m_axi_wlast   (axi_wlast),
      .m_axi_wvalid  (axi_wvalid),
      .m_axi_wready  (axi_wready),
      .m_axi_bid     (axi_bid),
      .m_axi_bresp   (axi_bresp),
      .m_axi_bvalid  (axi_bvalid),
      .m_axi_bready  (axi_bready),
      .m_axi_arid    (axi_arid),
      .m_axi_araddr  (axi_araddr),
      .m_axi_arlen   (axi_arlen),
      .m_axi_arsize  (axi_arsize),
      .m_axi_arburst (axi_arburst),
      .m_axi_arvalid (axi_arvalid),
      .m_axi_arready (axi_arready),
      .m_axi_rid     (axi_rid),
      .m_axi_rdata   (axi_rdata),
      .m_axi_rresp   (axi_rresp),
      .m_axi_ruser   (axi_ruser),
      .m_axi_rlast   (axi_rlast),
      .m_axi_rvalid  (axi_rvalid),
      .m_axi_rready  (axi_rready),
      .s_apb_psel    (apb_psel),
      .s_apb_penable (apb_penable),
      .s_apb_pwrite  (apb_pwrite),
      .s_apb_paddr   (apb_paddr),
      .s_apb_pwdata  (apb_pwdata),
      .s_apb_pstrb   (apb_pstrb),
      .s_apb_prdata  (apb_prdata),
      .s_apb_pready  (apb_pready),
      .s_apb_pslverr (apb_pslverr),
      .irq           (llc_irq)
  );

  bbl_apb_master #(
      .ADDR_W(12)
  ) u_llc_apb (
      .clk          (clk),
      .m_apb_psel   (apb_psel),
      .m_apb_penable(apb_penable),
      .m_apb_pwrite (apb_pwrite),
      .m_apb_paddr  (apb_paddr),
      .m_apb_pwdata (apb_pwdata),
      .m_apb_pstrb  (apb_pstrb),
      .m_apb_prdata (apb_prdata),
      .m_apb_pready (apb_pready),
      .m_apb_pslverr(apb_pslverr)
  );

  // Memory behind each slice
  for (genvar s = 0; s < SLICES; s++) begin : g_mem
    bbl_axi_mem #(
        .SLICE(s)
    ) u_mem (
        .clk          (clk),
        .rst          (llc_rst),
        .s_axi_awid   (axi_awid[s*4+:4]),
        .s_axi_awaddr (axi_awaddr[s*40+:40]),
        .s_axi_awlen  (axi_awlen[s*8+:8]),
        .s_axi_awsize (axi_awsize[s*3+:3]),
        .s_axi_awburst(axi_awburst[s*2+:2]),
        .s_axi_awvalid(axi_awvalid[s]),
        .s_axi_awready(axi_awready[s]),
        .s_axi_wdata  (axi_wdata[s*256+:256]),
        .s_axi_wstrb  (axi_wstrb[s*32+:32]),
        .s_axi_wuser  (axi_wuser[s*8+:8]),
        .s_axi_wlast  (axi_wlast[s]),
        .s_axi_wvalid (axi_wvalid[s]),
        .s_axi_wready (axi_wready[s]),
        .s_axi_bid    (axi_bid[s*4+:4]),
        .s_axi_bresp  (axi_bresp[s*2+:2]),
        .s_axi_bvalid (axi_bvalid[s]),
        .s_axi_bready (axi_bready[s]),
        .s_axi_arid   (axi_arid[s*4+:4]),
        .s_axi_araddr (axi_araddr[s*40+:40]),
        .s_axi_arlen  (axi_arlen[s*8+:8]),
        .s_axi_arsize (axi_arsize[s*3+:3]),
        .s_axi_arburst(axi_arburst[s*2+:2]),
        .s_axi_arvalid(axi_arvalid[s]),
        .s_axi_arready(axi_arready[s]),
        .s_axi_rid    (axi_rid[s*4+:4]),
        .s_axi_rdata  (axi_rdata[s*256+:256]),
        .s_axi_rresp  (axi_rresp[s*2+:2]),
        .s_axi_ruser  (axi_ruser[s*8+:8]),
        .s_axi_rlast  (axi_rlast[s]),
        .s_axi_rvalid (axi_rvalid[s]),
        .s_axi_rready (axi_rready[s])
    );
  end

  // CPU clusters: MESI L2 model behind the translation unit
  for (genvar a = 0; a < 4; a++) begin : g_cpu
    logic         l2req_valid;
    logic         l2req_ready;
    logic [  1:0] l2req_type;
    logic [ 33:0] l2req_addr;
    logic [511:0] l2req_data;
    logic [ 15:0] l2req_poison;
    logic         l2rsp_valid;
    logic         l2rsp_ready;
    logic [  1:0] l2rsp_type;
    logic [ 33:0] l2rsp_addr;
    logic [511:0] l2rsp_data;
    logic [ 15:0] l2rsp_poison;
    logic         l2rsp_inv;
    logic         l2fwd_valid;
    logic         l2fwd_ready;
    logic [  1:0] l2fwd_type;
    logic [ 33:0] l2fwd_addr;
    logic         l2ans_valid;
    logic         l2ans_ready;
    logic [511:0] l2ans_data;
    logic [ 15:0] l2ans_poison;
    logic         l2ans_has_data;
    logic         l2ans_dirty;
    logic         quiesce_req;
    logic         quiesce_ack;

    assign agent_fwdi_valid[a] = 1'b0;
    assign agent_fwdi_flit[a*HALF_W+:HALF_W] = '0;
    assign agent_fwdi_tx_ready[a] = 1'b0;

    bbl_mesi_tu u_tu (
        .clk             (clk),
        .rst             (tu_rst[a]),
        .agent_id        (4'(a)),
        .m_req_valid     (agent_req_valid[a]),
        .m_req_flit      (agent_req_flit[a*REQ_W+:REQ_W]),
        .m_req_tx_ready  (agent_req_tx_ready[a]),
        .m_req_credit    (agent_req_credit[a]),
        .m_req_rx_ready  (agent_req_rx_ready[a]),
        .s_fwd_valid     (agent_fwd_valid[a]),
        .s_fwd_flit      (agent_fwd_flit[a*HALF_W+:HALF_W]),
        .s_fwd_tx_ready  (agent_fwd_tx_ready[a]),
        .s_fwd_credit    (agent_fwd_credit[a]),
        .s_fwd_rx_ready  (agent_fwd_rx_ready[a]),
        .s_rsp_valid     (agent_rsp_valid[a]),
        .s_rsp_flit      (agent_rsp_flit[a*HALF_W+:HALF_W]),
        .s_rsp_tx_ready  (agent_rsp_tx_ready[a]),
        .s_rsp_credit    (agent_rsp_credit[a]),
        .s_rsp_rx_ready  (agent_rsp_rx_ready[a]),
        .m_rsp_valid     (agent_rspi_valid[a]),
        .m_rsp_flit      (agent_rspi_flit[a*HALF_W+:HALF_W]),
        .m_rsp_tx_ready  (agent_rspi_tx_ready[a]),
        .m_rsp_credit    (agent_rspi_credit[a]),
        .m_rsp_rx_ready  (agent_rspi_rx_ready[a]),
        .s_l2req_valid   (l2req_valid),
        .s_l2req_ready   (l2req_ready),
        .s_l2req_type    (l2req_type),
        .s_l2req_addr    (l2req_addr),
        .s_l2req_data    (l2req_data),
        .s_l2req_poison  (l2req_poison),
        .m_l2rsp_valid   (l2rsp_valid),
        .m_l2rsp_ready   (l2rsp_ready),
        .m_l2rsp_type    (l2rsp_type),
        .m_l2rsp_addr    (l2rsp_addr),
        .m_l2rsp_data    (l2rsp_data),
        .m_l2rsp_poison  (l2rsp_poison),
        .m_l2rsp_inv     (l2rsp_inv),
        .m_l2fwd_valid   (l2fwd_valid),
        .m_l2fwd_ready   (l2fwd_ready),
        .m_l2fwd_type    (l2fwd_type),
        .m_l2fwd_addr    (l2fwd_addr),
        .s_l2ans_valid   (l2ans_valid),
        .s_l2ans_ready   (l2ans_ready),
        .s_l2ans_data    (l2ans_data),
        .s_l2ans_poison  (l2ans_poison),
        .s_l2ans_has_data(l2ans_has_data),
        .s_l2ans_dirty   (l2ans_dirty),
        .quiesce_req     (quiesce_req),
        .quiesce_ack     (quiesce_ack)
    );

    bbl_l2_bfm #(
        .AGENT(a)
    ) u_l2 (
        .clk             (clk),
        .rst             (noc_rst),
        .m_l2req_valid   (l2req_valid),
        .m_l2req_ready   (l2req_ready),
        .m_l2req_type    (l2req_type),
        .m_l2req_addr    (l2req_addr),
        .m_l2req_data    (l2req_data),
        .m_l2req_poison  (l2req_poison),
        .s_l2rsp_valid   (l2rsp_valid),
        .s_l2rsp_ready   (l2rsp_ready),
        .s_l2rsp_type    (l2rsp_type),
        .s_l2rsp_addr    (l2rsp_addr),
        .s_l2rsp_data    (l2rsp_data),
        .s_l2rsp_poison  (l2rsp_poison),
        .s_l2rsp_inv     (l2rsp_inv),
        .s_l2fwd_valid   (l2fwd_valid),
        .s_l2fwd_ready   (l2fwd_ready),
        .s_l2fwd_type    (l2fwd_type),
        .s_l2fwd_addr    (l2fwd_addr),
        .m_l2ans_valid   (l2ans_valid),
        .m_l2ans_ready   (l2ans_ready),
        .m_l2ans_data    (l2ans_data),
        .m_l2ans_poison  (l2ans_poison),
        .m_l2ans_has_data(l2ans_has_data),
        .m_l2ans_dirty   (l2ans_dirty),
        .quiesce_req     (quiesce_req),
        .quiesce_ack     (quiesce_ack)
    );
  end

  // Compute units, and with ACC_EN 0 the accelerators as write-through agents. They
  // never predict owners and so keep their forward injection link down.
  for (genvar a = 4; a < ((ACC_EN != 0) ? 12 : 16); a++) begin : g_cu
    logic unit_rst;

    if (a < 12) begin : g_rst_cu
      assign unit_rst = cu_rst[a-4];
    end else begin : g_rst_acc
      assign unit_rst = acc_rst[a-12];
    end

    assign agent_fwdi_valid[a] = 1'b0;
    assign agent_fwdi_flit[a*HALF_W+:HALF_W] = '0;
    assign agent_fwdi_tx_ready[a] = 1'b0;

    bbl_cu_bfm #(
        .AGENT(a)
    ) u_cu (
        .clk           (clk),
        .rst           (unit_rst),
        .m_req_valid   (agent_req_valid[a]),
        .m_req_flit    (agent_req_flit[a*REQ_W+:REQ_W]),
        .m_req_tx_ready(agent_req_tx_ready[a]),
        .m_req_credit  (agent_req_credit[a]),
        .m_req_rx_ready(agent_req_rx_ready[a]),
        .s_fwd_valid   (agent_fwd_valid[a]),
        .s_fwd_flit    (agent_fwd_flit[a*HALF_W+:HALF_W]),
        .s_fwd_tx_ready(agent_fwd_tx_ready[a]),
        .s_fwd_credit  (agent_fwd_credit[a]),
        .s_fwd_rx_ready(agent_fwd_rx_ready[a]),
        .s_rsp_valid   (agent_rsp_valid[a]),
        .s_rsp_flit    (agent_rsp_flit[a*HALF_W+:HALF_W]),
        .s_rsp_tx_ready(agent_rsp_tx_ready[a]),
        .s_rsp_credit  (agent_rsp_credit[a]),
        .s_rsp_rx_ready(agent_rsp_rx_ready[a]),
        .m_rsp_valid   (agent_rspi_valid[a]),
        .m_rsp_flit    (agent_rspi_flit[a*HALF_W+:HALF_W]),
        .m_rsp_tx_ready(agent_rspi_tx_ready[a]),
        .m_rsp_credit  (agent_rspi_credit[a]),
        .m_rsp_rx_ready(agent_rspi_rx_ready[a])
    );
  end

  // Accelerators: datapath driver in front of the accelerator cache, or with ACC_EN 0
  // write-through agents like the compute units
  for (genvar a = 12; a < 16; a++) begin : g_acc
    logic          dp_valid;
    logic          dp_ready;
    logic   [ 2:0] dp_op;
    logic   [39:0] dp_addr;
    logic   [31:0] dp_wdata;
    logic   [ 3:0] dp_amo;
    logic          dp_aq;
    logic          dp_rl;
    logic   [ 1:0] dp_pred;
    logic   [ 1:0] dp_succ;
    logic          done_valid;
    logic   [31:0] done_rdata;
    logic          done_error;
    logic          quiesce_req;
    logic          quiesce_ack;
    logic          psel;
    logic          penable;
    logic          pwrite;
    logic   [ 3:0] paddr;
    logic   [31:0] pwdata;
    logic   [ 3:0] pstrb;
    logic   [31:0] prdata;
    logic          pready;
    logic          pslverr;
    logic   [ 7:0] peek_write_open;
    laddr_t        peek_write_line    [8];
    logic   [ 7:0] peek_coalesced;
    laddr_t        peek_coalesced_line[8];

    if (ACC_EN != 0) begin : g_cache
      bbl_acc_cache #(
          .PRED_EN(PRED_EN)
      ) u_cache (
          .clk           (clk),
          .rst           (acc_rst[a-12]),
          .agent_id      (4'(a)),
          .m_req_valid   (agent_req_valid[a]),
          .m_req_flit    (agent_req_flit[a*REQ_W+:REQ_W]),
          .m_req_tx_ready(agent_req_tx_ready[a]),
          .m_req_credit  (agent_req_credit[a]),
          .m_req_rx_ready(agent_req_rx_ready[a]),
          .s_fwd_valid   (agent_fwd_valid[a]),
          .s_fwd_flit    (agent_fwd_flit[a*HALF_W+:HALF_W]),
          .s_fwd_tx_ready(agent_fwd_tx_ready[a]),
          .s_fwd_credit  (agent_fwd_credit[a]),
          .s_fwd_rx_ready(agent_fwd_rx_ready[a]),
          .s_rsp_valid   (agent_rsp_valid[a]),
          .s_rsp_flit    (agent_rsp_flit[a*HALF_W+:HALF_W]),
          .s_rsp_tx_ready(agent_rsp_tx_ready[a]),
          .s_rsp_credit  (agent_rsp_credit[a]),
          .s_rsp_rx_ready(agent_rsp_rx_ready[a]),
          .m_rsp_valid   (agent_rspi_valid[a]),
          .m_rsp_flit    (agent_rspi_flit[a*HALF_W+:HALF_W]),
          .m_rsp_tx_ready(agent_rspi_tx_ready[a]),
          .m_rsp_credit  (agent_rspi_credit[a]),
          .m_rsp_rx_ready(agent_rspi_rx_ready[a]),
          .m_fwd_valid   (agent_fwdi_valid[a]),
          .m_fwd_flit    (agent_fwdi_flit[a*HALF_W+:HALF_W]),
          .m_fwd_tx_ready(agent_fwdi_tx_ready[a]),
          .m_fwd_credit  (agent_fwdi_credit[a]),
          .m_fwd_rx_ready(agent_fwdi_rx_ready[a]),
          .s_dp_valid    (dp_valid),
          .s_dp_ready    (dp_ready),
          .s_dp_op       (dp_op),
          .s_dp_addr     (dp_addr),
          .s_dp_wdata    (dp_wdata),
          .s_dp_amo      (dp_amo),
          .s_dp_aq       (dp_aq),
          .s_dp_rl       (dp_rl),
          .s_dp_pred     (dp_pred),
          .s_dp_succ     (dp_succ),
          .m_dp_valid    (done_valid),
          .m_dp_rdata    (done_rdata),
          .m_dp_error    (done_error),
          .s_apb_psel    (psel),
          .s_apb_penable (penable),
          .s_apb_pwrite  (pwrite),
          .s_apb_paddr   (paddr),
          .s_apb_pwdata  (pwdata),
          .s_apb_pstrb   (pstrb),
          .s_apb_prdata  (prdata),
          .s_apb_pready  (pready),
          .s_apb_pslverr (pslverr),
          .quiesce_req   (quiesce_req),
          .quiesce_ack   (quiesce_ack)
      );

      // Write-out state that the release tests read. A netlist has none of
      // these registers, so its build reads nothing open or coalesced.
`ifdef BBL_NETLIST
      assign peek_write_open = '0;
      assign peek_coalesced = '0;
`else
      for (genvar e = 0; e < 8; e++) begin : g_peek
        assign peek_write_open[e] = u_cache.mshr.valid_reg[e] && u_cache.mshr.kind_reg[e] == 2'd3;
        assign peek_write_line[e] = u_cache.mshr.line_reg[e];
        assign peek_coalesced[e] = u_cache.wcb.state_reg[e] == 2'd1;
        assign peek_coalesced_line[e] = u_cache.wcb.line_reg[e];
      end
`endif
    end else begin : g_wt
      assign dp_ready = 1'b0;
      assign done_valid = 1'b0;
      assign done_rdata = '0;
      assign done_error = 1'b0;
      assign quiesce_ack = 1'b0;
      assign peek_write_open = '0;
      assign peek_coalesced = '0;

      // No register block: every access completes with pslverr
      assign prdata = '0;
      assign pready = psel && penable;
      assign pslverr = 1'b1;
    end

    // The driver waits in reset when no cache stands behind it
    bbl_acc_driver #(
        .AGENT(a)
    ) u_drv (
        .clk        (clk),
        .rst        (noc_rst || ACC_EN == 0),
        .m_dp_valid (dp_valid),
        .m_dp_ready (dp_ready),
        .m_dp_op    (dp_op),
        .m_dp_addr  (dp_addr),
        .m_dp_wdata (dp_wdata),
        .m_dp_amo   (dp_amo),
        .m_dp_aq    (dp_aq),
        .m_dp_rl    (dp_rl),
        .m_dp_pred  (dp_pred),
        .m_dp_succ  (dp_succ),
        .s_dp_valid (done_valid),
        .s_dp_rdata (done_rdata),
        .s_dp_error (done_error),
        .quiesce_req(quiesce_req),
        .quiesce_ack(quiesce_ack)
    );

    bbl_apb_master #(
        .ADDR_W(4)
    ) u_apb (
        .clk          (clk),
        .m_apb_psel   (psel),
        .m_apb_penable(penable),
        .m_apb_pwrite (pwrite),
        .m_apb_paddr  (paddr),
        .m_apb_pwdata (pwdata),
        .m_apb_pstrb  (pstrb),
        .m_apb_prdata (prdata),
        .m_apb_pready (pready),
        .m_apb_pslverr(pslverr)
    );
  end

  // Barrier between program phases
  int active_count;
  always @(posedge clk) begin
    if (active_count != 0 && barrier_arrived == active_count) begin
      bbl_ref_pkg::commit_phase();
      barrier_arrived = 0;
      barrier_phase++;
      if (verbose || barrier_phase % 4 == 0) note($sformatf("barrier %0d passed", barrier_phase));
    end
  end

  // Request watchdog at the agent ports
  always @(posedge clk) if (cycle % 64 == 0) bbl_ref_pkg::watchdog();

  // Register writes and resets that the model's counters follow
  initial bbl_ref_pkg::set_bits = SET_BITS;

  always @(posedge clk) begin
    if (llc_rst) bbl_ref_pkg::home_reset();
    else if (apb_psel && apb_penable && apb_pready && apb_pwrite)
      bbl_ref_pkg::on_apb_write(apb_paddr, apb_pwdata, apb_pstrb);
  end

  `include "tb_sys_tests.svh"
  `include "tb_sys_progress.svh"
  `include "tb_sys_errors.svh"
  `include "tb_sys_atomics.svh"
  `include "tb_sys_soak.svh"
  `include "tb_sys_coverage.svh"
  `include "tb_sys_closure_home.svh"
  `include "tb_sys_probe.svh"
  `include "tb_sys_inject.svh"
  `include "tb_sys_bins.svh"
  `include "tb_sys_agent_races.svh"

endmodule
