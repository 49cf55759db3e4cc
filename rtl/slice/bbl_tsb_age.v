// TSB age matrix

module bbl_tsb_age #(
    parameter ENTRIES = 32,
    parameter QUERIES = 1
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire [        ENTRIES-1:0] touch,
    input  wire [QUERIES*ENTRIES-1:0] query,
    output wire [QUERIES*ENTRIES-1:0] oldest
);

  // One bit per pair (i < j), set when i is older than j
  localparam PAIRS = ENTRIES * (ENTRIES - 1) / 2;

  reg     [PAIRS-1:0] pair_reg;
  reg     [PAIRS-1:0] pair_next;
  integer             touch_row;
  integer             touch_col;
  integer             touch_pair;

  // Make a touched entry the youngest
  always @* begin
    pair_next  = pair_reg;
    touch_pair = 0;
    for (touch_row = 0; touch_row < ENTRIES; touch_row = touch_row + 1) begin
      for (touch_col = touch_row + 1; touch_col < ENTRIES; touch_col = touch_col + 1) begin
        if (touch[touch_col]) begin
          pair_next[touch_pair] = 1'b1;
        end else if (touch[touch_row]) begin
          pair_next[touch_pair] = 1'b0;
        end
        touch_pair = touch_pair + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pair_reg <= {PAIRS{1'b0}};
    end else begin
      pair_reg <= pair_next;
    end
  end

  // Column of the matrix for each member, set where another entry is older
  wire [ENTRIES*ENTRIES-1:0] older_than;

  genvar member;
  genvar other;
  genvar sel;
  generate
    for (member = 0; member < ENTRIES; member = member + 1) begin : g_member
      for (other = 0; other < ENTRIES; other = other + 1) begin : g_other
        if (other < member) begin : g_below
          assign older_than[member*ENTRIES+other] =
              pair_reg[other*(2*ENTRIES-other-1)/2+member-other-1];
        end else if (other > member) begin : g_above
          assign older_than[member*ENTRIES+other] =
              !pair_reg[member*(2*ENTRIES-member-1)/2+other-member-1];
        end else begin : g_self
          assign older_than[member*ENTRIES+other] = 1'b0;
        end
      end
    end

    // Keep the member that no other member is older than
    for (sel = 0; sel < QUERIES; sel = sel + 1) begin : g_query
      for (member = 0; member < ENTRIES; member = member + 1) begin : g_pick
        assign oldest[sel*ENTRIES+member] = query[sel*ENTRIES+member] &&
            !(|(query[sel*ENTRIES+:ENTRIES] & older_than[member*ENTRIES+:ENTRIES]));
      end
    end
  endgenerate

endmodule
