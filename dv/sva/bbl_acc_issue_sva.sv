// Accelerator pipeline issue checker

module bbl_acc_issue_sva (
    input logic clk,
    input logic rst_in,
    input logic walk_take,
    input logic install_take,
    input logic forward_take,
    input logic resend_take,
    input logic flush_take,
    input logic clean_take,
    input logic dp_take,
    input logic bubble
);

  // Hold the checks off until the first reset
  logic rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen()
  );

  // One operation per cycle, none behind a P2 data write
  one_take :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {walk_take, install_take, forward_take, resend_take, flush_take, clean_take, dp_take}
  ));

  bubble_respected :
  assert property (@(posedge clk) disable iff (rst) bubble |->
                   !(walk_take || install_take || forward_take || resend_take || flush_take ||
                     clean_take || dp_take));

endmodule

bind bbl_acc_issue bbl_acc_issue_sva issue_sva (
    .clk         (clk),
    .rst_in      (rst),
    .walk_take   (walk_take),
    .install_take(install_take),
    .forward_take(forward_take),
    .resend_take (resend_take),
    .flush_take  (flush_take),
    .clean_take  (clean_take),
    .dp_take     (dp_take),
    .bubble      (bubble)
);
