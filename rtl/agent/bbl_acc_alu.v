// Accelerator cache atomic ALU

`include "bbl_defs.vh"

module bbl_acc_alu (
    input  wire [ `BBL_AMO_W-1:0] amo,
    input  wire [`BBL_WORD_W-1:0] old_value,
    input  wire [`BBL_WORD_W-1:0] operand,
    output reg  [`BBL_WORD_W-1:0] new_value,
    output reg                    illegal
);

  wire signed [`BBL_WORD_W-1:0] old_signed;
  wire signed [`BBL_WORD_W-1:0] operand_signed;
  wire                          less_signed;
  wire                          less_unsigned;

  assign old_signed     = old_value;
  assign operand_signed = operand;
  assign less_signed    = (old_signed < operand_signed);
  assign less_unsigned  = (old_value < operand);

  // Select the result
  always @* begin
    illegal   = 1'b0;
    new_value = old_value;
    case (amo)
      `BBL_AMO_SWAP: new_value = operand;
      `BBL_AMO_ADD:  new_value = old_value + operand;
      `BBL_AMO_AND:  new_value = old_value & operand;
      `BBL_AMO_OR:   new_value = old_value | operand;
      `BBL_AMO_XOR:  new_value = old_value ^ operand;
      `BBL_AMO_MIN:  new_value = less_signed ? old_value : operand;
      `BBL_AMO_MAX:  new_value = less_signed ? operand : old_value;
      `BBL_AMO_MINU: new_value = less_unsigned ? old_value : operand;
      `BBL_AMO_MAXU: new_value = less_unsigned ? operand : old_value;
      default:       illegal = 1'b1;
    endcase
  end

endmodule
