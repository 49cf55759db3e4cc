// Accelerator cache flush checker

module bbl_acc_flush_sva #(
    parameter SET_W = 6
) (
    input logic       clk,
    input logic       rst_in,
    input logic       start,
    input logic       busy,
    input logic [1:0] state_reg,
    input logic       issued_reg,
    input logic       clean_valid,
    input logic       clean_take,
    input logic       clean_result,
    input logic       wb_empty,
    input logic       pipe_empty
);

  // Hold the checks off until the first reset
  logic rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen()
  );

  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_WALK = 2'd2;

  // A start while busy is ignored by the register block
  start_when_idle :
  assert property (@(posedge clk) disable iff (rst) start |-> !busy);

  start_runs :
  assert property (@(posedge clk) disable iff (rst) start |=> busy);

  // One set operation in flight, answered in the walk
  clean_offered :
  assert property (@(posedge clk) disable iff (rst) clean_take |-> clean_valid);

  clean_answered :
  assert property (@(posedge clk) disable iff (rst) clean_result |->
                   state_reg == ST_WALK && issued_reg);

  // The flush ends only when every write-back is acknowledged
  done_when_acknowledged :
  assert property (@(posedge clk) disable iff (rst) $fell(busy) |-> $past(wb_empty && pipe_empty));

  idle_is_quiet :
  assert property (@(posedge clk) disable iff (rst) state_reg == ST_IDLE |-> !clean_valid);

endmodule

bind bbl_acc_flush bbl_acc_flush_sva #(
    .SET_W(SET_W)
) flush_sva (
    .clk         (clk),
    .rst_in      (rst),
    .start       (start),
    .busy        (busy),
    .state_reg   (state_reg),
    .issued_reg  (issued_reg),
    .clean_valid (clean_valid),
    .clean_take  (clean_take),
    .clean_result(clean_result),
    .wb_empty    (wb_empty),
    .pipe_empty  (pipe_empty)
);
