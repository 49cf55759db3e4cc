// Accelerator pipeline issue

`include "bbl_defs.vh"

module bbl_acc_issue #(
    parameter SET_W = 6,
    parameter IDX_W = 3
) (
    input  wire                        clk,
    input  wire                        rst,
    // Set walk
    input  wire                        walk_valid,
    input  wire                        walk_init,
    input  wire [           SET_W-1:0] walk_set,
    input  wire                        init_busy,
    output reg                         walk_take,
    // Installs
    input  wire                        install_valid,
    input  wire [           IDX_W-1:0] install_idx,
    input  wire [`BBL_LINE_ADDR_W-1:0] install_line,
    output reg                         install_take,
    // Forwards
    input  wire                        forward_valid,
    input  wire [`BBL_LINE_ADDR_W-1:0] forward_line,
    output reg                         forward_take,
    // Write-through re-sends
    input  wire                        resend_valid,
    input  wire [           IDX_W-1:0] resend_idx,
    input  wire [`BBL_LINE_ADDR_W-1:0] resend_line,
    output reg                         resend_take,
    // Buffer flushes
    input  wire                        flush_valid,
    input  wire [           IDX_W-1:0] flush_idx,
    input  wire [`BBL_LINE_ADDR_W-1:0] flush_line,
    output reg                         flush_take,
    // Write-back of owned words for CTRL.FLUSH
    input  wire                        clean_valid,
    input  wire [           SET_W-1:0] clean_set,
    output reg                         clean_take,
    // Datapath
    input  wire                        dp_valid,
    input  wire [           IDX_W-1:0] dp_idx,
    input  wire [                 1:0] dp_op,
    input  wire [`BBL_LINE_ADDR_W-1:0] dp_line,
    input  wire [ `BBL_WORD_IDX_W-1:0] dp_word,
    input  wire [     `BBL_WORD_W-1:0] dp_wdata,
    input  wire [      `BBL_AMO_W-1:0] dp_amo,
    output reg                         dp_take,
    input  wire                        dp_reject,
    // Tag and state read
    output wire                        array_read_en,
    output wire [           SET_W-1:0] array_read_set,
    // Operation in P1
    output reg                         p1_valid,
    output reg  [                 2:0] p1_kind,
    output reg  [`BBL_LINE_ADDR_W-1:0] p1_line,
    output reg  [           IDX_W-1:0] p1_idx,
    output reg  [                 1:0] p1_op,
    output reg  [ `BBL_WORD_IDX_W-1:0] p1_word,
    output reg  [     `BBL_WORD_W-1:0] p1_wdata,
    output reg  [      `BBL_AMO_W-1:0] p1_amo,
    output reg                         p1_init,
    output wire [`BBL_LINE_ADDR_W-1:0] p0_line,
    output wire [           IDX_W-1:0] p0_idx,
    output wire                        busy
);

  localparam [2:0] KIND_DP = 3'd0;
  localparam [2:0] KIND_INSTALL = 3'd1;
  localparam [2:0] KIND_FLUSH = 3'd2;
  localparam [2:0] KIND_FORWARD = 3'd3;
  localparam [2:0] KIND_WALK = 3'd4;
  localparam [2:0] KIND_RESEND = 3'd5;
  localparam [2:0] KIND_CLEAN = 3'd6;
  localparam [1:0] DP_AMO = 2'd2;

  reg                        bubble;
  reg                        any_take;
  reg [                 2:0] kind;
  reg [`BBL_LINE_ADDR_W-1:0] line;
  reg [           IDX_W-1:0] index;
  reg                        walk_turn_reg;

  // An install, flush or atomic writes data in P2, and a write-back copy is
  // made in P2, so nothing follows any of them directly
  always @* begin
    bubble = p1_valid && (p1_kind == KIND_INSTALL || p1_kind == KIND_FLUSH ||
                          p1_kind == KIND_CLEAN || (p1_kind == KIND_DP && p1_op == DP_AMO));
  end

  // Pick one operation
  always @* begin
    walk_take    = 1'b0;
    install_take = 1'b0;
    forward_take = 1'b0;
    resend_take  = 1'b0;
    flush_take   = 1'b0;
    clean_take   = 1'b0;
    dp_take      = 1'b0;
    kind         = KIND_WALK;
    line         = {{(`BBL_LINE_ADDR_W - SET_W) {1'b0}}, walk_set};
    index        = install_idx;
    if (bubble) begin
      // Nothing this cycle
    end else if (init_busy) begin
      walk_take = walk_valid;
    end else if (install_valid) begin
      install_take = 1'b1;
      kind         = KIND_INSTALL;
      line         = install_line;
    end else if (forward_valid) begin
      forward_take = 1'b1;
      kind         = KIND_FORWARD;
      line         = forward_line;
    end else if (resend_valid) begin
      resend_take = 1'b1;
      kind        = KIND_RESEND;
      line        = resend_line;
      index       = resend_idx;
    end else if (flush_valid) begin
      flush_take = 1'b1;
      kind       = KIND_FLUSH;
      line       = flush_line;
      index      = flush_idx;
    end else if (clean_valid) begin
      clean_take = 1'b1;
      kind       = KIND_CLEAN;
      line       = {{(`BBL_LINE_ADDR_W - SET_W) {1'b0}}, clean_set};
    end else if (walk_valid && (walk_turn_reg || !dp_valid)) begin
      walk_take = 1'b1;
    end else if (dp_valid) begin
      dp_take = 1'b1;
      kind    = KIND_DP;
      line    = dp_line;
      index   = dp_idx;
    end
    any_take = walk_take || install_take || forward_take || resend_take || flush_take ||
               clean_take || dp_take;
  end

  assign array_read_en  = any_take && !(walk_take && walk_init);
  assign array_read_set = line[SET_W-1:0];
  assign busy           = p1_valid;
  assign p0_line        = line;
  assign p0_idx         = index;

  // Load P1
  always @(posedge clk) begin
    if (rst) begin
      p1_valid      <= 1'b0;
      walk_turn_reg <= 1'b0;
    end else begin
      p1_valid <= any_take && !(dp_take && dp_reject);
      if (walk_valid && dp_valid && (walk_take || dp_take)) begin
        walk_turn_reg <= dp_take;
      end
    end
    p1_kind  <= kind;
    p1_line  <= line;
    p1_idx   <= index;
    p1_op    <= dp_op;
    p1_word  <= dp_word;
    p1_wdata <= dp_wdata;
    p1_amo   <= dp_amo;
    p1_init  <= walk_init;
  end

endmodule
