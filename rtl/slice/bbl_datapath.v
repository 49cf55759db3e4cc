// Slice data path

`include "bbl_defs.vh"

module bbl_datapath #(
    parameter SETS           = 512,
    parameter WAYS           = 16,
    parameter RSP_FIFO_DEPTH = 17,
    parameter RSP_CREDITS    = `BBL_RSP_CREDITS,
    parameter INDEX_W        = $clog2(SETS * WAYS),
    parameter AMO_EN         = 1
) (
    input wire clk,
    input wire rst,
    input wire port_rst,

    // Error injection into the data array
    input  wire                       inject_armed,
    input  wire                       inject_double,
    input  wire [ `BBL_INJ_BIT_W-1:0] inject_bit,
    input  wire [`BBL_WORD_IDX_W-1:0] inject_word,
    output wire                       inject_applied,

    input wire [`BBL_SLICE_W-1:0] slice_id,

    // S4 data-array access
    input wire                        s4_data_en,
    input wire                        s4_data_we,
    input wire [         INDEX_W-1:0] s4_data_addr,
    input wire [      `BBL_WORDS-1:0] s4_data_wmask,
    input wire [`BBL_LINE_ADDR_W-1:0] s4_data_line_addr,
    input wire [     `BBL_LINE_W-1:0] s4_line_data,
    input wire [      `BBL_WORDS-1:0] s4_line_poison,

    // S4 response
    input wire                        s4_rsp_valid,
    input wire [      `BBL_MSG_W-1:0] s4_rsp_type,
    input wire [    `BBL_AGENT_W-1:0] s4_rsp_dst,
    input wire [      `BBL_TXN_W-1:0] s4_rsp_txn,
    input wire [`BBL_LINE_ADDR_W-1:0] s4_rsp_addr,
    input wire [     `BBL_MASK_W-1:0] s4_rsp_mask,
    input wire [      `BBL_AMO_W-1:0] s4_rsp_code,
    input wire                        s4_rsp_src_array,
    input wire [      `BBL_WORDS-1:0] s4_rsp_line_words,

    // S4 atomic: old value to the ALU, or the ALU result into the array
    input wire                     s4_amo_read,
    input wire [   `BBL_AMO_W-1:0] s4_amo_code,
    input wire                     s4_amo_wide,
    input wire                     s4_amo_odd,
    input wire [              2:0] s4_amo_pair,
    input wire [2*`BBL_WORD_W-1:0] s4_amo_operand,
    input wire [              1:0] s4_amo_operand_poison,
    input wire                     s4_amo_write,

    // S4 scrub: re-read one word, then write it back if it is still corrected
    input wire s4_scrub_read,
    input wire s4_scrub_write,

    // S4 victim read
    input wire                  s4_victim_valid,
    input wire [`BBL_WORDS-1:0] s4_victim_mask,
    input wire [           2:0] s4_victim_wb_slot,

    // Victim to the memory unit in S6
    output wire                   victim_valid,
    output wire [`BBL_LINE_W-1:0] victim_data,
    output wire [ `BBL_WORDS-1:0] victim_poison,
    output wire [ `BBL_WORDS-1:0] victim_mask,
    output wire [            2:0] victim_slot,

    // Response injection links
    output wire [                   1:0] m_rsp_valid,
    output wire [2*`BBL_HALF_FLIT_W-1:0] m_rsp_flit,
    output wire [                   1:0] m_rsp_tx_ready,
    input  wire [                   1:0] m_rsp_credit,
    input  wire [                   1:0] m_rsp_rx_ready,
    output wire [                   1:0] rsp_flit_sent,

    // Error counts and log
    output wire                           ecc_ce_pulse,
    output wire                           ecc_ue_pulse,
    output wire [                    4:0] ecc_ce_count,
    output wire [                    4:0] ecc_ue_count,
    output wire [            INDEX_W-1:0] ecc_err_index,
    output wire [   `BBL_LINE_ADDR_W-1:0] ecc_err_addr,
    output wire [    `BBL_WORD_IDX_W-1:0] ecc_err_word,
    output wire [`BBL_ECC_WORD_CHECK-1:0] ecc_err_syndrome,
    output wire                           ecc_err_double,

    // Scrub of the lowest word corrected for a response
    output wire                        scrub_req_valid,
    output wire [`BBL_LINE_ADDR_W-1:0] scrub_req_addr,
    output wire [ `BBL_WORD_IDX_W-1:0] scrub_req_word
);

  localparam CHECK_W = `BBL_ECC_WORD_CHECK;
  localparam HALF = `BBL_HALF_WORDS;

  function [`BBL_WORD_IDX_W-1:0] lowest_index;
    input [`BBL_WORDS-1:0] vector;
    integer index;
    begin
      lowest_index = {`BBL_WORD_IDX_W{1'b0}};
      for (index = `BBL_WORDS - 1; index >= 0; index = index - 1) begin
        if (vector[index]) begin
          lowest_index = index[`BBL_WORD_IDX_W-1:0];
        end
      end
    end
  endfunction

  function [4:0] count_ones;
    input [`BBL_WORDS-1:0] vector;
    integer index;
    begin
      count_ones = 5'd0;
      for (index = 0; index < `BBL_WORDS; index = index + 1) begin
        count_ones = count_ones + {4'd0, vector[index]};
      end
    end
  endfunction

  // Scrub word held from the read pass's S5
  reg                           s5_scrub_valid_reg;
  wire [   `BBL_WORD_IDX_W-1:0] scrub_index;
  reg                           scrub_fix_reg;
  reg  [       `BBL_WORD_W-1:0] scrub_word_reg;
  wire                          array_en;

  // S4 array access. The write pass of an atomic stores the ALU result pair,
  // which leaves the ALU in the same cycle.
  wire [       `BBL_LINE_W-1:0] array_data;
  wire [        `BBL_WORDS-1:0] array_single;
  wire [        `BBL_WORDS-1:0] array_double;
  wire [        `BBL_WORDS-1:0] array_poison;
  wire [`BBL_WORDS*CHECK_W-1:0] array_syndrome;
  wire [       `BBL_LINE_W-1:0] write_data;
  wire [        `BBL_WORDS-1:0] write_poison;
  /* verilator lint_off UNUSEDSIGNAL */
  // The write pass meets the result by timing, and the checker reads the flag
  wire                          amo_result_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Spread the word pair of a write pass across the line
  wire                          pair_write;
  wire [     2*`BBL_WORD_W-1:0] pair_data;
  wire [                   1:0] pair_poison;

  assign write_data = pair_write ? {(`BBL_WORDS / 2) {pair_data}} : s4_line_data;
  assign write_poison = pair_write ? {(`BBL_WORDS / 2) {pair_poison}} : s4_line_poison;

  // Skip the scrub's write when its re-read found the word clean
  assign array_en = s4_data_en && !(s4_scrub_write && !scrub_fix_reg);

  // Injection gate and applied flag
  wire array_inject_armed;
  wire array_inject_applied;
  reg  inject_applied_reg;
  reg  inject_hold_reg;

  // Hold off a second flip until the slice's enable falls. The slice sees the
  // applied flag only from this flop, so its enable stays up for a cycle
  // after the flipped write.
  assign array_inject_armed = inject_armed && !inject_hold_reg;

  always @(posedge clk) begin
    if (rst) begin
      inject_applied_reg <= 1'b0;
      inject_hold_reg    <= 1'b0;
    end else begin
      inject_applied_reg <= array_inject_applied;
      inject_hold_reg    <= inject_armed && (inject_hold_reg || array_inject_applied);
    end
  end

  assign inject_applied = inject_applied_reg;

  bbl_data_array #(
      .DEPTH (SETS * WAYS),
      .ADDR_W(INDEX_W)
  ) data_array (
      .clk           (clk),
      .inject_armed  (array_inject_armed),
      .inject_double (inject_double),
      .inject_bit    (inject_bit),
      .inject_word   (inject_word),
      .inject_applied(array_inject_applied),

      .en       (array_en),
      .we       (s4_data_we),
      .addr     (s4_data_addr),
      .wmask    (s4_data_wmask),
      .wdata    (write_data),
      .wpoison  (write_poison),
      .rdata    (array_data),
      .rsingle  (array_single),
      .rdouble  (array_double),
      .rpoison  (array_poison),
      .rsyndrome(array_syndrome)
  );

  // Banks read in S4, and response words taken from the line data
  wire [`BBL_WORDS-1:0] s4_read_words;
  wire [`BBL_WORDS-1:0] s4_line_words;

  assign s4_read_words = {`BBL_WORDS{array_en}} & ~({`BBL_WORDS{s4_data_we}} & s4_data_wmask);
  assign s4_line_words = s4_rsp_src_array ? s4_rsp_line_words : {`BBL_WORDS{1'b1}};

  // S5 registers
  reg [      `BBL_WORDS-1:0] s5_read_words_reg;
  reg                        s5_rsp_valid_reg;
  reg                        s5_victim_valid_reg;
  reg [      `BBL_MSG_W-1:0] s5_rsp_type_reg;
  reg [    `BBL_AGENT_W-1:0] s5_rsp_dst_reg;
  reg [      `BBL_TXN_W-1:0] s5_rsp_txn_reg;
  reg [`BBL_LINE_ADDR_W-1:0] s5_rsp_addr_reg;
  reg [     `BBL_MASK_W-1:0] s5_rsp_mask_reg;
  reg [      `BBL_AMO_W-1:0] s5_rsp_code_reg;
  reg [      `BBL_WORDS-1:0] s5_rsp_from_line_reg;
  reg [     `BBL_LINE_W-1:0] s5_line_data_reg;
  reg [      `BBL_WORDS-1:0] s5_line_poison_reg;
  reg [      `BBL_WORDS-1:0] s5_victim_mask_reg;
  reg [                 2:0] s5_victim_slot_reg;
  reg [         INDEX_W-1:0] s5_index_reg;
  reg [`BBL_LINE_ADDR_W-1:0] s5_line_addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      s5_read_words_reg   <= {`BBL_WORDS{1'b0}};
      s5_rsp_valid_reg    <= 1'b0;
      s5_victim_valid_reg <= 1'b0;
    end else begin
      s5_read_words_reg   <= s4_read_words;
      s5_rsp_valid_reg    <= s4_rsp_valid;
      s5_victim_valid_reg <= s4_victim_valid;
    end
  end

  // Take the response and victim fields in every cycle. They are read only in
  // S5 under their own valid bits, and an atomic's read pass always answers,
  // so no enable is needed and none is paid for in muxes. Words are taken
  // from the line only for a response, so a scrub reads the array.
  always @(posedge clk) begin
    s5_rsp_type_reg      <= s4_rsp_type;
    s5_rsp_dst_reg       <= s4_rsp_dst;
    s5_rsp_txn_reg       <= s4_rsp_txn;
    s5_rsp_addr_reg      <= s4_rsp_addr;
    s5_rsp_mask_reg      <= s4_rsp_mask;
    s5_rsp_code_reg      <= s4_rsp_code;
    s5_rsp_from_line_reg <= s4_rsp_valid ? s4_line_words : {`BBL_WORDS{1'b0}};
    s5_line_data_reg     <= s4_line_data;
    s5_line_poison_reg   <= s4_line_poison;
    s5_victim_mask_reg   <= s4_victim_mask;
    s5_victim_slot_reg   <= s4_victim_wb_slot;
  end

  always @(posedge clk) begin
    if (s4_read_words != {`BBL_WORDS{1'b0}}) begin
      s5_index_reg     <= s4_data_addr;
      s5_line_addr_reg <= s4_data_line_addr;
    end
  end

  // S6 victim. The corrected words are registered at the port, so the
  // memory unit takes the victim a cycle after S5.
  reg                   s6_victim_valid_reg;
  reg [`BBL_LINE_W-1:0] s6_victim_data_reg;
  reg [ `BBL_WORDS-1:0] s6_victim_poison_reg;
  reg [ `BBL_WORDS-1:0] s6_victim_mask_reg;
  reg [            2:0] s6_victim_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      s6_victim_valid_reg <= 1'b0;
    end else begin
      s6_victim_valid_reg <= s5_victim_valid_reg;
    end
  end

  always @(posedge clk) begin
    s6_victim_data_reg   <= array_data;
    s6_victim_poison_reg <= array_double & s5_victim_mask_reg;
    s6_victim_mask_reg   <= s5_victim_mask_reg;
    s6_victim_slot_reg   <= s5_victim_slot_reg;
  end

  assign victim_valid  = s6_victim_valid_reg;
  assign victim_data   = s6_victim_data_reg;
  assign victim_poison = s6_victim_poison_reg;
  assign victim_mask   = s6_victim_mask_reg;
  assign victim_slot   = s6_victim_slot_reg;

  // S5 response words
  wire [`BBL_LINE_W-1:0] word_data;
  wire [ `BBL_WORDS-1:0] word_poison;
  reg                    has_data;
  wire                   low_half;
  wire                   high_half;

  genvar word;
  generate
    for (word = 0; word < `BBL_WORDS; word = word + 1) begin : source_gen
      assign word_data[word*`BBL_WORD_W+:`BBL_WORD_W] = s5_rsp_from_line_reg[word] ?
          s5_line_data_reg[word*`BBL_WORD_W+:`BBL_WORD_W] :
          array_data[word*`BBL_WORD_W+:`BBL_WORD_W];
      assign word_poison[word] = s5_rsp_from_line_reg[word] ? s5_line_poison_reg[word] :
          array_double[word];
    end
  endgenerate
  assign low_half  = |s5_rsp_mask_reg[HALF-1:0];
  assign high_half = |s5_rsp_mask_reg[`BBL_WORDS-1:HALF];

  always @* begin
    case (s5_rsp_type_reg)
      `BBL_RSP_V, `BBL_RSP_S, `BBL_RSP_ODATA, `BBL_RSP_WTDATA, `BBL_RSP_RVK_O: has_data = 1'b1;
      default: has_data = 1'b0;
    endcase
  end

  // Pick the word pair that an atomic or a scrub reads in S5
  wire [              2:0] read_pair_index;
  wire [2*`BBL_WORD_W-1:0] read_pair;

  assign read_pair = word_data[read_pair_index*2*`BBL_WORD_W+:2*`BBL_WORD_W];

  // Payload of each half, masked words only
  wire [`BBL_LINE_W-1:0] masked_data;
  wire [ `BBL_WORDS-1:0] masked_poison;

  generate
    for (word = 0; word < `BBL_WORDS; word = word + 1) begin : mask_gen
      assign masked_data[word*`BBL_WORD_W+:`BBL_WORD_W] =
          (has_data && s5_rsp_mask_reg[word]) ? word_data[word*`BBL_WORD_W+:`BBL_WORD_W] :
          {`BBL_WORD_W{1'b0}};
      assign masked_poison[word] = has_data && s5_rsp_mask_reg[word] && word_poison[word];
    end
  endgenerate

  // Half 0 leads when the mask touches it
  wire first_high;
  wire flit_valid;
  wire flit_two;

  assign first_high = has_data && !low_half;
  assign flit_valid = s5_rsp_valid_reg && (!has_data || low_half || high_half);
  assign flit_two   = has_data && low_half && high_half;

  // Response links, which build the headers
  bbl_rsp_links #(
      .RSP_FIFO_DEPTH(RSP_FIFO_DEPTH),
      .RSP_CREDITS   (RSP_CREDITS)
  ) rsp_links (
      .clk           (clk),
      .rst           (rst),
      .port_rst      (port_rst),
      .slice_id      (slice_id),
      .s_valid       (flit_valid),
      .s_link        (s5_rsp_dst_reg[0]),
      .s_two         (flit_two),
      .s_first_high  (first_high),
      .s_type        (s5_rsp_type_reg),
      .s_dst         (s5_rsp_dst_reg),
      .s_txn         (s5_rsp_txn_reg),
      .s_addr        (s5_rsp_addr_reg),
      .s_mask        (s5_rsp_mask_reg),
      .s_code        (s5_rsp_code_reg),
      .s_data        (masked_data),
      .s_poison      (masked_poison),
      .m_rsp_valid   (m_rsp_valid),
      .m_rsp_flit    (m_rsp_flit),
      .m_rsp_tx_ready(m_rsp_tx_ready),
      .m_rsp_credit  (m_rsp_credit),
      .m_rsp_rx_ready(m_rsp_rx_ready),
      .rsp_flit_sent (rsp_flit_sent)
  );

  // Atomic ALU and its operand registers
  generate
    if (AMO_EN != 0) begin : amo_gen
      wire [2*`BBL_WORD_W-1:0] amo_result;
      wire [              1:0] amo_result_poison;

      // Pick the ALU result pair or the scrub word for a write pass
      assign pair_write  = s4_amo_write || s4_scrub_write;
      assign pair_data   = s4_amo_write ? amo_result : {2{scrub_word_reg}};
      assign pair_poison = s4_amo_write ? amo_result_poison : 2'b00;

      // Hold the atomic's fields for S5
      reg                     s5_amo_valid_reg;
      reg [   `BBL_AMO_W-1:0] s5_amo_code_reg;
      reg                     s5_amo_wide_reg;
      reg                     s5_amo_odd_reg;
      reg [              2:0] s5_amo_pair_reg;
      reg [2*`BBL_WORD_W-1:0] s5_amo_operand_reg;
      reg [              1:0] s5_amo_operand_poison_reg;

      always @(posedge clk) begin
        if (rst) begin
          s5_amo_valid_reg <= 1'b0;
        end else begin
          s5_amo_valid_reg <= s4_amo_read;
        end
      end

      // Delay the fields without an enable, because each copy is read only
      // in the cycle after it is taken
      always @(posedge clk) begin
        s5_amo_code_reg           <= s4_amo_code;
        s5_amo_wide_reg           <= s4_amo_wide;
        s5_amo_odd_reg            <= s4_amo_odd;
        s5_amo_pair_reg           <= s4_amo_pair;
        s5_amo_operand_reg        <= s4_amo_operand;
        s5_amo_operand_poison_reg <= s4_amo_operand_poison;
      end

      // Take the old pair from the response words and register it for the ALU.
      // A scrub in S5 borrows the pair mux, and then no atomic is there.
      assign read_pair_index = s5_scrub_valid_reg ? scrub_index[`BBL_WORD_IDX_W-1:1] :
          s5_amo_pair_reg;

      reg                     alu_valid_reg;
      reg [   `BBL_AMO_W-1:0] alu_code_reg;
      reg                     alu_wide_reg;
      reg                     alu_odd_reg;
      reg [2*`BBL_WORD_W-1:0] alu_old_reg;
      reg [              1:0] alu_old_poison_reg;
      reg [2*`BBL_WORD_W-1:0] alu_operand_reg;
      reg [              1:0] alu_operand_poison_reg;

      always @(posedge clk) begin
        if (rst) begin
          alu_valid_reg <= 1'b0;
        end else begin
          alu_valid_reg <= s5_amo_valid_reg;
        end
      end

      always @(posedge clk) begin
        alu_code_reg           <= s5_amo_code_reg;
        alu_wide_reg           <= s5_amo_wide_reg;
        alu_odd_reg            <= s5_amo_odd_reg;
        alu_old_reg            <= read_pair;
        alu_old_poison_reg     <= word_poison[s5_amo_pair_reg*2+:2];
        alu_operand_reg        <= s5_amo_operand_reg;
        alu_operand_poison_reg <= s5_amo_operand_poison_reg;
      end

      bbl_amo_alu amo_alu (
          .clk              (clk),
          .rst              (rst),
          .in_valid         (alu_valid_reg),
          .in_code          (alu_code_reg),
          .in_wide          (alu_wide_reg),
          .in_odd           (alu_odd_reg),
          .in_old           (alu_old_reg),
          .in_old_poison    (alu_old_poison_reg),
          .in_operand       (alu_operand_reg),
          .in_operand_poison(alu_operand_poison_reg),
          .out_valid        (amo_result_valid),
          .out_value        (amo_result),
          .out_poison       (amo_result_poison)
      );
    end else begin : amo_none_gen
      /* verilator lint_off UNUSEDSIGNAL */
      // The atomic inputs stay idle in this build
      wire amo_unused;
      /* verilator lint_on UNUSEDSIGNAL */

      assign amo_unused = ^{
        s4_amo_read,
        s4_amo_write,
        s4_amo_code,
        s4_amo_wide,
        s4_amo_odd,
        s4_amo_pair,
        s4_amo_operand,
        s4_amo_operand_poison
      };
      assign amo_result_valid = 1'b0;
      assign pair_write = s4_scrub_write;
      assign pair_data = {2{scrub_word_reg}};
      assign pair_poison = 2'b00;
      assign read_pair_index = scrub_index[`BBL_WORD_IDX_W-1:1];
    end
  endgenerate

  // Count errors only in words served from the array. Stale copies of words
  // owned elsewhere are never used, and stored poison is not a new error.
  wire [`BBL_WORDS-1:0] used_words;
  wire [`BBL_WORDS-1:0] ce_words;
  wire [`BBL_WORDS-1:0] ue_words;
  wire [`BBL_WORD_IDX_W-1:0] error_word;

  assign used_words = ({`BBL_WORDS{s5_rsp_valid_reg}} & s5_rsp_mask_reg & ~s5_rsp_from_line_reg) |
      ({`BBL_WORDS{s5_victim_valid_reg}} & s5_victim_mask_reg);
  assign ce_words = s5_read_words_reg & used_words & array_single;
  assign ue_words = s5_read_words_reg & used_words & array_double & ~array_poison;
  assign error_word = (|ue_words) ? lowest_index(ue_words) : lowest_index(ce_words);

  reg                        ce_pulse_reg;
  reg                        ue_pulse_reg;
  reg [                 4:0] ce_count_reg;
  reg [                 4:0] ue_count_reg;
  reg [         INDEX_W-1:0] err_index_reg;
  reg [`BBL_LINE_ADDR_W-1:0] err_addr_reg;
  reg [ `BBL_WORD_IDX_W-1:0] err_word_reg;
  reg [         CHECK_W-1:0] err_syndrome_reg;
  reg                        err_double_reg;

  always @(posedge clk) begin
    if (rst) begin
      ce_pulse_reg <= 1'b0;
      ue_pulse_reg <= 1'b0;
      ce_count_reg <= 5'd0;
      ue_count_reg <= 5'd0;
      err_index_reg <= {INDEX_W{1'b0}};
      err_addr_reg <= {`BBL_LINE_ADDR_W{1'b0}};
      err_word_reg <= {`BBL_WORD_IDX_W{1'b0}};
      err_syndrome_reg <= {CHECK_W{1'b0}};
      err_double_reg <= 1'b0;
    end else begin
      ce_pulse_reg <= |ce_words;
      ue_pulse_reg <= |ue_words;
      ce_count_reg <= count_ones(ce_words);
      ue_count_reg <= count_ones(ue_words);
      if (|(ce_words | ue_words)) begin
        err_index_reg <= s5_index_reg;
        err_addr_reg <= s5_line_addr_reg;
        err_word_reg <= error_word;
        err_syndrome_reg <= array_syndrome[error_word*CHECK_W+:CHECK_W];
        err_double_reg <= |ue_words;
      end
    end
  end

  assign ecc_ce_pulse     = ce_pulse_reg;
  assign ecc_ue_pulse     = ue_pulse_reg;
  assign ecc_ce_count     = ce_count_reg;
  assign ecc_ue_count     = ue_count_reg;
  assign ecc_err_index    = err_index_reg;
  assign ecc_err_addr     = err_addr_reg;
  assign ecc_err_word     = err_word_reg;
  assign ecc_err_syndrome = err_syndrome_reg;
  assign ecc_err_double   = err_double_reg;

  // Hold the re-read word of a scrub for its write pass
  reg [`BBL_WORDS-1:0] s5_scrub_mask_reg;

  always @(posedge clk) begin
    if (rst) begin
      s5_scrub_valid_reg <= 1'b0;
      scrub_fix_reg <= 1'b0;
    end else begin
      s5_scrub_valid_reg <= s4_scrub_read;
      if (s5_scrub_valid_reg) begin
        scrub_fix_reg <= |(s5_scrub_mask_reg & array_single);
      end
    end
  end

  assign scrub_index = lowest_index(s5_scrub_mask_reg);

  always @(posedge clk) begin
    if (s4_scrub_read) begin
      s5_scrub_mask_reg <= s4_data_wmask;
    end
    if (s5_scrub_valid_reg) begin
      scrub_word_reg <= scrub_index[0] ? read_pair[`BBL_WORD_W+:`BBL_WORD_W] :
          read_pair[0+:`BBL_WORD_W];
    end
  end

  // Ask for a scrub of the lowest word corrected for a response. A victim
  // leaves its way, so its words are not scrubbed.
  wire [      `BBL_WORDS-1:0] scrub_words;
  reg                         scrub_req_valid_reg;
  reg  [`BBL_LINE_ADDR_W-1:0] scrub_req_addr_reg;
  reg  [ `BBL_WORD_IDX_W-1:0] scrub_req_word_reg;

  assign scrub_words = ce_words & ~{`BBL_WORDS{s5_victim_valid_reg}};

  always @(posedge clk) begin
    if (rst) begin
      scrub_req_valid_reg <= 1'b0;
    end else begin
      scrub_req_valid_reg <= |scrub_words;
    end
  end

  always @(posedge clk) begin
    if (|scrub_words) begin
      scrub_req_addr_reg <= s5_line_addr_reg;
      scrub_req_word_reg <= lowest_index(scrub_words);
    end
  end

  assign scrub_req_valid = scrub_req_valid_reg;
  assign scrub_req_addr  = scrub_req_addr_reg;
  assign scrub_req_word  = scrub_req_word_reg;

endmodule
