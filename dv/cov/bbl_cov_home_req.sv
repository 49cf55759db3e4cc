// Home request coverage

`ifdef BBL_FCOV
`include "bbl_defs.vh"

module bbl_cov_home_req (
    input logic                     clk,
    input logic                     valid,
    input logic [              2:0] kind,
    input logic [   `BBL_MSG_W-1:0] req_type,
    input logic [ `BBL_AGENT_W-1:0] src,
    input logic [ `BBL_CLASS_W-1:0] req_class,
    input logic [  `BBL_MASK_W-1:0] mask,
    input logic [   `BBL_AMO_W-1:0] illegal,
    input logic                     hit,
    input logic                     victim_found,
    input logic                     victim_valid,
    input logic [   `BBL_DIR_W-1:0] dir,
    input logic [2*`BBL_AGENTS-1:0] class_map
);

  localparam logic [1:0] STATE_NONE = 2'd3;
  localparam logic [2:0] OWNER_NONE = 3'd0;
  localparam logic [2:0] OWNER_REQUESTER = 3'd1;
  localparam logic [2:0] OWNER_ONE_OTHER = 3'd2;
  localparam logic [2:0] OWNER_SEVERAL = 3'd3;
  localparam logic [2:0] OWNER_CPU = 3'd4;
  localparam logic [1:0] SHAPE_ONE_WORD = 2'd0;
  localparam logic [1:0] SHAPE_ONE_HALF = 2'd1;
  localparam logic [1:0] SHAPE_BOTH_HALVES = 2'd2;
  localparam logic [1:0] SHAPE_WHOLE_LINE = 2'd3;

  // Classify the owners of a present line as seen by the requester
  function automatic logic [2:0] owner_situation(input logic [`BBL_DIR_W-1:0] entry,
                                                 input logic [`BBL_AGENT_W-1:0] requester);
    logic [ `BBL_AGENTS-1:0] others;
    logic                    cpu;
    logic [`BBL_AGENT_W-1:0] owner;
    others = '0;
    cpu = 1'b0;
    for (int word = 0; word < `BBL_WORDS; word++) begin
      owner = entry[`BBL_DIR_OWNERS_LSB+word*`BBL_AGENT_W+:`BBL_AGENT_W];
      if (entry[`BBL_DIR_OWNED_LSB+word] && (owner != requester)) begin
        others[owner] = 1'b1;
        cpu = cpu || (class_map[owner*`BBL_CLASS_W+:`BBL_CLASS_W] == `BBL_CLASS_CPU);
      end
    end
    if (entry[`BBL_DIR_OWNED_MSB:`BBL_DIR_OWNED_LSB] == '0) return OWNER_NONE;
    if (others == '0) return OWNER_REQUESTER;
    if (cpu) return OWNER_CPU;
    return ($countones(others) == 1) ? OWNER_ONE_OTHER : OWNER_SEVERAL;
  endfunction

  function automatic logic [1:0] mask_shape(input logic [`BBL_MASK_W-1:0] words);
    if ($countones(words) == 1) return SHAPE_ONE_WORD;
    if (words == '1) return SHAPE_WHOLE_LINE;
    if ((|words[`BBL_HALF_WORDS-1:0]) && (|words[`BBL_WORDS-1:`BBL_HALF_WORDS])) begin
      return SHAPE_BOTH_HALVES;
    end
    return SHAPE_ONE_HALF;
  endfunction

  covergroup cg_home_lookup with function sample (
      logic [`BBL_MSG_W-1:0] msg, logic [1:0] state, logic present
  );
    cp_type: coverpoint msg {
      bins req_v = {`BBL_REQ_V};
      bins req_s = {`BBL_REQ_S};
      bins req_wt = {`BBL_REQ_WT};
      bins req_wtdata = {`BBL_REQ_WTDATA};
      bins req_o = {`BBL_REQ_O};
      bins req_odata = {`BBL_REQ_ODATA};
      bins req_wb = {`BBL_REQ_WB};
      bins req_wtfwd = {`BBL_REQ_WTFWD};
    }
    cp_state: coverpoint state {
      bins valid = {`BBL_LSTATE_V};
      bins shared = {`BBL_LSTATE_S};
      bins owned = {`BBL_LSTATE_O};
      bins none = {STATE_NONE};
    }
    cp_hit: coverpoint present {bins miss = {1'b0}; bins hit = {1'b1};}
    x_type_state_hit: cross cp_type, cp_state, cp_hit;
  endgroup

  covergroup cg_home_owner with function sample (logic [`BBL_MSG_W-1:0] msg, logic [2:0] owners);
    cp_type: coverpoint msg {
      bins req_v = {`BBL_REQ_V};
      bins req_s = {`BBL_REQ_S};
      bins req_wt = {`BBL_REQ_WT};
      bins req_wtdata = {`BBL_REQ_WTDATA};
      bins req_o = {`BBL_REQ_O};
      bins req_odata = {`BBL_REQ_ODATA};
      bins req_wb = {`BBL_REQ_WB};
      bins req_wtfwd = {`BBL_REQ_WTFWD};
    }
    cp_owner: coverpoint owners {
      bins none = {OWNER_NONE};
      bins requester = {OWNER_REQUESTER};
      bins one_other = {OWNER_ONE_OTHER};
      bins several = {OWNER_SEVERAL};
      bins cpu = {OWNER_CPU};
    }
    x_type_owner: cross cp_type, cp_owner;
  endgroup

  covergroup cg_home_mask with function sample (logic [`BBL_MSG_W-1:0] msg, logic [1:0] shape);
    cp_type: coverpoint msg {
      bins req_v = {`BBL_REQ_V};
      bins req_s = {`BBL_REQ_S};
      bins req_wt = {`BBL_REQ_WT};
      bins req_wtdata = {`BBL_REQ_WTDATA};
      bins req_o = {`BBL_REQ_O};
      bins req_odata = {`BBL_REQ_ODATA};
      bins req_wb = {`BBL_REQ_WB};
      bins req_wtfwd = {`BBL_REQ_WTFWD};
    }
    cp_shape: coverpoint shape {
      bins one_word = {SHAPE_ONE_WORD};
      bins one_half = {SHAPE_ONE_HALF};
      bins both_halves = {SHAPE_BOTH_HALVES};
      bins whole_line = {SHAPE_WHOLE_LINE};
    }
    x_type_shape: cross cp_type, cp_shape;
  endgroup

  cg_home_lookup       lookup_cov = new();
  cg_home_owner        owner_cov = new();
  cg_home_mask         mask_cov = new();

  // Sample the first pass of every legal agent request
  logic                request;
  logic                present;
  logic          [1:0] state;

  assign request = valid && ((kind == `BBL_OP_REQ) || (kind == `BBL_OP_WAKE)) &&
      (req_class != 2'd3) && (illegal == '0);
  assign present = hit && !dir[`BBL_DIR_FATAL_BIT];
  assign state = (hit || (victim_found && victim_valid)) ?
      dir[`BBL_DIR_STATE_MSB:`BBL_DIR_STATE_LSB] : STATE_NONE;

  always @(posedge clk) begin
    if (request) begin
      lookup_cov.sample(req_type, state, hit);
      mask_cov.sample(req_type, mask_shape(mask));
      if (present) owner_cov.sample(req_type, owner_situation(dir, src));
    end
  end

endmodule
`endif
