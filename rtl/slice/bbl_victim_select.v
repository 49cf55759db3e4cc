// Victim way choice

module bbl_victim_select #(
    parameter WAYS  = 16,
    parameter WAY_W = $clog2(WAYS)
) (
    input  wire [ WAYS-1:0] way_valid,
    input  wire [ WAYS-1:0] way_used,
    input  wire [ WAYS-1:0] way_allowed,
    input  wire [ WAYS-1:0] way_held,
    input  wire [ WAYS-1:0] way_broken,
    output wire             found,
    output reg  [WAY_W-1:0] victim_way,
    output wire             victim_valid
);

  wire    [WAYS-1:0] candidate;
  wire    [WAYS-1:0] empty;
  wire    [WAYS-1:0] idle;
  wire    [WAYS-1:0] pick;

  integer            index;

  // Prefer invalid ways, then ways not recently used
  assign candidate = way_allowed & ~way_held & ~way_broken;
  assign empty = candidate & ~way_valid;
  assign idle = candidate & ~way_used;
  assign pick = (empty != {WAYS{1'b0}}) ? empty : (idle != {WAYS{1'b0}}) ? idle : candidate;
  assign found = (candidate != {WAYS{1'b0}});
  assign victim_valid = way_valid[victim_way];

  // Take the lowest way of the pick
  always @* begin
    victim_way = {WAY_W{1'b0}};
    for (index = WAYS - 1; index >= 0; index = index - 1) begin
      if (pick[index]) begin
        victim_way = index[WAY_W-1:0];
      end
    end
  end

endmodule
