// FIFO checker

module bbl_fifo_sva #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_in,
    input logic               s_valid,
    input logic               s_ready,
    input logic               m_valid,
    input logic               m_ready,
    input logic [COUNT_W-1:0] count
);

  // Hold the checks off until the first reset
  logic rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen()
  );

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // Count bounds
  count_bound :
  assert property (@(posedge clk) disable iff (rst) count <= DEPTH);

  full_no_ready :
  assert property (@(posedge clk) disable iff (rst) (count == DEPTH) |-> !s_ready);

  empty_no_valid :
  assert property (@(posedge clk) disable iff (rst) (count == 0) |-> !m_valid);

  // Count follows pushes and pops
  count_step :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> count == $past(
      count
  ) + $past(
      push
  ) - $past(
      pop
  ));

  // Output holds while stalled
  hold_data :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid);

endmodule

bind bbl_fifo bbl_fifo_sva #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) fifo_sva (
    .clk    (clk),
    .rst_in (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .count  (count)
);
