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

  // Treat the time before the first reset as reset, because a registered
  // reset keeps its power-up value until the first clock edge. The flop that
  // records the first reset starts at zero and is never cleared.
  logic reset_seen_reg = 1'b0;
  logic rst;

  always_ff @(posedge clk) begin
    if (rst_in) begin
      reset_seen_reg <= 1'b1;
    end
  end

  assign rst = rst_in || !reset_seen_reg;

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
