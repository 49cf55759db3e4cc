// TSB response sink

`include "bbl_defs.vh"

module bbl_tsb_sink #(
    parameter ENTRIES   = `BBL_TSB_ENTRIES,
    parameter IDX_W     = `BBL_TSB_IDX_W,
    parameter LINE_W    = `BBL_LINE_ADDR_W,
    parameter LOW_W     = `BBL_SLICE_W + 9,
    parameter WB_SLOT_W = 3
) (
    input  wire                              clk,
    input  wire                              rst,
    input  wire                              rsp_valid,
    // Routing and requester fields of the header play no part in sinking
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `BBL_HALF_FLIT_W-1:0] rsp_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               ENTRIES-1:0] ent_owner,
    input  wire [               ENTRIES-1:0] ent_count_zero,
    input  wire [        ENTRIES*LINE_W-1:0] ent_line,
    input  wire [ENTRIES*(LINE_W-LOW_W)-1:0] ent_victim_tag,
    input  wire [               ENTRIES-1:0] ent_has_victim,
    input  wire                              ent_wr_en,
    input  wire [                 IDX_W-1:0] ent_wr_idx,
    input  wire                              ent_wr_copy,
    input  wire [           `BBL_MASK_W-1:0] ent_wr_write_mask,
    input  wire [             WB_SLOT_W-1:0] ent_wr_wb_slot,
    output wire [               ENTRIES-1:0] dec,
    output wire                              pay_wr_en,
    output wire [                 IDX_W-1:0] pay_wr_idx,
    output wire                              pay_wr_half,
    output wire [       `BBL_HALF_WORDS-1:0] pay_wr_lanes,
    output wire [           `BBL_HALF_W-1:0] pay_wr_data,
    output wire [       `BBL_HALF_WORDS-1:0] pay_wr_poison,
    output wire                              wbd_valid,
    output wire [             WB_SLOT_W-1:0] wbd_slot,
    output wire                              wbd_half,
    output wire [       `BBL_HALF_WORDS-1:0] wbd_mask,
    output wire [           `BBL_HALF_W-1:0] wbd_data,
    output wire [       `BBL_HALF_WORDS-1:0] wbd_poison,
    output wire                              err_pulse
);

  localparam HTXN_W = `BBL_HDR_HTXN_MSB - `BBL_HDR_HTXN_LSB + 1;
  localparam integer ENTRIES_INT = ENTRIES;
  localparam [HTXN_W:0] HTXN_LIMIT = ENTRIES_INT[HTXN_W:0];
  localparam TAG_W = LINE_W - LOW_W;
  localparam HALF_WORDS = `BBL_HALF_WORDS;

  // Header fields
  wire [ `BBL_MSG_W-1:0] flit_type;
  wire [     LINE_W-1:0] flit_addr;
  wire [`BBL_MASK_W-1:0] flit_mask;
  wire [     HTXN_W-1:0] flit_htxn;
  wire                   flit_half;
  wire [      IDX_W-1:0] idx;

  assign flit_type = rsp_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB];
  assign flit_addr = rsp_flit[`BBL_HDR_ADDR_LSB+:LINE_W];
  assign flit_mask = rsp_flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB];
  assign flit_htxn = rsp_flit[`BBL_HDR_HTXN_MSB:`BBL_HDR_HTXN_LSB];
  assign flit_half = rsp_flit[`BBL_HDR_HALF_BIT];
  assign idx       = flit_htxn[IDX_W-1:0];

  // Classify the flit on its header alone
  wire                  is_ack;
  wire                  is_rvk;
  wire                  low_touched;
  wire                  high_touched;
  wire [HALF_WORDS-1:0] half_mask;

  assign is_ack = (flit_type == `BBL_RSP_INV_ACK);
  assign is_rvk = (flit_type == `BBL_RSP_RVK_O);
  assign low_touched = |flit_mask[HALF_WORDS-1:0];
  assign high_touched = |flit_mask[`BBL_MASK_W-1:HALF_WORDS];
  assign half_mask = flit_half ? flit_mask[`BBL_MASK_W-1:HALF_WORDS] : flit_mask[HALF_WORDS-1:0];

  // Line and victim tag of the flit's entry, from the TSB's flops
  reg     [LINE_W-1:0] ent_sel_line;
  reg     [ TAG_W-1:0] ent_sel_victim_tag;
  reg                  ent_sel_has_victim;
  integer              ent_index;

  always @* begin
    ent_sel_line       = {LINE_W{1'b0}};
    ent_sel_victim_tag = {TAG_W{1'b0}};
    ent_sel_has_victim = 1'b0;
    for (ent_index = 0; ent_index < ENTRIES; ent_index = ent_index + 1) begin
      if (idx == ent_index[IDX_W-1:0]) begin
        ent_sel_line       = ent_sel_line | ent_line[ent_index*LINE_W+:LINE_W];
        ent_sel_victim_tag = ent_sel_victim_tag | ent_victim_tag[ent_index*TAG_W+:TAG_W];
        ent_sel_has_victim = ent_sel_has_victim | ent_has_victim[ent_index];
      end
    end
  end

  // Match the line or its victim
  wire flit_low_match;
  wire flit_to_victim;
  wire flit_to_line;

  assign flit_low_match = (ent_sel_line[LOW_W-1:0] == flit_addr[LOW_W-1:0]);
  assign flit_to_victim = ent_sel_has_victim && flit_low_match &&
      (ent_sel_victim_tag == flit_addr[LINE_W-1:LOW_W]);
  assign flit_to_line = flit_low_match &&
      (ent_sel_line[LINE_W-1:LOW_W] == flit_addr[LINE_W-1:LOW_W]);

  // Register the flit, its address match and its entry's other fields, then
  // check and apply it a cycle later. The address is matched in the cycle of
  // the flit, because the compare behind the register file read would leave
  // too little of the next cycle for fill_ready and wbd_valid.
  reg                   valid_reg;
  reg                   ack_reg;
  reg                   rvk_reg;
  reg                   in_range_reg;
  reg                   half_ok_reg;
  reg                   last_half_reg;
  reg                   to_victim_reg;
  reg                   to_line_reg;
  reg [      IDX_W-1:0] idx_reg;
  reg                   half_reg;
  reg [ HALF_WORDS-1:0] mask_reg;
  reg [`BBL_HALF_W-1:0] data_reg;
  reg [ HALF_WORDS-1:0] poison_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= rsp_valid;
    end
  end

  always @(posedge clk) begin
    if (rsp_valid) begin
      ack_reg       <= is_ack;
      rvk_reg       <= is_rvk;
      in_range_reg  <= ({1'b0, flit_htxn} < HTXN_LIMIT);
      half_ok_reg   <= is_ack ? !flit_half : (flit_half ? high_touched : low_touched);
      last_half_reg <= is_ack || flit_half || !high_touched;
      to_victim_reg <= flit_to_victim;
      to_line_reg   <= flit_to_line;
      idx_reg       <= idx;
      half_reg      <= flit_half;
      mask_reg      <= half_mask;
      data_reg      <= rsp_flit[`BBL_FLIT_DATA_MSB:`BBL_FLIT_DATA_LSB];
      poison_reg    <= rsp_flit[`BBL_FLIT_POISON_MSB:`BBL_FLIT_POISON_LSB];
    end
  end

  // Entry fields the sink reads by htxn, written with the entry
  localparam FIELDS_W = 1 + `BBL_MASK_W + WB_SLOT_W;

  wire [   FIELDS_W-1:0] fields_rd_data;
  wire                   sel_copy;
  wire [`BBL_MASK_W-1:0] sel_write_mask;
  wire [  WB_SLOT_W-1:0] sel_wb_slot;

  bbl_ram_1r1w #(
      .WIDTH     (FIELDS_W),
      .DEPTH     (ENTRIES),
      .WMASK_W   (1),
      .FLOP_LIMIT(0)
  ) u_fields (
      .clk    (clk),
      .rd_en  (rsp_valid),
      .rd_addr(idx),
      .rd_data(fields_rd_data),
      .wr_en  (ent_wr_en),
      .wr_addr(ent_wr_idx),
      .wr_data({ent_wr_copy, ent_wr_write_mask, ent_wr_wb_slot}),
      .wr_mask(1'b1)
  );

  assign {sel_copy, sel_write_mask, sel_wb_slot} = fields_rd_data;

  // State of the entry, as an OR of decoded entries
  wire    [ENTRIES-1:0] idx_dec;
  reg                   sel_owner;
  reg                   sel_count_zero;
  integer               sel_index;

  always @* begin
    sel_owner      = 1'b0;
    sel_count_zero = 1'b0;
    for (sel_index = 0; sel_index < ENTRIES; sel_index = sel_index + 1) begin
      sel_owner = sel_owner || (idx_dec[sel_index] && ent_owner[sel_index]);
      sel_count_zero = sel_count_zero || (idx_dec[sel_index] && ent_count_zero[sel_index]);
    end
  end

  // Check the flit
  wire                  to_victim;
  wire                  to_line;
  wire                  accept;
  wire [HALF_WORDS-1:0] half_write_mask;

  assign to_victim = to_victim_reg;
  assign to_line = to_line_reg;
  assign half_write_mask = half_reg ? sel_write_mask[`BBL_MASK_W-1:HALF_WORDS] :
      sel_write_mask[HALF_WORDS-1:0];

  // A flit is taken only for an owner that still expects a message
  assign accept = valid_reg && (ack_reg || rvk_reg) && in_range_reg && sel_owner &&
      !sel_count_zero && (to_victim || to_line) && half_ok_reg;

  // Count one message on its last flit
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_dec
      assign idx_dec[entry] = (idx_reg == entry);
      assign dec[entry] = accept && last_half_reg && idx_dec[entry];
    end
  endgenerate

  // Merge revoked words of the line into the payload. A flushed line keeps
  // a copy of its recalled words there as well.
  assign pay_wr_en     = accept && rvk_reg && (!to_victim || sel_copy);
  assign pay_wr_idx    = idx_reg;
  assign pay_wr_half   = half_reg;
  assign pay_wr_lanes  = mask_reg & ~half_write_mask;
  assign pay_wr_data   = data_reg;
  assign pay_wr_poison = poison_reg;

  // Send revoked victim words to the write-back slot
  assign wbd_valid     = accept && rvk_reg && to_victim;
  assign wbd_slot      = sel_wb_slot;
  assign wbd_half      = half_reg;
  assign wbd_mask      = mask_reg;
  assign wbd_data      = data_reg;
  assign wbd_poison    = poison_reg;
  assign err_pulse     = valid_reg && !accept;

endmodule
