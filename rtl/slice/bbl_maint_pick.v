// Maintenance way check

`include "bbl_defs.vh"

module bbl_maint_pick #(
    parameter WAYS  = 16,
    parameter TAG_W = 23,
    parameter WAY_W = $clog2(WAYS)
) (
    input wire clk,

    // S1 tag read, the pass's own way and the range of the walked set
    input wire                  maint,
    input wire                  replay,
    input wire                  invalidate,
    input wire [     WAY_W-1:0] way,
    input wire [     TAG_W-1:0] tag_first,
    input wire [     TAG_W-1:0] tag_last,
    input wire [      WAYS-1:0] way_valid,
    input wire [      WAYS-1:0] way_hit,
    input wire [WAYS*TAG_W-1:0] way_tag,
    input wire [      WAYS-1:0] way_double,
    input wire [      WAYS-1:0] way_retired,
    input wire [      WAYS-1:0] way_fatal,
    input wire [      WAYS-1:0] way_held,

    // Directory read in S2 is of a valid line, and the S3 outcome
    output wire s2_live,
    output reg  s3_found_reg,
    output reg  s3_held_reg,
    output reg  s3_retired_reg
);

  // Select the pass's way
  wire [TAG_W-1:0] tag;
  wire             valid;
  wire             retired;

  assign tag = way_tag[way*TAG_W+:TAG_W];
  assign valid = way_valid[way];
  assign retired = way_retired[way];

  // Check whether this walk handles it. A replayed pass takes only the line
  // it slept on, because a line that a miss has put in the way since then
  // would move the pass's entry off that line, and the wakeup that the entry
  // holds back for the line would then never come.
  wire in_range;
  wire wanted;
  wire found;

  assign in_range = (tag >= tag_first) && (tag <= tag_last) && (!replay || way_hit[way]);
  assign wanted = !way_double[way] &&
      ((valid && in_range && (invalidate || !way_fatal[way])) || (invalidate && retired));
  assign found = maint && wanted;

  // Carry the outcome to S3
  reg s2_found_reg;
  reg s2_held_reg;
  reg s2_retired_reg;

  assign s2_live = s2_found_reg && !s2_retired_reg;

  always @(posedge clk) begin
    s2_found_reg   <= found;
    s2_held_reg    <= way_held[way];
    s2_retired_reg <= retired;
    s3_found_reg   <= s2_found_reg;
    s3_held_reg    <= s2_held_reg;
    s3_retired_reg <= s2_retired_reg;
  end

endmodule
