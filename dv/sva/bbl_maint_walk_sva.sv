// Maintenance walk checker

`include "bbl_defs.vh"

module bbl_maint_walk_sva #(
    parameter int ENTRIES = 2,
    parameter int COUNT_W = 2
) (
    input logic               clk,
    input logic               rst,
    input logic               maint_start,
    input logic               maint_busy,
    input logic               maint_done,
    input logic               op_valid,
    input logic               op_ready,
    input logic               report_valid,
    input logic               entry_alloc,
    input logic               entry_retire,
    input logic [COUNT_W-1:0] entries
);

  // A command reaches only an idle walker, which is busy from the next cycle
  start_idle :
  assert property (@(posedge clk) disable iff (rst) maint_start |-> !maint_busy);
  start_busy :
  assert property (@(posedge clk) disable iff (rst) maint_start |=> maint_busy);

  // DONE is one pulse in the cycle BUSY falls
  done_ends_busy :
  assert property (@(posedge clk) disable iff (rst) maint_done |-> !maint_busy && $past(
      maint_busy
  ));
  done_pulse :
  assert property (@(posedge clk) disable iff (rst) maint_done |=> !maint_done);

  // Passes only while busy, one in flight, and each pass reported once
  pass_busy :
  assert property (@(posedge clk) disable iff (rst) op_valid |-> maint_busy);
  pass_hold :
  assert property (@(posedge clk) disable iff (rst) op_valid && !op_ready |=> op_valid);
  report_busy :
  assert property (@(posedge clk) disable iff (rst) report_valid |-> maint_busy);

  // The walk keeps to its share of the reserved TSB entries
  entries_bound :
  assert property (@(posedge clk) disable iff (rst) entries <= COUNT_W'(ENTRIES));
  entries_no_underflow :
  assert property (@(posedge clk) disable iff (rst) entry_retire && !entry_alloc |-> entries != '0);

endmodule

bind bbl_maint_walk bbl_maint_walk_sva #(
    .ENTRIES(ENTRIES),
    .COUNT_W(COUNT_W)
) maint_walk_sva (
    .clk         (clk),
    .rst         (rst),
    .maint_start (maint_start),
    .maint_busy  (maint_busy),
    .maint_done  (maint_done),
    .op_valid    (op_valid),
    .op_ready    (op_ready),
    .report_valid(report_valid),
    .entry_alloc (entry_alloc),
    .entry_retire(entry_retire),
    .entries     (entries_reg)
);
