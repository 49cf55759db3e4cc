// Directory way choice in S1

`include "bbl_defs.vh"

module bbl_dir_way_choice #(
    parameter WAYS   = 16,
    parameter TAG_W  = 23,
    parameter KIND_W = 3,
    parameter WAY_W  = $clog2(WAYS)
) (
    input wire clk,

    // Operation in S1, and the tag range of a walk pass
    input wire [      KIND_W-1:0] op_kind,
    input wire [`BBL_CLASS_W-1:0] op_class,
    input wire [       WAY_W-1:0] op_way,
    input wire                    walk,
    input wire                    walk_invalidate,
    input wire [       TAG_W-1:0] walk_tag_first,
    input wire [       TAG_W-1:0] walk_tag_last,

    // Class way masks and ways held by the TSB
    input wire [WAYS-1:0] ways_cpu,
    input wire [WAYS-1:0] ways_cu,
    input wire [WAYS-1:0] ways_acc,
    input wire [WAYS-1:0] way_held,

    // Tag array read
    input wire [      WAYS-1:0] way_valid,
    input wire [      WAYS-1:0] way_hit,
    input wire [WAYS*TAG_W-1:0] way_tag,
    input wire [      WAYS-1:0] way_double,
    input wire [      WAYS-1:0] way_used,
    input wire [      WAYS-1:0] way_retired,
    input wire [      WAYS-1:0] way_fatal,

    output wire             hit,
    output wire [WAY_W-1:0] way,
    output wire             victim_found,
    output wire             victim_valid,
    output wire [TAG_W-1:0] victim_tag,

    // Walk pick carried to S2 and S3
    output wire s2_pick_live,
    output wire s3_pick_found,
    output wire s3_pick_held,
    output wire s3_pick_retired
);

  localparam [KIND_W-1:0] OP_WAKE = `BBL_OP_WAKE;
  localparam [KIND_W-1:0] OP_DONE = `BBL_OP_DONE;
  localparam [KIND_W-1:0] OP_AMO = `BBL_OP_AMO;

  integer index;

  // Pick the hit way, skipping ways with an uncorrectable tag
  wire [WAYS-1:0] hit_ways;
  reg [WAY_W-1:0] hit_way;

  assign hit_ways = way_hit & ~way_double;
  assign hit = (hit_ways != {WAYS{1'b0}}) && !walk;

  always @* begin
    hit_way = {WAY_W{1'b0}};
    for (index = WAYS - 1; index >= 0; index = index - 1) begin
      if (hit_ways[index]) begin
        hit_way = index[WAY_W-1:0];
      end
    end
  end

  // Choose a victim inside the class's ways
  reg  [ WAYS-1:0] class_ways;
  wire [ WAYS-1:0] allowed_ways;
  wire [WAY_W-1:0] victim_way;

  always @* begin
    case (op_class)
      `BBL_CLASS_CPU: class_ways = ways_cpu;
      `BBL_CLASS_CU:  class_ways = ways_cu;
      default:        class_ways = ways_acc;
    endcase
  end

  assign allowed_ways = (class_ways == {WAYS{1'b0}}) ? {WAYS{1'b1}} : class_ways;

  bbl_victim_select #(
      .WAYS(WAYS)
  ) victim_select (
      .way_valid   (way_valid),
      .way_used    (way_used),
      .way_allowed (allowed_ways),
      .way_held    (way_held),
      .way_broken  (way_double | way_retired | way_fatal),
      .found       (victim_found),
      .victim_way  (victim_way),
      .victim_valid(victim_valid)
  );

  // Let a walk pass check the way in its way field in place of a victim
  bbl_maint_pick #(
      .WAYS (WAYS),
      .TAG_W(TAG_W)
  ) maint_pick (
      .clk           (clk),
      .maint         (walk),
      .replay        (op_kind == OP_WAKE),
      .invalidate    (walk_invalidate),
      .way           (op_way),
      .tag_first     (walk_tag_first),
      .tag_last      (walk_tag_last),
      .way_valid     (way_valid),
      .way_hit       (way_hit),
      .way_tag       (way_tag),
      .way_double    (way_double),
      .way_retired   (way_retired),
      .way_fatal     (way_fatal),
      .way_held      (way_held),
      .s2_live       (s2_pick_live),
      .s3_found_reg  (s3_pick_found),
      .s3_held_reg   (s3_pick_held),
      .s3_retired_reg(s3_pick_retired)
  );

  // Work on the entry's own way, the hit way, the victim or the walked way
  assign way = (((op_kind == OP_DONE) && !hit) || (op_kind == OP_AMO) || walk) ? op_way :
      hit ? hit_way : victim_way;

  // Read the tag of the victim or the walked way through one mux
  wire [WAY_W-1:0] tag_way;

  assign tag_way = walk ? op_way : victim_way;
  assign victim_tag = way_tag[tag_way*TAG_W+:TAG_W];

endmodule
