// Home forward coverage

`ifdef BBL_FCOV
`include "bbl_defs.vh"

module bbl_cov_home_fwd (
    input logic                               clk,
    input logic                               valid,
    input logic [                        1:0] fwd_kind,
    input logic [             `BBL_MSG_W-1:0] fwd_type,
    input logic [            `BBL_MASK_W-1:0] mask,
    input logic [            `BBL_AGENTS-1:0] sharers,
    input logic [`BBL_WORDS*`BBL_AGENT_W-1:0] owners
);

  localparam logic [1:0] FWD_MULTICAST = 2'd0;
  localparam logic [1:0] FWD_SPLIT = 2'd1;

  // Count the agents that one forward job reaches
  function automatic int targets();
    logic [`BBL_AGENTS-1:0] reached;
    reached = '0;
    if (fwd_kind == FWD_MULTICAST) return $countones(sharers);
    if (fwd_kind != FWD_SPLIT) return 1;
    for (int word = 0; word < `BBL_WORDS; word++) begin
      if (mask[word]) reached[owners[word*`BBL_AGENT_W+:`BBL_AGENT_W]] = 1'b1;
    end
    return $countones(reached);
  endfunction

  covergroup cg_home_fwd with function sample (logic [`BBL_MSG_W-1:0] msg, int count);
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
    cp_targets: coverpoint count {
      bins one = {1}; bins two = {2}; bins several = {[3 : `BBL_AGENTS]};
    }
    x_type_targets: cross cp_type, cp_targets;
  endgroup

  cg_home_fwd fwd_cov = new();

  // Sample every forward job that leaves the pipeline
  always @(posedge clk) begin
    if (valid) fwd_cov.sample(fwd_type, targets());
  end

endmodule
`endif
