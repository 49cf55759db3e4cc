// AXI read tracker

`include "bbl_defs.vh"

module bbl_read_tracker (
    input wire clk,
    input wire rst,
    input wire port_rst,

    // Fetch from the dispatch stage
    input  wire                        s_fetch_valid,
    input  wire [`BBL_LINE_ADDR_W-1:0] s_fetch_addr,
    input  wire [  `BBL_TSB_IDX_W-1:0] s_fetch_tsb,
    output wire                        s_fetch_ready,

    // AXI read address
    output wire [  `BBL_AXI_ID_W-1:0] m_axi_arid,
    output wire [    `BBL_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    // AXI read data
    input  wire [  `BBL_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`BBL_AXI_DATA_W-1:0] m_axi_rdata,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the error bit of the response is used
    input  wire [                1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`BBL_AXI_USER_W-1:0] m_axi_ruser,
    /* verilator lint_off UNUSEDSIGNAL */
    // Beat order is tracked per ID, and the bound checker compares rlast with it
    input  wire                       m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,

    // Fill beats
    output wire                        m_beat_valid,
    output wire [  `BBL_TSB_IDX_W-1:0] m_beat_tsb,
    output wire                        m_beat_half,
    output wire [     `BBL_HALF_W-1:0] m_beat_data,
    output wire [ `BBL_HALF_WORDS-1:0] m_beat_poison,
    output wire                        m_beat_error,
    output wire [`BBL_LINE_ADDR_W-1:0] m_beat_addr,
    input  wire                        m_beat_ready,

    // Entries in use
    output wire [`BBL_AXI_READS-1:0] busy
);

  localparam READS = `BBL_AXI_READS;
  localparam ID_W = `BBL_AXI_ID_W;
  localparam LINE_ADDR_W = `BBL_LINE_ADDR_W;
  localparam TSB_IDX_W = `BBL_TSB_IDX_W;
  localparam OFFSET_W = `BBL_OFFSET_W;
  localparam HALF_W = `BBL_HALF_W;
  localparam HALF_WORDS = `BBL_HALF_WORDS;
  localparam USER_W = `BBL_AXI_USER_W;
  localparam R_FIFO_DEPTH = 2;
  localparam R_FIFO_W = ID_W + 1 + USER_W + HALF_W;
  localparam R_COUNT_W = $clog2(R_FIFO_DEPTH + 1);
  localparam ENTRY_W = LINE_ADDR_W + TSB_IDX_W;
  localparam [R_COUNT_W-1:0] R_EMPTY = 0;
  localparam [R_COUNT_W-1:0] R_ONE = 1;
  localparam [R_COUNT_W-1:0] R_FULL = R_FIFO_DEPTH;

  // Entry state
  reg     [      READS-1:0] busy_reg;
  reg     [      READS-1:0] busy_next;
  reg     [      READS-1:0] beat_reg;
  reg     [      READS-1:0] beat_next;
  reg     [      READS-1:0] err_seen_reg;
  reg     [      READS-1:0] err_seen_next;

  // Entry table
  wire    [    ENTRY_W-1:0] entry_data;
  wire    [LINE_ADDR_W-1:0] head_addr;
  wire    [  TSB_IDX_W-1:0] head_tsb;
  reg     [       ID_W-1:0] next_head_id;
  reg     [       ID_W-1:0] tail_id_reg;

  // Read address register
  reg                       arvalid_reg;
  reg                       arvalid_next;
  reg     [       ID_W-1:0] arid_reg;
  reg     [LINE_ADDR_W-1:0] araddr_reg;

  reg     [       ID_W-1:0] free_idx;
  wire                      any_free;
  wire                      ar_open;
  wire                      take;

  // R buffer
  wire                      r_push;
  wire                      r_ready;
  wire    [   R_FIFO_W-1:0] r_push_data;
  wire                      r_head_valid;
  wire    [   R_FIFO_W-1:0] r_head_data;
  wire    [  R_COUNT_W-1:0] r_count;
  wire                      r_take;
  wire    [  R_COUNT_W-1:0] r_count_next;
  reg                       rready_reg;
  wire    [       ID_W-1:0] head_id;
  wire    [     USER_W-1:0] head_user;
  wire    [     HALF_W-1:0] head_data;
  wire                      head_error;
  wire                      pop;

  integer                   entry;

  // Pick the lowest free entry
  always @* begin
    free_idx = {ID_W{1'b0}};
    for (entry = READS - 1; entry >= 0; entry = entry - 1) begin
      if (!busy_reg[entry]) begin
        free_idx = entry[ID_W-1:0];
      end
    end
  end

  assign any_free      = ~&busy_reg;
  assign ar_open       = !arvalid_reg || m_axi_arready;
  assign s_fetch_ready = !rst && any_free && ar_open;
  assign take          = s_fetch_valid && s_fetch_ready;

  // Drive the read address
  assign m_axi_arvalid = arvalid_reg;
  assign m_axi_arid    = arid_reg;
  assign m_axi_araddr  = {araddr_reg, {OFFSET_W{1'b0}}};
  assign m_axi_arlen   = `BBL_AXI_LEN;
  assign m_axi_arsize  = `BBL_AXI_SIZE;
  assign m_axi_arburst = `BBL_AXI_BURST_INCR;

  // Buffer read beats
  assign r_push_data   = {m_axi_rid, m_axi_rresp[1], m_axi_ruser, m_axi_rdata};
  assign r_push        = m_axi_rvalid && rready_reg;
  assign m_axi_rready  = rready_reg;

  bbl_fifo #(
      .WIDTH(R_FIFO_W),
      .DEPTH(R_FIFO_DEPTH)
  ) u_r_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(r_push),
      .s_data (r_push_data),
      .s_ready(r_ready),
      .m_valid(r_head_valid),
      .m_data (r_head_data),
      .m_ready(m_beat_ready),
      .count  (r_count)
  );

  assign {head_id, head_error, head_user, head_data} = r_head_data;
  assign r_take = r_push && r_ready;
  assign pop = r_head_valid && m_beat_ready;
  assign r_count_next = r_count + r_take - pop;

  // Register rready as the buffer's room in the next cycle. The slice port
  // reset clears it a cycle before the unit enters reset.
  always @(posedge clk) begin
    if (rst || port_rst) begin
      rready_reg <= 1'b0;
    end else begin
      rready_reg <= (r_count_next != R_FULL);
    end
  end

  // Find next cycle's head beat. The buffer holds two beats, so the second
  // one is always the last beat taken.
  always @* begin
    next_head_id = head_id;
    if ((r_count == R_EMPTY) || ((r_count == R_ONE) && pop)) begin
      next_head_id = m_axi_rid;
    end else if ((r_count == R_FULL) && pop) begin
      next_head_id = tail_id_reg;
    end
  end

  always @(posedge clk) begin
    if (r_take) begin
      tail_id_reg <= m_axi_rid;
    end
  end

  // Read the head's entry a cycle ahead. An entry is written only while no
  // beat of its ID can arrive, so the read never meets the write.
  bbl_ram_1r1w #(
      .WIDTH     (ENTRY_W),
      .DEPTH     (READS),
      .WMASK_W   (1),
      .FLOP_LIMIT(0)
  ) u_entry_ram (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(next_head_id),
      .rd_data(entry_data),
      .wr_en  (take),
      .wr_addr(free_idx),
      .wr_data({s_fetch_addr, s_fetch_tsb}),
      .wr_mask(1'b1)
  );

  assign {head_addr, head_tsb} = entry_data;

  // Present the head beat
  assign m_beat_valid = r_head_valid;
  assign m_beat_tsb = head_tsb;
  assign m_beat_half = beat_reg[head_id];
  assign m_beat_data = head_data;
  assign m_beat_poison = head_user | {HALF_WORDS{head_error}};
  assign m_beat_error = head_error && !err_seen_reg[head_id];
  assign m_beat_addr = head_addr;
  assign busy = busy_reg;

  // Update entry state
  always @* begin
    busy_next     = busy_reg;
    beat_next     = beat_reg;
    err_seen_next = err_seen_reg;
    arvalid_next  = arvalid_reg && !m_axi_arready;
    if (take) begin
      busy_next[free_idx]     = 1'b1;
      beat_next[free_idx]     = 1'b0;
      err_seen_next[free_idx] = 1'b0;
      arvalid_next            = 1'b1;
    end
    if (pop) begin
      busy_next[head_id]     = !beat_reg[head_id];
      beat_next[head_id]     = !beat_reg[head_id];
      err_seen_next[head_id] = err_seen_reg[head_id] || head_error;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      busy_reg     <= {READS{1'b0}};
      beat_reg     <= {READS{1'b0}};
      err_seen_reg <= {READS{1'b0}};
    end else begin
      busy_reg     <= busy_next;
      beat_reg     <= beat_next;
      err_seen_reg <= err_seen_next;
    end
  end

  always @(posedge clk) begin
    if (rst || port_rst) begin
      arvalid_reg <= 1'b0;
    end else begin
      arvalid_reg <= arvalid_next;
    end
  end

  // Record the fetch
  always @(posedge clk) begin
    if (take) begin
      arid_reg   <= free_idx;
      araddr_reg <= s_fetch_addr;
    end
  end

endmodule
