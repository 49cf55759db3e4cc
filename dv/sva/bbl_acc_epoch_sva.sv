// Accelerator epoch checker

module bbl_acc_epoch_sva #(
    parameter EPOCH_W = 3
) (
    input logic               clk,
    input logic               rst_in,
    input logic [EPOCH_W-1:0] epoch_reg,
    input logic               acquire_grant,
    input logic               flip,
    input logic               sweep_reg,
    input logic               init_reg,
    input logic               walk_take,
    input logic               walk_valid
);

  // Hold the checks off until the first reset
  logic rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen()
  );

  // The epoch moves by one step, only on a granted acquire
  epoch_steps :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> epoch_reg == $past(
      epoch_reg
  ) + $past(
      acquire_grant
  ));

  // A value is reused only after the sweep that clears it
  flip_after_sweep :
  assert property (@(posedge clk) disable iff (rst) acquire_grant && flip |-> !sweep_reg);

  no_acquire_in_init :
  assert property (@(posedge clk) disable iff (rst) acquire_grant |-> !init_reg);

  walk_offered :
  assert property (@(posedge clk) disable iff (rst) walk_take |-> walk_valid);

endmodule

bind bbl_acc_epoch bbl_acc_epoch_sva #(
    .EPOCH_W(EPOCH_W)
) epoch_sva (
    .clk          (clk),
    .rst_in       (rst),
    .epoch_reg    (epoch_reg),
    .acquire_grant(acquire_grant),
    .flip         (flip),
    .sweep_reg    (sweep_reg),
    .init_reg     (init_reg),
    .walk_take    (walk_take),
    .walk_valid   (walk_valid)
);
