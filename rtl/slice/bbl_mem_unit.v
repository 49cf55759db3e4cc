// Victim and memory unit

`include "bbl_defs.vh"

module bbl_mem_unit #(
    parameter WB_SLOTS  = `BBL_AXI_WRITES,
    parameter WB_SLOT_W = $clog2(WB_SLOTS)
) (
    input wire clk,
    input wire rst,
    input wire port_rst,

    // Fetches from S4
    input wire                        mem_rd_valid,
    input wire [`BBL_LINE_ADDR_W-1:0] mem_rd_addr,
    input wire [  `BBL_TSB_IDX_W-1:0] mem_rd_tsb,

    // Write-back allocation at S4
    output wire [       WB_SLOT_W-1:0] wb_alloc_idx,
    input  wire                        s4_wb_alloc,
    input  wire [`BBL_LINE_ADDR_W-1:0] s4_wb_addr,
    input  wire                        s4_wb_dirty,

    // Victim words from the data path
    input wire                   victim_valid,
    input wire [  WB_SLOT_W-1:0] victim_slot,
    input wire [ `BBL_WORDS-1:0] victim_mask,
    input wire [`BBL_LINE_W-1:0] victim_data,
    input wire [ `BBL_WORDS-1:0] victim_poison,

    // Recalled words and victim completion from the TSB
    input  wire                       wbd_valid,
    input  wire [      WB_SLOT_W-1:0] wbd_slot,
    input  wire                       wbd_half,
    input  wire [`BBL_HALF_WORDS-1:0] wbd_mask,
    input  wire [    `BBL_HALF_W-1:0] wbd_data,
    input  wire [`BBL_HALF_WORDS-1:0] wbd_poison,
    input  wire                       wb_ready,
    input  wire [      WB_SLOT_W-1:0] wb_ready_slot,
    output wire                       wb_slot_free,
    output wire [       WB_SLOTS-1:0] wb_slot_live,

    // Fill port of the TSB
    output wire                       fill_valid,
    output wire [ `BBL_TSB_IDX_W-1:0] fill_tsb,
    output wire                       fill_half,
    output wire [    `BBL_HALF_W-1:0] fill_data,
    output wire [`BBL_HALF_WORDS-1:0] fill_poison,
    input  wire                       fill_ready,

    // Memory error report
    output wire                   axi_err_valid,
    output wire [`BBL_ADDR_W-1:0] axi_err_addr,

    // AXI4 master
    output wire [    `BBL_AXI_ID_W-1:0] m_axi_awid,
    output wire [      `BBL_ADDR_W-1:0] m_axi_awaddr,
    output wire [                  7:0] m_axi_awlen,
    output wire [                  2:0] m_axi_awsize,
    output wire [                  1:0] m_axi_awburst,
    output wire                         m_axi_awvalid,
    input  wire                         m_axi_awready,
    output wire [  `BBL_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`BBL_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire [  `BBL_AXI_USER_W-1:0] m_axi_wuser,
    output wire                         m_axi_wlast,
    output wire                         m_axi_wvalid,
    input  wire                         m_axi_wready,
    input  wire [    `BBL_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                  1:0] m_axi_bresp,
    input  wire                         m_axi_bvalid,
    output wire                         m_axi_bready,
    output wire [    `BBL_AXI_ID_W-1:0] m_axi_arid,
    output wire [      `BBL_ADDR_W-1:0] m_axi_araddr,
    output wire [                  7:0] m_axi_arlen,
    output wire [                  2:0] m_axi_arsize,
    output wire [                  1:0] m_axi_arburst,
    output wire                         m_axi_arvalid,
    input  wire                         m_axi_arready,
    input  wire [    `BBL_AXI_ID_W-1:0] m_axi_rid,
    input  wire [  `BBL_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                  1:0] m_axi_rresp,
    input  wire [  `BBL_AXI_USER_W-1:0] m_axi_ruser,
    input  wire                         m_axi_rlast,
    input  wire                         m_axi_rvalid,
    output wire                         m_axi_rready
);

  localparam LINE_ADDR_W = `BBL_LINE_ADDR_W;
  localparam TSB_IDX_W = `BBL_TSB_IDX_W;
  localparam OFFSET_W = `BBL_OFFSET_W;
  localparam HALF_W = `BBL_HALF_W;
  localparam HALF_WORDS = `BBL_HALF_WORDS;
  localparam FETCH_DEPTH = `BBL_TSB_ENTRIES;
  localparam FETCH_W = LINE_ADDR_W + TSB_IDX_W;
  localparam FETCH_COUNT_W = $clog2(FETCH_DEPTH + 1);

  // Fetch queue
  wire                      fetch_push;
  wire [       FETCH_W-1:0] fetch_push_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // One place per TSB entry, so the queue never fills. The bound checker asserts it.
  wire                      fetch_ready;
  wire [ FETCH_COUNT_W-1:0] fetch_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      fetch_valid;
  wire [       FETCH_W-1:0] fetch_data;
  wire                      fetch_pop;

  // Dispatch register
  reg                       disp_valid_reg;
  reg                       disp_valid_next;
  reg  [   LINE_ADDR_W-1:0] disp_addr_reg;
  reg  [     TSB_IDX_W-1:0] disp_tsb_reg;
  wire                      disp_take;
  wire                      disp_to_slot;
  wire                      disp_to_axi;

  // Slot lookup and read
  wire                      lookup_hit;
  wire [     WB_SLOT_W-1:0] lookup_slot;
  wire                      slot_complete;
  wire [        HALF_W-1:0] slot_data;
  wire [    HALF_WORDS-1:0] slot_poison;

  // Fill from a slot
  reg                       serve_busy_reg;
  reg                       serve_busy_next;
  reg                       serve_half_reg;
  reg                       serve_half_next;
  reg  [     WB_SLOT_W-1:0] serve_slot_reg;
  wire [     WB_SLOT_W-1:0] serve_slot_next;
  reg  [     TSB_IDX_W-1:0] serve_tsb_reg;
  wire                      serve_valid;
  wire                      serve_accept;

  // Fill from memory
  wire                      track_ready;
  wire                      beat_valid;
  wire [     TSB_IDX_W-1:0] beat_tsb;
  wire                      beat_half;
  wire [        HALF_W-1:0] beat_data;
  wire [    HALF_WORDS-1:0] beat_poison;
  wire                      beat_error;
  wire [   LINE_ADDR_W-1:0] beat_addr;
  wire                      beat_accept;
  /* verilator lint_off UNUSEDSIGNAL */
  // Entry occupancy is read only by the bound checker
  wire [`BBL_AXI_READS-1:0] track_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fill arbitration
  reg                       prefer_serve_reg;
  reg                       prefer_serve_next;
  reg                       locked_reg;
  reg                       locked_next;
  reg                       locked_serve_reg;
  wire                      select_serve;

  // Error report
  wire                      werr_valid;
  wire [   `BBL_ADDR_W-1:0] werr_addr;
  wire                      rerr_now;

  // Queue fetches
  assign fetch_push      = mem_rd_valid;
  assign fetch_push_data = {mem_rd_addr, mem_rd_tsb};

  bbl_ram_fifo #(
      .WIDTH(FETCH_W),
      .DEPTH(FETCH_DEPTH)
  ) u_fetch_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(fetch_push),
      .s_data (fetch_push_data),
      .s_ready(fetch_ready),
      .m_valid(fetch_valid),
      .m_data (fetch_data),
      .m_ready(fetch_pop),
      .count  (fetch_count)
  );

  // Route the head fetch to a slot or to memory
  assign disp_to_slot = disp_valid_reg && lookup_hit && !serve_busy_reg;
  assign disp_to_axi  = disp_valid_reg && !lookup_hit;
  assign disp_take    = disp_to_slot || (disp_to_axi && track_ready);
  assign fetch_pop    = !disp_valid_reg || disp_take;

  always @* begin
    disp_valid_next = disp_valid_reg && !disp_take;
    if (fetch_pop && fetch_valid) begin
      disp_valid_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      disp_valid_reg <= 1'b0;
    end else begin
      disp_valid_reg <= disp_valid_next;
    end
  end

  always @(posedge clk) begin
    if (fetch_pop && fetch_valid) begin
      {disp_addr_reg, disp_tsb_reg} <= fetch_data;
    end
  end

  // Read tracker and AR/R channels
  bbl_read_tracker u_read_tracker (
      .clk          (clk),
      .rst          (rst),
      .port_rst     (port_rst),
      .s_fetch_valid(disp_to_axi),
      .s_fetch_addr (disp_addr_reg),
      .s_fetch_tsb  (disp_tsb_reg),
      .s_fetch_ready(track_ready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_ruser  (m_axi_ruser),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_beat_valid (beat_valid),
      .m_beat_tsb   (beat_tsb),
      .m_beat_half  (beat_half),
      .m_beat_data  (beat_data),
      .m_beat_poison(beat_poison),
      .m_beat_error (beat_error),
      .m_beat_addr  (beat_addr),
      .m_beat_ready (beat_accept),
      .busy         (track_busy)
  );

  // Write-back slots and AW/W/B channels
  bbl_wb_buffer #(
      .SLOTS (WB_SLOTS),
      .SLOT_W(WB_SLOT_W)
  ) u_wb_buffer (
      .clk            (clk),
      .rst            (rst),
      .port_rst       (port_rst),
      .wb_alloc_idx   (wb_alloc_idx),
      .s4_wb_alloc    (s4_wb_alloc),
      .s4_wb_addr     (s4_wb_addr),
      .s4_wb_dirty    (s4_wb_dirty),
      .victim_valid   (victim_valid),
      .victim_slot    (victim_slot),
      .victim_mask    (victim_mask),
      .victim_data    (victim_data),
      .victim_poison  (victim_poison),
      .wbd_valid      (wbd_valid),
      .wbd_slot       (wbd_slot),
      .wbd_half       (wbd_half),
      .wbd_mask       (wbd_mask),
      .wbd_data       (wbd_data),
      .wbd_poison     (wbd_poison),
      .wb_ready       (wb_ready),
      .wb_ready_slot  (wb_ready_slot),
      .wb_slot_free   (wb_slot_free),
      .wb_slot_live   (wb_slot_live),
      .lookup_valid   (disp_valid_reg),
      .lookup_addr    (disp_addr_reg),
      .lookup_hit     (lookup_hit),
      .lookup_slot    (lookup_slot),
      .read_valid     (serve_busy_reg),
      .read_slot      (serve_slot_reg),
      .read_next_valid(serve_busy_next),
      .read_next_slot (serve_slot_next),
      .read_next_half (serve_half_next),
      .read_complete  (slot_complete),
      .read_data      (slot_data),
      .read_poison    (slot_poison),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wuser    (m_axi_wuser),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .werr_valid     (werr_valid),
      .werr_addr      (werr_addr),
      .werr_ready     (!rerr_now)
  );

  // Serve a fetch from its slot once the slot holds the whole line
  assign serve_valid = serve_busy_reg && slot_complete;

  always @* begin
    serve_busy_next = serve_busy_reg;
    serve_half_next = serve_half_reg;
    if (serve_accept) begin
      serve_busy_next = !serve_half_reg;
      serve_half_next = !serve_half_reg;
    end
    if (disp_to_slot) begin
      serve_busy_next = 1'b1;
      serve_half_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      serve_busy_reg <= 1'b0;
      serve_half_reg <= 1'b0;
    end else begin
      serve_busy_reg <= serve_busy_next;
      serve_half_reg <= serve_half_next;
    end
  end

  // Address the slot read a cycle ahead
  assign serve_slot_next = disp_to_slot ? lookup_slot : serve_slot_reg;

  always @(posedge clk) begin
    if (disp_to_slot) begin
      serve_slot_reg <= lookup_slot;
      serve_tsb_reg  <= disp_tsb_reg;
    end
  end

  // Share the fill port. A refused beat keeps the port until it is taken.
  assign select_serve = locked_reg ? locked_serve_reg :
      (serve_valid && (!beat_valid || prefer_serve_reg));
  assign serve_accept = select_serve && serve_valid && fill_ready;
  assign beat_accept = !select_serve && beat_valid && fill_ready;

  assign fill_valid = select_serve ? serve_valid : beat_valid;
  assign fill_tsb = select_serve ? serve_tsb_reg : beat_tsb;
  assign fill_half = select_serve ? serve_half_reg : beat_half;
  assign fill_data = select_serve ? slot_data : beat_data;
  assign fill_poison = select_serve ? slot_poison : beat_poison;

  always @* begin
    prefer_serve_next = prefer_serve_reg;
    if (serve_valid && beat_valid && fill_ready) begin
      prefer_serve_next = !select_serve;
    end
    locked_next = fill_valid && !fill_ready;
  end

  always @(posedge clk) begin
    if (rst) begin
      prefer_serve_reg <= 1'b0;
      locked_reg       <= 1'b0;
    end else begin
      prefer_serve_reg <= prefer_serve_next;
      locked_reg       <= locked_next;
    end
  end

  always @(posedge clk) begin
    locked_serve_reg <= select_serve;
  end

  // Report memory errors, read errors first
  assign rerr_now      = beat_accept && beat_error;
  assign axi_err_valid = rerr_now || werr_valid;
  assign axi_err_addr  = rerr_now ? {beat_addr, {OFFSET_W{1'b0}}} : werr_addr;

endmodule
