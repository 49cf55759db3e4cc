// Scrub queue checker

`include "bbl_defs.vh"

module bbl_scrub_sva (
    input logic clk,
    input logic rst_in,
    input logic s_op_valid,
    input logic s_op_ready,
    input logic m_op_valid,
    input logic m_op_ready,
    input logic [`BBL_AGENT_W-1:0] m_op_src,
    input logic scrub_offer,
    input logic queue_pop,
    input logic busy,
    input logic scrub_end,
    input logic req_valid,
    input logic queue_ready
);

  // Hold the checks off until the first reset
  logic rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen()
  );

  // One scrub in the pipeline, and it ends only once
  offer_when_idle :
  assert property (@(posedge clk) disable iff (rst) scrub_offer |-> !busy);

  end_while_busy :
  assert property (@(posedge clk) disable iff (rst) scrub_end |-> busy);

  // TSB operations pass first and keep their handshake
  tsb_first :
  assert property (@(posedge clk) disable iff (rst) s_op_valid |-> !scrub_offer);

  tsb_ready :
  assert property (@(posedge clk) disable iff (rst) s_op_ready == (s_op_valid && m_op_ready));

  ready_only_when_offered :
  assert property (@(posedge clk) disable iff (rst) m_op_ready |-> m_op_valid);

  // A request that finds the queue full is dropped
  drop_when_full :
  cover property (@(posedge clk) disable iff (rst) req_valid && !queue_ready);

  // A scrub carries requester 0 like a walk pass, so it waits for and reserves
  // the two response flits of link 0 and of no other link
  scrub_from_agent_zero :
  assert property (@(posedge clk) disable iff (rst) scrub_offer |-> (m_op_src == '0));

  pop_sets_busy :
  assert property (@(posedge clk) disable iff (rst) queue_pop |=> busy);

endmodule

bind bbl_scrub bbl_scrub_sva scrub_sva (
    .clk        (clk),
    .rst_in     (rst),
    .s_op_valid (s_op_valid),
    .s_op_ready (s_op_ready),
    .m_op_valid (m_op_valid),
    .m_op_ready (m_op_ready),
    .m_op_src   (m_op_src),
    .scrub_offer(scrub_offer),
    .queue_pop  (queue_pop),
    .busy       (busy_reg),
    .scrub_end  (scrub_end),
    .req_valid  (req_valid),
    .queue_ready(queue_ready)
);
