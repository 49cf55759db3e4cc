// Maintenance walk coverage

`ifdef BBL_FCOV
`include "bbl_defs.vh"

module bbl_cov_home_walk (
    input logic                       clk,
    input logic                       valid,
    input logic                       walk,
    input logic [                2:0] kind,
    input logic [`BBL_MAINT_OP_W-1:0] operation,
    input logic                       found,
    input logic                       held,
    input logic [     `BBL_DIR_W-1:0] dir
);

  typedef enum logic [2:0] {
    LINE_CLEAN,
    LINE_DIRTY,
    LINE_SHARED,
    LINE_OWNED,
    LINE_FATAL
  } line_t;

  covergroup cg_home_walk with function sample (
      logic [`BBL_MAINT_OP_W-1:0] op, line_t line, logic in_tsb
  );
    cp_op: coverpoint op {
      bins flush = {`BBL_MAINT_FLUSH}; bins invalidate = {`BBL_MAINT_INVALIDATE};
    }
    cp_line: coverpoint line {
      bins clean = {LINE_CLEAN};
      bins dirty = {LINE_DIRTY};
      bins shared = {LINE_SHARED};
      bins owned = {LINE_OWNED};
      bins fatal = {LINE_FATAL};
    }
    cp_held: coverpoint in_tsb {bins free = {1'b0}; bins held = {1'b1};}
    x_op_line_held: cross cp_op, cp_line, cp_held;
  endgroup

  cg_home_walk walk_cov = new();

  // Classify the line that the walk found in the way
  line_t line;

  always_comb begin
    if (dir[`BBL_DIR_FATAL_BIT]) line = LINE_FATAL;
    else if (dir[`BBL_DIR_STATE_MSB:`BBL_DIR_STATE_LSB] == `BBL_LSTATE_O) line = LINE_OWNED;
    else if (dir[`BBL_DIR_STATE_MSB:`BBL_DIR_STATE_LSB] == `BBL_LSTATE_S) line = LINE_SHARED;
    else if (dir[`BBL_DIR_DIRTY_BIT]) line = LINE_DIRTY;
    else line = LINE_CLEAN;
  end

  // Sample the first pass over each way that holds a line
  always @(posedge clk) begin
    if (valid && walk && (kind == `BBL_OP_MAINT) && found) walk_cov.sample(operation, line, held);
  end

endmodule
`endif
