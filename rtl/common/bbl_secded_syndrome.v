// SECDED syndrome check

module bbl_secded_syndrome #(
    parameter DATA_W  = 32,
    parameter CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1
) (
    input  wire [ DATA_W-1:0] data,
    input  wire [CHECK_W-1:0] check,
    output wire [CHECK_W-1:0] syndrome,
    output wire               single,
    /* verilator lint_off SYMRSVDWORD */
    // Port name is part of the primitive's contract
    output wire               double
    /* verilator lint_on SYMRSVDWORD */
);

  localparam HAM_W = CHECK_W - 1;
  localparam integer LAST_INDEX = DATA_W + HAM_W;
  localparam [HAM_W-1:0] LAST_POSITION = LAST_INDEX[HAM_W-1:0];

  /* verilator lint_off UNUSEDSIGNAL */
  // The overall parity is recomputed over the whole received word instead
  wire [CHECK_W-1:0] expected;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  HAM_W-1:0] hamming_syndrome;
  wire               parity_error;
  wire               position_valid;

  bbl_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) recompute (
      .data (data),
      .check(expected)
  );

  assign hamming_syndrome = expected[HAM_W-1:0] ^ check[HAM_W-1:0];
  assign parity_error = ^{data, check};
  assign syndrome = {parity_error, hamming_syndrome};

  // A syndrome past the last codeword position cannot come from one flip
  assign position_valid = (hamming_syndrome <= LAST_POSITION);
  assign single = parity_error && position_valid;
  assign double = (!parity_error && (hamming_syndrome != {HAM_W{1'b0}})) ||
      (parity_error && !position_valid);

endmodule
