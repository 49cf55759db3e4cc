// Register block testbench

`include "bbl_defs.vh"

module tb_regs #(
    parameter int AMO_EN  = 1,
    parameter int ACC_EN  = 1,
    parameter int PRED_EN = 1
);

  localparam SLICES = `BBL_SLICES;
  localparam ADDR_W = `BBL_APB_ADDR_W;
  localparam DATA_W = `BBL_APB_DATA_W;
  localparam STRB_W = DATA_W / 8;
  localparam SETS = 512;
  localparam SET_W = $clog2(SETS);
  localparam WAYS = 16;
  localparam WAY_W = 4;
  localparam INDEX_W = SET_W + WAY_W;
  localparam AGENTS = `BBL_AGENTS;
  localparam CLASSES = `BBL_CLASSES;
  localparam EVENTS = `BBL_CNT_EVENTS;
  localparam WEIGHT_W = `BBL_WEIGHT_W;
  localparam QUOTA_W = `BBL_QUOTA_W;
  localparam BUSY_W = `BBL_TSB_IDX_W + 1;
  localparam ERR_COUNT_W = $clog2(`BBL_WORDS + 1);
  localparam LINE_ADDR_W = `BBL_LINE_ADDR_W;
  localparam WORD_IDX_W = `BBL_WORD_IDX_W;
  localparam CHECK_W = `BBL_ECC_WORD_CHECK;
  localparam BYTE_ADDR_W = `BBL_ADDR_W;
  localparam HDR_W = `BBL_HDR_W;
  localparam HALF = `BBL_HALF_WORDS;
  localparam SMALL_COUNT_W = 6;
  localparam longint CYCLE_LIMIT = 400000;

  // Writable bits of the global registers
  localparam logic [DATA_W-1:0] CTRL_MASK = 32'h0000_0001;
  localparam logic [DATA_W-1:0] WEIGHTS_MASK = 32'h00FF_FFFF;
  localparam logic [DATA_W-1:0] QUOTAS_MASK = 32'h003F_3F3F;
  localparam logic [DATA_W-1:0] WAYS_MASK = 32'h0000_FFFF;
  localparam logic [DATA_W-1:0] IRQ_ENABLE_MASK = 32'h0000_001F;
  localparam logic [DATA_W-1:0] INJECT_MASK = 32'h000F_7F3F;
  localparam logic [DATA_W-1:0] ADDR_HI_MASK = 32'h0000_00FF;

  // Error log fields
  localparam INFO_VALID = 0;
  localparam INFO_OVERFLOW = 1;
  localparam INFO_ARRAY = 2;
  localparam INFO_UNC = 4;
  localparam INFO_FATAL = 5;
  localparam INFO_SYNDROME = 8;
  localparam INFO_WORD = 16;

  // Interrupt causes
  localparam CAUSE_CORRECTED = 1;
  localparam CAUSE_UNCORRECTABLE = 2;
  localparam CAUSE_FATAL = 4;
  localparam CAUSE_AXI = 8;
  localparam CAUSE_MAINT_DONE = 16;

  // Injection fields
  localparam INJ_ARMED = 32'h20;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  logic s_apb_psel = 1'b0;
  logic s_apb_penable = 1'b0;
  logic s_apb_pwrite = 1'b0;
  logic [ADDR_W-1:0] s_apb_paddr = '0;
  logic [DATA_W-1:0] s_apb_pwdata = '0;
  logic [STRB_W-1:0] s_apb_pstrb = '0;
  logic [DATA_W-1:0] s_apb_prdata;
  logic s_apb_pready;
  logic s_apb_pslverr;
  logic irq;
  logic [DATA_W-1:0] small_prdata;
  logic small_pready;
  logic small_pslverr;
  logic small_irq;

  logic [2*AGENTS-1:0] class_map;
  logic [CLASSES*WEIGHT_W-1:0] weights;
  logic [CLASSES*QUOTA_W-1:0] quotas;
  logic [WAYS-1:0] ways_cpu;
  logic [WAYS-1:0] ways_cu;
  logic [WAYS-1:0] ways_acc;

  logic [SLICES*BUSY_W-1:0] tsb_busy_count = '0;
  logic [SLICES-1:0] illegal_pulse = '0;
  logic [SLICES-1:0] tag_ce_pulse = '0;
  logic [SLICES-1:0] tag_ue_pulse = '0;
  logic [SLICES-1:0] dir_ce_pulse = '0;
  logic [SLICES-1:0] dir_ue_pulse = '0;
  logic [SLICES-1:0] data_ce_pulse = '0;
  logic [SLICES-1:0] data_ue_pulse = '0;
  logic [SLICES*ERR_COUNT_W-1:0] data_ce_count = '0;
  logic [SLICES*ERR_COUNT_W-1:0] data_ue_count = '0;
  logic [SLICES*LINE_ADDR_W-1:0] data_err_addr = '0;
  logic [SLICES*WORD_IDX_W-1:0] data_err_word = '0;
  logic [SLICES*CHECK_W-1:0] data_err_syndrome = '0;
  logic [SLICES-1:0] data_err_double = '0;
  logic [SLICES-1:0] axi_err_valid = '0;
  logic [SLICES*BYTE_ADDR_W-1:0] axi_err_addr = '0;
  logic [SLICES*SET_W-1:0] tag_err_set = '0;
  logic [SLICES*WAY_W-1:0] tag_err_way = '0;
  logic [SLICES*SET_W-1:0] dir_err_set = '0;
  logic [SLICES*WAY_W-1:0] dir_err_way = '0;
  logic [SLICES*LINE_ADDR_W-1:0] dir_err_addr = '0;
  logic [SLICES*INDEX_W-1:0] data_err_index = '0;
  logic [SLICES*`BBL_SYNDROME_W-1:0] tag_err_syndrome = '0;
  logic [SLICES*`BBL_SYNDROME_W-1:0] dir_err_syndrome = '0;

  logic [SLICES-1:0] inject_armed;
  logic [`BBL_ARRAY_W-1:0] inject_array;
  logic inject_double;
  logic [`BBL_INJ_BIT_W-1:0] inject_bit;
  logic [WORD_IDX_W-1:0] inject_word;
  logic [SLICES-1:0] inject_applied = '0;

  logic [SLICES-1:0] maint_start;
  logic [`BBL_MAINT_OP_W-1:0] maint_op;
  logic [LINE_ADDR_W-1:0] maint_base;
  logic [LINE_ADDR_W-1:0] maint_last;
  logic [SLICES-1:0] maint_busy = '0;
  logic [SLICES-1:0] maint_done = '0;

  logic [SLICES-1:0] count_lookup = '0;
  logic [SLICES-1:0] count_retry = '0;
  logic [SLICES*`BBL_AGENT_W-1:0] count_src = '0;
  logic [SLICES-1:0] count_hit = '0;
  logic [SLICES-1:0] fwd_valid = '0;
  logic [SLICES*HDR_W-1:0] fwd_header = '0;
  logic [2*SLICES-1:0] rsp_valid = '0;
  logic [2*SLICES*HDR_W-1:0] rsp_header = '0;
  logic [2*SLICES*HALF-1:0] rsp_poison = '0;

  bbl_regs #(
      .SETS   (SETS),
      .AMO_EN (AMO_EN),
      .ACC_EN (ACC_EN),
      .PRED_EN(PRED_EN)
  ) dut (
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
      .data_err_index   (data_err_index),
      .tag_err_syndrome (tag_err_syndrome),
      .dir_err_syndrome (dir_err_syndrome),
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
      .fwd_valid        (fwd_valid),
      .fwd_header       (fwd_header),
      .rsp_valid        (rsp_valid),
      .rsp_header       (rsp_header),
      .rsp_poison       (rsp_poison)
  );

  // Narrow counters, to reach saturation in a short test
  bbl_regs #(
      .SETS   (SETS),
      .COUNT_W(SMALL_COUNT_W),
      .AMO_EN (AMO_EN),
      .ACC_EN (ACC_EN),
      .PRED_EN(PRED_EN)
  ) dut_small (
      .clk              (clk),
      .rst              (rst),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_prdata     (small_prdata),
      .s_apb_pready     (small_pready),
      .s_apb_pslverr    (small_pslverr),
      .irq              (small_irq),
      .class_map        (),
      .weights          (),
      .quotas           (),
      .ways_cpu         (),
      .ways_cu          (),
      .ways_acc         (),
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
      .data_err_index   (data_err_index),
      .tag_err_syndrome (tag_err_syndrome),
      .dir_err_syndrome (dir_err_syndrome),
      .inject_armed     (),
      .inject_array     (),
      .inject_double    (),
      .inject_bit       (),
      .inject_word      (),
      .inject_applied   (inject_applied),
      .maint_start      (),
      .maint_op         (),
      .maint_base       (),
      .maint_last       (),
      .maint_busy       (maint_busy),
      .maint_done       (maint_done),
      .count_lookup     (count_lookup),
      .count_retry      (count_retry),
      .count_src        (count_src),
      .count_hit        (count_hit),
      .fwd_valid        (fwd_valid),
      .fwd_header       (fwd_header),
      .rsp_valid        (rsp_valid),
      .rsp_header       (rsp_header),
      .rsp_poison       (rsp_poison)
  );

  // Reference copy of the writable registers
  logic [DATA_W-1:0] model_ctrl;
  logic [DATA_W-1:0] model_class_map;
  logic [DATA_W-1:0] model_weights;
  logic [DATA_W-1:0] model_quotas;
  logic [DATA_W-1:0] model_ways[3];
  logic [DATA_W-1:0] model_irq_enable;
  logic [DATA_W-1:0] model_inject;
  logic [DATA_W-1:0] model_cnt_ctrl;
  logic [DATA_W-1:0] model_maint[4];
  logic [DATA_W-1:0] model_cause[SLICES];
  logic [SLICES-1:0] model_maint_done;
  longint model_ce[SLICES];
  longint model_ue[SLICES];
  longint model_illegal[SLICES];
  longint model_count[SLICES][CLASSES][EVENTS];

  longint cycle = 0;
  int errors = 0;
  int passed = 0;
  int failed = 0;
  int test_errors_start;
  string test_name;
  logic [DATA_W-1:0] small_last;
  logic small_last_slverr;

  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) begin
      $fatal(1, "watchdog: test %s hung", test_name);
    end
  end

  function automatic void error(string text);
    errors++;
    $display("[%0t] ERROR %s: %s", $time, test_name, text);
  endfunction

  function automatic logic [DATA_W-1:0] strobe_mask(logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] mask;
    for (int lane = 0; lane < STRB_W; lane++) begin
      mask[lane*8+:8] = {8{strb[lane]}};
    end
    return mask;
  endfunction

  function automatic logic [ADDR_W-1:0] slice_reg(int slice, logic [7:0] offset);
    return ADDR_W'(`BBL_REG_SLICE_BASE + slice * `BBL_REG_SLICE_STRIDE + offset);
  endfunction

  function automatic logic [ADDR_W-1:0] counter_reg(int slice, int class_index, int index);
    return ADDR_W'(`BBL_REG_SLICE_BASE + slice * `BBL_REG_SLICE_STRIDE + `BBL_SREG_COUNTERS +
                   class_index * `BBL_SREG_CLASS_STRIDE + 4 * index);
  endfunction

  // One APB transfer; outputs are sampled late in the access phase
  task automatic apb(input logic write, input logic [ADDR_W-1:0] addr,
                     input logic [DATA_W-1:0] wdata, input logic [STRB_W-1:0] strb,
                     output logic [DATA_W-1:0] rdata, output logic slverr);
    @(negedge clk);
    s_apb_psel    = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = write;
    s_apb_paddr   = addr;
    s_apb_pwdata  = wdata;
    s_apb_pstrb   = write ? strb : '0;
    @(negedge clk);
    s_apb_penable = 1'b1;
    #1;
    if (!s_apb_pready) begin
      error($sformatf("wait state on %h", addr));
    end
    rdata = s_apb_prdata;
    slverr = s_apb_pslverr;
    small_last = small_prdata;
    small_last_slverr = small_pslverr;
    @(negedge clk);
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
  endtask

  task automatic write_reg(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                           input logic [STRB_W-1:0] strb = '1);
    logic [DATA_W-1:0] rdata;
    logic slverr;
    apb(1'b1, addr, data, strb, rdata, slverr);
    if (slverr) begin
      error($sformatf("pslverr on write to mapped %h", addr));
    end
  endtask

  task automatic check_reg(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] want,
                           input string name);
    logic [DATA_W-1:0] rdata;
    logic slverr;
    apb(1'b0, addr, '0, '0, rdata, slverr);
    if (slverr) begin
      error($sformatf("pslverr on read of %s", name));
    end
    if (rdata !== want) begin
      error($sformatf("%s reads %h, expected %h", name, rdata, want));
    end
  endtask

  // Apply a write to the reference copy
  function automatic logic [DATA_W-1:0] merged(logic [DATA_W-1:0] old_value,
                                               logic [DATA_W-1:0] data, logic [STRB_W-1:0] strb,
                                               logic [DATA_W-1:0] writable);
    logic [DATA_W-1:0] mask;
    mask = strobe_mask(strb) & writable;
    return (old_value & ~mask) | (data & mask);
  endfunction

  function automatic logic [DATA_W-1:0] fold_class_map(logic [DATA_W-1:0] value);
    for (int agent = 0; agent < AGENTS; agent++) begin
      if (value[2*agent+:2] == 2'd3) begin
        value[2*agent+:2] = `BBL_CLASS_ACC;
      end
    end
    return value;
  endfunction

  function automatic int class_of(int agent);
    return int'(model_class_map[2*agent+:2]);
  endfunction

  task automatic reset_model();
    model_ctrl = 32'h1;
    model_class_map = `BBL_CLASS_MAP_RESET;
    model_weights = `BBL_WEIGHTS_RESET;
    model_quotas = `BBL_QUOTAS_RESET;
    foreach (model_ways[index]) model_ways[index] = `BBL_WAYS_RESET;
    model_irq_enable = `BBL_IRQ_ENABLE_RESET;
    model_inject = '0;
    model_cnt_ctrl = '0;
    foreach (model_maint[index]) model_maint[index] = '0;
    model_maint_done = '0;
    foreach (model_ce[slice]) begin
      model_ce[slice] = 0;
      model_ue[slice] = 0;
      model_illegal[slice] = 0;
      model_cause[slice] = '0;
      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        for (int index = 0; index < EVENTS; index++) begin
          model_count[slice][class_index][index] = 0;
        end
      end
    end
  endtask

  function automatic logic [DATA_W-1:0] model_irq_status();
    logic [DATA_W-1:0] value;
    value = '0;
    for (int slice = 0; slice < SLICES; slice++) begin
      value[slice] = |(model_cause[slice] & model_irq_enable);
    end
    return value;
  endfunction

  // Expected BUILD value of this build
  function automatic logic [DATA_W-1:0] build_value();
    logic [DATA_W-1:0] value;
    value = '0;
    value[`BBL_BUILD_AMO_BIT] = (AMO_EN != 0);
    value[`BBL_BUILD_ACC_BIT] = (ACC_EN != 0);
    value[`BBL_BUILD_PRED_BIT] = (PRED_EN != 0);
    value[`BBL_BUILD_MINOR_MSB:`BBL_BUILD_MINOR_LSB] = `BBL_RELEASE_MINOR;
    value[`BBL_BUILD_MAJOR_MSB:`BBL_BUILD_MAJOR_LSB] = `BBL_RELEASE_MAJOR;
    return value;
  endfunction

  task automatic check_globals();
    check_reg(`BBL_REG_ID, `BBL_ID_VALUE, "ID");
    check_reg(`BBL_REG_CTRL, model_ctrl, "CTRL");
    check_reg(`BBL_REG_CLASS_MAP, model_class_map, "CLASS_MAP");
    check_reg(`BBL_REG_WEIGHTS, model_weights, "WEIGHTS");
    check_reg(`BBL_REG_QUOTAS, model_quotas, "QUOTAS");
    check_reg(`BBL_REG_WAYS_CPU, model_ways[0], "WAYS_CPU");
    check_reg(`BBL_REG_WAYS_CU, model_ways[1], "WAYS_CU");
    check_reg(`BBL_REG_WAYS_ACC, model_ways[2], "WAYS_ACC");
    check_reg(`BBL_REG_IRQ_STATUS, model_irq_status(), "IRQ_STATUS");
    check_reg(`BBL_REG_ERR_INJECT, model_inject, "ERR_INJECT");
    check_reg(`BBL_REG_IRQ_ENABLE, model_irq_enable, "IRQ_ENABLE");
    check_reg(`BBL_REG_CNT_CTRL, model_cnt_ctrl, "CNT_CTRL");
    check_reg(`BBL_REG_MAINT_BASE_L, model_maint[0], "MAINT_BASE_L");
    check_reg(`BBL_REG_MAINT_BASE_H, model_maint[1], "MAINT_BASE_H");
    check_reg(`BBL_REG_MAINT_LAST_L, model_maint[2], "MAINT_LAST_L");
    check_reg(`BBL_REG_MAINT_LAST_H, model_maint[3], "MAINT_LAST_H");
    check_reg(`BBL_REG_MAINT_CMD, '0, "MAINT_CMD");
    check_reg(`BBL_REG_MAINT_STATUS, {24'd0, model_maint_done, maint_busy}, "MAINT_STATUS");
    check_reg(`BBL_REG_BUILD, build_value(), "BUILD");
  endtask

  // Compare the field outputs with the reference copy
  task automatic check_fields();
    logic [CLASSES*WEIGHT_W-1:0] want_weights;
    logic [ CLASSES*QUOTA_W-1:0] want_quotas;
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      want_weights[class_index*WEIGHT_W+:WEIGHT_W] = model_weights[class_index*8+:WEIGHT_W];
      want_quotas[class_index*QUOTA_W+:QUOTA_W] = model_quotas[class_index*8+:QUOTA_W];
    end
    if (class_map !== model_class_map || weights !== want_weights || quotas !== want_quotas ||
        ways_cpu !== model_ways[0][WAYS-1:0] || ways_cu !== model_ways[1][WAYS-1:0] ||
        ways_acc !== model_ways[2][WAYS-1:0]) begin
      error("register field outputs differ from the programmed values");
    end
  endtask

  // Drive slice events for one cycle, with the location of array errors
  task automatic pulse(input int slice, input string kind, input int count = 1,
                       input logic [LINE_ADDR_W-1:0] line = '0, input int word = 0,
                       input int syndrome = 0, input logic [BYTE_ADDR_W-1:0] addr = '0,
                       input int set = 0, input int way = 0);
    @(negedge clk);
    case (kind)
      "illegal": illegal_pulse[slice] = 1'b1;
      "tag_ce", "tag_ue": begin
        if (kind == "tag_ce") tag_ce_pulse[slice] = 1'b1;
        else tag_ue_pulse[slice] = 1'b1;
        tag_err_set[slice*SET_W+:SET_W] = SET_W'(set);
        tag_err_way[slice*WAY_W+:WAY_W] = WAY_W'(way);
        tag_err_syndrome[slice*8+:8] = 8'(syndrome);
      end
      "dir_ce", "dir_ue": begin
        if (kind == "dir_ce") dir_ce_pulse[slice] = 1'b1;
        else dir_ue_pulse[slice] = 1'b1;
        dir_err_set[slice*SET_W+:SET_W] = SET_W'(set);
        dir_err_way[slice*WAY_W+:WAY_W] = WAY_W'(way);
        dir_err_addr[slice*LINE_ADDR_W+:LINE_ADDR_W] = line;
        dir_err_syndrome[slice*8+:8] = 8'(syndrome);
      end
      "data_ce", "data_ue": begin
        if (kind == "data_ce") begin
          data_ce_pulse[slice] = 1'b1;
          data_ce_count[slice*ERR_COUNT_W+:ERR_COUNT_W] = ERR_COUNT_W'(count);
        end else begin
          data_ue_pulse[slice] = 1'b1;
          data_ue_count[slice*ERR_COUNT_W+:ERR_COUNT_W] = ERR_COUNT_W'(count);
          data_err_double[slice] = 1'b1;
        end
        data_err_addr[slice*LINE_ADDR_W+:LINE_ADDR_W] = line;
        data_err_word[slice*WORD_IDX_W+:WORD_IDX_W] = WORD_IDX_W'(word);
        data_err_syndrome[slice*CHECK_W+:CHECK_W] = CHECK_W'(syndrome);
        data_err_index[slice*INDEX_W+:INDEX_W] = {SET_W'(set), WAY_W'(way)};
      end
      "axi": begin
        axi_err_valid[slice] = 1'b1;
        axi_err_addr[slice*BYTE_ADDR_W+:BYTE_ADDR_W] = addr;
      end
      default:   error({"unknown event ", kind});
    endcase
    @(negedge clk);
    illegal_pulse = '0;
    tag_ce_pulse = '0;
    tag_ue_pulse = '0;
    dir_ce_pulse = '0;
    dir_ue_pulse = '0;
    data_ce_pulse = '0;
    data_ue_pulse = '0;
    data_ce_count = '0;
    data_ue_count = '0;
    data_err_double = '0;
    axi_err_valid = '0;
  endtask

  // The cause bits that an event kind sets
  function automatic int cause_of(string kind);
    case (kind)
      "tag_ce", "dir_ce", "data_ce": return CAUSE_CORRECTED;
      "data_ue": return CAUSE_UNCORRECTABLE;
      "tag_ue", "dir_ue": return CAUSE_FATAL;
      "axi": return CAUSE_AXI;
      default: return 0;
    endcase
  endfunction

  // Expected counts and causes of one event
  function automatic void count_event(int slice, string kind, int count);
    case (kind)
      "illegal": model_illegal[slice]++;
      "tag_ce", "dir_ce": model_ce[slice]++;
      "data_ce": model_ce[slice] += count;
      "data_ue": model_ue[slice] += count;
      "tag_ue", "dir_ue": model_ue[slice]++;
      default: ;
    endcase
    model_cause[slice] |= cause_of(kind);
  endfunction

  task automatic check_log(input int slice, input logic valid, input logic overflow,
                           input int array, input logic unc, input logic fatal, input int syndrome,
                           input int word, input logic [BYTE_ADDR_W-1:0] addr, input int set = 0,
                           input int way = 0);
    logic [DATA_W-1:0] info;
    info = '0;
    info[INFO_VALID] = valid;
    info[INFO_OVERFLOW] = overflow;
    info[INFO_ARRAY+:2] = 2'(array);
    info[INFO_UNC] = unc;
    info[INFO_FATAL] = fatal;
    info[INFO_SYNDROME+:8] = 8'(syndrome);
    info[INFO_WORD+:4] = 4'(word);
    repeat (2) @(negedge clk);
    check_reg(slice_reg(slice, `BBL_SREG_ERR_INFO), info, $sformatf("slice %0d ERR_INFO", slice));
    check_reg(slice_reg(slice, `BBL_SREG_ERR_ADDR_LO), addr[DATA_W-1:0], $sformatf(
              "slice %0d ERR_ADDR_LO", slice));
    check_reg(slice_reg(slice, `BBL_SREG_ERR_ADDR_HI), DATA_W'(addr[BYTE_ADDR_W-1:DATA_W]),
              $sformatf("slice %0d ERR_ADDR_HI", slice));
    check_reg(slice_reg(slice, `BBL_SREG_ERR_LOC), DATA_W'(set) | (DATA_W'(way) << 16), $sformatf(
              "slice %0d ERR_LOC", slice));
  endtask

  task automatic clear_log(input int slice);
    write_reg(slice_reg(slice, `BBL_SREG_ERR_INFO), 32'h1);
  endtask

  task automatic clear_causes(input int slice);
    write_reg(slice_reg(slice, `BBL_SREG_IRQ_CAUSE), 32'h1F);
    model_cause[slice] = '0;
  endtask

  task automatic check_causes();
    repeat (2) @(negedge clk);
    for (int slice = 0; slice < SLICES; slice++) begin
      check_reg(slice_reg(slice, `BBL_SREG_IRQ_CAUSE), model_cause[slice], $sformatf(
                "slice %0d IRQ_CAUSE", slice));
    end
    check_reg(`BBL_REG_IRQ_STATUS, model_irq_status(), "IRQ_STATUS");
    if (irq !== (model_ctrl[0] && (model_irq_status() != 0))) begin
      error($sformatf(
            "irq is %b with IRQ_STATUS %h and IRQ_EN %b", irq, model_irq_status(), model_ctrl[0]));
    end
  endtask

  task automatic check_counters();
    repeat (2) @(negedge clk);
    for (int slice = 0; slice < SLICES; slice++) begin
      check_reg(slice_reg(slice, `BBL_SREG_CE_COUNT), DATA_W'(model_ce[slice]), $sformatf(
                "slice %0d CE_COUNT", slice));
      check_reg(slice_reg(slice, `BBL_SREG_UE_COUNT), DATA_W'(model_ue[slice]), $sformatf(
                "slice %0d UE_COUNT", slice));
      check_reg(slice_reg(slice, `BBL_SREG_ILLEGAL_COUNT), DATA_W'(model_illegal[slice]), $sformatf(
                "slice %0d ILLEGAL_COUNT", slice));
    end
  endtask

  // Compare every class counter, and the narrow copy against its saturation
  task automatic check_class_counters();
    logic [DATA_W-1:0] rdata;
    logic slverr;
    longint small_max;
    small_max = (longint'(1) << SMALL_COUNT_W) - 1;
    repeat (3) @(negedge clk);
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        for (int index = 0; index < EVENTS; index++) begin
          longint want;
          longint want_small;
          want = model_count[slice][class_index][index];
          want_small = (want > small_max) ? small_max : want;
          apb(1'b0, counter_reg(slice, class_index, index), '0, '0, rdata, slverr);
          if (slverr || rdata !== DATA_W'(want)) begin
            error($sformatf(
                  "slice %0d class %0d counter %0d reads %0d (pslverr %b), expected %0d",
                  slice,
                  class_index,
                  index,
                  rdata,
                  slverr,
                  want
                  ));
          end
          if (small_last_slverr || small_last !== DATA_W'(want_small)) begin
            error($sformatf(
                  "narrow slice %0d class %0d counter %0d reads %0d, expected %0d",
                  slice,
                  class_index,
                  index,
                  small_last,
                  want_small
                  ));
          end
        end
      end
    end
  endtask

  // Link headers for counted traffic
  function automatic logic [HDR_W-1:0] header(logic [4:0] kind, int dst, int req, logic [15:0] mask,
                                              bit half);
    logic [HDR_W-1:0] value;
    value = '0;
    value[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] = kind;
    value[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB] = 5'd16;
    value[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB] = 5'(dst);
    value[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB] = 34'($urandom);
    value[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB] = mask;
    value[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB] = 4'(req);
    value[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB] = 5'($urandom);
    value[`BBL_HDR_HALF_BIT] = half;
    return value;
  endfunction

  task automatic idle_events();
    count_lookup = '0;
    count_retry = '0;
    count_hit = '0;
    fwd_valid = '0;
    rsp_valid = '0;
    rsp_poison = '0;
  endtask

  // A lookup or a replay in S4
  task automatic pipe_event(int slice, bit retry, int src, bit hit);
    @(negedge clk);
    count_lookup[slice] = !retry;
    count_retry[slice] = retry;
    count_src[slice*4+:4] = 4'(src);
    count_hit[slice] = hit;
    @(negedge clk);
    idle_events();
  endtask

  function automatic void count_pipe(int slice, bit retry, int src, bit hit);
    int class_index;
    class_index = class_of(src);
    if (retry) begin
      model_count[slice][class_index][`BBL_CNT_RETRIES]++;
    end else begin
      model_count[slice][class_index][`BBL_CNT_LOOKUPS]++;
      model_count[slice][class_index][hit?`BBL_CNT_HITS : `BBL_CNT_MISSES]++;
    end
  endfunction

  // A forward message of one or two flits
  task automatic forward_message(int slice, logic [4:0] kind, int req, logic [15:0] mask,
                                 bit with_data);
    bit low;
    bit high;
    low  = (mask[7:0] != 0);
    high = (mask[15:8] != 0);
    @(negedge clk);
    fwd_valid[slice] = 1'b1;
    fwd_header[slice*HDR_W+:HDR_W] = header(kind, $urandom % 16, req, mask, with_data && !low);
    if (with_data && low && high) begin
      @(negedge clk);
      fwd_valid[slice] = 1'b0;
      repeat ($urandom % 3) @(negedge clk);
      fwd_valid[slice] = 1'b1;
      fwd_header[slice*HDR_W+:HDR_W] = header(kind, $urandom % 16, req, mask, 1'b1);
    end
    @(negedge clk);
    idle_events();
    model_count[slice][class_of(req)][`BBL_CNT_FORWARDS]++;
  endtask

  // Response flits of one message on one link, with per-half poison
  task automatic response_message(int slice, int link, logic [4:0] kind, int dst, logic [15:0] mask,
                                  logic [15:0] poison);
    bit with_data;
    bit low;
    bit high;
    with_data = (kind != `BBL_RSP_ERR) && (kind != `BBL_RSP_NACK) && (kind != `BBL_RSP_WT);
    poison = poison & mask;
    low = (mask[7:0] != 0);
    high = (mask[15:8] != 0);
    @(negedge clk);
    rsp_valid[2*slice+link] = 1'b1;
    rsp_header[(2*slice+link)*HDR_W+:HDR_W] = header(kind, dst, dst, mask, with_data && !low);
    rsp_poison[(2*slice+link)*HALF+:HALF] = with_data ? (low ? poison[7:0] : poison[15:8]) : '0;
    if (with_data && low && high) begin
      @(negedge clk);
      rsp_valid[2*slice+link] = 1'b0;
      rsp_poison[(2*slice+link)*HALF+:HALF] = '0;
      repeat ($urandom % 3) @(negedge clk);
      rsp_valid[2*slice+link] = 1'b1;
      rsp_header[(2*slice+link)*HDR_W+:HDR_W] = header(kind, dst, dst, mask, 1'b1);
      rsp_poison[(2*slice+link)*HALF+:HALF] = poison[15:8];
    end
    @(negedge clk);
    idle_events();
    if (kind == `BBL_RSP_ERR || (with_data && ((poison & mask) != 0))) begin
      model_count[slice][class_of(dst)][`BBL_CNT_ERRORS]++;
    end
  endtask

  task automatic start_test(string name);
    test_name = name;
    test_errors_start = errors;
    $display("test %s: start", name);
  endtask

  task automatic finish_test();
    if (errors == test_errors_start) begin
      passed++;
      $display("test %s: pass", test_name);
    end else begin
      failed++;
      $display("test %s: FAIL (%0d errors)", test_name, errors - test_errors_start);
    end
  endtask

  // Slice side of a maintenance walk: busy for a set number of cycles, then done
  int maint_cycles = 0;
  int maint_left[SLICES];
  int maint_starts[SLICES];
  logic [`BBL_MAINT_OP_W-1:0] maint_start_op[SLICES];
  logic [LINE_ADDR_W-1:0] maint_start_base[SLICES];
  logic [LINE_ADDR_W-1:0] maint_start_last[SLICES];

  always @(posedge clk) begin
    for (int slice = 0; slice < SLICES; slice++) begin
      if (rst) begin
        maint_busy[slice] <= 1'b0;
        maint_done[slice] <= 1'b0;
        maint_left[slice] = 0;
      end else begin
        maint_done[slice] <= 1'b0;
        if (maint_start[slice]) begin
          maint_starts[slice]++;
          maint_start_op[slice]   = maint_op;
          maint_start_base[slice] = maint_base;
          maint_start_last[slice] = maint_last;
          if (maint_busy[slice]) begin
            error($sformatf("slice %0d started while busy", slice));
          end
          if (maint_cycles == 0) begin
            maint_done[slice] <= 1'b1;
          end else begin
            maint_busy[slice] <= 1'b1;
            maint_left[slice] = maint_cycles;
          end
        end else if (maint_busy[slice]) begin
          maint_left[slice]--;
          if (maint_left[slice] == 0) begin
            maint_busy[slice] <= 1'b0;
            maint_done[slice] <= 1'b1;
          end
        end
      end
    end
  end

  // A walk that ends sets DONE and the MAINT_DONE cause
  always @(posedge clk) begin
    if (!rst) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        if (maint_done[slice]) begin
          model_maint_done[slice] = 1'b1;
          model_cause[slice] |= CAUSE_MAINT_DONE;
        end
      end
    end
  end

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst = 1'b1;
    repeat (cycles) @(negedge clk);
    if (s_apb_pready) begin
      error("pready high in reset");
    end
    rst = 1'b0;
    reset_model();
  endtask

  // Tests
  task automatic test_reset_values();
    start_test("reset_values");
    $display("  %s: BUILD should read %h (AMO_EN %0d, ACC_EN %0d, PRED_EN %0d)", test_name,
             build_value(), AMO_EN, ACC_EN, PRED_EN);
    check_globals();
    check_fields();
    for (int slice = 0; slice < SLICES; slice++) begin
      check_reg(slice_reg(slice, `BBL_SREG_STATUS), '0, "STATUS");
      check_log(slice, 0, 0, 0, 0, 0, 0, 0, '0);
    end
    check_counters();
    check_causes();
    check_class_counters();
    if (irq) begin
      error("irq high after reset");
    end
    if (inject_armed !== '0 || maint_start !== '0) begin
      error("injection or maintenance started by reset");
    end
    finish_test();
  endtask

  task automatic test_read_write();
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    int pick;
    start_test("read_write");
    for (int step = 0; step < 400; step++) begin
      data = $urandom;
      strb = STRB_W'($urandom);
      pick = $urandom % 11;
      case (pick)
        0: begin
          write_reg(`BBL_REG_CTRL, data, strb);
          model_ctrl = merged(model_ctrl, data, strb, CTRL_MASK);
        end
        1: begin
          write_reg(`BBL_REG_CLASS_MAP, data, strb);
          model_class_map = fold_class_map(merged(model_class_map, data, strb, '1));
        end
        2: begin
          write_reg(`BBL_REG_WEIGHTS, data, strb);
          model_weights = merged(model_weights, data, strb, WEIGHTS_MASK);
        end
        3: begin
          write_reg(`BBL_REG_QUOTAS, data, strb);
          model_quotas = merged(model_quotas, data, strb, QUOTAS_MASK);
        end
        4: begin
          write_reg(`BBL_REG_IRQ_ENABLE, data, strb);
          model_irq_enable = merged(model_irq_enable, data, strb, IRQ_ENABLE_MASK);
        end
        5: begin
          write_reg(`BBL_REG_ERR_INJECT, data, strb);
          model_inject = merged(model_inject, data, strb, INJECT_MASK);
        end
        6: begin
          int index;
          index = $urandom % 4;
          write_reg(`BBL_REG_MAINT_BASE_L + 4 * index, data, strb);
          model_maint[index] =
              merged(model_maint[index], data, strb, (index % 2 == 0) ? '1 : ADDR_HI_MASK);
        end
        7: begin
          data[`BBL_CNT_CLEAR_BIT] = 1'b0;
          write_reg(`BBL_REG_CNT_CTRL, data, strb);
          model_cnt_ctrl = merged(model_cnt_ctrl, data, strb, 32'h1);
        end
        default: begin
          int index;
          index = $urandom % 3;
          write_reg(`BBL_REG_WAYS_CPU + 4 * index, data, strb);
          model_ways[index] = merged(model_ways[index], data, strb, WAYS_MASK);
        end
      endcase
      if (step % 100 == 99) begin
        $display("  %s: %0d writes", test_name, step + 1);
      end
    end
    check_globals();
    check_fields();

    // Leave the counters running and nothing armed
    write_reg(`BBL_REG_CNT_CTRL, 32'h0);
    model_cnt_ctrl = '0;
    write_reg(`BBL_REG_ERR_INJECT, 32'h0);
    model_inject = '0;
    check_globals();
    finish_test();
  endtask

  task automatic test_fields();
    logic [DATA_W-1:0] data;
    start_test("fields_and_strobes");
    for (int step = 0; step < 100; step++) begin
      logic [STRB_W-1:0] strb;
      int index;
      data  = $urandom;
      strb  = STRB_W'($urandom);
      index = $urandom % 3;
      write_reg(`BBL_REG_WAYS_CPU + 4 * index, data, strb);
      model_ways[index] = merged(model_ways[index], data, strb, WAYS_MASK);
      data = $urandom;
      strb = STRB_W'($urandom);
      write_reg(`BBL_REG_CLASS_MAP, data, strb);
      model_class_map = fold_class_map(merged(model_class_map, data, strb, '1));
      data = $urandom;
      write_reg(`BBL_REG_WEIGHTS, data, strb);
      model_weights = merged(model_weights, data, strb, WEIGHTS_MASK);
      data = $urandom;
      write_reg(`BBL_REG_QUOTAS, data, strb);
      model_quotas = merged(model_quotas, data, strb, QUOTAS_MASK);
      check_fields();
    end
    write_reg(`BBL_REG_CLASS_MAP, 32'hFFFF_FFFF);
    model_class_map = fold_class_map(32'hFFFF_FFFF);
    check_reg(`BBL_REG_CLASS_MAP, 32'hAAAA_AAAA, "CLASS_MAP with every class 3");
    write_reg(`BBL_REG_CLASS_MAP, `BBL_CLASS_MAP_RESET);
    model_class_map = `BBL_CLASS_MAP_RESET;
    check_globals();
    check_fields();
    finish_test();
  endtask

  task automatic test_read_only();
    start_test("read_only");
    write_reg(`BBL_REG_ID, 32'h1234_5678);
    write_reg(`BBL_REG_IRQ_STATUS, '1);
    write_reg(`BBL_REG_MAINT_STATUS, '1);
    write_reg(`BBL_REG_BUILD, ~build_value());
    for (int slice = 0; slice < SLICES; slice++) begin
      write_reg(slice_reg(slice, `BBL_SREG_STATUS), '1);
      write_reg(slice_reg(slice, `BBL_SREG_ERR_ADDR_LO), '1);
      write_reg(slice_reg(slice, `BBL_SREG_ERR_ADDR_HI), '1);
      write_reg(slice_reg(slice, `BBL_SREG_CE_COUNT), '1);
      write_reg(slice_reg(slice, `BBL_SREG_UE_COUNT), '1);
      write_reg(slice_reg(slice, `BBL_SREG_ILLEGAL_COUNT), '1);
      write_reg(slice_reg(slice, `BBL_SREG_ERR_INFO), 32'hFFFF_FFFE);
      write_reg(slice_reg(slice, `BBL_SREG_ERR_LOC), '1);
      write_reg(slice_reg(slice, `BBL_SREG_IRQ_CAUSE), 32'hFFFF_FFE0);
      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        write_reg(counter_reg(slice, class_index, $urandom % EVENTS), '1);
      end
      check_log(slice, 0, 0, 0, 0, 0, 0, 0, '0);
    end
    check_globals();
    check_counters();
    check_causes();
    check_class_counters();
    finish_test();
  endtask

  task automatic test_unmapped();
    logic [DATA_W-1:0] rdata;
    logic slverr;
    logic [ADDR_W-1:0] addr;
    logic [ADDR_W-1:0] mapped_addrs[$];
    int checked;
    int gaps;
    start_test("unmapped");
    checked = 0;
    gaps = 0;
    for (int offset = 0; offset <= 'h48; offset += 4) begin
      mapped_addrs.push_back(ADDR_W'(offset));
    end
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int offset = 0; offset <= 'h20; offset += 4) begin
        mapped_addrs.push_back(slice_reg(slice, 8'(offset)));
      end
      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        for (int index = 0; index < EVENTS; index++) begin
          mapped_addrs.push_back(counter_reg(slice, class_index, index));
        end
      end
    end
    for (int step = 0; step < 600; step++) begin
      bit is_mapped;
      if (step % 5 == 4) begin
        // Offsets inside the counter range that name no counter
        addr = counter_reg($urandom % SLICES, $urandom % CLASSES, EVENTS + $urandom % 2);
        gaps++;
      end else begin
        addr = ADDR_W'($urandom);
        if (step % 4 != 0) begin
          addr[1:0] = 2'b00;
        end
      end
      is_mapped = 0;
      foreach (mapped_addrs[index]) begin
        if (addr == mapped_addrs[index]) begin
          is_mapped = 1;
        end
      end
      if (is_mapped) begin
        continue;
      end
      apb(step % 2, addr, $urandom, '1, rdata, slverr);
      checked++;
      if (!slverr) begin
        error($sformatf("no pslverr at unmapped %h", addr));
      end
      if (step % 2 == 0 && rdata !== '0) begin
        error($sformatf("unmapped %h reads %h", addr, rdata));
      end
    end
    $display("  %s: %0d unmapped accesses, %0d in counter gaps", test_name, checked, gaps);
    check_globals();
    check_fields();
    check_counters();
    finish_test();
  endtask

  task automatic test_counters();
    start_test("counters");
    for (int step = 0; step < 200; step++) begin
      int slice;
      int count;
      slice = $urandom % SLICES;
      count = 1 + ($urandom % 16);
      case ($urandom % 6)
        0: begin
          pulse(slice, "illegal");
          model_illegal[slice]++;
        end
        1: begin
          pulse(slice, "tag_ce");
          model_ce[slice]++;
          model_cause[slice] |= CAUSE_CORRECTED;
        end
        2: begin
          pulse(slice, "dir_ce");
          model_ce[slice]++;
          model_cause[slice] |= CAUSE_CORRECTED;
        end
        3: begin
          pulse(slice, "data_ce", count);
          model_ce[slice] += count;
          model_cause[slice] |= CAUSE_CORRECTED;
        end
        4: begin
          pulse(slice, "data_ue", count);
          model_ue[slice] += count;
          model_cause[slice] |= CAUSE_UNCORRECTABLE;
        end
        default: begin
          pulse(slice, "tag_ue");
          model_ue[slice]++;
          model_cause[slice] |= CAUSE_FATAL;
        end
      endcase
    end
    check_counters();
    check_causes();
    for (int slice = 0; slice < SLICES; slice++) begin
      clear_log(slice);
      clear_causes(slice);
    end
    check_causes();
    finish_test();
  endtask

  task automatic test_saturation();
    logic [DATA_W-1:0] rdata;
    logic slverr;
    longint small_max;
    start_test("saturation");
    small_max = (longint'(1) << SMALL_COUNT_W) - 1;
    for (int step = 0; step < 8; step++) begin
      pulse(3, "data_ce", 16);
      model_ce[3] += 16;
    end
    for (int step = 0; step < 70; step++) begin
      pulse(3, "illegal");
      model_illegal[3]++;
    end
    repeat (2) @(negedge clk);
    apb(1'b0, slice_reg(3, `BBL_SREG_CE_COUNT), '0, '0, rdata, slverr);
    if (small_last !== DATA_W'(small_max)) begin
      error($sformatf("narrow CE_COUNT reads %0d, expected saturation at %0d", small_last, small_max
            ));
    end
    apb(1'b0, slice_reg(3, `BBL_SREG_ILLEGAL_COUNT), '0, '0, rdata, slverr);
    if (small_last !== DATA_W'(small_max)) begin
      error($sformatf("narrow ILLEGAL_COUNT reads %0d, expected %0d", small_last, small_max));
    end
    pulse(3, "illegal");
    model_illegal[3]++;
    repeat (2) @(negedge clk);
    apb(1'b0, slice_reg(3, `BBL_SREG_ILLEGAL_COUNT), '0, '0, rdata, slverr);
    if (small_last !== DATA_W'(small_max)) begin
      error("narrow ILLEGAL_COUNT moved after saturation");
    end
    check_counters();
    clear_log(3);
    clear_causes(3);
    finish_test();
  endtask

  task automatic test_error_log();
    logic [LINE_ADDR_W-1:0] line;
    logic [BYTE_ADDR_W-1:0] addr;
    int set;
    int way;
    start_test("error_log");
    write_reg(`BBL_REG_CTRL, 32'h0);
    model_ctrl = 0;
    for (int slice = 0; slice < SLICES; slice++) begin
      clear_log(slice);
      clear_causes(slice);
    end

    // Corrected data error, then a second one sets overflow only
    line = {$urandom, $urandom};
    set  = $urandom % SETS;
    way  = $urandom % WAYS;
    pulse(1, "data_ce", 1, line, 5, 7'h2A, '0, set, way);
    model_ce[1]++;
    check_log(1, 1, 0, 0, 0, 0, 8'h2A, 5, {line, 4'd5, 2'b00}, set, way);
    pulse(1, "data_ce", 2, ~line, 9, 7'h11, '0, set ^ 1, way ^ 1);
    model_ce[1] += 2;
    check_log(1, 1, 1, 0, 0, 0, 8'h2A, 5, {line, 4'd5, 2'b00}, set, way);
    clear_log(1);
    check_log(1, 0, 0, 0, 0, 0, 8'h2A, 5, {line, 4'd5, 2'b00}, set, way);

    // Memory error has no set or way
    addr = {$urandom, $urandom};
    addr[5:0] = '0;
    pulse(2, "axi", 1, '0, 0, 0, addr);
    check_log(2, 1, 0, 3, 1, 0, 0, 0, addr);
    clear_log(2);

    // Uncorrectable data error
    set = $urandom % SETS;
    way = $urandom % WAYS;
    pulse(0, "data_ue", 3, line, 12, 7'h7F, '0, set, way);
    model_ue[0] += 3;
    check_log(0, 1, 0, 0, 1, 0, 8'h7F, 12, {line, 4'd12, 2'b00}, set, way);
    clear_log(0);

    // A directory error logs its line, a tag error only its place
    set = $urandom % SETS;
    way = $urandom % WAYS;
    pulse(3, "dir_ue", 1, line, 0, 8'h03, '0, set, way);
    model_ue[3]++;
    check_log(3, 1, 0, 2, 1, 1, 8'h03, 0, {line, 6'd0}, set, way);
    clear_log(3);
    pulse(3, "dir_ce", 1, ~line, 0, 8'hAF, '0, set ^ 7, way ^ 3);
    model_ce[3]++;
    check_log(3, 1, 0, 2, 0, 0, 8'hAF, 0, {~line, 6'd0}, set ^ 7, way ^ 3);
    clear_log(3);
    pulse(3, "tag_ce", 1, line, 0, 8'h46, '0, set ^ 5, way ^ 2);
    model_ce[3]++;
    check_log(3, 1, 0, 1, 0, 0, 8'h46, 0, '0, set ^ 5, way ^ 2);
    clear_log(3);
    pulse(2, "tag_ue", 1, line, 0, 8'h0C, '0, set, 15 - way);
    model_ue[2]++;
    check_log(2, 1, 0, 1, 1, 1, 8'h0C, 0, '0, set, 15 - way);
    clear_log(2);

    // Two events in one cycle: the fatal one is kept and overflow is set
    @(negedge clk);
    dir_ue_pulse[0] = 1'b1;
    dir_err_set[0+:SET_W] = 9'd77;
    dir_err_way[0+:WAY_W] = 4'd6;
    dir_err_addr[0+:LINE_ADDR_W] = line ^ 34'h5;
    dir_err_syndrome[0+:8] = 8'h21;
    data_ce_pulse[0] = 1'b1;
    data_ce_count[0+:ERR_COUNT_W] = 1;
    @(negedge clk);
    dir_ue_pulse  = '0;
    data_ce_pulse = '0;
    data_ce_count = '0;
    model_ue[0]++;
    model_ce[0]++;
    check_log(0, 1, 1, 2, 1, 1, 8'h21, 0, {line ^ 34'h5, 6'd0}, 77, 6);
    clear_log(0);

    // AXI ranks above a corrected error of the same cycle
    @(negedge clk);
    axi_err_valid[1] = 1'b1;
    axi_err_addr[BYTE_ADDR_W+:BYTE_ADDR_W] = addr;
    tag_ce_pulse[1] = 1'b1;
    @(negedge clk);
    axi_err_valid = '0;
    tag_ce_pulse  = '0;
    model_ce[1]++;
    check_log(1, 1, 1, 3, 1, 0, 0, 0, addr);
    clear_log(1);

    // Clear without the byte strobe is ignored
    pulse(1, "tag_ue", 1, '0, 0, 8'h11, '0, 3, 4);
    model_ue[1]++;
    write_reg(slice_reg(1, `BBL_SREG_ERR_INFO), 32'h1, 4'b1110);
    check_log(1, 1, 0, 1, 1, 1, 8'h11, 0, '0, 3, 4);
    clear_log(1);
    check_counters();
    for (int slice = 0; slice < SLICES; slice++) begin
      clear_causes(slice);
    end
    write_reg(`BBL_REG_CTRL, 32'h1);
    model_ctrl = 1;
    finish_test();
  endtask

  task automatic test_irq();
    string kinds[5] = '{"tag_ce", "data_ue", "dir_ue", "axi", "data_ce"};
    start_test("irq");
    check_causes();

    // Every event sets its cause, enabled or not
    for (int step = 0; step < 60; step++) begin
      int slice;
      int count;
      string kind;
      slice = $urandom % SLICES;
      kind  = kinds[$urandom%5];
      count = 1 + $urandom % 3;
      pulse(slice, kind, count);
      count_event(slice, kind, count);
      if (step % 7 == 6) begin
        logic [DATA_W-1:0] enable;
        enable = $urandom;
        write_reg(`BBL_REG_IRQ_ENABLE, enable);
        model_irq_enable = enable & IRQ_ENABLE_MASK;
      end
      if (step % 11 == 10) begin
        logic [DATA_W-1:0] bits;
        bits = $urandom;
        write_reg(slice_reg(slice, `BBL_SREG_IRQ_CAUSE), bits);
        model_cause[slice] &= ~(bits & 32'h1F);
      end
      if (step % 13 == 12) check_causes();
    end
    check_causes();

    // The summary follows the enable, and IRQ_EN gates the line
    for (int slice = 0; slice < SLICES; slice++) clear_causes(slice);
    write_reg(`BBL_REG_IRQ_ENABLE, `BBL_IRQ_ENABLE_RESET);
    model_irq_enable = `BBL_IRQ_ENABLE_RESET;
    pulse(0, "data_ce", 1);
    pulse(1, "tag_ce");
    count_event(0, "data_ce", 1);
    count_event(1, "tag_ce", 1);
    check_causes();
    if (irq) begin
      error("irq raised by a corrected error with the reset enable");
    end
    pulse(2, "data_ue", 1);
    count_event(2, "data_ue", 1);
    check_causes();
    if (!irq) begin
      error("irq not raised by an uncorrectable error");
    end
    write_reg(`BBL_REG_CTRL, 32'h0);
    model_ctrl = 0;
    check_causes();
    write_reg(`BBL_REG_CTRL, 32'h1);
    model_ctrl = 1;
    write_reg(`BBL_REG_IRQ_ENABLE, 32'h1);
    model_irq_enable = 32'h1;
    check_causes();
    write_reg(`BBL_REG_IRQ_ENABLE, `BBL_IRQ_ENABLE_RESET);
    model_irq_enable = `BBL_IRQ_ENABLE_RESET;

    // Clear needs the strobe, and only the bits written as one
    write_reg(slice_reg(2, `BBL_SREG_IRQ_CAUSE), 32'h2, 4'b0010);
    check_causes();
    write_reg(slice_reg(2, `BBL_SREG_IRQ_CAUSE), 32'h1D);
    model_cause[2] &= ~32'h1D;
    check_causes();
    write_reg(slice_reg(2, `BBL_SREG_IRQ_CAUSE), 32'h2);
    model_cause[2] = '0;
    check_causes();

    // A new error in the clearing cycle keeps the bit
    pulse(3, "axi", 1, '0, 0, 0, 40'h12_3456_7840);
    model_cause[3] |= CAUSE_AXI;
    check_causes();
    fork
      write_reg(slice_reg(3, `BBL_SREG_IRQ_CAUSE), 32'h8);
      begin
        @(negedge clk);
        axi_err_valid[3] = 1'b1;
        @(negedge clk);
        axi_err_valid[3] = 1'b0;
      end
    join
    check_causes();

    // An event one cycle later sets the bit again after the clear
    fork
      write_reg(slice_reg(3, `BBL_SREG_IRQ_CAUSE), 32'h8);
      begin
        repeat (2) @(negedge clk);
        axi_err_valid[3] = 1'b1;
        @(negedge clk);
        axi_err_valid[3] = 1'b0;
      end
    join
    check_causes();
    for (int slice = 0; slice < SLICES; slice++) begin
      clear_log(slice);
      clear_causes(slice);
    end
    check_causes();
    check_counters();
    finish_test();
  endtask

  task automatic test_status();
    start_test("status");
    for (int step = 0; step < 20; step++) begin
      logic [SLICES*BUSY_W-1:0] value;
      value = {$urandom, $urandom};
      @(negedge clk);
      tsb_busy_count = value;
      repeat (2) @(negedge clk);
      for (int slice = 0; slice < SLICES; slice++) begin
        check_reg(slice_reg(slice, `BBL_SREG_STATUS), DATA_W'(value[slice*BUSY_W+:BUSY_W]),
                  $sformatf("slice %0d STATUS", slice));
      end
    end
    tsb_busy_count = '0;
    finish_test();
  endtask

  // Check the injection outputs against the reference copy
  task automatic check_inject_outputs();
    logic [SLICES-1:0] want_armed;
    want_armed = model_inject[5] ? (SLICES'(1) << model_inject[1:0]) : '0;
    @(negedge clk);
    if (inject_armed !== want_armed || inject_array !== model_inject[3:2] ||
        inject_double !== model_inject[4] || inject_bit !== model_inject[14:8] ||
        inject_word !== model_inject[19:16]) begin
      error($sformatf(
            "injection outputs armed %b array %0d double %b bit %0d word %0d for ERR_INJECT %h",
            inject_armed,
            inject_array,
            inject_double,
            inject_bit,
            inject_word,
            model_inject
            ));
    end
  endtask

  task automatic applied_pulse(int slice);
    @(negedge clk);
    inject_applied[slice] = 1'b1;
    @(negedge clk);
    inject_applied[slice] = 1'b0;
  endtask

  task automatic test_inject();
    logic [DATA_W-1:0] value;
    start_test("err_inject");

    // Fields read back and drive the slices; reserved bits read zero
    for (int step = 0; step < 40; step++) begin
      value = $urandom;
      write_reg(`BBL_REG_ERR_INJECT, value);
      model_inject = value & INJECT_MASK;
      check_reg(`BBL_REG_ERR_INJECT, model_inject, "ERR_INJECT");
      check_inject_outputs();
    end

    // Only the armed slice disarms the register
    value = 32'h0009_3537;
    write_reg(`BBL_REG_ERR_INJECT, value);
    model_inject = value & INJECT_MASK;
    check_inject_outputs();
    applied_pulse(0);
    applied_pulse(2);
    check_reg(`BBL_REG_ERR_INJECT, model_inject, "ERR_INJECT after another slice applied");
    applied_pulse(3);
    model_inject[5] = 1'b0;
    check_reg(`BBL_REG_ERR_INJECT, model_inject, "ERR_INJECT after the injection");
    check_inject_outputs();

    // A pulse while disarmed changes nothing
    applied_pulse(3);
    check_reg(`BBL_REG_ERR_INJECT, model_inject, "ERR_INJECT after a stray pulse");

    // Rewriting while armed replaces the injection
    write_reg(`BBL_REG_ERR_INJECT, 32'h0002_0725);
    write_reg(`BBL_REG_ERR_INJECT, 32'h0004_1126);
    model_inject = 32'h0004_1126;
    check_inject_outputs();
    applied_pulse(1);
    check_reg(`BBL_REG_ERR_INJECT, model_inject, "ERR_INJECT after the replaced slice applied");
    applied_pulse(2);
    model_inject[5] = 1'b0;
    check_reg(`BBL_REG_ERR_INJECT, model_inject, "ERR_INJECT after the replacement applied");

    // A slice reports its flip two cycles after the flipped write. An arming
    // write in the cycle of the flip or the cycle after arms a new injection,
    // and one written the cycle before the flip is the injection applied.
    for (int lead = 1; lead <= 3; lead++) begin
      logic [DATA_W-1:0] rearm;
      write_reg(`BBL_REG_ERR_INJECT, 32'h0001_0020);
      rearm = 32'h0002_1020 + (DATA_W'(lead) << 8);
      fork
        write_reg(`BBL_REG_ERR_INJECT, rearm);
        begin
          repeat (2 + lead) @(negedge clk);
          inject_applied[0] = 1'b1;
          @(negedge clk);
          inject_applied[0] = 1'b0;
        end
      join
      model_inject = rearm;
      if (lead == 3) model_inject[5] = 1'b0;
      check_reg(`BBL_REG_ERR_INJECT, model_inject, $sformatf(
                "ERR_INJECT after a pulse %0d cycles behind an arming write", lead));
    end

    // A write that arms again in the cycle of the pulse wins
    write_reg(`BBL_REG_ERR_INJECT, 32'h0003_0224);
    fork
      write_reg(`BBL_REG_ERR_INJECT, 32'h0005_0a20);
      begin
        repeat (2) @(negedge clk);
        inject_applied[0] = 1'b1;
        @(negedge clk);
        inject_applied[0] = 1'b0;
      end
    join
    model_inject = 32'h0005_0a20;
    check_reg(`BBL_REG_ERR_INJECT, model_inject, "ERR_INJECT armed again in the applied cycle");

    // A write without byte 0 in that cycle keeps the new bit but not ARMED
    fork
      write_reg(`BBL_REG_ERR_INJECT, 32'h0000_3300, 4'b0010);
      begin
        repeat (2) @(negedge clk);
        inject_applied[0] = 1'b1;
        @(negedge clk);
        inject_applied[0] = 1'b0;
      end
    join
    model_inject = 32'h0005_3300;
    check_reg(`BBL_REG_ERR_INJECT, model_inject,
              "ERR_INJECT after a byte 1 write in the applied cycle");
    check_inject_outputs();
    write_reg(`BBL_REG_ERR_INJECT, 32'h0);
    model_inject = '0;
    check_inject_outputs();
    finish_test();
  endtask

  // Random traffic for the per-class counters
  task automatic random_class_events(int steps);
    logic [4:0] rsp_kinds[6] = '{
        `BBL_RSP_S,
        `BBL_RSP_V,
        `BBL_RSP_ODATA,
        `BBL_RSP_ERR,
        `BBL_RSP_NACK,
        `BBL_RSP_WT
    };
    for (int step = 0; step < steps; step++) begin
      int slice;
      int agent;
      logic [15:0] mask;
      logic [15:0] poison;
      slice = $urandom % SLICES;
      agent = $urandom % AGENTS;
      mask  = 16'($urandom);
      if (mask == 0) mask = 16'h8000;
      poison = ($urandom % 3 == 0) ? 16'($urandom) : 16'h0;
      case ($urandom % 5)
        0: begin
          bit hit;
          hit = $urandom;
          pipe_event(slice, 1'b0, agent, hit);
          count_pipe(slice, 1'b0, agent, hit);
        end
        1: begin
          pipe_event(slice, 1'b1, agent, 1'b0);
          count_pipe(slice, 1'b1, agent, 1'b0);
        end
        2: begin
          bit with_data;
          with_data = ($urandom % 2 == 0);
          forward_message(slice, with_data ? `BBL_FWD_WTFWD : `BBL_FWD_INV, agent,
                          with_data ? mask : 16'hFFFF, with_data);
        end
        default: begin
          response_message(slice, agent % 2, rsp_kinds[$urandom%6], agent, mask, poison);
        end
      endcase
    end
  endtask

  task automatic test_class_counters();
    start_test("class_counters");
    idle_events();
    check_class_counters();

    // Counted under the class of the moment
    random_class_events(300);
    check_class_counters();
    write_reg(`BBL_REG_CLASS_MAP, 32'h1B6C_0F93);
    model_class_map = fold_class_map(32'h1B6C_0F93);
    random_class_events(300);
    check_class_counters();
    write_reg(`BBL_REG_CLASS_MAP, `BBL_CLASS_MAP_RESET);
    model_class_map = `BBL_CLASS_MAP_RESET;

    // Both links of a slice in one cycle, to one class
    for (int step = 0; step < 20; step++) begin
      int slice;
      slice = $urandom % SLICES;
      @(negedge clk);
      rsp_valid[2*slice+:2] = 2'b11;
      rsp_header[2*slice*HDR_W+:HDR_W] = header(`BBL_RSP_ERR, 4, 4, 16'h1, 1'b0);
      rsp_header[(2*slice+1)*HDR_W+:HDR_W] = header(`BBL_RSP_V, 5, 5, 16'h0F00, 1'b1);
      rsp_poison[(2*slice+1)*HALF+:HALF] = 8'h02;
      @(negedge clk);
      idle_events();
      model_count[slice][`BBL_CLASS_CU][`BBL_CNT_ERRORS] += 2;
    end
    check_class_counters();

    // Freeze holds every counter, and clear zeroes them while frozen
    write_reg(`BBL_REG_CNT_CTRL, 32'h1);
    model_cnt_ctrl = 32'h1;
    check_reg(`BBL_REG_CNT_CTRL, 32'h1, "CNT_CTRL frozen");
    begin
      longint saved[SLICES][CLASSES][EVENTS];
      saved = model_count;
      random_class_events(100);
      model_count = saved;
    end
    check_class_counters();
    write_reg(`BBL_REG_CNT_CTRL, 32'h3);
    check_reg(`BBL_REG_CNT_CTRL, 32'h1, "CNT_CTRL reads CLEAR as zero");
    foreach (model_count[slice, class_index, index]) model_count[slice][class_index][index] = 0;
    check_class_counters();
    write_reg(`BBL_REG_CNT_CTRL, 32'h0);
    model_cnt_ctrl = '0;
    random_class_events(200);
    check_class_counters();

    // Clear without the byte strobe does nothing, with it zeroes every slice
    write_reg(`BBL_REG_CNT_CTRL, 32'h2, 4'b1110);
    check_class_counters();
    write_reg(`BBL_REG_CNT_CTRL, 32'h2);
    foreach (model_count[slice, class_index, index]) model_count[slice][class_index][index] = 0;
    check_class_counters();
    finish_test();
  endtask

  task automatic test_class_saturation();
    start_test("class_saturation");

    // The narrow copy stops at its top value while the full one keeps counting
    for (int step = 0; step < 70; step++) begin
      pipe_event(1, 1'b0, 13, 1'b1);
      count_pipe(1, 1'b0, 13, 1'b1);
      forward_message(1, `BBL_FWD_INV, 0, 16'hFFFF, 1'b0);
    end
    for (int step = 0; step < 35; step++) begin
      @(negedge clk);
      rsp_valid[2+:2] = 2'b11;
      rsp_header[2*HDR_W+:HDR_W] = header(`BBL_RSP_ERR, 6, 6, 16'h1, 1'b0);
      rsp_header[3*HDR_W+:HDR_W] = header(`BBL_RSP_ERR, 7, 7, 16'h1, 1'b0);
      @(negedge clk);
      idle_events();
      model_count[1][`BBL_CLASS_CU][`BBL_CNT_ERRORS] += 2;
    end
    check_class_counters();
    write_reg(`BBL_REG_CNT_CTRL, 32'h2);
    foreach (model_count[slice, class_index, index]) model_count[slice][class_index][index] = 0;
    check_class_counters();
    finish_test();
  endtask

  task automatic test_maintenance();
    logic [BYTE_ADDR_W-1:0] base;
    logic [BYTE_ADDR_W-1:0] last;
    int starts[SLICES];
    start_test("maintenance");
    base = {$urandom, $urandom};
    last = {$urandom, $urandom};
    write_reg(`BBL_REG_MAINT_BASE_L, base[31:0]);
    write_reg(`BBL_REG_MAINT_BASE_H, 32'hFFFF_FF00 | base[39:32]);
    write_reg(`BBL_REG_MAINT_LAST_L, last[31:0]);
    write_reg(`BBL_REG_MAINT_LAST_H, {24'h0, last[39:32]});
    model_maint[0] = base[31:0];
    model_maint[1] = base[39:32];
    model_maint[2] = last[31:0];
    model_maint[3] = last[39:32];
    check_globals();

    // A walk that ends at once, as the slice does today
    maint_cycles = 0;
    foreach (starts[slice]) starts[slice] = maint_starts[slice];
    write_reg(`BBL_REG_MAINT_CMD, 32'h0000_0051);
    repeat (3) @(negedge clk);
    if (maint_starts[0] != starts[0] + 1 || maint_starts[2] != starts[2] + 1 ||
        maint_starts[1] != starts[1] || maint_starts[3] != starts[3]) begin
      error("MAINT_CMD did not start exactly slices 0 and 2");
    end
    if (maint_start_op[0] !== `BBL_MAINT_FLUSH || maint_start_base[2] !== base[39:6] ||
        maint_start_last[2] !== last[39:6]) begin
      error($sformatf(
            "walk started with op %0d base %h last %h",
            maint_start_op[0],
            maint_start_base[2],
            maint_start_last[2]
            ));
    end
    check_globals();
    check_causes();

    // Busy slices ignore a command, and a start clears DONE
    maint_cycles = 400;
    foreach (starts[slice]) starts[slice] = maint_starts[slice];
    write_reg(`BBL_REG_MAINT_CMD, 32'h0000_0032);
    model_maint_done[1:0] = 2'b00;
    @(negedge clk);
    if (maint_busy !== 4'b0011) begin
      error($sformatf("MAINT busy %b after starting slices 0 and 1", maint_busy));
    end
    check_globals();
    write_reg(`BBL_REG_MAINT_CMD, 32'h0000_00F2);
    model_maint_done[3:2] = 2'b00;
    @(negedge clk);
    if (maint_starts[0] != starts[0] + 1 || maint_starts[1] != starts[1] + 1 ||
        maint_starts[2] != starts[2] + 1 || maint_starts[3] != starts[3] + 1) begin
      error("a busy slice took a second command");
    end
    if (maint_start_op[3] !== `BBL_MAINT_INVALIDATE) begin
      error("INVALIDATE not passed to the slice");
    end
    check_globals();
    repeat (420) @(negedge clk);
    check_globals();
    check_causes();

    // OP 0 and 3 start nothing, and the command needs byte 0
    foreach (starts[slice]) starts[slice] = maint_starts[slice];
    write_reg(`BBL_REG_MAINT_CMD, 32'h0000_00F0);
    write_reg(`BBL_REG_MAINT_CMD, 32'h0000_00F3);
    write_reg(`BBL_REG_MAINT_CMD, 32'h0000_00F1, 4'b1110);
    repeat (3) @(negedge clk);
    foreach (starts[slice]) begin
      if (maint_starts[slice] != starts[slice]) begin
        error($sformatf("slice %0d started by an empty command", slice));
      end
    end
    maint_cycles = 0;
    for (int slice = 0; slice < SLICES; slice++) clear_causes(slice);
    check_causes();
    finish_test();
  endtask

  task automatic test_reset_in_access();
    logic [DATA_W-1:0] rdata;
    start_test("reset_in_access");
    write_reg(`BBL_REG_WEIGHTS, 32'h0011_2233);
    write_reg(`BBL_REG_ERR_INJECT, 32'h0000_0123);
    write_reg(`BBL_REG_CNT_CTRL, 32'h1);
    pulse(1, "illegal");
    pulse(2, "dir_ue");
    pipe_event(0, 1'b0, 3, 1'b1);

    // Reset lands in the access phase of a write
    @(negedge clk);
    s_apb_psel   = 1'b1;
    s_apb_pwrite = 1'b1;
    s_apb_paddr  = `BBL_REG_QUOTAS;
    s_apb_pwdata = 32'h0001_0101;
    s_apb_pstrb  = '1;
    @(negedge clk);
    s_apb_penable = 1'b1;
    rst = 1'b1;
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    repeat (2) @(negedge clk);
    if (s_apb_pready) begin
      error("pready high in reset");
    end

    // Access in the first cycle after reset: setup is driven while reset falls
    s_apb_psel = 1'b1;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = `BBL_REG_QUOTAS;
    s_apb_pstrb = '0;
    rst = 1'b0;
    reset_model();
    @(negedge clk);
    s_apb_penable = 1'b1;
    #1;
    if (!s_apb_pready) begin
      error("wait state on the first access after reset");
    end
    rdata = s_apb_prdata;
    if (rdata !== `BBL_QUOTAS_RESET) begin
      error($sformatf("QUOTAS reads %h after reset", rdata));
    end
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    check_globals();
    check_fields();
    check_counters();
    check_causes();
    check_class_counters();
    finish_test();
  endtask

  task automatic test_maint_status_after_command();
    logic [DATA_W-1:0] rdata;
    start_test("maint_status_after_command");

    // Finish a walk on slice 0 so that DONE reads 1
    maint_cycles = 0;
    write_reg(`BBL_REG_MAINT_CMD, 32'h0000_0011);
    repeat (4) @(negedge clk);

    // Start a long walk and read MAINT_STATUS in the next two transfers
    maint_cycles = 50;
    @(negedge clk);
    s_apb_psel    = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = 1'b1;
    s_apb_paddr   = `BBL_REG_MAINT_CMD;
    s_apb_pwdata  = 32'h0000_0011;
    s_apb_pstrb   = '1;
    @(negedge clk);
    s_apb_penable = 1'b1;
    @(negedge clk);
    s_apb_penable = 1'b0;
    s_apb_pwrite  = 1'b0;
    s_apb_paddr   = `BBL_REG_MAINT_STATUS;
    s_apb_pstrb   = '0;
    @(negedge clk);
    s_apb_penable = 1'b1;
    #1;
    rdata = s_apb_prdata;
    @(negedge clk);
    s_apb_penable = 1'b0;
    $display("  MAINT_STATUS right after the command reads %h", rdata);
    if (rdata[0] !== 1'b0 || rdata[4] !== 1'b1) begin
      error($sformatf("first read after MAINT_CMD shows BUSY %b DONE %b, not the previous walk",
                      rdata[0], rdata[4]));
    end

    // Check the second read shows the new walk
    @(negedge clk);
    s_apb_penable = 1'b1;
    #1;
    rdata = s_apb_prdata;
    @(negedge clk);
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
    $display("  MAINT_STATUS in the next transfer reads %h", rdata);
    if (rdata[0] !== 1'b1 || rdata[4] !== 1'b0) begin
      error($sformatf("second read after MAINT_CMD shows BUSY %b DONE %b", rdata[0], rdata[4]));
    end
    repeat (60) @(negedge clk);
    maint_cycles = 0;
    model_maint_done[0] = 1'b1;
    for (int slice = 0; slice < SLICES; slice++) clear_causes(slice);
    finish_test();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("tb_regs: seed %0d", seed);
    void'($urandom(seed));
    reset_model();
    foreach (maint_starts[slice]) maint_starts[slice] = 0;
    repeat (3) @(negedge clk);
    rst = 1'b0;
    @(negedge clk);

    test_reset_values();
    test_read_write();
    test_fields();
    test_read_only();
    test_unmapped();
    test_counters();
    test_saturation();
    test_error_log();
    test_irq();
    test_status();
    test_inject();
    test_class_counters();
    test_class_saturation();
    test_maintenance();
    test_maint_status_after_command();
    test_reset_in_access();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_regs failed");
    end
    $finish;
  end

endmodule
