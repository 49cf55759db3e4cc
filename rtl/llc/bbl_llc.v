// Babbler-LLC top

`include "bbl_defs.vh"

module bbl_llc #(
    parameter SETS    = 512,
    parameter WAYS    = 16,
    parameter AMO_EN  = 1,
    parameter ACC_EN  = 1,
    parameter PRED_EN = 1
) (
    input wire clk,
    input wire rst,

    // Request plane ejection
    input  wire [                `BBL_SLICES-1:0] s_req_valid,
    input  wire [`BBL_SLICES*`BBL_REQ_FLIT_W-1:0] s_req_flit,
    input  wire [   `BBL_SLICES*`BBL_CLASS_W-1:0] s_req_pool,
    input  wire [                `BBL_SLICES-1:0] s_req_tx_ready,
    output wire [   `BBL_SLICES*`BBL_CLASSES-1:0] s_req_credit,
    output wire [                `BBL_SLICES-1:0] s_req_rx_ready,

    // Forward plane injection
    output wire [                 `BBL_SLICES-1:0] m_fwd_valid,
    output wire [`BBL_SLICES*`BBL_HALF_FLIT_W-1:0] m_fwd_flit,
    output wire [                 `BBL_SLICES-1:0] m_fwd_tx_ready,
    input  wire [                 `BBL_SLICES-1:0] m_fwd_credit,
    input  wire [                 `BBL_SLICES-1:0] m_fwd_rx_ready,

    // Response plane ejection
    input  wire [                 `BBL_SLICES-1:0] s_rsp_valid,
    input  wire [`BBL_SLICES*`BBL_HALF_FLIT_W-1:0] s_rsp_flit,
    input  wire [                 `BBL_SLICES-1:0] s_rsp_tx_ready,
    output wire [                 `BBL_SLICES-1:0] s_rsp_credit,
    output wire [                 `BBL_SLICES-1:0] s_rsp_rx_ready,

    // Response plane injection, links 2s and 2s+1 of slice s
    output wire [                 2*`BBL_SLICES-1:0] m_rsp_valid,
    output wire [2*`BBL_SLICES*`BBL_HALF_FLIT_W-1:0] m_rsp_flit,
    output wire [                 2*`BBL_SLICES-1:0] m_rsp_tx_ready,
    input  wire [                 2*`BBL_SLICES-1:0] m_rsp_credit,
    input  wire [                 2*`BBL_SLICES-1:0] m_rsp_rx_ready,

    // AXI4 masters
    output wire [    `BBL_SLICES*`BBL_AXI_ID_W-1:0] m_axi_awid,
    output wire [      `BBL_SLICES*`BBL_ADDR_W-1:0] m_axi_awaddr,
    output wire [                `BBL_SLICES*8-1:0] m_axi_awlen,
    output wire [                `BBL_SLICES*3-1:0] m_axi_awsize,
    output wire [                `BBL_SLICES*2-1:0] m_axi_awburst,
    output wire [                  `BBL_SLICES-1:0] m_axi_awvalid,
    input  wire [                  `BBL_SLICES-1:0] m_axi_awready,
    output wire [  `BBL_SLICES*`BBL_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`BBL_SLICES*`BBL_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire [  `BBL_SLICES*`BBL_AXI_USER_W-1:0] m_axi_wuser,
    output wire [                  `BBL_SLICES-1:0] m_axi_wlast,
    output wire [                  `BBL_SLICES-1:0] m_axi_wvalid,
    input  wire [                  `BBL_SLICES-1:0] m_axi_wready,
    input  wire [    `BBL_SLICES*`BBL_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                `BBL_SLICES*2-1:0] m_axi_bresp,
    input  wire [                  `BBL_SLICES-1:0] m_axi_bvalid,
    output wire [                  `BBL_SLICES-1:0] m_axi_bready,
    output wire [    `BBL_SLICES*`BBL_AXI_ID_W-1:0] m_axi_arid,
    output wire [      `BBL_SLICES*`BBL_ADDR_W-1:0] m_axi_araddr,
    output wire [                `BBL_SLICES*8-1:0] m_axi_arlen,
    output wire [                `BBL_SLICES*3-1:0] m_axi_arsize,
    output wire [                `BBL_SLICES*2-1:0] m_axi_arburst,
    output wire [                  `BBL_SLICES-1:0] m_axi_arvalid,
    input  wire [                  `BBL_SLICES-1:0] m_axi_arready,
    input  wire [    `BBL_SLICES*`BBL_AXI_ID_W-1:0] m_axi_rid,
    input  wire [  `BBL_SLICES*`BBL_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                `BBL_SLICES*2-1:0] m_axi_rresp,
    input  wire [  `BBL_SLICES*`BBL_AXI_USER_W-1:0] m_axi_ruser,
    input  wire [                  `BBL_SLICES-1:0] m_axi_rlast,
    input  wire [                  `BBL_SLICES-1:0] m_axi_rvalid,
    output wire [                  `BBL_SLICES-1:0] m_axi_rready,

    // APB4 slave and interrupt
    input  wire                         s_apb_psel,
    input  wire                         s_apb_penable,
    input  wire                         s_apb_pwrite,
    input  wire [  `BBL_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [  `BBL_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [`BBL_APB_DATA_W/8-1:0] s_apb_pstrb,
    output wire [  `BBL_APB_DATA_W-1:0] s_apb_prdata,
    output wire                         s_apb_pready,
    output wire                         s_apb_pslverr,
    output wire                         irq
);

  localparam SLICES = `BBL_SLICES;
  localparam REQ_FLIT_W = `BBL_REQ_FLIT_W;
  localparam HALF_FLIT_W = `BBL_HALF_FLIT_W;
  localparam CLASS_W = `BBL_CLASS_W;
  localparam CLASSES = `BBL_CLASSES;
  localparam ID_W = `BBL_AXI_ID_W;
  localparam ADDR_W = `BBL_ADDR_W;
  localparam DATA_W = `BBL_AXI_DATA_W;
  localparam STRB_W = `BBL_AXI_DATA_W / 8;
  localparam USER_W = `BBL_AXI_USER_W;
  localparam LEN_W = 8;
  localparam SIZE_W = 3;
  localparam BURST_W = 2;
  localparam RESP_W = 2;
  localparam BUSY_W = `BBL_TSB_IDX_W + 1;
  localparam ERR_COUNT_W = $clog2(`BBL_WORDS + 1);
  localparam LINE_ADDR_W = `BBL_LINE_ADDR_W;
  localparam WORD_IDX_W = `BBL_WORD_IDX_W;
  localparam CHECK_W = `BBL_ECC_WORD_CHECK;
  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam INDEX_W = SET_W + WAY_W;
  localparam AGENT_W = `BBL_AGENT_W;
  localparam HDR_W = `BBL_HDR_W;
  localparam HALF = `BBL_HALF_WORDS;
  localparam POISON_LSB = `BBL_FLIT_POISON_LSB;
  localparam SYNDROME_W = `BBL_SYNDROME_W;

  // Register fields
  wire [         2*`BBL_AGENTS-1:0] class_map;
  wire [ CLASSES*`BBL_WEIGHT_W-1:0] weights;
  wire [  CLASSES*`BBL_QUOTA_W-1:0] quotas;
  wire [                  WAYS-1:0] ways_cpu;
  wire [                  WAYS-1:0] ways_cu;
  wire [                  WAYS-1:0] ways_acc;

  // Slice status
  wire [         SLICES*BUSY_W-1:0] tsb_busy_count;
  wire [                SLICES-1:0] illegal_pulse;
  wire [                SLICES-1:0] tag_ce_pulse;
  wire [                SLICES-1:0] tag_ue_pulse;
  wire [                SLICES-1:0] dir_ce_pulse;
  wire [                SLICES-1:0] dir_ue_pulse;
  wire [                SLICES-1:0] data_ce_pulse;
  wire [                SLICES-1:0] data_ue_pulse;
  wire [    SLICES*ERR_COUNT_W-1:0] data_ce_count;
  wire [    SLICES*ERR_COUNT_W-1:0] data_ue_count;
  wire [    SLICES*LINE_ADDR_W-1:0] data_err_addr;
  wire [     SLICES*WORD_IDX_W-1:0] data_err_word;
  wire [        SLICES*CHECK_W-1:0] data_err_syndrome;
  wire [                SLICES-1:0] data_err_double;
  wire [                SLICES-1:0] axi_err_valid;
  wire [         SLICES*ADDR_W-1:0] axi_err_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  // A refused response has no register field. The slice checker reports it.
  wire [                SLICES-1:0] sink_err_pulse;
  /* verilator lint_on UNUSEDSIGNAL */

  // Error locations, injection, maintenance and counter events
  wire [          SLICES*SET_W-1:0] tag_err_set;
  wire [          SLICES*WAY_W-1:0] tag_err_way;
  wire [          SLICES*SET_W-1:0] dir_err_set;
  wire [          SLICES*WAY_W-1:0] dir_err_way;
  wire [    SLICES*LINE_ADDR_W-1:0] dir_err_addr;
  wire [        SLICES*INDEX_W-1:0] data_err_index;
  wire [SLICES*`BBL_SYNDROME_W-1:0] tag_err_syndrome;
  wire [SLICES*`BBL_SYNDROME_W-1:0] dir_err_syndrome;
  wire [                SLICES-1:0] inject_armed;
  wire [          `BBL_ARRAY_W-1:0] inject_array;
  wire                              inject_double;
  wire [        `BBL_INJ_BIT_W-1:0] inject_bit;
  wire [            WORD_IDX_W-1:0] inject_word;
  wire [                SLICES-1:0] inject_applied;
  wire [                SLICES-1:0] maint_start;
  wire [       `BBL_MAINT_OP_W-1:0] maint_op;
  wire [           LINE_ADDR_W-1:0] maint_base;
  wire [           LINE_ADDR_W-1:0] maint_last;
  wire [                SLICES-1:0] maint_busy;
  wire [                SLICES-1:0] maint_done;
  wire [                SLICES-1:0] count_lookup;
  wire [                SLICES-1:0] count_retry;
  wire [        SLICES*AGENT_W-1:0] count_src;
  wire [                SLICES-1:0] count_hit;
  wire [          SLICES*HDR_W-1:0] fwd_header;
  wire [        2*SLICES*HDR_W-1:0] rsp_header;
  wire [         2*SLICES*HALF-1:0] rsp_poison;

  // Slices
  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : slice_gen
      localparam [`BBL_SLICE_W-1:0] SLICE_ID = slice;

      bbl_slice #(
          .SETS   (SETS),
          .WAYS   (WAYS),
          .AMO_EN (AMO_EN),
          .ACC_EN (ACC_EN),
          .PRED_EN(PRED_EN)
      ) u_slice (
          .clk              (clk),
          .rst              (rst),
          .inject_armed     (inject_armed[slice]),
          .inject_array     (inject_array),
          .inject_double    (inject_double),
          .inject_bit       (inject_bit),
          .inject_word      (inject_word),
          .inject_applied   (inject_applied[slice]),
          .maint_start      (maint_start[slice]),
          .maint_op         (maint_op),
          .maint_base       (maint_base),
          .maint_last       (maint_last),
          .maint_busy       (maint_busy[slice]),
          .maint_done       (maint_done[slice]),
          .tag_err_set      (tag_err_set[slice*SET_W+:SET_W]),
          .tag_err_way      (tag_err_way[slice*WAY_W+:WAY_W]),
          .dir_err_set      (dir_err_set[slice*SET_W+:SET_W]),
          .dir_err_way      (dir_err_way[slice*WAY_W+:WAY_W]),
          .dir_err_addr     (dir_err_addr[slice*LINE_ADDR_W+:LINE_ADDR_W]),
          .tag_err_syndrome (tag_err_syndrome[slice*SYNDROME_W+:SYNDROME_W]),
          .dir_err_syndrome (dir_err_syndrome[slice*SYNDROME_W+:SYNDROME_W]),
          .data_err_index   (data_err_index[slice*INDEX_W+:INDEX_W]),
          .count_lookup     (count_lookup[slice]),
          .count_retry      (count_retry[slice]),
          .count_src        (count_src[slice*AGENT_W+:AGENT_W]),
          .count_hit        (count_hit[slice]),
          .slice_id         (SLICE_ID),
          .class_map        (class_map),
          .weights          (weights),
          .quotas           (quotas),
          .ways_cpu         (ways_cpu),
          .ways_cu          (ways_cu),
          .ways_acc         (ways_acc),
          .s_req_valid      (s_req_valid[slice]),
          .s_req_flit       (s_req_flit[slice*REQ_FLIT_W+:REQ_FLIT_W]),
          .s_req_pool       (s_req_pool[slice*CLASS_W+:CLASS_W]),
          .s_req_tx_ready   (s_req_tx_ready[slice]),
          .s_req_credit     (s_req_credit[slice*CLASSES+:CLASSES]),
          .s_req_rx_ready   (s_req_rx_ready[slice]),
          .m_fwd_valid      (m_fwd_valid[slice]),
          .m_fwd_flit       (m_fwd_flit[slice*HALF_FLIT_W+:HALF_FLIT_W]),
          .m_fwd_tx_ready   (m_fwd_tx_ready[slice]),
          .m_fwd_credit     (m_fwd_credit[slice]),
          .m_fwd_rx_ready   (m_fwd_rx_ready[slice]),
          .s_rsp_valid      (s_rsp_valid[slice]),
          .s_rsp_flit       (s_rsp_flit[slice*HALF_FLIT_W+:HALF_FLIT_W]),
          .s_rsp_tx_ready   (s_rsp_tx_ready[slice]),
          .s_rsp_credit     (s_rsp_credit[slice]),
          .s_rsp_rx_ready   (s_rsp_rx_ready[slice]),
          .m_rsp_valid      (m_rsp_valid[slice*2+:2]),
          .m_rsp_flit       (m_rsp_flit[slice*2*HALF_FLIT_W+:2*HALF_FLIT_W]),
          .m_rsp_tx_ready   (m_rsp_tx_ready[slice*2+:2]),
          .m_rsp_credit     (m_rsp_credit[slice*2+:2]),
          .m_rsp_rx_ready   (m_rsp_rx_ready[slice*2+:2]),
          .m_axi_awid       (m_axi_awid[slice*ID_W+:ID_W]),
          .m_axi_awaddr     (m_axi_awaddr[slice*ADDR_W+:ADDR_W]),
          .m_axi_awlen      (m_axi_awlen[slice*LEN_W+:LEN_W]),
          .m_axi_awsize     (m_axi_awsize[slice*SIZE_W+:SIZE_W]),
          .m_axi_awburst    (m_axi_awburst[slice*BURST_W+:BURST_W]),
          .m_axi_awvalid    (m_axi_awvalid[slice]),
          .m_axi_awready    (m_axi_awready[slice]),
          .m_axi_wdata      (m_axi_wdata[slice*DATA_W+:DATA_W]),
          .m_axi_wstrb      (m_axi_wstrb[slice*STRB_W+:STRB_W]),
          .m_axi_wuser      (m_axi_wuser[slice*USER_W+:USER_W]),
          .m_axi_wlast      (m_axi_wlast[slice]),
          .m_axi_wvalid     (m_axi_wvalid[slice]),
          .m_axi_wready     (m_axi_wready[slice]),
          .m_axi_bid        (m_axi_bid[slice*ID_W+:ID_W]),
          .m_axi_bresp      (m_axi_bresp[slice*RESP_W+:RESP_W]),
          .m_axi_bvalid     (m_axi_bvalid[slice]),
          .m_axi_bready     (m_axi_bready[slice]),
          .m_axi_arid       (m_axi_arid[slice*ID_W+:ID_W]),
          .m_axi_araddr     (m_axi_araddr[slice*ADDR_W+:ADDR_W]),
          .m_axi_arlen      (m_axi_arlen[slice*LEN_W+:LEN_W]),
          .m_axi_arsize     (m_axi_arsize[slice*SIZE_W+:SIZE_W]),
          .m_axi_arburst    (m_axi_arburst[slice*BURST_W+:BURST_W]),
          .m_axi_arvalid    (m_axi_arvalid[slice]),
          .m_axi_arready    (m_axi_arready[slice]),
          .m_axi_rid        (m_axi_rid[slice*ID_W+:ID_W]),
          .m_axi_rdata      (m_axi_rdata[slice*DATA_W+:DATA_W]),
          .m_axi_rresp      (m_axi_rresp[slice*RESP_W+:RESP_W]),
          .m_axi_ruser      (m_axi_ruser[slice*USER_W+:USER_W]),
          .m_axi_rlast      (m_axi_rlast[slice]),
          .m_axi_rvalid     (m_axi_rvalid[slice]),
          .m_axi_rready     (m_axi_rready[slice]),
          .tsb_busy_count   (tsb_busy_count[slice*BUSY_W+:BUSY_W]),
          .illegal_pulse    (illegal_pulse[slice]),
          .tag_ce_pulse     (tag_ce_pulse[slice]),
          .tag_ue_pulse     (tag_ue_pulse[slice]),
          .dir_ce_pulse     (dir_ce_pulse[slice]),
          .dir_ue_pulse     (dir_ue_pulse[slice]),
          .data_ce_pulse    (data_ce_pulse[slice]),
          .data_ue_pulse    (data_ue_pulse[slice]),
          .data_ce_count    (data_ce_count[slice*ERR_COUNT_W+:ERR_COUNT_W]),
          .data_ue_count    (data_ue_count[slice*ERR_COUNT_W+:ERR_COUNT_W]),
          .data_err_addr    (data_err_addr[slice*LINE_ADDR_W+:LINE_ADDR_W]),
          .data_err_word    (data_err_word[slice*WORD_IDX_W+:WORD_IDX_W]),
          .data_err_syndrome(data_err_syndrome[slice*CHECK_W+:CHECK_W]),
          .data_err_double  (data_err_double[slice]),
          .sink_err_pulse   (sink_err_pulse[slice]),
          .axi_err_valid    (axi_err_valid[slice]),
          .axi_err_addr     (axi_err_addr[slice*ADDR_W+:ADDR_W])
      );

      // Tap the link headers for the counters
      assign fwd_header[slice*HDR_W+:HDR_W] = m_fwd_flit[slice*HALF_FLIT_W+:HDR_W];
      assign rsp_header[2*slice*HDR_W+:HDR_W] = m_rsp_flit[2*slice*HALF_FLIT_W+:HDR_W];
      assign rsp_header[(2*slice+1)*HDR_W+:HDR_W] = m_rsp_flit[(2*slice+1)*HALF_FLIT_W+:HDR_W];
      assign rsp_poison[2*slice*HALF+:HALF] = m_rsp_flit[2*slice*HALF_FLIT_W+POISON_LSB+:HALF];
      assign rsp_poison[(2*slice+1)*HALF+:HALF] =
          m_rsp_flit[(2*slice+1)*HALF_FLIT_W+POISON_LSB+:HALF];
    end
  endgenerate

  // Registers
  bbl_regs #(
      .SLICES     (SLICES),
      .SETS       (SETS),
      .WAYS       (WAYS),
      .ERR_COUNT_W(ERR_COUNT_W),
      .AMO_EN     (AMO_EN),
      .ACC_EN     (ACC_EN),
      .PRED_EN    (PRED_EN)
  ) u_regs (
      .clk              (clk),
      .rst              (rst),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq              (irq),
      .class_map        (class_map),
      .weights          (weights),
      .quotas           (quotas),
      .ways_cpu         (ways_cpu),
      .ways_cu          (ways_cu),
      .ways_acc         (ways_acc),
      .tsb_busy_count   (tsb_busy_count),
      .illegal_pulse    (illegal_pulse),
      .tag_ce_pulse     (tag_ce_pulse),
      .tag_ue_pulse     (tag_ue_pulse),
      .dir_ce_pulse     (dir_ce_pulse),
      .dir_ue_pulse     (dir_ue_pulse),
      .data_ce_pulse    (data_ce_pulse),
      .data_ue_pulse    (data_ue_pulse),
      .data_ce_count    (data_ce_count),
      .data_ue_count    (data_ue_count),
      .data_err_addr    (data_err_addr),
      .data_err_word    (data_err_word),
      .data_err_syndrome(data_err_syndrome),
      .data_err_double  (data_err_double),
      .axi_err_valid    (axi_err_valid),
      .axi_err_addr     (axi_err_addr),
      .tag_err_set      (tag_err_set),
      .tag_err_way      (tag_err_way),
      .dir_err_set      (dir_err_set),
      .dir_err_way      (dir_err_way),
      .dir_err_addr     (dir_err_addr),
      .tag_err_syndrome (tag_err_syndrome),
      .dir_err_syndrome (dir_err_syndrome),
      .data_err_index   (data_err_index),
      .inject_armed     (inject_armed),
      .inject_array     (inject_array),
      .inject_double    (inject_double),
      .inject_bit       (inject_bit),
      .inject_word      (inject_word),
      .inject_applied   (inject_applied),
      .maint_start      (maint_start),
      .maint_op         (maint_op),
      .maint_base       (maint_base),
      .maint_last       (maint_last),
      .maint_busy       (maint_busy),
      .maint_done       (maint_done),
      .count_lookup     (count_lookup),
      .count_retry      (count_retry),
      .count_src        (count_src),
      .count_hit        (count_hit),
      .fwd_valid        (m_fwd_valid),
      .fwd_header       (fwd_header),
      .rsp_valid        (m_rsp_valid),
      .rsp_header       (rsp_header),
      .rsp_poison       (rsp_poison)
  );

endmodule
