// Memory unit assertions

`include "bbl_defs.vh"

module bbl_mem_unit_sva #(
    parameter WB_SLOTS  = `BBL_AXI_WRITES,
    parameter WB_SLOT_W = $clog2(WB_SLOTS)
) (
    input logic clk,
    input logic rst_in,

    input logic                        mem_rd_valid,
    input logic                        fetch_ready,
    input logic [       WB_SLOT_W-1:0] wb_alloc_idx,
    input logic                        s4_wb_alloc,
    input logic [`BBL_LINE_ADDR_W-1:0] s4_wb_addr,
    input logic                        victim_valid,
    input logic [       WB_SLOT_W-1:0] victim_slot,
    input logic                        wbd_valid,
    input logic [       WB_SLOT_W-1:0] wbd_slot,
    input logic                        wbd_half,
    input logic                        wb_ready,
    input logic [       WB_SLOT_W-1:0] wb_ready_slot,
    input logic [        WB_SLOTS-1:0] slot_live,
    input logic [        WB_SLOTS-1:0] slot_complete,
    input logic [        WB_SLOTS-1:0] victim_seen,
    input logic                        slot_read,
    input logic                        slot_fill_read,
    input logic [       WB_SLOT_W-1:0] slot_read_slot,
    input logic                        slot_read_half,
    input logic                        w_waiting,
    input logic                        disp_to_slot,

    input logic                       fill_valid,
    input logic [ `BBL_TSB_IDX_W-1:0] fill_tsb,
    input logic                       fill_half,
    input logic [    `BBL_HALF_W-1:0] fill_data,
    input logic [`BBL_HALF_WORDS-1:0] fill_poison,
    input logic                       fill_ready,

    input logic [    `BBL_AXI_ID_W-1:0] m_axi_awid,
    input logic [      `BBL_ADDR_W-1:0] m_axi_awaddr,
    input logic [                  7:0] m_axi_awlen,
    input logic [                  2:0] m_axi_awsize,
    input logic [                  1:0] m_axi_awburst,
    input logic                         m_axi_awvalid,
    input logic                         m_axi_awready,
    input logic [  `BBL_AXI_DATA_W-1:0] m_axi_wdata,
    input logic [`BBL_AXI_DATA_W/8-1:0] m_axi_wstrb,
    input logic [  `BBL_AXI_USER_W-1:0] m_axi_wuser,
    input logic                         m_axi_wlast,
    input logic                         m_axi_wvalid,
    input logic                         m_axi_wready,
    input logic                         m_axi_bvalid,
    input logic                         m_axi_bready,
    input logic [    `BBL_AXI_ID_W-1:0] m_axi_arid,
    input logic [      `BBL_ADDR_W-1:0] m_axi_araddr,
    input logic [                  7:0] m_axi_arlen,
    input logic [                  2:0] m_axi_arsize,
    input logic [                  1:0] m_axi_arburst,
    input logic                         m_axi_arvalid,
    input logic                         m_axi_arready,
    input logic [    `BBL_AXI_ID_W-1:0] m_axi_rid,
    input logic                         m_axi_rlast,
    input logic                         m_axi_rvalid,
    input logic                         m_axi_rready
);

  // Hold the checks off until the first reset
  logic rst;
  logic reset_seen;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen(reset_seen)
  );

  localparam READS = `BBL_AXI_READS;
  localparam WRITES = `BBL_AXI_WRITES;
  localparam IDS = 1 << `BBL_AXI_ID_W;
  localparam OFFSET_W = `BBL_OFFSET_W;
  localparam LINE_ADDR_W = `BBL_LINE_ADDR_W;

  logic ar_take;
  logic r_take;
  logic aw_take;
  logic w_take;
  logic b_take;
  int unsigned reads_out;
  int unsigned writes_out;
  logic [IDS-1:0] id_out;
  logic [IDS-1:0] id_beat;
  logic w_beat;
  logic [LINE_ADDR_W-1:0] slot_addr[WB_SLOTS];
  logic [WB_SLOTS-1:0] slot_hit_ar;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign r_take  = m_axi_rvalid && m_axi_rready;
  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign w_take  = m_axi_wvalid && m_axi_wready;
  assign b_take  = m_axi_bvalid && m_axi_bready;

  // Count outstanding transfers
  always_ff @(posedge clk) begin
    if (rst) begin
      reads_out  <= 0;
      writes_out <= 0;
      id_out     <= '0;
      id_beat    <= '0;
      w_beat     <= 1'b0;
    end else begin
      reads_out  <= reads_out + (ar_take ? 1 : 0) - ((r_take && m_axi_rlast) ? 1 : 0);
      writes_out <= writes_out + (aw_take ? 1 : 0) - (b_take ? 1 : 0);
      if (ar_take) begin
        id_out[m_axi_arid]  <= 1'b1;
        id_beat[m_axi_arid] <= 1'b0;
      end
      if (r_take) begin
        id_beat[m_axi_rid] <= 1'b1;
        if (m_axi_rlast) begin
          id_out[m_axi_rid] <= 1'b0;
        end
      end
      if (w_take) begin
        w_beat <= !w_beat;
      end
    end
  end

  // Track slot addresses from the allocation port
  always_ff @(posedge clk) begin
    if (s4_wb_alloc) begin
      slot_addr[wb_alloc_idx] <= s4_wb_addr;
    end
  end

  always_comb begin
    for (int slot = 0; slot < WB_SLOTS; slot++) begin
      slot_hit_ar[slot] = slot_live[slot] &&
          (slot_addr[slot] == m_axi_araddr[`BBL_ADDR_W-1:OFFSET_W]);
    end
  end

  // Quiet from the cycle after reset
  reset_quiet_a :
  assert property (@(posedge clk) disable iff (!reset_seen)
      rst_in |=> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready);

  // Valid held until ready, payload stable
  ar_stable_a :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));
  aw_stable_a :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));
  w_stable_a :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wuser, m_axi_wlast}
  ));
  fill_stable_a :
  assert property (@(posedge clk) disable iff (rst)
      fill_valid && !fill_ready |=> fill_valid &&
      $stable(
      {fill_tsb, fill_half, fill_data, fill_poison}
  ));

  // Burst shape
  ar_shape_a :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid |-> m_axi_arlen == `BBL_AXI_LEN && m_axi_arsize == `BBL_AXI_SIZE &&
      m_axi_arburst == `BBL_AXI_BURST_INCR && m_axi_araddr[OFFSET_W-1:0] == '0);
  aw_shape_a :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid |-> m_axi_awlen == `BBL_AXI_LEN && m_axi_awsize == `BBL_AXI_SIZE &&
      m_axi_awburst == `BBL_AXI_BURST_INCR && m_axi_awaddr[OFFSET_W-1:0] == '0);
  wlast_a :
  assert property (@(posedge clk) disable iff (rst) m_axi_wvalid |-> m_axi_wlast == w_beat);
  wstrb_a :
  assert property (@(posedge clk) disable iff (rst) m_axi_wvalid |-> &m_axi_wstrb);

  // Outstanding limits and distinct read IDs
  reads_limit_a :
  assert property (@(posedge clk) disable iff (rst) reads_out <= READS);
  writes_limit_a :
  assert property (@(posedge clk) disable iff (rst) writes_out <= WRITES);
  read_id_free_a :
  assert property (@(posedge clk) disable iff (rst) ar_take |-> !id_out[m_axi_arid]);
  read_id_known_a :
  assert property (@(posedge clk) disable iff (rst) r_take |-> id_out[m_axi_rid]);
  rlast_a :
  assert property (@(posedge clk) disable iff (rst) r_take |-> m_axi_rlast == id_beat[m_axi_rid]);

  // No read for a line that a live slot holds
  read_not_live_a :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid |-> slot_hit_ar == '0 &&
      !(s4_wb_alloc && s4_wb_addr == m_axi_araddr[`BBL_ADDR_W-1:OFFSET_W]));

  // Fetch queue and slot bookkeeping
  fetch_room_a :
  assert property (@(posedge clk) disable iff (rst) mem_rd_valid |-> fetch_ready);
  alloc_free_a :
  assert property (@(posedge clk) disable iff (rst) s4_wb_alloc |-> !slot_live[wb_alloc_idx]);
  victim_live_a :
  assert property (@(posedge clk) disable iff (rst) victim_valid |-> slot_live[victim_slot]);
  wbd_live_a :
  assert property (@(posedge clk) disable iff (rst) wbd_valid |-> slot_live[wbd_slot]);
  ready_live_a :
  assert property (@(posedge clk) disable iff (rst) wb_ready |-> slot_live[wb_ready_slot]);

  // A slot completes only after its victim write has landed, so a fill never
  // reads the row in the cycle it is written
  ready_after_victim_a :
  assert property (@(posedge clk) disable iff (rst) wb_ready |-> victim_seen[wb_ready_slot]);

  // Slot RAM reads never meet a write of their row, because complete slots
  // take no more words
  victim_open_a :
  assert property (@(posedge clk) disable iff (rst) victim_valid |-> !slot_complete[victim_slot]);
  wbd_open_a :
  assert property (@(posedge clk) disable iff (rst) wbd_valid |-> !slot_complete[wbd_slot]);
  read_settled_a :
  assert property (@(posedge clk) disable iff (rst)
      slot_read |-> !(victim_valid && victim_slot == slot_read_slot) &&
      !(wbd_valid && wbd_slot == slot_read_slot && wbd_half == slot_read_half));

  // Cases worth seeing
  slot_fill_c :
  cover property (@(posedge clk) disable iff (rst) disp_to_slot);
  w_behind_fill_c :
  cover property (@(posedge clk) disable iff (rst) slot_fill_read && w_waiting);
  reads_full_c :
  cover property (@(posedge clk) disable iff (rst) reads_out == READS);
  writes_full_c :
  cover property (@(posedge clk) disable iff (rst) writes_out == WRITES);

endmodule

bind bbl_mem_unit bbl_mem_unit_sva #(
    .WB_SLOTS (WB_SLOTS),
    .WB_SLOT_W(WB_SLOT_W)
) u_bbl_mem_unit_sva (
    .clk           (clk),
    .rst_in        (rst),
    .mem_rd_valid  (mem_rd_valid),
    .fetch_ready   (fetch_ready),
    .wb_alloc_idx  (wb_alloc_idx),
    .s4_wb_alloc   (s4_wb_alloc),
    .s4_wb_addr    (s4_wb_addr),
    .victim_valid  (victim_valid),
    .victim_slot   (victim_slot),
    .wbd_valid     (wbd_valid),
    .wbd_slot      (wbd_slot),
    .wbd_half      (wbd_half),
    .wb_ready      (wb_ready),
    .wb_ready_slot (wb_ready_slot),
    .slot_live     (u_wb_buffer.live_reg),
    .slot_complete (u_wb_buffer.complete),
    .victim_seen   (u_wb_buffer.victim_seen_reg),
    .slot_read     (u_wb_buffer.rd_en),
    .slot_fill_read(u_wb_buffer.serve_read),
    .slot_read_slot(u_wb_buffer.rd_slot),
    .slot_read_half(u_wb_buffer.rd_half),
    .w_waiting     (u_wb_buffer.w_open && u_wb_buffer.order_valid),
    .disp_to_slot  (disp_to_slot),
    .fill_valid    (fill_valid),
    .fill_tsb      (fill_tsb),
    .fill_half     (fill_half),
    .fill_data     (fill_data),
    .fill_poison   (fill_poison),
    .fill_ready    (fill_ready),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awsize  (m_axi_awsize),
    .m_axi_awburst (m_axi_awburst),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wuser   (m_axi_wuser),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_rid     (m_axi_rid),
    .m_axi_rlast   (m_axi_rlast),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready)
);
