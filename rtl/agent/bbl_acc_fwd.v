// Accelerator forward queue and deferred forwards

`include "bbl_defs.vh"

module bbl_acc_fwd #(
    parameter DEPTH    = `BBL_FWD_CREDITS,
    parameter DEFERRED = 8,
    parameter DEF_W    = 3,
    parameter MSHR_W   = 3
) (
    input  wire                        clk,
    input  wire                        rst,
    // Forward ejection
    input  wire                        fwd_valid,
    input  wire [`BBL_HALF_FLIT_W-1:0] fwd_flit,
    output wire                        fwd_freed,
    // Operation offered to the pipeline
    output reg                         cand_valid,
    output wire [`BBL_LINE_ADDR_W-1:0] cand_line,
    input  wire                        take,
    // Forward being decided in P1
    output reg  [      `BBL_MSG_W-1:0] cur_type,
    output reg  [     `BBL_NODE_W-1:0] cur_src,
    output reg  [`BBL_LINE_ADDR_W-1:0] cur_line,
    output reg  [     `BBL_MASK_W-1:0] cur_mask,
    output reg  [    `BBL_AGENT_W-1:0] cur_req,
    output reg  [      `BBL_TXN_W-1:0] cur_txn,
    output reg  [      `BBL_TXN_W-1:0] cur_htxn,
    output reg                         cur_half,
    output reg  [     `BBL_HALF_W-1:0] cur_data,
    output wire                        defer_ok,
    // Result in P1
    input  wire                        result_valid,
    input  wire                        result_accept,
    input  wire                        result_defer,
    input  wire [          MSHR_W-1:0] result_mshr,
    // Retired ownership requests
    input  wire                        wake_valid,
    input  wire [          MSHR_W-1:0] wake_mshr,
    output wire                        empty
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = LAST_INDEX[PTR_W-1:0];
  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_READY = 2'd2;
  localparam [1:0] ST_ISSUED = 2'd3;

  // Queue of arrived flits
  reg     [`BBL_HALF_FLIT_W-1:0] fifo_mem         [   0:DEPTH-1];
  reg     [           PTR_W-1:0] head_reg;
  reg     [           PTR_W-1:0] tail_reg;
  reg     [         COUNT_W-1:0] count_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  // Destination, atomic code and poison of a forward are not needed
  wire    [`BBL_HALF_FLIT_W-1:0] head_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                           pop;

  // Deferred table
  reg     [                 1:0] state_reg        [0:DEFERRED-1];
  reg     [          MSHR_W-1:0] wait_reg         [0:DEFERRED-1];
  reg     [      `BBL_MSG_W-1:0] type_reg         [0:DEFERRED-1];
  reg     [     `BBL_NODE_W-1:0] src_reg          [0:DEFERRED-1];
  reg     [`BBL_LINE_ADDR_W-1:0] line_reg         [0:DEFERRED-1];
  reg     [     `BBL_MASK_W-1:0] mask_reg         [0:DEFERRED-1];
  reg     [    `BBL_AGENT_W-1:0] req_reg          [0:DEFERRED-1];
  reg     [      `BBL_TXN_W-1:0] txn_reg          [0:DEFERRED-1];
  reg     [      `BBL_TXN_W-1:0] htxn_reg         [0:DEFERRED-1];

  reg                            inflight_reg;
  reg                            cur_deferred_reg;
  reg     [           DEF_W-1:0] cur_idx_reg;
  reg                            ready_any;
  reg     [           DEF_W-1:0] ready_idx;
  reg                            free_any;
  reg     [           DEF_W-1:0] free_idx;
  reg                            table_empty;

  integer                        entry;

  assign head_flit = fifo_mem[head_reg];
  assign pop       = result_valid && !cur_deferred_reg && (result_accept || result_defer);
  assign fwd_freed = pop;
  assign defer_ok  = cur_deferred_reg || free_any;
  assign empty     = (count_reg == {COUNT_W{1'b0}}) && table_empty && !inflight_reg;

  // Find ready and free entries
  always @* begin
    ready_any   = 1'b0;
    ready_idx   = {DEF_W{1'b0}};
    free_any    = 1'b0;
    free_idx    = {DEF_W{1'b0}};
    table_empty = 1'b1;
    for (entry = DEFERRED - 1; entry >= 0; entry = entry - 1) begin
      if (state_reg[entry] == ST_READY) begin
        ready_any = 1'b1;
        ready_idx = entry[DEF_W-1:0];
      end
      if (state_reg[entry] == ST_FREE) begin
        free_any = 1'b1;
        free_idx = entry[DEF_W-1:0];
      end else begin
        table_empty = 1'b0;
      end
    end
  end

  // Deferred forwards go first
  always @* begin
    cand_valid = !inflight_reg && (ready_any || count_reg != {COUNT_W{1'b0}});
  end

  assign cand_line = ready_any ? line_reg[ready_idx] :
                                 head_flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB];

  // Hold the taken forward for P1
  always @(posedge clk) begin
    if (take) begin
      cur_deferred_reg <= ready_any;
      cur_idx_reg      <= ready_idx;
      if (ready_any) begin
        cur_type <= type_reg[ready_idx];
        cur_src  <= src_reg[ready_idx];
        cur_line <= line_reg[ready_idx];
        cur_mask <= mask_reg[ready_idx];
        cur_req  <= req_reg[ready_idx];
        cur_txn  <= txn_reg[ready_idx];
        cur_htxn <= htxn_reg[ready_idx];
        cur_half <= 1'b0;
        cur_data <= {`BBL_HALF_W{1'b0}};
      end else begin
        cur_type <= head_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB];
        cur_src  <= head_flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB];
        cur_line <= head_flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB];
        cur_mask <= head_flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB];
        cur_req  <= head_flit[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB];
        cur_txn  <= head_flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB];
        cur_htxn <= head_flit[`BBL_HDR_HTXN_MSB:`BBL_HDR_HTXN_LSB];
        cur_half <= head_flit[`BBL_HDR_HALF_BIT];
        cur_data <= head_flit[`BBL_FLIT_DATA_MSB:`BBL_FLIT_DATA_LSB];
      end
    end
  end

  // Move the queue
  always @(posedge clk) begin
    if (rst) begin
      head_reg     <= {PTR_W{1'b0}};
      tail_reg     <= {PTR_W{1'b0}};
      count_reg    <= {COUNT_W{1'b0}};
      inflight_reg <= 1'b0;
    end else begin
      if (fwd_valid) begin
        tail_reg <= (tail_reg == PTR_LAST) ? {PTR_W{1'b0}} : tail_reg + 1'b1;
      end
      if (pop) begin
        head_reg <= (head_reg == PTR_LAST) ? {PTR_W{1'b0}} : head_reg + 1'b1;
      end
      count_reg <= count_reg + fwd_valid - pop;
      if (take) begin
        inflight_reg <= 1'b1;
      end else if (result_valid) begin
        inflight_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (fwd_valid) begin
      fifo_mem[tail_reg] <= fwd_flit;
    end
  end

  // Track deferred entries
  always @(posedge clk) begin
    if (rst) begin
      for (entry = 0; entry < DEFERRED; entry = entry + 1) begin
        state_reg[entry] <= ST_FREE;
      end
    end else begin
      for (entry = 0; entry < DEFERRED; entry = entry + 1) begin
        if (wake_valid && state_reg[entry] == ST_WAIT && wait_reg[entry] == wake_mshr) begin
          state_reg[entry] <= ST_READY;
        end
      end
      if (take && ready_any) begin
        state_reg[ready_idx] <= ST_ISSUED;
      end
      if (result_valid && cur_deferred_reg) begin
        if (result_accept) begin
          state_reg[cur_idx_reg] <= ST_FREE;
        end else if (result_defer) begin
          state_reg[cur_idx_reg] <= ST_WAIT;
          wait_reg[cur_idx_reg]  <= result_mshr;
        end else begin
          state_reg[cur_idx_reg] <= ST_READY;
        end
      end
      if (result_valid && !cur_deferred_reg && result_defer) begin
        state_reg[free_idx] <= ST_WAIT;
        wait_reg[free_idx]  <= result_mshr;
      end
    end
  end

  always @(posedge clk) begin
    if (result_valid && !cur_deferred_reg && result_defer) begin
      type_reg[free_idx] <= cur_type;
      src_reg[free_idx]  <= cur_src;
      line_reg[free_idx] <= cur_line;
      mask_reg[free_idx] <= cur_mask;
      req_reg[free_idx]  <= cur_req;
      txn_reg[free_idx]  <= cur_txn;
      htxn_reg[free_idx] <= cur_htxn;
    end
  end

endmodule
