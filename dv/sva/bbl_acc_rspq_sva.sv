// Accelerator response queue checker

`include "bbl_defs.vh"

module bbl_acc_rspq_sva (
    input logic                        clk,
    input logic                        rst,
    input logic                        job_valid,
    input logic                        job_ready,
    input logic                        m_rsp_valid,
    input logic [                 3:0] current,
    input logic [                 3:0] needed,
    input logic                        head_valid,
    input logic                        load,
    input logic                        send_valid_reg,
    input logic [`BBL_HALF_FLIT_W-1:0] m_rsp_flit
);

  // Jobs are pushed only with room reserved
  job_fits :
  assert property (@(posedge clk) disable iff (rst) job_valid |-> job_ready);

  // A flit is staged only for a job that needs it
  flit_needed :
  assert property (@(posedge clk) disable iff (rst) load |-> head_valid && $onehot(
      current
  ) && (current & needed) == current);

  // The send stage holds its flit until the link takes it
  stage_holds :
  assert property (@(posedge clk) disable iff (rst) send_valid_reg && !m_rsp_valid |=>
                   send_valid_reg && $stable(m_rsp_flit));

  sent_from_stage :
  assert property (@(posedge clk) disable iff (rst) m_rsp_valid |-> send_valid_reg);

endmodule

bind bbl_acc_rspq bbl_acc_rspq_sva rspq_sva (
    .clk           (clk),
    .rst           (rst),
    .job_valid     (job_valid),
    .job_ready     (job_ready),
    .m_rsp_valid   (m_rsp_valid),
    .current       (current),
    .needed        (needed),
    .head_valid    (head_valid),
    .load          (load),
    .send_valid_reg(send_valid_reg),
    .m_rsp_flit    (m_rsp_flit)
);
