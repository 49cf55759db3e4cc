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
  localparam integer LAST_INDEX = DATA_W + HAM_W;
  localparam [HAM_W-1:0] LAST_POSITION = LAST_INDEX[HAM_W-1:0];

  // Codeword position of a data bit
  function integer data_position;
    input integer data_index;
    integer position;
    integer count;
    begin
      data_position = 0;
      count = 0;
      for (position = 1; position <= DATA_W + HAM_W; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (count == data_index) begin
            data_position = position;
          end
          count = count + 1;
        end
      end
    end
  endfunction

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
  assign double           = (!parity_error && (hamming_syndrome != {HAM_W{1'b0}})) ||
                            (parity_error && !position_valid);

  // Flip the data bit the syndrome points at
  genvar data_index;
  generate
    for (data_index = 0; data_index < DATA_W; data_index = data_index + 1) begin : fix_gen
      localparam integer POSITION_INDEX = data_position(data_index);
      localparam [HAM_W-1:0] POSITION = POSITION_INDEX[HAM_W-1:0];
      assign data_out[data_index] = data[data_index] ^ (single && (hamming_syndrome == POSITION));
    end
  endgenerate

endmodule
