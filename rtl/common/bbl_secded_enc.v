// SECDED encoder

module bbl_secded_enc #(
    parameter DATA_W  = 32,
    parameter CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1
) (
    input  wire [ DATA_W-1:0] data,
    output wire [CHECK_W-1:0] check
);

  localparam HAM_W = CHECK_W - 1;

  // Build the data columns of one Hamming check bit
  function [DATA_W-1:0] group_mask;
    input integer check_index;
    integer position;
    integer data_index;
    begin
      group_mask = {DATA_W{1'b0}};
      data_index = 0;
      for (position = 1; position <= DATA_W + HAM_W; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (data_index < DATA_W) begin
            group_mask[data_index] = ((position >> check_index) & 1) != 0;
          end
          data_index = data_index + 1;
        end
      end
    end
  endfunction

  wire [HAM_W-1:0] hamming;

  genvar check_index;
  generate
    for (check_index = 0; check_index < HAM_W; check_index = check_index + 1) begin : check_gen
      localparam [DATA_W-1:0] GROUP = group_mask(check_index);
      assign hamming[check_index] = ^(data & GROUP);
    end
  endgenerate

  // Overall parity on top
  assign check = {^{data, hamming}, hamming};

endmodule
