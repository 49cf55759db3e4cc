// Maintenance walk over a line range

`include "bbl_defs.vh"

module bbl_maint_walk #(
    parameter SETS     = 512,
    parameter WAYS     = 16,
    parameter WB_SLOTS = `BBL_AXI_WRITES,
    parameter ENTRIES  = 2,
    parameter SET_W    = $clog2(SETS),
    parameter WAY_W    = $clog2(WAYS),
    parameter SLOT_W   = $clog2(WB_SLOTS),
    parameter TAG_W    = `BBL_LINE_ADDR_W - `BBL_SLICE_W - SET_W
) (
    input wire clk,
    input wire rst,

    input wire [`BBL_SLICE_W-1:0] slice_id,

    // Command from the register block
    input  wire                        maint_start,
    input  wire [ `BBL_MAINT_OP_W-1:0] maint_op,
    input  wire [`BBL_LINE_ADDR_W-1:0] maint_base,
    input  wire [`BBL_LINE_ADDR_W-1:0] maint_last,
    output wire                        maint_busy,
    output wire                        maint_done,

    // One pass at a time toward ingress
    output wire                        op_valid,
    input  wire                        op_ready,
    output wire [`BBL_LINE_ADDR_W-1:0] op_addr,
    output wire [ `BBL_MAINT_OP_W-1:0] op_code,
    output wire [           WAY_W-1:0] op_way,

    // Tags of the walked set that lie in the range
    output wire [TAG_W-1:0] tag_first,
    output wire [TAG_W-1:0] tag_last,

    // Outcome of each pass in S4, and the entries and slots it takes
    input wire                report_valid,
    input wire                report_sleep,
    input wire                entry_alloc,
    input wire                entry_retire,
    input wire                wb_alloc,
    input wire [  SLOT_W-1:0] wb_alloc_idx,
    input wire [WB_SLOTS-1:0] wb_slot_live
);

  localparam LINE_W = `BBL_LINE_ADDR_W;
  localparam LOW_W = `BBL_SLICE_W + SET_W;
  localparam COUNT_W = $clog2(ENTRIES + 1);
  localparam [SET_W:0] SET_COUNT = SETS;
  localparam [SET_W:0] SET_ONE = 1;
  localparam [COUNT_W-1:0] ENTRY_LIMIT = ENTRIES;
  localparam [LINE_W:0] SLICE_STEP = `BBL_SLICES;
  localparam integer LAST_WAY_INT = WAYS - 1;
  localparam [WAY_W-1:0] LAST_WAY = LAST_WAY_INT[WAY_W-1:0];

  // Walk states
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_PREPARE = 3'd1;
  localparam [ST_W-1:0] ST_ISSUE = 3'd2;
  localparam [ST_W-1:0] ST_WAIT = 3'd3;
  localparam [ST_W-1:0] ST_DRAIN = 3'd4;

  reg  [           ST_W-1:0] state_reg;
  reg  [           ST_W-1:0] state_next;
  reg  [`BBL_MAINT_OP_W-1:0] code_reg;
  reg  [         LINE_W-1:0] line_reg;
  reg  [         LINE_W-1:0] line_next;
  reg  [         LINE_W-1:0] last_reg;
  reg  [            SET_W:0] sets_left_reg;
  reg  [            SET_W:0] sets_left_next;
  reg  [          WAY_W-1:0] way_reg;
  reg  [          WAY_W-1:0] way_next;
  reg  [          TAG_W-1:0] tag_first_reg;
  reg  [          TAG_W-1:0] tag_last_reg;
  reg  [        COUNT_W-1:0] entries_reg;
  reg  [       WB_SLOTS-1:0] slots_reg;
  reg                        done_reg;
  reg                        busy_reg;

  // First line of the range homed at this slice
  wire [           LINE_W:0] start_line;
  wire                       start_empty;

  assign start_line = {1'b0, maint_base[LINE_W-1:`BBL_SLICE_W], slice_id} +
      ((maint_base[`BBL_SLICE_W-1:0] > slice_id) ? SLICE_STEP : {(LINE_W + 1) {1'b0}});
  assign start_empty = (start_line > {1'b0, maint_last});

  // Same set in the next tag, and whether the walk ends there
  wire [LINE_W:0] step_line;
  wire            walk_end;

  assign step_line = {1'b0, line_reg} + SLICE_STEP;
  assign walk_end  = (sets_left_reg == SET_ONE) || (step_line > {1'b0, last_reg});

  // Advance over the ways of a set one pass at a time, then over sets
  always @* begin
    state_next = state_reg;
    line_next = line_reg;
    sets_left_next = sets_left_reg;
    way_next = way_reg;
    case (state_reg)
      ST_IDLE: begin
        if (maint_start) begin
          line_next = start_line[LINE_W-1:0];
          sets_left_next = SET_COUNT;
          way_next = {WAY_W{1'b0}};
          state_next = start_empty ? ST_DRAIN : ST_PREPARE;
        end
      end
      ST_PREPARE: begin
        state_next = ST_ISSUE;
      end
      ST_ISSUE: begin
        if (op_valid && op_ready) begin
          state_next = ST_WAIT;
        end
      end
      ST_WAIT: begin
        if (report_valid && !report_sleep) begin
          if (way_reg != LAST_WAY) begin
            way_next   = way_reg + 1'b1;
            state_next = ST_ISSUE;
          end else if (walk_end) begin
            state_next = ST_DRAIN;
          end else begin
            line_next = step_line[LINE_W-1:0];
            sets_left_next = sets_left_reg - SET_ONE;
            way_next = {WAY_W{1'b0}};
            state_next = ST_PREPARE;
          end
        end
      end
      default: begin
        if ((entries_reg == {COUNT_W{1'b0}}) && (slots_reg == {WB_SLOTS{1'b0}})) begin
          state_next = ST_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg     <= ST_IDLE;
      done_reg      <= 1'b0;
      busy_reg      <= 1'b0;
      line_reg      <= {LINE_W{1'b0}};
      sets_left_reg <= {(SET_W + 1) {1'b0}};
      way_reg       <= {WAY_W{1'b0}};
    end else begin
      state_reg     <= state_next;
      done_reg      <= (state_reg == ST_DRAIN) && (state_next == ST_IDLE);
      busy_reg      <= (state_next != ST_IDLE);
      line_reg      <= line_next;
      sets_left_reg <= sets_left_next;
      way_reg       <= way_next;
    end
  end

  always @(posedge clk) begin
    if ((state_reg == ST_IDLE) && maint_start) begin
      code_reg <= maint_op;
      last_reg <= maint_last;
    end
  end

  // Range of tags in this set. The last tag is one lower when the set comes
  // after the last line's set.
  always @(posedge clk) begin
    if (state_reg == ST_PREPARE) begin
      tag_first_reg <= line_reg[LINE_W-1:LOW_W];
      tag_last_reg  <= (line_reg[LOW_W-1:0] <= last_reg[LOW_W-1:0]) ? last_reg[LINE_W-1:LOW_W] :
          last_reg[LINE_W-1:LOW_W] - 1'b1;
    end
  end

  // Count the walk's entries in the TSB
  always @(posedge clk) begin
    if (rst) begin
      entries_reg <= {COUNT_W{1'b0}};
    end else if (entry_alloc && !entry_retire) begin
      entries_reg <= entries_reg + 1'b1;
    end else if (!entry_alloc && entry_retire) begin
      entries_reg <= entries_reg - 1'b1;
    end
  end

  // Hold DONE until every write-back slot that is live as the walk ends has
  // been freed. That covers the walk's own write-backs, those waiting when it
  // started, and victims of the range that requests evicted during the walk.
  always @(posedge clk) begin
    if (rst) begin
      slots_reg <= {WB_SLOTS{1'b0}};
    end else if (state_reg == ST_DRAIN) begin
      slots_reg <= slots_reg & wb_slot_live;
    end else begin
      slots_reg <= wb_slot_live | ({{(WB_SLOTS - 1) {1'b0}}, wb_alloc} << wb_alloc_idx);
    end
  end

  assign op_valid   = (state_reg == ST_ISSUE) && (entries_reg < ENTRY_LIMIT);
  assign op_addr    = line_reg;
  assign op_code    = code_reg;
  assign op_way     = way_reg;
  assign tag_first  = tag_first_reg;
  assign tag_last   = tag_last_reg;
  assign maint_busy = busy_reg;
  assign maint_done = done_reg;

endmodule
