// Ingress slots of one class

`include "bbl_defs.vh"

module bbl_ingress_class #(
    parameter HDR_W  = 72,
    parameter SLOTS  = `BBL_REQ_POOL_CREDITS,
    parameter SLOT_W = $clog2(SLOTS)
) (
    input  wire              clk,
    input  wire              rst,
    input  wire              arrive_valid,
    input  wire [ HDR_W-1:0] arrive_hdr,
    output reg  [SLOT_W-1:0] arrive_slot,
    output wire              head_valid,
    output wire [SLOT_W-1:0] head_slot,
    output wire [ HDR_W-1:0] head_hdr,
    input  wire              pop,
    input  wire              pop_release,
    input  wire              free_valid,
    input  wire [SLOT_W-1:0] free_slot,
    output wire              release_pulse,
    output wire [ SLOTS-1:0] slot_busy
);

  localparam DEBT_W = $clog2(SLOTS + 1);

  reg     [ HDR_W-1:0] hdr_reg     [0:SLOTS-1];
  reg     [ SLOTS-1:0] busy_reg;
  reg     [ SLOTS-1:0] busy_next;
  reg     [DEBT_W-1:0] debt_reg;
  reg     [DEBT_W-1:0] debt_next;

  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker
  wire                 order_ready;
  wire    [DEBT_W-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  integer              index;

  assign slot_busy     = busy_reg;
  assign release_pulse = (debt_reg != {DEBT_W{1'b0}});
  assign head_hdr      = hdr_reg[head_slot];

  // Pick the lowest free slot
  always @* begin
    arrive_slot = {SLOT_W{1'b0}};
    for (index = SLOTS - 1; index >= 0; index = index - 1) begin
      if (!busy_reg[index]) begin
        arrive_slot = index[SLOT_W-1:0];
      end
    end
  end

  // Keep arrival order of waiting slots
  bbl_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(SLOTS)
  ) order_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(arrive_valid),
      .s_data (arrive_slot),
      .s_ready(order_ready),
      .m_valid(head_valid),
      .m_data (head_slot),
      .m_ready(pop),
      .count  (order_count)
  );

  // Track busy slots and owed credit returns
  always @* begin
    busy_next = busy_reg;
    if (pop && pop_release) begin
      busy_next[head_slot] = 1'b0;
    end
    if (free_valid) begin
      busy_next[free_slot] = 1'b0;
    end
    if (arrive_valid) begin
      busy_next[arrive_slot] = 1'b1;
    end
    debt_next = debt_reg + {{(DEBT_W - 1) {1'b0}}, pop && pop_release} +
        {{(DEBT_W - 1) {1'b0}}, free_valid} - {{(DEBT_W - 1) {1'b0}}, release_pulse};
  end

  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= {SLOTS{1'b0}};
      debt_reg <= {DEBT_W{1'b0}};
    end else begin
      busy_reg <= busy_next;
      debt_reg <= debt_next;
    end
  end

  // Store headers
  always @(posedge clk) begin
    if (arrive_valid) begin
      hdr_reg[arrive_slot] <= arrive_hdr;
    end
  end

endmodule
