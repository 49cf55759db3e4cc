// Translation unit skid buffer checker

module bbl_mesi_tu_skid_sva #(
    parameter int WIDTH  = 8,
    parameter int BYPASS = 0
) (
    input logic             clk,
    input logic             rst_in,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic             head_valid_reg,
    input logic             spare_valid_reg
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

  quiet_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst_in |=> !s_ready && !m_valid);

  // The spare entry fills only behind the head, and a full buffer takes nothing
  spare_behind_head :
  assert property (@(posedge clk) disable iff (rst) spare_valid_reg |-> head_valid_reg);

  closed_when_full :
  assert property (@(posedge clk) disable iff (rst) spare_valid_reg |-> !s_ready);

  // A stored item is offered until it is taken
  head_holds :
  assert property (@(posedge clk) disable iff (rst) head_valid_reg && !m_ready |=>
                   m_valid && $stable(
      m_data
  ));

  // Items leave in the order they came, none lost or made up, at most two held
  logic [WIDTH-1:0] held[$];

  always @(posedge clk) begin
    if (rst) begin
      held.delete();
    end else begin
      item_count : assert (held.size() == int'(head_valid_reg) + int'(spare_valid_reg));
      if (s_valid && s_ready) held.push_back(s_data);
      if (m_valid && m_ready) begin
        item_in_order : assert (held.size() != 0 && m_data == held[0]);
        if (held.size() != 0) void'(held.pop_front());
      end
    end
  end

endmodule

bind bbl_mesi_tu_skid bbl_mesi_tu_skid_sva #(
    .WIDTH (WIDTH),
    .BYPASS(BYPASS)
) u_sva (
    .clk            (clk),
    .rst_in         (rst),
    .s_valid        (s_valid),
    .s_ready        (s_ready),
    .s_data         (s_data),
    .m_valid        (m_valid),
    .m_ready        (m_ready),
    .m_data         (m_data),
    .head_valid_reg (head_valid_reg),
    .spare_valid_reg(spare_valid_reg)
);
