// Data path read capture proof

`include "bbl_defs.vh"

module datapath_capture_formal #(
    parameter AMO_EN = 1
) (
    input wire clk,
    input wire rst
);

  localparam SETS = 2;
  localparam WAYS = 2;
  localparam INDEX_W = 2;

  // Every other input is left open, and setundef in the proof script makes
  // each of them a free input in every cycle
  bbl_datapath #(
      .SETS  (SETS),
      .WAYS  (WAYS),
      .AMO_EN(AMO_EN)
  ) datapath (
      .clk(clk),
      .rst(rst)
  );

  // Capture the index and line address of every S4 read
  reg [         INDEX_W-1:0] index_reg;
  reg [`BBL_LINE_ADDR_W-1:0] line_addr_reg;

  always @(posedge clk) begin
    if (datapath.s4_read_words != {`BBL_WORDS{1'b0}}) begin
      index_reg     <= datapath.s4_data_addr;
      line_addr_reg <= datapath.s4_data_line_addr;
    end
  end

  // Start in reset
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @* begin
    if (!started_reg) begin
      assume (rst);
    end
  end

  // Check the S5 fields wherever the error log or the scrub request takes them
  wire logged;
  wire scrubbed;

  assign logged   = (datapath.ce_words | datapath.ue_words) != {`BBL_WORDS{1'b0}};
  assign scrubbed = datapath.scrub_words != {`BBL_WORDS{1'b0}};

  always @* begin
    if (started_reg && (logged || scrubbed)) begin
      assert (datapath.s5_index_reg == index_reg);
      assert (datapath.s5_line_addr_reg == line_addr_reg);
    end
  end

endmodule
