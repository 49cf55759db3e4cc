// Accelerator lookup checker

module bbl_acc_lookup_sva #(
    parameter WAYS = 4
) (
    input logic            clk,
    input logic            rst_in,
    input logic            p1_valid,
    input logic [     2:0] p1_kind,
    input logic [WAYS-1:0] hit_ways,
    input logic            install_done,
    input logic            install_reject,
    input logic            fwd_accept,
    input logic            fwd_defer,
    input logic            dp_reject,
    input logic            dp_wait,
    input logic            alloc_en,
    input logic            store_en
);

  // Hold the checks off until the first reset
  logic rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen()
  );

  localparam logic [2:0] KIND_WALK = 3'd4;

  // A line sits in at most one way
  line_in_one_way :
  assert property (@(posedge clk) disable iff (rst) p1_valid && p1_kind != KIND_WALK |-> $onehot0(
      hit_ways
  ));

  one_install_outcome :
  assert property (@(posedge clk) disable iff (rst) !(install_done && install_reject));

  one_forward_outcome :
  assert property (@(posedge clk) disable iff (rst) !(fwd_accept && fwd_defer));

  // A rejected request changes nothing
  reject_is_clean :
  assert property (@(posedge clk) disable iff (rst) dp_reject |-> !dp_wait && !alloc_en && !store_en);

endmodule

bind bbl_acc_lookup bbl_acc_lookup_sva #(
    .WAYS(WAYS)
) lookup_sva (
    .clk           (clk),
    .rst_in        (rst),
    .p1_valid      (p1_valid),
    .p1_kind       (p1_kind),
    .hit_ways      (hit_ways),
    .install_done  (install_done),
    .install_reject(install_reject),
    .fwd_accept    (fwd_accept),
    .fwd_defer     (fwd_defer),
    .dp_reject     (dp_reject),
    .dp_wait       (dp_wait),
    .alloc_en      (alloc_en),
    .store_en      (store_en)
);
