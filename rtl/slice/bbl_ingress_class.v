// Ingress slots of one class

`include "bbl_defs.vh"

module bbl_ingress_class #(
    parameter SET_W  = 9,
    parameter SLOTS  = `BBL_REQ_POOL_CREDITS,
    parameter SLOT_W = $clog2(SLOTS)
) (
    input  wire              clk,
    input  wire              rst,
    input  wire              arrive_valid,
    input  wire              arrive_link,
    input  wire [ SET_W-1:0] arrive_set,
    input  wire              arrive_has_slot,
    output reg  [SLOT_W-1:0] arrive_slot,
    input  wire [       1:0] link_free,
    output wire              head_valid,
    output wire [SLOT_W-1:0] head_slot,
    output wire              head_link,
    output wire [ SET_W-1:0] head_set,
    output wire              head_has_slot,
    input  wire              pop,
    input  wire              free_valid,
    input  wire [SLOT_W-1:0] free_slot,
    output wire              release_pulse,
    output wire [ SLOTS-1:0] slot_busy
);

  localparam DEBT_W = $clog2(SLOTS + 1);

  reg     [ SET_W-1:0] set_reg      [0:SLOTS-1];
  reg     [ SLOTS-1:0] has_slot_reg;
  reg     [ SLOTS-1:0] busy_reg;
  reg     [ SLOTS-1:0] busy_next;
  reg     [DEBT_W-1:0] debt_reg;
  reg     [DEBT_W-1:0] debt_next;
  reg                  turn_reg;

  wire    [       1:0] queued;
  wire    [       1:0] ready_link;
  wire    [SLOT_W-1:0] queued_slot  [      0:1];
  wire                 pick;
  wire                 pop_release;

  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker
  wire    [       1:0] order_ready;
  wire    [DEBT_W-1:0] order_count  [      0:1];
  /* verilator lint_on UNUSEDSIGNAL */

  integer              index;
  genvar link;

  assign slot_busy     = busy_reg;
  assign release_pulse = (debt_reg != {DEBT_W{1'b0}});
  assign head_set      = set_reg[head_slot];
  assign head_has_slot = has_slot_reg[head_slot];

  // Pick the lowest free slot
  always @* begin
    arrive_slot = {SLOT_W{1'b0}};
    for (index = SLOTS - 1; index >= 0; index = index - 1) begin
      if (!busy_reg[index]) begin
        arrive_slot = index[SLOT_W-1:0];
      end
    end
  end

  // Keep arrival order per response link
  // An agent's requests all use the link of its parity, so one queue per link
  // keeps each agent's order, and a head held by a full link does not hold the
  // class's requests for the other link.
  generate
    for (link = 0; link < 2; link = link + 1) begin : order_gen
      bbl_fifo #(
          .WIDTH(SLOT_W),
          .DEPTH(SLOTS)
      ) order_fifo (
          .clk    (clk),
          .rst    (rst),
          .s_valid(arrive_valid && (arrive_link == link)),
          .s_data (arrive_slot),
          .s_ready(order_ready[link]),
          .m_valid(queued[link]),
          .m_data (queued_slot[link]),
          .m_ready(pop && (pick == link)),
          .count  (order_count[link])
      );
    end
  endgenerate

  // Offer the head of a link that can take a response
  assign ready_link = queued & link_free;
  assign pick = (ready_link != 2'b00) ? (ready_link[1] && (!ready_link[0] || turn_reg)) :
      (queued[1] && (!queued[0] || turn_reg));
  assign head_valid = (queued != 2'b00);
  assign head_slot = queued_slot[pick];
  assign head_link = pick;

  // A request with write data keeps its slot until its payload is read
  assign pop_release = !head_has_slot;

  // Turn to the other link after a pop
  always @(posedge clk) begin
    if (rst) begin
      turn_reg <= 1'b0;
    end else if (pop) begin
      turn_reg <= !pick;
    end
  end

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

  // Store what selection reads of each request
  always @(posedge clk) begin
    if (arrive_valid) begin
      set_reg[arrive_slot]      <= arrive_set;
      has_slot_reg[arrive_slot] <= arrive_has_slot;
    end
  end

endmodule
