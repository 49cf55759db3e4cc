// Accelerator owner prediction coverage

`ifdef BBL_FCOV
`include "bbl_defs.vh"

module bbl_cov_acc_predict (
    input logic                        clk,
    input logic                        rst,
    input logic                        fwd_valid,
    input logic [`BBL_HALF_FLIT_W-1:0] fwd_flit,
    input logic                        req_valid,
    input logic [ `BBL_REQ_FLIT_W-1:0] req_flit,
    input logic                        rsp_valid,
    input logic [`BBL_HALF_FLIT_W-1:0] rsp_flit
);

  localparam int TXNS = 1 << `BBL_TXN_W;

  typedef enum logic [1:0] {
    OUTCOME_APPLIED,
    OUTCOME_NACKED,
    OUTCOME_RESENT
  } outcome_t;

  covergroup cg_acc_predict with function sample (logic write, outcome_t outcome);
    cp_direction: coverpoint write {bins read = {1'b0}; bins write = {1'b1};}
    cp_outcome: coverpoint outcome {
      bins applied = {OUTCOME_APPLIED};
      bins nacked = {OUTCOME_NACKED};
      bins resent = {OUTCOME_RESENT};
    }
    x_direction_outcome: cross cp_direction, cp_outcome;
  endgroup

  cg_acc_predict predict_cov = new();

  // Header fields of the three links
  logic [`BBL_MSG_W-1:0] fwd_type;
  logic [`BBL_TXN_W-1:0] fwd_txn;
  logic [`BBL_TXN_W-1:0] req_txn;
  logic [`BBL_MSG_W-1:0] rsp_type;
  logic [`BBL_TXN_W-1:0] rsp_txn;

  assign fwd_type = fwd_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB];
  assign fwd_txn  = fwd_flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB];
  assign req_txn  = req_flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB];
  assign rsp_type = rsp_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB];
  assign rsp_txn  = rsp_flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB];

  // Follow each transaction from its predicted forward until it goes to the
  // home. Only a transaction with refused words counts as re-sent, because a
  // number is reused by the next request once the prediction is answered.
  logic [TXNS-1:0] predicted;
  logic [TXNS-1:0] write;
  logic [TXNS-1:0] refused;

  always @(posedge clk) begin
    if (rst) begin
      predicted <= '0;
      refused   <= '0;
    end else begin
      if (rsp_valid && predicted[rsp_txn]) begin
        if (rsp_type == `BBL_RSP_NACK) begin
          predict_cov.sample(write[rsp_txn], OUTCOME_NACKED);
          refused[rsp_txn] <= 1'b1;
        end else if ((rsp_type == `BBL_RSP_V) || (rsp_type == `BBL_RSP_WT)) begin
          predict_cov.sample(write[rsp_txn], OUTCOME_APPLIED);
        end
      end
      if (req_valid && predicted[req_txn]) begin
        if (refused[req_txn]) predict_cov.sample(write[req_txn], OUTCOME_RESENT);
        predicted[req_txn] <= 1'b0;
        refused[req_txn]   <= 1'b0;
      end
      if (fwd_valid && ((fwd_type == `BBL_FWD_REQ_V) || (fwd_type == `BBL_FWD_WTFWD))) begin
        predicted[fwd_txn] <= 1'b1;
        write[fwd_txn]     <= (fwd_type == `BBL_FWD_WTFWD);
        refused[fwd_txn]   <= 1'b0;
      end
    end
  end

endmodule
`endif
