// SECDED decoder

module bbl_secded_dec #(
    parameter DATA_W  = 32,
    parameter CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1
) (
    input  wire [ DATA_W-1:0] data,
    input  wire [CHECK_W-1:0] check,
    output wire [ DATA_W-1:0] data_out,
    output wire               single,
    /* verilator lint_off SYMRSVDWORD */
    // Port name is part of the primitive's contract
    output wire               double,
    /* verilator lint_on SYMRSVDWORD */
    output wire [CHECK_W-1:0] syndrome
);

  localparam HAM_W = CHECK_W - 1;

  // Classify the received word
  bbl_secded_syndrome #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) classify (
      .data    (data),
      .check   (check),
      .syndrome(syndrome),
      .single  (single),
      .double  (double)
  );

  // Correct a single-bit error
  bbl_secded_correct #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) correct (
      .data    (data),
      .position(syndrome[HAM_W-1:0]),
      .enable  (single),
      .data_out(data_out)
  );

endmodule
