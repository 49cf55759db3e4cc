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
    /* verilator lint_off UNUSEDSIGNAL */
    // Destination, atomic code and poison of a forward are not needed
    input  wire [`BBL_HALF_FLIT_W-1:0] fwd_flit,
    /* verilator lint_on UNUSEDSIGNAL */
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
    output wire                        cur_half,
    output wire [     `BBL_HALF_W-1:0] cur_data,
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

  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam FIELDS_W = `BBL_MSG_W + `BBL_NODE_W + `BBL_LINE_ADDR_W + `BBL_MASK_W +
                        `BBL_AGENT_W + 2 * `BBL_TXN_W + 1 + `BBL_HALF_W;
  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_READY = 2'd2;
  localparam [1:0] ST_ISSUED = 2'd3;

  // Queue of arrived flits, without destination, atomic code and poison
  /* verilator lint_off UNUSEDSIGNAL */
  // The link's credits keep the queue from filling; the count is for the checker
  wire                           push_ready;
  wire    [         COUNT_W-1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [        FIELDS_W-1:0] push_fields;
  wire    [        FIELDS_W-1:0] head_fields;
  wire    [      `BBL_MSG_W-1:0] head_type;
  wire    [     `BBL_NODE_W-1:0] head_src;
  wire    [`BBL_LINE_ADDR_W-1:0] head_line;
  wire    [     `BBL_MASK_W-1:0] head_mask;
  wire    [    `BBL_AGENT_W-1:0] head_req;
  wire    [      `BBL_TXN_W-1:0] head_txn;
  wire    [      `BBL_TXN_W-1:0] head_htxn;
  wire                           head_half;
  wire    [     `BBL_HALF_W-1:0] head_data;
  wire                           head_valid;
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

  assign push_fields = {
    fwd_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB],
    fwd_flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB],
    fwd_flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB],
    fwd_flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB],
    fwd_flit[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB],
    fwd_flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB],
    fwd_flit[`BBL_HDR_HTXN_MSB:`BBL_HDR_HTXN_LSB],
    fwd_flit[`BBL_HDR_HALF_BIT],
    fwd_flit[`BBL_FLIT_DATA_MSB:`BBL_FLIT_DATA_LSB]
  };

  bbl_ram_fifo #(
      .WIDTH(FIELDS_W),
      .DEPTH(DEPTH)
  ) flit_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(fwd_valid),
      .s_data (push_fields),
      .s_ready(push_ready),
      .m_valid(head_valid),
      .m_data (head_fields),
      .m_ready(pop),
      .count  (count)
  );

  assign {head_type, head_src, head_line, head_mask, head_req, head_txn, head_htxn, head_half,
          head_data} = head_fields;

  assign pop = result_valid && !cur_deferred_reg && (result_accept || result_defer);
  assign fwd_freed = pop;
  assign defer_ok = cur_deferred_reg || free_any;
  assign empty = !head_valid && table_empty && !inflight_reg;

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
    cand_valid = !inflight_reg && (ready_any || head_valid);
  end

  assign cand_line = ready_any ? line_reg[ready_idx] : head_line;

  // A forward from the queue stays at its head until P1 has decided it, so
  // its half and data are read there. A deferred forward carries no data.
  assign cur_half  = !cur_deferred_reg && head_half;
  assign cur_data  = head_data;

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
      end else begin
        cur_type <= head_type;
        cur_src  <= head_src;
        cur_line <= head_line;
        cur_mask <= head_mask;
        cur_req  <= head_req;
        cur_txn  <= head_txn;
        cur_htxn <= head_htxn;
      end
    end
  end

  // Track the forward in the pipeline
  always @(posedge clk) begin
    if (rst) begin
      inflight_reg <= 1'b0;
    end else begin
      if (take) begin
        inflight_reg <= 1'b1;
      end else if (result_valid) begin
        inflight_reg <= 1'b0;
      end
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
