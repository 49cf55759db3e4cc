// Checker reset hold-off

module bbl_sva_reset (
    input  logic clk,
    input  logic rst_in,
    output logic rst,
    output logic reset_seen
);

  // Treat the time before the first reset as reset, because a registered
  // reset keeps its random power-up value until the first clock edge. The
  // flop that records the first reset starts at zero and is never cleared.
  logic reset_seen_reg = 1'b0;

  always_ff @(posedge clk) begin
    if (rst_in) begin
      reset_seen_reg <= 1'b1;
    end
  end

  assign reset_seen = reset_seen_reg;
  assign rst        = rst_in || !reset_seen_reg;

endmodule
