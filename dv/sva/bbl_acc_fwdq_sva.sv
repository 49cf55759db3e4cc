// Accelerator forward injection checker

`include "bbl_defs.vh"

module bbl_acc_fwdq_sva (
    input logic                        clk,
    input logic                        rst_in,
    input logic                        push_valid,
    input logic                        push_ready,
    input logic                        head_valid,
    input logic                        head_pop,
    input logic [      `BBL_MSG_W-1:0] head_type,
    input logic                        need_high,
    input logic                        low_sent_reg,
    input logic                        m_fwd_valid,
    input logic [`BBL_HALF_FLIT_W-1:0] m_fwd_flit,
    input logic                        load,
    input logic [`BBL_HALF_FLIT_W-1:0] flit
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

  logic [`BBL_MSG_W-1:0] flit_type;
  logic [`BBL_TXN_W-1:0] flit_htxn;

  assign flit_type = m_fwd_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB];
  assign flit_htxn = m_fwd_flit[`BBL_HDR_HTXN_MSB:`BBL_HDR_HTXN_LSB];

  // Pushed only with room reserved in P1
  push_fits :
  assert property (@(posedge clk) disable iff (rst) push_valid |-> push_ready);

  quiet_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst_in |=> !m_fwd_valid);

  // Only predicted valid-reads and write-throughs leave, with no home tag
  predicted_types :
  assert property (@(posedge clk) disable iff (rst) m_fwd_valid |->
                   (flit_type == `BBL_FWD_REQ_V || flit_type == `BBL_FWD_WTFWD) && flit_htxn == 0);

  // A FwdReqV is one flit with half 0 and no payload
  read_one_flit :
  assert property (@(posedge clk) disable iff (rst) m_fwd_valid && flit_type == `BBL_FWD_REQ_V |->
                   !m_fwd_flit[`BBL_HDR_HALF_BIT] &&
                   m_fwd_flit[`BBL_FLIT_POISON_MSB:`BBL_FLIT_DATA_LSB] == 0);

  read_pops :
  assert property (@(posedge clk) disable iff (rst) load &&
                   flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] == `BBL_FWD_REQ_V |-> head_pop);

  // A flit leaves in the cycle after its credit was spent, and only then
  sent_after_load :
  assert property (@(posedge clk) disable iff (rst) load |=> m_fwd_valid);

  no_flit_without_load :
  assert property (@(posedge clk) disable iff (rst) !load |=> !m_fwd_valid);

  // The high half of a two-flit forward follows its low half
  halves_together :
  assert property (@(posedge clk) disable iff (rst) low_sent_reg |->
                   head_valid && head_type == `BBL_FWD_WTFWD && need_high);

  high_after_low :
  assert property (@(posedge clk) disable iff (rst) load && !head_pop |->
                   !flit[`BBL_HDR_HALF_BIT] ##1 low_sent_reg);

endmodule

bind bbl_acc_fwdq bbl_acc_fwdq_sva fwdq_sva (
    .clk           (clk),
    .rst_in        (rst),
    .push_valid    (push_valid),
    .push_ready    (push_ready),
    .head_valid    (head_valid),
    .head_pop      (head_pop),
    .head_type     (head_type),
    .need_high     (need_high),
    .low_sent_reg  (low_sent_reg),
    .m_fwd_valid   (m_fwd_valid),
    .m_fwd_flit    (m_fwd_flit),
    .load          (load),
    .flit          (flit)
);
