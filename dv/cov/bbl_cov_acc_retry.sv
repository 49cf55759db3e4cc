// Accelerator escalation and owner prediction coverage

`ifdef BBL_FCOV
`include "bbl_defs.vh"

module bbl_cov_acc_retry #(
    parameter ENTRIES = 8,
    parameter IDX_W = 3
) (
    input logic                  clk,
    input logic                  rsp_valid,
    input logic [`BBL_MSG_W-1:0] rsp_type,
    input logic [     IDX_W-1:0] rsp_idx,
    input logic                  schedule,
    input logic [     IDX_W-1:0] schedule_idx,
    input logic                  escalate,
    input logic                  limit,
    input logic [   ENTRIES-1:0] write_kind,
    input logic [`BBL_MSG_W-1:0] send_type [0:ENTRIES-1]
);

  typedef enum logic [1:0] {
    OUTCOME_APPLIED,
    OUTCOME_NACKED,
    OUTCOME_RESENT
  } outcome_t;

  covergroup cg_acc_escalation with function sample (logic write);
    cp_escalation: coverpoint write {
      bins read_as_req_odata = {1'b0};
      bins write_as_req_wt = {1'b1};
    }
  endgroup

  covergroup cg_acc_predict with function sample (logic write, outcome_t outcome);
    cp_direction: coverpoint write {
      bins read = {1'b0};
      bins write = {1'b1};
    }
    cp_outcome: coverpoint outcome {
      bins applied = {OUTCOME_APPLIED};
      bins nacked = {OUTCOME_NACKED};
      bins resent = {OUTCOME_RESENT};
    }
    x_direction_outcome: cross cp_direction, cp_outcome;
  endgroup

  cg_acc_escalation escalation_cov = new();
  cg_acc_predict    predict_cov = new();

  function automatic logic predicted(input logic [`BBL_MSG_W-1:0] sent);
    return (sent == `BBL_FWD_REQ_V) || (sent == `BBL_FWD_WTFWD);
  endfunction

  // Sample answers to a predicted forward, and the re-send of its refused words
  always @(posedge clk) begin
    if (rsp_valid && predicted(send_type[rsp_idx])) begin
      if (rsp_type == `BBL_RSP_NACK) predict_cov.sample(send_type[rsp_idx] == `BBL_FWD_WTFWD, OUTCOME_NACKED);
      else if ((rsp_type == `BBL_RSP_V) || (rsp_type == `BBL_RSP_WT)) begin
        predict_cov.sample(send_type[rsp_idx] == `BBL_FWD_WTFWD, OUTCOME_APPLIED);
      end
    end
    if (schedule && predicted(send_type[schedule_idx])) begin
      predict_cov.sample(send_type[schedule_idx] == `BBL_FWD_WTFWD, OUTCOME_RESENT);
    end
    if (schedule && escalate) escalation_cov.sample(1'b0);
    if (schedule && limit && write_kind[schedule_idx]) escalation_cov.sample(1'b1);
  end

endmodule
`endif
