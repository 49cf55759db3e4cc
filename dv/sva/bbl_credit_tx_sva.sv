// Credit sender checker

module bbl_credit_tx_sva #(
    parameter POOLS    = 1,
    parameter CREDITS  = 4,
    parameter POOL_W   = 1,
    parameter CREDIT_W = 3
) (
    input logic                      clk,
    input logic                      rst_in,
    input logic                      s_valid,
    input logic [        POOL_W-1:0] s_pool,
    input logic                      m_valid,
    input logic                      m_tx_ready,
    input logic [         POOLS-1:0] m_credit,
    input logic                      m_rx_ready,
    input logic                      link_up,
    input logic [POOLS*CREDIT_W-1:0] credits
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

  // Nothing is sent in reset, and the level is low from the cycle after
  quiet_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst_in |-> !m_valid && !link_up);

  level_low_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst_in |=> !m_tx_ready);

  // The partner level is seen one cycle late
  link_needs_partner_level :
  assert property (@(posedge clk) disable iff (rst) link_up |-> $past(m_rx_ready) && m_tx_ready);

  send_needs_link :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> link_up && s_valid);

  pool_in_range :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> s_pool < POOLS);

  genvar pool;
  generate
    for (pool = 0; pool < POOLS; pool = pool + 1) begin : pool_gen
      logic [CREDIT_W-1:0] count;

      assign count = credits[pool*CREDIT_W+:CREDIT_W];

      // Credit held or arriving for every flit sent
      send_needs_credit :
      assert property (@(posedge clk) disable iff (rst)
          m_valid && (s_pool == pool) |-> count != 0 || m_credit[pool]);

      // Counter bounds
      count_bound :
      assert property (@(posedge clk) disable iff (rst) count <= CREDITS);

      no_credit_overflow :
      assert property (@(posedge clk) disable iff (rst)
          link_up && m_credit[pool] |-> count < CREDITS || (m_valid && s_pool == pool));

      down_means_zero :
      assert property (@(posedge clk) disable iff (rst) !link_up |=> count == 0);
    end
  endgenerate

endmodule

bind bbl_credit_tx bbl_credit_tx_sva #(
    .POOLS   (POOLS),
    .CREDITS (CREDITS),
    .POOL_W  (POOL_W),
    .CREDIT_W(CREDIT_W)
) credit_tx_sva (
    .clk       (clk),
    .rst_in    (rst),
    .s_valid   (s_valid),
    .s_pool    (s_pool),
    .m_valid   (m_valid),
    .m_tx_ready(m_tx_ready),
    .m_credit  (m_credit),
    .m_rx_ready(m_rx_ready),
    .link_up   (link_up),
    .credits   (credits)
);
