// Tag and NRU arrays

`include "bbl_defs.vh"

module bbl_tag_array #(
    parameter SETS  = 512,
    parameter WAYS  = 16,
    parameter TAG_W = 23,
    parameter SET_W = $clog2(SETS),
    parameter WAY_W = $clog2(WAYS)
) (
    input wire clk,
    input wire rst,

    // Error injection into the next write of one way
    input  wire                      inject_armed,
    input  wire                      inject_double,
    input  wire [`BBL_INJ_BIT_W-1:0] inject_bit,
    input  wire [         WAY_W-1:0] inject_way,
    output wire                      inject_applied,

    output wire init_busy,

    // Read in S0, results in S1
    input  wire                       rd_en,
    input  wire [          SET_W-1:0] rd_set,
    input  wire [          TAG_W-1:0] cmp_tag,
    output wire [           WAYS-1:0] way_valid,
    output wire [           WAYS-1:0] way_hit,
    output wire [     WAYS*TAG_W-1:0] way_tag,
    output wire [           WAYS-1:0] way_double,
    output wire [           WAYS-1:0] way_used,
    output wire [           WAYS-1:0] way_retired,
    output wire [           WAYS-1:0] way_fatal,
    output wire                       fix_valid,
    output wire                       fix_entry_valid,
    output wire [          TAG_W-1:0] fix_entry_tag,
    output reg  [          WAY_W-1:0] err_way,
    output wire [`BBL_SYNDROME_W-1:0] err_syndrome,

    // Writes in S4, all three to the set in wr_set, with one-hot ways
    input wire             wr_en,
    input wire [SET_W-1:0] wr_set,
    input wire [ WAYS-1:0] wr_way_bit,
    input wire             wr_entry_valid,
    input wire [TAG_W-1:0] wr_entry_tag,
    input wire             used_wr_en,
    input wire [ WAYS-1:0] used_wr_data,

    // Fatal line marks, written in S4
    input wire            mark_wr_en,
    input wire [WAYS-1:0] mark_wr_way_bit,
    input wire            mark_wr_fatal
);

  localparam DATA_W = TAG_W + 1;
  localparam CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1;
  localparam ENTRY_W = DATA_W + CHECK_W;
  localparam TAGS_W = WAYS * ENTRY_W;
  localparam ROW_W = TAGS_W + 2 * WAYS;
  localparam integer LAST_SET_INT = SETS - 1;
  localparam [SET_W-1:0] LAST_SET = LAST_SET_INT[SET_W-1:0];
  localparam [ENTRY_W-1:0] ONE = {{(ENTRY_W - 1) {1'b0}}, 1'b1};
  localparam HAM_W = CHECK_W - 1;
  localparam POSITION_W = `BBL_SYNDROME_W - 2;

  // Walk every set after reset to clear the valid bits
  reg             init_busy_reg;
  reg [SET_W-1:0] init_set_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_busy_reg <= 1'b1;
      init_set_reg  <= {SET_W{1'b0}};
    end else if (init_busy_reg) begin
      init_set_reg <= init_set_reg + 1'b1;
      if (init_set_reg == LAST_SET) begin
        init_busy_reg <= 1'b0;
      end
    end
  end

  assign init_busy = init_busy_reg;

  // Encode the one way written
  wire [ DATA_W-1:0] enc_data;
  wire [CHECK_W-1:0] enc_check;

  assign enc_data = init_busy_reg ? {DATA_W{1'b0}} : {wr_entry_valid, wr_entry_tag};

  bbl_secded_enc #(
      .DATA_W(DATA_W)
  ) encoder (
      .data (enc_data),
      .check(enc_check)
  );

  wire [ENTRY_W-1:0] flip_single;
  wire [ENTRY_W-1:0] flip;
  wire               inject_hit;

  // Flip stored bits when the write reaches the armed way. The reset walk
  // writes every way and is not a write in this sense.
  assign flip_single = ONE << inject_bit;
  assign flip = flip_single | (inject_double ? (flip_single << 1) : {ENTRY_W{1'b0}});
  assign inject_hit = inject_armed && wr_way_bit[inject_way] && !init_busy_reg;
  assign inject_applied = inject_hit && wr_en;

  // One row holds the tags, then the NRU bits, then the fatal marks. The
  // three writes of S4 share the row's write port through a bit mask, so the
  // NRU bits and marks fill the spare columns of the tag register files.
  wire [  WAYS-1:0] tag_ways;
  wire [  WAYS-1:0] mark_ways;
  wire [ ROW_W-1:0] row_wr_data;
  wire [ ROW_W-1:0] row_wr_mask;
  wire [ ROW_W-1:0] row_rd_data;
  wire [TAGS_W-1:0] tag_rd_data;
  wire [  WAYS-1:0] mark_rd_data;

  assign tag_ways  = init_busy_reg ? {WAYS{1'b1}} : wr_en ? wr_way_bit : {WAYS{1'b0}};
  assign mark_ways = init_busy_reg ? {WAYS{1'b1}} : mark_wr_en ? mark_wr_way_bit : {WAYS{1'b0}};

  genvar lane;
  generate
    for (lane = 0; lane < WAYS; lane = lane + 1) begin : lane_gen
      assign row_wr_mask[lane*ENTRY_W+:ENTRY_W] = {ENTRY_W{tag_ways[lane]}};
    end
  endgenerate

  assign row_wr_mask[TAGS_W+:WAYS] = {WAYS{init_busy_reg || used_wr_en}};
  assign row_wr_mask[TAGS_W+WAYS+:WAYS] = mark_ways;
  assign row_wr_data = {
    init_busy_reg ? {WAYS{1'b0}} : {WAYS{mark_wr_fatal}},
    init_busy_reg ? {WAYS{1'b0}} : used_wr_data,
    {WAYS{{enc_check, enc_data} ^ (inject_hit ? flip : {ENTRY_W{1'b0}})}}
  };

  bbl_ram_1r1w #(
      .WIDTH  (ROW_W),
      .DEPTH  (SETS),
      .WMASK_W(ROW_W)
  ) tag_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_set),
      .rd_data(row_rd_data),
      .wr_en  (wr_en || used_wr_en || mark_wr_en || init_busy_reg),
      .wr_addr(init_busy_reg ? init_set_reg : wr_set),
      .wr_data(row_wr_data),
      .wr_mask(row_wr_mask)
  );

  assign tag_rd_data = row_rd_data[0+:TAGS_W];
  assign way_used = row_rd_data[TAGS_W+:WAYS];
  assign mark_rd_data = row_rd_data[TAGS_W+WAYS+:WAYS];

  // Compare raw tags while SECDED checks them. Every way gets a syndrome,
  // and only the way picked for the fix is corrected, further below.
  wire [        WAYS-1:0] way_single;
  wire [WAYS*CHECK_W-1:0] way_syndrome;

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : way_gen
      wire [ENTRY_W-1:0] entry;

      assign entry = tag_rd_data[way*ENTRY_W+:ENTRY_W];
      assign way_valid[way] = entry[TAG_W];
      assign way_tag[way*TAG_W+:TAG_W] = entry[TAG_W-1:0];
      assign way_hit[way] = entry[TAG_W] && (entry[TAG_W-1:0] == cmp_tag);
      assign way_retired[way] = !entry[TAG_W] && (entry[TAG_W-1:0] == {TAG_W{1'b1}});
      assign way_fatal[way] = entry[TAG_W] && mark_rd_data[way];

      bbl_secded_syndrome #(
          .DATA_W (DATA_W),
          .CHECK_W(CHECK_W)
      ) classify (
          .data    (entry[DATA_W-1:0]),
          .check   (entry[DATA_W+:CHECK_W]),
          .syndrome(way_syndrome[way*CHECK_W+:CHECK_W]),
          .single  (way_single[way]),
          .double  (way_double[way])
      );
    end
  endgenerate

  // Pick the lowest way to scrub, and for the log the lowest uncorrectable way
  integer             index;
  reg     [WAY_W-1:0] fix_way;

  assign fix_valid = (way_single != {WAYS{1'b0}});

  always @* begin
    fix_way = {WAY_W{1'b0}};
    err_way = {WAY_W{1'b0}};
    for (index = WAYS - 1; index >= 0; index = index - 1) begin
      if (way_single[index]) begin
        fix_way = index[WAY_W-1:0];
      end
    end
    for (index = WAYS - 1; index >= 0; index = index - 1) begin
      if (way_double[index]) begin
        err_way = index[WAY_W-1:0];
      end
    end
    if (way_double == {WAYS{1'b0}}) begin
      err_way = fix_way;
    end
  end

  // Correct the picked way. Its single-bit error is already known, so the
  // flip is left enabled and only the position selects the bit.
  wire [DATA_W-1:0] fix_data;
  wire [DATA_W-1:0] fix_corrected;
  wire [ HAM_W-1:0] fix_position;

  assign fix_data = tag_rd_data[fix_way*ENTRY_W+:DATA_W];
  assign fix_position = way_syndrome[fix_way*CHECK_W+:HAM_W];

  bbl_secded_correct #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) correct (
      .data    (fix_data),
      .position(fix_position),
      .enable  (1'b1),
      .data_out(fix_corrected)
  );

  assign fix_entry_tag   = fix_corrected[TAG_W-1:0];
  assign fix_entry_valid = fix_corrected[TAG_W];

  // Log the parity error above a six-bit position, as for a data word
  wire [        CHECK_W-1:0] logged_syndrome;
  wire [`BBL_SYNDROME_W-1:0] logged_position;
  wire [`BBL_SYNDROME_W-1:0] logged_parity;

  assign logged_syndrome = way_syndrome[err_way*CHECK_W+:CHECK_W];
  assign logged_position = {{(`BBL_SYNDROME_W - HAM_W) {1'b0}}, logged_syndrome[HAM_W-1:0]};
  assign logged_parity = {{(`BBL_SYNDROME_W - 1) {1'b0}}, logged_syndrome[HAM_W]} << POSITION_W;
  assign err_syndrome = logged_position | logged_parity;

endmodule
