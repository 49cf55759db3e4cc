// Accelerator cache operation coverage

`ifdef BBL_FCOV
`include "bbl_defs.vh"

module bbl_cov_acc_op (
    input logic                       clk,
    input logic                       valid,
    input logic [                2:0] kind,
    input logic [                1:0] op,
    input logic [`BBL_WORD_IDX_W-1:0] word,
    input logic                       hit,
    input logic [    `BBL_MASK_W-1:0] owned,
    input logic [    `BBL_MASK_W-1:0] valid_now,
    input logic                       pending,
    input logic                       buffered,
    input logic [    `BBL_MASK_W-1:0] buffer_mask
);

  localparam logic [2:0] KIND_DP = 3'd0;
  localparam logic [1:0] DP_LOAD = 2'd0;
  localparam logic [1:0] DP_STORE = 2'd1;
  localparam logic [1:0] DP_AMO = 2'd2;

  typedef enum logic [2:0] {
    WORD_MISS,
    WORD_INVALID,
    WORD_VALID,
    WORD_OWNED,
    WORD_BUFFERED,
    WORD_PENDING
  } word_t;

  covergroup cg_acc_op with function sample (logic [1:0] operation, word_t state);
    cp_op: coverpoint operation {
      bins load = {DP_LOAD}; bins store = {DP_STORE}; bins amo = {DP_AMO};
    }
    cp_word: coverpoint state {
      bins miss = {WORD_MISS};
      bins invalid = {WORD_INVALID};
      bins valid = {WORD_VALID};
      bins owned = {WORD_OWNED};
      bins buffered = {WORD_BUFFERED};
      bins pending = {WORD_PENDING};
    }
    x_op_word: cross cp_op, cp_word;
  endgroup

  cg_acc_op op_cov = new();

  // Classify the addressed word, a pending miss first
  word_t state;

  always_comb begin
    if (pending) state = WORD_PENDING;
    else if (buffered && buffer_mask[word]) state = WORD_BUFFERED;
    else if (owned[word]) state = WORD_OWNED;
    else if (valid_now[word]) state = WORD_VALID;
    else if (hit) state = WORD_INVALID;
    else state = WORD_MISS;
  end

  // Sample each datapath operation in its lookup
  always @(posedge clk) begin
    if (valid && (kind == KIND_DP)) op_cov.sample(op, state);
  end

endmodule
`endif
