// Data path checker

`include "bbl_defs.vh"

module bbl_datapath_sva (
    input logic                   clk,
    input logic                   rst_in,
    input logic                   s4_data_en,
    input logic                   s4_data_we,
    input logic                   s4_rsp_valid,
    input logic [ `BBL_MSG_W-1:0] s4_rsp_type,
    input logic [`BBL_MASK_W-1:0] s4_rsp_mask,
    input logic                   s4_rsp_src_array,
    input logic [`BBL_MASK_W-1:0] s4_rsp_line_words,
    input logic [`BBL_MASK_W-1:0] s4_data_wmask,
    input logic                   s4_amo_read,
    input logic                   s4_amo_write,
    input logic                   amo_result_valid,
    input logic                   s4_victim_valid,
    input logic                   victim_valid,
    input logic                   inject_armed,
    input logic                   array_inject_applied,
    input logic                   inject_applied,
    input logic                   s5_read_reg,
    input logic                   ecc_ce_pulse,
    input logic                   ecc_ue_pulse
);

  // Hold the checks off until the first reset
  logic rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen()
  );

  logic data_type;

  assign data_type = s4_rsp_type == `BBL_RSP_V || s4_rsp_type == `BBL_RSP_S ||
      s4_rsp_type == `BBL_RSP_ODATA || s4_rsp_type == `BBL_RSP_WTDATA ||
      s4_rsp_type == `BBL_RSP_RVK_O;

  // Array data is used only in the cycle after a read of its bank. RspO and
  // RspWT carry no data, so their source flag means nothing.
  array_response_reads :
  assert property (@(posedge clk) disable iff (rst)
      s4_rsp_valid && data_type && s4_rsp_src_array |-> s4_data_en &&
      (!s4_data_we || (s4_rsp_mask & ~s4_rsp_line_words & s4_data_wmask) == 0));

  // The ALU result meets the write pass, four cycles after the read
  amo_result_for_write :
  assert property (@(posedge clk) disable iff (rst) s4_amo_write |-> amo_result_valid);

  amo_result_latency :
  assert property (@(posedge clk) disable iff (rst) amo_result_valid |-> $past(s4_amo_read, 4));

  amo_write_is_write :
  assert property (@(posedge clk) disable iff (rst) s4_amo_write |-> s4_data_en && s4_data_we);

  victim_reads :
  assert property (@(posedge clk) disable iff (rst) s4_victim_valid |-> s4_data_en && !s4_data_we);

  // The victim leaves from its S6 registers, two cycles after its S4 read
  victim_in_s6 :
  assert property (@(posedge clk) disable iff (rst) s4_victim_valid |=> ##1 victim_valid);

  victim_from_read :
  assert property (@(posedge clk) disable iff (rst) victim_valid |-> $past(s4_victim_valid, 2));

  // One flip per arming, flagged from a flop in the next cycle
  inject_flag_registered :
  assert property (@(posedge clk) disable iff (rst) array_inject_applied |=> inject_applied);

  inject_flag_from_flip :
  assert property (@(posedge clk) disable iff (rst) inject_applied |-> $past(array_inject_applied));

  inject_once :
  assert property (@(posedge clk) disable iff (rst)
      array_inject_applied |=> !array_inject_applied until !inject_armed);

  // Responses are response types, and data responses name some words
  response_type :
  assert property (@(posedge clk) disable iff (rst)
      s4_rsp_valid |-> s4_rsp_type >= `BBL_RSP_V && s4_rsp_type <= `BBL_RSP_ERR);

  data_response_has_words :
  assert property (@(posedge clk) disable iff (rst) s4_rsp_valid && data_type |-> s4_rsp_mask != 0);

  // Errors are counted only from reads
  errors_follow_reads :
  assert property (@(posedge clk) disable iff (rst) ecc_ce_pulse || ecc_ue_pulse |-> $past(
      s5_read_reg
  ));

endmodule

bind bbl_datapath bbl_datapath_sva datapath_sva (
    .clk                 (clk),
    .rst_in              (rst),
    .s4_data_en          (s4_data_en),
    .s4_data_we          (s4_data_we),
    .s4_rsp_valid        (s4_rsp_valid),
    .s4_rsp_type         (s4_rsp_type),
    .s4_rsp_mask         (s4_rsp_mask),
    .s4_rsp_src_array    (s4_rsp_src_array),
    .s4_rsp_line_words   (s4_rsp_line_words),
    .s4_data_wmask       (s4_data_wmask),
    .s4_amo_read         (s4_amo_read),
    .s4_amo_write        (s4_amo_write),
    .amo_result_valid    (amo_result_valid),
    .s4_victim_valid     (s4_victim_valid),
    .victim_valid        (victim_valid),
    .inject_armed        (inject_armed),
    .array_inject_applied(array_inject_applied),
    .inject_applied      (inject_applied),
    .s5_read_reg         (|s5_read_words_reg),
    .ecc_ce_pulse        (ecc_ce_pulse),
    .ecc_ue_pulse        (ecc_ue_pulse)
);
