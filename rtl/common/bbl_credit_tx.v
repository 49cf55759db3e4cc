// Credit link sender

module bbl_credit_tx #(
    parameter POOLS    = 1,
    parameter CREDITS  = 4,
    parameter POOL_W   = (POOLS > 1) ? $clog2(POOLS) : 1,
    parameter CREDIT_W = $clog2(CREDITS + 1)
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      s_valid,
    input  wire [        POOL_W-1:0] s_pool,
    output wire                      s_ready,
    output wire                      m_valid,
    output wire                      m_tx_ready,
    input  wire [         POOLS-1:0] m_credit,
    input  wire                      m_rx_ready,
    output wire                      link_up,
    output wire [POOLS*CREDIT_W-1:0] credits
);

  localparam POOL_SLOTS = 1 << POOL_W;

  reg                   tx_ready_reg;
  reg                   tx_settled_reg;
  reg                   rx_ready_seen_reg;
  wire [POOL_SLOTS-1:0] has_credit;

  // Count the link up only once the own level has been high for two cycles and
  // the registered partner level is high. A credit sent before the own level
  // last fell can then never be counted.
  assign m_tx_ready = tx_ready_reg;
  assign link_up    = !rst && tx_settled_reg && rx_ready_seen_reg;
  assign s_ready    = link_up && has_credit[s_pool];
  assign m_valid    = s_valid && s_ready;

  always @(posedge clk) begin
    if (rst) begin
      tx_ready_reg      <= 1'b0;
      tx_settled_reg    <= 1'b0;
      rx_ready_seen_reg <= 1'b0;
    end else begin
      tx_ready_reg      <= 1'b1;
      tx_settled_reg    <= tx_ready_reg;
      rx_ready_seen_reg <= m_rx_ready;
    end
  end

  // Count credits per pool
  genvar pool;
  generate
    for (pool = 0; pool < POOLS; pool = pool + 1) begin : pool_gen
      reg  [CREDIT_W-1:0] count_reg;
      reg  [CREDIT_W-1:0] count_next;
      wire                take;

      // Spend a credit in the cycle it arrives
      assign take = m_valid && (s_pool == pool);
      assign has_credit[pool] = (count_reg != {CREDIT_W{1'b0}}) || m_credit[pool];
      assign credits[pool*CREDIT_W+:CREDIT_W] = count_reg;

      always @* begin
        if (!link_up) begin
          count_next = {CREDIT_W{1'b0}};
        end else begin
          count_next = count_reg + m_credit[pool] - take;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          count_reg <= {CREDIT_W{1'b0}};
        end else begin
          count_reg <= count_next;
        end
      end
    end

    // Pad unused pool codes
    if (POOL_SLOTS > POOLS) begin : pad_gen
      assign has_credit[POOL_SLOTS-1:POOLS] = {(POOL_SLOTS - POOLS) {1'b0}};
    end
  endgenerate

endmodule
