// Two-read flop array wrapper

module bbl_ram_2r1w #(
    parameter WIDTH   = 64,
    parameter DEPTH   = 8,
    parameter WMASK_W = 1,
    parameter ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire               clk,
    input  wire               rd_en,
    input  wire [ ADDR_W-1:0] rd_addr,
    output wire [  WIDTH-1:0] rd_data,
    input  wire               rd2_en,
    input  wire [ ADDR_W-1:0] rd2_addr,
    output wire [  WIDTH-1:0] rd2_data,
    input  wire               wr_en,
    input  wire [ ADDR_W-1:0] wr_addr,
    input  wire [  WIDTH-1:0] wr_data,
    input  wire [WMASK_W-1:0] wr_mask
);

  localparam LANE_W = WIDTH / WMASK_W;

  // The register files have one read port, so this array is always built in
  // flops. Both ports read one cycle after the enable, like bbl_ram_1r1w.
  generate
    if (1) begin : flop_gen
      reg     [WIDTH-1:0] mem          [0:DEPTH-1];
      reg     [WIDTH-1:0] rd_data_reg;
      reg     [WIDTH-1:0] rd2_data_reg;
      integer             lane_index;

      assign rd_data  = rd_data_reg;
      assign rd2_data = rd2_data_reg;

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
        if (rd2_en) begin
          rd2_data_reg <= mem[rd2_addr];
        end
        for (lane_index = 0; lane_index < WMASK_W; lane_index = lane_index + 1) begin
          if (wr_en && wr_mask[lane_index]) begin
            mem[wr_addr][lane_index*LANE_W+:LANE_W] <= wr_data[lane_index*LANE_W+:LANE_W];
          end
        end
      end
    end
  endgenerate

endmodule
