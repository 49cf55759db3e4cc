// Two-port RAM wrapper

module bbl_ram_1r1w #(
    parameter WIDTH      = 64,
    parameter DEPTH      = 32,
    parameter WMASK_W    = 1,
    /* verilator lint_off UNUSEDPARAM */
    // Arrays of more bits go to the register files when the macros are selected,
    // unless they are eight entries deep or less
    parameter FLOP_LIMIT = 4096,
    /* verilator lint_on UNUSEDPARAM */
    parameter ADDR_W     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire               clk,
    input  wire               rd_en,
    input  wire [ ADDR_W-1:0] rd_addr,
    output wire [  WIDTH-1:0] rd_data,
    input  wire               wr_en,
    input  wire [ ADDR_W-1:0] wr_addr,
    input  wire [  WIDTH-1:0] wr_data,
    input  wire [WMASK_W-1:0] wr_mask
);

  localparam LANE_W = WIDTH / WMASK_W;
`ifdef BBL_ASAP7_MACROS
  localparam FLOP_DEPTH = 8;
  // A shallow array uses few rows of each file, and a file with its halo
  // takes more floor than the same bits in flops
  localparam USE_MACRO = (WIDTH * DEPTH > FLOP_LIMIT) && (DEPTH > FLOP_DEPTH);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : macro_gen
      // The smallest register file whose depth covers DEPTH is used. Deeper
      // arrays stack 128-entry files, and every width is tiled by columns.
      localparam TILE_D = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
      localparam TILE_W = (TILE_D == 32) ? 46 : 64;
      localparam TILE_A = (TILE_D == 32) ? 5 : (TILE_D == 64) ? 6 : 7;
      localparam COLS = (WIDTH + TILE_W - 1) / TILE_W;
      localparam ROWS = (DEPTH + TILE_D - 1) / TILE_D;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam PAD_W = COLS * TILE_W - WIDTH;

      /* verilator lint_off UNUSEDSIGNAL */
      // Zero padding covers arrays shallower than one tile; the top bits are spare
      wire [ADDR_W+TILE_A-1:0] rd_addr_pad;
      wire [ADDR_W+TILE_A-1:0] wr_addr_pad;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ROW_W-1:0] rd_row;
      wire [ROW_W-1:0] wr_row;
      wire [COLS*TILE_W-1:0] wr_data_pad;
      wire [COLS*TILE_W-1:0] bit_mask_pad;
      wire [COLS*TILE_W-1:0] tile_rdata[0:ROWS-1];
      wire [WIDTH-1:0] bit_mask;
      reg [ROW_W-1:0] rd_row_reg;

      // Expand lane mask to bits
      genvar lane;
      for (lane = 0; lane < WMASK_W; lane = lane + 1) begin : lane_gen
        assign bit_mask[lane*LANE_W+:LANE_W] = {LANE_W{wr_mask[lane]}};
      end

      assign rd_addr_pad  = {{TILE_A{1'b0}}, rd_addr};
      assign wr_addr_pad  = {{TILE_A{1'b0}}, wr_addr};
      assign rd_row       = rd_addr_pad[TILE_A+:ROW_W];
      assign wr_row       = wr_addr_pad[TILE_A+:ROW_W];
      assign wr_data_pad  = {{PAD_W{1'b0}}, wr_data};
      assign bit_mask_pad = {{PAD_W{1'b0}}, bit_mask};
      assign rd_data      = tile_rdata[rd_row_reg][WIDTH-1:0];

      // Remember the row for the read mux
      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_reg <= rd_row;
        end
      end

      genvar row_index;
      genvar col_index;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : row_gen
        for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : col_gen
          wire              tile_rd_en;
          wire              tile_wr_en;
          wire [TILE_W-1:0] tile_wdata;
          wire [TILE_W-1:0] tile_wmask;
          wire [TILE_W-1:0] tile_rdata_col;

          assign tile_rd_en = rd_en && (rd_row == row_index);
          assign tile_wr_en = wr_en && (wr_row == row_index);
          assign tile_wdata = wr_data_pad[col_index*TILE_W+:TILE_W];
          assign tile_wmask = bit_mask_pad[col_index*TILE_W+:TILE_W];
          assign tile_rdata[row_index][col_index*TILE_W+:TILE_W] = tile_rdata_col;

          if (TILE_D == 32) begin : rf32_gen
            fakeregfile_32x46 macro (
                .rclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (rd_addr_pad[TILE_A-1:0]),
                .rdata_out(tile_rdata_col),
                .wclk     (clk),
                .wen_in   (tile_wr_en),
                .waddr_in (wr_addr_pad[TILE_A-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end else if (TILE_D == 64) begin : rf64_gen
            fakeregfile_64x64 macro (
                .rclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (rd_addr_pad[TILE_A-1:0]),
                .rdata_out(tile_rdata_col),
                .wclk     (clk),
                .wen_in   (tile_wr_en),
                .waddr_in (wr_addr_pad[TILE_A-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end else begin : rf128_gen
            fakeregfile_128x64 macro (
                .rclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (rd_addr_pad[TILE_A-1:0]),
                .rdata_out(tile_rdata_col),
                .wclk     (clk),
                .wen_in   (tile_wr_en),
                .waddr_in (wr_addr_pad[TILE_A-1:0]),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end
        end
      end
    end else begin : flop_gen
      reg     [WIDTH-1:0] mem         [0:DEPTH-1];
      reg     [WIDTH-1:0] rd_data_reg;
      integer             lane_index;

      assign rd_data = rd_data_reg;

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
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
