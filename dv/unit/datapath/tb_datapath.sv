// Data path testbench

`include "bbl_defs.vh"

module tb_datapath #(
    parameter int AMO_EN = 1
);

  localparam int SETS = 64;
  localparam int WAYS = 16;
  localparam int LINES = SETS * WAYS;
  localparam int INDEX_W = $clog2(LINES);
  localparam int RSP_FIFO_DEPTH = 17;
  localparam int RSP_CREDITS = `BBL_RSP_CREDITS;
  localparam int WORDS = `BBL_WORDS;
  localparam int CODE_W = `BBL_ECC_WORD_W;
  localparam int HOT_LINES = 48;
  localparam int WATCHDOG_CYCLES = 300000;
  localparam logic [1:0] SLICE = 2'd1;

  typedef logic [`BBL_HALF_FLIT_W-1:0] flit_t;

  typedef struct {
    logic                        en;
    logic                        we;
    int                          index;
    logic [WORDS-1:0]            wmask;
    logic [`BBL_LINE_W-1:0]      line;
    logic [WORDS-1:0]            line_poison;
    logic [`BBL_LINE_ADDR_W-1:0] line_addr;
    logic                        rsp;
    logic [`BBL_MSG_W-1:0]       rsp_type;
    logic [`BBL_AGENT_W-1:0]     dst;
    logic [`BBL_TXN_W-1:0]       txn;
    logic [`BBL_LINE_ADDR_W-1:0] addr;
    logic [WORDS-1:0]            mask;
    logic [`BBL_AMO_W-1:0]       code;
    logic                        src_array;
    logic [WORDS-1:0]            line_words;
    logic                        amo_read;
    logic [`BBL_AMO_W-1:0]       amo_code;
    logic                        amo_wide;
    logic                        amo_odd;
    logic [2:0]                  amo_pair;
    logic [63:0]                 amo_operand;
    logic [1:0]                  amo_operand_poison;
    logic                        amo_write;
    logic                        scrub_read;
    logic                        scrub_write;
    logic                        victim;
    logic [WORDS-1:0]            victim_mask;
    logic [2:0]                  victim_slot;
  } op_t;

  typedef struct {
    logic                   valid;
    logic [`BBL_LINE_W-1:0] data;
    logic [WORDS-1:0]       poison;
    logic [WORDS-1:0]       mask;
    logic [2:0]             slot;
  } victim_t;

  typedef struct {
    logic                           any;
    logic [WORDS-1:0]               ce_words;
    logic [WORDS-1:0]               ue_words;
    int                             index;
    logic [`BBL_LINE_ADDR_W-1:0]    line_addr;
    int                             word;
    logic [`BBL_ECC_WORD_CHECK-1:0] syndrome;
  } ecc_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic [1:0] rx_rst = 2'b11;
  int seed;
  int passed = 0;
  int failed = 0;
  int cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog: no progress after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog expired");
    end
  end

  task automatic report(string name);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
    errors = 0;
  endtask

  task automatic fail(string what);
    errors++;
    if (errors <= 8) $display("  %s", what);
  endtask

  // ---------------------------------------------------------------------
  // Design and link partners

  op_t                            op;
  logic                           victim_valid;
  logic [        `BBL_LINE_W-1:0] victim_data;
  logic [              WORDS-1:0] victim_poison;
  logic [              WORDS-1:0] victim_mask;
  logic [                    2:0] victim_slot;
  logic [                    1:0] rsp_valid;
  logic [ 2*`BBL_HALF_FLIT_W-1:0] rsp_flit;
  logic [                    1:0] tx_level;
  logic [                    1:0] credit_pulse;
  logic [                    1:0] rx_level;
  logic [                    1:0] rx_level_last;
  logic [                    1:0] rx_level_earlier;
  logic [                    1:0] flit_sent;
  logic [                    1:0] entry_freed;
  logic [                    1:0] rx_link_up;
  logic                           ce_pulse;
  logic                           ue_pulse;
  logic [                    4:0] ce_count;
  logic [                    4:0] ue_count;
  logic [            INDEX_W-1:0] err_index;
  logic [   `BBL_LINE_ADDR_W-1:0] err_addr;
  logic [                    3:0] err_word;
  logic [`BBL_ECC_WORD_CHECK-1:0] err_syndrome;
  logic                           err_double;
  logic                           scrub_req_valid;
  logic [   `BBL_LINE_ADDR_W-1:0] scrub_req_addr;
  logic [                    3:0] scrub_req_word;

  // Injection port, disarmed by its applied pulse as the slice's enable is
  logic                           port_armed = 1'b0;
  logic                           port_double = 1'b0;
  logic [     `BBL_INJ_BIT_W-1:0] port_bit = '0;
  logic [                    3:0] port_word = '0;
  logic                           port_applied;
  int                             port_applied_seen = 0;
  int                             port_applied_expected = 0;
  bit                             port_taken = 1'b0;
  bit                             port_applied_due = 1'b0;

  bbl_datapath #(
      .SETS          (SETS),
      .WAYS          (WAYS),
      .RSP_FIFO_DEPTH(RSP_FIFO_DEPTH),
      .RSP_CREDITS   (RSP_CREDITS),
      .AMO_EN        (AMO_EN)
  ) dut (
      .clk                  (clk),
      .rst                  (rst),
      .port_rst             (rst),
      .inject_armed         (port_armed),
      .inject_double        (port_double),
      .inject_bit           (port_bit),
      .inject_word          (port_word),
      .inject_applied       (port_applied),
      .slice_id             (SLICE),
      .s4_data_en           (op.en),
      .s4_data_we           (op.we),
      .s4_data_addr         (INDEX_W'(op.index)),
      .s4_data_wmask        (op.wmask),
      .s4_data_line_addr    (op.line_addr),
      .s4_line_data         (op.line),
      .s4_line_poison       (op.line_poison),
      .s4_rsp_valid         (op.rsp),
      .s4_rsp_type          (op.rsp_type),
      .s4_rsp_dst           (op.dst),
      .s4_rsp_txn           (op.txn),
      .s4_rsp_addr          (op.addr),
      .s4_rsp_mask          (op.mask),
      .s4_rsp_code          (op.code),
      .s4_rsp_src_array     (op.src_array),
      .s4_rsp_line_words    (op.line_words),
      .s4_amo_read          (op.amo_read),
      .s4_amo_code          (op.amo_code),
      .s4_amo_wide          (op.amo_wide),
      .s4_amo_odd           (op.amo_odd),
      .s4_amo_pair          (op.amo_pair),
      .s4_amo_operand       (op.amo_operand),
      .s4_amo_operand_poison(op.amo_operand_poison),
      .s4_amo_write         (op.amo_write),
      .s4_victim_valid      (op.victim),
      .s4_victim_mask       (op.victim_mask),
      .s4_victim_wb_slot    (op.victim_slot),
      .victim_valid         (victim_valid),
      .victim_data          (victim_data),
      .victim_poison        (victim_poison),
      .victim_mask          (victim_mask),
      .victim_slot          (victim_slot),
      .m_rsp_valid          (rsp_valid),
      .m_rsp_flit           (rsp_flit),
      .m_rsp_tx_ready       (tx_level),
      .m_rsp_credit         (credit_pulse),
      .m_rsp_rx_ready       (rx_level),
      .rsp_flit_sent        (flit_sent),
      .ecc_ce_pulse         (ce_pulse),
      .ecc_ue_pulse         (ue_pulse),
      .ecc_ce_count         (ce_count),
      .ecc_ue_count         (ue_count),
      .ecc_err_index        (err_index),
      .ecc_err_addr         (err_addr),
      .ecc_err_word         (err_word),
      .ecc_err_syndrome     (err_syndrome),
      .ecc_err_double       (err_double),
      .s4_scrub_read        (op.scrub_read),
      .s4_scrub_write       (op.scrub_write),
      .scrub_req_valid      (scrub_req_valid),
      .scrub_req_addr       (scrub_req_addr),
      .scrub_req_word       (scrub_req_word)
  );

  // Count the scrubs asked for, and remember the last word named
  int scrub_reqs = 0;
  logic [`BBL_LINE_ADDR_W-1:0] last_scrub_addr;
  logic [3:0] last_scrub_word;

  always @(posedge clk) begin
    if (!rst && scrub_req_valid) begin
      scrub_reqs++;
      last_scrub_addr = scrub_req_addr;
      last_scrub_word = scrub_req_word;
    end
  end

  // Keep two cycles of the receiver levels. The sender sees a level a cycle
  // late and its flit reaches the port a cycle after it is sent.
  always @(posedge clk) begin
    rx_level_last    <= rx_level;
    rx_level_earlier <= rx_level_last;
  end

  // Note the first reset edge. The port valid leaves a flop, so it holds its
  // power-up value until then.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  genvar link;
  generate
    for (link = 0; link < 2; link++) begin : rx_gen
      bbl_credit_rx #(
          .POOLS(1),
          .DEPTH(RSP_CREDITS)
      ) link_rx (
          .clk        (clk),
          .rst        (rx_rst[link]),
          .s_valid    (rsp_valid[link]),
          .s_pool     (1'b0),
          .s_tx_ready (tx_level[link]),
          .s_rx_ready (rx_level[link]),
          .s_credit   (credit_pulse[link]),
          .entry_freed(entry_freed[link]),
          .link_up    (rx_link_up[link])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Array model with injected flips

  logic [`BBL_WORD_W-1:0] model_data  [    LINES] [WORDS];
  logic                   model_poison[    LINES] [WORDS];
  logic [     CODE_W-1:0] model_flips [    LINES] [WORDS];
  int                     hot_index   [HOT_LINES];

  // Hamming position of codeword bit k: data bits, then check bits
  function automatic int code_position(int bit_index);
    int count = 0;
    if (bit_index >= `BBL_WORD_W) begin
      return (bit_index == CODE_W - 1) ? 0 : (1 << (bit_index - `BBL_WORD_W));
    end
    for (int position = 1; position < 64; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (count == bit_index) return position;
        count++;
      end
    end
    return -1;
  endfunction

  function automatic logic [`BBL_ECC_WORD_CHECK-1:0] flip_syndrome(logic [CODE_W-1:0] flips);
    logic [5:0] location = '0;
    for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
      if (flips[bit_index]) location ^= 6'(code_position(bit_index));
    end
    return {^flips, location};
  endfunction

  // What a read of one word returns: data, poisoned, corrected
  task automatic read_word(int index, int word, output logic [`BBL_WORD_W-1:0] value,
                           output logic poisoned, output logic corrected,
                           output logic uncorrectable);
    int flip_count = $countones(model_flips[index][word]);
    value = model_data[index][word];
    poisoned = model_poison[index][word] || flip_count == 2;
    corrected = flip_count == 1;
    uncorrectable = flip_count == 2;
    if (flip_count == 2) value ^= model_flips[index][word][`BBL_WORD_W-1:0];
  endtask

  // ---------------------------------------------------------------------
  // Expected outputs

  flit_t   expected      [2] [$];
  victim_t victim_s5;
  victim_t victim_s6;
  ecc_t    ecc_s5;
  ecc_t    ecc_s6;
  int      link_free     [2];
  int      flits_out     [2];
  int      ce_expected;
  int      ue_expected;
  int      ce_seen;
  int      ue_seen;
  int      latency_probe;
  int      latency_start;
  int      latency_seen;

  function automatic logic has_data(logic [`BBL_MSG_W-1:0] rsp_type);
    return rsp_type inside {`BBL_RSP_V, `BBL_RSP_S, `BBL_RSP_ODATA, `BBL_RSP_WTDATA,
                            `BBL_RSP_RVK_O};
  endfunction

  function automatic int flit_count(op_t item);
    if (!has_data(item.rsp_type)) return 1;
    return int'(item.mask[7:0] != 0) + int'(item.mask[15:8] != 0);
  endfunction

  function automatic flit_t make_flit(op_t item, int half, logic [`BBL_LINE_W-1:0] line,
                                      logic [WORDS-1:0] poison);
    flit_t flit = '0;
    flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] = item.rsp_type;
    flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB] = `BBL_NODE_W'(16 + SLICE);
    flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB] = `BBL_NODE_W'(item.dst);
    flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB] = item.addr;
    flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB] = item.mask;
    flit[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB] = item.dst;
    flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB] = item.txn;
    flit[`BBL_HDR_AMO_MSB:`BBL_HDR_AMO_LSB] = item.code;
    flit[`BBL_HDR_HALF_BIT] = 1'(half);
    if (has_data(item.rsp_type)) begin
      for (int slot = 0; slot < `BBL_HALF_WORDS; slot++) begin
        int word = half * `BBL_HALF_WORDS + slot;
        if (item.mask[word]) begin
          flit[`BBL_FLIT_DATA_LSB+slot*`BBL_WORD_W+:`BBL_WORD_W] = line[word*`BBL_WORD_W+:`BBL_WORD_W];
          flit[`BBL_FLIT_POISON_LSB+slot] = poison[word];
        end
      end
    end
    return flit;
  endfunction

  // Reference atomic on a word pair, written from the instruction set
  // definition. A 32-bit operation works on the pair's low word.
  function automatic logic [63:0] amo_model(logic [3:0] code, bit wide, logic [63:0] a,
                                            logic [63:0] b);
    logic signed [63:0] sa;
    logic signed [63:0] sb;
    logic [63:0] ua;
    logic [63:0] ub;
    logic [63:0] result;
    if (wide) begin
      ua = a;
      ub = b;
      sa = a;
      sb = b;
    end else begin
      ua = {32'h0, a[31:0]};
      ub = {32'h0, b[31:0]};
      sa = {{32{a[31]}}, a[31:0]};
      sb = {{32{b[31]}}, b[31:0]};
    end
    case (code)
      `BBL_AMO_SWAP: result = ub;
      `BBL_AMO_ADD: result = ua + ub;
      `BBL_AMO_AND: result = ua & ub;
      `BBL_AMO_OR: result = ua | ub;
      `BBL_AMO_XOR: result = ua ^ ub;
      `BBL_AMO_MIN: result = (sa < sb) ? ua : ub;
      `BBL_AMO_MAX: result = (sa < sb) ? ub : ua;
      `BBL_AMO_MINU: result = (ua < ub) ? ua : ub;
      default: result = (ua < ub) ? ub : ua;
    endcase
    return result;
  endfunction

  // Words an atomic's write pass stores, four cycles after its read pass
  typedef struct {
    logic [`BBL_LINE_W-1:0] line;
    logic [WORDS-1:0]       poison;
  } amo_write_t;

  amo_write_t amo_writes[$];
  int         amo_ops;

  // Apply the op that the design samples at this edge to the model
  task automatic retire(op_t item);
    logic [`BBL_LINE_W-1:0] read_line = '0;
    logic [WORDS-1:0] read_poison = '0;
    logic [WORDS-1:0] read_ce = '0;
    logic [WORDS-1:0] read_ue = '0;
    logic [WORDS-1:0] used = '0;
    logic [WORDS-1:0] read_words;
    logic [WORDS-1:0] line_words;
    ecc_t ecc = '{any: 1'b0, index: 0, word: 0, default: '0};

    // Banks outside a write's mask are read, and response words come from
    // the line where the op says so
    read_words = item.en ? ~(item.we ? item.wmask : '0) : '0;
    line_words = item.src_array ? item.line_words : '1;
    victim_s5.valid = 1'b0;
    if (read_words != 0) begin
      for (int word = 0; word < WORDS; word++) begin
        logic [`BBL_WORD_W-1:0] value;
        logic poisoned, corrected, uncorrectable;
        read_word(item.index, word, value, poisoned, corrected, uncorrectable);
        read_line[word*`BBL_WORD_W+:`BBL_WORD_W] = value;
        read_poison[word] = poisoned;
        read_ce[word] = corrected;
        read_ue[word] = uncorrectable;
      end
      if (item.rsp) used |= item.mask & ~line_words;
      if (item.victim) used |= item.victim_mask;
      ecc.ce_words = read_ce & used & read_words;
      ecc.ue_words = read_ue & used & read_words;
      ecc.any = (ecc.ce_words | ecc.ue_words) != 0;
      if (ecc.any) begin
        logic [WORDS-1:0] pick = (ecc.ue_words != 0) ? ecc.ue_words : ecc.ce_words;
        ecc.word = 0;
        while (!pick[ecc.word]) ecc.word++;
        ecc.index = item.index;
        ecc.line_addr = item.line_addr;
        ecc.syndrome = flip_syndrome(model_flips[item.index][ecc.word]);
      end
      ce_expected += $countones(ecc.ce_words);
      ue_expected += $countones(ecc.ue_words);
    end
    ecc_s5 = ecc;

    if (item.victim) begin
      victim_s5.valid  = 1'b1;
      victim_s5.data   = read_line;
      victim_s5.poison = read_poison & item.victim_mask;
      victim_s5.mask   = item.victim_mask;
      victim_s5.slot   = item.victim_slot;
    end

    if (item.rsp) begin
      logic [`BBL_LINE_W-1:0] line;
      logic [WORDS-1:0] poison;
      int target = item.dst[0];
      for (int word = 0; word < WORDS; word++) begin
        line[word*32+:32] = line_words[word] ? item.line[word*32+:32] : read_line[word*32+:32];
        poison[word] = line_words[word] ? item.line_poison[word] : read_poison[word];
      end

      // The atomic's old value is the response's, and a poisoned old value
      // is stored back as it was
      if (item.amo_read) begin
        amo_write_t result;
        int low = 2 * item.amo_pair + (!item.amo_wide && item.amo_odd);
        logic [63:0] old_pair = item.amo_wide ? line[low*32+:64] : {32'h0, line[low*32+:32]};
        logic [63:0] operand = item.amo_operand;
        logic [1:0] old_bad = item.amo_wide ? poison[low+:2] : {1'b0, poison[low]};
        logic operand_bad;
        logic [63:0] value;
        if (!item.amo_wide && item.amo_odd) operand = {32'h0, item.amo_operand[63:32]};
        operand_bad = item.amo_wide ? (|item.amo_operand_poison) :
            item.amo_operand_poison[item.amo_odd];
        value = amo_model(item.amo_code, item.amo_wide, old_pair, operand);
        result.line = '0;
        result.poison = '0;
        for (int word = 0; word < WORDS; word++) begin
          int lane = item.amo_wide ? (word - low) : 0;
          if ((word >= low) && (word <= low + int'(item.amo_wide))) begin
            if (old_bad != 0) begin
              result.line[word*32+:32] = line[word*32+:32];
              result.poison[word] = poison[word] || (!item.amo_wide && (old_bad != 0));
            end else begin
              result.line[word*32+:32] = value[lane*32+:32];
              result.poison[word] = operand_bad;
            end
          end
        end
        amo_writes.push_back(result);
        amo_ops++;
      end
      if (!has_data(item.rsp_type)) begin
        expected[target].push_back(make_flit(item, 0, line, poison));
      end else begin
        if (item.mask[7:0] != 0) expected[target].push_back(make_flit(item, 0, line, poison));
        if (item.mask[15:8] != 0) expected[target].push_back(make_flit(item, 1, line, poison));
      end
    end

    apply_write(item);
  endtask

  // Bits that an armed injection flips: BIT, and BIT + 1 for a double
  function automatic logic [CODE_W-1:0] port_flips();
    logic [CODE_W-1:0] bits;
    bits = CODE_W'(1) << port_bit;
    if (port_double) bits |= CODE_W'(1) << (int'(port_bit) + 1);
    return bits;
  endfunction

  // A scrub writes its word back only when its re-read corrected it
  bit model_scrub_fix = 1'b0;

  // An armed port flips the chosen word of one write. Once it has flipped,
  // no write flips again until the port has been disarmed.
  task automatic arm_flip(int index, logic [WORDS-1:0] wmask);
    bit flip;
    flip = port_armed && !port_taken && wmask[port_word];
    if (flip) begin
      model_flips[index][port_word] = port_flips();
      port_applied_expected++;
      port_applied_due = 1'b1;
    end
    port_taken = port_armed && (port_taken || flip);
  endtask

  // The array keeps writing while the rest of the data path is in reset
  task automatic apply_write(op_t item);
    logic [`BBL_LINE_W-1:0] line = item.line;
    logic [WORDS-1:0] poison = item.line_poison;
    if (item.scrub_read) begin
      int word = 0;
      logic [`BBL_WORD_W-1:0] value;
      logic poisoned, uncorrectable;
      while (!item.wmask[word]) word++;
      read_word(item.index, word, value, poisoned, model_scrub_fix, uncorrectable);
    end
    if (item.scrub_write) begin
      if (model_scrub_fix) begin
        for (int word = 0; word < WORDS; word++) begin
          if (item.wmask[word]) model_flips[item.index][word] = '0;
        end
        arm_flip(item.index, item.wmask);
      end else begin
        arm_flip(item.index, '0);
      end
      return;
    end
    if (item.amo_write) begin
      if (amo_writes.size() == 0) begin
        fail("atomic write pass without a read pass");
      end else begin
        line   = amo_writes[0].line;
        poison = amo_writes[0].poison;
        void'(amo_writes.pop_front());
      end
    end
    if (item.en && item.we) begin
      for (int word = 0; word < WORDS; word++) begin
        if (item.wmask[word]) begin
          model_poison[item.index][word] = poison[word];
          model_data[item.index][word] = poison[word] ? `BBL_POISON_DATA :
              line[word*`BBL_WORD_W+:`BBL_WORD_W];
          model_flips[item.index][word] = '0;
        end
      end
      arm_flip(item.index, item.wmask);
    end else begin
      arm_flip(item.index, '0);
    end
  endtask

  // Disarm on the applied pulse, which the scoreboard checks
  always @(posedge clk) begin
    if (port_armed && port_applied) begin
      port_armed <= 1'b0;
      port_applied_seen++;
    end
  end

  // ---------------------------------------------------------------------
  // Scoreboard

  always @(posedge clk) begin
    // Injection flagged in the cycle after the flipped write
    if (!rst && port_applied !== port_applied_due) begin
      fail($sformatf("inject_applied %b, expected %b", port_applied, port_applied_due));
    end
    port_applied_due = 1'b0;

    // Victim two cycles after its read
    if (!rst) begin
      if (victim_valid !== victim_s6.valid) begin
        fail($sformatf("victim valid %b, expected %b", victim_valid, victim_s6.valid));
      end else if (victim_valid) begin
        if (victim_poison !== victim_s6.poison || victim_mask !== victim_s6.mask ||
            victim_slot !== victim_s6.slot) begin
          fail($sformatf(
               "victim poison %h mask %h slot %0d, expected %h %h %0d",
               victim_poison,
               victim_mask,
               victim_slot,
               victim_s6.poison,
               victim_s6.mask,
               victim_s6.slot
               ));
        end
        for (int word = 0; word < WORDS; word++) begin
          if (victim_s6.mask[word] && !victim_s6.poison[word] &&
              victim_data[word*32+:32] !== victim_s6.data[word*32+:32]) begin
            fail($sformatf(
                 "victim word %0d is %h, expected %h",
                 word,
                 victim_data[word*32+:32],
                 victim_s6.data[word*32+:32]
                 ));
          end
        end
      end

      // Error counts and log two cycles after the read
      if (ce_pulse !== (ecc_s6.ce_words != 0) || ue_pulse !== (ecc_s6.ue_words != 0) ||
          ce_count !== $countones(
              ecc_s6.ce_words
          ) || ue_count !== $countones(
              ecc_s6.ue_words
          )) begin
        fail($sformatf(
             "ecc pulses %b/%b counts %0d/%0d, expected %h/%h",
             ce_pulse,
             ue_pulse,
             ce_count,
             ue_count,
             ecc_s6.ce_words,
             ecc_s6.ue_words
             ));
      end
      if (ecc_s6.any && (err_index !== INDEX_W'(ecc_s6.index) || err_addr !== ecc_s6.line_addr ||
                         err_word !== 4'(ecc_s6.word) || err_syndrome !== ecc_s6.syndrome ||
                         err_double !== (ecc_s6.ue_words != 0))) begin
        fail($sformatf(
             "error log %0d/%h word %0d syndrome %h double %b, expected %0d/%h %0d %h",
             err_index,
             err_addr,
             err_word,
             err_syndrome,
             err_double,
             ecc_s6.index,
             ecc_s6.line_addr,
             ecc_s6.word,
             ecc_s6.syndrome
             ));
      end
      ce_seen += ce_count;
      ue_seen += ue_count;
    end
    ecc_s6 = ecc_s5;
    victim_s6 = victim_s5;

    // Flits in order per link
    for (int index = 0; index < 2; index++) begin
      if (reset_seen && rsp_valid[index]) begin
        flit_t got;
        got = rsp_flit[index*`BBL_HALF_FLIT_W+:`BBL_HALF_FLIT_W];
        flits_out[index]++;
        if (!rx_level_earlier[index]) begin
          fail("response flit sent after the receiver level was seen low");
        end
        if (expected[index].size() == 0) begin
          fail($sformatf("unexpected flit on link %0d: %h", index, got));
        end else begin
          if (got !== expected[index][0]) begin
            fail($sformatf(
                 "link %0d flit\n    got      %h\n    expected %h", index, got, expected[index][0]
                 ));
          end
          void'(expected[index].pop_front());
        end
        if (latency_probe == 2 && expected[index].size() == 0) begin
          latency_seen  = cycle - latency_start;
          latency_probe = 0;
        end
      end
      if (flit_sent[index]) link_free[index]++;
    end

    // Apply the op the design samples now
    if (rst) begin
      expected[0].delete();
      expected[1].delete();
      link_free = '{RSP_FIFO_DEPTH, RSP_FIFO_DEPTH};
      ecc_s5 = '{any: 1'b0, index: 0, word: 0, default: '0};
      ecc_s6 = ecc_s5;
      victim_s5.valid = 1'b0;
      victim_s6.valid = 1'b0;
      apply_write(op);
      port_applied_due = 1'b0;
      port_taken = 1'b0;
    end else begin
      retire(op);
    end
  end

  // Consumers behind the receivers
  int buffered  [2];
  int free_rate;
  always @(posedge clk) begin
    for (int index = 0; index < 2; index++) begin
      if (rx_rst[index]) begin
        buffered[index] = 0;
      end else begin
        buffered[index] = buffered[index] - entry_freed[index] + rsp_valid[index];
        if (buffered[index] > RSP_CREDITS) fail("response buffer overrun");
      end
      entry_freed[index] <= !rx_rst[index] && buffered[index] > 0 && ($urandom_range(
          99
      ) < free_rate);
    end
  end

  // ---------------------------------------------------------------------
  // Stimulus

  op_t  queued_ops[$];
  logic random_on;
  int   op_rate;

  function automatic logic [`BBL_LINE_W-1:0] random_line();
    logic [`BBL_LINE_W-1:0] line;
    for (int chunk = 0; chunk < `BBL_LINE_W / 32; chunk++) line[chunk*32+:32] = $urandom;
    return line;
  endfunction

  function automatic logic [WORDS-1:0] random_mask();
    case ($urandom_range(
        4
    ))
      0: return 16'hFFFF;
      1: return 16'(8'($urandom) | 8'h01);
      2: return {8'($urandom) | 8'h01, 8'h00};
      default: return 16'($urandom) | 16'h0100;
    endcase
  endfunction

  function automatic op_t idle_op();
    op_t item;
    item = '{
        en: 1'b0,
        we: 1'b0,
        rsp: 1'b0,
        src_array: 1'b0,
        victim: 1'b0,
        amo_read: 1'b0,
        amo_write: 1'b0,
        index: 0,
        default: '0
    };
    return item;
  endfunction

  function automatic op_t random_op();
    op_t item = idle_op();
    int  choice = $urandom_range(99);
    item.index = hot_index[$urandom_range(HOT_LINES-1)];
    item.line_addr = {2'($urandom), $urandom};
    item.dst = 4'($urandom);
    item.txn = 5'($urandom);
    item.addr = item.line_addr;
    item.mask = random_mask();
    item.line = random_line();
    if (choice < 40) begin
      // Read for a response, sometimes also a victim
      item.en = 1'b1;
      item.rsp = 1'b1;
      item.src_array = 1'b1;
      item.rsp_type = ($urandom_range(2) == 0) ?
          `BBL_RSP_V : ($urandom_range(1) == 0) ? `BBL_RSP_S : `BBL_RSP_ODATA;
      if ($urandom_range(4) == 0) begin
        item.victim = 1'b1;
        item.victim_mask = 16'($urandom);
        item.victim_slot = 3'($urandom);
      end
    end else if (choice < 50) begin
      item.en = 1'b1;
      item.victim = 1'b1;
      item.victim_mask = random_mask();
      item.victim_slot = 3'($urandom);
    end else if (choice < 60) begin
      // Masked write answered from the unwritten banks and from the line
      item.en = 1'b1;
      item.we = 1'b1;
      item.wmask = 16'($urandom);
      item.rsp = 1'b1;
      item.src_array = 1'b1;
      item.line_words = item.wmask | 16'($urandom);
      item.rsp_type = `BBL_RSP_V;
      for (int word = 0; word < WORDS; word++) begin
        item.line_poison[word] = ($urandom_range(19) == 0);
      end
    end else if (choice < 80) begin
      // Masked write, maybe answered from the written line
      item.en = 1'b1;
      item.we = 1'b1;
      item.wmask = 16'($urandom);
      for (int word = 0; word < WORDS; word++) begin
        item.line_poison[word] = ($urandom_range(19) == 0);
      end
      if ($urandom_range(1) == 0) begin
        item.rsp = 1'b1;
        item.rsp_type = ($urandom_range(1) == 0) ? `BBL_RSP_WT : `BBL_RSP_ODATA;
      end
    end else begin
      // Response without data and without an array access
      item.rsp = 1'b1;
      case ($urandom_range(
          4
      ))
        0: item.rsp_type = `BBL_RSP_WT;
        1: item.rsp_type = `BBL_RSP_O;
        2: item.rsp_type = `BBL_RSP_NACK;
        3: item.rsp_type = `BBL_RSP_INV_ACK;
        default: begin
          item.rsp_type = `BBL_RSP_ERR;
          item.code = 4'($urandom_range(1, 5));
        end
      endcase
    end
    return item;
  endfunction

  // Drive one op per cycle within the reserved response space
  always @(posedge clk) begin
    op_t next;
    next = idle_op();
    if (!rst) begin
      if (queued_ops.size() != 0) begin
        if (!queued_ops[0].rsp || link_free[queued_ops[0].dst[0]] >= flit_count(
                queued_ops[0]
            )) begin
          next = queued_ops.pop_front();
        end
      end else if (random_on && $urandom_range(99) < op_rate) begin
        next = random_op();
        if (next.rsp && link_free[next.dst[0]] < 2) next = idle_op();
      end
    end
    if (next.rsp) link_free[next.dst[0]] -= flit_count(next);
    op <= next;
  end

  // Flip bits of a stored word, as a fault would
  logic              inject_valid;
  int                inject_index;
  int                inject_word;
  logic [CODE_W-1:0] inject_bits;

  generate
    for (genvar word = 0; word < WORDS; word++) begin : inject_gen
      always @(negedge clk) begin
        if (inject_valid && inject_word == word) begin
          dut.data_array.bank_gen[word].ram.flop_gen.mem[inject_index] ^= inject_bits;
        end
      end
    end
  endgenerate

  task automatic inject(int index, int word, int flips);
    int first;
    int second;
    logic [CODE_W-1:0] bits;
    first = $urandom_range(CODE_W - 1);
    do second = $urandom_range(CODE_W - 1); while (second == first);
    bits = CODE_W'(1) << first;
    if (flips == 2) bits |= CODE_W'(1) << second;
    @(posedge clk);
    #1;
    inject_index = index;
    inject_word  = word;
    inject_bits  = bits;
    inject_valid = 1'b1;
    @(negedge clk);
    #1;
    inject_valid = 1'b0;
    model_flips[index][word] ^= bits;
  endtask

  task automatic wait_idle(int limit);
    int waited = 0;
    while ((expected[0].size() != 0 || expected[1].size() != 0 || queued_ops.size() != 0) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail("responses still outstanding");
    repeat (4) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------
  // Tests

  task automatic fill_lines();
    for (int line = 0; line < HOT_LINES; line++) begin
      op_t item = idle_op();
      item.en = 1'b1;
      item.we = 1'b1;
      item.index = hot_index[line];
      item.wmask = '1;
      item.line = random_line();
      queued_ops.push_back(item);
    end
    wait_idle(1000);
  endtask

  function automatic op_t read_op(int index, logic [WORDS-1:0] mask, int dst);
    op_t item = idle_op();
    item.en = 1'b1;
    item.rsp = 1'b1;
    item.src_array = 1'b1;
    item.rsp_type = `BBL_RSP_S;
    item.index = index;
    item.mask = mask;
    item.dst = 4'(dst);
    item.line_addr = 34'h1_2345_6789 + index;
    item.addr = item.line_addr;
    return item;
  endfunction


  // ---------------------------------------------------------------------
  // Atomics: read pass, three ops of other lines, write pass

  function automatic op_t amo_read_op(int index, int code, bit wide, int word, logic [63:0] operand,
                                      logic [1:0] operand_poison, int dst);
    op_t item = read_op(index, wide ? (16'h3 << word) : (16'h1 << word), dst);
    item.rsp_type = `BBL_RSP_WTDATA;
    item.amo_read = 1'b1;
    item.amo_code = 4'(code);
    item.amo_wide = wide;
    item.amo_pair = 3'(word / 2);
    item.amo_odd = word[0];
    item.amo_operand = operand;
    item.amo_operand_poison = operand_poison;
    return item;
  endfunction

  function automatic op_t gap_op(int avoid);
    op_t item = idle_op();
    int  index;
    do index = hot_index[$urandom_range(HOT_LINES-1)]; while (index == avoid);
    case ($urandom_range(
        2
    ))
      0: begin
        item.en = 1'b1;
        item.we = 1'b1;
        item.index = index;
        item.wmask = 16'($urandom);
        item.line = random_line();
      end
      1: begin
        item.en = 1'b1;
        item.index = index;
        item.victim = 1'b1;
        item.victim_mask = 16'($urandom);
        item.victim_slot = 3'($urandom);
      end
      default: ;
    endcase
    return item;
  endfunction

  task automatic queue_atomic(op_t read_item);
    op_t write_item = idle_op();
    write_item.en = 1'b1;
    write_item.we = 1'b1;
    write_item.index = read_item.index;
    write_item.wmask = read_item.mask;
    write_item.amo_write = 1'b1;
    queued_ops.push_back(read_item);
    for (int gap = 0; gap < 3; gap++) queued_ops.push_back(gap_op(read_item.index));
    queued_ops.push_back(write_item);
  endtask

  // Store a pair, apply the atomic, read the word back
  task automatic atomic_case(int case_index, int code, bit wide, logic [63:0] old_value,
                             logic [63:0] operand);
    op_t item = idle_op();
    int index = hot_index[case_index%HOT_LINES];
    int word = wide ? 2 * ((case_index / HOT_LINES) % 8) : (case_index / HOT_LINES) % 16;
    logic [15:0] mask = wide ? (16'h3 << word) : (16'h1 << word);
    logic [63:0] operand_pair = {$urandom, $urandom};
    item.en = 1'b1;
    item.we = 1'b1;
    item.index = index;
    item.wmask = mask;
    item.line = random_line();
    item.line[word*32+:32] = old_value[31:0];
    if (wide) item.line[(word+1)*32+:32] = old_value[63:32];
    queued_ops.push_back(item);
    if (wide) operand_pair = operand;
    else if (word[0]) operand_pair[63:32] = operand[31:0];
    else operand_pair[31:0] = operand[31:0];
    queue_atomic(amo_read_op(index, code, wide, word, operand_pair, 2'b00, case_index % 16));
    queued_ops.push_back(read_op(index, mask, (case_index + 1) % 16));
    if (queued_ops.size() > 64) wait_idle(2000);
  endtask

  task automatic test_atomics();
    logic [31:0] narrow[5];
    logic [63:0] wide[7];
    int cases = 0;
    int start_ops = amo_ops;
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
    for (int code = 0; code <= `BBL_AMO_LAST; code++) begin
      for (int first = 0; first < 5; first++) begin
        for (int second = 0; second < 5; second++) begin
          atomic_case(cases, code, 1'b0, {32'h0, narrow[first]}, {32'h0, narrow[second]});
          cases++;
        end
      end
      for (int first = 0; first < 7; first++) begin
        for (int second = 0; second < 7; second++) begin
          atomic_case(cases, code, 1'b1, wide[first], wide[second]);
          cases++;
        end
      end
    end
    wait_idle(5000);
    $display("  %0d atomics on signed and unsigned boundaries, %0d read passes", cases,
             amo_ops - start_ops);
    if (amo_ops - start_ops != cases) fail("atomic read passes missing");
  endtask

  task automatic test_atomic_poison();
    op_t item;
    op_t read_item;
    int  index = hot_index[11];

    // Poisoned old value, alone and as half of a pair
    item = idle_op();
    item.en = 1'b1;
    item.we = 1'b1;
    item.index = index;
    item.wmask = 16'h00FF;
    item.line = random_line();
    item.line_poison = 16'h0012;
    queued_ops.push_back(item);
    queue_atomic(amo_read_op(index, `BBL_AMO_ADD, 1'b0, 1, 64'h1_0000_0001, 2'b00, 3));
    queue_atomic(amo_read_op(index, `BBL_AMO_SWAP, 1'b1, 4, {$urandom, $urandom}, 2'b00, 4));
    queue_atomic(amo_read_op(index, `BBL_AMO_OR, 1'b0, 7, {$urandom, $urandom}, 2'b10, 5));
    queue_atomic(amo_read_op(index, `BBL_AMO_ADD, 1'b1, 2, {$urandom, $urandom}, 2'b01, 6));
    queued_ops.push_back(read_op(index, 16'hFFFF, 7));
    wait_idle(500);

    // Revoked words come from the line while the rest is read, and the
    // revoked words are written in the same access
    item = read_op(index, 16'h0030, 8);
    item.we = 1'b1;
    item.wmask = 16'h0070;
    item.line = random_line();
    item.line_words = 16'h0070;
    item.rsp_type = `BBL_RSP_WTDATA;
    item.amo_read = 1'b1;
    item.amo_code = `BBL_AMO_MAXU;
    item.amo_wide = 1'b1;
    item.amo_pair = 3'd2;
    item.amo_operand = {$urandom, $urandom};
    queue_atomic(item);
    read_item = read_op(index, 16'h000C, 9);
    read_item.we = 1'b1;
    read_item.wmask = 16'h0004;
    read_item.line = random_line();
    read_item.line_words = 16'h0004;
    read_item.rsp_type = `BBL_RSP_WTDATA;
    read_item.amo_read = 1'b1;
    read_item.amo_code = `BBL_AMO_MIN;
    read_item.amo_wide = 1'b1;
    read_item.amo_pair = 3'd1;
    read_item.amo_operand = {$urandom, $urandom};
    queue_atomic(read_item);
    queued_ops.push_back(read_op(index, 16'hFFFF, 10));
    wait_idle(500);
  endtask

  task automatic test_latency();
    op_t item = read_op(hot_index[0], 16'hFFFF, 3);
    wait_idle(100);
    latency_probe = 1;
    queued_ops.push_back(item);
    while (op.rsp !== 1'b1) @(posedge clk);
    latency_start = cycle;
    latency_seen  = -1;
    latency_probe = 2;

    // Wait for the last flit itself, because the scoreboard takes the read
    // only at its S4 edge and may still be empty here
    for (int waited = 0; latency_probe != 0 && waited < 100; waited++) @(posedge clk);
    wait_idle(100);
    // S4 at cycle 0, flits sent in S6 and S7 and on the port in cycles 3 and 4
    $display("  second flit left %0d cycles after S4", latency_seen);
    if (latency_seen != 4) fail($sformatf("second flit after %0d cycles", latency_seen));
  endtask

  task automatic test_random(int cycles);
    random_on = 1'b1;
    for (int phase = 0; phase < cycles / 500; phase++) begin
      op_rate   = $urandom_range(30, 100);
      free_rate = $urandom_range(10, 100);
      repeat (500) @(posedge clk);
    end
    random_on = 1'b0;
    free_rate = 100;
    wait_idle(5000);
    $display("  random: %0d and %0d flits out", flits_out[0], flits_out[1]);
  endtask

  task automatic test_full_rate();
    int start[2];
    free_rate = 100;
    start = flits_out;
    for (int index = 0; index < 400; index++) begin
      queued_ops.push_back(read_op(hot_index[index%HOT_LINES], 16'hFFFF, index % 2));
    end
    repeat (400) @(posedge clk);
    $display("  full rate: %0d flits in 400 cycles",
             flits_out[0] + flits_out[1] - start[0] - start[1]);
    if (flits_out[0] + flits_out[1] - start[0] - start[1] < 780) fail("links below full rate");
    wait_idle(2000);
  endtask

  task automatic test_errors();
    int  ce_before = ce_seen;
    int  ue_before = ue_seen;
    int  index = hot_index[5];
    int  scrubs_before = scrub_reqs;
    op_t item;

    // One flip corrected, two flips poisoned, only in served words. Word 3 is
    // counted by both reads and the victim, word 9 once.
    inject(index, 3, 1);
    inject(index, 9, 2);
    queued_ops.push_back(read_op(index, 16'hFFFF, 6));
    wait_idle(100);
    queued_ops.push_back(read_op(index, 16'h00FF, 7));
    wait_idle(100);

    // Each read that corrects word 3 asks for its scrub
    $display("  scrubs asked for by two reads: %0d, last word %0d", scrub_reqs - scrubs_before,
             last_scrub_word);
    if (scrub_reqs - scrubs_before != 2 || last_scrub_word != 4'd3 ||
        last_scrub_addr != 34'h1_2345_6789 + index) begin
      fail("reads that corrected word 3 did not each ask for one scrub of it");
    end
    scrubs_before = scrub_reqs;

    // A victim read counts its valid words only, and its words are not scrubbed
    item = read_op(index, 16'h0001, 8);
    item.rsp = 1'b0;
    item.victim = 1'b1;
    item.victim_mask = 16'hFDFF;
    item.victim_slot = 3'd5;
    queued_ops.push_back(item);
    wait_idle(100);
    if (scrub_reqs != scrubs_before) fail("a victim read asked for a scrub");
    item = idle_op();
    item.en = 1'b1;
    item.we = 1'b1;
    item.index = index;
    item.wmask = 16'h0208;
    item.line = random_line();
    queued_ops.push_back(item);
    queued_ops.push_back(read_op(index, 16'hFFFF, 9));
    wait_idle(100);

    // Stored poison reads back poisoned but is not a new error
    item.line_poison = 16'h0010;
    item.wmask = 16'h0010;
    queued_ops.push_back(item);
    queued_ops.push_back(read_op(index, 16'h0030, 10));
    wait_idle(100);

    $display("  directed errors: %0d corrected, %0d uncorrectable words counted",
             ce_seen - ce_before, ue_seen - ue_before);
    if (ce_seen - ce_before != 3 || ue_seen - ue_before != 1) begin
      fail("directed error counts differ");
    end

    // Random faults under traffic
    random_on = 1'b1;
    op_rate   = 70;
    free_rate = 60;
    for (int trial = 0; trial < 200; trial++) begin
      int line = hot_index[$urandom_range(HOT_LINES-1)];
      int word = $urandom_range(WORDS - 1);
      repeat ($urandom_range(2, 30)) @(posedge clk);
      if (!model_poison[line][word] && model_flips[line][word] == 0) begin
        inject(line, word, $urandom_range(1, 2));
      end
    end
    random_on = 1'b0;
    free_rate = 100;
    wait_idle(5000);
    $display("  all errors: %0d corrected, %0d uncorrectable counted", ce_seen, ue_seen);
    if (ce_seen != ce_expected || ue_seen != ue_expected) begin
      fail($sformatf("counted %0d/%0d, expected %0d/%0d", ce_seen, ue_seen, ce_expected, ue_expected
           ));
    end
  endtask


  // Scrub: re-read one word, then write it back four cycles later only if it
  // still had a single error. A clean or uncorrectable word is left alone,
  // which an injection armed for that word shows.
  task automatic queue_scrub(int index, int word);
    op_t read_item = idle_op();
    op_t write_item = idle_op();
    read_item.en = 1'b1;
    read_item.index = index;
    read_item.wmask = 16'h1 << word;
    read_item.scrub_read = 1'b1;
    write_item.en = 1'b1;
    write_item.we = 1'b1;
    write_item.index = index;
    write_item.wmask = 16'h1 << word;
    write_item.scrub_write = 1'b1;
    queued_ops.push_back(read_item);
    for (int gap = 0; gap < 3; gap++) queued_ops.push_back(idle_op());
    queued_ops.push_back(write_item);
  endtask

  task automatic test_scrub();
    int ce_before;
    int ue_before;
    int applied_before;
    for (int trial = 0; trial < 3 * HOT_LINES; trial++) begin
      int index = hot_index[trial%HOT_LINES];
      int word = $urandom_range(WORDS - 1);
      int flips = trial % 3;
      op_t item = idle_op();

      // Rewrite the word clean, then flip none, one or two of its bits
      item.en = 1'b1;
      item.we = 1'b1;
      item.index = index;
      item.wmask = 16'h1 << word;
      item.line = random_line();
      queued_ops.push_back(item);
      wait_idle(100);
      if (flips != 0) inject(index, word, flips);

      // Arm the port for that word, so that a scrub write shows
      @(negedge clk);
      port_double = 1'b0;
      port_bit = 7'($urandom_range(CODE_W - 1));
      port_word = 4'(word);
      port_armed = 1'b1;
      applied_before = port_applied_seen;
      queue_scrub(index, word);
      wait_idle(100);
      if ((port_applied_seen != applied_before) != (flips == 1)) begin
        fail($sformatf("scrub of a word with %0d flips wrote %0d times", flips,
                       port_applied_seen - applied_before));
      end

      // Disarm, rewrite the word clean again and read it
      @(negedge clk);
      port_armed = 1'b0;
      if (flips == 2) begin
        ce_before = ce_seen;
        ue_before = ue_seen;
        queued_ops.push_back(read_op(index, 16'h1 << word, trial % 16));
        wait_idle(100);
        if (ue_seen != ue_before + 1 || ce_seen != ce_before) begin
          fail("an uncorrectable word changed under its scrub");
        end
      end
      queued_ops.push_back(item);
      queued_ops.push_back(read_op(index, 16'h1 << word, trial % 16));
      wait_idle(100);
    end
    $display("  %0d scrubs of clean, corrected and uncorrectable words", 3 * HOT_LINES);
  endtask

  // Every single and double flip of the code word, through the injection port
  task automatic test_port_injection();
    int trials;
    int ce_before = ce_seen;
    int ue_before = ue_seen;
    trials = 2 * CODE_W - 1;
    for (int trial = 0; trial < trials; trial++) begin
      int  index;
      int  word;
      op_t item;
      index = hot_index[trial%HOT_LINES];
      word  = $urandom_range(WORDS - 1);
      @(negedge clk);
      port_double = (trial >= CODE_W);
      port_bit    = 7'((trial >= CODE_W) ? trial - CODE_W : trial);
      port_word   = 4'(word);
      port_armed  = 1'b1;

      // A write of the other words leaves it armed, the next one takes it
      item = idle_op();
      item.en = 1'b1;
      item.we = 1'b1;
      item.index = index;
      item.wmask = ~(16'h1 << word);
      item.line = random_line();
      queued_ops.push_back(item);
      item.wmask = 16'h1 << word;
      item.line  = random_line();
      queued_ops.push_back(item);
      queued_ops.push_back(read_op(index, 16'hFFFF, trial % 16));
      wait_idle(200);
      if (port_armed) fail($sformatf("trial %0d left the injection armed", trial));

      // Rewrite the word clean
      item.wmask = 16'h1 << word;
      queued_ops.push_back(item);
      wait_idle(100);
    end
    $display("  injection: %0d applied, %0d corrected and %0d uncorrectable words counted",
             port_applied_seen, ce_seen - ce_before, ue_seen - ue_before);
    if (port_applied_seen != trials || port_applied_expected != trials) begin
      fail($sformatf(
           "%0d injections applied, model %0d, expected %0d",
           port_applied_seen,
           port_applied_expected,
           trials
           ));
    end
    if (ce_seen - ce_before != CODE_W || ue_seen - ue_before != CODE_W - 1) begin
      fail("injected flips not counted as one corrected word per single flip");
    end
  endtask

  // Three writes of the chosen word in consecutive cycles, each to its own
  // line. The first write takes the flip, and the port stays armed through
  // the second, so only the flop behind the applied flag keeps it clean.
  task automatic test_inject_back_to_back();
    for (int trial = 0; trial < 16; trial++) begin
      int lines[3];
      int word = $urandom_range(WORDS - 1);
      int applied_before;
      bit double_flip = trial[0];
      op_t item = idle_op();
      lines[0] = hot_index[$urandom_range(HOT_LINES - 1)];
      do lines[1] = hot_index[$urandom_range(HOT_LINES - 1)]; while (lines[1] == lines[0]);
      do
        lines[2] = hot_index[$urandom_range(HOT_LINES - 1)];
      while (lines[2] == lines[0] || lines[2] == lines[1]);

      // Arm for the word, then write it in three lines back to back
      @(negedge clk);
      port_double = double_flip;
      port_bit = 7'($urandom_range(CODE_W - 2));
      port_word = 4'(word);
      port_armed = 1'b1;
      applied_before = port_applied_seen;
      item.en = 1'b1;
      item.we = 1'b1;
      for (int line = 0; line < 3; line++) begin
        item.index = lines[line];
        item.wmask = (16'h1 << word) | 16'($urandom);
        item.line  = random_line();
        queued_ops.push_back(item);
      end
      wait_idle(100);
      if (port_applied_seen != applied_before + 1 || port_armed) begin
        fail($sformatf("trial %0d: %0d flips applied to three back-to-back writes, armed %b",
                       trial, port_applied_seen - applied_before, port_armed));
      end

      // Only the first line reads back with an error in the word
      for (int line = 0; line < 3; line++) begin
        int ce_before = ce_seen;
        int ue_before = ue_seen;
        int ce_want = (line == 0 && !double_flip) ? 1 : 0;
        int ue_want = (line == 0 && double_flip) ? 1 : 0;
        queued_ops.push_back(read_op(lines[line], 16'h1 << word, trial % 16));
        wait_idle(100);
        if (ce_seen - ce_before != ce_want || ue_seen - ue_before != ue_want) begin
          fail($sformatf("trial %0d: write %0d of word %0d reads %0d corrected, %0d uncorrectable",
                         trial, line, word, ce_seen - ce_before, ue_seen - ue_before));
        end
      end

      // Rewrite the word clean in every line
      item.wmask = 16'h1 << word;
      for (int line = 0; line < 3; line++) begin
        item.index = lines[line];
        queued_ops.push_back(item);
      end
      wait_idle(100);
    end
    $display("  16 injections, each met by three back-to-back writes of its word");
  endtask

  task automatic test_receiver_reset();
    random_on = 1'b1;
    op_rate   = 80;
    for (int round = 0; round < 20; round++) begin
      int which = $urandom_range(2);
      free_rate = $urandom_range(20, 100);
      repeat ($urandom_range(30, 200)) @(posedge clk);
      @(negedge clk);
      if (which != 1) rx_rst[0] = 1'b1;
      if (which != 0) rx_rst[1] = 1'b1;
      repeat ($urandom_range(1, 5)) @(negedge clk);
      rx_rst = 2'b00;
    end
    random_on = 1'b0;
    free_rate = 100;
    wait_idle(5000);
  endtask

  task automatic test_datapath_reset();
    int start;
    random_on = 1'b1;
    op_rate   = 80;
    free_rate = 40;
    for (int round = 0; round < 10; round++) begin
      repeat ($urandom_range(30, 200)) @(posedge clk);
      @(negedge clk);
      rst = 1'b1;
      random_on = 1'b0;
      repeat ($urandom_range(1, 4)) @(negedge clk);
      // Hand a read to the first cycle after reset
      op = read_op(hot_index[round], 16'hFF00, round);
      link_free[round%2] -= 1;
      start = flits_out[0] + flits_out[1];
      rst   = 1'b0;
      @(posedge clk);
      #1;
      wait_idle(200);
      if (flits_out[0] + flits_out[1] != start + 1) begin
        fail($sformatf("read right after reset gave %0d flits", flits_out[0] + flits_out[1] - start
             ));
      end
      random_on = 1'b1;
    end
    random_on = 1'b0;
    free_rate = 100;
    wait_idle(5000);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_datapath: seed %0d", seed);
    op = idle_op();
    random_on = 1'b0;
    op_rate = 0;
    free_rate = 100;
    inject_valid = 1'b0;
    latency_probe = 0;
    ce_expected = 0;
    ue_expected = 0;
    ce_seen = 0;
    ue_seen = 0;
    amo_ops = 0;
    flits_out = '{0, 0};
    buffered = '{0, 0};
    for (int line = 0; line < LINES; line++) begin
      for (int word = 0; word < WORDS; word++) begin
        model_data[line][word]   = '0;
        model_poison[line][word] = 1'b0;
        model_flips[line][word]  = '0;
      end
    end
    for (int line = 0; line < HOT_LINES; line++) hot_index[line] = $urandom_range(LINES - 1);
    repeat (4) @(negedge clk);
    rst = 1'b0;
    rx_rst = 2'b00;
    repeat (5) @(posedge clk);

    $display("fill");
    fill_lines();
    report("lines written and read back through the links");
    $display("latency");
    test_latency();
    report("unloaded response sent in S6 and S7, on the port a cycle later");
    $display("random traffic with back-pressure");
    test_random(10000);
    report("random reads, writes, victims and responses");
    $display("full rate");
    test_full_rate();
    report("two links at one flit per cycle each");
    if (AMO_EN != 0) begin
      $display("atomics");
      test_atomics();
      test_atomic_poison();
      report("atomic ALU on every operation, size and boundary, with poison");
    end else begin
      $display("atomics: no ALU in a build without atomics, skipped");
    end
    $display("data errors");
    test_errors();
    report("single and double errors corrected, poisoned and logged");
    $display("error injection port");
    test_port_injection();
    report("injected single and double flips of every code word bit");
    $display("injection met by back-to-back writes");
    test_inject_back_to_back();
    report("an injection flips the first of three back-to-back writes of its word");
    $display("scrub");
    test_scrub();
    report("scrub writes back only a word that still has a single error");
    $display("receiver reset");
    test_receiver_reset();
    report("receiver reset in traffic");
    $display("data path reset");
    test_datapath_reset();
    report("data path reset in traffic and a read right after");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_datapath failed");
    end
    $finish;
  end

endmodule
