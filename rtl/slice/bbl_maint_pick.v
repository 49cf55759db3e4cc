// Maintenance way choice

`include "bbl_defs.vh"

module bbl_maint_pick #(
    parameter WAYS  = 16,
    parameter TAG_W = 23,
    parameter WAY_W = $clog2(WAYS)
) (
    input wire clk,

    // S1 tag read and the range of the walked set
    input wire                  maint,
    input wire                  invalidate,
    input wire [     WAY_W-1:0] start_way,
    input wire [     TAG_W-1:0] tag_first,
    input wire [     TAG_W-1:0] tag_last,
    input wire [      WAYS-1:0] way_valid,
    input wire [WAYS*TAG_W-1:0] way_tag,
    input wire [      WAYS-1:0] way_double,
    input wire [      WAYS-1:0] way_retired,
    input wire [      WAYS-1:0] way_fatal,
    input wire [      WAYS-1:0] way_held,

    // S1 choice
    output reg [WAY_W-1:0] pick_way,

    // Directory read in S2 is of a valid line, and the S3 outcome
    output wire s2_live,
    output reg  s3_found_reg,
    output reg  s3_held_reg,
    output reg  s3_retired_reg
);

  integer index;

  // Mark the ways this walk handles
  reg [WAYS-1:0] in_range;
  reg [WAYS-1:0] wanted;

  always @* begin
    for (index = 0; index < WAYS; index = index + 1) begin
      in_range[index] = (way_tag[index*TAG_W+:TAG_W] >= tag_first) &&
          (way_tag[index*TAG_W+:TAG_W] <= tag_last);
      wanted[index] = (index >= start_way) && !way_double[index] &&
          ((way_valid[index] && in_range[index] && (invalidate || !way_fatal[index])) ||
           (invalidate && way_retired[index]));
    end
  end

  // Take the lowest wanted way
  wire found;

  assign found = maint && (wanted != {WAYS{1'b0}});

  always @* begin
    pick_way = {WAY_W{1'b0}};
    for (index = WAYS - 1; index >= 0; index = index - 1) begin
      if (wanted[index]) begin
        pick_way = index[WAY_W-1:0];
      end
    end
  end

  // Carry the outcome to S3
  reg s2_found_reg;
  reg s2_held_reg;
  reg s2_retired_reg;

  assign s2_live = s2_found_reg && !s2_retired_reg;

  always @(posedge clk) begin
    s2_found_reg   <= found;
    s2_held_reg    <= way_held[pick_way];
    s2_retired_reg <= way_retired[pick_way];
    s3_found_reg   <= s2_found_reg;
    s3_held_reg    <= s2_held_reg;
    s3_retired_reg <= s2_retired_reg;
  end

endmodule
