// Register block testbench

`include "bbl_defs.vh"

module tb_regs;

  localparam SLICES = `BBL_SLICES;
  localparam ADDR_W = `BBL_APB_ADDR_W;
  localparam DATA_W = `BBL_APB_DATA_W;
  localparam STRB_W = DATA_W / 8;
  localparam WAYS = 16;
  localparam AGENTS = `BBL_AGENTS;
  localparam CLASSES = `BBL_CLASSES;
  localparam WEIGHT_W = `BBL_WEIGHT_W;
  localparam QUOTA_W = `BBL_QUOTA_W;
  localparam BUSY_W = `BBL_TSB_IDX_W + 1;
  localparam ERR_COUNT_W = $clog2(`BBL_WORDS + 1);
  localparam LINE_ADDR_W = `BBL_LINE_ADDR_W;
  localparam WORD_IDX_W = `BBL_WORD_IDX_W;
  localparam CHECK_W = `BBL_ECC_WORD_CHECK;
  localparam BYTE_ADDR_W = `BBL_ADDR_W;
  localparam SMALL_COUNT_W = 6;
  localparam longint CYCLE_LIMIT = 200000;

  // Writable bits of the global registers
  localparam logic [DATA_W-1:0] CTRL_MASK = 32'h0000_0001;
  localparam logic [DATA_W-1:0] WEIGHTS_MASK = 32'h00FF_FFFF;
  localparam logic [DATA_W-1:0] QUOTAS_MASK = 32'h003F_3F3F;
  localparam logic [DATA_W-1:0] WAYS_MASK = 32'h0000_FFFF;

  // Error log fields
  localparam INFO_VALID = 0;
  localparam INFO_OVERFLOW = 1;
  localparam INFO_ARRAY = 2;
  localparam INFO_UNC = 4;
  localparam INFO_FATAL = 5;
  localparam INFO_SYNDROME = 8;
  localparam INFO_WORD = 16;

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

  bbl_regs dut (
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
      .axi_err_addr     (axi_err_addr)
  );

  // Narrow counters, to reach saturation in a short test
  bbl_regs #(
      .COUNT_W(SMALL_COUNT_W)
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
      .axi_err_addr     (axi_err_addr)
  );

  // Reference copy of the writable registers
  logic [DATA_W-1:0] model_ctrl;
  logic [DATA_W-1:0] model_class_map;
  logic [DATA_W-1:0] model_weights;
  logic [DATA_W-1:0] model_quotas;
  logic [DATA_W-1:0] model_ways[3];
  logic [DATA_W-1:0] model_irq_status;
  longint model_ce[SLICES];
  longint model_ue[SLICES];
  longint model_illegal[SLICES];

  longint cycle = 0;
  int errors = 0;
  int passed = 0;
  int failed = 0;
  int test_errors_start;
  string test_name;
  logic [DATA_W-1:0] small_last;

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

  task automatic reset_model();
    model_ctrl = 32'h1;
    model_class_map = `BBL_CLASS_MAP_RESET;
    model_weights = `BBL_WEIGHTS_RESET;
    model_quotas = `BBL_QUOTAS_RESET;
    foreach (model_ways[index]) model_ways[index] = `BBL_WAYS_RESET;
    model_irq_status = '0;
    foreach (model_ce[slice]) begin
      model_ce[slice] = 0;
      model_ue[slice] = 0;
      model_illegal[slice] = 0;
    end
  endtask

  task automatic check_globals();
    check_reg(`BBL_REG_ID, `BBL_ID_VALUE, "ID");
    check_reg(`BBL_REG_CTRL, model_ctrl, "CTRL");
    check_reg(`BBL_REG_CLASS_MAP, model_class_map, "CLASS_MAP");
    check_reg(`BBL_REG_WEIGHTS, model_weights, "WEIGHTS");
    check_reg(`BBL_REG_QUOTAS, model_quotas, "QUOTAS");
    check_reg(`BBL_REG_WAYS_CPU, model_ways[0], "WAYS_CPU");
    check_reg(`BBL_REG_WAYS_CU, model_ways[1], "WAYS_CU");
    check_reg(`BBL_REG_WAYS_ACC, model_ways[2], "WAYS_ACC");
    check_reg(`BBL_REG_IRQ_STATUS, model_irq_status, "IRQ_STATUS");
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

  // Drive slice events for one cycle
  task automatic pulse(input int slice, input string kind, input int count = 1,
                       input logic [LINE_ADDR_W-1:0] line = '0, input int word = 0,
                       input int syndrome = 0, input logic [BYTE_ADDR_W-1:0] addr = '0);
    @(negedge clk);
    case (kind)
      "illegal": illegal_pulse[slice] = 1'b1;
      "tag_ce":  tag_ce_pulse[slice] = 1'b1;
      "tag_ue":  tag_ue_pulse[slice] = 1'b1;
      "dir_ce":  dir_ce_pulse[slice] = 1'b1;
      "dir_ue":  dir_ue_pulse[slice] = 1'b1;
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

  task automatic check_log(input int slice, input logic valid, input logic overflow,
                           input int array, input logic unc, input logic fatal, input int syndrome,
                           input int word, input logic [BYTE_ADDR_W-1:0] addr);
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
  endtask

  task automatic clear_log(input int slice);
    write_reg(slice_reg(slice, `BBL_SREG_ERR_INFO), 32'h1);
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
    check_globals();
    check_fields();
    for (int slice = 0; slice < SLICES; slice++) begin
      check_reg(slice_reg(slice, `BBL_SREG_STATUS), '0, "STATUS");
      check_log(slice, 0, 0, 0, 0, 0, 0, 0, '0);
    end
    check_counters();
    if (irq) begin
      error("irq high after reset");
    end
    finish_test();
  endtask

  task automatic test_read_write();
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    int pick;
    start_test("read_write");
    for (int step = 0; step < 300; step++) begin
      data = $urandom;
      strb = STRB_W'($urandom);
      pick = $urandom % 6;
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
    check_globals();
    check_fields();
    finish_test();
  endtask

  task automatic test_read_only();
    start_test("read_only");
    write_reg(`BBL_REG_ID, 32'h1234_5678);
    for (int slice = 0; slice < SLICES; slice++) begin
      write_reg(slice_reg(slice, `BBL_SREG_STATUS), '1);
      write_reg(slice_reg(slice, `BBL_SREG_ERR_ADDR_LO), '1);
      write_reg(slice_reg(slice, `BBL_SREG_ERR_ADDR_HI), '1);
      write_reg(slice_reg(slice, `BBL_SREG_CE_COUNT), '1);
      write_reg(slice_reg(slice, `BBL_SREG_UE_COUNT), '1);
      write_reg(slice_reg(slice, `BBL_SREG_ILLEGAL_COUNT), '1);
      write_reg(slice_reg(slice, `BBL_SREG_ERR_INFO), 32'hFFFF_FFFE);
      check_log(slice, 0, 0, 0, 0, 0, 0, 0, '0);
    end
    check_globals();
    check_counters();
    finish_test();
  endtask

  task automatic test_unmapped();
    logic [DATA_W-1:0] rdata;
    logic slverr;
    logic [ADDR_W-1:0] addr;
    logic [ADDR_W-1:0] mapped_addrs[$];
    int checked;
    start_test("unmapped");
    checked = 0;
    mapped_addrs.push_back(`BBL_REG_ID);
    mapped_addrs.push_back(`BBL_REG_CTRL);
    mapped_addrs.push_back(`BBL_REG_CLASS_MAP);
    mapped_addrs.push_back(`BBL_REG_WEIGHTS);
    mapped_addrs.push_back(`BBL_REG_QUOTAS);
    mapped_addrs.push_back(`BBL_REG_WAYS_CPU);
    mapped_addrs.push_back(`BBL_REG_WAYS_CU);
    mapped_addrs.push_back(`BBL_REG_WAYS_ACC);
    mapped_addrs.push_back(`BBL_REG_IRQ_STATUS);
    for (int slice = 0; slice < SLICES; slice++) begin
      mapped_addrs.push_back(slice_reg(slice, `BBL_SREG_STATUS));
      mapped_addrs.push_back(slice_reg(slice, `BBL_SREG_ERR_ADDR_LO));
      mapped_addrs.push_back(slice_reg(slice, `BBL_SREG_ERR_ADDR_HI));
      mapped_addrs.push_back(slice_reg(slice, `BBL_SREG_ERR_INFO));
      mapped_addrs.push_back(slice_reg(slice, `BBL_SREG_CE_COUNT));
      mapped_addrs.push_back(slice_reg(slice, `BBL_SREG_UE_COUNT));
      mapped_addrs.push_back(slice_reg(slice, `BBL_SREG_ILLEGAL_COUNT));
    end
    for (int step = 0; step < 400; step++) begin
      bit is_mapped;
      addr = ADDR_W'($urandom);
      if (step % 4 != 0) begin
        addr[1:0] = 2'b00;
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
    $display("  %s: %0d unmapped accesses", test_name, checked);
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
        end
        2: begin
          pulse(slice, "dir_ce");
          model_ce[slice]++;
        end
        3: begin
          pulse(slice, "data_ce", count);
          model_ce[slice] += count;
        end
        4: begin
          pulse(slice, "data_ue", count);
          model_ue[slice] += count;
        end
        default: begin
          pulse(slice, "tag_ue");
          model_ue[slice]++;
        end
      endcase
    end
    check_counters();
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
    finish_test();
  endtask

  task automatic test_error_log();
    logic [LINE_ADDR_W-1:0] line;
    logic [BYTE_ADDR_W-1:0] addr;
    start_test("error_log");
    write_reg(`BBL_REG_CTRL, 32'h0);
    model_ctrl = 0;
    for (int slice = 0; slice < SLICES; slice++) begin
      clear_log(slice);
    end
    write_reg(`BBL_REG_IRQ_STATUS, 32'hF);
    check_reg(`BBL_REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");

    // Corrected data error, then a second one sets overflow only
    line = {$urandom, $urandom};
    pulse(1, "data_ce", 1, line, 5, 7'h2A);
    model_ce[1]++;
    check_log(1, 1, 0, 0, 0, 0, 8'h2A, 5, {line, 4'd5, 2'b00});
    pulse(1, "data_ce", 2, ~line, 9, 7'h11);
    model_ce[1] += 2;
    check_log(1, 1, 1, 0, 0, 0, 8'h2A, 5, {line, 4'd5, 2'b00});
    clear_log(1);
    check_log(1, 0, 0, 0, 0, 0, 8'h2A, 5, {line, 4'd5, 2'b00});

    // Memory error
    addr = {$urandom, $urandom};
    addr[5:0] = '0;
    pulse(2, "axi", 1, '0, 0, 0, addr);
    check_log(2, 1, 0, 3, 1, 0, 0, 0, addr);
    clear_log(2);

    // Uncorrectable data error
    pulse(0, "data_ue", 3, line, 12, 7'h7F);
    model_ue[0] += 3;
    check_log(0, 1, 0, 0, 1, 0, 8'h7F, 12, {line, 4'd12, 2'b00});
    clear_log(0);

    // Fatal errors without an address
    pulse(3, "dir_ue");
    model_ue[3]++;
    check_log(3, 1, 0, 2, 1, 1, 0, 0, '0);
    clear_log(3);
    pulse(3, "tag_ce");
    model_ce[3]++;
    check_log(3, 1, 0, 1, 0, 0, 0, 0, '0);
    clear_log(3);

    // Two events in one cycle: the fatal one is kept and overflow is set
    @(negedge clk);
    dir_ue_pulse[0] = 1'b1;
    data_ce_pulse[0] = 1'b1;
    data_ce_count[0+:ERR_COUNT_W] = 1;
    @(negedge clk);
    dir_ue_pulse  = '0;
    data_ce_pulse = '0;
    data_ce_count = '0;
    model_ue[0]++;
    model_ce[0]++;
    check_log(0, 1, 1, 2, 1, 1, 0, 0, '0);
    clear_log(0);

    // Clear without the byte strobe is ignored
    pulse(1, "tag_ue");
    model_ue[1]++;
    write_reg(slice_reg(1, `BBL_SREG_ERR_INFO), 32'h1, 4'b1110);
    check_log(1, 1, 0, 1, 1, 1, 0, 0, '0);
    clear_log(1);
    check_counters();
    model_irq_status = 32'hF;
    check_reg(`BBL_REG_IRQ_STATUS, model_irq_status, "IRQ_STATUS");
    if (irq) begin
      error("irq high with IRQ_EN clear");
    end
    write_reg(`BBL_REG_IRQ_STATUS, 32'hF);
    model_irq_status = 0;
    write_reg(`BBL_REG_CTRL, 32'h1);
    model_ctrl = 1;
    finish_test();
  endtask

  task automatic test_irq();
    start_test("irq");
    check_reg(`BBL_REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");

    // Corrected errors do not interrupt
    pulse(0, "data_ce", 1);
    pulse(1, "tag_ce");
    model_ce[0]++;
    model_ce[1]++;
    repeat (2) @(negedge clk);
    if (irq) begin
      error("irq raised by a corrected error");
    end

    // Uncorrectable error on slice 2
    pulse(2, "data_ue", 1);
    model_ue[2]++;
    repeat (2) @(negedge clk);
    if (!irq) begin
      error("irq not raised by an uncorrectable error");
    end
    check_reg(`BBL_REG_IRQ_STATUS, 32'h4, "IRQ_STATUS");

    // Masked by IRQ_EN, status stays
    write_reg(`BBL_REG_CTRL, 32'h0);
    @(negedge clk);
    if (irq) begin
      error("irq high with IRQ_EN clear");
    end
    write_reg(`BBL_REG_CTRL, 32'h1);
    @(negedge clk);
    if (!irq) begin
      error("irq low with status pending and IRQ_EN set");
    end

    // Clear needs the strobe, and only the bits written as one
    write_reg(`BBL_REG_IRQ_STATUS, 32'h4, 4'b0010);
    check_reg(`BBL_REG_IRQ_STATUS, 32'h4, "IRQ_STATUS after clear without strobe");
    write_reg(`BBL_REG_IRQ_STATUS, 32'hB);
    check_reg(`BBL_REG_IRQ_STATUS, 32'h4, "IRQ_STATUS after clearing other bits");
    write_reg(`BBL_REG_IRQ_STATUS, 32'h4);
    check_reg(`BBL_REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clear");
    @(negedge clk);
    if (irq) begin
      error("irq high after clear");
    end

    // A new error in the clearing cycle keeps the bit
    pulse(3, "axi", 1, '0, 0, 0, 40'h12_3456_7840);
    repeat (2) @(negedge clk);
    fork
      write_reg(`BBL_REG_IRQ_STATUS, 32'h8);
      begin
        @(negedge clk);
        axi_err_valid[3] = 1'b1;
        @(negedge clk);
        axi_err_valid[3] = 1'b0;
      end
    join
    repeat (3) @(negedge clk);
    check_reg(`BBL_REG_IRQ_STATUS, 32'h8, "IRQ_STATUS after clear with a new error");
    write_reg(`BBL_REG_IRQ_STATUS, 32'hF);
    clear_log(3);
    clear_log(2);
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

  task automatic test_reset_in_access();
    logic [DATA_W-1:0] rdata;
    logic slverr;
    start_test("reset_in_access");
    write_reg(`BBL_REG_WEIGHTS, 32'h0011_2233);
    pulse(1, "illegal");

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
    test_reset_in_access();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_regs failed");
    end
    $finish;
  end

endmodule
