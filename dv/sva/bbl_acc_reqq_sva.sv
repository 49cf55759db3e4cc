// Accelerator request queue checker

`include "bbl_defs.vh"

module bbl_acc_reqq_sva (
    input logic                       clk,
    input logic                       rst_in,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic                       head_pop,
    input logic                       fetch_valid_reg,
    input logic                       fetch_move,
    input logic                       load,
    input logic                       m_req_valid,
    input logic [`BBL_REQ_FLIT_W-1:0] m_req_flit
);

  // Hold the checks off until the first reset
  logic rst;
  logic reset_seen;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen(reset_seen)
  );

  // Headers are pushed only with room reserved in P1
  push_fits :
  assert property (@(posedge clk) disable iff (rst) s_valid |-> s_ready);

  quiet_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst_in |=> !m_req_valid);

  // The fetch stage keeps its header until the send stage takes it
  fetch_filled :
  assert property (@(posedge clk) disable iff (rst) head_pop |=> fetch_valid_reg);

  fetch_holds :
  assert property (@(posedge clk) disable iff (rst) fetch_valid_reg && !fetch_move |=>
                   fetch_valid_reg);

  // A flit leaves in the cycle after its credit was spent, and only then
  sent_after_load :
  assert property (@(posedge clk) disable iff (rst) load |=> m_req_valid);

  no_flit_without_load :
  assert property (@(posedge clk) disable iff (rst) !load |=> !m_req_valid);

endmodule

bind bbl_acc_reqq bbl_acc_reqq_sva reqq_sva (
    .clk            (clk),
    .rst_in         (rst),
    .s_valid        (s_valid),
    .s_ready        (s_ready),
    .head_pop       (head_pop),
    .fetch_valid_reg(fetch_valid_reg),
    .fetch_move     (fetch_move),
    .load           (load),
    .m_req_valid    (m_req_valid),
    .m_req_flit     (m_req_flit)
);
