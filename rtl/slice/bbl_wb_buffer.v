// Write-back buffer

`include "bbl_defs.vh"

module bbl_wb_buffer #(
    parameter SLOTS  = `BBL_AXI_WRITES,
    parameter SLOT_W = $clog2(SLOTS)
) (
    input wire clk,
    input wire rst,

    // Allocation at S4
    output wire [          SLOT_W-1:0] wb_alloc_idx,
    input  wire                        s4_wb_alloc,
    input  wire [`BBL_LINE_ADDR_W-1:0] s4_wb_addr,
    input  wire                        s4_wb_dirty,

    // Victim words from the data path
    input wire                   victim_valid,
    input wire [     SLOT_W-1:0] victim_slot,
    input wire [ `BBL_WORDS-1:0] victim_mask,
    input wire [`BBL_LINE_W-1:0] victim_data,
    input wire [ `BBL_WORDS-1:0] victim_poison,

    // Recalled words from the TSB
    input  wire                       wbd_valid,
    input  wire [         SLOT_W-1:0] wbd_slot,
    input  wire                       wbd_half,
    input  wire [`BBL_HALF_WORDS-1:0] wbd_mask,
    input  wire [    `BBL_HALF_W-1:0] wbd_data,
    input  wire [`BBL_HALF_WORDS-1:0] wbd_poison,
    input  wire                       wb_ready,
    input  wire [         SLOT_W-1:0] wb_ready_slot,
    output wire                       wb_slot_free,

    // Address lookup for a fetch
    input  wire                        lookup_valid,
    input  wire [`BBL_LINE_ADDR_W-1:0] lookup_addr,
    output wire                        lookup_hit,
    output wire [          SLOT_W-1:0] lookup_slot,

    // Slot read for a fill
    input  wire                       read_valid,
    input  wire [         SLOT_W-1:0] read_slot,
    input  wire                       read_half,
    output wire                       read_complete,
    output wire [    `BBL_HALF_W-1:0] read_data,
    output wire [`BBL_HALF_WORDS-1:0] read_poison,

    // AXI write address
    output wire [    `BBL_AXI_ID_W-1:0] m_axi_awid,
    output wire [      `BBL_ADDR_W-1:0] m_axi_awaddr,
    output wire [                  7:0] m_axi_awlen,
    output wire [                  2:0] m_axi_awsize,
    output wire [                  1:0] m_axi_awburst,
    output wire                         m_axi_awvalid,
    input  wire                         m_axi_awready,
    // AXI write data
    output wire [  `BBL_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`BBL_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire [  `BBL_AXI_USER_W-1:0] m_axi_wuser,
    output wire                         m_axi_wlast,
    output wire                         m_axi_wvalid,
    input  wire                         m_axi_wready,
    // AXI write response
    /* verilator lint_off UNUSEDSIGNAL */
    // IDs above the slot count are never issued
    input  wire [    `BBL_AXI_ID_W-1:0] m_axi_bid,
    // Only the error bit of the response is used
    input  wire [                  1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                         m_axi_bvalid,
    output wire                         m_axi_bready,

    // Write error report
    output wire                   werr_valid,
    output wire [`BBL_ADDR_W-1:0] werr_addr,
    input  wire                   werr_ready
);

  localparam WORDS = `BBL_WORDS;
  localparam WORD_W = `BBL_WORD_W;
  localparam HALF_W = `BBL_HALF_W;
  localparam HALF_WORDS = `BBL_HALF_WORDS;
  localparam LINE_W = `BBL_LINE_W;
  localparam LINE_ADDR_W = `BBL_LINE_ADDR_W;
  localparam OFFSET_W = `BBL_OFFSET_W;
  localparam ID_W = `BBL_AXI_ID_W;
  localparam STRB_W = `BBL_AXI_DATA_W / 8;
  localparam ORDER_COUNT_W = $clog2(SLOTS + 1);

  // Slot state
  reg     [        SLOTS-1:0] live_reg;
  reg     [        SLOTS-1:0] live_next;
  reg     [        SLOTS-1:0] victim_seen_reg;
  reg     [        SLOTS-1:0] victim_seen_next;
  reg     [        SLOTS-1:0] ready_seen_reg;
  reg     [        SLOTS-1:0] ready_seen_next;
  reg     [        SLOTS-1:0] dirty_reg;
  reg     [        SLOTS-1:0] dirty_next;
  reg     [        SLOTS-1:0] issued_reg;
  reg     [        SLOTS-1:0] issued_next;
  reg     [        SLOTS-1:0] written_reg;
  reg     [        SLOTS-1:0] written_next;
  reg     [        SLOTS-1:0] newest_reg;
  reg     [        SLOTS-1:0] newest_next;
  reg     [        SLOTS-1:0] pred_valid_reg;
  reg     [        SLOTS-1:0] pred_valid_next;
  reg     [       SLOT_W-1:0] pred_reg         [0:SLOTS-1];
  reg     [  LINE_ADDR_W-1:0] addr_reg         [0:SLOTS-1];
  reg     [       LINE_W-1:0] data_reg         [0:SLOTS-1];
  reg     [        WORDS-1:0] poison_reg       [0:SLOTS-1];

  // Write channel registers
  reg                         awvalid_reg;
  reg                         awvalid_next;
  reg     [       SLOT_W-1:0] awslot_reg;
  reg                         wvalid_reg;
  reg                         wvalid_next;
  reg                         wbeat_reg;
  reg                         wbeat_next;
  reg                         wlast_reg;
  reg     [       HALF_W-1:0] wdata_reg;
  reg     [   HALF_WORDS-1:0] wuser_reg;
  reg                         werr_reg;
  reg                         werr_next;
  reg     [  LINE_ADDR_W-1:0] werr_addr_reg;

  // Slot selection
  reg     [       SLOT_W-1:0] alloc_idx;
  reg     [       SLOT_W-1:0] free_idx;
  reg     [       SLOT_W-1:0] issue_idx;
  reg     [       SLOT_W-1:0] lookup_idx;
  reg     [       SLOT_W-1:0] pred_idx;
  wire    [        SLOTS-1:0] alloc_match;
  wire    [        SLOTS-1:0] lookup_match;
  wire    [        SLOTS-1:0] complete;
  wire    [        SLOTS-1:0] hold;
  wire    [        SLOTS-1:0] freeable;
  wire    [        SLOTS-1:0] pending;
  wire                        lookup_new;
  wire                        free;
  wire                        issue;
  wire                        aw_open;
  wire                        w_open;
  wire                        b_take;
  wire    [       SLOT_W-1:0] b_slot;

  // Write order queue
  wire                        order_ready;
  wire                        order_valid;
  wire    [       SLOT_W-1:0] order_slot;
  wire                        order_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is read only by the bound checker
  wire    [ORDER_COUNT_W-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  integer                     slot;
  integer                     word;

  // Compare addresses against live slots
  genvar match_index;
  generate
    for (match_index = 0; match_index < SLOTS; match_index = match_index + 1) begin : match_gen
      assign alloc_match[match_index] = live_reg[match_index] && newest_reg[match_index] &&
          (addr_reg[match_index] == s4_wb_addr);
      assign lookup_match[match_index] = live_reg[match_index] && newest_reg[match_index] &&
          (addr_reg[match_index] == lookup_addr);
      assign hold[match_index] = (read_valid && (read_slot == match_index)) ||
          (lookup_valid && lookup_match[match_index]);
    end
  endgenerate

  assign complete   = live_reg & victim_seen_reg & ready_seen_reg;
  assign freeable   = complete & (~dirty_reg | written_reg) & ~pred_valid_reg & ~hold;
  assign pending    = complete & dirty_reg & ~issued_reg & ~pred_valid_reg;
  assign lookup_new = s4_wb_alloc && (s4_wb_addr == lookup_addr);

  // Encode slot choices
  always @* begin
    alloc_idx  = {SLOT_W{1'b0}};
    free_idx   = {SLOT_W{1'b0}};
    issue_idx  = {SLOT_W{1'b0}};
    lookup_idx = {SLOT_W{1'b0}};
    pred_idx   = {SLOT_W{1'b0}};
    for (slot = SLOTS - 1; slot >= 0; slot = slot - 1) begin
      if (!live_reg[slot]) begin
        alloc_idx = slot[SLOT_W-1:0];
      end
      if (freeable[slot]) begin
        free_idx = slot[SLOT_W-1:0];
      end
      if (pending[slot]) begin
        issue_idx = slot[SLOT_W-1:0];
      end
      if (lookup_match[slot]) begin
        lookup_idx = slot[SLOT_W-1:0];
      end
      if (alloc_match[slot]) begin
        pred_idx = slot[SLOT_W-1:0];
      end
    end
  end

  assign wb_alloc_idx = alloc_idx;
  assign lookup_hit   = lookup_valid && (lookup_new || (|lookup_match));
  assign lookup_slot  = lookup_new ? alloc_idx : lookup_idx;
  assign free         = |freeable;
  assign wb_slot_free = free;

  // Issue handshakes
  assign aw_open      = !awvalid_reg || m_axi_awready;
  assign w_open       = !wvalid_reg || m_axi_wready;
  assign issue        = (|pending) && aw_open && order_ready;
  assign order_pop    = w_open && order_valid && wbeat_reg;
  assign b_take       = m_axi_bvalid && m_axi_bready;
  assign b_slot       = m_axi_bid[SLOT_W-1:0];

  // Update slot flags
  always @* begin
    live_next        = live_reg;
    victim_seen_next = victim_seen_reg;
    ready_seen_next  = ready_seen_reg;
    dirty_next       = dirty_reg;
    issued_next      = issued_reg;
    written_next     = written_reg;
    newest_next      = newest_reg;
    pred_valid_next  = pred_valid_reg;

    // Release the freed slot and its successor
    if (free) begin
      live_next[free_idx] = 1'b0;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (pred_valid_reg[slot] && (pred_reg[slot] == free_idx)) begin
          pred_valid_next[slot] = 1'b0;
        end
      end
    end

    // Open a slot, superseding an older live slot of the same line
    if (s4_wb_alloc) begin
      live_next[alloc_idx]        = 1'b1;
      victim_seen_next[alloc_idx] = 1'b0;
      ready_seen_next[alloc_idx]  = 1'b0;
      dirty_next[alloc_idx]       = s4_wb_dirty;
      issued_next[alloc_idx]      = 1'b0;
      written_next[alloc_idx]     = 1'b0;
      newest_next[alloc_idx]      = 1'b1;
      pred_valid_next[alloc_idx]  = (|alloc_match) && !(free && (free_idx == pred_idx));
      if (|alloc_match) begin
        newest_next[pred_idx] = 1'b0;
      end
    end

    if (victim_valid) begin
      victim_seen_next[victim_slot] = 1'b1;
    end

    // Recalled words may be modified
    if (wbd_valid) begin
      dirty_next[wbd_slot] = 1'b1;
    end

    if (wb_ready) begin
      ready_seen_next[wb_ready_slot] = 1'b1;
    end

    if (issue) begin
      issued_next[issue_idx] = 1'b1;
    end

    if (b_take) begin
      written_next[b_slot] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      live_reg        <= {SLOTS{1'b0}};
      victim_seen_reg <= {SLOTS{1'b0}};
      ready_seen_reg  <= {SLOTS{1'b0}};
      dirty_reg       <= {SLOTS{1'b0}};
      issued_reg      <= {SLOTS{1'b0}};
      written_reg     <= {SLOTS{1'b0}};
      newest_reg      <= {SLOTS{1'b0}};
      pred_valid_reg  <= {SLOTS{1'b0}};
    end else begin
      live_reg        <= live_next;
      victim_seen_reg <= victim_seen_next;
      ready_seen_reg  <= ready_seen_next;
      dirty_reg       <= dirty_next;
      issued_reg      <= issued_next;
      written_reg     <= written_next;
      newest_reg      <= newest_next;
      pred_valid_reg  <= pred_valid_next;
    end
  end

  // Record the slot address
  always @(posedge clk) begin
    if (s4_wb_alloc) begin
      addr_reg[alloc_idx] <= s4_wb_addr;
      pred_reg[alloc_idx] <= pred_idx;
    end
  end

  // Merge words, recalled ones over the victim read
  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      for (word = 0; word < WORDS; word = word + 1) begin
        if (wbd_valid && (wbd_slot == slot[SLOT_W-1:0]) && (wbd_half == (word >= HALF_WORDS)) &&
            wbd_mask[word%HALF_WORDS]) begin
          data_reg[slot][word*WORD_W+:WORD_W] <= wbd_data[(word%HALF_WORDS)*WORD_W+:WORD_W];
          poison_reg[slot][word] <= wbd_poison[word%HALF_WORDS];
        end else if (victim_valid && (victim_slot == slot[SLOT_W-1:0]) && victim_mask[word]) begin
          data_reg[slot][word*WORD_W+:WORD_W] <= victim_data[word*WORD_W+:WORD_W];
          poison_reg[slot][word] <= victim_poison[word];
        end
      end
    end
  end

  // Read a half-line for a fill
  assign read_complete = complete[read_slot];
  assign read_data     = data_reg[read_slot][read_half*HALF_W+:HALF_W];
  assign read_poison   = poison_reg[read_slot][read_half*HALF_WORDS+:HALF_WORDS];

  // Queue slots for the W channel in AW order
  bbl_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(SLOTS)
  ) u_order_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(issue),
      .s_data (issue_idx),
      .s_ready(order_ready),
      .m_valid(order_valid),
      .m_data (order_slot),
      .m_ready(order_pop),
      .count  (order_count)
  );

  // Advance the AW, W and error registers
  always @* begin
    awvalid_next = awvalid_reg && !m_axi_awready;
    if (issue) begin
      awvalid_next = 1'b1;
    end

    wvalid_next = wvalid_reg && !m_axi_wready;
    wbeat_next  = wbeat_reg;
    if (w_open && order_valid) begin
      wvalid_next = 1'b1;
      wbeat_next  = !wbeat_reg;
    end

    werr_next = werr_reg && !werr_ready;
    if (b_take && m_axi_bresp[1]) begin
      werr_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      awvalid_reg <= 1'b0;
      wvalid_reg  <= 1'b0;
      wbeat_reg   <= 1'b0;
      werr_reg    <= 1'b0;
    end else begin
      awvalid_reg <= awvalid_next;
      wvalid_reg  <= wvalid_next;
      wbeat_reg   <= wbeat_next;
      werr_reg    <= werr_next;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      awslot_reg <= issue_idx;
    end
    if (w_open && order_valid) begin
      wdata_reg <= data_reg[order_slot][wbeat_reg*HALF_W+:HALF_W];
      wuser_reg <= poison_reg[order_slot][wbeat_reg*HALF_WORDS+:HALF_WORDS];
      wlast_reg <= wbeat_reg;
    end
    if (b_take && m_axi_bresp[1]) begin
      werr_addr_reg <= addr_reg[b_slot];
    end
  end

  // Drive the write channels
  assign m_axi_awvalid = awvalid_reg && !rst;
  assign m_axi_awid    = {{(ID_W - SLOT_W) {1'b0}}, awslot_reg};
  assign m_axi_awaddr  = {addr_reg[awslot_reg], {OFFSET_W{1'b0}}};
  assign m_axi_awlen   = `BBL_AXI_LEN;
  assign m_axi_awsize  = `BBL_AXI_SIZE;
  assign m_axi_awburst = `BBL_AXI_BURST_INCR;
  assign m_axi_wvalid  = wvalid_reg && !rst;
  assign m_axi_wdata   = wdata_reg;
  assign m_axi_wstrb   = {STRB_W{1'b1}};
  assign m_axi_wuser   = wuser_reg;
  assign m_axi_wlast   = wlast_reg;
  assign m_axi_bready  = !werr_reg && !rst;
  assign werr_valid    = werr_reg;
  assign werr_addr     = {werr_addr_reg, {OFFSET_W{1'b0}}};

endmodule
