// Accelerator cache array checker

`include "bbl_defs.vh"

module bbl_acc_array_sva #(
    parameter SET_W   = 6,
    parameter WAYS    = 4,
    parameter WAY_W   = 2,
    parameter STATE_W = 4 * `BBL_WORDS
) (
    input logic                    clk,
    input logic                    rst_in,
    input logic                    rd_en,
    input logic                    data_rd_en,
    input logic                    data_wr_en,
    input logic [       SET_W-1:0] read_set,
    input logic [WAYS*STATE_W-1:0] rd_states,
    input logic [       SET_W-1:0] plru_set,
    input logic                    touch_en,
    input logic [       SET_W-1:0] touch_set,
    input logic [       WAY_W-1:0] touch_way
);

  // Hold the checks off until the first reset
  logic rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen()
  );

  localparam SETS = 1 << SET_W;

  // Record the replacement bits written since reset
  logic [WAYS-2:0] written_reg   [SETS];
  logic            read_valid_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int set = 0; set < SETS; set++) begin
        written_reg[set] <= '0;
      end
      read_valid_reg <= 1'b0;
    end else begin
      if (touch_en) begin
        written_reg[touch_set] <= written_reg[touch_set] | (touch_way[WAY_W-1] ? 3'b101 : 3'b011);
      end
      read_valid_reg <= rd_en;
    end
  end

  // Find the bits that a victim choice over these states can read
  logic [WAYS-1:0] used;
  logic [WAYS-2:0] needed;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      used[way] = (rd_states[way*STATE_W+:STATE_W] != '0);
    end
    needed = {used[3] || used[2], used[1] || used[0], used != '0};
  end

  // The reset value of the replacement bits is never read. A way gets state
  // only from a fill, which touches the way, so the root and the pair bit of
  // every way holding state were written since reset. Check only the cycle
  // after a read, because a RAM macro returns garbage after an idle cycle.
  replacement_written :
  assert property (@(posedge clk) disable iff (rst)
      read_valid_reg && (plru_set == read_set) |-> ((needed & ~written_reg[plru_set]) == '0));

  // A data read never comes with a new write, so the write register still
  // holds the row that the read merges in the next cycle
  read_without_write :
  assert property (@(posedge clk) disable iff (rst) data_rd_en |-> !data_wr_en);

endmodule

bind bbl_acc_array bbl_acc_array_sva #(
    .SET_W  (SET_W),
    .WAYS   (WAYS),
    .WAY_W  (WAY_W),
    .STATE_W(STATE_W)
) array_sva (
    .clk       (clk),
    .rst_in    (rst),
    .rd_en     (rd_en),
    .data_rd_en(data_rd_en),
    .data_wr_en(data_wr_en),
    .read_set  (read_set_reg),
    .rd_states (rd_states),
    .plru_set  (plru_set),
    .touch_en  (touch_en),
    .touch_set (touch_set),
    .touch_way (touch_way)
);
