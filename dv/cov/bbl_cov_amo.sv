// Home atomic coverage

`ifdef BBL_FCOV
`include "bbl_defs.vh"

module bbl_cov_amo (
    input logic                  clk,
    input logic                  valid,
    input logic [`BBL_AMO_W-1:0] code,
    input logic                  wide,
    input logic                  odd,
    input logic [           1:0] old_poison,
    input logic [           1:0] operand_poison
);

  covergroup cg_home_amo with function sample (
      logic [`BBL_AMO_W-1:0] op, logic pair, logic poisoned
  );
    cp_op: coverpoint op {
      bins swap = {`BBL_AMO_SWAP};
      bins add = {`BBL_AMO_ADD};
      bins and_op = {`BBL_AMO_AND};
      bins or_op = {`BBL_AMO_OR};
      bins xor_op = {`BBL_AMO_XOR};
      bins min = {`BBL_AMO_MIN};
      bins max = {`BBL_AMO_MAX};
      bins minu = {`BBL_AMO_MINU};
      bins maxu = {`BBL_AMO_MAXU};
    }
    cp_width: coverpoint pair {bins word = {1'b0}; bins pair = {1'b1};}
    cp_poison: coverpoint poisoned {bins clean = {1'b0}; bins poisoned = {1'b1};}
    x_op_width_poison: cross cp_op, cp_width, cp_poison;
  endgroup

  cg_home_amo       amo_cov = new();

  // Count poison only in the words the atomic uses
  logic       [1:0] used;
  logic             poisoned;

  assign used = wide ? 2'b11 : odd ? 2'b10 : 2'b01;
  assign poisoned = ((old_poison | operand_poison) & used) != '0;

  // Sample every atomic that enters the ALU
  always @(posedge clk) begin
    if (valid) amo_cov.sample(code, wide, poisoned);
  end

endmodule
`endif
