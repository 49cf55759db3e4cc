// SECDED data bit flip

module bbl_secded_correct #(
    parameter DATA_W  = 32,
    parameter CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1
) (
    input  wire [ DATA_W-1:0] data,
    input  wire [CHECK_W-2:0] position,
    input  wire               enable,
    output wire [ DATA_W-1:0] data_out
);

  localparam HAM_W = CHECK_W - 1;

  // Codeword position of a data bit
  function integer data_position;
    input integer data_index;
    integer code_bit;
    integer count;
    begin
      data_position = 0;
      count = 0;
      for (code_bit = 1; code_bit <= DATA_W + HAM_W; code_bit = code_bit + 1) begin
        if ((code_bit & (code_bit - 1)) != 0) begin
          if (count == data_index) begin
            data_position = code_bit;
          end
          count = count + 1;
        end
      end
    end
  endfunction

  // Flip the data bit the syndrome points at
  genvar data_index;
  generate
    for (data_index = 0; data_index < DATA_W; data_index = data_index + 1) begin : fix_gen
      localparam integer POSITION_INDEX = data_position(data_index);
      localparam [HAM_W-1:0] POSITION = POSITION_INDEX[HAM_W-1:0];
      assign data_out[data_index] = data[data_index] ^ (enable && (position == POSITION));
    end
  endgenerate

endmodule
