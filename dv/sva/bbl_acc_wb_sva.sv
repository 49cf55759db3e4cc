// Accelerator write-back copy checker

module bbl_acc_wb_sva #(
    parameter ENTRIES = 4,
    parameter IDX_W   = 2
) (
    input logic               clk,
    input logic               rst_in,
    input logic [ENTRIES-1:0] valid_reg,
    input logic               alloc_en,
    input logic [  IDX_W-1:0] alloc_idx,
    input logic               ack_en,
    input logic [  IDX_W-1:0] ack_idx,
    input logic               fail_en,
    input logic [  IDX_W-1:0] fail_idx
);

  // Hold the checks off until the first reset
  logic rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen()
  );

  // A copy is made in a free entry and acknowledged once
  alloc_free :
  assert property (@(posedge clk) disable iff (rst) alloc_en |-> !valid_reg[alloc_idx]);

  ack_live :
  assert property (@(posedge clk) disable iff (rst) ack_en |-> valid_reg[ack_idx]);

  // A refused write-back names a live copy, and no FwdWBAck closes it as well
  fail_live :
  assert property (@(posedge clk) disable iff (rst) fail_en |-> valid_reg[fail_idx] &&
                   !(ack_en && ack_idx == fail_idx));

endmodule

bind bbl_acc_wb bbl_acc_wb_sva #(
    .ENTRIES(ENTRIES),
    .IDX_W  (IDX_W)
) wb_sva (
    .clk      (clk),
    .rst_in   (rst),
    .valid_reg(valid_reg),
    .alloc_en (alloc_en),
    .alloc_idx(alloc_idx),
    .ack_en   (ack_en),
    .ack_idx  (ack_idx),
    .fail_en  (fail_en),
    .fail_idx (fail_idx)
);
