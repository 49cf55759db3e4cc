// Accelerator write-coalescing buffer

`include "bbl_defs.vh"

module bbl_acc_wcb #(
    parameter ENTRIES = 8,
    parameter IDX_W   = 3,
    parameter BACKOFF = 8
) (
    input  wire                        clk,
    input  wire                        rst,
    // Line lookup in P1
    input  wire [`BBL_LINE_ADDR_W-1:0] lookup_line,
    output reg                         lookup_hit,
    output reg  [           IDX_W-1:0] lookup_idx,
    output reg                         lookup_flight,
    output reg  [     `BBL_MASK_W-1:0] lookup_mask,
    output reg                         free_any,
    output reg  [           IDX_W-1:0] free_idx,
    // Store merge in P1
    input  wire                        store_en,
    input  wire                        store_alloc,
    input  wire [           IDX_W-1:0] store_idx,
    input  wire [`BBL_LINE_ADDR_W-1:0] store_line,
    input  wire [ `BBL_WORD_IDX_W-1:0] store_word,
    input  wire [     `BBL_WORD_W-1:0] store_data,
    // Data read in P1, row in P2
    input  wire                        read_en,
    input  wire [           IDX_W-1:0] read_idx,
    output wire [     `BBL_LINE_W-1:0] read_row,
    // Data read for a queued request, row one cycle later
    input  wire [           IDX_W-1:0] send_read_idx,
    output wire [     `BBL_LINE_W-1:0] send_read_row,
    // Flush requests
    input  wire                        drain,
    input  wire                        evict,
    input  wire                        line_flush,
    input  wire [           IDX_W-1:0] line_flush_idx,
    // Flush operations
    output reg                         flush_valid,
    output reg  [           IDX_W-1:0] flush_idx,
    output wire [`BBL_LINE_ADDR_W-1:0] flush_line,
    input  wire                        flush_take,
    input  wire                        flush_done,
    input  wire                        flush_accept,
    // Release after install
    input  wire                        release_en,
    input  wire [           IDX_W-1:0] release_idx,
    output wire                        empty,
    output wire                        open_any
);

  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_OPEN = 2'd1;
  localparam [1:0] ST_FLIGHT = 2'd2;
  localparam BACKOFF_W = $clog2(BACKOFF + 1);
  localparam [BACKOFF_W-1:0] BACKOFF_COUNT = BACKOFF;

  reg     [                 1:0] state_reg        [0:ENTRIES-1];
  reg     [`BBL_LINE_ADDR_W-1:0] line_reg         [0:ENTRIES-1];
  reg     [     `BBL_MASK_W-1:0] mask_reg         [0:ENTRIES-1];
  reg     [         ENTRIES-1:0] request_reg;
  reg     [         ENTRIES-1:0] request_next;
  reg                            inflight_reg;
  reg                            inflight_next;
  reg     [       BACKOFF_W-1:0] backoff_reg;
  reg     [       BACKOFF_W-1:0] backoff_next;
  reg     [           IDX_W-1:0] evict_ptr_reg;
  reg     [           IDX_W-1:0] evict_ptr_next;
  reg     [           IDX_W-1:0] evict_pick;
  reg     [           IDX_W-1:0] rotated;
  reg     [           IDX_W-1:0] inflight_idx_reg;
  reg                            evict_found;
  reg     [         ENTRIES-1:0] open_vector;
  reg     [         ENTRIES-1:0] busy_vector;
  reg     [     `BBL_MASK_W-1:0] store_bit;
  reg     [     `BBL_LINE_W-1:0] store_row;

  integer                        entry;
  integer                        step;

  assign flush_line = line_reg[flush_idx];
  assign empty      = (busy_vector == {ENTRIES{1'b0}});
  assign open_any   = (open_vector != {ENTRIES{1'b0}});

  // Look up the line and the free entry
  always @* begin
    lookup_hit    = 1'b0;
    lookup_idx    = {IDX_W{1'b0}};
    lookup_flight = 1'b0;
    lookup_mask   = {`BBL_MASK_W{1'b0}};
    free_any      = 1'b0;
    free_idx      = {IDX_W{1'b0}};
    open_vector   = {ENTRIES{1'b0}};
    busy_vector   = {ENTRIES{1'b0}};
    for (entry = ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      open_vector[entry] = (state_reg[entry] == ST_OPEN);
      busy_vector[entry] = (state_reg[entry] != ST_FREE);
      if (state_reg[entry] != ST_FREE && line_reg[entry] == lookup_line) begin
        lookup_hit    = 1'b1;
        lookup_idx    = entry[IDX_W-1:0];
        lookup_flight = (state_reg[entry] == ST_FLIGHT);
        lookup_mask   = mask_reg[entry];
      end
      if (state_reg[entry] == ST_FREE) begin
        free_any = 1'b1;
        free_idx = entry[IDX_W-1:0];
      end
    end
  end

  // Pick the next open entry to evict, round robin
  always @* begin
    evict_found = 1'b0;
    evict_pick  = evict_ptr_reg;
    for (step = ENTRIES - 1; step >= 0; step = step - 1) begin
      rotated = evict_ptr_reg + step[IDX_W-1:0];
      if (open_vector[rotated] && !request_reg[rotated]) begin
        evict_found = 1'b1;
        evict_pick  = rotated;
      end
    end
  end

  // Offer the lowest requested open entry
  always @* begin
    flush_valid = 1'b0;
    flush_idx   = {IDX_W{1'b0}};
    for (entry = ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      if (request_reg[entry] && open_vector[entry]) begin
        flush_valid = !inflight_reg && (backoff_reg == {BACKOFF_W{1'b0}});
        flush_idx   = entry[IDX_W-1:0];
      end
    end
  end

  // Collect requests and track the operation in flight
  always @* begin
    request_next   = request_reg;
    inflight_next  = inflight_reg;
    backoff_next   = backoff_reg;
    evict_ptr_next = evict_ptr_reg;
    if (backoff_reg != {BACKOFF_W{1'b0}}) begin
      backoff_next = backoff_reg - 1'b1;
    end
    if (drain) begin
      request_next = request_next | open_vector;
    end
    if (evict && evict_found) begin
      request_next[evict_pick] = 1'b1;
      evict_ptr_next = evict_pick + 1'b1;
    end
    if (line_flush) begin
      request_next[line_flush_idx] = 1'b1;
    end
    if (flush_take) begin
      inflight_next = 1'b1;
    end
    if (flush_done) begin
      inflight_next = 1'b0;
      if (flush_accept) begin
        request_next[inflight_idx_reg] = 1'b0;
      end else begin
        backoff_next = BACKOFF_COUNT;
      end
    end
    // Drop requests of entries that are no longer open
    request_next = request_next & open_vector;
  end

  always @(posedge clk) begin
    if (rst) begin
      request_reg   <= {ENTRIES{1'b0}};
      inflight_reg  <= 1'b0;
      backoff_reg   <= {BACKOFF_W{1'b0}};
      evict_ptr_reg <= {IDX_W{1'b0}};
    end else begin
      request_reg   <= request_next;
      inflight_reg  <= inflight_next;
      backoff_reg   <= backoff_next;
      evict_ptr_reg <= evict_ptr_next;
    end
  end

  // Update entry state
  always @(posedge clk) begin
    if (rst) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        state_reg[entry] <= ST_FREE;
      end
    end else begin
      if (store_en) begin
        state_reg[store_idx] <= ST_OPEN;
      end
      if (flush_done && flush_accept) begin
        state_reg[inflight_idx_reg] <= ST_FLIGHT;
      end
      if (release_en) begin
        state_reg[release_idx] <= ST_FREE;
      end
    end
  end

  always @(posedge clk) begin
    if (flush_take) begin
      inflight_idx_reg <= flush_idx;
    end
  end

  always @(posedge clk) begin
    if (store_en) begin
      line_reg[store_idx] <= store_line;
      if (store_alloc) begin
        mask_reg[store_idx] <= store_bit;
      end else begin
        mask_reg[store_idx] <= mask_reg[store_idx] | store_bit;
      end
    end
  end

  // Place the store word in its lane
  always @* begin
    store_bit             = {`BBL_MASK_W{1'b0}};
    store_bit[store_word] = 1'b1;
    store_row             = {`BBL_WORDS{store_data}};
  end

  // Keep the lines in flops, whose write mask takes one store word. The
  // second port feeds the request queue, which holds only headers.
  bbl_ram_2r1w #(
      .WIDTH  (`BBL_LINE_W),
      .DEPTH  (ENTRIES),
      .WMASK_W(`BBL_WORDS)
  ) data_ram (
      .clk     (clk),
      .rd_en   (read_en),
      .rd_addr (read_idx),
      .rd_data (read_row),
      .rd2_en  (1'b1),
      .rd2_addr(send_read_idx),
      .rd2_data(send_read_row),
      .wr_en   (store_en),
      .wr_addr (store_idx),
      .wr_data (store_row),
      .wr_mask (store_bit)
  );

endmodule
