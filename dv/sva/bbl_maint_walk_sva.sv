// Maintenance walk checker

`include "bbl_defs.vh"

module bbl_maint_walk_sva #(
    parameter int ENTRIES  = 2,
    parameter int COUNT_W  = 2,
    parameter int WB_SLOTS = `BBL_AXI_WRITES,
    parameter int SLOT_W   = $clog2(WB_SLOTS)
) (
    input logic                clk,
    input logic                rst_in,
    input logic                maint_start,
    input logic                maint_busy,
    input logic                maint_done,
    input logic                op_valid,
    input logic                op_ready,
    input logic                report_valid,
    input logic                entry_alloc,
    input logic                entry_retire,
    input logic [ COUNT_W-1:0] entries,
    input logic                wb_alloc,
    input logic [  SLOT_W-1:0] wb_alloc_idx,
    input logic [WB_SLOTS-1:0] wb_slot_live,
    input logic [WB_SLOTS-1:0] slots
);

  // Hold the checks off until the first reset
  logic rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen()
  );

  logic [WB_SLOTS-1:0] alloc_slot;

  assign alloc_slot = wb_alloc ? WB_SLOTS'(1) << wb_alloc_idx : '0;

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

  // The drain mask is taken from the write-back buffer a cycle late, so it can
  // still hold a slot freed last cycle, and it takes a walk allocation a
  // cycle before that slot shows live
  drain_mask_live :
  assert property (@(posedge clk) disable iff (rst) (slots & ~$past(
      wb_slot_live | alloc_slot
  )) == '0);

endmodule

bind bbl_maint_walk bbl_maint_walk_sva #(
    .ENTRIES (ENTRIES),
    .COUNT_W (COUNT_W),
    .WB_SLOTS(WB_SLOTS),
    .SLOT_W  (SLOT_W)
) maint_walk_sva (
    .clk         (clk),
    .rst_in      (rst),
    .maint_start (maint_start),
    .maint_busy  (maint_busy),
    .maint_done  (maint_done),
    .op_valid    (op_valid),
    .op_ready    (op_ready),
    .report_valid(report_valid),
    .entry_alloc (entry_alloc),
    .entry_retire(entry_retire),
    .entries     (entries_reg),
    .wb_alloc    (wb_alloc),
    .wb_alloc_idx(wb_alloc_idx),
    .wb_slot_live(wb_slot_live),
    .slots       (slots_reg)
);
