// Accelerator cache arrays

`include "bbl_defs.vh"

module bbl_acc_array #(
    parameter SET_W   = 6,
    parameter WAYS    = 4,
    parameter WAY_W   = 2,
    parameter TAG_W   = `BBL_LINE_ADDR_W - SET_W,
    parameter STATE_W = 4 * `BBL_WORDS,
    parameter LANE_W  = `BBL_WORD_W + 1,
    parameter ROW_W   = LANE_W * `BBL_WORDS
) (
    input  wire                    clk,
    input  wire                    rst,
    // Tag and state read, issued in P0
    input  wire                    rd_en,
    input  wire [       SET_W-1:0] rd_set,
    output reg  [  WAYS*TAG_W-1:0] rd_tags,
    output reg  [WAYS*STATE_W-1:0] rd_states,
    // Tag and state write, P1
    input  wire                    wr_en,
    input  wire [       SET_W-1:0] wr_set,
    input  wire [        WAYS-1:0] wr_ways,
    input  wire [  WAYS*TAG_W-1:0] wr_tags,
    input  wire [WAYS*STATE_W-1:0] wr_states,
    // Replacement bits
    input  wire [       SET_W-1:0] plru_set,
    output wire [        WAYS-2:0] plru_bits,
    input  wire                    touch_en,
    input  wire [       SET_W-1:0] touch_set,
    input  wire [       WAY_W-1:0] touch_way,
    // Data read in P1, data in P2
    input  wire                    data_rd_en,
    input  wire [ SET_W+WAY_W-1:0] data_rd_addr,
    output wire [       ROW_W-1:0] data_rd_row,
    // Data write
    input  wire                    data_wr_en,
    input  wire [ SET_W+WAY_W-1:0] data_wr_addr,
    input  wire [  `BBL_WORDS-1:0] data_wr_mask,
    input  wire [       ROW_W-1:0] data_wr_row
);

  localparam SETS = 1 << SET_W;
  localparam PLRU_W = WAYS - 1;

  wire    [  WAYS*TAG_W-1:0] ram_tags;
  wire    [WAYS*STATE_W-1:0] ram_states;

  reg                        bypass_valid_reg;
  reg     [       SET_W-1:0] bypass_set_reg;
  reg     [        WAYS-1:0] bypass_ways_reg;
  reg     [  WAYS*TAG_W-1:0] bypass_tags_reg;
  reg     [WAYS*STATE_W-1:0] bypass_states_reg;
  reg     [       SET_W-1:0] read_set_reg;

  reg     [      PLRU_W-1:0] plru_reg          [0:SETS-1];
  reg     [      PLRU_W-1:0] plru_next;

  integer                    set_index;
  integer                    way_index;

  bbl_ram_1r1w #(
      .WIDTH  (WAYS * TAG_W),
      .DEPTH  (SETS),
      .WMASK_W(WAYS)
  ) tag_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_set),
      .rd_data(ram_tags),
      .wr_en  (wr_en),
      .wr_addr(wr_set),
      .wr_data(wr_tags),
      .wr_mask(wr_ways)
  );

  bbl_ram_1r1w #(
      .WIDTH  (WAYS * STATE_W),
      .DEPTH  (SETS),
      .WMASK_W(WAYS)
  ) state_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_set),
      .rd_data(ram_states),
      .wr_en  (wr_en),
      .wr_addr(wr_set),
      .wr_data(wr_states),
      .wr_mask(wr_ways)
  );

  bbl_ram_1r1w #(
      .WIDTH  (ROW_W),
      .DEPTH  (SETS * WAYS),
      .WMASK_W(`BBL_WORDS)
  ) data_ram (
      .clk    (clk),
      .rd_en  (data_rd_en),
      .rd_addr(data_rd_addr),
      .rd_data(data_rd_row),
      .wr_en  (data_wr_en),
      .wr_addr(data_wr_addr),
      .wr_data(data_wr_row),
      .wr_mask(data_wr_mask)
  );

  // Remember the write of the read cycle. The RAMs return old data when a
  // read and a write meet on one set, so that write is merged here.
  always @(posedge clk) begin
    if (rst) begin
      bypass_valid_reg <= 1'b0;
    end else begin
      bypass_valid_reg <= wr_en && rd_en && (wr_set == rd_set);
    end
    bypass_set_reg    <= wr_set;
    bypass_ways_reg   <= wr_ways;
    bypass_tags_reg   <= wr_tags;
    bypass_states_reg <= wr_states;
    if (rd_en) begin
      read_set_reg <= rd_set;
    end
  end

  // Merge the bypass per way
  always @* begin
    rd_tags   = ram_tags;
    rd_states = ram_states;
    for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
      if (bypass_valid_reg && (bypass_set_reg == read_set_reg) && bypass_ways_reg[way_index]) begin
        rd_tags[way_index*TAG_W+:TAG_W]       = bypass_tags_reg[way_index*TAG_W+:TAG_W];
        rd_states[way_index*STATE_W+:STATE_W] = bypass_states_reg[way_index*STATE_W+:STATE_W];
      end
    end
  end

  // Point the tree away from the touched way
  assign plru_bits = plru_reg[plru_set];

  always @* begin
    plru_next = plru_reg[touch_set];
    if (touch_way[WAY_W-1]) begin
      plru_next[0] = 1'b0;
      plru_next[2] = ~touch_way[0];
    end else begin
      plru_next[0] = 1'b1;
      plru_next[1] = ~touch_way[0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin
        plru_reg[set_index] <= {PLRU_W{1'b0}};
      end
    end else if (touch_en) begin
      plru_reg[touch_set] <= plru_next;
    end
  end

endmodule
