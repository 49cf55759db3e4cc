// Accelerator escalation coverage

`ifdef BBL_FCOV
module bbl_cov_acc_escalation #(
    parameter ENTRIES = 8,
    parameter IDX_W   = 3
) (
    input logic               clk,
    input logic               schedule,
    input logic [  IDX_W-1:0] schedule_idx,
    input logic               escalate,
    input logic               limit,
    input logic [ENTRIES-1:0] write_kind
);

  covergroup cg_acc_escalation with function sample (logic write);
    cp_escalation: coverpoint write {
      bins read_as_req_odata = {1'b0}; bins write_as_req_wt = {1'b1};
    }
  endgroup

  cg_acc_escalation escalation_cov = new();

  // Sample each re-send that the retry limit turns into an escalation
  always @(posedge clk) begin
    if (schedule && escalate) escalation_cov.sample(1'b0);
    if (schedule && limit && write_kind[schedule_idx]) escalation_cov.sample(1'b1);
  end

endmodule
`endif
