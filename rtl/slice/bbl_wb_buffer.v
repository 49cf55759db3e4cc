// Write-back buffer

`include "bbl_defs.vh"

module bbl_wb_buffer #(
    parameter SLOTS  = `BBL_AXI_WRITES,
    parameter SLOT_W = $clog2(SLOTS)
) (
    input wire clk,
    input wire rst,
    input wire port_rst,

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
    output wire [          SLOTS-1:0] wb_slot_live,

    // Address lookup for a fetch
    input  wire                        lookup_valid,
    input  wire [`BBL_LINE_ADDR_W-1:0] lookup_addr,
    output wire                        lookup_hit,
    output wire [          SLOT_W-1:0] lookup_slot,

    // Slot read for a fill, addressed a cycle ahead
    input  wire                       read_valid,
    input  wire [         SLOT_W-1:0] read_slot,
    input  wire                       read_next_valid,
    input  wire [         SLOT_W-1:0] read_next_slot,
    input  wire                       read_next_half,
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
  localparam LINE_ADDR_W = `BBL_LINE_ADDR_W;
  localparam OFFSET_W = `BBL_OFFSET_W;
  localparam ID_W = `BBL_AXI_ID_W;
  localparam STRB_W = `BBL_AXI_DATA_W / 8;
  localparam ORDER_COUNT_W = $clog2(SLOTS + 1);
  localparam LANE_W = WORD_W + 1;
  localparam VICTIM_W = WORDS * LANE_W;
  localparam RECALL_W = HALF_WORDS * LANE_W;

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

  // Word storage
  reg     [  SLOTS*WORDS-1:0] recalled_reg;
  reg     [  SLOTS*WORDS-1:0] recalled_next;
  reg     [     VICTIM_W-1:0] victim_lanes;
  reg     [     RECALL_W-1:0] recall_lanes;
  wire    [     VICTIM_W-1:0] victim_rd_lanes;
  wire    [     RECALL_W-1:0] recall_rd_lanes;
  reg     [       HALF_W-1:0] half_data;
  reg     [   HALF_WORDS-1:0] half_poison;
  wire    [        SLOTS-1:0] complete_next;
  wire                        serve_read;
  wire                        w_read;
  wire                        rd_en;
  wire    [       SLOT_W-1:0] rd_slot;
  wire                        rd_half;
  reg     [       SLOT_W-1:0] rd_slot_reg;
  reg                         rd_half_reg;
  reg                         serve_data_reg;
  reg                         w_fresh_reg;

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
  reg                         wskid_reg;
  reg                         wskid_next;
  reg                         wskid_last_reg;
  reg     [       HALF_W-1:0] wskid_data_reg;
  reg     [   HALF_WORDS-1:0] wskid_poison_reg;
  reg                         wfresh_last_reg;
  reg                         wload_fresh;
  reg                         wload_skid;
  reg                         wpark_fresh;
  wire                        w_take;
  wire    [              1:0] w_held;
  reg     [  LINE_ADDR_W-1:0] awaddr_reg;
  reg                         werr_reg;
  reg                         werr_next;
  reg                         bready_reg;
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
  integer                     lane;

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
  assign lookup_hit = lookup_valid && (lookup_new || (|lookup_match));
  assign lookup_slot = lookup_new ? alloc_idx : lookup_idx;
  assign free = |freeable;
  assign wb_slot_free = free;
  assign wb_slot_live = live_reg;

  // Issue handshakes. A W read lands a cycle later, so one is started only
  // while the output and skid registers will still have room for it.
  assign aw_open = !awvalid_reg || m_axi_awready;
  assign w_take = wvalid_reg && m_axi_wready;
  assign w_held = {1'b0, wvalid_reg} + {1'b0, wskid_reg} + {1'b0, w_fresh_reg} - {1'b0, w_take};
  assign w_open = (w_held < 2'd2);
  assign issue = (|pending) && aw_open && order_ready;
  assign order_pop = w_read && wbeat_reg;
  assign b_take = m_axi_bvalid && m_axi_bready;
  assign b_slot = m_axi_bid[SLOT_W-1:0];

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

  // Pack words with their poison bit
  always @* begin
    for (word = 0; word < WORDS; word = word + 1) begin
      victim_lanes[word*LANE_W+:LANE_W] = {victim_poison[word], victim_data[word*WORD_W+:WORD_W]};
    end
    for (lane = 0; lane < HALF_WORDS; lane = lane + 1) begin
      recall_lanes[lane*LANE_W+:LANE_W] = {wbd_poison[lane], wbd_data[lane*WORD_W+:WORD_W]};
    end
  end

  // Victim words and recalled words go to separate RAMs, because both can
  // arrive in one cycle. A flag per word records which write came last, and
  // a recalled word wins a tie, so a read returns the newest copy of a word.
  bbl_ram_1r1w #(
      .WIDTH  (VICTIM_W),
      .DEPTH  (SLOTS),
      .WMASK_W(WORDS)
  ) u_victim_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_slot),
      .rd_data(victim_rd_lanes),
      .wr_en  (victim_valid),
      .wr_addr(victim_slot),
      .wr_data(victim_lanes),
      .wr_mask(victim_mask)
  );

  bbl_ram_1r1w #(
      .WIDTH  (RECALL_W),
      .DEPTH  (2 * SLOTS),
      .WMASK_W(HALF_WORDS)
  ) u_recall_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr({rd_slot, rd_half}),
      .rd_data(recall_rd_lanes),
      .wr_en  (wbd_valid),
      .wr_addr({wbd_slot, wbd_half}),
      .wr_data(recall_lanes),
      .wr_mask(wbd_mask)
  );

  // Track the last writer of every word
  always @* begin
    recalled_next = recalled_reg;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      for (word = 0; word < WORDS; word = word + 1) begin
        if (wbd_valid && (wbd_slot == slot[SLOT_W-1:0]) && (wbd_half == (word >= HALF_WORDS)) &&
            wbd_mask[word%HALF_WORDS]) begin
          recalled_next[slot*WORDS+word] = 1'b1;
        end else if (victim_valid && (victim_slot == slot[SLOT_W-1:0]) && victim_mask[word]) begin
          recalled_next[slot*WORDS+word] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    recalled_reg <= recalled_next;
  end

  // Share the read port. The fill reads the half it will present next cycle,
  // and only once the slot is complete. No word of a slot is written after
  // wb_ready, and wb_ready comes at least a cycle after the last write, so
  // this read never meets a write of its row. The W channel waits a cycle
  // when the fill takes the port.
  assign complete_next = live_next & victim_seen_next & ready_seen_next;
  assign serve_read = read_next_valid && complete_next[read_next_slot];
  assign w_read = w_open && order_valid && !serve_read;
  assign rd_en = serve_read || w_read;
  assign rd_slot = serve_read ? read_next_slot : order_slot;
  assign rd_half = serve_read ? read_next_half : wbeat_reg;

  always @(posedge clk) begin
    if (rst) begin
      serve_data_reg <= 1'b0;
      w_fresh_reg    <= 1'b0;
    end else begin
      serve_data_reg <= serve_read;
      w_fresh_reg    <= w_read;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_slot_reg <= rd_slot;
      rd_half_reg <= rd_half;
    end
  end

  // Merge the half that was read
  always @* begin
    for (lane = 0; lane < HALF_WORDS; lane = lane + 1) begin
      if (recalled_reg[rd_slot_reg*WORDS+rd_half_reg*HALF_WORDS+lane]) begin
        {half_poison[lane], half_data[lane*WORD_W+:WORD_W]} = recall_rd_lanes[lane*LANE_W+:LANE_W];
      end else begin
        {half_poison[lane], half_data[lane*WORD_W+:WORD_W]} =
            victim_rd_lanes[(rd_half_reg*HALF_WORDS+lane)*LANE_W+:LANE_W];
      end
    end
  end

  assign read_complete = serve_data_reg;
  assign read_data     = half_data;
  assign read_poison   = half_poison;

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

    wbeat_next = wbeat_reg;
    if (w_read) begin
      wbeat_next = !wbeat_reg;
    end

    // Fill the output register from the skid register first, then from the
    // half that lands, and park that half in the skid register otherwise
    wload_skid  = wskid_reg && (!wvalid_reg || w_take);
    wload_fresh = w_fresh_reg && !wskid_reg && (!wvalid_reg || w_take);
    wpark_fresh = w_fresh_reg && !wload_fresh;
    wvalid_next = (wvalid_reg && !w_take) || wload_skid || wload_fresh;
    wskid_next  = (wskid_reg && !wload_skid) || wpark_fresh;

    werr_next   = werr_reg && !werr_ready;
    if (b_take && m_axi_bresp[1]) begin
      werr_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wbeat_reg <= 1'b0;
      werr_reg  <= 1'b0;
    end else begin
      wbeat_reg <= wbeat_next;
      werr_reg  <= werr_next;
    end
  end

  // Clear the channel controls on the slice port reset as well, so that
  // every AXI output falls in the first cycle of it
  always @(posedge clk) begin
    if (rst || port_rst) begin
      awvalid_reg <= 1'b0;
      wvalid_reg  <= 1'b0;
      wskid_reg   <= 1'b0;
      bready_reg  <= 1'b0;
    end else begin
      awvalid_reg <= awvalid_next;
      wvalid_reg  <= wvalid_next;
      wskid_reg   <= wskid_next;
      bready_reg  <= !werr_next;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      awslot_reg <= issue_idx;
      awaddr_reg <= addr_reg[issue_idx];
    end
    if (w_read) begin
      wfresh_last_reg <= wbeat_reg;
    end
    if (wload_skid) begin
      wdata_reg <= wskid_data_reg;
      wuser_reg <= wskid_poison_reg;
      wlast_reg <= wskid_last_reg;
    end else if (wload_fresh) begin
      wdata_reg <= half_data;
      wuser_reg <= half_poison;
      wlast_reg <= wfresh_last_reg;
    end
    if (wpark_fresh) begin
      wskid_data_reg   <= half_data;
      wskid_poison_reg <= half_poison;
      wskid_last_reg   <= wfresh_last_reg;
    end
    if (b_take && m_axi_bresp[1]) begin
      werr_addr_reg <= addr_reg[b_slot];
    end
  end

  // Drive the write channels
  assign m_axi_awvalid = awvalid_reg;
  assign m_axi_awid    = {{(ID_W - SLOT_W) {1'b0}}, awslot_reg};
  assign m_axi_awaddr  = {awaddr_reg, {OFFSET_W{1'b0}}};
  assign m_axi_awlen   = `BBL_AXI_LEN;
  assign m_axi_awsize  = `BBL_AXI_SIZE;
  assign m_axi_awburst = `BBL_AXI_BURST_INCR;
  assign m_axi_wvalid  = wvalid_reg;
  assign m_axi_wdata   = wdata_reg;
  assign m_axi_wstrb   = {STRB_W{1'b1}};
  assign m_axi_wuser   = wuser_reg;
  assign m_axi_wlast   = wlast_reg;
  assign m_axi_bready  = bready_reg;
  assign werr_valid    = werr_reg;
  assign werr_addr     = {werr_addr_reg, {OFFSET_W{1'b0}}};

endmodule
