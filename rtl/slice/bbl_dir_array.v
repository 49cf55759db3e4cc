// Directory array

`include "bbl_defs.vh"

module bbl_dir_array #(
    parameter SETS   = 512,
    parameter WAYS   = 16,
    parameter SET_W  = $clog2(SETS),
    parameter WAY_W  = $clog2(WAYS),
    parameter DATA_W = `BBL_DIR_W
) (
    input wire clk,

    // Error injection into the next write
    input  wire                      inject_armed,
    input  wire                      inject_double,
    input  wire [`BBL_INJ_BIT_W-1:0] inject_bit,
    output wire                      inject_applied,

    // Read of the whole set, then of one way a cycle later
    input  wire                       rd_en,
    input  wire [          SET_W-1:0] rd_set,
    input  wire [          WAY_W-1:0] rd_way,
    output wire [         DATA_W-1:0] rd_entry,
    output wire                       rd_single,
    output wire                       rd_double,
    output wire [`BBL_SYNDROME_W-1:0] rd_syndrome,

    input wire              wr_en,
    input wire [ SET_W-1:0] wr_set,
    input wire [  WAYS-1:0] wr_way_bit,
    input wire [DATA_W-1:0] wr_entry
);

  localparam CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1;
  localparam ENTRY_W = DATA_W + CHECK_W;
  localparam ROW_W = WAYS * ENTRY_W;
  localparam [ENTRY_W-1:0] ONE = {{(ENTRY_W - 1) {1'b0}}, 1'b1};

  wire [CHECK_W-1:0] wr_check;
  wire [CHECK_W-1:0] syndrome;
  wire [ENTRY_W-1:0] rd_word;
  wire [ENTRY_W-1:0] flip_single;
  wire [ENTRY_W-1:0] flip;
  wire [  ROW_W-1:0] row_rd_data;

  bbl_secded_enc #(
      .DATA_W(DATA_W)
  ) encoder (
      .data (wr_entry),
      .check(wr_check)
  );

  // Flip one or two stored bits of the next entry written
  assign flip_single = ONE << inject_bit;
  assign flip = flip_single | (inject_double ? (flip_single << 1) : {ENTRY_W{1'b0}});
  assign inject_applied = inject_armed && wr_en;

  // Keep every way of a set in one row, so that the read address is the set
  // alone and comes from a flop. The way is known only at the end of S1, and
  // it picks the entry from the row in S2. A write comes with its way one-hot.
  bbl_ram_1r1w #(
      .WIDTH  (ROW_W),
      .DEPTH  (SETS),
      .WMASK_W(WAYS)
  ) dir_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_set),
      .rd_data(row_rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_set),
      .wr_data({WAYS{{wr_check, wr_entry} ^ (inject_armed ? flip : {ENTRY_W{1'b0}})}}),
      .wr_mask(wr_way_bit)
  );

  assign rd_word = row_rd_data[rd_way*ENTRY_W+:ENTRY_W];

  bbl_secded_dec #(
      .DATA_W(DATA_W)
  ) decoder (
      .data    (rd_word[DATA_W-1:0]),
      .check   (rd_word[DATA_W+:CHECK_W]),
      .data_out(rd_entry),
      .single  (rd_single),
      .double  (rd_double),
      .syndrome(syndrome)
  );

  // Widen the narrow entry's syndrome, whose parity error sits in a lower bit
  generate
    if (CHECK_W < `BBL_SYNDROME_W) begin : narrow_gen
      assign rd_syndrome = {{(`BBL_SYNDROME_W - CHECK_W) {1'b0}}, syndrome};
    end else begin : full_gen
      assign rd_syndrome = syndrome;
    end
  endgenerate

endmodule
