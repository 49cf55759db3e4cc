// Translation unit forward coverage

`ifdef BBL_FCOV
`include "bbl_defs.vh"

module bbl_cov_mesi_fwd (
    input logic                  clk,
    input logic                  valid,
    input logic [`BBL_MSG_W-1:0] fwd_type,
    input logic                  hit,
    input logic                  gets,
    input logic                  getm,
    input logic                  write_back,
    input logic                  owned
);

  typedef enum logic [2:0] {
    UNIT_NONE,
    UNIT_I_TO_S,
    UNIT_TO_M,
    UNIT_WB_OWNED,
    UNIT_WB_RELEASED,
    UNIT_OTHER
  } unit_t;

  covergroup cg_mesi_fwd with function sample (logic [`BBL_MSG_W-1:0] msg, unit_t unit);
    cp_type: coverpoint msg {
      bins fwd_req_v = {`BBL_FWD_REQ_V};
      bins fwd_req_s = {`BBL_FWD_REQ_S};
      bins fwd_req_o = {`BBL_FWD_REQ_O};
      bins fwd_req_odata = {`BBL_FWD_REQ_ODATA};
      bins fwd_inv = {`BBL_FWD_INV};
      bins fwd_rvk_o = {`BBL_FWD_RVK_O};
      bins fwd_wb_ack = {`BBL_FWD_WB_ACK};
      bins fwd_wtfwd = {`BBL_FWD_WTFWD};
    }
    cp_unit: coverpoint unit {
      bins none = {UNIT_NONE};
      bins invalid_to_shared = {UNIT_I_TO_S};
      bins to_modified = {UNIT_TO_M};
      bins write_back_owned = {UNIT_WB_OWNED};
      bins write_back_released = {UNIT_WB_RELEASED};
    }
    x_type_unit: cross cp_type, cp_unit;
  endgroup

  cg_mesi_fwd fwd_cov = new();

  // Classify the unit's entry for the forwarded line
  unit_t unit;

  always_comb begin
    if (!hit) unit = UNIT_NONE;
    else if (gets) unit = UNIT_I_TO_S;
    else if (getm) unit = UNIT_TO_M;
    else if (write_back) unit = owned ? UNIT_WB_OWNED : UNIT_WB_RELEASED;
    else unit = UNIT_OTHER;
  end

  // Sample each forward as the unit decides it
  always @(posedge clk) begin
    if (valid) fwd_cov.sample(fwd_type, unit);
  end

endmodule
`endif
