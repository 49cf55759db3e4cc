// Home atomic ALU

`include "bbl_defs.vh"

module bbl_amo_alu (
    input wire clk,
    input wire rst,

    // Operation, its old value and its operand, as a word pair
    input wire                     in_valid,
    input wire [   `BBL_AMO_W-1:0] in_code,
    input wire                     in_wide,
    input wire                     in_odd,
    input wire [2*`BBL_WORD_W-1:0] in_old,
    input wire [              1:0] in_old_poison,
    input wire [2*`BBL_WORD_W-1:0] in_operand,
    input wire [              1:0] in_operand_poison,

    // Result pair, two cycles later
    output wire                     out_valid,
    output wire [2*`BBL_WORD_W-1:0] out_value,
    output wire [              1:0] out_poison
);

  localparam WORD_W = `BBL_WORD_W;

  // Stage 1: pick the operand words and work the low half
  wire              signed_op;
  wire [WORD_W-1:0] old_low;
  wire [WORD_W-1:0] operand_low;
  wire [WORD_W-1:0] operand_high;
  wire              old_bad;
  wire              operand_bad;
  wire [  WORD_W:0] low_sum;

  assign signed_op = (in_code == `BBL_AMO_MIN) || (in_code == `BBL_AMO_MAX);
  assign old_low = (!in_wide && in_odd) ? in_old[WORD_W+:WORD_W] : in_old[0+:WORD_W];
  assign operand_low = (!in_wide && in_odd) ? in_operand[WORD_W+:WORD_W] : in_operand[0+:WORD_W];

  // A 32-bit operation runs as a 64-bit one on its word extended by sign or
  // zero, so the high half decides signed order in both sizes
  assign operand_high = in_wide ? in_operand[WORD_W+:WORD_W] :
      {WORD_W{signed_op && operand_low[WORD_W-1]}};
  assign old_bad = in_wide ? (|in_old_poison) : (in_odd ? in_old_poison[1] : in_old_poison[0]);
  assign operand_bad = in_wide ? (|in_operand_poison) :
      (in_odd ? in_operand_poison[1] : in_operand_poison[0]);
  assign low_sum = {1'b0, old_low} + {1'b0, operand_low};

  reg                  s1_valid_reg;
  reg [`BBL_AMO_W-1:0] s1_code_reg;
  reg                  s1_signed_reg;
  reg                  s1_wide_reg;
  reg                  s1_old_bad_reg;
  reg                  s1_operand_bad_reg;
  reg [           1:0] s1_old_poison_reg;
  reg [    WORD_W-1:0] s1_old_low_reg;
  reg [    WORD_W-1:0] s1_old_high_reg;
  reg [    WORD_W-1:0] s1_operand_low_reg;
  reg [    WORD_W-1:0] s1_operand_high_reg;
  reg [    WORD_W-1:0] s1_sum_low_reg;
  reg                  s1_carry_reg;
  reg                  s1_low_less_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
    end
  end

  // Stage registers take no enable, because each stage is read only in the
  // cycle after it is written and the result is met by timing
  always @(posedge clk) begin
    s1_code_reg         <= in_code;
    s1_signed_reg       <= signed_op;
    s1_wide_reg         <= in_wide;
    s1_old_bad_reg      <= old_bad;
    s1_operand_bad_reg  <= operand_bad;
    s1_old_poison_reg   <= in_wide ? in_old_poison : {2{old_bad}};
    s1_old_low_reg      <= old_low;
    s1_old_high_reg     <= in_wide ? in_old[WORD_W+:WORD_W] : old_low;
    s1_operand_low_reg  <= operand_low;
    s1_operand_high_reg <= operand_high;
    s1_sum_low_reg      <= low_sum[WORD_W-1:0];
    s1_carry_reg        <= low_sum[WORD_W];
    s1_low_less_reg     <= (old_low < operand_low);
  end

  // Stage 2: high half, order and result
  wire [WORD_W-1:0] compare_high;
  wire [WORD_W-1:0] sum_high;
  wire              high_less;
  wire              high_equal;
  wire              less;

  // The old high word is kept as stored for the poisoned case, so the
  // extended word is rebuilt here for a 32-bit operation
  assign compare_high = s1_wide_reg ? s1_old_high_reg :
      {WORD_W{s1_signed_reg && s1_old_low_reg[WORD_W-1]}};
  assign sum_high = compare_high + s1_operand_high_reg + {{(WORD_W - 1) {1'b0}}, s1_carry_reg};
  assign high_less = s1_signed_reg ? ($signed(
      compare_high
  ) < $signed(
      s1_operand_high_reg
  )) : (compare_high < s1_operand_high_reg);
  assign high_equal = (compare_high == s1_operand_high_reg);
  assign less = high_less || (high_equal && s1_low_less_reg);

  reg [2*WORD_W-1:0] result;

  always @* begin
    case (s1_code_reg)
      `BBL_AMO_SWAP: result = {s1_operand_high_reg, s1_operand_low_reg};
      `BBL_AMO_ADD: result = {sum_high, s1_sum_low_reg};
      `BBL_AMO_AND:
      result = {compare_high & s1_operand_high_reg, s1_old_low_reg & s1_operand_low_reg};
      `BBL_AMO_OR:
      result = {compare_high | s1_operand_high_reg, s1_old_low_reg | s1_operand_low_reg};
      `BBL_AMO_XOR:
      result = {compare_high ^ s1_operand_high_reg, s1_old_low_reg ^ s1_operand_low_reg};
      `BBL_AMO_MIN, `BBL_AMO_MINU:
      result = less ? {compare_high, s1_old_low_reg} : {s1_operand_high_reg, s1_operand_low_reg};
      `BBL_AMO_MAX, `BBL_AMO_MAXU:
      result = less ? {s1_operand_high_reg, s1_operand_low_reg} : {compare_high, s1_old_low_reg};
      default: result = {compare_high, s1_old_low_reg};
    endcase
  end

  reg                s2_valid_reg;
  reg [2*WORD_W-1:0] s2_value_reg;
  reg [         1:0] s2_poison_reg;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  // Keep a poisoned old value as it was, otherwise store the result. A
  // 32-bit result is placed in both words and written under the mask.
  always @(posedge clk) begin
    if (s1_old_bad_reg) begin
      s2_value_reg  <= {s1_old_high_reg, s1_old_low_reg};
      s2_poison_reg <= s1_old_poison_reg;
    end else begin
      s2_value_reg  <= s1_wide_reg ? result : {2{result[WORD_W-1:0]}};
      s2_poison_reg <= {2{s1_operand_bad_reg}};
    end
  end

  assign out_valid  = s2_valid_reg;
  assign out_value  = s2_value_reg;
  assign out_poison = s2_poison_reg;

endmodule
