// Accelerator request queue checker

`include "bbl_defs.vh"

module bbl_acc_reqq_sva (
    input logic                       clk,
    input logic                       rst,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic                       head_pop,
    input logic                       fetch_valid_reg,
    input logic                       fetch_move,
    input logic                       send_valid_reg,
    input logic                       m_req_valid,
    input logic [`BBL_REQ_FLIT_W-1:0] m_req_flit
);

  // Headers are pushed only with room reserved in P1
  push_fits :
  assert property (@(posedge clk) disable iff (rst) s_valid |-> s_ready);

  quiet_in_reset :
  assert property (@(posedge clk) rst |-> !m_req_valid);

  // The fetch stage keeps its header until the send stage takes it
  fetch_filled :
  assert property (@(posedge clk) disable iff (rst) head_pop |=> fetch_valid_reg);

  fetch_holds :
  assert property (@(posedge clk) disable iff (rst) fetch_valid_reg && !fetch_move |=>
                   fetch_valid_reg);

  // The send stage holds its flit until the link takes it
  stage_holds :
  assert property (@(posedge clk) disable iff (rst) send_valid_reg && !m_req_valid |=>
                   send_valid_reg && $stable(
      m_req_flit
  ));

  sent_from_stage :
  assert property (@(posedge clk) disable iff (rst) m_req_valid |-> send_valid_reg);

endmodule

bind bbl_acc_reqq bbl_acc_reqq_sva reqq_sva (
    .clk            (clk),
    .rst            (rst),
    .s_valid        (s_valid),
    .s_ready        (s_ready),
    .head_pop       (head_pop),
    .fetch_valid_reg(fetch_valid_reg),
    .fetch_move     (fetch_move),
    .send_valid_reg (send_valid_reg),
    .m_req_valid    (m_req_valid),
    .m_req_flit     (m_req_flit)
);
