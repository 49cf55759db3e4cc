// Slice bring-up testbench

`include "bbl_defs.vh"

module tb_slice #(
    parameter int AMO_EN  = 1,
    parameter int ACC_EN  = 1,
    parameter int PRED_EN = 1
);

  localparam SETS = 16;
  localparam SET_W = $clog2(SETS);
  localparam WATCHDOG_CYCLES = 400000;
  localparam HOME_NODE = 5'd16;
  localparam FLIT_W = `BBL_HALF_FLIT_W;
  localparam LINE_A_W = `BBL_LINE_ADDR_W;

  typedef logic [LINE_A_W-1:0] line_t;
  typedef logic [`BBL_LINE_W-1:0] data_t;

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst = 1'b1;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Register fields
  logic [             2*`BBL_AGENTS-1:0] class_map = `BBL_CLASS_MAP_RESET;
  logic [`BBL_CLASSES*`BBL_WEIGHT_W-1:0] weights = `BBL_WEIGHTS_RESET;
  logic [ `BBL_CLASSES*`BBL_QUOTA_W-1:0] quotas = {6'd12, 6'd12, 6'd12};
  logic [                          15:0] ways_cpu = 16'hFFFF;
  logic [                          15:0] ways_cu = 16'hFFFF;
  logic [                          15:0] ways_acc = 16'hFFFF;

  // DUT links
  logic                                  s_req_valid;
  logic [           `BBL_REQ_FLIT_W-1:0] s_req_flit;
  logic [              `BBL_CLASS_W-1:0] s_req_pool;
  logic                                  s_req_tx_ready;
  logic [              `BBL_CLASSES-1:0] s_req_credit;
  logic                                  s_req_rx_ready;
  logic                                  m_fwd_valid;
  logic [                    FLIT_W-1:0] m_fwd_flit;
  logic                                  m_fwd_tx_ready;
  logic                                  m_fwd_credit;
  logic                                  m_fwd_rx_ready;
  logic                                  s_rsp_valid;
  logic [                    FLIT_W-1:0] s_rsp_flit;
  logic                                  s_rsp_tx_ready;
  logic                                  s_rsp_credit;
  logic                                  s_rsp_rx_ready;
  logic [                           1:0] m_rsp_valid;
  logic [                  2*FLIT_W-1:0] m_rsp_flit;
  logic [                           1:0] m_rsp_tx_ready;
  logic [                           1:0] m_rsp_credit;
  logic [                           1:0] m_rsp_rx_ready;

  // AXI
  logic [             `BBL_AXI_ID_W-1:0] awid;
  logic [               `BBL_ADDR_W-1:0] awaddr;
  logic [                           7:0] awlen;
  logic [                           2:0] awsize;
  logic [                           1:0] awburst;
  logic                                  awvalid;
  logic                                  awready;
  logic [           `BBL_AXI_DATA_W-1:0] wdata;
  logic [         `BBL_AXI_DATA_W/8-1:0] wstrb;
  logic [           `BBL_AXI_USER_W-1:0] wuser;
  logic                                  wlast;
  logic                                  wvalid;
  logic                                  wready;
  logic [             `BBL_AXI_ID_W-1:0] bid;
  logic [                           1:0] bresp;
  logic                                  bvalid;
  logic                                  bready;
  logic [             `BBL_AXI_ID_W-1:0] arid;
  logic [               `BBL_ADDR_W-1:0] araddr;
  logic [                           7:0] arlen;
  logic [                           2:0] arsize;
  logic [                           1:0] arburst;
  logic                                  arvalid;
  logic                                  arready;
  logic [             `BBL_AXI_ID_W-1:0] rid;
  logic [           `BBL_AXI_DATA_W-1:0] rdata;
  logic [                           1:0] rresp;
  logic [           `BBL_AXI_USER_W-1:0] ruser;
  logic                                  rlast;
  logic                                  rvalid;
  logic                                  rready;

  // Status
  logic [              `BBL_TSB_IDX_W:0] tsb_busy_count;
  logic                                  illegal_pulse;
  logic                                  tag_ce_pulse;
  logic                                  tag_ue_pulse;
  logic                                  dir_ce_pulse;
  logic                                  dir_ue_pulse;
  logic                                  data_ce_pulse;
  logic                                  data_ue_pulse;
  logic [                           4:0] data_ce_count;
  logic [                           4:0] data_ue_count;
  logic [          `BBL_LINE_ADDR_W-1:0] data_err_addr;
  logic [           `BBL_WORD_IDX_W-1:0] data_err_word;
  logic [       `BBL_ECC_WORD_CHECK-1:0] data_err_syndrome;
  logic                                  data_err_double;
  logic                                  sink_err_pulse;
  logic                                  axi_err_valid;
  logic [               `BBL_ADDR_W-1:0] axi_err_addr;

  // Error injection, maintenance, error location and counter events
  logic                                  inject_armed = 1'b0;
  logic [              `BBL_ARRAY_W-1:0] inject_array = '0;
  logic                                  inject_double = 1'b0;
  logic [            `BBL_INJ_BIT_W-1:0] inject_bit = '0;
  logic [           `BBL_WORD_IDX_W-1:0] inject_word = '0;
  logic                                  inject_applied;
  logic                                  maint_start = 1'b0;
  logic [           `BBL_MAINT_OP_W-1:0] maint_op = `BBL_MAINT_NONE;
  logic [          `BBL_LINE_ADDR_W-1:0] maint_base = '0;
  logic [          `BBL_LINE_ADDR_W-1:0] maint_last = '0;
  logic                                  maint_busy;
  logic                                  maint_done;
  logic [                     SET_W-1:0] tag_err_set;
  logic [                           3:0] tag_err_way;
  logic [                     SET_W-1:0] dir_err_set;
  logic [                           3:0] dir_err_way;
  logic [          `BBL_LINE_ADDR_W-1:0] dir_err_addr;
  logic [           `BBL_SYNDROME_W-1:0] tag_err_syndrome;
  logic [           `BBL_SYNDROME_W-1:0] dir_err_syndrome;
  logic [                     SET_W+3:0] data_err_index;
  logic                                  count_lookup;
  logic                                  count_retry;
  logic [              `BBL_AGENT_W-1:0] count_src;
  logic                                  count_hit;

  bbl_slice #(
      .SETS   (SETS),
      .AMO_EN (AMO_EN),
      .ACC_EN (ACC_EN),
      .PRED_EN(PRED_EN)
  ) dut (
      .clk              (clk),
      .rst              (rst),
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
      .tag_err_set      (tag_err_set),
      .tag_err_way      (tag_err_way),
      .dir_err_set      (dir_err_set),
      .dir_err_way      (dir_err_way),
      .dir_err_addr     (dir_err_addr),
      .tag_err_syndrome (tag_err_syndrome),
      .dir_err_syndrome (dir_err_syndrome),
      .data_err_index   (data_err_index),
      .count_lookup     (count_lookup),
      .count_retry      (count_retry),
      .count_src        (count_src),
      .count_hit        (count_hit),
      .slice_id         (2'd0),
      .class_map        (class_map),
      .weights          (weights),
      .quotas           (quotas),
      .ways_cpu         (ways_cpu),
      .ways_cu          (ways_cu),
      .ways_acc         (ways_acc),
      .s_req_valid      (s_req_valid),
      .s_req_flit       (s_req_flit),
      .s_req_pool       (s_req_pool),
      .s_req_tx_ready   (s_req_tx_ready),
      .s_req_credit     (s_req_credit),
      .s_req_rx_ready   (s_req_rx_ready),
      .m_fwd_valid      (m_fwd_valid),
      .m_fwd_flit       (m_fwd_flit),
      .m_fwd_tx_ready   (m_fwd_tx_ready),
      .m_fwd_credit     (m_fwd_credit),
      .m_fwd_rx_ready   (m_fwd_rx_ready),
      .s_rsp_valid      (s_rsp_valid),
      .s_rsp_flit       (s_rsp_flit),
      .s_rsp_tx_ready   (s_rsp_tx_ready),
      .s_rsp_credit     (s_rsp_credit),
      .s_rsp_rx_ready   (s_rsp_rx_ready),
      .m_rsp_valid      (m_rsp_valid),
      .m_rsp_flit       (m_rsp_flit),
      .m_rsp_tx_ready   (m_rsp_tx_ready),
      .m_rsp_credit     (m_rsp_credit),
      .m_rsp_rx_ready   (m_rsp_rx_ready),
      .m_axi_awid       (awid),
      .m_axi_awaddr     (awaddr),
      .m_axi_awlen      (awlen),
      .m_axi_awsize     (awsize),
      .m_axi_awburst    (awburst),
      .m_axi_awvalid    (awvalid),
      .m_axi_awready    (awready),
      .m_axi_wdata      (wdata),
      .m_axi_wstrb      (wstrb),
      .m_axi_wuser      (wuser),
      .m_axi_wlast      (wlast),
      .m_axi_wvalid     (wvalid),
      .m_axi_wready     (wready),
      .m_axi_bid        (bid),
      .m_axi_bresp      (bresp),
      .m_axi_bvalid     (bvalid),
      .m_axi_bready     (bready),
      .m_axi_arid       (arid),
      .m_axi_araddr     (araddr),
      .m_axi_arlen      (arlen),
      .m_axi_arsize     (arsize),
      .m_axi_arburst    (arburst),
      .m_axi_arvalid    (arvalid),
      .m_axi_arready    (arready),
      .m_axi_rid        (rid),
      .m_axi_rdata      (rdata),
      .m_axi_rresp      (rresp),
      .m_axi_ruser      (ruser),
      .m_axi_rlast      (rlast),
      .m_axi_rvalid     (rvalid),
      .m_axi_rready     (rready),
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
      .sink_err_pulse   (sink_err_pulse),
      .axi_err_valid    (axi_err_valid),
      .axi_err_addr     (axi_err_addr)
  );

  slice_axi_mem axi_mem (
      .clk    (clk),
      .rst    (rst),
      .awid   (awid),
      .awaddr (awaddr),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wuser  (wuser),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .ruser  (ruser),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  // Results
  int passed = 0;
  int failed = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
      // Flush now, so that a mutant run sees its first failure at once
      $fflush();
    end
  endfunction

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Error events that a clean run never sees
  bit expect_ecc = 1'b0;
  bit expect_inject = 1'b0;
  bit expect_maint = 1'b0;
  int tag_ce_seen = 0;
  int dir_ce_seen = 0;

  always @(posedge clk) begin
    if (!rst) begin
      if (tag_ce_pulse) tag_ce_seen++;
      if (dir_ce_pulse) dir_ce_seen++;
      if ((!expect_ecc && !expect_inject && (tag_ce_pulse || dir_ce_pulse)) ||
          (!expect_inject && (tag_ue_pulse || dir_ue_pulse || data_ce_pulse || data_ue_pulse)) ||
          sink_err_pulse || axi_err_valid || (!expect_maint && (maint_busy || maint_done))) begin
        check(1'b0, "unexpected error event");
      end
    end
  end

  // Record the reported errors and their places
  int dir_ue_seen = 0;
  int data_ce_words = 0;
  int data_ue_words = 0;
  logic [SET_W-1:0] last_tag_set;
  logic [3:0] last_tag_way;
  logic [SET_W-1:0] last_dir_set;
  logic [3:0] last_dir_way;
  logic [LINE_A_W-1:0] last_dir_addr;
  logic [7:0] last_tag_syndrome;
  logic [7:0] last_dir_syndrome;
  logic [LINE_A_W-1:0] last_data_addr;
  logic [3:0] last_data_word;
  logic [6:0] last_data_syndrome;
  logic last_data_double;
  logic [SET_W+3:0] last_data_index;

  always @(posedge clk) begin
    if (!rst) begin
      if (tag_ce_pulse || tag_ue_pulse) begin
        last_tag_set = tag_err_set;
        last_tag_way = tag_err_way;
        last_tag_syndrome = tag_err_syndrome;
      end
      if (dir_ce_pulse || dir_ue_pulse) begin
        dir_ue_seen += int'(dir_ue_pulse);
        last_dir_set = dir_err_set;
        last_dir_way = dir_err_way;
        last_dir_addr = dir_err_addr;
        last_dir_syndrome = dir_err_syndrome;
      end
      if (data_ce_pulse || data_ue_pulse) begin
        data_ce_words += int'(data_ce_count);
        data_ue_words += int'(data_ue_count);
        last_data_addr = data_err_addr;
        last_data_word = data_err_word;
        last_data_syndrome = data_err_syndrome;
        last_data_double = data_err_double;
        last_data_index = data_err_index;
      end
    end
  end

  // Stand in for ERR_INJECT: the applied pulse disarms it
  int inject_applied_seen = 0;

  always @(posedge clk) begin
    if (!rst && inject_armed && inject_applied) begin
      inject_armed <= 1'b0;
      inject_applied_seen++;
    end
    if (!rst && !inject_armed && inject_applied) begin
      check(1'b0, "injection applied while disarmed");
    end
  end

  // Victim writes into the write-back slots, and fills served from a slot.
  // The memory unit must take wb_ready, and a fill must read a slot, only
  // after the slot's victim write.
  longint victim_write_cycle[8];
  longint ready_gap_min = 0;
  int slot_fills = 0;

  always @(posedge clk) begin
    if (rst) begin
      foreach (victim_write_cycle[slot]) victim_write_cycle[slot] = -1;
    end else begin
      if (dut.mem_unit.s4_wb_alloc) victim_write_cycle[dut.mem_unit.wb_alloc_idx] = -1;
      if (dut.mem_unit.wb_ready) begin
        longint gap;
        gap = cycle - victim_write_cycle[dut.mem_unit.wb_ready_slot];
        if (victim_write_cycle[dut.mem_unit.wb_ready_slot] < 0 || gap < 1) begin
          check(1'b0, $sformatf("wb_ready for slot %0d before its victim write",
                                dut.mem_unit.wb_ready_slot));
        end else if (ready_gap_min == 0 || gap < ready_gap_min) begin
          ready_gap_min = gap;
        end
      end
      if (dut.mem_unit.victim_valid) victim_write_cycle[dut.mem_unit.victim_slot] = cycle;
      if (dut.mem_unit.disp_to_slot) slot_fills++;
      if (dut.mem_unit.u_wb_buffer.serve_read &&
          !(victim_write_cycle[dut.mem_unit.u_wb_buffer.read_next_slot] < cycle)) begin
        check(1'b0, $sformatf("fill reads slot %0d in the cycle of its victim write or before it",
                              dut.mem_unit.u_wb_buffer.read_next_slot));
      end
    end
  end

  // Agent classes
  function automatic int class_of(int agent);
    return int'(class_map[2*agent+:2] == 2'd3 ? 2'd2 : class_map[2*agent+:2]);
  endfunction

  // Without accelerator caches a CPU cluster stands in for an accelerator
  // owner and takes the whole line
  function automatic int owner_for(int agent);
    return (ACC_EN != 0) ? agent : 15 - agent;
  endfunction

  function automatic logic [15:0] owner_mask(logic [15:0] mask);
    return (ACC_EN != 0) ? mask : 16'hFFFF;
  endfunction

  // Line address of a tag and set in slice 0
  function automatic line_t line_of(int tag, int set);
    line_t line;
    line = '0;
    line[`BBL_SLICE_W+:SET_W] = set[SET_W-1:0];
    line[LINE_A_W-1:`BBL_SLICE_W+SET_W] = tag[LINE_A_W-`BBL_SLICE_W-SET_W-1:0];
    return line;
  endfunction

  // Reference values and agent ownership
  data_t golden[line_t];
  data_t held[line_t];
  logic [15:0] golden_poison[line_t];
  logic [15:0] owned[16][line_t];
  int inv_seen[16];
  int fwd_seen[16];
  int wb_ack_seen[16];
  line_t wb_ack_line[16];
  logic [15:0] wb_ack_mask[16];
  int wtfwd_seen[16];
  bit hold_fwd[16];
  logic [31:0] rng = 32'h0BAD_5EED;

  function automatic logic [31:0] random32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic data_t golden_line(line_t line);
    if (!golden.exists(line)) golden[line] = axi_mem.line_value(line);
    return golden[line];
  endfunction

  // Owners answer with the words they hold, which later requests at the home
  // have not yet changed
  function automatic data_t held_line(line_t line);
    return held.exists(line) ? held[line] : golden_line(line);
  endfunction

  function automatic void hold_words(line_t line, logic [15:0] mask, data_t value);
    data_t copy;
    copy = held_line(line);
    for (int word = 0; word < `BBL_WORDS; word++) begin
      if (mask[word]) copy[word*`BBL_WORD_W+:`BBL_WORD_W] = value[word*`BBL_WORD_W+:`BBL_WORD_W];
    end
    held[line] = copy;
  endfunction

  function automatic logic [15:0] poison_of(line_t line);
    return golden_poison.exists(line) ? golden_poison[line] : 16'h0;
  endfunction

  // Atomics the home carries out: one word or an aligned pair, a known code,
  // from a compute unit, to this slice
  function automatic bit amo_legal(int agent, line_t line, logic [15:0] mask, logic [3:0] amo);
    bit pair;
    bit from_unit;
    bit one_word;
    pair = 1'b0;
    for (int index = 0; index < 8; index++) if (mask == (16'h3 << (2 * index))) pair = 1'b1;
    from_unit = (class_of(agent) == 1) || ((ACC_EN == 0) && (class_of(agent) == 2));
    one_word  = ($countones(mask) == 1);
    return (AMO_EN != 0) && from_unit && (amo <= `BBL_AMO_LAST) && (line[1:0] == 2'd0) && (pair || one_word);
  endfunction

  // Reference atomic on a word pair; a 32-bit operation uses the low word
  function automatic logic [63:0] amo_ref(logic [3:0] code, bit wide, logic [63:0] old_value,
                                          logic [63:0] operand);
    logic [63:0] result;
    longint signed old_signed;
    longint signed operand_signed;
    longint unsigned old_unsigned;
    longint unsigned operand_unsigned;
    if (wide) begin
      old_signed = old_value;
      operand_signed = operand;
      old_unsigned = old_value;
      operand_unsigned = operand;
    end else begin
      old_signed = longint'(signed'(old_value[31:0]));
      operand_signed = longint'(signed'(operand[31:0]));
      old_unsigned = longint'(old_value[31:0]);
      operand_unsigned = longint'(operand[31:0]);
    end
    case (code)
      `BBL_AMO_SWAP: result = operand;
      `BBL_AMO_ADD: result = old_value + operand;
      `BBL_AMO_AND: result = old_value & operand;
      `BBL_AMO_OR: result = old_value | operand;
      `BBL_AMO_XOR: result = old_value ^ operand;
      `BBL_AMO_MIN: result = (old_signed <= operand_signed) ? old_value : operand;
      `BBL_AMO_MAX: result = (old_signed >= operand_signed) ? old_value : operand;
      `BBL_AMO_MINU: result = (old_unsigned <= operand_unsigned) ? old_value : operand;
      default: result = (old_unsigned >= operand_unsigned) ? old_value : operand;
    endcase
    if (!wide) result[63:32] = 32'h0;
    return result;
  endfunction

  function automatic logic [15:0] owned_by(int agent, line_t line);
    return owned[agent].exists(line) ? owned[agent][line] : 16'h0;
  endfunction

  function automatic data_t random_line();
    data_t value;
    for (int word = 0; word < `BBL_WORDS; word++) begin
      value[word*`BBL_WORD_W+:`BBL_WORD_W] = random32();
    end
    return value;
  endfunction

  // An owner writes its own words
  task automatic store(int agent, line_t line, logic [15:0] mask);
    data_t value;
    value = golden_line(line);
    check((owned_by(agent, line) & mask) == mask, $sformatf("agent %0d stores unowned words", agent
          ));
    for (int word = 0; word < `BBL_WORDS; word++) begin
      if (mask[word]) value[word*`BBL_WORD_W+:`BBL_WORD_W] = random32();
    end
    golden[line] = value;
    hold_words(line, mask, value);
  endtask

  task automatic store_word(int agent, line_t line, int word, logic [31:0] word_value);
    data_t value;
    value = golden_line(line);
    check(owned_by(agent, line) [word], $sformatf("agent %0d stores an unowned word", agent));
    value[word*`BBL_WORD_W+:`BBL_WORD_W] = word_value;
    golden[line] = value;
    hold_words(line, 16'h1 << word, value);
  endtask

  // Outstanding requests
  typedef struct {
    bit          active;
    bit          done;
    int          agent;
    logic [4:0]  txn;
    logic [4:0]  kind;
    line_t       line;
    logic [15:0] mask;
    logic [15:0] covered;
    logic [15:0] nacked;
    data_t       expect_data;
    logic [15:0] expect_poison;
    data_t       write_data;
    logic [15:0] write_poison;
    bit          check_data;
    logic [15:0] poisoned;
    bit          got_err;
    logic [3:0]  err_code;
    longint      accept_cycle;
    longint      last_flit_cycle;
    int          flits;
  } request_t;

  request_t requests[int];
  int amo_done_count = 0;
  longint amo_done_at[$];
  int issued = 0;
  logic [4:0] next_txn[16];
  logic [`BBL_REQ_FLIT_W-1:0] req_q[3][$];
  int req_key_q[3][$];

  function automatic int key_of(int agent, logic [4:0] txn);
    return agent * 32 + int'(txn);
  endfunction

  function automatic logic [FLIT_W-1:0] half_flit(
      logic [4:0] kind, logic [4:0] src, logic [4:0] dst, line_t line, logic [15:0] mask,
      logic [3:0] req, logic [4:0] txn, logic [4:0] htxn, bit half, data_t data);
    logic [FLIT_W-1:0] flit;
    flit = '0;
    flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] = kind;
    flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB] = src;
    flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB] = dst;
    flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB] = line;
    flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB] = mask;
    flit[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB] = req;
    flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB] = txn;
    flit[`BBL_HDR_HTXN_MSB:`BBL_HDR_HTXN_LSB] = htxn;
    flit[`BBL_HDR_HALF_BIT] = half;
    flit[`BBL_FLIT_DATA_MSB:`BBL_FLIT_DATA_LSB] = half ? data[`BBL_LINE_W-1:`BBL_HALF_W] :
        data[`BBL_HALF_W-1:0];
    return flit;
  endfunction

  // Queue a request from an agent and return its key
  // Atomics issued while this is set race with others; their old values are
  // collected instead of checked
  bit amo_unordered = 1'b0;
  logic [31:0] amo_returned[$];

  function automatic int issue(int agent, logic [4:0] kind, line_t line, logic [15:0] mask,
                               data_t data = '0, logic [3:0] amo = 4'd0,
                               logic [15:0] poison = 16'h0);
    request_t request;
    logic [`BBL_REQ_FLIT_W-1:0] flit;
    int key;
    logic [4:0] txn;
    txn = next_txn[agent];
    for (int tries = 0; tries < 32; tries++) begin
      if (!(requests.exists(key_of(agent, txn)) && requests[key_of(agent, txn)].active)) break;
      txn++;
    end
    if (requests.exists(key_of(agent, txn)) && requests[key_of(agent, txn)].active) begin
      $fatal(1, "agent %0d has every transaction tag outstanding", agent);
    end
    next_txn[agent] = txn + 1;
    key = key_of(agent, txn);
    issued++;
    request = '{default: '0};
    request.active = 1'b1;
    request.agent = agent;
    request.txn = txn;
    request.kind = kind;
    request.line = line;
    request.mask = mask;
    request.expect_data = golden_line(line);
    request.check_data = 1'b1;
    request.expect_poison = poison_of(line);
    request.write_data = data;
    request.write_poison = poison;
    request.accept_cycle = -1;
    requests[key] = request;
    if ((kind == `BBL_REQ_WT) || (kind == `BBL_REQ_WTFWD) || (kind == `BBL_REQ_WB)) begin
      data_t value;
      logic [15:0] marks;
      value = golden_line(line);
      marks = poison_of(line);
      for (int word = 0; word < `BBL_WORDS; word++) begin
        if (mask[word] && ((kind != `BBL_REQ_WB) || owned_by(agent, line) [word])) begin
          value[word*`BBL_WORD_W+:`BBL_WORD_W] = poison[word] ? `BBL_POISON_DATA :
              data[word*`BBL_WORD_W+:`BBL_WORD_W];
          marks[word] = poison[word];
        end
      end
      golden[line] = value;
      golden_poison[line] = marks;
    end
    if ((kind == `BBL_REQ_WTDATA) && amo_unordered) begin
      requests[key].check_data = 1'b0;
    end else if ((kind == `BBL_REQ_WTDATA) && amo_legal(agent, line, mask, amo)) begin
      data_t value;
      logic [15:0] marks;
      logic [63:0] old_pair;
      logic [63:0] operand_pair;
      logic [63:0] new_pair;
      logic [1:0] old_marks;
      logic [1:0] operand_marks;
      int low;
      bit wide;
      value = golden_line(line);
      marks = poison_of(line);
      low   = 0;
      while (!mask[low]) low++;
      wide = (mask[low+1] == 1'b1) && (low % 2 == 0) && (low < 15);
      old_pair = wide ? value[low*32+:64] : {32'h0, value[low*32+:32]};
      operand_pair = wide ? data[low*32+:64] : {32'h0, data[low*32+:32]};
      old_marks = wide ? marks[low+:2] : {1'b0, marks[low]};
      operand_marks = wide ? poison[low+:2] : {1'b0, poison[low]};
      if (old_marks == 2'b00) begin
        new_pair = amo_ref(amo, wide, old_pair, operand_pair);
        for (int index = 0; index < (wide ? 2 : 1); index++) begin
          value[(low+index)*32+:32] = (operand_marks != 2'b00) ? `BBL_POISON_DATA :
              new_pair[index*32+:32];
          marks[low+index] = (operand_marks != 2'b00);
        end
      end
      golden[line] = value;
      golden_poison[line] = marks;
    end
    flit = '0;
    flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] = kind;
    flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB] = 5'(agent);
    flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB] = HOME_NODE;
    flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB] = line;
    flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB] = mask;
    flit[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB] = 4'(agent);
    flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB] = txn;
    flit[`BBL_HDR_AMO_MSB:`BBL_HDR_AMO_LSB] = amo;
    flit[`BBL_REQ_DATA_MSB:`BBL_REQ_DATA_LSB] = data;
    flit[`BBL_REQ_POISON_MSB:`BBL_REQ_POISON_LSB] = poison;
    req_q[class_of(agent)].push_back(flit);
    req_key_q[class_of(agent)].push_back(key);
    return key;
  endfunction

  // Request plane sender, one flit per cycle, credits per pool
  int req_credits [3];
  int req_rr = 0;
  bit req_sent;
  bit req_link_up;

  assign req_link_up = s_req_tx_ready && s_req_rx_ready;

  always @(posedge clk) begin
    if (rst) begin
      s_req_tx_ready <= 1'b0;
      s_req_valid <= 1'b0;
      for (int pool = 0; pool < 3; pool++) req_credits[pool] = 0;
    end else begin
      s_req_tx_ready <= 1'b1;
      s_req_valid <= 1'b0;
      if (!req_link_up) begin
        for (int pool = 0; pool < 3; pool++) req_credits[pool] = 0;
      end else begin
        for (int pool = 0; pool < 3; pool++) if (s_req_credit[pool]) req_credits[pool]++;
        req_sent = 1'b0;
        for (int step = 0; step < 3; step++) begin
          int pool;
          pool = (req_rr + step) % 3;
          if (!req_sent && (req_q[pool].size() != 0) && (req_credits[pool] != 0)) begin
            int key;
            req_sent = 1'b1;
            s_req_valid <= 1'b1;
            s_req_flit  <= req_q[pool].pop_front();
            s_req_pool  <= 2'(pool);
            key = req_key_q[pool].pop_front();
            requests[key].accept_cycle = cycle;
            req_credits[pool]--;
            req_rr = (pool + 1) % 3;
            break;
          end
        end
      end
    end
  end

  // Deliver one response flit to its requester and check it
  function automatic void deliver(logic [FLIT_W-1:0] flit, longint flit_cycle);
    logic [4:0] kind;
    logic [3:0] agent;
    logic [4:0] txn;
    logic [15:0] mask;
    logic [15:0] words;
    bit half;
    int key;
    kind  = flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB];
    agent = flit[`BBL_HDR_DST_LSB+:4];
    txn   = flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB];
    mask  = flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB];
    half  = flit[`BBL_HDR_HALF_BIT];
    key   = key_of(int'(agent), txn);
    if (!requests.exists(key) || !requests[key].active) begin
      check(1'b0, $sformatf(
            "response type %0h to agent %0d txn %0d has no request", kind, agent, txn));
      return;
    end
    requests[key].flits++;
    requests[key].last_flit_cycle = flit_cycle;
    check(flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB] == requests[key].line, $sformatf(
          "response address for agent %0d txn %0d", agent, txn));
    if (kind == `BBL_RSP_ERR) begin
      requests[key].got_err = 1'b1;
      requests[key].err_code = flit[`BBL_HDR_AMO_MSB:`BBL_HDR_AMO_LSB];
      words = requests[key].mask;
    end else if ((kind == `BBL_RSP_V) || (kind == `BBL_RSP_S) || (kind == `BBL_RSP_ODATA) ||
                 (kind == `BBL_RSP_WTDATA)) begin
      words = mask & (half ? 16'hFF00 : 16'h00FF);
      check((kind != `BBL_RSP_WTDATA) || (requests[key].kind == `BBL_REQ_WTDATA), $sformatf(
            "RspWTdata to agent %0d txn %0d answers an atomic", agent, txn));
      for (int word = 0; word < `BBL_WORDS; word++) begin
        if (words[word] && flit[`BBL_FLIT_POISON_LSB+word%8]) begin
          requests[key].poisoned[word] = 1'b1;
          check(expect_inject || requests[key].expect_poison[word], $sformatf(
                "agent %0d line %h word %0d poisoned", agent, requests[key].line, word));
        end else if (words[word] && requests[key].check_data) begin
          logic [31:0] got;
          logic [31:0] want;
          got  = flit[`BBL_FLIT_DATA_LSB+(word%8)*32+:32];
          want = requests[key].expect_data[word*32+:32];
          check(got == want, $sformatf(
                "agent %0d line %h word %0d got %h want %h",
                agent,
                requests[key].line,
                word,
                got,
                want
                ));
          check(flit[`BBL_FLIT_POISON_LSB+word%8] == requests[key].expect_poison[word], $sformatf(
                "agent %0d line %h word %0d poison %0b",
                agent,
                requests[key].line,
                word,
                flit[`BBL_FLIT_POISON_LSB+word%8]
                ));
        end else if (words[word] && (kind == `BBL_RSP_WTDATA)) begin
          amo_returned.push_back(flit[`BBL_FLIT_DATA_LSB+(word%8)*32+:32]);
        end
      end
    end else if (kind == `BBL_RSP_NACK) begin
      words = mask;
      requests[key].nacked |= mask;
    end else begin
      words = mask;
    end
    check((requests[key].covered & words) == 16'h0, $sformatf(
          "agent %0d txn %0d word answered twice", agent, txn));
    requests[key].covered |= words;
    if (requests[key].covered == requests[key].mask) begin
      requests[key].active = 1'b0;
      requests[key].done   = 1'b1;
      if (requests[key].kind == `BBL_REQ_WTDATA) begin
        amo_done_count++;
        amo_done_at.push_back(flit_cycle);
      end
      if ((requests[key].kind == `BBL_REQ_O) || (requests[key].kind == `BBL_REQ_ODATA)) begin
        if (!requests[key].got_err) begin
          hold_words(requests[key].line, requests[key].mask, requests[key].expect_data);
          owned[agent][requests[key].line] = owned_by(int'(agent), requests[key].line) |
              requests[key].mask;
        end
      end
      if ((requests[key].kind == `BBL_REQ_WTFWD) && !requests[key].got_err) begin
        owned[agent][requests[key].line] =
            owned_by(int'(agent), requests[key].line) & ~requests[key].mask;
      end
    end
  endfunction

  // Response links out of the slice
  int rsp_owed[2];
  int rsp_credit_period = 1;
  bit [1:0] rsp_hold = 2'b00;
  int responses_seen = 0;

  always @(posedge clk) begin
    if (rst) begin
      m_rsp_rx_ready <= 2'b00;
      m_rsp_credit   <= 2'b00;
      rsp_owed[0] = `BBL_RSP_CREDITS;
      rsp_owed[1] = `BBL_RSP_CREDITS;
    end else begin
      m_rsp_rx_ready <= 2'b11;
      for (int link = 0; link < 2; link++) begin
        if (!(m_rsp_tx_ready[link] && m_rsp_rx_ready[link])) begin
          rsp_owed[link] = `BBL_RSP_CREDITS;
          m_rsp_credit[link] <= 1'b0;
        end else begin
          if (m_rsp_valid[link]) begin
            logic [FLIT_W-1:0] flit;
            flit = m_rsp_flit[link*FLIT_W+:FLIT_W];
            check(flit[`BBL_HDR_DST_LSB] == link[0], "response on the wrong link");
            check(flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB] == HOME_NODE, "response source");
            // The flit sampled at this edge was on the link in the previous cycle
            deliver(flit, cycle - 1);
            responses_seen++;
            rsp_owed[link]++;
          end
          // A slow receiver returns a credit only every few cycles
          if ((rsp_owed[link] != 0) && !rsp_hold[link] && ((cycle % rsp_credit_period) == 0)) begin
            m_rsp_credit[link] <= 1'b1;
            rsp_owed[link]--;
          end else begin
            m_rsp_credit[link] <= 1'b0;
          end
        end
      end
    end
  end

  // Forward plane out of the slice
  logic [FLIT_W-1:0] fwd_q[$];
  int fwd_owed;

  always @(posedge clk) begin
    if (rst) begin
      m_fwd_rx_ready <= 1'b0;
      m_fwd_credit   <= 1'b0;
      fwd_owed = `BBL_FWD_CREDITS;
    end else begin
      m_fwd_rx_ready <= 1'b1;
      if (!(m_fwd_tx_ready && m_fwd_rx_ready)) begin
        fwd_owed = `BBL_FWD_CREDITS;
        m_fwd_credit <= 1'b0;
      end else begin
        if (m_fwd_valid) begin
          fwd_q.push_back(m_fwd_flit);
          fwd_owed++;
        end
        m_fwd_credit <= (fwd_owed != 0);
        if (fwd_owed != 0) fwd_owed--;
      end
    end
  end

  // Response plane into the slice
  logic [FLIT_W-1:0] home_q[$];
  int home_credits;

  always @(posedge clk) begin
    if (rst) begin
      s_rsp_tx_ready <= 1'b0;
      s_rsp_valid <= 1'b0;
      home_credits = 0;
    end else begin
      s_rsp_tx_ready <= 1'b1;
      s_rsp_valid <= 1'b0;
      if (!(s_rsp_tx_ready && s_rsp_rx_ready)) begin
        home_credits = 0;
      end else begin
        if (s_rsp_credit) home_credits++;
        if ((home_q.size() != 0) && (home_credits != 0)) begin
          s_rsp_valid <= 1'b1;
          s_rsp_flit  <= home_q.pop_front();
          home_credits--;
        end
      end
    end
  end

  // Send a message to the home, one flit per touched half
  function automatic void send_home(logic [4:0] kind, int agent, line_t line, logic [15:0] mask,
                                    logic [3:0] req, logic [4:0] txn, logic [4:0] htxn,
                                    bit with_data);
    data_t value;
    value = held_line(line);
    if (!with_data) begin
      home_q.push_back(half_flit(kind, 5'(agent), HOME_NODE, line, mask, req, txn, htxn, 1'b0, '0));
    end else begin
      if (mask[7:0] != 0) begin
        home_q.push_back(half_flit(
                         kind, 5'(agent), HOME_NODE, line, mask, req, txn, htxn, 1'b0, value));
      end
      if (mask[15:8] != 0) begin
        home_q.push_back(half_flit(
                         kind, 5'(agent), HOME_NODE, line, mask, req, txn, htxn, 1'b1, value));
      end
    end
  endfunction

  // Send a message from an owner straight to a requester
  function automatic void send_peer(logic [4:0] kind, int agent, line_t line, logic [15:0] mask,
                                    logic [3:0] req, logic [4:0] txn, bit with_data);
    data_t value;
    value = held_line(line);
    if (!with_data) begin
      deliver(half_flit(kind, 5'(agent), 5'(req), line, mask, req, txn, 5'd0, 1'b0, '0), cycle);
    end else begin
      if (mask[7:0] != 0) begin
        deliver(half_flit(kind, 5'(agent), 5'(req), line, mask, req, txn, 5'd0, 1'b0, value),
                cycle);
      end
      if (mask[15:8] != 0) begin
        deliver(half_flit(kind, 5'(agent), 5'(req), line, mask, req, txn, 5'd0, 1'b1, value),
                cycle);
      end
    end
  endfunction

  // Agent models answer forwards in arrival order
  task automatic serve_forward(logic [FLIT_W-1:0] flit);
    logic [4:0] kind;
    int agent;
    logic [3:0] req;
    logic [4:0] txn;
    logic [4:0] htxn;
    logic [15:0] mask;
    logic [15:0] mine;
    logic [15:0] back;
    line_t line;
    bit cpu;
    kind  = flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB];
    agent = int'(flit[`BBL_HDR_DST_LSB+:4]);
    req   = flit[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB];
    txn   = flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB];
    htxn  = flit[`BBL_HDR_HTXN_MSB:`BBL_HDR_HTXN_LSB];
    mask  = flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB];
    line  = flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB];
    cpu   = (class_of(agent) == 0);
    mine  = owned_by(agent, line);
    check(flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB] == HOME_NODE, "forward source");
    check(flit[`BBL_HDR_DST_MSB] == 1'b0, "forward to an agent node");
    fwd_seen[agent]++;
    case (kind)
      `BBL_FWD_INV: begin
        inv_seen[agent]++;
        send_home(`BBL_RSP_INV_ACK, agent, line, mask, req, txn, htxn, 1'b0);
      end
      `BBL_FWD_RVK_O: begin
        check((mine & mask) == mask, $sformatf(
              "FwdRvkO to agent %0d for words it does not own", agent));
        back = cpu ? mine : (mine & mask);
        send_home(`BBL_RSP_RVK_O, agent, line, back, req, txn, htxn, 1'b1);
        owned[agent][line] = mine & ~back;
      end
      `BBL_FWD_REQ_S: begin
        check((mine & mask) == mask, $sformatf(
              "FwdReqS to agent %0d for words it does not own", agent));
        send_peer(`BBL_RSP_S, agent, line, mask, req, txn, 1'b1);
        back = cpu ? mine : (mine & mask);
        send_home(`BBL_RSP_RVK_O, agent, line, back, req, txn, htxn, 1'b1);
        owned[agent][line] = mine & ~back;
      end
      `BBL_FWD_REQ_O, `BBL_FWD_REQ_ODATA: begin
        check((mine & mask) == mask, $sformatf(
              "FwdReqO to agent %0d for words it does not own", agent));
        send_peer((kind == `BBL_FWD_REQ_O) ? `BBL_RSP_O : `BBL_RSP_ODATA, agent, line, mask, req,
                  txn, kind == `BBL_FWD_REQ_ODATA);
        back = mine & ~mask;
        if (cpu && (back != 0)) begin
          send_home(`BBL_RSP_RVK_O, agent, line, back, req, txn, htxn, 1'b1);
          owned[agent][line] = 16'h0;
        end else begin
          owned[agent][line] = mine & ~mask;
        end
      end
      `BBL_FWD_REQ_V: begin
        if ((mine & mask) != 0) send_peer(`BBL_RSP_V, agent, line, mine & mask, req, txn, 1'b1);
        if ((mask & ~mine) != 0)
          send_peer(`BBL_RSP_NACK, agent, line, mask & ~mine, req, txn, 1'b0);
      end
      `BBL_FWD_WB_ACK: begin
        int key;
        wb_ack_seen[agent]++;
        wb_ack_line[agent] = line;
        wb_ack_mask[agent] = mask;
        owned[agent][line] = mine & ~mask;
        key = key_of(agent, txn);
        if (requests.exists(
                key
            ) && requests[key].active && (requests[key].kind == `BBL_REQ_WB)) begin
          requests[key].covered = requests[key].mask;
          requests[key].active = 1'b0;
          requests[key].done = 1'b1;
        end else begin
          check(1'b0, $sformatf("FwdWBAck to agent %0d without a write-back", agent));
        end
      end
      `BBL_FWD_WTFWD: begin
        int key;
        bit known;
        bit half;
        logic [15:0] words;
        half  = flit[`BBL_HDR_HALF_BIT];
        words = mask & (half ? 16'hFF00 : 16'h00FF);
        key   = key_of(int'(req), txn);
        check(class_of(agent) == 2, $sformatf(
              "FwdWTfwd to agent %0d of class %0d", agent, class_of(agent)));
        check(htxn == 5'd0, "FwdWTfwd carries htxn 0");
        check((mine & mask) == mask, $sformatf(
              "FwdWTfwd to agent %0d for words it does not own", agent));
        check(words != 16'h0, "FwdWTfwd flit carries words of its half");
        known = requests.exists(key);
        if (known && requests[key].active && (requests[key].kind == `BBL_REQ_WTFWD)) begin
          check((mask & ~requests[key].mask) == 16'h0, "FwdWTfwd words belong to the request");
          for (int word = 0; word < `BBL_WORDS; word++) begin
            if (words[word]) begin
              logic [31:0] got;
              got = flit[`BBL_FLIT_DATA_LSB+(word%8)*32+:32];
              check(got == requests[key].write_data[word*32+:32], $sformatf(
                    "FwdWTfwd word %0d data", word));
              check(flit[`BBL_FLIT_POISON_LSB+word%8] == requests[key].write_poison[word],
                    $sformatf("FwdWTfwd word %0d poison", word));
            end
          end
        end else begin
          check(1'b0, $sformatf("FwdWTfwd to agent %0d without a ReqWTfwd", agent));
        end
        if (half || (mask[15:8] == 8'h0)) begin
          if (requests.exists(key)) hold_words(line, mask, golden_line(line));
          wtfwd_seen[agent]++;
          send_peer(`BBL_RSP_WT, agent, line, mask, req, txn, 1'b0);
        end
      end
      default: check(1'b0, $sformatf("unknown forward type %0h", kind));
    endcase
  endtask

  initial begin
    forever begin
      @(posedge clk);
      while ((fwd_q.size() != 0) && !hold_fwd[fwd_q[0][`BBL_HDR_DST_LSB+:4]]) begin
        serve_forward(fwd_q.pop_front());
      end
    end
  end

  // Wait helpers
  task automatic wait_done(int key, int limit = 4000);
    int waited;
    waited = 0;
    while (!requests[key].done && (waited < limit)) begin
      @(posedge clk);
      waited++;
    end
    check(requests[key].done, $sformatf(
          "request of agent %0d txn %0d completes", requests[key].agent, requests[key].txn));
  endtask

  function automatic bit all_quiet();
    foreach (requests[key]) if (requests[key].active) return 1'b0;
    return (fwd_q.size() == 0) && (home_q.size() == 0) && (tsb_busy_count == 0) &&
        (req_q[0].size() == 0) && (req_q[1].size() == 0) && (req_q[2].size() == 0) &&
        !dut.scrub.busy_reg && !dut.scrub.queue_valid;
  endfunction

  task automatic wait_quiet(int limit = 20000);
    int waited;
    waited = 0;
    while (!all_quiet() && (waited < limit)) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    check(all_quiet(), "slice drains");
  endtask

  task automatic expect_read(int agent, logic [4:0] kind, line_t line, logic [15:0] mask,
                             string what);
    int key;
    key = issue(agent, kind, line, mask);
    wait_done(key);
    check(requests[key].nacked == 16'h0, {what, ": no words refused"});
    check(!requests[key].got_err, {what, ": no error"});
  endtask

  task automatic wait_memory(line_t line, string what, int limit = 2000);
    int waited;
    waited = 0;
    while (!(axi_mem.mem.exists(
        line
    ) && (axi_mem.mem[line] == golden_line(
        line
    ))) && (waited < limit)) begin
      @(posedge clk);
      waited++;
    end
    check(axi_mem.mem.exists(line) && (axi_mem.mem[line] == golden_line(line)), what);
  endtask

  // Directed cases
  task automatic test_read_miss_hit();
    line_t line;
    int reads;
    $display("test: read miss then hit");
    line  = line_of(1, 1);
    reads = axi_mem.read_count;
    expect_read(4, `BBL_REQ_V, line, 16'hFFFF, "ReqV miss");
    check(axi_mem.read_count == reads + 1, "ReqV miss reads memory once");
    expect_read(5, `BBL_REQ_V, line, 16'h0F0F, "ReqV hit");
    expect_read(0, `BBL_REQ_S, line, 16'hFFFF, "ReqS hit");
    line = line_of(2, 1);
    expect_read(1, `BBL_REQ_S, line, 16'hFFFF, "ReqS miss");
    expect_read(6, `BBL_REQ_V, line, 16'h8001, "ReqV hit on shared line");
    check(axi_mem.read_count == reads + 2, "hits do not read memory");
    wait_quiet();
  endtask

  task automatic test_write_through();
    line_t line;
    int key;
    $display("test: write-through hit and miss");
    line = line_of(1, 1);
    key  = issue(5, `BBL_REQ_WT, line, 16'h0030, random_line());
    wait_done(key);
    expect_read(6, `BBL_REQ_V, line, 16'hFFFF, "read after ReqWT hit");
    line = line_of(3, 2);
    key  = issue(7, `BBL_REQ_WT, line, 16'h8000, random_line());
    wait_done(key);
    expect_read(4, `BBL_REQ_V, line, 16'hFFFF, "read after ReqWT miss");
    wait_quiet();
  endtask

  task automatic test_owner_forward();
    line_t line;
    int key;
    int count_before;
    $display("test: ReqO then ReqV forwarded to the owner");
    line = line_of(4, 3);
    key  = issue_owner(12, line, 16'h000F);
    wait_done(key);
    store(owner_for(12), line, owner_mask(16'h000F));
    count_before = fwd_seen[owner_for(12)];
    expect_read(4, `BBL_REQ_V, line, 16'hFFFF, "ReqV of an owned line");
    check(fwd_seen[owner_for(12)] == count_before + 1, "owner gets one FwdReqV");
    check(owned_by(owner_for(12), line) == owner_mask(16'h000F),
          "owner keeps its words after FwdReqV");
    wait_quiet();
  endtask

  task automatic test_reqs_owned();
    line_t line;
    int count_before;
    $display("test: ReqS to an owned line");
    line = line_of(5, 3);
    take_owner(13, line, 16'h00F0, "ReqO from ACC13");
    count_before = fwd_seen[owner_for(13)];
    expect_read(1, `BBL_REQ_S, line, 16'hFFFF, "ReqS of an owned line");
    check(fwd_seen[owner_for(13)] == count_before + 1, "owner gets one FwdReqS");
    wait_quiet();
    count_before = fwd_seen[owner_for(13)];
    expect_read(5, `BBL_REQ_V, line, 16'hFFFF, "ReqV after the revoke");
    check(fwd_seen[owner_for(13)] == count_before, "revoked words are served by the home");
    wait_quiet();
  endtask

  task automatic test_shared_invalidate();
    line_t line;
    int inv0;
    int inv1;
    int inv6;
    int key;
    $display("test: Shared line invalidated by a ReqWT");
    line = line_of(6, 4);
    expect_read(0, `BBL_REQ_S, line, 16'hFFFF, "ReqS from CPU0");
    expect_read(1, `BBL_REQ_S, line, 16'hFFFF, "ReqS from CPU1");
    inv0 = inv_seen[0];
    inv1 = inv_seen[1];
    inv6 = inv_seen[6];
    key  = issue(6, `BBL_REQ_WT, line, 16'h0020, random_line());
    wait_done(key);
    check(inv_seen[0] == inv0 + 1, "CPU0 invalidated");
    check(inv_seen[1] == inv1 + 1, "CPU1 invalidated");
    check(inv_seen[6] == inv6, "writer not invalidated");
    expect_read(7, `BBL_REQ_V, line, 16'hFFFF, "read after invalidating write");
    wait_quiet();
  endtask

  task automatic test_odata_with_sharers();
    line_t line;
    int inv2;
    int inv7;
    int key;
    $display("test: ReqOdata from a CPU with sharers");
    line = line_of(7, 4);
    expect_read(2, `BBL_REQ_S, line, 16'hFFFF, "ReqS from CPU2");
    expect_read(7, `BBL_REQ_S, line, 16'hFFFF, "ReqS from CU7");
    inv2 = inv_seen[2];
    inv7 = inv_seen[7];
    expect_read(2, `BBL_REQ_ODATA, line, 16'hFFFF, "ReqOdata from CPU2");
    check(inv_seen[7] == inv7 + 1, "CU7 invalidated");
    check(inv_seen[2] == inv2, "requester not invalidated");
    check(owned_by(2, line) == 16'hFFFF, "CPU2 owns the line");
    store(2, line, 16'hFFFF);
    wait_quiet();

    $display("test: write-back");
    key = issue(2, `BBL_REQ_WB, line, 16'hFFFF, golden_line(line));
    wait_done(key);
    check(owned_by(2, line) == 16'h0, "write-back drops ownership");
    expect_read(8, `BBL_REQ_V, line, 16'hFFFF, "read after write-back");
    wait_quiet();
  endtask

  task automatic test_back_to_back();
    line_t line;
    int keys[$];
    $display("test: back-to-back lookups to one line and one set");
    line = line_of(8, 5);
    keys.push_back(issue(4, `BBL_REQ_V, line, 16'hFFFF));
    keys.push_back(issue(4, `BBL_REQ_WT, line, 16'h0001, random_line()));
    keys.push_back(issue(4, `BBL_REQ_V, line, 16'h0003));
    keys.push_back(issue(4, `BBL_REQ_WT, line, 16'h0002, random_line()));
    keys.push_back(issue(4, `BBL_REQ_V, line, 16'hFFFF));
    for (int tag = 9; tag < 13; tag++) begin
      keys.push_back(issue(5, `BBL_REQ_V, line_of(tag, 5), 16'hFFFF));
    end
    for (int tag = 9; tag < 13; tag++) begin
      keys.push_back(issue(9, `BBL_REQ_V, line_of(tag, 5), 16'hFFFF));
    end
    foreach (keys[index]) wait_done(keys[index]);
    wait_quiet();
  endtask

  task automatic test_evictions();
    int set;
    line_t line_a;
    line_t line_b;
    int writes;
    int inv0;
    int inv1;
    int key;
    set = 9;
    line_a = line_of(20, set);
    line_b = line_of(21, set);
    ways_cu = 16'h0001;
    ways_cpu = 16'h0001;
    ways_acc = 16'h0001;

    $display("test: clean eviction");
    expect_read(4, `BBL_REQ_V, line_a, 16'hFFFF, "fill A");
    writes = axi_mem.write_count;
    expect_read(4, `BBL_REQ_V, line_b, 16'hFFFF, "fill B over clean A");
    wait_quiet();
    check(axi_mem.write_count == writes, "clean victim not written");
    expect_read(5, `BBL_REQ_V, line_a, 16'hFFFF, "refill A");

    $display("test: dirty eviction");
    key = issue(6, `BBL_REQ_WT, line_a, 16'h0108, random_line());
    wait_done(key);
    expect_read(4, `BBL_REQ_V, line_b, 16'hFFFF, "fill B over dirty A");
    wait_memory(line_a, "dirty A written to memory");
    expect_read(4, `BBL_REQ_V, line_a, 16'hFFFF, "read A back");

    $display("test: shared eviction");
    expect_read(0, `BBL_REQ_S, line_b, 16'hFFFF, "CPU0 shares B");
    expect_read(1, `BBL_REQ_S, line_b, 16'hFFFF, "CPU1 shares B");
    inv0 = inv_seen[0];
    inv1 = inv_seen[1];
    expect_read(0, `BBL_REQ_S, line_a, 16'hFFFF, "CPU0 fills A over shared B");
    check(inv_seen[0] == inv0 + 1, "victim sharer CPU0 invalidated, requester included");
    check(inv_seen[1] == inv1 + 1, "victim sharer CPU1 invalidated");
    wait_quiet();

    if (ACC_EN != 0) begin
      $display("test: eviction of a line owned by three agents");
      expect_read(12, `BBL_REQ_O, line_b, 16'h000F, "ACC12 owns B words 0-3");
      store(12, line_b, 16'h000F);
      expect_read(13, `BBL_REQ_O, line_b, 16'h0300, "ACC13 owns B words 8-9");
      store(13, line_b, 16'h0300);
      expect_read(14, `BBL_REQ_ODATA, line_b, 16'h1000, "ACC14 owns B word 12");
      store(14, line_b, 16'h1000);
    end else begin
      $display("test: eviction of a line owned whole by a CPU");
      take_owner(12, line_b, 16'h000F, "B owned");
    end
    expect_read(4, `BBL_REQ_V, line_a, 16'hFFFF, "fill A over owned B");
    check((owned_by(owner_for(12), line_b) | owned_by(13, line_b) | owned_by(14, line_b)) == 16'h0,
          "every owner of B recalled");
    wait_memory(line_b, "recalled B written to memory");
    expect_read(7, `BBL_REQ_V, line_b, 16'hFFFF, "read B back");
    wait_quiet();

    $display("test: miss with every permitted way held");
    take_owner(12, line_a, 16'h0001, "ACC12 owns A word 0");
    hold_fwd[owner_for(12)] = 1'b1;
    begin
      int first;
      int second;
      first = issue(4, `BBL_REQ_V, line_b, 16'hFFFF);
      repeat (40) @(posedge clk);
      second = issue(5, `BBL_REQ_V, line_of(22, set), 16'hFFFF);
      repeat (60) @(posedge clk);
      check(!requests[first].done && !requests[second].done, "both misses wait for the recall");
      check(tsb_busy_count == 2, "second miss waits in its own entry");
      hold_fwd[owner_for(12)] = 1'b0;
      wait_done(first);
      wait_done(second);
    end
    wait_memory(line_a, "recalled A written to memory");
    wait_quiet();
    ways_cu  = 16'hFFFF;
    ways_cpu = 16'hFFFF;
    ways_acc = 16'hFFFF;
  endtask

  // A dirty victim waits in its slot while memory holds back the write
  // response, so a refill of its line is served from the slot. The victim
  // reaches the memory unit two cycles after S4, and the slot's wb_ready
  // comes a cycle after that at the earliest.
  task automatic test_victim_refill();
    line_t line_a;
    line_t line_b;
    line_t line_c;
    int reads;
    int fills;
    int evict_key;
    int key;
    $display("test: refills served from the write-back slot of their victim");
    line_a = line_of(410, 12);
    line_b = line_of(411, 12);
    line_c = line_of(412, 12);
    use_way(3);
    axi_mem.hold_b = 1'b1;

    // Dirty A, evict it with B and read it straight back
    expect_read(4, `BBL_REQ_V, line_a, 16'hFFFF, "fill A");
    key = issue(5, `BBL_REQ_WT, line_a, 16'h8421, random_line());
    wait_done(key);
    reads = axi_mem.read_count;
    fills = slot_fills;
    evict_key = issue(4, `BBL_REQ_V, line_b, 16'hFFFF);
    key = issue(6, `BBL_REQ_V, line_a, 16'hFFFF);
    wait_done(evict_key);
    wait_done(key);
    check(axi_mem.read_count == reads + 1 && slot_fills == fills + 1,
          "refill of A served from the slot of its victim");

    // Dirty A again and evict it into a second slot of the same line
    key = issue(5, `BBL_REQ_WT, line_a, 16'h1248, random_line());
    wait_done(key);
    reads = axi_mem.read_count;
    fills = slot_fills;
    evict_key = issue(4, `BBL_REQ_V, line_c, 16'hFFFF);
    key = issue(7, `BBL_REQ_V, line_a, 16'hFFFF);
    wait_done(evict_key);
    wait_done(key);
    check(axi_mem.read_count == reads + 1 && slot_fills == fills + 1,
          "second refill of A served from the newer slot");

    // Let the writes finish in eviction order
    axi_mem.hold_b = 1'b0;
    wait_memory(line_a, "the newer copy of A written last");
    wait_quiet();
    $display("  fewest cycles from a victim write to its slot's wb_ready: %0d", ready_gap_min);
    check(ready_gap_min == 1, "a slot's wb_ready came in the cycle after its victim write");
    ways_cpu = 16'hFFFF;
    ways_cu  = 16'hFFFF;
    ways_acc = 16'hFFFF;
  endtask

  // Without accelerator caches a line changes hands whole between CPUs
  task automatic revocations_whole_line();
    line_t line;
    int key;
    int seen;
    $display("test: ReqOdata moves a whole CPU line to another CPU");
    line = line_of(73, 10);
    expect_read(2, `BBL_REQ_ODATA, line, 16'hFFFF, "CPU2 takes line J");
    store(2, line, 16'hFFFF);
    expect_read(3, `BBL_REQ_ODATA, line, 16'hFFFF, "CPU3 takes line J from CPU2");
    check(owned_by(2, line) == 16'h0, "CPU2 gave up line J");
    check(owned_by(3, line) == 16'hFFFF, "CPU3 owns line J");
    store(3, line, 16'hFFFF);
    seen = fwd_seen[3];
    expect_read(9, `BBL_REQ_V, line, 16'hFFFF, "read J from its owner");
    check(fwd_seen[3] == seen + 1, "one FwdReqV to the owner");
    key = issue(3, `BBL_REQ_WB, line, 16'hFFFF, golden_line(line));
    wait_done(key);
    check(owned_by(3, line) == 16'h0, "write-back drops ownership");
    expect_read(10, `BBL_REQ_V, line, 16'hFFFF, "read J after the write-back");
    wait_quiet();
  endtask

  task automatic test_revocations();
    line_t line;
    int key;
    int inv0;
    int inv4;
    int seen12;
    int seen13;
    $display("test: CPU owner downgraded by ReqS stays a sharer");
    line = line_of(70, 10);
    expect_read(0, `BBL_REQ_ODATA, line, 16'hFFFF, "CPU0 takes line G");
    store(0, line, 16'hFFFF);
    expect_read(4, `BBL_REQ_S, line, 16'hFFFF, "CU4 reads G from its CPU owner");
    check(owned_by(0, line) == 16'h0, "CPU0 gave up G");
    wait_quiet();
    inv0 = inv_seen[0];
    inv4 = inv_seen[4];
    key  = issue(5, `BBL_REQ_WT, line, 16'h0002, random_line());
    wait_done(key);
    check(inv_seen[0] == inv0 + 1, "former CPU owner invalidated as a sharer");
    check(inv_seen[4] == inv4 + 1, "CU4 invalidated");
    expect_read(6, `BBL_REQ_V, line, 16'hFFFF, "read G after the write");
    wait_quiet();

    $display("test: ReqWT revokes a whole CPU line");
    line = line_of(71, 10);
    expect_read(1, `BBL_REQ_ODATA, line, 16'hFFFF, "CPU1 takes line H");
    store(1, line, 16'hFFFF);
    key = issue(6, `BBL_REQ_WT, line, 16'h0004, random_line());
    wait_done(key);
    check(owned_by(1, line) == 16'h0, "CPU1 returned every word");
    expect_read(7, `BBL_REQ_V, line, 16'hFFFF, "read H after the revoke");
    wait_quiet();

    if (ACC_EN == 0) begin
      revocations_whole_line();
      return;
    end

    $display("test: ReqWT revokes words of two owners");
    line = line_of(72, 10);
    expect_read(12, `BBL_REQ_O, line, 16'h00FF, "ACC12 owns I words 0-7");
    store(12, line, 16'h00FF);
    expect_read(13, `BBL_REQ_O, line, 16'hFF00, "ACC13 owns I words 8-15");
    store(13, line, 16'hFF00);
    key = issue(7, `BBL_REQ_WT, line, 16'h03C0, random_line());
    wait_done(key);
    check(owned_by(12, line) == 16'h003F, "ACC12 keeps words 0-5");
    check(owned_by(13, line) == 16'hFC00, "ACC13 keeps words 10-15");
    seen12 = fwd_seen[12];
    seen13 = fwd_seen[13];
    expect_read(8, `BBL_REQ_V, line, 16'hFFFF, "read I from home and both owners");
    check((fwd_seen[12] == seen12 + 1) && (fwd_seen[13] == seen13 + 1), "one FwdReqV per owner");
    wait_quiet();

    $display("test: ReqO takes part of a CPU line");
    line = line_of(73, 10);
    expect_read(2, `BBL_REQ_ODATA, line, 16'hFFFF, "CPU2 takes line J");
    store(2, line, 16'hFFFF);
    expect_read(14, `BBL_REQ_O, line, 16'h0003, "ACC14 takes J words 0-1");
    check(owned_by(2, line) == 16'h0, "CPU2 returned the words it kept");
    store(14, line, 16'h0003);
    expect_read(9, `BBL_REQ_V, line, 16'hFFFF, "read J");
    wait_quiet();

    $display("test: accelerator write-back of part of a line");
    line = line_of(74, 10);
    expect_read(12, `BBL_REQ_O, line, 16'h0F00, "ACC12 owns K words 8-11");
    store(12, line, 16'h0F00);
    key = issue(12, `BBL_REQ_WB, line, 16'h0F00, golden_line(line));
    wait_done(key);
    expect_read(10, `BBL_REQ_V, line, 16'hFFFF, "read K after the write-back");
    wait_quiet();
  endtask

  // Array geometry for error injection
  localparam TAG_W = LINE_A_W - `BBL_SLICE_W - SET_W;
  localparam TAG_ENTRY_W = TAG_W + 1 + $clog2(TAG_W + 1 + $clog2(TAG_W + 1) + 1) + 1;

  // The arrays are register file macros. A tag row and a directory row of
  // the 16 sets each span the 46-bit columns of a row of 32x46 files, and a
  // directory row holds the entries of the 16 ways. Each column function
  // covers its own bits and hands the rest to the column below, because a
  // generate index must be constant.
  localparam TAG_TILE_W = 46;
  localparam TAG_COLS = (16 * TAG_ENTRY_W + TAG_TILE_W - 1) / TAG_TILE_W;
  localparam DIR_TILE_W = 46;
  localparam DIR_COLS = (16 * DIR_CODE_W + DIR_TILE_W - 1) / DIR_TILE_W;

  for (genvar col = 0; col < TAG_COLS; col++) begin : tag_col_gen
    localparam LOWER = (col > 0) ? col - 1 : 0;

    function automatic logic [(col+1)*TAG_TILE_W-1:0] peek(int set);
      logic [TAG_TILE_W-1:0] word;
      word = dut.dir_pipe.tag_array.tag_ram.macro_gen.row_gen[0].col_gen[col].rf32_gen.macro.mem[set];
      if (col == 0) return word;
      return {word, tag_col_gen[LOWER].peek(set)[(LOWER+1)*TAG_TILE_W-1:0]};
    endfunction

    function automatic void flip(int set, int bit_index);
      if (bit_index / TAG_TILE_W == col) begin
        dut.dir_pipe.tag_array.tag_ram.macro_gen.row_gen[0].col_gen[col].rf32_gen.macro
            .mem[set][bit_index%TAG_TILE_W] ^= 1'b1;
      end else if (col > 0) begin
        tag_col_gen[LOWER].flip(set, bit_index);
      end
    endfunction
  end

  for (genvar col = 0; col < DIR_COLS; col++) begin : dir_col_gen
    localparam LOWER = (col > 0) ? col - 1 : 0;

    function automatic void flip(int set, int bit_index);
      if (bit_index / DIR_TILE_W == col) begin
        dut.dir_pipe.dir_array.dir_ram.macro_gen.row_gen[0].col_gen[col].rf32_gen.macro
            .mem[set][bit_index%DIR_TILE_W] ^= 1'b1;
      end else if (col > 0) begin
        dir_col_gen[LOWER].flip(set, bit_index);
      end
    endfunction
  end

  // Flip one bit of a tag row or of a directory entry
  function automatic void flip_tag(int set, int bit_index);
    tag_col_gen[TAG_COLS-1].flip(set, bit_index);
  endfunction

  function automatic void flip_dir(int set, int way, int bit_index);
    dir_col_gen[DIR_COLS-1].flip(set, way * DIR_CODE_W + bit_index);
  endfunction

  function automatic int find_way(line_t line);
    logic [16*TAG_ENTRY_W-1:0] entries;
    entries = tag_col_gen[TAG_COLS-1].peek(line[`BBL_SLICE_W+:SET_W]);
    for (int way = 0; way < 16; way++) begin
      if (entries[way*TAG_ENTRY_W+TAG_W] &&
          (entries[way*TAG_ENTRY_W+:TAG_W] == line[LINE_A_W-1:`BBL_SLICE_W+SET_W])) begin
        return way;
      end
    end
    return -1;
  endfunction

  task automatic test_ecc_correction();
    line_t line;
    int way;
    int set;
    int other;
    int tag_count;
    int dir_count;
    $display("test: tag and directory single-bit errors");
    set  = 12;
    line = line_of(100, set);
    expect_read(4, `BBL_REQ_V, line, 16'hFFFF, "fill the line");
    wait_quiet();
    way = find_way(line);
    check(way >= 0, "line found in the tag array");
    other = (way + 3) % 16;
    expect_ecc = 1'b1;
    tag_count = tag_ce_seen;
    flip_tag(set, way*TAG_ENTRY_W+2);
    flip_tag(set, other*TAG_ENTRY_W+TAG_W);
    expect_read(5, `BBL_REQ_V, line, 16'hFFFF, "read through two tag errors");
    check(tag_ce_seen == tag_count + 2, $sformatf(
          "two tag corrections (saw %0d)", tag_ce_seen - tag_count));
    tag_count = tag_ce_seen;
    expect_read(6, `BBL_REQ_V, line, 16'hFFFF, "read after the scrub");
    check(tag_ce_seen == tag_count, "tags scrubbed");
    check(find_way(line) == way, "line stays in its way");

    dir_count = dir_ce_seen;
    flip_dir(set, way, 5);
    expect_read(0, `BBL_REQ_S, line, 16'hFFFF, "ReqS through a directory error");
    check(dir_ce_seen == dir_count + 1, "one directory correction");
    dir_count = dir_ce_seen;
    expect_read(1, `BBL_REQ_S, line, 16'hFFFF, "ReqS after the directory write");
    check(dir_ce_seen == dir_count, "directory rewritten clean");
    wait_quiet();
    expect_ecc = 1'b0;
  endtask

  task automatic test_class_share();
    int grants[3];
    int window;
    int total;
    real share;
    real want[3];
    $display("test: class shares under a three-class flood");
    for (int set = 0; set < 16; set++) begin
      int agent;
      agent = (set < 5) ? (set % 4) : (set < 11) ? 4 + (set % 8) : 12 + (set % 4);
      expect_read(agent, (set < 5) ? `BBL_REQ_S : `BBL_REQ_V, line_of(90, set), 16'hFFFF,
                  "warm a line");
    end
    wait_quiet();
    for (int index = 0; index < 120; index++) begin
      void'(issue(index % 4, `BBL_REQ_S, line_of(90, index % 5), 16'hFFFF));
      void'(issue(4 + (index % 8), `BBL_REQ_V, line_of(90, 5 + (index % 6)), 16'hFFFF));
      void'(issue(12 + (index % 4), `BBL_REQ_V, line_of(90, 11 + (index % 5)), 16'hFFFF));
    end
    rsp_credit_period = 3;
    repeat (60) @(posedge clk);
    grants = '{0, 0, 0};
    window = 0;
    while ((req_q[0].size() > 8) && (req_q[1].size() > 8) && (req_q[2].size() > 8)) begin
      @(posedge clk);
      window++;
      for (int cls = 0; cls < 3; cls++) if (dut.ingress.sel_class[cls]) grants[cls]++;
    end
    rsp_credit_period = 1;
    total = grants[0] + grants[1] + grants[2];
    want = '{0.25, 0.5, 0.25};
    $display("class grants over %0d cycles: CPU %0d, CU %0d, ACC %0d (%0.2f lookups per cycle)",
             window, grants[0], grants[1], grants[2], real'(total) / real'(window));
    for (int cls = 0; cls < 3; cls++) begin
      share = real'(grants[cls]) / real'(total);
      check((share > want[cls] * 0.95) && (share < want[cls] * 1.05), $sformatf(
            "class %0d share %0.3f within 5%% of %0.3f", cls, share, want[cls]));
    end
    wait_quiet(40000);
  endtask

  // Shares under uneven weights while heads are often blocked by a full
  // response link or a set in flight
  bit share_feeding = 1'b0;

  task automatic feed_share_flood();
    int sent[3];
    sent = '{0, 0, 0};
    while (share_feeding) begin
      while (req_q[0].size() < 12) begin
        void'(issue(sent[0] % 4, `BBL_REQ_S, line_of(90, sent[0] % 5), 16'hFFFF));
        sent[0]++;
      end
      while (req_q[1].size() < 12) begin
        void'(issue(4 + (sent[1] % 8), `BBL_REQ_V, line_of(90, 5 + (sent[1] % 6)), 16'hFFFF));
        sent[1]++;
      end
      while (req_q[2].size() < 12) begin
        void'(issue(12 + (sent[2] % 4), `BBL_REQ_V, line_of(90, 11 + (sent[2] % 5)), 16'hFFFF));
        sent[2]++;
      end
      @(posedge clk);
    end
  endtask

  task automatic test_weighted_share();
    int settings[4][3] = '{'{1, 14, 1}, '{6, 6, 4}, '{4, 8, 4}, '{128, 64, 64}};
    int windows[4] = '{4000, 4000, 4000, 8000};
    int grants[3];
    int idle;
    int window;
    int sum;
    int total;
    real share;
    real want;
    $display("test: class shares under uneven weights with blocked heads");
    for (int set = 0; set < 16; set++) begin
      int agent;
      agent = (set < 5) ? (set % 4) : (set < 11) ? 4 + (set % 8) : 12 + (set % 4);
      expect_read(agent, (set < 5) ? `BBL_REQ_S : `BBL_REQ_V, line_of(90, set), 16'hFFFF,
                  "warm a line");
    end
    wait_quiet();
    rsp_credit_period = 2;
    share_feeding = 1'b1;
    fork
      feed_share_flood();
      begin
        foreach (settings[index]) begin
          weights = {8'(settings[index][2]), 8'(settings[index][1]), 8'(settings[index][0])};
          repeat (100) @(posedge clk);

          // Count grants while every class head waits
          grants = '{0, 0, 0};
          idle   = 0;
          window = 0;
          while (window < windows[index]) begin
            @(posedge clk);
            window++;
            if (dut.ingress.head_valid != 3'b111) idle++;
            for (int cls = 0; cls < 3; cls++) if (dut.ingress.sel_class[cls]) grants[cls]++;
          end
          total = grants[0] + grants[1] + grants[2];
          sum   = settings[index][0] + settings[index][1] + settings[index][2];
          $display("weights %0d, %0d, %0d: grants CPU %0d, CU %0d, ACC %0d in %0d cycles",
                   settings[index][0], settings[index][1], settings[index][2], grants[0],
                   grants[1], grants[2], window);
          check(idle == 0, $sformatf("every class head waits in the window (%0d cycles not)", idle
                ));
          for (int cls = 0; cls < 3; cls++) begin
            share = real'(grants[cls]) / real'(total);
            want  = real'(settings[index][cls]) / real'(sum);
            check((share > want * 0.95) && (share < want * 1.05), $sformatf(
                  "class %0d share %0.4f within 5%% of %0.4f", cls, share, want));
          end
        end
        share_feeding = 1'b0;
      end
    join
    rsp_credit_period = 1;
    weights = `BBL_WEIGHTS_RESET;
    wait_quiet(40000);
  endtask

  // Per-link class queues: turns while both links have room, and a held link
  // that does not block the class's requests for the other link
  task automatic test_link_queues();
    int sources[$];
    int keys[$];
    int repeats;
    $display("test: class queues per response link");
    expect_read(4, `BBL_REQ_V, line_of(90, 5), 16'hFFFF, "warm the line");
    wait_quiet();

    // Take both queues in turn
    for (int index = 0; index < 8; index++) begin
      void'(issue(4 + (index % 2), `BBL_REQ_V, line_of(90, 5), 16'hFFFF));
    end
    while (sources.size() < 8) begin
      @(posedge clk);
      if (dut.ingress.s0_valid && (dut.ingress.s0_op_class == 2'd1) &&
          (dut.ingress.s0_op_kind == `BBL_OP_REQ)) begin
        sources.push_back(int'(dut.ingress.s0_op_src));
      end
    end
    repeats = 0;
    for (int index = 1; index < 8; index++) begin
      if (sources[index] % 2 == sources[index-1] % 2) repeats++;
    end
    $display("CU grants to one set by agent: %p", sources);
    check(repeats == 0, $sformatf(
          "grants alternate between the link queues (%0d repeats of a link)", repeats));
    wait_quiet();

    // Fill link 1 with its receiver stalled
    rsp_hold = 2'b10;
    for (int index = 0; index < 14; index++) begin
      void'(issue(5 + 2 * (index % 4), `BBL_REQ_V, line_of(90, 5 + (index % 6)), 16'hFFFF));
    end
    repeat (200) @(posedge clk);
    check(!dut.ingress.rsp_free[1], "link 1 has no room left");
    for (int index = 0; index < 6; index++) begin
      keys.push_back(issue(4 + 2 * (index % 4), `BBL_REQ_V, line_of(90, 5 + (index % 6)), 16'hFFFF
                     ));
    end
    foreach (keys[index]) wait_done(keys[index], 600);
    check(!dut.ingress.rsp_free[1], "link 1 stays full while link 0 requests complete");
    rsp_hold = 2'b00;
    wait_quiet();
  endtask

  task automatic test_reset_in_traffic();
    line_t line;
    int key;
    $display("test: reset in mid-traffic and a request right after");
    for (int index = 0; index < 24; index++) begin
      void'(issue(
          4 + (index % 8),
          (index % 3 == 0) ? `BBL_REQ_WT : `BBL_REQ_V,
          line_of(
              110 + index, index % SETS
          ),
          16'h00FF,
          random_line()
      ));
    end
    repeat (25) @(posedge clk);
    rst = 1'b1;
    repeat (4) @(posedge clk);
    requests.delete();
    for (int pool = 0; pool < 3; pool++) begin
      req_q[pool].delete();
      req_key_q[pool].delete();
    end
    fwd_q.delete();
    home_q.delete();
    golden.delete();
    held.delete();
    golden_poison.delete();
    for (int agent = 0; agent < 16; agent++) owned[agent].delete();
    rst  = 1'b0;
    line = line_of(111, 1);
    key  = issue(7, `BBL_REQ_V, line, 16'hFFFF);
    wait_done(key, 4000);
    check(requests[key].nacked == 16'h0 && !requests[key].got_err, "first request after reset");
    wait_quiet();
    expect_read(0, `BBL_REQ_S, line_of(112, 2), 16'hFFFF, "ReqS after reset");
    wait_quiet();
  endtask

  task automatic test_writeback_race();
    line_t line;
    int read_key;
    int wb_key;
    int write_key;
    int inv3;
    int inv4;
    $display("test: write-back racing a forward for the same words");
    line = line_of(75, 10);
    expect_read(3, `BBL_REQ_ODATA, line, 16'hFFFF, "CPU3 takes line L");
    store(3, line, 16'hFFFF);
    hold_fwd[3] = 1'b1;
    read_key = issue(4, `BBL_REQ_S, line, 16'hFFFF);
    while (fwd_q.size() == 0) @(posedge clk);
    wb_key = issue(3, `BBL_REQ_WB, line, 16'hFFFF, golden_line(line));
    repeat (30) @(posedge clk);
    check(!requests[wb_key].done, "write-back waits behind the read");
    hold_fwd[3] = 1'b0;
    wait_done(read_key);
    wait_done(wb_key);
    wait_quiet();
    inv3 = inv_seen[3];
    inv4 = inv_seen[4];
    write_key = issue(5, `BBL_REQ_WT, line, 16'h0001, random_line());
    wait_done(write_key);
    check(inv_seen[3] == inv3 + 1, "former owner still a sharer after its stale write-back");
    check(inv_seen[4] == inv4 + 1, "reader still a sharer after the stale write-back");
    expect_read(6, `BBL_REQ_V, line, 16'hFFFF, "read L after the race");
    wait_quiet();
  endtask

  task automatic writeback_miss(int agent, line_t line, logic [15:0] mask, string what);
    int key;
    int acks;
    int reads;
    int writes;
    acks = wb_ack_seen[agent];
    reads = axi_mem.read_count;
    writes = axi_mem.write_count;

    // Send a write-back for words the agent does not own
    key = issue(agent, `BBL_REQ_WB, line, mask, random_line());

    // Expect the acknowledgement alone
    wait_done(key, 400);
    check(wb_ack_seen[agent] == acks + 1, {what, ": one FwdWBAck"});
    check(wb_ack_line[agent] == line, {what, ": FwdWBAck names the line"});
    check(wb_ack_mask[agent] == mask, {what, ": FwdWBAck carries the request mask"});
    wait_quiet();
    check(axi_mem.read_count == reads, {what, ": no fill read"});
    check(axi_mem.write_count == writes, {what, ": no memory write"});

    // Read the line back from memory unchanged
    expect_read(6, `BBL_REQ_V, line, 16'hFFFF, {what, ": read after the write-back"});
    check(axi_mem.read_count == reads + 1, {what, ": line still missing after the write-back"});
    wait_quiet();
  endtask

  task automatic test_writeback_miss();
    $display("test: write-back to a line that misses");
    writeback_miss(1, line_of(350, 3), 16'hFFFF, "CPU1 ReqWB miss");
    if (ACC_EN != 0) writeback_miss(14, line_of(351, 9), 16'h0FF0, "ACC14 ReqWB miss");
    else writeback_miss(2, line_of(351, 9), 16'hFFFF, "CPU2 ReqWB miss");
  endtask

  task automatic test_quota_flood();
    int cu_keys[$];
    int cpu_key;
    int max_cu_held;
    int cu_done_at_cpu;
    $display("test: CU flood against the CU quota");
    quotas = {6'd12, 6'd4, 6'd12};
    axi_mem.latency_min = 150;
    axi_mem.latency_max = 150;
    for (int index = 0; index < 16; index++) begin
      cu_keys.push_back(issue(
                        4 + (index % 8), `BBL_REQ_V, line_of(40 + index, index % SETS), 16'hFFFF));
    end
    repeat (30) @(posedge clk);
    cpu_key = issue(3, `BBL_REQ_S, line_of(60, 7), 16'hFFFF);
    max_cu_held = 0;
    while (!requests[cpu_key].done && (cycle < WATCHDOG_CYCLES)) begin
      @(posedge clk);
      if (dut.ingress.held_reg[1] > max_cu_held) max_cu_held = dut.ingress.held_reg[1];
    end
    cu_done_at_cpu = 0;
    foreach (cu_keys[index]) if (requests[cu_keys[index]].done) cu_done_at_cpu++;
    check(max_cu_held <= 4, $sformatf("CU entries stay within quota (max %0d)", max_cu_held));
    check(cu_done_at_cpu <= 4, $sformatf(
          "CPU miss admitted ahead of queued CU misses (%0d done)", cu_done_at_cpu));
    foreach (cu_keys[index]) wait_done(cu_keys[index], 20000);
    wait_quiet();
    axi_mem.latency_min = 6;
    axi_mem.latency_max = 20;
    quotas = {6'd12, 6'd12, 6'd12};
  endtask

  task automatic test_hit_latency();
    line_t line;
    int key;
    longint latency;
    $display("test: unloaded shared-read hit latency");
    line = line_of(1, 1);
    expect_read(2, `BBL_REQ_S, line, 16'hFFFF, "warm the line");
    wait_quiet();
    key = issue(0, `BBL_REQ_S, line, 16'hFFFF);
    wait_done(key);
    latency = requests[key].last_flit_cycle - requests[key].accept_cycle;
    $display("ReqS hit latency: %0d cycles from acceptance to the second response flit", latency);
    check(requests[key].flits == 2, "hit answered with two flits");
    check(latency <= 10, $sformatf("hit latency %0d within 10 cycles", latency));
    wait_quiet();
  endtask

  task automatic expect_error(int agent, logic [4:0] kind, line_t line, logic [15:0] mask,
                              logic [3:0] code, string what, logic [3:0] amo = 4'd0);
    int key;
    key = issue(agent, kind, line, mask, '0, amo);
    wait_done(key);
    check(requests[key].got_err && (requests[key].err_code == code), $sformatf(
          "%s answered RspErr code %0d (got %0d)", what, code, requests[key].err_code));
  endtask


  // Ownership request of an accelerator, or of its CPU stand-in
  function automatic int issue_owner(int agent, line_t line, logic [15:0] mask);
    if (ACC_EN != 0) return issue(agent, `BBL_REQ_O, line, mask);
    return issue(owner_for(agent), `BBL_REQ_ODATA, line, 16'hFFFF);
  endfunction

  task automatic take_owner(int agent, line_t line, logic [15:0] mask, string what);
    if (ACC_EN != 0) begin
      expect_read(agent, `BBL_REQ_O, line, mask, what);
    end else begin
      expect_read(owner_for(agent), `BBL_REQ_ODATA, line, 16'hFFFF, {what, ", CPU takes the line"});
    end
    store(owner_for(agent), line, owner_mask(mask));
  endtask

  // Atomics and forwarded write-throughs
  function automatic int outstanding_of(int agent);
    int total;
    total = 0;
    foreach (requests[key]) if (requests[key].active && (requests[key].agent == agent)) total++;
    return total;
  endfunction

  task automatic wait_room(int agent, int limit);
    while (outstanding_of(agent) >= limit) @(posedge clk);
  endtask

  function automatic data_t line_with(logic [15:0] mask, logic [63:0] pair);
    data_t value;
    int low;
    value = random_line();
    low   = 0;
    while (!mask[low]) low++;
    value[low*32+:32] = pair[31:0];
    if (mask[low+1] && (low < 15)) value[(low+1)*32+:32] = pair[63:32];
    return value;
  endfunction

  // Set the old value, apply the atomic and read the result, in order
  task automatic amo_case(int index, int code, bit wide, logic [63:0] old_value,
                          logic [63:0] operand);
    int agent;
    line_t line;
    int word;
    logic [15:0] mask;
    agent = 4 + index % 8;
    line  = line_of(120 + index % 8, (index / 8) % SETS);
    word  = wide ? 2 * ((index / 8) % 8) : (index / 8) % 16;
    mask  = wide ? (16'h3 << word) : (16'h1 << word);
    wait_room(agent, 28);
    void'(issue(agent, `BBL_REQ_WT, line, mask, line_with(mask, old_value)));
    void'(issue(agent, `BBL_REQ_WTDATA, line, mask, line_with(mask, operand), 4'(code)));
    void'(issue(agent, `BBL_REQ_V, line, mask));
  endtask

  task automatic test_amo_ops();
    logic [31:0] narrow[5];
    logic [63:0] wide[7];
    int cases;
    $display("test: every atomic at both sizes on signed and unsigned boundaries");
    narrow = '{32'h0, 32'h1, 32'h7FFF_FFFF, 32'h8000_0000, 32'hFFFF_FFFF};
    wide = '{
        64'h0,
        64'h1,
        64'h7FFF_FFFF_FFFF_FFFF,
        64'h8000_0000_0000_0000,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'h0000_0000_FFFF_FFFF,
        64'hFFFF_FFFF_0000_0000
    };
    cases = 0;
    for (int code = 0; code <= `BBL_AMO_LAST; code++) begin
      for (int first = 0; first < 5; first++) begin
        for (int second = 0; second < 5; second++) begin
          amo_case(cases, code, 1'b0, {32'h0, narrow[first]}, {32'h0, narrow[second]});
          cases++;
        end
      end
      for (int first = 0; first < 7; first++) begin
        for (int second = 0; second < 7; second++) begin
          amo_case(cases, code, 1'b1, wide[first], wide[second]);
          cases++;
        end
      end
    end
    wait_quiet(60000);
    $display("atomic cases: %0d, each old value and result checked", cases);
  endtask

  task automatic test_amo_states();
    line_t line;
    int key;
    int inv0;
    int inv1;
    int inv4;
    int inv6;
    int first;
    data_t value;
    int keys[$];
    logic [31:0] base;

    $display("test: atomic on a Shared line invalidates every other sharer");
    line = line_of(130, 3);
    expect_read(0, `BBL_REQ_S, line, 16'hFFFF, "CPU0 shares the line");
    expect_read(1, `BBL_REQ_S, line, 16'hFFFF, "CPU1 shares the line");
    expect_read(6, `BBL_REQ_S, line, 16'hFFFF, "CU6 shares the line");
    inv0 = inv_seen[0];
    inv1 = inv_seen[1];
    inv4 = inv_seen[4];
    inv6 = inv_seen[6];
    key  = issue(4, `BBL_REQ_WTDATA, line, 16'h0010, random_line(), `BBL_AMO_ADD);
    wait_done(key);
    check(!requests[key].got_err, "atomic on a Shared line answered");
    check((inv_seen[0] == inv0 + 1) && (inv_seen[1] == inv1 + 1) && (inv_seen[6] == inv6 + 1),
          "every other sharer invalidated");
    check(inv_seen[4] == inv4, "requester not invalidated");
    key = issue(5, `BBL_REQ_WT, line, 16'h0001, random_line());
    wait_done(key);
    check((inv_seen[0] == inv0 + 1) && (inv_seen[6] == inv6 + 1), "line Valid after the atomic");
    expect_read(7, `BBL_REQ_V, line, 16'hFFFF, "read after the atomic on a Shared line");
    wait_quiet();

    $display("test: atomic by a sharer leaves it the only sharer");
    line = line_of(131, 3);
    expect_read(4, `BBL_REQ_S, line, 16'hFFFF, "CU4 shares the line");
    expect_read(0, `BBL_REQ_S, line, 16'hFFFF, "CPU0 shares the line");
    inv0 = inv_seen[0];
    inv4 = inv_seen[4];
    key  = issue(4, `BBL_REQ_WTDATA, line, 16'h000C, random_line(), `BBL_AMO_MAX);
    wait_done(key);
    check((inv_seen[0] == inv0 + 1) && (inv_seen[4] == inv4), "only the other sharer invalidated");
    key = issue(5, `BBL_REQ_WT, line, 16'h0100, random_line());
    wait_done(key);
    check(inv_seen[4] == inv4 + 1, "the atomic's requester stays a sharer");
    wait_quiet();

    $display("test: atomic on a word an accelerator owns works on the owner's value");
    line = line_of(132, 3);
    value = random_line();
    value[3*32+:32] = 32'd4;
    key = issue(5, `BBL_REQ_WT, line, 16'h0008, value);
    wait_done(key);
    expect_read(12, `BBL_REQ_O, line, 16'h0008, "ACC12 owns word 3");
    store_word(12, line, 3, 32'd10);
    value = random_line();
    value[3*32+:32] = 32'd1;
    key = issue(4, `BBL_REQ_WTDATA, line, 16'h0008, value, `BBL_AMO_ADD);
    wait_done(key);
    check(requests[key].expect_data[3*32+:32] == 32'd10, "old value expected from the owner");
    check(golden_line(line) [3*32+:32] == 32'd11, "model leaves 11");
    check(owned_by(12, line) == 16'h0, "owner gave up word 3");
    expect_read(5, `BBL_REQ_V, line, 16'h0008, "word 3 holds 11");
    wait_quiet();

    $display("test: 64-bit atomic on a pair with one word owned elsewhere");
    line = line_of(133, 3);
    expect_read(13, `BBL_REQ_O, line, 16'h0020, "ACC13 owns word 5");
    store(13, line, 16'h0020);
    key = issue(6, `BBL_REQ_WTDATA, line, 16'h0030, random_line(), `BBL_AMO_ADD);
    wait_done(key);
    expect_read(7, `BBL_REQ_V, line, 16'hFFFF, "read the pair after the atomic");
    wait_quiet();

    $display("test: atomic on a line a CPU owns");
    line = line_of(134, 3);
    expect_read(1, `BBL_REQ_ODATA, line, 16'hFFFF, "CPU1 takes the line");
    store(1, line, 16'hFFFF);
    key = issue(7, `BBL_REQ_WTDATA, line, 16'h0200, random_line(), `BBL_AMO_XOR);
    wait_done(key);
    check(owned_by(1, line) == 16'h0, "CPU1 returned every word");
    expect_read(8, `BBL_REQ_V, line, 16'hFFFF, "read the line after the atomic");
    wait_quiet();

    $display("test: atomic that misses");
    line = line_of(135, 4);
    key  = issue(8, `BBL_REQ_WTDATA, line, 16'h0001, random_line(), `BBL_AMO_MINU);
    wait_done(key);
    key = issue(9, `BBL_REQ_WTDATA, line_of(135, 5), 16'hC000, random_line(), `BBL_AMO_MIN);
    wait_done(key);
    expect_read(9, `BBL_REQ_V, line, 16'hFFFF, "read the filled line");
    expect_read(10, `BBL_REQ_V, line_of(135, 5), 16'hFFFF, "read the second filled line");
    wait_quiet();

    $display("test: atomic miss that evicts a dirty line");
    ways_cu = 16'h0001;
    key = issue(10, `BBL_REQ_WT, line_of(136, 14), 16'h0F0F, random_line());
    wait_done(key);
    key = issue(11, `BBL_REQ_WTDATA, line_of(137, 14), 16'h0004, random_line(), `BBL_AMO_SWAP);
    wait_done(key);
    wait_memory(line_of(136, 14), "dirty victim of the atomic written to memory");
    expect_read(4, `BBL_REQ_V, line_of(137, 14), 16'hFFFF, "read the atomic's line");
    wait_quiet();
    ways_cu = 16'hFFFF;

    $display("test: poisoned old value and poisoned operand");
    line = line_of(138, 5);
    key  = issue(5, `BBL_REQ_WT, line, 16'h000C, random_line(), 4'd0, 16'h0004);
    wait_done(key);
    check(poison_of(line) == 16'h0004, "model holds the poisoned word");
    key = issue(6, `BBL_REQ_WTDATA, line, 16'h0004, random_line(), `BBL_AMO_ADD);
    wait_done(key);
    key = issue(6, `BBL_REQ_WTDATA, line, 16'h000C, random_line(), `BBL_AMO_SWAP);
    wait_done(key);
    check(poison_of(line) == 16'h0004, "poisoned word stays poisoned and its pair unchanged");
    key = issue(7, `BBL_REQ_WTDATA, line, 16'h0040, random_line(), `BBL_AMO_OR, 16'h0040);
    wait_done(key);
    check(poison_of(line) == 16'h0044, "a poisoned operand poisons the result");
    expect_read(8, `BBL_REQ_V, line, 16'hFFFF, "read the poisoned line");
    wait_quiet();

    $display("test: back-to-back atomics to one word from one unit");
    line = line_of(139, 6);
    expect_read(4, `BBL_REQ_V, line, 16'hFFFF, "warm the line");
    for (int index = 0; index < 8; index++) begin
      keys.push_back(issue(4, `BBL_REQ_WTDATA, line, 16'h0080, random_line(), `BBL_AMO_ADD));
    end
    foreach (keys[index]) wait_done(keys[index]);
    expect_read(5, `BBL_REQ_V, line, 16'h0080, "word after eight atomics");
    wait_quiet();

    $display("test: racing atomics to one word from eight units");
    base = golden_line(line) [7*32+:32];
    amo_returned.delete();
    amo_unordered = 1'b1;
    keys.delete();
    value = '0;
    value[7*32+:32] = 32'd1;
    for (int round = 0; round < 4; round++) begin
      for (int agent = 4; agent < 12; agent++) begin
        keys.push_back(issue(agent, `BBL_REQ_WTDATA, line, 16'h0080, value, `BBL_AMO_ADD));
      end
    end
    amo_unordered = 1'b0;
    foreach (keys[index]) wait_done(keys[index]);
    amo_returned.sort();
    first = amo_returned.size();
    check(first == 32, $sformatf("32 old values returned (%0d)", first));
    for (int index = 0; index < first; index++) begin
      check(amo_returned[index] == base + 32'(index), $sformatf(
            "old value %0d is %h, want %h", index, amo_returned[index], base + 32'(index)));
    end
    value = golden_line(line);
    value[7*32+:32] = base + 32'd32;
    golden[line] = value;
    expect_read(6, `BBL_REQ_V, line, 16'h0080, "no update lost");
    wait_quiet();
  endtask

  task automatic test_wtfwd();
    line_t line;
    int key;
    int seen[16];
    int inv0;
    int inv1;
    $display("test: ReqWTfwd forwards words of accelerator owners");
    line = line_of(140, 7);
    expect_read(12, `BBL_REQ_O, line, 16'h000F, "ACC12 owns words 0-3");
    store(12, line, 16'h000F);
    expect_read(13, `BBL_REQ_O, line, 16'h03C0, "ACC13 owns words 6-9");
    store(13, line, 16'h03C0);
    seen = wtfwd_seen;
    key  = issue(4, `BBL_REQ_WTFWD, line, 16'h0FFF, random_line());
    wait_done(key);
    check(!requests[key].got_err && (requests[key].nacked == 16'h0), "ReqWTfwd completes");
    check((wtfwd_seen[12] == seen[12] + 1) && (wtfwd_seen[13] == seen[13] + 1),
          "one FwdWTfwd to each owner");
    check((owned_by(12, line) == 16'h000F) && (owned_by(13, line) == 16'h03C0),
          "owners keep their words");
    expect_read(5, `BBL_REQ_V, line, 16'hFFFF, "read the forwarded and the home words");
    wait_quiet();

    $display("test: ReqWTfwd revokes a CPU owner and never forwards to it");
    line = line_of(141, 7);
    expect_read(0, `BBL_REQ_ODATA, line, 16'hFFFF, "CPU0 takes the line");
    store(0, line, 16'hFFFF);
    seen = wtfwd_seen;
    key  = issue(5, `BBL_REQ_WTFWD, line, 16'h000C, random_line());
    wait_done(key);
    check(wtfwd_seen[0] == seen[0], "no FwdWTfwd to a CPU");
    check(owned_by(0, line) == 16'h0, "CPU0 revoked");
    expect_read(6, `BBL_REQ_V, line, 16'hFFFF, "read after the revoking ReqWTfwd");
    wait_quiet();

    $display("test: ReqWTfwd over the requester's words, two owners and the home");
    line = line_of(142, 7);
    expect_read(12, `BBL_REQ_O, line, 16'h000F, "ACC12 owns words 0-3");
    store(12, line, 16'h000F);
    expect_read(13, `BBL_REQ_O, line, 16'h0F00, "ACC13 owns words 8-11");
    store(13, line, 16'h0F00);
    expect_read(14, `BBL_REQ_O, line, 16'h3000, "ACC14 owns words 12-13");
    store(14, line, 16'h3000);
    seen = wtfwd_seen;
    key  = issue(14, `BBL_REQ_WTFWD, line, 16'hFFFF, random_line());
    wait_done(key);
    check((wtfwd_seen[12] == seen[12] + 1) && (wtfwd_seen[13] == seen[13] + 1),
          "forwards to the other owners");
    check(wtfwd_seen[14] == seen[14], "no forward to the requester");
    check(owned_by(14, line) == 16'h0, "requester's words unowned");
    expect_read(7, `BBL_REQ_V, line, 16'hFFFF, "read the mixed line");
    wait_quiet();

    $display("test: ReqWTfwd on a Shared line, on a miss and with poison");
    line = line_of(143, 7);
    expect_read(0, `BBL_REQ_S, line, 16'hFFFF, "CPU0 shares the line");
    expect_read(1, `BBL_REQ_S, line, 16'hFFFF, "CPU1 shares the line");
    inv0 = inv_seen[0];
    inv1 = inv_seen[1];
    key  = issue(15, `BBL_REQ_WTFWD, line, 16'h00F0, random_line());
    wait_done(key);
    check((inv_seen[0] == inv0 + 1) && (inv_seen[1] == inv1 + 1), "sharers invalidated");
    expect_read(8, `BBL_REQ_V, line, 16'hFFFF, "read after ReqWTfwd on a Shared line");
    key = issue(8, `BBL_REQ_WTFWD, line_of(144, 8), 16'h8001, random_line());
    wait_done(key);
    expect_read(9, `BBL_REQ_V, line_of(144, 8), 16'hFFFF, "read after ReqWTfwd miss");
    line = line_of(145, 8);
    expect_read(12, `BBL_REQ_O, line, 16'h0001, "ACC12 owns word 0");
    key = issue(9, `BBL_REQ_WTFWD, line, 16'h0003, random_line(), 4'd0, 16'h0003);
    wait_done(key);
    check(poison_of(line) == 16'h0003, "poisoned write-through data");
    expect_read(10, `BBL_REQ_V, line, 16'h0002, "home word written poisoned");
    wait_quiet();
  endtask


  // Without owner prediction a ReqWTfwd is carried out as a ReqWT
  task automatic test_wtfwd_plain();
    line_t line;
    int key;
    int inv0;
    int inv1;
    $display("test: ReqWTfwd revokes every owner and sends no FwdWTfwd");
    line = line_of(141, 7);
    expect_read(0, `BBL_REQ_ODATA, line, 16'hFFFF, "CPU0 takes the line");
    store(0, line, 16'hFFFF);
    key = issue(5, `BBL_REQ_WTFWD, line, 16'h000C, random_line());
    wait_done(key);
    check(!requests[key].got_err && (requests[key].nacked == 16'h0), "ReqWTfwd completes");
    check(owned_by(0, line) == 16'h0, "CPU0 revoked");
    expect_read(6, `BBL_REQ_V, line, 16'hFFFF, "read after the revoking ReqWTfwd");
    wait_quiet();
    if (ACC_EN != 0) begin
      line = line_of(140, 7);
      expect_read(12, `BBL_REQ_O, line, 16'h000F, "ACC12 owns words 0-3");
      store(12, line, 16'h000F);
      expect_read(13, `BBL_REQ_O, line, 16'h03C0, "ACC13 owns words 6-9");
      store(13, line, 16'h03C0);
      key = issue(4, `BBL_REQ_WTFWD, line, 16'h0FFF, random_line());
      wait_done(key);
      check(!requests[key].got_err, "ReqWTfwd over accelerator words completes");
      check((owned_by(12, line) == 16'h0) && (owned_by(13, line) == 16'h0),
            "accelerator owners revoked as for ReqWT");
      expect_read(5, `BBL_REQ_V, line, 16'hFFFF, "read the written line");
      wait_quiet();
    end

    $display("test: ReqWTfwd on a Shared line, on a miss and with poison");
    line = line_of(143, 7);
    expect_read(0, `BBL_REQ_S, line, 16'hFFFF, "CPU0 shares the line");
    expect_read(1, `BBL_REQ_S, line, 16'hFFFF, "CPU1 shares the line");
    inv0 = inv_seen[0];
    inv1 = inv_seen[1];
    key  = issue(15, `BBL_REQ_WTFWD, line, 16'h00F0, random_line());
    wait_done(key);
    check(!requests[key].got_err, "ReqWTfwd from an accelerator completes");
    check((inv_seen[0] == inv0 + 1) && (inv_seen[1] == inv1 + 1), "sharers invalidated");
    expect_read(8, `BBL_REQ_V, line, 16'hFFFF, "read after ReqWTfwd on a Shared line");
    key = issue(8, `BBL_REQ_WTFWD, line_of(144, 8), 16'h8001, random_line());
    wait_done(key);
    expect_read(9, `BBL_REQ_V, line_of(144, 8), 16'hFFFF, "read after ReqWTfwd miss");
    line = line_of(145, 8);
    key = issue(9, `BBL_REQ_WTFWD, line, 16'h0003, random_line(), 4'd0, 16'h0003);
    wait_done(key);
    check(poison_of(line) == 16'h0003, "poisoned write-through data");
    expect_read(10, `BBL_REQ_V, line, 16'h0002, "home word written poisoned");
    wait_quiet();
    check(wtfwd_seen.sum() == 0, "no FwdWTfwd sent");
  endtask

  // Issue rates of the specification: one unit keeping eight AMOADDs to one
  // word outstanding, and eight units keeping eight each to their own lines
  real amo_one_word_cycles = 0.0;
  real amo_lines_rate = 0.0;

  task automatic test_amo_rates();
    line_t line;
    int keys[$];
    int issued_count;
    int remaining[8];
    int next_line[8];
    int done_before;
    longint window_start;
    longint window_end;
    data_t operand;
    $display("test: atomic issue rate to one word");
    line = line_of(150, 9);
    expect_read(4, `BBL_REQ_V, line, 16'hFFFF, "warm the line");
    wait_quiet();
    operand = '0;
    operand[31:0] = 32'd1;
    issued_count = 0;
    amo_done_at.delete();
    while (issued_count < 64) begin
      if (outstanding_of(4) < 8) begin
        keys.push_back(issue(4, `BBL_REQ_WTDATA, line, 16'h0001, operand, `BBL_AMO_ADD));
        issued_count++;
      end else begin
        @(posedge clk);
      end
    end
    foreach (keys[index]) wait_done(keys[index]);
    amo_one_word_cycles = real'(amo_done_at[63] - amo_done_at[8]) / 55.0;
    $display("atomics to one word: one per %0.1f cycles (target 24)", amo_one_word_cycles);
    check(amo_one_word_cycles <= 24.0, "one atomic per 24 cycles to one word");
    expect_read(5, `BBL_REQ_V, line, 16'h0001, "word after the stream");
    wait_quiet();

    $display("test: atomic issue rate to distinct lines");
    for (int unit = 0; unit < 8; unit++) begin
      for (int index = 0; index < 8; index++) begin
        line = line_of(160 + unit, (unit + 2 * index) % SETS);
        void'(issue(4 + unit, `BBL_REQ_V, line, 16'hFFFF));
      end
      remaining[unit] = 48;
      next_line[unit] = 0;
    end
    wait_quiet();
    window_start = -1;
    done_before  = 0;
    while (remaining.sum() != 0) begin
      for (int unit = 0; unit < 8; unit++) begin
        while (remaining[unit] != 0) begin
          int index;
          logic [15:0] mask;
          if (outstanding_of(4 + unit) >= 8) break;
          index = next_line[unit];
          line  = line_of(160 + unit, (unit + 2 * (index % 8)) % SETS);
          mask  = 16'h1 << (index % 16);
          void'(issue(4 + unit, `BBL_REQ_WTDATA, line, mask, random_line(), `BBL_AMO_ADD));
          next_line[unit]++;
          remaining[unit]--;
        end
      end
      if ((window_start < 0) && (remaining.sum() <= 8 * 40)) begin
        window_start = cycle;
        done_before  = amo_done_count;
      end
      @(posedge clk);
    end
    window_end = cycle;
    amo_lines_rate = real'(amo_done_count - done_before) / real'(window_end - window_start);
    $display("atomics to distinct lines: %0.3f per cycle over %0d cycles (target 0.33)",
             amo_lines_rate, window_end - window_start);
    check(amo_lines_rate >= 0.33, "0.33 atomics per cycle to distinct lines");
    wait_quiet();
    for (int unit = 0; unit < 8; unit++) begin
      expect_read(4 + unit, `BBL_REQ_V, line_of(160 + unit, unit % SETS), 16'hFFFF,
                  "line after the stream");
    end
    wait_quiet();
  endtask

  // Pipeline events for the per-class counters
  int lookups_seen[16];
  int hits_seen[16];
  int retries_seen[16];

  always @(posedge clk) begin
    if (rst) begin
      for (int agent = 0; agent < 16; agent++) begin
        lookups_seen[agent] = 0;
        hits_seen[agent] = 0;
        retries_seen[agent] = 0;
      end
    end else begin
      if (count_lookup) begin
        lookups_seen[count_src]++;
        if (count_hit) hits_seen[count_src]++;
      end
      if (count_retry) retries_seen[count_src]++;
      if (count_lookup && count_retry) check(1'b0, "lookup and retry in one cycle");
    end
  end

  // Place of a bit in a 39-bit word code: data bits take the positions that
  // are not powers of two, check bit k takes 2^k and the overall parity 0
  function automatic int code_position(int bit_index);
    int count;
    if (bit_index >= 32) return (bit_index == 38) ? 0 : (1 << (bit_index - 32));
    count = 0;
    for (int position = 3; position < 64; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (count == bit_index) return position;
        count++;
      end
    end
    return -1;
  endfunction

  // A directory code word has 100 data bits, seven Hamming bits and the
  // overall parity on top, so its parity error is logged in bit 7
  // Directory code word: 100 data bits and eight check bits, or the narrow
  // entry's 24 data bits and six check bits
  localparam int DIR_DATA_W = (ACC_EN != 0) ? `BBL_DIR_W : `BBL_DIRC_W;
  localparam int DIR_HAM_W = (ACC_EN != 0) ? 7 : 5;
  localparam int DIR_CODE_W = DIR_DATA_W + DIR_HAM_W + 1;

  // Injection bit of the same kind (data or check bit) in the narrow code word
  function automatic int dir_bit(int full_bit);
    if (ACC_EN != 0) return full_bit;
    return (full_bit >= `BBL_DIR_W) ? `BBL_DIRC_W + (full_bit - `BBL_DIR_W) : full_bit % `BBL_DIRC_W;
  endfunction

  function automatic int dir_position(int bit_index);
    int count;
    if (bit_index >= DIR_DATA_W) begin
      return (bit_index == DIR_CODE_W - 1) ? 0 : (1 << (bit_index - DIR_DATA_W));
    end
    count = 0;
    for (int position = 3; position < 128; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (count == bit_index) return position;
        count++;
      end
    end
    return -1;
  endfunction

  function automatic logic [7:0] expected_dir_syndrome(int bit_index, bit double_flip);
    logic [7:0] value;
    if (double_flip) return 8'(dir_position(bit_index) ^ dir_position(bit_index + 1));
    value = 8'(dir_position(bit_index));
    value[DIR_HAM_W] = 1'b1;
    return value;
  endfunction

  function automatic logic [6:0] expected_syndrome(int bit_index, bit double_flip);
    if (double_flip) begin
      return {1'b0, 6'(code_position(bit_index) ^ code_position(bit_index + 1))};
    end
    return {1'b1, 6'(code_position(bit_index))};
  endfunction

  task automatic arm_injection(logic [1:0] array, bit double_flip, int bit_index, int word);
    @(negedge clk);
    inject_array  = array;
    inject_double = double_flip;
    inject_bit    = 7'(bit_index);
    inject_word   = 4'(word);
    inject_armed  = 1'b1;
  endtask

  task automatic use_way(int way);
    ways_cpu = 16'h1 << way;
    ways_cu  = 16'h1 << way;
    ways_acc = 16'h1 << way;
  endtask

  task automatic test_error_injection();
    line_t line;
    int key;
    int applied;
    int seen_before;
    int ue_before;
    int lookups_before;
    int hits_before;
    $display("test: error injection into the data, tag and directory arrays");
    expect_inject = 1'b1;

    // Single data error: a write-through stores it, a read corrects it
    use_way(5);
    line = line_of(200, 3);
    lookups_before = lookups_seen[4];
    hits_before = hits_seen[4];
    expect_read(4, `BBL_REQ_V, line, 16'hFFFF, "fill for a data injection");
    wait_quiet();
    check(lookups_seen[4] == lookups_before + 1 && hits_seen[4] == hits_before,
          "a miss counts one lookup and no hit");
    applied = inject_applied_seen;
    arm_injection(`BBL_ARRAY_DATA, 1'b0, 13, 6);
    key = issue(5, `BBL_REQ_WT, line, 16'h0040, random_line());
    wait_done(key);
    wait_quiet();
    check(inject_applied_seen == applied + 1 && !inject_armed, "data injection applied once");
    seen_before = data_ce_words;
    ue_before = data_ue_words;
    lookups_before = lookups_seen[5];
    hits_before = hits_seen[5];
    expect_read(5, `BBL_REQ_V, line, 16'hFFFF, "read through a single data error");
    wait_quiet();
    check(data_ce_words == seen_before + 1 && data_ue_words == ue_before,
          "one corrected word counted");
    check(lookups_seen[5] == lookups_before + 1 && hits_seen[5] == hits_before + 1,
          "a hit counts one lookup and one hit");
    check(
        (last_data_addr == line) && (last_data_word == 4'd6) &&
          (last_data_syndrome == expected_syndrome(
        13, 1'b0)) && !last_data_double && (last_data_index == {4'd3, 4'd5}), $sformatf(
        "corrected word logged: line %h word %0d syndrome %h double %b index %h",
        last_data_addr,
        last_data_word,
        last_data_syndrome,
        last_data_double,
        last_data_index
        ));

    // Single tag error: the install stores it, the next lookup fixes it and replays
    use_way(9);
    line = line_of(201, 7);
    applied = inject_applied_seen;
    arm_injection(`BBL_ARRAY_TAG, 1'b0, 2, 9);
    expect_read(6, `BBL_REQ_V, line, 16'hFFFF, "fill through a tag injection");
    wait_quiet();
    check(inject_applied_seen == applied + 1 && !inject_armed, "tag injection applied once");
    seen_before = tag_ce_seen;
    lookups_before = lookups_seen[7];
    expect_read(7, `BBL_REQ_V, line, 16'hFFFF, "read through a single tag error");
    wait_quiet();
    check(
        tag_ce_seen == seen_before + 1 && last_tag_set == 4'd7 && last_tag_way == 4'd9 &&
              last_tag_syndrome == {1'b0, expected_syndrome(
        2, 1'b0)}, $sformatf(
        "tag error corrected and logged at set %0d way %0d syndrome %h",
        last_tag_set,
        last_tag_way,
        last_tag_syndrome
        ));
    check(lookups_seen[7] == lookups_before + 1, "a replayed lookup counts once");
    seen_before = tag_ce_seen;
    expect_read(4, `BBL_REQ_V, line, 16'hFFFF, "read after the tag scrub");
    check(tag_ce_seen == seen_before, "tag written back clean");

    // Single directory error: a ReqS writes it, a ReqV corrects and writes it back
    use_way(12);
    line = line_of(202, 9);
    expect_read(4, `BBL_REQ_V, line, 16'hFFFF, "fill for a directory injection");
    wait_quiet();
    applied = inject_applied_seen;
    arm_injection(`BBL_ARRAY_DIR, 1'b0, dir_bit(40), 0);
    expect_read(1, `BBL_REQ_S, line, 16'hFFFF, "ReqS through a directory injection");
    wait_quiet();
    check(inject_applied_seen == applied + 1 && !inject_armed, "directory injection applied once");
    seen_before = dir_ce_seen;
    expect_read(6, `BBL_REQ_V, line, 16'hFFFF, "read through a single directory error");
    wait_quiet();
    check(
        dir_ce_seen == seen_before + 1 && last_dir_set == 4'd9 && last_dir_way == 4'd12 &&
          last_dir_addr == line && last_dir_syndrome == expected_dir_syndrome(
        dir_bit(40), 1'b0), $sformatf(
        "directory error corrected and logged at set %0d way %0d line %h syndrome %h",
        last_dir_set,
        last_dir_way,
        last_dir_addr,
        last_dir_syndrome
        ));
    seen_before = dir_ce_seen;
    expect_read(7, `BBL_REQ_V, line, 16'hFFFF, "read after the directory write-back");
    check(dir_ce_seen == seen_before, "corrected directory entry written back");

    // Double data error on a line with a remote owner poisons only that word
    use_way(2);
    line = line_of(203, 11);
    expect_read(4, `BBL_REQ_V, line, 16'hFFFF, "fill for a double data injection");
    key = issue_owner(12, line, 16'h000F);
    wait_done(key);
    wait_quiet();
    applied = inject_applied_seen;
    arm_injection(`BBL_ARRAY_DATA, 1'b1, 20, 9);
    key = issue(5, `BBL_REQ_WT, line, 16'h0200, random_line());
    wait_done(key);
    wait_quiet();
    check(inject_applied_seen == applied + 1 && !inject_armed, "double injection applied once");
    seen_before = data_ce_words;
    ue_before = data_ue_words;
    key = issue(6, `BBL_REQ_V, line, 16'hFFFF);
    wait_done(key);
    wait_quiet();
    check(requests[key].poisoned == 16'h0200 && !requests[key].got_err, $sformatf(
          "only word 9 poisoned (poison %h)", requests[key].poisoned));
    check(data_ue_words == ue_before + 1 && data_ce_words == seen_before,
          "one uncorrectable word counted");
    check(
        (last_data_addr == line) && (last_data_word == 4'd9) &&
          (last_data_syndrome == expected_syndrome(
        20, 1'b1)) && last_data_double && (last_data_index == {4'd11, 4'd2}), $sformatf(
        "uncorrectable word logged: line %h word %0d syndrome %h double %b index %h",
        last_data_addr,
        last_data_word,
        last_data_syndrome,
        last_data_double,
        last_data_index
        ));
    key = issue(5, `BBL_REQ_WT, line, 16'h0200, random_line());
    wait_done(key);

    // Double directory error in the check bits is reported as uncorrectable
    use_way(4);
    line = line_of(204, 13);
    expect_read(4, `BBL_REQ_V, line, 16'hFFFF, "fill for a double directory injection");
    wait_quiet();
    applied = inject_applied_seen;
    arm_injection(`BBL_ARRAY_DIR, 1'b1, dir_bit(101), 0);
    expect_read(1, `BBL_REQ_S, line, 16'hFFFF, "ReqS through a double directory injection");
    wait_quiet();
    check(inject_applied_seen == applied + 1 && !inject_armed,
          "double directory injection applied");
    seen_before = dir_ue_seen;
    key = issue(6, `BBL_REQ_V, line, 16'hFFFF);
    requests[key].check_data = 1'b0;
    wait_done(key);
    wait_quiet();
    check(
        dir_ue_seen == seen_before + 1 && last_dir_set == 4'd13 && last_dir_way == 4'd4 &&
          last_dir_addr == line && last_dir_syndrome == expected_dir_syndrome(
        dir_bit(101), 1'b1), $sformatf(
        "uncorrectable directory entry reported at set %0d way %0d line %h syndrome %h",
        last_dir_set,
        last_dir_way,
        last_dir_addr,
        last_dir_syndrome
        ));
    expect_read(2, `BBL_REQ_S, line, 16'hFFFF, "ReqS rewrites the directory entry");
    wait_quiet();
    seen_before = dir_ue_seen;
    expect_read(7, `BBL_REQ_V, line, 16'hFFFF, "read after the directory rewrite");
    check(dir_ue_seen == seen_before, "rewritten directory entry is clean");

    // A waiter replayed after the holder retires counts one retry
    use_way(6);
    line = line_of(205, 5);
    expect_read(4, `BBL_REQ_V, line, 16'hFFFF, "fill for the retry count");
    expect_read(1, `BBL_REQ_S, line, 16'hFFFF, "sharer for the retry count");
    wait_quiet();
    hold_fwd[1] = 1'b1;
    key = issue_owner(13, line, 16'h00F0);
    repeat (30) @(posedge clk);
    seen_before = retries_seen[5];
    lookups_before = lookups_seen[5];
    begin
      int waiter;
      waiter = issue(5, `BBL_REQ_V, line, 16'hFFFF);
      repeat (40) @(posedge clk);
      check(!requests[waiter].done, "ReqV waits behind the ownership request");
      hold_fwd[1] = 1'b0;
      wait_done(key);
      wait_done(waiter);
    end
    wait_quiet();
    check(lookups_seen[5] == lookups_before + 1 && retries_seen[5] == seen_before + 1, $sformatf(
          "waiter counts one lookup and one retry (%0d, %0d)",
          lookups_seen[5] - lookups_before,
          retries_seen[5] - seen_before
          ));

    ways_cpu = 16'hFFFF;
    ways_cu = 16'hFFFF;
    ways_acc = 16'hFFFF;
    expect_inject = 1'b0;
  endtask

  // Scrub passes seen in the slice
  int scrub_reads_seen = 0;
  int scrub_writes_seen = 0;
  int scrub_drops_seen = 0;

  always @(posedge clk) begin
    if (!rst) begin
      if (dut.datapath.s4_scrub_read) scrub_reads_seen++;
      if (dut.datapath.s4_scrub_write && dut.datapath.array_en) scrub_writes_seen++;
      if (dut.scrub.req_valid && !dut.scrub.queue_ready) scrub_drops_seen++;
    end
  end

  // Fill a line and store a single flip in one of its words
  task automatic plant_single_error(line_t line, int word, int bit_index);
    int key;
    int applied;
    expect_read(4, `BBL_REQ_V, line, 16'hFFFF, "fill a line for a scrub");
    wait_quiet();
    applied = inject_applied_seen;
    arm_injection(`BBL_ARRAY_DATA, 1'b0, bit_index, word);
    key = issue(5, `BBL_REQ_WT, line, 16'h1 << word, random_line());
    wait_done(key);
    wait_quiet();
    check(inject_applied_seen == applied + 1 && !inject_armed, "single flip stored");
  endtask

  task automatic test_scrub_once();
    line_t line;
    int ce_before;
    int writes_before;
    $display("test: a corrected word is scrubbed once");
    expect_inject = 1'b1;
    line = line_of(220, 2);
    plant_single_error(line, 3, 11);
    ce_before = data_ce_words;
    writes_before = scrub_writes_seen;
    expect_read(6, `BBL_REQ_V, line, 16'hFFFF, "read through the flip");
    wait_quiet();
    $display("  first read: %0d corrected, %0d scrub writes", data_ce_words - ce_before,
             scrub_writes_seen - writes_before);
    check(data_ce_words == ce_before + 1, "the first read corrects one word");
    check(scrub_writes_seen == writes_before + 1, "the corrected word is written back once");
    expect_read(7, `BBL_REQ_V, line, 16'hFFFF, "read after the scrub");
    expect_read(0, `BBL_REQ_S, line, 16'hFFFF, "shared read after the scrub");
    wait_quiet();
    check(data_ce_words == ce_before + 1, "later reads find the word clean");
    check(scrub_writes_seen == writes_before + 1, "a clean word is never written again");
    expect_inject = 1'b0;
  endtask

  // Kinds of update that race the scrub of word 5
  localparam RACE_WT = 0;
  localparam RACE_WB = 1;
  localparam RACE_AMO = 2;

  task automatic scrub_race(int kind, string name);
    line_t line;
    int read_key;
    int update_key;
    int wrote = 0;
    int clean = 0;
    int skipped = 0;
    int ce_before;
    data_t operand;
    $display("test: scrub racing a %s to the same word", name);
    expect_inject = 1'b1;
    for (int delay = 0; delay < 12; delay++) begin
      int writes_before;
      int reads_before;
      line = line_of(230 + 16 * kind + delay, (delay + 5 * kind) % SETS);
      plant_single_error(line, 5, (3 * delay + kind) % 39);
      writes_before = scrub_writes_seen;
      reads_before = scrub_reads_seen;
      read_key = issue(6, `BBL_REQ_V, line, 16'hFFFF);
      repeat (delay) @(posedge clk);
      case (kind)
        RACE_WT: update_key = issue(7, `BBL_REQ_WT, line, 16'h0020, random_line());
        RACE_WB: begin
          // The owner stores only after the read is answered, which may come from its copy
          update_key = issue_owner(12, line, 16'h0020);
          wait_done(update_key);
          wait_done(read_key);
          store(owner_for(12), line, owner_mask(16'h0020));
          update_key = issue(owner_for(12), `BBL_REQ_WB, line, owner_mask(16'h0020),
                             golden_line(line));
        end
        default: begin
          operand = random_line();
          update_key = issue(7, `BBL_REQ_WTDATA, line, 16'h0020, operand, `BBL_AMO_ADD);
        end
      endcase
      wait_done(read_key);
      wait_done(update_key);
      wait_quiet();
      if (scrub_writes_seen != writes_before) wrote++;
      else if (scrub_reads_seen != reads_before) clean++;
      else skipped++;

      // Later reads see the update and find no error
      ce_before = data_ce_words;
      expect_read(8, `BBL_REQ_V, line, 16'hFFFF, {"read after the ", name});
      wait_quiet();
      check(data_ce_words == ce_before, $sformatf(
            "delay %0d: the word is clean after the %s and the scrub", delay, name));
    end
    $display("  scrub wrote in %0d rounds, re-read a clean word in %0d, was dropped in %0d",
             wrote, clean, skipped);
    check(wrote + clean + skipped == 12, "every round accounted for");
    expect_inject = 1'b0;
  endtask

  task automatic test_scrub_queue_full();
    line_t lines[8];
    int keys[$];
    int ce_before;
    int writes_before;
    int drops_before;
    int written;
    $display("test: scrub queue full");
    expect_inject = 1'b1;
    for (int index = 0; index < 8; index++) begin
      lines[index] = line_of(300 + index, index + 4);
      plant_single_error(lines[index], index, 5 + index);
    end
    ce_before = data_ce_words;
    writes_before = scrub_writes_seen;
    drops_before = scrub_drops_seen;
    for (int index = 0; index < 8; index++) keys.push_back(issue(4 + index, `BBL_REQ_V, lines[index],
                                                                 16'hFFFF));
    foreach (keys[index]) wait_done(keys[index]);
    wait_quiet();
    written = scrub_writes_seen - writes_before;
    $display("  eight corrected reads: %0d scrubs written, %0d dropped at a full queue", written,
             scrub_drops_seen - drops_before);
    check(data_ce_words == ce_before + 8, "eight words corrected");
    check(scrub_drops_seen > drops_before, "a full queue drops scrubs");
    check(written + scrub_drops_seen - drops_before == 8, "every scrub written or dropped");

    // Dropped words are corrected and counted again, then scrubbed
    ce_before = data_ce_words;
    keys.delete();
    for (int index = 0; index < 8; index++) keys.push_back(issue(4 + index, `BBL_REQ_V, lines[index],
                                                                 16'hFFFF));
    foreach (keys[index]) wait_done(keys[index]);
    wait_quiet();
    $display("  second reads: %0d corrected again", data_ce_words - ce_before);
    check(data_ce_words == ce_before + 8 - written, "only the dropped words are corrected again");
    ce_before = data_ce_words;
    for (int index = 0; index < 8; index++) begin
      expect_read(4 + index, `BBL_REQ_V, lines[index], 16'hFFFF, "third read");
    end
    wait_quiet();
    check(data_ce_words == ce_before, "every word clean after the second scrubs");
    expect_inject = 1'b0;
  endtask

  int illegal_count = 0;

  always @(posedge clk) if (illegal_pulse) illegal_count++;

  // Without atomics every ReqWTdata is not a request type
  function automatic logic [3:0] amo_code(logic [3:0] code);
    return (AMO_EN != 0) ? code : `BBL_ERR_TYPE;
  endfunction

  // A build without atomics refuses every ReqWTdata and keeps the line
  task automatic test_amo_absent();
    line_t line;
    int key;
    int count_before;
    $display("test: every ReqWTdata answered RspErr ERR_TYPE in a build without atomics");
    line = line_of(130, 3);
    expect_read(4, `BBL_REQ_V, line, 16'hFFFF, "CU4 reads the line");
    count_before = illegal_count;
    for (int code = 0; code <= `BBL_AMO_LAST; code++) begin
      key = issue(4 + code % 8, `BBL_REQ_WTDATA, line, (code % 2 == 0) ? 16'h0010 : 16'h000C,
                  random_line(), 4'(code));
      wait_done(key);
      check(requests[key].got_err && (requests[key].err_code == `BBL_ERR_TYPE), $sformatf(
            "ReqWTdata code %0d answered RspErr ERR_TYPE (got %0d)", code,
            requests[key].err_code));
    end
    check(illegal_count == count_before + `BBL_AMO_LAST + 1, "every ReqWTdata counted as illegal");
    expect_read(5, `BBL_REQ_V, line, 16'hFFFF, "line unchanged after the refused atomics");
    wait_quiet();
  endtask

  task automatic test_illegal();
    line_t line;
    line_t other_slice;
    int count_before;
    int expected = 15;
    $display("test: illegal requests");
    line = line_of(30, 6);
    other_slice = line | line_t'(1);
    count_before = illegal_count;
    expect_error(4, `BBL_FWD_INV, line, 16'hFFFF, `BBL_ERR_TYPE, "forward type on request plane");
    expect_error(4, `BBL_REQ_V, line, 16'h0000, `BBL_ERR_MASK, "empty mask");
    expect_error(0, `BBL_REQ_S, line, 16'h00FF, `BBL_ERR_MASK, "partial ReqS");
    expect_error(0, `BBL_REQ_ODATA, line, 16'h0001, `BBL_ERR_MASK, "partial CPU ReqOdata");
    expect_error(4, `BBL_REQ_O, line, 16'h0001, (ACC_EN != 0) ? `BBL_ERR_CLASS : `BBL_ERR_TYPE,
                 "ReqO from a CU");
    if (ACC_EN != 0) begin
      expect_error(12, `BBL_REQ_S, line, 16'hFFFF, `BBL_ERR_CLASS, "ReqS from an accelerator");
    end else begin
      expect_error(12, `BBL_REQ_O, line, 16'hFFFF, `BBL_ERR_TYPE, "ReqO from an accelerator");
      expect_error(13, `BBL_REQ_ODATA, line, 16'h00F0, `BBL_ERR_MASK,
                   "partial ReqOdata from an accelerator");
      expect_error(14, `BBL_REQ_WB, line, 16'h0001, `BBL_ERR_MASK, "partial ReqWB from an accelerator");
      expect_error(5, `BBL_REQ_WB, line, 16'h0003, `BBL_ERR_MASK, "partial ReqWB from a CU");
      expect_error(13, `BBL_REQ_ODATA, line, 16'hFFFF, `BBL_ERR_CLASS,
                   "whole-line ReqOdata from an accelerator");
      expected += 4;
      expect_read(12, `BBL_REQ_S, line, 16'hFFFF, "ReqS escalation from an accelerator");
      expect_read(13, `BBL_REQ_WTFWD, line, 16'h0001, "ReqWTfwd from an accelerator");
    end
    expect_error(5, `BBL_REQ_V, other_slice, 16'hFFFF, `BBL_ERR_HOME, "line of another slice");
    expect_error(6, `BBL_REQ_WTDATA, line, 16'h0003, amo_code(`BBL_ERR_AMO),
                 "atomic code above MAXU", 4'd9);
    expect_error(6, `BBL_REQ_WTDATA, line, 16'h0006, amo_code(`BBL_ERR_AMO),
                 "misaligned atomic pair");
    expect_error(7, `BBL_REQ_WTDATA, line, 16'h0007, amo_code(`BBL_ERR_AMO),
                 "atomic on three words");
    expect_error(8, `BBL_REQ_WTDATA, line, 16'h8001, amo_code(`BBL_ERR_AMO),
                 "atomic on two far words");
    expect_error(9, `BBL_REQ_WTDATA, line, 16'h0000, amo_code(`BBL_ERR_MASK),
                 "atomic with no words", 4'd9);
    if ((ACC_EN != 0) || (AMO_EN == 0)) begin
      expect_error(12, `BBL_REQ_WTDATA, line, 16'h0001, amo_code(`BBL_ERR_CLASS),
                   "atomic from an accelerator", 4'd9);
    end else begin
      expect_error(12, `BBL_REQ_WTDATA, line, 16'h0001, `BBL_ERR_AMO,
                   "atomic code above MAXU from an accelerator", 4'd9);
    end
    expect_error(0, `BBL_REQ_WTFWD, line, 16'h0001, `BBL_ERR_CLASS, "ReqWTfwd from a CPU");
    expect_error(10, `BBL_REQ_WTDATA, other_slice, 16'h0006, amo_code(`BBL_ERR_HOME),
                 "misaligned atomic of another slice");
    if (AMO_EN == 0) begin
      expect_error(4, `BBL_REQ_WTDATA, line, 16'h0001, `BBL_ERR_TYPE, "well-formed atomic");
      expected++;
    end
    check(illegal_count == count_before + expected, "every illegal request counted");
    wait_quiet();
  endtask

  // Maintenance walks
  int maint_done_seen = 0;
  int maint_busy_cycles = 0;
  int tag_ue_seen = 0;
  int walk_sets_seen = 0;
  int walk_lines_seen = 0;

  // Count the walk's passes. Each pass checks one way, so the pass of the last
  // way ends a set, and a pass that finds a line and does not sleep handles it.
  logic walk_found_s4;

  always @(posedge clk) begin
    walk_found_s4 <= dut.dir_pipe.s3_pick_found;
    if (!rst && dut.maint_report_valid && !dut.maint_report_sleep) begin
      if (dut.maint_walk.way_reg == 4'd15) walk_sets_seen++;
      if (walk_found_s4) walk_lines_seen++;
    end
  end

  always @(posedge clk) begin
    if (!rst) begin
      if (maint_done) maint_done_seen++;
      if (maint_busy) maint_busy_cycles++;
      if (tag_ue_pulse) tag_ue_seen++;
    end
  end

  // Count the passes that sleep, and the WAKEs of a pass held at ingress or taken
  int walk_sleeps = 0;
  int pass_wake_held = 0;
  int pass_replays = 0;
  line_t pass_wake_line;
  bit pass_wake;

  assign pass_wake = dut.int_op_valid && (dut.int_op_kind == `BBL_OP_WAKE) &&
      (dut.int_op_type == `BBL_MSG_MAINT);

  always @(posedge clk) begin
    if (!rst) begin
      if (dut.maint_report_valid && dut.maint_report_sleep) walk_sleeps++;
      if (pass_wake) pass_wake_line = dut.int_op_addr;
      if (pass_wake && !dut.int_op_ready) pass_wake_held++;
      if (pass_wake && dut.int_op_ready) pass_replays++;
    end
  end

  int sets_before;
  int lines_before;

  task automatic start_walk(logic [1:0] op, line_t first, line_t last);
    @(negedge clk);
    sets_before  = walk_sets_seen;
    lines_before = walk_lines_seen;
    maint_op    = op;
    maint_base  = first;
    maint_last  = last;
    maint_start = 1'b1;
    @(negedge clk);
    maint_start = 1'b0;
  endtask

  task automatic wait_walk(int done_before, string what, int limit = 20000);
    int waited;
    waited = 0;
    while ((maint_done_seen == done_before) && (waited < limit)) begin
      @(posedge clk);
      waited++;
    end
    @(negedge clk);
    check(maint_done_seen == done_before + 1, {what, ": walk ends with one DONE pulse"});
    check(!maint_busy, {what, ": BUSY low after DONE"});
    $display("  %s: walk ended after %0d cycles", what, waited);
  endtask

  task automatic check_visits(int sets, int lines, string what);
    check((walk_sets_seen - sets_before == sets) && (walk_lines_seen - lines_before == lines),
          $sformatf(
          "%s: %0d sets and %0d lines visited, expected %0d and %0d",
          what,
          walk_sets_seen - sets_before,
          walk_lines_seen - lines_before,
          sets,
          lines
          ));
  endtask

  // Memory already holds the line's latest value, with no further wait
  function automatic bit in_memory(line_t line);
    return axi_mem.mem.exists(line) && (axi_mem.mem[line] == golden_line(line));
  endfunction

  task automatic test_maint_walk();
    line_t first;
    line_t last;
    line_t shared_line;
    line_t clean_line;
    line_t dirty_line;
    line_t owned_line;
    line_t cpu_line;
    line_t busy_line;
    line_t outside[3];
    int key;
    int inv0;
    int inv1;
    int writes;
    int done_before;
    int busy_before;
    int hits_before;
    int owner;
    int busy_owner;
    $display("test: FLUSH walk over sharers, owners, dirty lines and a line busy in the TSB");
    owner = owner_for(12);
    busy_owner = (ACC_EN != 0) ? 14 : 2;
    expect_maint = 1'b1;
    first = line_of(300, 2);
    last = line_of(305, 6);
    shared_line = line_of(300, 2);
    clean_line = line_of(305, 2);
    dirty_line = line_of(301, 3);
    owned_line = line_of(302, 4);
    cpu_line = line_of(303, 5);
    busy_line = line_of(304, 6);
    outside[0] = line_of(300, 1);
    outside[1] = line_of(305, 7);
    outside[2] = line_of(310, 9);

    // Lines in every state inside the range, and dirty lines just outside it
    expect_read(0, `BBL_REQ_S, shared_line, 16'hFFFF, "CPU0 shares the first line");
    expect_read(1, `BBL_REQ_S, shared_line, 16'hFFFF, "CPU1 shares the first line");
    expect_read(4, `BBL_REQ_V, clean_line, 16'hFFFF, "clean line in the same set");
    key = issue(5, `BBL_REQ_WT, dirty_line, 16'h00F0, random_line());
    wait_done(key);
    take_owner(12, owned_line, 16'h000F, "ACC12 owns words 0-3");
    if (ACC_EN != 0) begin
      expect_read(13, `BBL_REQ_O, owned_line, 16'h0100, "ACC13 owns word 8");
      store(13, owned_line, 16'h0100);
    end
    expect_read(1, `BBL_REQ_ODATA, cpu_line, 16'hFFFF, "CPU1 owns a whole line");
    store(1, cpu_line, 16'h0F0F);
    for (int index = 0; index < 3; index++) begin
      key = issue(6, `BBL_REQ_WT, outside[index], 16'h0001, random_line());
      wait_done(key);
    end
    if (ACC_EN != 0) begin
      expect_read(14, `BBL_REQ_O, busy_line, 16'h0001, "ACC14 owns word 0 of the busy line");
    end else begin
      expect_read(busy_owner, `BBL_REQ_ODATA, busy_line, 16'hFFFF, "CPU2 owns the busy line");
    end
    store(busy_owner, busy_line, owner_mask(16'h0001));
    wait_quiet();

    // A write-through waits for the owner's revoke, so its entry holds the line
    hold_fwd[busy_owner] = 1'b1;
    key = issue(7, `BBL_REQ_WT, busy_line, 16'h0003, random_line());
    repeat (30) @(posedge clk);
    inv0 = inv_seen[0];
    inv1 = inv_seen[1];
    writes = axi_mem.write_count;
    done_before = maint_done_seen;
    busy_before = maint_busy_cycles;
    start_walk(`BBL_MAINT_FLUSH, first, last);
    repeat (600) @(posedge clk);
    check(maint_busy && (maint_done_seen == done_before), "walk waits for the busy line");
    check(!requests[key].done, "write-through still waits for its revoke");
    hold_fwd[busy_owner] = 1'b0;
    wait_done(key);
    wait_walk(done_before, "FLUSH");
    check_visits(SETS, 6, "FLUSH");
    check(maint_busy_cycles > busy_before + 600, "BUSY held while the walk ran");

    // Every line of the range is in memory at DONE, and nothing outside it
    check(in_memory(dirty_line), "FLUSH wrote the dirty line");
    check(in_memory(owned_line), "FLUSH wrote the recalled words of two owners");
    check(in_memory(cpu_line), "FLUSH wrote the CPU owner's line");
    check(in_memory(busy_line), "FLUSH wrote the busy line after its write-through");
    for (int index = 0; index < 3; index++) begin
      check(!in_memory(outside[index]), $sformatf(
            "dirty line %h outside the range kept", outside[index]));
    end
    check(axi_mem.write_count == writes + 4, $sformatf(
          "FLUSH wrote four lines (%0d)", axi_mem.write_count - writes));
    check(inv_seen[0] == inv0 + 1 && inv_seen[1] == inv1 + 1, "both sharers invalidated");
    check((owned_by(owner, owned_line) | owned_by(13, owned_line) | owned_by(1, cpu_line) |
           owned_by(busy_owner, busy_line)) == 16'h0, "every owner recalled");
    wait_quiet();

    // Flushed lines stay Valid and hold the recalled words
    hits_before = hits_seen[8];
    expect_read(8, `BBL_REQ_V, owned_line, 16'hFFFF, "read the flushed owned line");
    expect_read(8, `BBL_REQ_V, cpu_line, 16'hFFFF, "read the flushed CPU line");
    expect_read(8, `BBL_REQ_V, dirty_line, 16'hFFFF, "read the flushed dirty line");
    expect_read(8, `BBL_REQ_V, shared_line, 16'hFFFF, "read the flushed shared line");
    wait_quiet();
    check(hits_seen[8] == hits_before + 4, "flushed lines still hit");

    $display("test: INVALIDATE walk drops the range and writes dirty and owned lines");
    key = issue(5, `BBL_REQ_WT, dirty_line, 16'h0F00, random_line());
    wait_done(key);
    take_owner(12, owned_line, 16'h00F0, "ACC12 owns words 4-7 again");
    expect_read(0, `BBL_REQ_S, shared_line, 16'hFFFF, "CPU0 shares the first line again");
    wait_quiet();
    inv0 = inv_seen[0];
    writes = axi_mem.write_count;
    done_before = maint_done_seen;
    start_walk(`BBL_MAINT_INVALIDATE, first, last);
    wait_walk(done_before, "INVALIDATE");
    check_visits(SETS, 6, "INVALIDATE");
    check(in_memory(dirty_line) && in_memory(owned_line), "INVALIDATE wrote dirty and owned lines");
    check(axi_mem.write_count == writes + 2, $sformatf(
          "INVALIDATE wrote two lines (%0d)", axi_mem.write_count - writes));
    check(inv_seen[0] == inv0 + 1, "sharer invalidated");
    check(owned_by(owner, owned_line) == 16'h0, "owner recalled");
    wait_quiet();
    hits_before = hits_seen[9];
    expect_read(9, `BBL_REQ_V, dirty_line, 16'hFFFF, "read the invalidated dirty line");
    expect_read(9, `BBL_REQ_V, owned_line, 16'hFFFF, "read the invalidated owned line");
    expect_read(9, `BBL_REQ_V, clean_line, 16'hFFFF, "read the invalidated clean line");
    expect_read(9, `BBL_REQ_V, outside[1], 16'hFFFF, "read a line outside the range");
    wait_quiet();
    check(hits_seen[9] == hits_before + 1, "only the line outside the range still hits");

    $display("test: FLUSH of one dirty line ends only once its write-back is in memory");
    key = issue(5, `BBL_REQ_WT, outside[2], 16'h0F00, random_line());
    wait_done(key);
    wait_quiet();
    done_before = maint_done_seen;
    start_walk(`BBL_MAINT_FLUSH, outside[2], outside[2]);
    wait_walk(done_before, "FLUSH of one line");
    check_visits(1, 1, "FLUSH of one line");
    check(in_memory(outside[2]), "line in memory at DONE");

    // Hold the write response, so the slot is still live when the walk ends
    $display("test: FLUSH of one dirty line waits for a held write response");
    key = issue(5, `BBL_REQ_WT, outside[2], 16'h00F0, random_line());
    wait_done(key);
    wait_quiet();
    writes = axi_mem.write_count;
    done_before = maint_done_seen;
    axi_mem.hold_b = 1'b1;
    start_walk(`BBL_MAINT_FLUSH, outside[2], outside[2]);
    repeat (400) @(posedge clk);
    check(axi_mem.write_count == writes + 1, "held FLUSH sent its line");
    check(maint_busy && (maint_done_seen == done_before), "no DONE while the write response is held");
    axi_mem.hold_b = 1'b0;
    wait_walk(done_before, "FLUSH with a held write response");
    check(in_memory(outside[2]), "held line in memory at DONE");

    $display("test: walk of a range that no line of this slice holds");
    done_before = maint_done_seen;
    start_walk(`BBL_MAINT_FLUSH, line_of(400, 0) | line_t'(1), line_of(400, 0) | line_t'(3));
    wait_walk(done_before, "empty range");
    check_visits(0, 0, "empty range");
    expect_maint = 1'b0;
  endtask

  // A walk pass sleeps on a held line and is woken, and its WAKE is kept
  // out of ingress while a miss of the same set evicts the line from the
  // pass's way. The pass must then leave the line that moved into the way
  // and hand the wakeup to the line it slept on.
  task automatic walk_replay_line_moved(logic [1:0] op, int tag, string what);
    int way;
    int set;
    int owner;
    line_t slept_line;
    line_t moved_line;
    line_t filler_line;
    int holder;
    int line_key;
    int moved_key;
    int fillers[$];
    int done_before;
    int sleeps_before;
    int held_before;
    int replays_before;
    int busy_before;
    int waited;
    way = 6;
    set = 0;
    owner = owner_for(12);
    slept_line = line_of(tag, set);
    moved_line = line_of(tag + 1, set);
    filler_line = line_of(504, 3);
    $display("test: %s pass woken on a line that a miss evicts before the pass replays", what);
    expect_maint = 1'b1;
    use_way(way);

    // Fill the line that keeps link 0 busy, and give the slept line an owner
    expect_read(4, `BBL_REQ_V, filler_line, 16'hFFFF, "filler line");
    take_owner(12, slept_line, 16'h0001, "owner of the slept line");
    check(find_way(slept_line) == way, $sformatf("%s: slept line in way %0d", what, way));
    wait_quiet();

    // Hold the line with a write-through that waits for the owner's revoke
    hold_fwd[owner] = 1'b1;
    holder = issue(7, `BBL_REQ_WT, slept_line, 16'h0003, random_line());
    repeat (30) @(posedge clk);
    check(!requests[holder].done, {what, ": write-through holds the line"});

    // Start the walk and wait for its pass to sleep on the held way
    done_before = maint_done_seen;
    sleeps_before = walk_sleeps;
    start_walk(op, slept_line, moved_line);
    waited = 0;
    while ((walk_sleeps == sleeps_before) && (waited < 2000)) begin
      @(posedge clk);
      waited++;
    end
    check(walk_sleeps == sleeps_before + 1, {what, ": pass sleeps on the held line"});
    check(dut.maint_walk.way_reg == 4'(way), $sformatf("%s: pass sleeps at way %0d", what, way));
    $display("  %s: pass slept on line %h in way %0d", what, slept_line, way);

    // Stop link 0 credits and queue reads on link 0 until a WAKE of the walk
    // no longer fits, because the pass answers on link 0
    rsp_hold[0] = 1'b1;
    while (dut.ingress.rsp_free[0] && (fillers.size() < 16)) begin
      fillers.push_back(issue(4 + 2 * (fillers.size() % 4), `BBL_REQ_V, filler_line, 16'hFFFF));
      repeat (12) @(posedge clk);
    end
    check(!dut.ingress.rsp_free[0], {what, ": link 0 full"});
    $display("  %s: link 0 full after %0d reads", what, fillers.size());

    // Release the holder, so that its retirement wakes the pass
    held_before = pass_wake_held;
    replays_before = pass_replays;
    hold_fwd[owner] = 1'b0;
    wait_done(holder);
    waited = 0;
    while ((pass_wake_held == held_before) && (waited < 200)) begin
      @(posedge clk);
      waited++;
    end
    check(pass_wake_held > held_before, {what, ": pass woken and held at ingress"});
    check(pass_wake_line == slept_line, {what, ": WAKE of the pass names the slept line"});
    $display("  %s: pass woken, its WAKE for line %h held at ingress", what, pass_wake_line);

    // Queue a request behind the woken pass
    busy_before = int'(tsb_busy_count);
    line_key = issue(9, `BBL_REQ_V, slept_line, 16'hFFFF);
    repeat (60) @(posedge clk);
    check(!requests[line_key].done, {what, ": read of the slept line waits"});
    check(int'(tsb_busy_count) == busy_before + 1, {what, ": read waits in its own entry"});

    // Evict the slept line with a miss allowed only the pass's way
    moved_key = issue(5, `BBL_REQ_WT, moved_line, 16'hFFFF, random_line());
    wait_done(moved_key);
    repeat (20) @(posedge clk);
    check(find_way(moved_line) == way, $sformatf("%s: miss took way %0d", what, way));
    check(find_way(slept_line) < 0, {what, ": slept line evicted"});
    check(pass_replays == replays_before, {what, ": pass not replayed yet"});
    check(!requests[line_key].done, {what, ": read of the slept line still waits"});
    $display("  %s: line %h evicted by line %h while the pass was ready, WAKE held %0d cycles",
             what, slept_line, moved_line, pass_wake_held - held_before);

    // Return the credits and let everything finish
    rsp_hold[0] = 1'b0;
    wait_done(line_key);
    foreach (fillers[index]) wait_done(fillers[index]);
    check(pass_replays == replays_before + 1, {what, ": pass replayed once"});
    wait_walk(done_before, what);
    check_visits(SETS, 0, what);
    check(in_memory(slept_line), {what, ": evicted line in memory"});
    wait_memory(moved_line, {what, ": line of the miss in memory"});
    if (requests[line_key].done) begin
      $display("  %s: read of the slept line completed after the pass replayed", what);
    end
    wait_quiet();

    // Read both lines back
    expect_read(11, `BBL_REQ_V, slept_line, 16'hFFFF, "read the slept line back");
    expect_read(11, `BBL_REQ_V, moved_line, 16'hFFFF, "read the line of the miss back");
    wait_quiet();
    ways_cpu = 16'hFFFF;
    ways_cu = 16'hFFFF;
    ways_acc = 16'hFFFF;
    expect_maint = 1'b0;
  endtask

  task automatic test_walk_replay_line_moved();
    walk_replay_line_moved(`BBL_MAINT_FLUSH, 500, "FLUSH");
    walk_replay_line_moved(`BBL_MAINT_INVALIDATE, 502, "INVALIDATE");
  endtask

  task automatic test_fatal_line();
    line_t line;
    line_t other;
    data_t memory;
    int key;
    int seen_before;
    int inv0;
    int writes;
    int done_before;
    $display("test: uncorrectable directory entry makes a fatal line");
    expect_inject = 1'b1;
    expect_maint  = 1'b1;
    use_way(10);
    line = line_of(320, 8);
    expect_read(4, `BBL_REQ_V, line, 16'hFFFF, "fill the line in way 10");
    wait_quiet();
    arm_injection(`BBL_ARRAY_DIR, 1'b1, dir_bit(30), 0);
    expect_read(0, `BBL_REQ_S, line, 16'hFFFF, "CPU0 shares it through a double injection");
    wait_quiet();
    check(!inject_armed, "directory injection applied");

    // Every later request gets its usual answer with every word poisoned
    seen_before = dir_ue_seen;
    inv0 = inv_seen[0];
    key = issue(6, `BBL_REQ_V, line, 16'hFFFF);
    wait_done(key);
    check(requests[key].poisoned == 16'hFFFF && !requests[key].got_err, $sformatf(
          "ReqV of the fatal line poisoned %h", requests[key].poisoned));
    check(dir_ue_seen == seen_before + 1 && last_dir_way == 4'd10 && last_dir_addr == line,
          "fatal entry reported once at its way and line");
    key = issue(7, `BBL_REQ_WT, line, 16'h0001, random_line());
    wait_done(key);
    check(!requests[key].got_err, "write to the fatal line is acknowledged");
    key = issue(1, `BBL_REQ_S, line, 16'hFFFF);
    wait_done(key);
    check(requests[key].poisoned == 16'hFFFF, "ReqS of the fatal line poisoned");
    key = issue(8, `BBL_REQ_V, line, 16'h0001);
    wait_done(key);
    check(requests[key].poisoned == 16'h0001, "the dropped write reads back poisoned");
    wait_quiet();
    check(inv_seen[0] == inv0, "no sharer of the fatal line invalidated");
    check(dir_ue_seen == seen_before + 1, "fatal entry not reported again");

    // Misses in the set never take the fatal way
    ways_cu = 16'h0C00;
    for (int index = 0; index < 4; index++) begin
      other = line_of(321 + index, 8);
      expect_read(4 + index, `BBL_REQ_V, other, 16'hFFFF, "miss beside the fatal line");
    end
    key = issue(9, `BBL_REQ_V, line, 16'h0F00);
    wait_done(key);
    check(requests[key].poisoned == 16'h0F00, "fatal line kept its way");
    wait_quiet();

    // INVALIDATE drops it without a write-back; memory's copy comes back
    writes = axi_mem.write_count;
    done_before = maint_done_seen;
    start_walk(`BBL_MAINT_INVALIDATE, line, line);
    wait_walk(done_before, "INVALIDATE of a fatal line");
    check_visits(1, 1, "INVALIDATE of a fatal line");
    check(axi_mem.write_count == writes, "fatal line not written back");
    memory = axi_mem.line_value(line);
    golden[line] = memory;
    golden_poison[line] = 16'h0;
    held.delete(line);
    key = issue(10, `BBL_REQ_V, line, 16'hFFFF);
    wait_done(key);
    check(requests[key].poisoned == 16'h0, "line read from memory after INVALIDATE");
    wait_quiet();
    ways_cpu = 16'hFFFF;
    ways_cu = 16'hFFFF;
    ways_acc = 16'hFFFF;
    expect_inject = 1'b0;
    expect_maint = 1'b0;
  endtask

  task automatic test_retired_way();
    line_t line_a;
    line_t line_b;
    int seen_before;
    int hits_before;
    int done_before;
    $display("test: uncorrectable tag retires its way until INVALIDATE returns it");
    expect_inject = 1'b1;
    expect_maint = 1'b1;
    line_a = line_of(330, 12);
    line_b = line_of(331, 12);
    use_way(5);
    arm_injection(`BBL_ARRAY_TAG, 1'b1, 3, 5);
    expect_read(4, `BBL_REQ_V, line_a, 16'hFFFF, "fill through a double tag injection");
    wait_quiet();
    check(!inject_armed, "tag injection applied");

    // The line misses and comes from memory; two lines share the one way left
    ways_cu = 16'h0060;
    seen_before = tag_ue_seen;
    hits_before = hits_seen[5];
    expect_read(5, `BBL_REQ_V, line_a, 16'hFFFF, "lookup meets the bad tag");
    expect_read(5, `BBL_REQ_V, line_b, 16'hFFFF, "second line in the set");
    expect_read(5, `BBL_REQ_V, line_a, 16'hFFFF, "first line again");
    expect_read(5, `BBL_REQ_V, line_b, 16'hFFFF, "second line again");
    wait_quiet();
    check(tag_ue_seen == seen_before + 1 && last_tag_set == 4'd12 && last_tag_way == 4'd5,
          $sformatf(
          "bad tag reported once at set %0d way %0d (%0d reports)",
          last_tag_set,
          last_tag_way,
          tag_ue_seen - seen_before
          ));
    check(hits_seen[5] == hits_before, "retired way never hits and never takes a line");

    // INVALIDATE over a range that only meets the set returns the way
    done_before = maint_done_seen;
    start_walk(`BBL_MAINT_INVALIDATE, line_of(340, 12), line_of(340, 12));
    wait_walk(done_before, "INVALIDATE of a set with a retired way");
    check_visits(1, 1, "INVALIDATE of a set with a retired way");
    hits_before = hits_seen[6];
    expect_read(6, `BBL_REQ_V, line_a, 16'hFFFF, "first line after INVALIDATE");
    expect_read(6, `BBL_REQ_V, line_b, 16'hFFFF, "second line after INVALIDATE");
    expect_read(6, `BBL_REQ_V, line_a, 16'hFFFF, "first line hits");
    expect_read(6, `BBL_REQ_V, line_b, 16'hFFFF, "second line hits");
    wait_quiet();
    check(hits_seen[6] == hits_before + 3, $sformatf(
          "both lines fit the set again (%0d hits)", hits_seen[6] - hits_before));
    check(tag_ue_seen == seen_before + 1, "returned way reads clean");
    ways_cpu = 16'hFFFF;
    ways_cu = 16'hFFFF;
    ways_acc = 16'hFFFF;
    expect_inject = 1'b0;
    expect_maint = 1'b0;
  endtask

  task automatic test_tag_single_and_double();
    line_t line_a;
    line_t line_b;
    int way_a;
    int way_b;
    int ce_before;
    int ue_before;
    int done_before;
    $display("test: single-bit and uncorrectable tag errors in one set");
    line_a = line_of(350, 13);
    line_b = line_of(351, 13);
    expect_read(4, `BBL_REQ_V, line_a, 16'hFFFF, "fill the first line");
    expect_read(4, `BBL_REQ_V, line_b, 16'hFFFF, "fill the second line");
    wait_quiet();
    way_a = find_way(line_a);
    way_b = find_way(line_b);
    check(way_a >= 0 && way_b >= 0 && way_a != way_b, "both lines in the tag array");

    // Flip one tag bit of the first line and two of the second
    expect_ecc = 1'b1;
    expect_inject = 1'b1;
    expect_maint = 1'b1;
    ce_before = tag_ce_seen;
    ue_before = tag_ue_seen;
    flip_tag(13, way_a*TAG_ENTRY_W+2);
    flip_tag(13, way_b*TAG_ENTRY_W+0);
    flip_tag(13, way_b*TAG_ENTRY_W+1);
    expect_read(5, `BBL_REQ_V, line_a, 16'hFFFF, "read through both tag errors");
    wait_quiet();
    check(tag_ce_seen == ce_before + 1 && tag_ue_seen == ue_before + 1, $sformatf(
          "each tag error counted once (%0d corrected, %0d uncorrectable)",
          tag_ce_seen - ce_before,
          tag_ue_seen - ue_before
          ));
    check(last_tag_way == way_a[3:0], "correction reported after the retirement");
    check(find_way(line_a) == way_a, "first line stays in its way");

    // Read both lines again and expect no new report
    expect_read(6, `BBL_REQ_V, line_a, 16'hFFFF, "first line again");
    expect_read(6, `BBL_REQ_V, line_b, 16'hFFFF, "second line from memory");
    wait_quiet();
    check(tag_ce_seen == ce_before + 1 && tag_ue_seen == ue_before + 1, "no error counted again");
    check(find_way(line_b) >= 0 && find_way(line_b) != way_b,
          "second line refilled outside its retired way");

    // Return the retired way
    done_before = maint_done_seen;
    start_walk(`BBL_MAINT_INVALIDATE, line_of(352, 13), line_of(352, 13));
    wait_walk(done_before, "INVALIDATE after the tag errors");
    expect_ecc = 1'b0;
    expect_inject = 1'b0;
    expect_maint = 1'b0;
  endtask

  task automatic test_fatal_while_owner_waits();
    line_t line;
    int key;
    int ue_before;
    int errors_before;
    $display("test: a line turns fatal while a ReqS waits for its owner's revoke");
    expect_inject = 1'b1;
    line = line_of(370, 15);
    expect_read(4, `BBL_REQ_V, line, 16'hFFFF, "fill the line");
    wait_quiet();

    // Store a single flip in the entry with ACC12's ownership of word 0
    arm_injection(`BBL_ARRAY_DIR, 1'b0, dir_bit(40), 0);
    take_owner(12, line, 16'h0001, "ACC12 owns word 0 through a single directory flip");
    wait_quiet();
    check(!inject_armed, "single directory flip stored");

    // Let the ReqS write the corrected entry back under the armed double flip
    arm_injection(`BBL_ARRAY_DIR, 1'b1, dir_bit(50), 0);
    hold_fwd[owner_for(12)] = 1'b1;
    ue_before = dir_ue_seen;
    key = issue(0, `BBL_REQ_S, line, 16'hFFFF);
    repeat (200) @(posedge clk);
    check(!inject_armed, "double directory flip stored while the ReqS waits");
    check(requests[key].covered == 16'hFFFE, $sformatf(
          "home answered the words it holds (%h) before the revoke", requests[key].covered));

    // Release the owner's answer so that the completion meets the fatal entry
    errors_before = failed;
    hold_fwd[owner_for(12)] = 1'b0;
    wait_done(key);
    repeat (400) @(posedge clk);
    check(dir_ue_seen == ue_before + 1, "fatal entry reported once");
    check(failed == errors_before, "ReqS answered once per word after the line turned fatal");
    wait_quiet();
    expect_inject = 1'b0;
  endtask

  task automatic test_miss_in_retired_ways();
    line_t line_a;
    line_t line_b;
    int key;
    int done_before;
    $display("test: a miss whose permitted ways are all retired is served once INVALIDATE returns one");
    expect_inject = 1'b1;
    expect_maint = 1'b1;
    line_a = line_of(360, 14);
    line_b = line_of(361, 14);
    use_way(7);
    arm_injection(`BBL_ARRAY_TAG, 1'b1, 3, 7);
    expect_read(4, `BBL_REQ_V, line_a, 16'hFFFF, "fill way 7 through a double tag injection");
    wait_quiet();
    check(!inject_armed, "tag injection applied");

    // Retire way 7, the one way the compute units may fill
    ways_cpu = 16'hFFFF;
    ways_acc = 16'hFFFF;
    key = issue(5, `BBL_REQ_V, line_b, 16'hFFFF);
    repeat (2000) @(posedge clk);
    $display("  miss with way 7 retired: done %0d, TSB entries %0d", requests[key].done,
             tsb_busy_count);

    // Return the way and expect the waiting miss to be replayed into it
    done_before = maint_done_seen;
    start_walk(`BBL_MAINT_INVALIDATE, line_of(362, 14), line_of(362, 14));
    wait_walk(done_before, "INVALIDATE returns the retired way");
    wait_done(key);
    check(requests[key].nacked == 16'h0 && !requests[key].got_err,
          "miss served after its way is returned");
    wait_quiet();
    ways_cu = 16'hFFFF;
    expect_inject = 1'b0;
    expect_maint = 1'b0;
  endtask

  // Main sequence
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = 32'(seed) ^ 32'hA5A5_1234;
    axi_mem.reseed(seed);
    for (int agent = 0; agent < 16; agent++) begin
      next_txn[agent] = 5'd0;
      hold_fwd[agent] = 1'b0;
      inv_seen[agent] = 0;
      fwd_seen[agent] = 0;
      wb_ack_seen[agent] = 0;
      wtfwd_seen[agent] = 0;
    end
    $display("tb_slice: seed %0d, %0d sets", seed, SETS);
    repeat (8) @(posedge clk);
    rst = 1'b0;
    repeat (SETS + 8) @(posedge clk);

    test_read_miss_hit();
    test_write_through();
    test_owner_forward();
    test_reqs_owned();
    test_shared_invalidate();
    test_odata_with_sharers();
    test_back_to_back();
    test_revocations();
    test_writeback_race();
    test_writeback_miss();
    test_evictions();
    test_victim_refill();
    test_quota_flood();
    test_hit_latency();
    test_illegal();
    if (AMO_EN != 0) begin
      test_amo_ops();
      test_amo_states();
    end else begin
      test_amo_absent();
    end
    if (PRED_EN != 0) test_wtfwd();
    else test_wtfwd_plain();
    if (AMO_EN != 0) test_amo_rates();
    test_ecc_correction();
    test_class_share();
    test_weighted_share();
    test_link_queues();
    test_reset_in_traffic();
    test_error_injection();
    test_maint_walk();
    test_walk_replay_line_moved();
    test_fatal_line();
    test_retired_way();
    test_tag_single_and_double();
    test_scrub_once();
    scrub_race(RACE_WT, "ReqWT");
    scrub_race(RACE_WB, "ReqWB");
    scrub_race(RACE_AMO, "ReqWTdata");
    test_scrub_queue_full();
    if (ACC_EN != 0) test_fatal_while_owner_waits();
    test_miss_in_retired_ways();

    if (PRED_EN == 0) check(wtfwd_seen.sum() == 0, "no FwdWTfwd in a build without owner prediction");
    $display("tb_slice: %0d cycles, %0d requests, %0d response flits from the slice, %0d forwards",
             cycle, issued, responses_seen, fwd_seen.sum());
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_slice failed");
    $finish;
  end

endmodule
