// Home wait, replay and escalation coverage

`ifdef BBL_FCOV
`include "bbl_defs.vh"

module bbl_cov_home_retry (
    input logic                    clk,
    input logic                    valid,
    input logic [             2:0] kind,
    input logic [  `BBL_MSG_W-1:0] req_type,
    input logic [`BBL_CLASS_W-1:0] req_class,
    input logic [  `BBL_AMO_W-1:0] illegal,
    input logic                    wait_line,
    input logic                    wait_set,
    input logic                    replay_valid,
    input logic [`BBL_CLASS_W-1:0] replay_class
);

  typedef enum logic [2:0] {
    EVENT_LINE_WAIT,
    EVENT_SET_WAIT,
    EVENT_WAKE,
    EVENT_REPLAY,
    EVENT_ESCALATION
  } event_t;

  covergroup cg_home_retry with function sample (event_t happening, logic [`BBL_CLASS_W-1:0] code);
    cp_event: coverpoint happening {
      bins line_wait = {EVENT_LINE_WAIT};
      bins set_wait = {EVENT_SET_WAIT};
      bins wake = {EVENT_WAKE};
      bins replay = {EVENT_REPLAY};
      bins escalation = {EVENT_ESCALATION};
    }
    cp_class: coverpoint code {
      bins cpu = {`BBL_CLASS_CPU}; bins cu = {`BBL_CLASS_CU}; bins acc = {`BBL_CLASS_ACC};
    }
    x_event_class: cross cp_event, cp_class;
  endgroup

  cg_home_retry retry_cov = new();

  // Escalated requests are the accelerator's ReqOdata and the compute unit's ReqS
  logic request;
  logic escalation;

  assign request = valid && ((kind == `BBL_OP_REQ) || (kind == `BBL_OP_WAKE)) &&
      (req_class != 2'd3) && (illegal == '0);
  assign escalation = ((req_class == `BBL_CLASS_ACC) && (req_type == `BBL_REQ_ODATA)) ||
      ((req_class == `BBL_CLASS_CU) && (req_type == `BBL_REQ_S));

  always @(posedge clk) begin
    if (request && wait_line) retry_cov.sample(EVENT_LINE_WAIT, req_class);
    if (request && wait_set) retry_cov.sample(EVENT_SET_WAIT, req_class);
    if (request && (kind == `BBL_OP_WAKE)) retry_cov.sample(EVENT_WAKE, req_class);
    if (request && (kind == `BBL_OP_REQ) && escalation)
      retry_cov.sample(EVENT_ESCALATION, req_class);
    if (replay_valid && (replay_class != 2'd3)) retry_cov.sample(EVENT_REPLAY, replay_class);
  end

endmodule
`endif
