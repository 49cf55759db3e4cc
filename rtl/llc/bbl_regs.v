// LLC register block

`include "bbl_defs.vh"

module bbl_regs #(
    parameter SLICES      = `BBL_SLICES,
    parameter SETS        = 512,
    parameter WAYS        = 16,
    parameter SET_W       = $clog2(SETS),
    parameter WAY_W       = $clog2(WAYS),
    parameter COUNT_W     = `BBL_APB_DATA_W,
    parameter ERR_COUNT_W = $clog2(`BBL_WORDS + 1),
    parameter AMO_EN      = 1,
    parameter ACC_EN      = 1,
    parameter PRED_EN     = 1
) (
    input wire clk,
    input wire rst,

    // APB4 slave
    input  wire                         s_apb_psel,
    input  wire                         s_apb_penable,
    input  wire                         s_apb_pwrite,
    input  wire [  `BBL_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [  `BBL_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [`BBL_APB_DATA_W/8-1:0] s_apb_pstrb,
    output wire [  `BBL_APB_DATA_W-1:0] s_apb_prdata,
    output wire                         s_apb_pready,
    output wire                         s_apb_pslverr,
    output wire                         irq,

    // Register fields to the slices
    output wire [             2*`BBL_AGENTS-1:0] class_map,
    output wire [`BBL_CLASSES*`BBL_WEIGHT_W-1:0] weights,
    output wire [ `BBL_CLASSES*`BBL_QUOTA_W-1:0] quotas,
    output wire [                      WAYS-1:0] ways_cpu,
    output wire [                      WAYS-1:0] ways_cu,
    output wire [                      WAYS-1:0] ways_acc,

    // Status and error events from the slices
    input wire [ SLICES*(`BBL_TSB_IDX_W+1)-1:0] tsb_busy_count,
    input wire [                    SLICES-1:0] illegal_pulse,
    input wire [                    SLICES-1:0] tag_ce_pulse,
    input wire [                    SLICES-1:0] tag_ue_pulse,
    input wire [                    SLICES-1:0] dir_ce_pulse,
    input wire [                    SLICES-1:0] dir_ue_pulse,
    input wire [                    SLICES-1:0] data_ce_pulse,
    input wire [                    SLICES-1:0] data_ue_pulse,
    input wire [        SLICES*ERR_COUNT_W-1:0] data_ce_count,
    input wire [        SLICES*ERR_COUNT_W-1:0] data_ue_count,
    input wire [   SLICES*`BBL_LINE_ADDR_W-1:0] data_err_addr,
    input wire [    SLICES*`BBL_WORD_IDX_W-1:0] data_err_word,
    input wire [SLICES*`BBL_ECC_WORD_CHECK-1:0] data_err_syndrome,
    input wire [                    SLICES-1:0] data_err_double,
    input wire [                    SLICES-1:0] axi_err_valid,
    input wire [        SLICES*`BBL_ADDR_W-1:0] axi_err_addr,

    // Error locations from the slices
    input wire [           SLICES*SET_W-1:0] tag_err_set,
    input wire [           SLICES*WAY_W-1:0] tag_err_way,
    input wire [           SLICES*SET_W-1:0] dir_err_set,
    input wire [           SLICES*WAY_W-1:0] dir_err_way,
    input wire [SLICES*`BBL_LINE_ADDR_W-1:0] dir_err_addr,
    input wire [   SLICES*(SET_W+WAY_W)-1:0] data_err_index,
    input wire [ SLICES*`BBL_SYNDROME_W-1:0] tag_err_syndrome,
    input wire [ SLICES*`BBL_SYNDROME_W-1:0] dir_err_syndrome,

    // Error injection
    output wire [         SLICES-1:0] inject_armed,
    output wire [   `BBL_ARRAY_W-1:0] inject_array,
    output wire                       inject_double,
    output wire [ `BBL_INJ_BIT_W-1:0] inject_bit,
    output wire [`BBL_WORD_IDX_W-1:0] inject_word,
    input  wire [         SLICES-1:0] inject_applied,

    // Maintenance walks
    output wire [          SLICES-1:0] maint_start,
    output wire [ `BBL_MAINT_OP_W-1:0] maint_op,
    output wire [`BBL_LINE_ADDR_W-1:0] maint_base,
    output wire [`BBL_LINE_ADDR_W-1:0] maint_last,
    input  wire [          SLICES-1:0] maint_busy,
    input  wire [          SLICES-1:0] maint_done,

    // Counter events
    input wire [                  SLICES-1:0] count_lookup,
    input wire [                  SLICES-1:0] count_retry,
    input wire [     SLICES*`BBL_AGENT_W-1:0] count_src,
    input wire [                  SLICES-1:0] count_hit,
    input wire [                  SLICES-1:0] fwd_valid,
    input wire [       SLICES*`BBL_HDR_W-1:0] fwd_header,
    input wire [                2*SLICES-1:0] rsp_valid,
    input wire [     2*SLICES*`BBL_HDR_W-1:0] rsp_header,
    input wire [2*SLICES*`BBL_HALF_WORDS-1:0] rsp_poison
);

  localparam DATA_W = `BBL_APB_DATA_W;
  localparam ADDR_W = `BBL_APB_ADDR_W;
  localparam STRB_W = DATA_W / 8;
  localparam BYTE_ADDR_W = `BBL_ADDR_W;
  localparam LINE_ADDR_W = `BBL_LINE_ADDR_W;
  localparam WORD_IDX_W = `BBL_WORD_IDX_W;
  localparam CHECK_W = `BBL_ECC_WORD_CHECK;
  localparam BUSY_W = `BBL_TSB_IDX_W + 1;
  localparam CLASSES = `BBL_CLASSES;
  localparam AGENTS = `BBL_AGENTS;
  localparam CLASS_W = `BBL_CLASS_W;
  localparam WEIGHT_W = `BBL_WEIGHT_W;
  localparam QUOTA_W = `BBL_QUOTA_W;
  localparam SLICE_OFFSET_W = $clog2(`BBL_REG_SLICE_STRIDE);
  localparam SLICE_SEL_W = ADDR_W - SLICE_OFFSET_W;
  localparam INCR_W = ERR_COUNT_W + 1;
  localparam INDEX_W = SET_W + WAY_W;
  localparam CAUSES = `BBL_IRQ_CAUSES;
  localparam HDR_W = `BBL_HDR_W;
  localparam HALF = `BBL_HALF_WORDS;
  localparam AGENT_W = `BBL_AGENT_W;
  localparam OP_W = `BBL_MAINT_OP_W;
  localparam INJ_BIT_W = `BBL_INJ_BIT_W;
  localparam INJ_ARRAY_W = `BBL_ARRAY_W;

  // Field positions inside the registers
  localparam CTRL_IRQ_EN_BIT = 0;
  localparam FIELD_STRIDE = 8;
  localparam [DATA_W-1:0] WAYS_RESET = `BBL_WAYS_RESET;
  localparam [DATA_W-1:0] WEIGHTS_RESET = `BBL_WEIGHTS_RESET;
  localparam [DATA_W-1:0] QUOTAS_RESET = `BBL_QUOTAS_RESET;
  localparam INFO_VALID_BIT = 0;
  localparam INFO_OVERFLOW_BIT = 1;
  localparam INFO_ARRAY_LSB = 2;
  localparam INFO_UNC_BIT = 4;
  localparam INFO_FATAL_BIT = 5;
  localparam INFO_SYNDROME_LSB = 8;
  localparam INFO_WORD_LSB = 16;
  localparam SYNDROME_W = `BBL_SYNDROME_W;
  localparam ARRAY_W = 2;
  localparam ADDR_HI_W = BYTE_ADDR_W - DATA_W;
  localparam WORD_OFFSET_W = 2;
  localparam LINE_OFFSET_W = `BBL_OFFSET_W;
  localparam [DATA_W-1:0] IRQ_ENABLE_RESET = `BBL_IRQ_ENABLE_RESET;
  localparam [OP_W-1:0] OP_FLUSH = `BBL_MAINT_FLUSH;
  localparam [OP_W-1:0] OP_INVALIDATE = `BBL_MAINT_INVALIDATE;
  localparam MAINT_BUSY_LSB = 0;
  localparam MAINT_DONE_LSB = 4;

  // Array codes of the error log
  localparam [ARRAY_W-1:0] ARRAY_DATA = 2'd0;
  localparam [ARRAY_W-1:0] ARRAY_TAG = 2'd1;
  localparam [ARRAY_W-1:0] ARRAY_DIR = 2'd2;
  localparam [ARRAY_W-1:0] ARRAY_AXI = 2'd3;

  // APB access
  wire                           access;
  wire                           capture;
  reg     [          DATA_W-1:0] prdata_reg;
  reg                            pready_reg;
  reg                            pslverr_reg;
  reg                            irq_reg;
  wire                           write;
  wire    [          DATA_W-1:0] byte_mask;
  wire                           global_hit;
  wire    [          SLICES-1:0] slice_hit;
  wire    [     SLICE_SEL_W-1:0] slice_sel;
  wire    [  SLICE_OFFSET_W-1:0] slice_offset;
  reg     [          DATA_W-1:0] global_data;
  reg                            global_mapped;
  wire    [   SLICES*DATA_W-1:0] slice_data;
  wire    [          SLICES-1:0] slice_mapped;
  reg     [          DATA_W-1:0] read_data;
  reg                            mapped;

  // Global registers
  reg                            irq_en_reg;
  reg     [        2*AGENTS-1:0] class_map_reg;
  reg     [CLASSES*WEIGHT_W-1:0] weights_reg;
  reg     [ CLASSES*QUOTA_W-1:0] quotas_reg;
  reg     [            WAYS-1:0] ways_cpu_reg;
  reg     [            WAYS-1:0] ways_cu_reg;
  reg     [            WAYS-1:0] ways_acc_reg;
  wire    [          SLICES-1:0] irq_status;
  reg     [          CAUSES-1:0] irq_enable_reg;
  reg                            freeze_reg;
  reg                            clear_reg;

  // Error injection
  reg     [    `BBL_SLICE_W-1:0] inject_slice_reg;
  reg     [     INJ_ARRAY_W-1:0] inject_array_reg;
  reg                            inject_double_reg;
  reg                            inject_armed_reg;
  reg     [       INJ_BIT_W-1:0] inject_bit_reg;
  reg     [      WORD_IDX_W-1:0] inject_word_reg;
  reg     [          DATA_W-1:0] inject_value;
  reg     [          DATA_W-1:0] inject_next;
  wire                           inject_done;

  // Maintenance
  reg     [     BYTE_ADDR_W-1:0] maint_base_reg;
  reg     [     BYTE_ADDR_W-1:0] maint_last_reg;
  reg     [            OP_W-1:0] maint_op_reg;
  reg     [          SLICES-1:0] maint_start_reg;
  reg     [          SLICES-1:0] maint_start_next;
  reg     [          SLICES-1:0] maint_finished_reg;
  wire                           maint_command;
  wire    [            OP_W-1:0] maint_command_op;
  reg     [          DATA_W-1:0] class_map_write;
  reg     [          DATA_W-1:0] weights_write;
  reg     [          DATA_W-1:0] quotas_write;
  reg     [          DATA_W-1:0] maint_base_write;
  reg     [          DATA_W-1:0] maint_last_write;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits above the way count are dropped
  reg     [          DATA_W-1:0] ways_cpu_write;
  reg     [          DATA_W-1:0] ways_cu_write;
  reg     [          DATA_W-1:0] ways_acc_write;
  /* verilator lint_on UNUSEDSIGNAL */

  // Per-slice state
  wire                           info_clear_write;
  wire                           cause_clear_write;

  integer                        field;
  integer                        slice_index;

  function [DATA_W-1:0] merge;
    input [DATA_W-1:0] old_value;
    begin
      merge = (old_value & ~byte_mask) | (s_apb_pwdata & byte_mask);
    end
  endfunction

  // Decode the access
  assign access = s_apb_psel && s_apb_penable && !rst;
  assign write  = access && s_apb_pwrite && mapped;

  genvar lane;
  generate
    for (lane = 0; lane < STRB_W; lane = lane + 1) begin : lane_gen
      assign byte_mask[lane*8+:8] = {8{s_apb_pstrb[lane]}};
    end
  endgenerate

  assign slice_sel    = s_apb_paddr[ADDR_W-1:SLICE_OFFSET_W];
  assign slice_offset = s_apb_paddr[SLICE_OFFSET_W-1:0];
  assign global_hit   = (s_apb_paddr < `BBL_REG_SLICE_BASE);

  genvar sel_index;
  generate
    for (sel_index = 0; sel_index < SLICES; sel_index = sel_index + 1) begin : sel_gen
      localparam [ADDR_W-1:0] BASE = `BBL_REG_SLICE_BASE + sel_index * `BBL_REG_SLICE_STRIDE;
      assign slice_hit[sel_index] = (slice_sel == BASE[ADDR_W-1:SLICE_OFFSET_W]);
    end
  endgenerate

  // Read the global registers
  always @* begin
    global_data   = {DATA_W{1'b0}};
    global_mapped = 1'b1;
    case (s_apb_paddr)
      `BBL_REG_ID:           global_data = `BBL_ID_VALUE;
      `BBL_REG_CTRL:         global_data[CTRL_IRQ_EN_BIT] = irq_en_reg;
      `BBL_REG_CLASS_MAP:    global_data = class_map_reg;
      `BBL_REG_WEIGHTS: begin
        for (field = 0; field < CLASSES; field = field + 1) begin
          global_data[field*FIELD_STRIDE+:WEIGHT_W] = weights_reg[field*WEIGHT_W+:WEIGHT_W];
        end
      end
      `BBL_REG_QUOTAS: begin
        for (field = 0; field < CLASSES; field = field + 1) begin
          global_data[field*FIELD_STRIDE+:QUOTA_W] = quotas_reg[field*QUOTA_W+:QUOTA_W];
        end
      end
      `BBL_REG_WAYS_CPU:     global_data[WAYS-1:0] = ways_cpu_reg;
      `BBL_REG_WAYS_CU:      global_data[WAYS-1:0] = ways_cu_reg;
      `BBL_REG_WAYS_ACC:     global_data[WAYS-1:0] = ways_acc_reg;
      `BBL_REG_IRQ_STATUS:   global_data[SLICES-1:0] = irq_status;
      `BBL_REG_ERR_INJECT:   global_data = inject_value;
      `BBL_REG_IRQ_ENABLE:   global_data[CAUSES-1:0] = irq_enable_reg;
      `BBL_REG_CNT_CTRL:     global_data[`BBL_CNT_FREEZE_BIT] = freeze_reg;
      `BBL_REG_MAINT_BASE_L: global_data = maint_base_reg[DATA_W-1:0];
      `BBL_REG_MAINT_BASE_H: global_data[ADDR_HI_W-1:0] = maint_base_reg[BYTE_ADDR_W-1:DATA_W];
      `BBL_REG_MAINT_LAST_L: global_data = maint_last_reg[DATA_W-1:0];
      `BBL_REG_MAINT_LAST_H: global_data[ADDR_HI_W-1:0] = maint_last_reg[BYTE_ADDR_W-1:DATA_W];
      `BBL_REG_MAINT_CMD:    global_data = {DATA_W{1'b0}};
      `BBL_REG_MAINT_STATUS: begin
        global_data[MAINT_BUSY_LSB+:SLICES] = maint_busy;
        global_data[MAINT_DONE_LSB+:SLICES] = maint_finished_reg;
      end
      `BBL_REG_BUILD: begin
        global_data[`BBL_BUILD_AMO_BIT] = (AMO_EN != 0);
        global_data[`BBL_BUILD_ACC_BIT] = (ACC_EN != 0);
        global_data[`BBL_BUILD_PRED_BIT] = (PRED_EN != 0);
        global_data[`BBL_BUILD_MINOR_MSB:`BBL_BUILD_MINOR_LSB] = `BBL_RELEASE_MINOR;
        global_data[`BBL_BUILD_MAJOR_MSB:`BBL_BUILD_MAJOR_LSB] = `BBL_RELEASE_MAJOR;
      end
      default:               global_mapped = 1'b0;
    endcase
  end

  // Pick the addressed register
  always @* begin
    read_data = {DATA_W{1'b0}};
    mapped    = global_hit && global_mapped;
    if (global_hit) begin
      read_data = global_data;
    end
    for (slice_index = 0; slice_index < SLICES; slice_index = slice_index + 1) begin
      if (slice_hit[slice_index]) begin
        read_data = slice_data[slice_index*DATA_W+:DATA_W];
        mapped    = slice_mapped[slice_index];
      end
    end
    if (!mapped) begin
      read_data = {DATA_W{1'b0}};
    end
  end

  // Capture the read data and the error flag in every cycle before the access
  // completes, so that both leave from flops in the access phase without a
  // wait state. A read returns the register as it stood a cycle before the
  // access completed, and one held over a reset returns the reset value.
  assign capture = s_apb_psel && !(s_apb_penable && pready_reg);

  always @(posedge clk) begin
    if (rst) begin
      pready_reg  <= 1'b0;
      pslverr_reg <= 1'b0;
      irq_reg     <= 1'b0;
    end else begin
      pready_reg  <= 1'b1;
      pslverr_reg <= capture && !mapped;
      irq_reg     <= irq_en_reg && (|irq_status);
    end
  end

  always @(posedge clk) begin
    if (capture) begin
      prdata_reg <= read_data;
    end
  end

  assign s_apb_prdata  = prdata_reg;
  assign s_apb_pready  = pready_reg;
  assign s_apb_pslverr = pslverr_reg;

  // Prepare global writes, storing an agent class of 3 as ACC
  always @* begin
    class_map_write = merge(class_map_reg);
    for (field = 0; field < AGENTS; field = field + 1) begin
      if (class_map_write[field*CLASS_W+:CLASS_W] == {CLASS_W{1'b1}}) begin
        class_map_write[field*CLASS_W+:CLASS_W] = `BBL_CLASS_ACC;
      end
    end
    weights_write = {DATA_W{1'b0}};
    quotas_write  = {DATA_W{1'b0}};
    for (field = 0; field < CLASSES; field = field + 1) begin
      weights_write[field*FIELD_STRIDE+:WEIGHT_W] = weights_reg[field*WEIGHT_W+:WEIGHT_W];
      quotas_write[field*FIELD_STRIDE+:QUOTA_W]   = quotas_reg[field*QUOTA_W+:QUOTA_W];
    end
    weights_write = merge(weights_write);
    quotas_write = merge(quotas_write);
    ways_cpu_write = merge({{(DATA_W - WAYS) {1'b0}}, ways_cpu_reg});
    ways_cu_write = merge({{(DATA_W - WAYS) {1'b0}}, ways_cu_reg});
    ways_acc_write = merge({{(DATA_W - WAYS) {1'b0}}, ways_acc_reg});
    maint_base_write = merge(maint_base_reg[DATA_W-1:0]);
    maint_last_write = merge(maint_last_reg[DATA_W-1:0]);
    inject_next = inject_value;
    if (inject_done) begin
      inject_next[`BBL_INJ_ARMED_BIT] = 1'b0;
    end
    if (write && (s_apb_paddr == `BBL_REG_ERR_INJECT)) begin
      inject_next = merge(inject_next);
    end
  end

  // Write the global registers
  always @(posedge clk) begin
    if (rst) begin
      irq_en_reg     <= 1'b1;
      class_map_reg  <= `BBL_CLASS_MAP_RESET;
      ways_cpu_reg   <= WAYS_RESET[WAYS-1:0];
      ways_cu_reg    <= WAYS_RESET[WAYS-1:0];
      ways_acc_reg   <= WAYS_RESET[WAYS-1:0];
      irq_enable_reg <= IRQ_ENABLE_RESET[CAUSES-1:0];
      freeze_reg     <= 1'b0;
      for (field = 0; field < CLASSES; field = field + 1) begin
        weights_reg[field*WEIGHT_W+:WEIGHT_W] <= WEIGHTS_RESET[field*FIELD_STRIDE+:WEIGHT_W];
        quotas_reg[field*QUOTA_W+:QUOTA_W]    <= QUOTAS_RESET[field*FIELD_STRIDE+:QUOTA_W];
      end
    end else begin
      if (write && s_apb_pstrb[0] && (s_apb_paddr == `BBL_REG_CTRL)) begin
        irq_en_reg <= s_apb_pwdata[CTRL_IRQ_EN_BIT];
      end
      if (write && s_apb_pstrb[0] && (s_apb_paddr == `BBL_REG_IRQ_ENABLE)) begin
        irq_enable_reg <= s_apb_pwdata[CAUSES-1:0];
      end
      if (write && s_apb_pstrb[0] && (s_apb_paddr == `BBL_REG_CNT_CTRL)) begin
        freeze_reg <= s_apb_pwdata[`BBL_CNT_FREEZE_BIT];
      end
      if (write && (s_apb_paddr == `BBL_REG_CLASS_MAP)) begin
        class_map_reg <= class_map_write;
      end
      if (write && (s_apb_paddr == `BBL_REG_WEIGHTS)) begin
        for (field = 0; field < CLASSES; field = field + 1) begin
          weights_reg[field*WEIGHT_W+:WEIGHT_W] <= weights_write[field*FIELD_STRIDE+:WEIGHT_W];
        end
      end
      if (write && (s_apb_paddr == `BBL_REG_QUOTAS)) begin
        for (field = 0; field < CLASSES; field = field + 1) begin
          quotas_reg[field*QUOTA_W+:QUOTA_W] <= quotas_write[field*FIELD_STRIDE+:QUOTA_W];
        end
      end
      if (write && (s_apb_paddr == `BBL_REG_WAYS_CPU)) begin
        ways_cpu_reg <= ways_cpu_write[WAYS-1:0];
      end
      if (write && (s_apb_paddr == `BBL_REG_WAYS_CU)) begin
        ways_cu_reg <= ways_cu_write[WAYS-1:0];
      end
      if (write && (s_apb_paddr == `BBL_REG_WAYS_ACC)) begin
        ways_acc_reg <= ways_acc_write[WAYS-1:0];
      end
    end
  end

  // Clear the counters in the cycle after the write
  always @(posedge clk) begin
    if (rst) begin
      clear_reg <= 1'b0;
    end else begin
      clear_reg <= write && s_apb_pstrb[0] && s_apb_pwdata[`BBL_CNT_CLEAR_BIT] &&
          (s_apb_paddr == `BBL_REG_CNT_CTRL);
    end
  end

  // Read back the injection fields
  always @* begin
    inject_value = {DATA_W{1'b0}};
    inject_value[`BBL_INJ_SLICE_MSB:`BBL_INJ_SLICE_LSB] = inject_slice_reg;
    inject_value[`BBL_INJ_ARRAY_MSB:`BBL_INJ_ARRAY_LSB] = inject_array_reg;
    inject_value[`BBL_INJ_DOUBLE_BIT] = inject_double_reg;
    inject_value[`BBL_INJ_ARMED_BIT] = inject_armed_reg;
    inject_value[`BBL_INJ_BIT_MSB:`BBL_INJ_BIT_LSB] = inject_bit_reg;
    inject_value[`BBL_INJ_WORD_MSB:`BBL_INJ_WORD_LSB] = inject_word_reg;
  end

  // Disarm once the chosen slice applied the flip. The slice reports a flip
  // two cycles after its write and holds off a second flip meanwhile, so a
  // pulse that meets an arming write of either of the two cycles before
  // belongs to the old injection.
  wire       inject_rearm;
  reg  [1:0] inject_rearmed_reg;

  assign inject_rearm = write && s_apb_pstrb[0] && s_apb_pwdata[`BBL_INJ_ARMED_BIT] &&
      (s_apb_paddr == `BBL_REG_ERR_INJECT);
  assign inject_done = inject_armed_reg && inject_applied[inject_slice_reg] &&
      (inject_rearmed_reg == 2'b00);

  always @(posedge clk) begin
    if (rst) inject_rearmed_reg <= 2'b00;
    else inject_rearmed_reg <= {inject_rearmed_reg[0], inject_rearm};
  end

  always @(posedge clk) begin
    if (rst) begin
      inject_slice_reg  <= {`BBL_SLICE_W{1'b0}};
      inject_array_reg  <= {INJ_ARRAY_W{1'b0}};
      inject_double_reg <= 1'b0;
      inject_armed_reg  <= 1'b0;
      inject_bit_reg    <= {INJ_BIT_W{1'b0}};
      inject_word_reg   <= {WORD_IDX_W{1'b0}};
    end else begin
      inject_slice_reg  <= inject_next[`BBL_INJ_SLICE_MSB:`BBL_INJ_SLICE_LSB];
      inject_array_reg  <= inject_next[`BBL_INJ_ARRAY_MSB:`BBL_INJ_ARRAY_LSB];
      inject_double_reg <= inject_next[`BBL_INJ_DOUBLE_BIT];
      inject_armed_reg  <= inject_next[`BBL_INJ_ARMED_BIT];
      inject_bit_reg    <= inject_next[`BBL_INJ_BIT_MSB:`BBL_INJ_BIT_LSB];
      inject_word_reg   <= inject_next[`BBL_INJ_WORD_MSB:`BBL_INJ_WORD_LSB];
    end
  end

  genvar arm_index;
  generate
    for (arm_index = 0; arm_index < SLICES; arm_index = arm_index + 1) begin : arm_gen
      assign inject_armed[arm_index] = inject_armed_reg && (inject_slice_reg == arm_index);
    end
  endgenerate

  assign inject_array  = inject_array_reg;
  assign inject_double = inject_double_reg;
  assign inject_bit    = inject_bit_reg;
  assign inject_word   = inject_word_reg;

  // Maintenance range registers
  always @(posedge clk) begin
    if (rst) begin
      maint_base_reg <= {BYTE_ADDR_W{1'b0}};
      maint_last_reg <= {BYTE_ADDR_W{1'b0}};
    end else begin
      if (write && (s_apb_paddr == `BBL_REG_MAINT_BASE_L)) begin
        maint_base_reg[DATA_W-1:0] <= maint_base_write;
      end
      if (write && s_apb_pstrb[0] && (s_apb_paddr == `BBL_REG_MAINT_BASE_H)) begin
        maint_base_reg[BYTE_ADDR_W-1:DATA_W] <= s_apb_pwdata[ADDR_HI_W-1:0];
      end
      if (write && (s_apb_paddr == `BBL_REG_MAINT_LAST_L)) begin
        maint_last_reg[DATA_W-1:0] <= maint_last_write;
      end
      if (write && s_apb_pstrb[0] && (s_apb_paddr == `BBL_REG_MAINT_LAST_H)) begin
        maint_last_reg[BYTE_ADDR_W-1:DATA_W] <= s_apb_pwdata[ADDR_HI_W-1:0];
      end
    end
  end

  // Start each selected idle slice; a busy slice ignores the command
  assign maint_command_op = s_apb_pwdata[OP_W-1:0];
  assign maint_command = write && s_apb_pstrb[0] && (s_apb_paddr == `BBL_REG_MAINT_CMD) &&
      ((maint_command_op == OP_FLUSH) || (maint_command_op == OP_INVALIDATE));

  always @* begin
    for (slice_index = 0; slice_index < SLICES; slice_index = slice_index + 1) begin
      maint_start_next[slice_index] = maint_command &&
          s_apb_pwdata[`BBL_MAINT_SLICES_LSB+slice_index] && !maint_busy[slice_index] &&
          !maint_start_reg[slice_index];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      maint_start_reg    <= {SLICES{1'b0}};
      maint_finished_reg <= {SLICES{1'b0}};
      maint_op_reg       <= {OP_W{1'b0}};
    end else begin
      maint_start_reg    <= maint_start_next;
      maint_finished_reg <= (maint_finished_reg | maint_done) & ~maint_start_reg;
      if (maint_start_next != {SLICES{1'b0}}) begin
        maint_op_reg <= maint_command_op;
      end
    end
  end

  assign maint_start = maint_start_reg;
  assign maint_op = maint_op_reg;
  assign maint_base = maint_base_reg[BYTE_ADDR_W-1:LINE_OFFSET_W];
  assign maint_last = maint_last_reg[BYTE_ADDR_W-1:LINE_OFFSET_W];

  assign irq = irq_reg;
  assign info_clear_write = write && s_apb_pstrb[0] && s_apb_pwdata[INFO_VALID_BIT] &&
      (slice_offset == `BBL_SREG_ERR_INFO);
  assign cause_clear_write = write && s_apb_pstrb[0] && (slice_offset == `BBL_SREG_IRQ_CAUSE);

  // Per-slice status, error log and counters
  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : slice_gen
      // Registered events
      reg  [     BUSY_W-1:0] busy_reg;
      reg                    illegal_reg;
      reg                    tag_ce_reg;
      reg                    tag_ue_reg;
      reg                    dir_ce_reg;
      reg                    dir_ue_reg;
      reg                    data_event_reg;
      reg  [ERR_COUNT_W-1:0] data_ce_count_reg;
      reg  [ERR_COUNT_W-1:0] data_ue_count_reg;
      reg  [LINE_ADDR_W-1:0] data_addr_reg;
      reg  [ WORD_IDX_W-1:0] data_word_reg;
      reg  [    CHECK_W-1:0] data_syndrome_reg;
      reg                    data_double_reg;
      reg                    axi_reg;
      reg  [BYTE_ADDR_W-1:0] axi_addr_reg;
      reg                    maint_done_reg;
      reg  [      SET_W-1:0] tag_set_reg;
      reg  [      WAY_W-1:0] tag_way_reg;
      reg  [      SET_W-1:0] dir_set_reg;
      reg  [      WAY_W-1:0] dir_way_reg;
      reg  [LINE_ADDR_W-1:0] dir_addr_reg;
      reg  [ SYNDROME_W-1:0] tag_syndrome_reg;
      reg  [ SYNDROME_W-1:0] dir_syndrome_reg;
      reg  [    INDEX_W-1:0] data_index_reg;

      // Log and counters
      reg                    valid_reg;
      reg                    valid_next;
      reg                    overflow_reg;
      reg                    overflow_next;
      reg  [BYTE_ADDR_W-1:0] addr_reg;
      reg  [BYTE_ADDR_W-1:0] addr_next;
      reg  [    ARRAY_W-1:0] array_reg;
      reg  [    ARRAY_W-1:0] array_next;
      reg                    unc_reg;
      reg                    unc_next;
      reg                    fatal_reg;
      reg                    fatal_next;
      reg  [ SYNDROME_W-1:0] syndrome_reg;
      reg  [ SYNDROME_W-1:0] syndrome_next;
      reg  [ WORD_IDX_W-1:0] word_reg;
      reg  [ WORD_IDX_W-1:0] word_next;
      reg  [      SET_W-1:0] loc_set_reg;
      reg  [      SET_W-1:0] loc_set_next;
      reg  [      WAY_W-1:0] loc_way_reg;
      reg  [      WAY_W-1:0] loc_way_next;
      reg  [     CAUSES-1:0] cause_reg;
      reg  [     CAUSES-1:0] cause_next;
      reg  [    COUNT_W-1:0] ce_reg;
      reg  [    COUNT_W-1:0] ue_reg;
      reg  [    COUNT_W-1:0] illegal_count_reg;
      reg  [     DATA_W-1:0] block_data;
      reg                    block_mapped;

      wire [     INCR_W-1:0] ce_incr;
      wire [     INCR_W-1:0] ue_incr;
      wire [      COUNT_W:0] ce_sum;
      wire [      COUNT_W:0] ue_sum;
      wire                   data_ue;
      wire [            2:0] event_count;
      wire                   any_event;
      wire                   clear;
      wire [     DATA_W-1:0] counter_data;
      wire                   counter_mapped;

      // Sample the slice outputs
      always @(posedge clk) begin
        if (rst) begin
          busy_reg          <= {BUSY_W{1'b0}};
          illegal_reg       <= 1'b0;
          tag_ce_reg        <= 1'b0;
          tag_ue_reg        <= 1'b0;
          dir_ce_reg        <= 1'b0;
          dir_ue_reg        <= 1'b0;
          data_event_reg    <= 1'b0;
          data_ce_count_reg <= {ERR_COUNT_W{1'b0}};
          data_ue_count_reg <= {ERR_COUNT_W{1'b0}};
          axi_reg           <= 1'b0;
          maint_done_reg    <= 1'b0;
        end else begin
          busy_reg          <= tsb_busy_count[slice*BUSY_W+:BUSY_W];
          illegal_reg       <= illegal_pulse[slice];
          tag_ce_reg        <= tag_ce_pulse[slice];
          tag_ue_reg        <= tag_ue_pulse[slice];
          dir_ce_reg        <= dir_ce_pulse[slice];
          dir_ue_reg        <= dir_ue_pulse[slice];
          data_event_reg    <= data_ce_pulse[slice] || data_ue_pulse[slice];
          data_ce_count_reg <= data_ce_count[slice*ERR_COUNT_W+:ERR_COUNT_W];
          data_ue_count_reg <= data_ue_count[slice*ERR_COUNT_W+:ERR_COUNT_W];
          axi_reg           <= axi_err_valid[slice];
          maint_done_reg    <= maint_done[slice];
        end
      end

      always @(posedge clk) begin
        data_addr_reg     <= data_err_addr[slice*LINE_ADDR_W+:LINE_ADDR_W];
        data_word_reg     <= data_err_word[slice*WORD_IDX_W+:WORD_IDX_W];
        data_syndrome_reg <= data_err_syndrome[slice*CHECK_W+:CHECK_W];
        data_double_reg   <= data_err_double[slice];
        axi_addr_reg      <= axi_err_addr[slice*BYTE_ADDR_W+:BYTE_ADDR_W];
        tag_set_reg       <= tag_err_set[slice*SET_W+:SET_W];
        tag_way_reg       <= tag_err_way[slice*WAY_W+:WAY_W];
        dir_set_reg       <= dir_err_set[slice*SET_W+:SET_W];
        dir_way_reg       <= dir_err_way[slice*WAY_W+:WAY_W];
        dir_addr_reg      <= dir_err_addr[slice*LINE_ADDR_W+:LINE_ADDR_W];
        tag_syndrome_reg  <= tag_err_syndrome[slice*SYNDROME_W+:SYNDROME_W];
        dir_syndrome_reg  <= dir_err_syndrome[slice*SYNDROME_W+:SYNDROME_W];
        data_index_reg    <= data_err_index[slice*INDEX_W+:INDEX_W];
      end

      assign data_ue = data_event_reg && data_double_reg;
      assign event_count = {2'b00, tag_ce_reg || tag_ue_reg} + {2'b00, dir_ce_reg || dir_ue_reg} +
          {2'b00, data_event_reg} + {2'b00, axi_reg};
      assign any_event = (event_count != 3'd0);
      assign clear = info_clear_write && slice_hit[slice];

      // Set causes; a new event in the clearing cycle keeps its bit
      always @* begin
        cause_next = cause_reg;
        if (cause_clear_write && slice_hit[slice]) begin
          cause_next = cause_reg & ~s_apb_pwdata[CAUSES-1:0];
        end
        cause_next[`BBL_IRQ_CORRECTED] = cause_next[`BBL_IRQ_CORRECTED] || tag_ce_reg ||
            dir_ce_reg || (data_event_reg && (data_ce_count_reg != {ERR_COUNT_W{1'b0}}));
        cause_next[`BBL_IRQ_UNCORRECTABLE] = cause_next[`BBL_IRQ_UNCORRECTABLE] || data_ue;
        cause_next[`BBL_IRQ_FATAL] = cause_next[`BBL_IRQ_FATAL] || tag_ue_reg || dir_ue_reg;
        cause_next[`BBL_IRQ_AXI] = cause_next[`BBL_IRQ_AXI] || axi_reg;
        cause_next[`BBL_IRQ_MAINT_DONE] = cause_next[`BBL_IRQ_MAINT_DONE] || maint_done_reg;
      end

      assign irq_status[slice] = |(cause_reg & irq_enable_reg);

      // Log the worst event of the cycle: fatal, then uncorrectable, then corrected
      always @* begin
        valid_next    = valid_reg && !clear;
        overflow_next = overflow_reg && !clear;
        addr_next     = addr_reg;
        array_next    = array_reg;
        unc_next      = unc_reg;
        fatal_next    = fatal_reg;
        syndrome_next = syndrome_reg;
        word_next     = word_reg;
        loc_set_next  = loc_set_reg;
        loc_way_next  = loc_way_reg;
        if (any_event) begin
          if (valid_next) begin
            overflow_next = 1'b1;
          end else begin
            valid_next    = 1'b1;
            overflow_next = (event_count > 3'd1);
            addr_next     = {BYTE_ADDR_W{1'b0}};
            syndrome_next = {SYNDROME_W{1'b0}};
            word_next     = {WORD_IDX_W{1'b0}};
            loc_set_next  = {SET_W{1'b0}};
            loc_way_next  = {WAY_W{1'b0}};
            unc_next      = 1'b1;
            fatal_next    = 1'b0;
            if (dir_ue_reg) begin
              array_next    = ARRAY_DIR;
              fatal_next    = 1'b1;
              addr_next     = {dir_addr_reg, {LINE_OFFSET_W{1'b0}}};
              syndrome_next = dir_syndrome_reg;
              loc_set_next  = dir_set_reg;
              loc_way_next  = dir_way_reg;
            end else if (tag_ue_reg) begin
              array_next    = ARRAY_TAG;
              fatal_next    = 1'b1;
              syndrome_next = tag_syndrome_reg;
              loc_set_next  = tag_set_reg;
              loc_way_next  = tag_way_reg;
            end else if (data_ue || (data_event_reg && !axi_reg)) begin
              array_next    = ARRAY_DATA;
              unc_next      = data_double_reg;
              addr_next     = {data_addr_reg, data_word_reg, {WORD_OFFSET_W{1'b0}}};
              syndrome_next = {{(SYNDROME_W - CHECK_W) {1'b0}}, data_syndrome_reg};
              word_next     = data_word_reg;
              loc_set_next  = data_index_reg[INDEX_W-1:WAY_W];
              loc_way_next  = data_index_reg[WAY_W-1:0];
            end else if (axi_reg) begin
              array_next = ARRAY_AXI;
              addr_next  = axi_addr_reg;
            end else if (dir_ce_reg) begin
              array_next    = ARRAY_DIR;
              unc_next      = 1'b0;
              addr_next     = {dir_addr_reg, {LINE_OFFSET_W{1'b0}}};
              syndrome_next = dir_syndrome_reg;
              loc_set_next  = dir_set_reg;
              loc_way_next  = dir_way_reg;
            end else begin
              array_next    = ARRAY_TAG;
              unc_next   = 1'b0;
              syndrome_next = tag_syndrome_reg;
              loc_set_next  = tag_set_reg;
              loc_way_next  = tag_way_reg;
            end
          end
        end
      end

      // Count errors in words, saturating
      assign ce_incr = {1'b0, data_ce_count_reg} + {{ERR_COUNT_W{1'b0}}, tag_ce_reg} +
          {{ERR_COUNT_W{1'b0}}, dir_ce_reg};
      assign ue_incr = {1'b0, data_ue_count_reg} + {{ERR_COUNT_W{1'b0}}, tag_ue_reg} +
          {{ERR_COUNT_W{1'b0}}, dir_ue_reg};
      assign ce_sum = {1'b0, ce_reg} + {{(COUNT_W + 1 - INCR_W) {1'b0}}, ce_incr};
      assign ue_sum = {1'b0, ue_reg} + {{(COUNT_W + 1 - INCR_W) {1'b0}}, ue_incr};

      always @(posedge clk) begin
        if (rst) begin
          valid_reg         <= 1'b0;
          overflow_reg      <= 1'b0;
          addr_reg          <= {BYTE_ADDR_W{1'b0}};
          array_reg         <= {ARRAY_W{1'b0}};
          unc_reg           <= 1'b0;
          fatal_reg         <= 1'b0;
          syndrome_reg      <= {SYNDROME_W{1'b0}};
          word_reg          <= {WORD_IDX_W{1'b0}};
          loc_set_reg       <= {SET_W{1'b0}};
          loc_way_reg       <= {WAY_W{1'b0}};
          cause_reg         <= {CAUSES{1'b0}};
          ce_reg            <= {COUNT_W{1'b0}};
          ue_reg            <= {COUNT_W{1'b0}};
          illegal_count_reg <= {COUNT_W{1'b0}};
        end else begin
          valid_reg    <= valid_next;
          overflow_reg <= overflow_next;
          addr_reg     <= addr_next;
          array_reg    <= array_next;
          unc_reg      <= unc_next;
          fatal_reg    <= fatal_next;
          syndrome_reg <= syndrome_next;
          word_reg     <= word_next;
          loc_set_reg  <= loc_set_next;
          loc_way_reg  <= loc_way_next;
          cause_reg    <= cause_next;
          ce_reg       <= ce_sum[COUNT_W] ? {COUNT_W{1'b1}} : ce_sum[COUNT_W-1:0];
          ue_reg       <= ue_sum[COUNT_W] ? {COUNT_W{1'b1}} : ue_sum[COUNT_W-1:0];
          if (illegal_reg && !(&illegal_count_reg)) begin
            illegal_count_reg <= illegal_count_reg + 1'b1;
          end
        end
      end

      // Read this slice's block
      always @* begin
        block_data   = {DATA_W{1'b0}};
        block_mapped = 1'b1;
        case (slice_offset)
          `BBL_SREG_STATUS:        block_data[BUSY_W-1:0] = busy_reg;
          `BBL_SREG_ERR_ADDR_LO:   block_data = addr_reg[DATA_W-1:0];
          `BBL_SREG_ERR_ADDR_HI:   block_data[ADDR_HI_W-1:0] = addr_reg[BYTE_ADDR_W-1:DATA_W];
          `BBL_SREG_ERR_INFO: begin
            block_data[INFO_VALID_BIT] = valid_reg;
            block_data[INFO_OVERFLOW_BIT] = overflow_reg;
            block_data[INFO_ARRAY_LSB+:ARRAY_W] = array_reg;
            block_data[INFO_UNC_BIT] = unc_reg;
            block_data[INFO_FATAL_BIT] = fatal_reg;
            block_data[INFO_SYNDROME_LSB+:SYNDROME_W] = syndrome_reg;
            block_data[INFO_WORD_LSB+:WORD_IDX_W] = word_reg;
          end
          `BBL_SREG_CE_COUNT:      block_data[COUNT_W-1:0] = ce_reg;
          `BBL_SREG_UE_COUNT:      block_data[COUNT_W-1:0] = ue_reg;
          `BBL_SREG_ILLEGAL_COUNT: block_data[COUNT_W-1:0] = illegal_count_reg;
          `BBL_SREG_IRQ_CAUSE:     block_data[CAUSES-1:0] = cause_reg;
          `BBL_SREG_ERR_LOC: begin
            block_data[SET_W-1:0] = loc_set_reg;
            block_data[`BBL_LOC_WAY_LSB+:WAY_W] = loc_way_reg;
          end
          default: begin
            block_data   = counter_data;
            block_mapped = counter_mapped;
          end
        endcase
      end

      // Per-class counters
      bbl_class_counters #(
          .COUNT_W (COUNT_W),
          .OFFSET_W(SLICE_OFFSET_W)
      ) counters (
          .clk         (clk),
          .rst         (rst),
          .class_map   (class_map_reg),
          .freeze      (freeze_reg),
          .clear       (clear_reg),
          .count_lookup(count_lookup[slice]),
          .count_retry (count_retry[slice]),
          .count_src   (count_src[slice*AGENT_W+:AGENT_W]),
          .count_hit   (count_hit[slice]),
          .fwd_valid   (fwd_valid[slice]),
          .fwd_header  (fwd_header[slice*HDR_W+:HDR_W]),
          .rsp_valid   (rsp_valid[2*slice+:2]),
          .rsp_header  (rsp_header[2*slice*HDR_W+:2*HDR_W]),
          .rsp_poison  (rsp_poison[2*slice*HALF+:2*HALF]),
          .read_offset (slice_offset),
          .read_data   (counter_data),
          .read_mapped (counter_mapped)
      );

      assign slice_data[slice*DATA_W+:DATA_W] = block_data;
      assign slice_mapped[slice] = block_mapped;
    end
  endgenerate

  // Drive the fields
  assign class_map = class_map_reg;
  assign weights   = weights_reg;
  assign quotas    = quotas_reg;
  assign ways_cpu  = ways_cpu_reg;
  assign ways_cu   = ways_cu_reg;
  assign ways_acc  = ways_acc_reg;

endmodule
