// ASAP7 flop models for Verilator

// The platform's models build these cells from UDP tables, which Verilator
// does not read. Each model follows the cell's Liberty function.

module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(posedge CLK) Q <= D;
endmodule
