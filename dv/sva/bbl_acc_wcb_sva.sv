// Accelerator write-coalescing buffer checker

module bbl_acc_wcb_sva #(
    parameter ENTRIES = 8,
    parameter IDX_W   = 3
) (
    input logic             clk,
    input logic             rst_in,
    input logic [      1:0] state_reg   [ENTRIES],
    input logic [     33:0] line_reg    [ENTRIES],
    input logic             store_en,
    input logic             store_alloc,
    input logic [IDX_W-1:0] store_idx,
    input logic             flush_take,
    input logic             flush_valid,
    input logic             flush_done,
    input logic             inflight_reg,
    input logic             release_en,
    input logic [IDX_W-1:0] release_idx
);

  // Hold the checks off until the first reset
  logic rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen()
  );

  localparam logic [1:0] ST_FREE = 2'd0;
  localparam logic [1:0] ST_OPEN = 2'd1;
  localparam logic [1:0] ST_FLIGHT = 2'd2;

  // Stores merge only into open entries and allocate only free ones
  store_target :
  assert property (@(posedge clk) disable iff (rst) store_en |->
                   (store_alloc ? state_reg[store_idx] == ST_FREE : state_reg[store_idx] == ST_OPEN));

  // One flush at a time
  flush_offered :
  assert property (@(posedge clk) disable iff (rst) flush_take |-> flush_valid && !inflight_reg);

  flush_answered :
  assert property (@(posedge clk) disable iff (rst) flush_done |-> inflight_reg);

  // An entry is released after its install, or by its own flush when every
  // word was already owned
  release_flight :
  assert property (@(posedge clk) disable iff (rst) release_en |->
                   state_reg[release_idx] == ST_FLIGHT ||
                   (flush_done && state_reg[release_idx] == ST_OPEN));

  genvar entry;
  genvar other;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : entry_gen
      for (other = entry + 1; other < ENTRIES; other = other + 1) begin : other_gen
        one_entry_per_line :
        assert property (@(posedge clk) disable iff (rst)
                         !(state_reg[entry] != ST_FREE && state_reg[other] != ST_FREE &&
                           line_reg[entry] == line_reg[other]));
      end
    end
  endgenerate

endmodule

bind bbl_acc_wcb bbl_acc_wcb_sva #(
    .ENTRIES(ENTRIES),
    .IDX_W  (IDX_W)
) wcb_sva (
    .clk         (clk),
    .rst_in      (rst),
    .state_reg   (state_reg),
    .line_reg    (line_reg),
    .store_en    (store_en),
    .store_alloc (store_alloc),
    .store_idx   (store_idx),
    .flush_take  (flush_take),
    .flush_valid (flush_valid),
    .flush_done  (flush_done),
    .inflight_reg(inflight_reg),
    .release_en  (release_en),
    .release_idx (release_idx)
);
