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

  // Hold the level low for the whole reset, including its first cycle, so that
  // no flit is taken while the consumer's buffer is being cleared.
  assign s_rx_ready = rx_ready_reg && !rst;
  assign link_up    = s_tx_ready && s_rx_ready;

  always @(posedge clk) begin
    if (rst) begin
      rx_ready_reg <= 1'b0;
    end else begin
      rx_ready_reg <= 1'b1;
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
      wire               arrive;

      assign arrive = s_valid && (s_pool == pool);
      assign s_credit[pool] = link_up && (owed_reg != {COUNT_W{1'b0}});

      always @* begin
        occupancy_next = occupancy_reg + arrive - entry_freed[pool];
        if (link_up) begin
          owed_next = owed_reg - s_credit[pool] + entry_freed[pool];
        end else begin
          owed_next = COUNT_DEPTH - occupancy_next;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          occupancy_reg <= {COUNT_W{1'b0}};
          owed_reg      <= COUNT_DEPTH;
        end else begin
          occupancy_reg <= occupancy_next;
          owed_reg      <= owed_next;
        end
      end
    end
  endgenerate

endmodule
