// Weighted deficit arbiter

`include "bbl_defs.vh"

module bbl_arbiter #(
    parameter REQUESTERS = `BBL_CLASSES,
    parameter WEIGHT_W   = `BBL_WEIGHT_W,
    parameter DEFICIT_W  = WEIGHT_W + 1
) (
    input  wire                           clk,
    input  wire                           rst,
    input  wire [         REQUESTERS-1:0] waiting,
    input  wire [         REQUESTERS-1:0] request,
    input  wire [REQUESTERS*WEIGHT_W-1:0] weights,
    input  wire                           advance,
    output reg  [         REQUESTERS-1:0] grant
);

  localparam [DEFICIT_W-1:0] DEFICIT_ZERO = {DEFICIT_W{1'b0}};
  localparam [DEFICIT_W-1:0] DEFICIT_FLOOR = {1'b1, {(DEFICIT_W - 1) {1'b0}}};

  reg     [ DEFICIT_W-1:0] deficit_reg  [0:REQUESTERS-1];
  reg     [ DEFICIT_W-1:0] deficit_next [0:REQUESTERS-1];
  reg     [ DEFICIT_W-1:0] deficit_round[0:REQUESTERS-1];
  reg     [ DEFICIT_W-1:0] deficit_base [0:REQUESTERS-1];
  reg     [REQUESTERS-1:0] last_reg;
  reg     [REQUESTERS-1:0] last_next;

  reg     [REQUESTERS-1:0] has_deficit;
  reg     [REQUESTERS-1:0] has_weight;
  reg     [REQUESTERS-1:0] funded;
  reg     [REQUESTERS-1:0] weighted;
  reg     [REQUESTERS-1:0] least_debt;
  reg     [REQUESTERS-1:0] pool;
  reg                      refill;

  integer                  index;
  integer                  other;

  // Rotate priority past the last grant
  function [REQUESTERS-1:0] round_robin;
    input [REQUESTERS-1:0] candidates;
    input [REQUESTERS-1:0] last;
    reg [REQUESTERS-1:0] mask_after;
    reg [REQUESTERS-1:0] upper;
    reg [REQUESTERS-1:0] pick;
    reg seen;
    integer bit_index;
    begin
      seen = 1'b0;
      mask_after = {REQUESTERS{1'b0}};
      for (bit_index = 0; bit_index < REQUESTERS; bit_index = bit_index + 1) begin
        mask_after[bit_index] = seen;
        if (last[bit_index]) begin
          seen = 1'b1;
        end
      end
      upper = candidates & mask_after;
      pick = (upper != {REQUESTERS{1'b0}}) ? upper : candidates;
      round_robin = pick & ~(pick - 1'b1);
    end
  endfunction

  // A round ends when no waiting requester has deficit left, and a refill adds
  // the weight to what is left. A grant taken while every funded requester is
  // blocked is charged too, so the debt is repaid in later rounds and the
  // shares do not drift with how often a class is blocked.
  always @* begin
    for (index = 0; index < REQUESTERS; index = index + 1) begin
      has_deficit[index] = !deficit_reg[index][DEFICIT_W-1] && (deficit_reg[index] != DEFICIT_ZERO);
      has_weight[index] = (weights[index*WEIGHT_W+:WEIGHT_W] != {WEIGHT_W{1'b0}});
    end
    refill = ((waiting & has_deficit) == {REQUESTERS{1'b0}});
    for (index = 0; index < REQUESTERS; index = index + 1) begin
      deficit_base[index] = has_deficit[index] ? DEFICIT_ZERO : deficit_reg[index];
      deficit_round[index] = refill ?
          deficit_base[index] + {1'b0, weights[index*WEIGHT_W+:WEIGHT_W]} : deficit_reg[index];
      funded[index] = request[index] && !deficit_round[index][DEFICIT_W-1] &&
          (deficit_round[index] != DEFICIT_ZERO);
    end
    weighted   = request & has_weight;

    // Give an unfunded grant to the class with the least debt, so that the
    // rotation after a funded grant does not favour one class in debt.
    least_debt = weighted;
    for (index = 0; index < REQUESTERS; index = index + 1) begin
      for (other = 0; other < REQUESTERS; other = other + 1) begin
        if (weighted[other] && ($signed(
                deficit_round[other]
            ) > $signed(
                deficit_round[index]
            ))) begin
          least_debt[index] = 1'b0;
        end
      end
    end

    if (funded != {REQUESTERS{1'b0}}) begin
      pool = funded;
    end else if (weighted != {REQUESTERS{1'b0}}) begin
      pool = least_debt;
    end else begin
      pool = request;
    end
    grant = round_robin(pool, last_reg);
  end

  // Charge the grant
  // A class of weight zero is never charged, so that it has no debt when it is
  // given a weight later.
  always @* begin
    last_next = last_reg;
    for (index = 0; index < REQUESTERS; index = index + 1) begin
      deficit_next[index] = deficit_round[index];
      if (advance && grant[index] && has_weight[index] && (deficit_round[index] != DEFICIT_FLOOR)) begin
        deficit_next[index] = deficit_round[index] - 1'b1;
      end
    end
    if (advance && (grant != {REQUESTERS{1'b0}})) begin
      last_next = grant;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (index = 0; index < REQUESTERS; index = index + 1) begin
        deficit_reg[index] <= DEFICIT_ZERO;
      end
      last_reg <= {REQUESTERS{1'b0}};
    end else begin
      for (index = 0; index < REQUESTERS; index = index + 1) begin
        deficit_reg[index] <= deficit_next[index];
      end
      last_reg <= last_next;
    end
  end

endmodule
