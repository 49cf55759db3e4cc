// Accelerator forward queue checker

module bbl_acc_fwd_sva #(
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_in,
    input logic               fwd_valid,
    input logic               pop,
    input logic [COUNT_W-1:0] count,
    input logic               take,
    input logic               cand_valid,
    input logic               inflight_reg,
    input logic               result_valid,
    input logic               result_accept,
    input logic               result_defer
);

  // Hold the checks off until the first reset
  logic rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen()
  );

  // Credits keep the queue from overrunning
  room_on_arrival :
  assert property (@(posedge clk) disable iff (rst) fwd_valid |-> count < DEPTH);

  pop_needs_entry :
  assert property (@(posedge clk) disable iff (rst) pop |-> count != 0);

  // One forward in the pipeline at a time
  take_offered :
  assert property (@(posedge clk) disable iff (rst) take |-> cand_valid && !inflight_reg);

  result_for_inflight :
  assert property (@(posedge clk) disable iff (rst) result_valid |-> inflight_reg);

  one_outcome :
  assert property (@(posedge clk) disable iff (rst) !(result_accept && result_defer));

  // A forward taken into P1 is decided in the next cycle
  decided_next :
  assert property (@(posedge clk) disable iff (rst) take |=> result_valid);

endmodule

bind bbl_acc_fwd bbl_acc_fwd_sva #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) fwd_sva (
    .clk          (clk),
    .rst_in       (rst),
    .fwd_valid    (fwd_valid),
    .pop          (pop),
    .count        (count),
    .take         (take),
    .cand_valid   (cand_valid),
    .inflight_reg (inflight_reg),
    .result_valid (result_valid),
    .result_accept(result_accept),
    .result_defer (result_defer)
);
