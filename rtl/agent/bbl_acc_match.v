// Accelerator tag match and way choice

`include "bbl_defs.vh"

module bbl_acc_match #(
    parameter WAYS    = 4,
    parameter WAY_W   = 2,
    parameter TAG_W   = 20,
    parameter STATE_W = 4 * `BBL_WORDS,
    parameter EPOCH_W = 3
) (
    // Set read in P0
    input  wire [       TAG_W-1:0] tag,
    input  wire [  WAYS*TAG_W-1:0] tags,
    input  wire [WAYS*STATE_W-1:0] states,
    input  wire [        WAYS-2:0] plru_bits,
    input  wire [        WAYS-1:0] pinned_ways,
    input  wire                    entry_pin,
    input  wire [       WAY_W-1:0] entry_pin_way,
    input  wire [     EPOCH_W-1:0] epoch,
    // Hit and word states
    output reg  [        WAYS-1:0] hit_ways,
    output reg                     hit,
    output reg  [       WAY_W-1:0] hit_way,
    output reg  [     STATE_W-1:0] hit_state,
    output reg  [ `BBL_MASK_W-1:0] owned,
    output reg  [ `BBL_MASK_W-1:0] valid_now,
    output reg  [WAYS*STATE_W-1:0] swept,
    // Victim for an install
    output reg                     victim_any,
    output reg  [       WAY_W-1:0] victim_way,
    output reg  [ `BBL_MASK_W-1:0] victim_owned,
    output reg  [       TAG_W-1:0] victim_tag,
    // Way for the flush walk
    output reg                     clean_any,
    output reg  [       WAY_W-1:0] clean_way,
    output reg  [       TAG_W-1:0] clean_tag,
    output reg  [     STATE_W-1:0] clean_state,
    output reg  [ `BBL_MASK_W-1:0] clean_owned
);

  // Word states: Valid carries its epoch in the low bits
  localparam [3:0] WORD_INVALID = 4'b0000;
  localparam [3:0] WORD_OWNED = 4'b0001;
  localparam VALID_BIT = 3;

  wire    [            3:0] valid_code;
  reg     [       WAYS-1:0] used;
  reg     [       WAYS-1:0] live;
  reg     [`BBL_MASK_W-1:0] way_owned    [0:WAYS-1];
  reg     [       WAYS-1:0] candidates;
  reg     [      WAY_W-1:0] plru_way;
  reg                       victim_found;

  integer                   way;
  integer                   word;

  assign valid_code = {1'b1, epoch};

  // Compare tags and decode word states
  always @* begin
    hit     = 1'b0;
    hit_way = {WAY_W{1'b0}};
    swept   = states;
    for (way = 0; way < WAYS; way = way + 1) begin
      used[way]      = (states[way*STATE_W+:STATE_W] != {STATE_W{1'b0}});
      hit_ways[way]  = used[way] && (tags[way*TAG_W+:TAG_W] == tag);
      way_owned[way] = {`BBL_MASK_W{1'b0}};
      live[way]      = 1'b0;
      for (word = 0; word < `BBL_WORDS; word = word + 1) begin
        way_owned[way][word] = (states[way*STATE_W+word*4+:4] == WORD_OWNED);
        if (states[way*STATE_W+word*4+:4] == WORD_OWNED || states[way*STATE_W+word*4+:4] == valid_code) begin
          live[way] = 1'b1;
        end
        if (states[way*STATE_W+word*4+VALID_BIT] &&
            states[way*STATE_W+word*4+VALID_BIT-1] != epoch[EPOCH_W-1]) begin
          swept[way*STATE_W+word*4+:4] = WORD_INVALID;
        end
      end
      if (hit_ways[way]) begin
        hit     = 1'b1;
        hit_way = way[WAY_W-1:0];
      end
    end
    hit_state = {STATE_W{1'b0}};
    for (way = 0; way < WAYS; way = way + 1) begin
      if (hit_way == way[WAY_W-1:0]) begin
        hit_state = states[way*STATE_W+:STATE_W];
      end
    end
    for (word = 0; word < `BBL_WORDS; word = word + 1) begin
      owned[word]     = hit && (hit_state[word*4+:4] == WORD_OWNED);
      valid_now[word] = hit && (hit_state[word*4+:4] == valid_code);
    end
  end

  // Choose a victim among unpinned ways: empty, then stale, then tree order.
  // An entry that pins a way takes only that way, which is empty when its line
  // has left it, so its install never waits for another way to be freed.
  always @* begin
    for (way = 0; way < WAYS; way = way + 1) begin
      candidates[way] = entry_pin ? (entry_pin_way == way[WAY_W-1:0]) : !pinned_ways[way];
    end
    victim_any   = (candidates != {WAYS{1'b0}});
    victim_found = 1'b0;
    victim_way   = {WAY_W{1'b0}};
    plru_way     = plru_bits[0] ? {1'b1, plru_bits[2]} : {1'b0, plru_bits[1]};
    for (way = WAYS - 1; way >= 0; way = way - 1) begin
      if (candidates[way] && !used[way]) begin
        victim_found = 1'b1;
        victim_way   = way[WAY_W-1:0];
      end
    end
    if (!victim_found) begin
      for (way = WAYS - 1; way >= 0; way = way - 1) begin
        if (candidates[way] && !live[way]) begin
          victim_found = 1'b1;
          victim_way   = way[WAY_W-1:0];
        end
      end
    end
    if (!victim_found) begin
      if (candidates[plru_way]) begin
        victim_way = plru_way;
      end else begin
        for (way = WAYS - 1; way >= 0; way = way - 1) begin
          if (candidates[way]) begin
            victim_way = way[WAY_W-1:0];
          end
        end
      end
    end
    victim_owned = way_owned[victim_way];
    victim_tag   = {TAG_W{1'b0}};
    for (way = 0; way < WAYS; way = way + 1) begin
      if (victim_way == way[WAY_W-1:0]) begin
        victim_tag = tags[way*TAG_W+:TAG_W];
      end
    end
  end

  // Lowest way that still owns words, for the flush walk
  always @* begin
    clean_any   = 1'b0;
    clean_way   = {WAY_W{1'b0}};
    clean_tag   = tags[TAG_W-1:0];
    clean_state = states[STATE_W-1:0];
    for (way = WAYS - 1; way >= 0; way = way - 1) begin
      if (used[way] && way_owned[way] != {`BBL_MASK_W{1'b0}}) begin
        clean_any   = 1'b1;
        clean_way   = way[WAY_W-1:0];
        clean_tag   = tags[way*TAG_W+:TAG_W];
        clean_state = states[way*STATE_W+:STATE_W];
      end
    end
    clean_owned = way_owned[clean_way];
  end

endmodule
