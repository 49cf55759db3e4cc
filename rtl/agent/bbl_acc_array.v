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
    // Tag and state write of a whole set, P1
    input  wire                    wr_en,
    input  wire [       SET_W-1:0] wr_set,
    input  wire [  WAYS*TAG_W-1:0] wr_tags,
    input  wire [WAYS*STATE_W-1:0] wr_states,
    // Replacement bits
    input  wire [       SET_W-1:0] plru_set,
    output wire [        WAYS-2:0] plru_bits,
    input  wire                    touch_en,
    input  wire [       SET_W-1:0] touch_set,
    input  wire [       WAY_W-1:0] touch_way,
    // Data read in P1, row in P2
    input  wire                    data_rd_en,
    input  wire [ SET_W+WAY_W-1:0] data_rd_addr,
    output reg  [       ROW_W-1:0] data_rd_row,
    // Data write, carried out in the next cycle
    input  wire                    data_wr_en,
    input  wire [ SET_W+WAY_W-1:0] data_wr_addr,
    input  wire [  `BBL_WORDS-1:0] data_wr_mask,
    input  wire [       ROW_W-1:0] data_wr_row
);

  localparam SETS = 1 << SET_W;
  localparam PLRU_W = WAYS - 1;

  wire    [  WAYS*TAG_W-1:0] ram_tags;
  wire    [WAYS*STATE_W-1:0] ram_states;
  wire    [       ROW_W-1:0] ram_row;

  // Tag and state bypass
  reg                        bypass_valid_reg;
  reg     [       SET_W-1:0] bypass_set_reg;
  reg     [  WAYS*TAG_W-1:0] bypass_tags_reg;
  reg     [WAYS*STATE_W-1:0] bypass_states_reg;
  reg     [       SET_W-1:0] read_set_reg;

  // Registered data write and the part of it that a read must see
  reg                        write_valid_reg;
  reg     [ SET_W+WAY_W-1:0] write_addr_reg;
  reg     [  `BBL_WORDS-1:0] write_mask_reg;
  reg     [       ROW_W-1:0] write_row_reg;
  reg     [  `BBL_WORDS-1:0] merge_mask_reg;

  reg     [      PLRU_W-1:0] plru_reg          [0:SETS-1];
  reg     [      PLRU_W-1:0] plru_next;

  integer                    set_index;
  integer                    lane_index;

  // Whole sets are written, so the tag and state RAMs need no write mask
  bbl_ram_1r1w #(
      .WIDTH  (WAYS * TAG_W),
      .DEPTH  (SETS),
      .WMASK_W(1)
  ) tag_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_set),
      .rd_data(ram_tags),
      .wr_en  (wr_en),
      .wr_addr(wr_set),
      .wr_data(wr_tags),
      .wr_mask(1'b1)
  );

  bbl_ram_1r1w #(
      .WIDTH  (WAYS * STATE_W),
      .DEPTH  (SETS),
      .WMASK_W(1)
  ) state_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_set),
      .rd_data(ram_states),
      .wr_en  (wr_en),
      .wr_addr(wr_set),
      .wr_data(wr_states),
      .wr_mask(1'b1)
  );

  bbl_ram_1r1w #(
      .WIDTH  (ROW_W),
      .DEPTH  (SETS * WAYS),
      .WMASK_W(`BBL_WORDS)
  ) data_ram (
      .clk    (clk),
      .rd_en  (data_rd_en),
      .rd_addr(data_rd_addr),
      .rd_data(ram_row),
      .wr_en  (write_valid_reg),
      .wr_addr(write_addr_reg),
      .wr_data(write_row_reg),
      .wr_mask(write_mask_reg)
  );

  // Remember the tag and state write of the read cycle. The RAMs return old
  // data when a read and a write meet on one set, so that write is used.
  always @(posedge clk) begin
    if (rst) begin
      bypass_valid_reg <= 1'b0;
    end else begin
      bypass_valid_reg <= wr_en && rd_en && (wr_set == rd_set);
    end
    bypass_set_reg    <= wr_set;
    bypass_tags_reg   <= wr_tags;
    bypass_states_reg <= wr_states;
    if (rd_en) begin
      read_set_reg <= rd_set;
    end
  end

  always @* begin
    if (bypass_valid_reg && (bypass_set_reg == read_set_reg)) begin
      rd_tags   = bypass_tags_reg;
      rd_states = bypass_states_reg;
    end else begin
      rd_tags   = ram_tags;
      rd_states = ram_states;
    end
  end

  // Register the data write, so that the wide mask fans out from flops, and
  // merge it into a read of the same row in the cycle it is written. A read
  // never comes with a new write, so the row register still holds that write
  // when the read data is used.
  always @(posedge clk) begin
    if (rst) begin
      write_valid_reg <= 1'b0;
      merge_mask_reg  <= {`BBL_WORDS{1'b0}};
    end else begin
      write_valid_reg <= data_wr_en;
      if (data_rd_en) begin
        merge_mask_reg <= (write_valid_reg && write_addr_reg == data_rd_addr) ?
            write_mask_reg : {`BBL_WORDS{1'b0}};
      end
    end
    write_addr_reg <= data_wr_addr;
    write_mask_reg <= data_wr_mask;
    if (data_wr_en) begin
      write_row_reg <= data_wr_row;
    end
  end

  always @* begin
    for (lane_index = 0; lane_index < `BBL_WORDS; lane_index = lane_index + 1) begin
      data_rd_row[lane_index*LANE_W+:LANE_W] = merge_mask_reg[lane_index] ?
          write_row_reg[lane_index*LANE_W+:LANE_W] : ram_row[lane_index*LANE_W+:LANE_W];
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
