// Accelerator datapath queue checker

module bbl_acc_dpq_sva #(
    parameter ENTRIES = 8,
    parameter IDX_W   = 3
) (
    input logic             clk,
    input logic             rst_in,
    input logic [  IDX_W:0] head_reg,
    input logic [  IDX_W:0] issue_reg,
    input logic [  IDX_W:0] tail_reg,
    input logic             s_dp_valid,
    input logic             s_dp_ready,
    input logic             issue_take,
    input logic             issue_valid,
    input logic             result_valid,
    input logic [IDX_W-1:0] result_idx,
    input logic             complete_valid,
    input logic [IDX_W-1:0] complete_idx,
    input logic             m_dp_valid
);

  // Hold the checks off until the first reset
  logic rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen()
  );

  logic [IDX_W:0] used;
  logic [IDX_W:0] issued;
  logic [IDX_W:0] result_offset;
  logic [IDX_W:0] complete_offset;

  assign used            = tail_reg - head_reg;
  assign issued          = issue_reg - head_reg;
  assign result_offset   = {1'b0, result_idx - head_reg[IDX_W-1:0]};
  assign complete_offset = {1'b0, complete_idx - head_reg[IDX_W-1:0]};

  // Pointers stay ordered head, issue, tail
  pointers_ordered :
  assert property (@(posedge clk) disable iff (rst) used <= ENTRIES && issued <= used);

  ready_only_with_room :
  assert property (@(posedge clk) disable iff (rst) s_dp_ready |-> used < ENTRIES);

  take_offered :
  assert property (@(posedge clk) disable iff (rst) issue_take |-> issue_valid);

  // Results and completions name entries that are in the queue
  result_in_queue :
  assert property (@(posedge clk) disable iff (rst) result_valid |-> result_offset < used);

  complete_in_queue :
  assert property (@(posedge clk) disable iff (rst) complete_valid |-> complete_offset < used);

  // Completions follow requests
  completion_follows_request :
  assert property (@(posedge clk) disable iff (rst) m_dp_valid |-> $past(used) != 0);

endmodule

bind bbl_acc_dpq bbl_acc_dpq_sva #(
    .ENTRIES(ENTRIES),
    .IDX_W  (IDX_W)
) dpq_sva (
    .clk           (clk),
    .rst_in        (rst),
    .head_reg      (head_reg),
    .issue_reg     (issue_reg),
    .tail_reg      (tail_reg),
    .s_dp_valid    (s_dp_valid),
    .s_dp_ready    (s_dp_ready),
    .issue_take    (issue_take),
    .issue_valid   (issue_valid),
    .result_valid  (result_valid),
    .result_idx    (result_idx),
    .complete_valid(complete_valid),
    .complete_idx  (complete_idx),
    .m_dp_valid    (m_dp_valid)
);
