// RAM-backed FIFO checker

module bbl_ram_fifo_sva #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter BYPASS  = 1,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_in,
    input logic               s_valid,
    input logic               s_ready,
    input logic               m_valid,
    input logic [  WIDTH-1:0] m_data,
    input logic               m_ready,
    input logic [COUNT_W-1:0] count,
    input logic               head_late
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

  // The head holds while stalled, although the RAM output does not. Without
  // the bypass a head pushed in the cycle before is not shown yet.
  hold_head :
  assert property (@(posedge clk) disable iff (rst)
      m_valid && !m_ready && (BYPASS != 0 || !head_late) |=> m_valid && $stable(
      m_data
  ));

  // Cases worth seeing
  full_c :
  cover property (@(posedge clk) disable iff (rst) count == DEPTH);
  push_pop_empty_c :
  cover property (@(posedge clk) disable iff (rst) push && pop && count == 1);

endmodule

bind bbl_ram_fifo bbl_ram_fifo_sva #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .BYPASS (BYPASS),
    .COUNT_W(COUNT_W)
) ram_fifo_sva (
    .clk      (clk),
    .rst_in   (rst),
    .s_valid  (s_valid),
    .s_ready  (s_ready),
    .m_valid  (m_valid),
    .m_data   (m_data),
    .m_ready  (m_ready),
    .count    (count),
    .head_late(head_late_reg)
);
