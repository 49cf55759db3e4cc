// Single-port RAM wrapper

module bbl_ram_1rw #(
    parameter WIDTH  = 39,
    parameter DEPTH  = 2048,
    /* verilator lint_off UNUSEDPARAM */
    // Read only when the ASAP7 macros are selected
    parameter MACRO  = "fakeram7_2048x39",
    /* verilator lint_on UNUSEDPARAM */
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

`ifdef BBL_ASAP7_MACROS
  localparam FLOP_LIMIT = 4096;
  localparam FLOP_DEPTH = 8;
  localparam USE_MACRO = (WIDTH * DEPTH > FLOP_LIMIT) && (DEPTH > FLOP_DEPTH) && (MACRO != "");
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : macro_gen
      // Tile fakeram7_2048x39 in width and depth
      localparam TILE_W = 39;
      localparam TILE_D = 2048;
      localparam TILE_A = 11;
      localparam COLS = (WIDTH + TILE_W - 1) / TILE_W;
      localparam ROWS = (DEPTH + TILE_D - 1) / TILE_D;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

      /* verilator lint_off UNUSEDSIGNAL */
      // Zero padding covers arrays shallower than one tile; the top bits are spare
      wire [ADDR_W+TILE_A-1:0] addr_pad;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ROW_W-1:0] row;
      wire [COLS*TILE_W-1:0] wdata_pad;
      wire [COLS*TILE_W-1:0] tile_rdata[0:ROWS-1];
      reg [ROW_W-1:0] row_reg;

      assign addr_pad  = {{TILE_A{1'b0}}, addr};
      assign row       = addr_pad[TILE_A+:ROW_W];
      assign wdata_pad = {{(COLS * TILE_W - WIDTH) {1'b0}}, wdata};
      assign rdata     = tile_rdata[row_reg][WIDTH-1:0];

      // Remember the row for the read mux
      always @(posedge clk) begin
        if (en && !we) begin
          row_reg <= row;
        end
      end

      genvar row_index;
      genvar col_index;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : row_gen
        for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : col_gen
          fakeram7_2048x39 macro (
              .clk    (clk),
              .ce_in  (en && (row == row_index)),
              .we_in  (we),
              .addr_in(addr_pad[TILE_A-1:0]),
              .wd_in  (wdata_pad[col_index*TILE_W+:TILE_W]),
              .rd_out (tile_rdata[row_index][col_index*TILE_W+:TILE_W])
          );
        end
      end
    end else begin : flop_gen
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      assign rdata = rdata_reg;

      always @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= wdata;
        end
        if (en && !we) begin
          rdata_reg <= mem[addr];
        end
      end
    end
  endgenerate

endmodule
