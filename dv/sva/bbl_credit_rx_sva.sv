// Credit receiver checker

module bbl_credit_rx_sva #(
    parameter POOLS   = 1,
    parameter DEPTH   = 4,
    parameter POOL_W  = 1,
    parameter COUNT_W = 3
) (
    input logic              clk,
    input logic              rst_in,
    input logic              s_valid,
    input logic [POOL_W-1:0] s_pool,
    input logic              s_tx_ready,
    input logic              s_rx_ready,
    input logic [ POOLS-1:0] s_credit,
    input logic [ POOLS-1:0] entry_freed,
    input logic              link_up
);

  // Hold the checks off until the first reset
  logic rst;
  logic reset_seen;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen(reset_seen)
  );

  // Level and credits are low from the cycle after reset
  quiet_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst_in |=> !s_rx_ready && s_credit == 0);

  // A flit may land up to two cycles after the own level falls
  arrive_needs_level :
  assert property (@(posedge clk) disable iff (rst) s_valid |-> $past(s_rx_ready, 2));

  // Credits leave only on a live link
  credit_needs_link :
  assert property (@(posedge clk) disable iff (rst) s_credit != 0 |-> $past(link_up));

  pool_in_range :
  assert property (@(posedge clk) disable iff (rst) s_valid |-> s_pool < POOLS);

  // Shadow the buffer and the credits the sender may hold. A flit that lands
  // on a live link must find a credit, held or returned in the same cycle,
  // because the sender may spend a credit in the cycle it arrives. Held
  // credits plus entries in use must never pass DEPTH, so the buffer cannot
  // overrun.
  genvar pool;
  generate
    for (pool = 0; pool < POOLS; pool = pool + 1) begin : pool_gen
      logic             arrive;
      logic [COUNT_W:0] occupancy_reg;
      logic [COUNT_W:0] held_reg;

      assign arrive = s_valid && (s_pool == pool);

      always_ff @(posedge clk) begin
        if (rst) begin
          occupancy_reg <= '0;
          held_reg      <= '0;
        end else begin
          occupancy_reg <= occupancy_reg + arrive - entry_freed[pool];
          if (!link_up) begin
            held_reg <= '0;
          end else begin
            held_reg <= held_reg + s_credit[pool] - (arrive && (held_reg != 0 || s_credit[pool]));
          end
        end
      end

      arrive_needs_credit :
      assert property (@(posedge clk) disable iff (rst)
          arrive && link_up |-> held_reg != 0 || s_credit[pool]);

      free_needs_entry :
      assert property (@(posedge clk) disable iff (rst)
          entry_freed[pool] |-> occupancy_reg != 0 || arrive);

      no_overrun :
      assert property (@(posedge clk) disable iff (rst) held_reg + occupancy_reg <= DEPTH);

      buffer_bound :
      assert property (@(posedge clk) disable iff (rst) occupancy_reg <= DEPTH);
    end
  endgenerate

endmodule

bind bbl_credit_rx bbl_credit_rx_sva #(
    .POOLS  (POOLS),
    .DEPTH  (DEPTH),
    .POOL_W (POOL_W),
    .COUNT_W(COUNT_W)
) credit_rx_sva (
    .clk        (clk),
    .rst_in     (rst),
    .s_valid    (s_valid),
    .s_pool     (s_pool),
    .s_tx_ready (s_tx_ready),
    .s_rx_ready (s_rx_ready),
    .s_credit   (s_credit),
    .entry_freed(entry_freed),
    .link_up    (link_up)
);
