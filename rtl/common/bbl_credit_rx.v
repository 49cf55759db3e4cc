// Credit link receiver

module bbl_credit_rx #(
    parameter POOLS   = 1,
    parameter DEPTH   = 4,
    parameter POOL_W  = (POOLS > 1) ? $clog2(POOLS) : 1,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire              clk,
    input  wire              rst,
    input  wire              s_valid,
    input  wire [POOL_W-1:0] s_pool,
    input  wire              s_tx_ready,
    output wire              s_rx_ready,
    output wire [ POOLS-1:0] s_credit,
    input  wire [ POOLS-1:0] entry_freed,
    output wire              link_up
);

  localparam [COUNT_W-1:0] COUNT_DEPTH = DEPTH;

  reg rx_ready_reg;
  reg rx_settled_reg;
  reg tx_ready_seen_reg;

  // Count the link up only once the own level has been high for two cycles.
  // The sender registers this level, so a flit can still arrive in the two
  // cycles after it falls, and those flits must land while the free places
  // are being recounted.
  assign s_rx_ready = rx_ready_reg;
  assign link_up    = !rst && rx_settled_reg && tx_ready_seen_reg;

  always @(posedge clk) begin
    if (rst) begin
      rx_ready_reg      <= 1'b0;
      rx_settled_reg    <= 1'b0;
      tx_ready_seen_reg <= 1'b0;
    end else begin
      rx_ready_reg      <= 1'b1;
      rx_settled_reg    <= rx_ready_reg;
      tx_ready_seen_reg <= s_tx_ready;
    end
  end

  // Track occupancy and owed credits per pool
  genvar pool;
  generate
    for (pool = 0; pool < POOLS; pool = pool + 1) begin : pool_gen
      reg  [COUNT_W-1:0] occupancy_reg;
      reg  [COUNT_W-1:0] occupancy_next;
      reg  [COUNT_W-1:0] owed_reg;
      reg  [COUNT_W-1:0] owed_next;
      reg                credit_reg;
      wire               arrive;
      wire               issue;

      // Return a freed place in the cycle it frees
      assign arrive = s_valid && (s_pool == pool);
      assign issue = link_up && ((owed_reg != {COUNT_W{1'b0}}) || entry_freed[pool]);
      assign s_credit[pool] = credit_reg;

      always @* begin
        occupancy_next = occupancy_reg + arrive - entry_freed[pool];
        if (link_up) begin
          owed_next = owed_reg + entry_freed[pool] - issue;
        end else begin
          owed_next = COUNT_DEPTH - occupancy_next;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          occupancy_reg <= {COUNT_W{1'b0}};
          owed_reg      <= COUNT_DEPTH;
          credit_reg    <= 1'b0;
        end else begin
          occupancy_reg <= occupancy_next;
          owed_reg      <= owed_next;
          credit_reg    <= issue;
        end
      end
    end
  endgenerate

endmodule
