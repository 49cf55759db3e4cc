// Accelerator response queue checker

`include "bbl_defs.vh"

module bbl_acc_rspq_sva (
    input logic                        clk,
    input logic                        rst_in,
    input logic                        job_valid,
    input logic                        job_ready,
    input logic                        m_rsp_valid,
    input logic [                 3:0] current,
    input logic [                 3:0] needed,
    input logic                        head_valid,
    input logic                        load
);

  // Hold the checks off until the first reset
  logic rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen()
  );

  // Jobs are pushed only with room reserved
  job_fits :
  assert property (@(posedge clk) disable iff (rst) job_valid |-> job_ready);

  // A flit is staged only for a job that needs it
  flit_needed :
  assert property (@(posedge clk) disable iff (rst) load |-> head_valid && $onehot(
      current
  ) && (current & needed) == current);

  // A flit leaves in the cycle after its credit was spent, and only then
  sent_after_load :
  assert property (@(posedge clk) disable iff (rst) load |=> m_rsp_valid);

  no_flit_without_load :
  assert property (@(posedge clk) disable iff (rst) !load |=> !m_rsp_valid);

endmodule

bind bbl_acc_rspq bbl_acc_rspq_sva rspq_sva (
    .clk           (clk),
    .rst_in        (rst),
    .job_valid     (job_valid),
    .job_ready     (job_ready),
    .m_rsp_valid   (m_rsp_valid),
    .current       (current),
    .needed        (needed),
    .head_valid    (head_valid),
    .load          (load)
);
