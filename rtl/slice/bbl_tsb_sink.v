// TSB response sink

`include "bbl_defs.vh"

module bbl_tsb_sink #(
    parameter ENTRIES   = `BBL_TSB_ENTRIES,
    parameter IDX_W     = `BBL_TSB_IDX_W,
    parameter LINE_W    = `BBL_LINE_ADDR_W,
    parameter WB_SLOT_W = 3
) (
    input  wire                           clk,
    input  wire                           rst,
    input  wire                           rsp_valid,
    // Routing and requester fields of the header play no part in sinking
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `BBL_HALF_FLIT_W-1:0] rsp_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [            ENTRIES-1:0] ent_owner,
    input  wire [            ENTRIES-1:0] ent_count_zero,
    input  wire [     ENTRIES*LINE_W-1:0] ent_line,
    input  wire [     ENTRIES*LINE_W-1:0] ent_victim,
    input  wire [            ENTRIES-1:0] ent_has_victim,
    input  wire [            ENTRIES-1:0] ent_copy,
    input  wire [ENTRIES*`BBL_MASK_W-1:0] ent_write_mask,
    input  wire [  ENTRIES*WB_SLOT_W-1:0] ent_wb_slot,
    output wire [            ENTRIES-1:0] dec,
    output wire                           pay_wr_en,
    output wire [              IDX_W-1:0] pay_wr_idx,
    output wire                           pay_wr_half,
    output wire [    `BBL_HALF_WORDS-1:0] pay_wr_lanes,
    output wire [        `BBL_HALF_W-1:0] pay_wr_data,
    output wire [    `BBL_HALF_WORDS-1:0] pay_wr_poison,
    output wire                           wbd_valid,
    output wire [          WB_SLOT_W-1:0] wbd_slot,
    output wire                           wbd_half,
    output wire [    `BBL_HALF_WORDS-1:0] wbd_mask,
    output wire [        `BBL_HALF_W-1:0] wbd_data,
    output wire [    `BBL_HALF_WORDS-1:0] wbd_poison,
    output wire                           err_pulse
);

  localparam HTXN_W = `BBL_HDR_HTXN_MSB - `BBL_HDR_HTXN_LSB + 1;
  localparam integer ENTRIES_INT = ENTRIES;
  localparam [HTXN_W:0] HTXN_LIMIT = ENTRIES_INT[HTXN_W:0];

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

  // Entry fields selected by htxn, as an OR of decoded entries
  wire    [    ENTRIES-1:0] idx_dec;
  reg                       sel_owner;
  reg                       sel_count_zero;
  reg     [     LINE_W-1:0] sel_line;
  reg     [     LINE_W-1:0] sel_victim;
  reg                       sel_has_victim;
  reg                       sel_copy;
  reg     [`BBL_MASK_W-1:0] sel_write_mask;
  reg     [  WB_SLOT_W-1:0] sel_wb_slot;
  integer                   sel_index;

  always @* begin
    sel_owner      = 1'b0;
    sel_count_zero = 1'b0;
    sel_line       = {LINE_W{1'b0}};
    sel_victim     = {LINE_W{1'b0}};
    sel_has_victim = 1'b0;
    sel_copy       = 1'b0;
    sel_write_mask = {`BBL_MASK_W{1'b0}};
    sel_wb_slot    = {WB_SLOT_W{1'b0}};
    for (sel_index = 0; sel_index < ENTRIES; sel_index = sel_index + 1) begin
      sel_owner = sel_owner || (idx_dec[sel_index] && ent_owner[sel_index]);
      sel_count_zero = sel_count_zero || (idx_dec[sel_index] && ent_count_zero[sel_index]);
      sel_line = sel_line | ({LINE_W{idx_dec[sel_index]}} & ent_line[sel_index*LINE_W+:LINE_W]);
      sel_victim = sel_victim |
          ({LINE_W{idx_dec[sel_index]}} & ent_victim[sel_index*LINE_W+:LINE_W]);
      sel_has_victim = sel_has_victim || (idx_dec[sel_index] && ent_has_victim[sel_index]);
      sel_copy = sel_copy || (idx_dec[sel_index] && ent_copy[sel_index]);
      sel_write_mask = sel_write_mask | ({`BBL_MASK_W{idx_dec[sel_index]}} &
          ent_write_mask[sel_index*`BBL_MASK_W+:`BBL_MASK_W]);
      sel_wb_slot = sel_wb_slot |
          ({WB_SLOT_W{idx_dec[sel_index]}} & ent_wb_slot[sel_index*WB_SLOT_W+:WB_SLOT_W]);
    end
  end

  // Classify the flit
  wire                       is_ack;
  wire                       is_rvk;
  wire                       in_range;
  wire                       to_victim;
  wire                       to_line;
  wire                       low_touched;
  wire                       high_touched;
  wire                       half_ok;
  wire                       last_half;
  wire                       accept;
  wire [`BBL_HALF_WORDS-1:0] half_mask;
  wire [`BBL_HALF_WORDS-1:0] half_write_mask;

  assign is_ack = (flit_type == `BBL_RSP_INV_ACK);
  assign is_rvk = (flit_type == `BBL_RSP_RVK_O);
  assign in_range = ({1'b0, flit_htxn} < HTXN_LIMIT);
  assign to_victim = sel_has_victim && (sel_victim == flit_addr);
  assign to_line = (sel_line == flit_addr);
  assign low_touched = |flit_mask[`BBL_HALF_WORDS-1:0];
  assign high_touched = |flit_mask[`BBL_MASK_W-1:`BBL_HALF_WORDS];
  assign half_ok = is_ack ? !flit_half : (flit_half ? high_touched : low_touched);
  assign last_half = is_ack || flit_half || !high_touched;
  assign half_mask = flit_half ? flit_mask[`BBL_MASK_W-1:`BBL_HALF_WORDS] :
      flit_mask[`BBL_HALF_WORDS-1:0];
  assign half_write_mask = flit_half ? sel_write_mask[`BBL_MASK_W-1:`BBL_HALF_WORDS] :
      sel_write_mask[`BBL_HALF_WORDS-1:0];

  // A flit is taken only for an owner that still expects a message
  assign accept = rsp_valid && (is_ack || is_rvk) && in_range && sel_owner && !sel_count_zero &&
      (to_victim || to_line) && half_ok;

  // Register the writes and apply them a cycle later. The htxn select and the
  // address compares then end at a few flops instead of at the payload RAM
  // pins, which are out of reach from the NoC port in one cycle.
  reg                       wr_en_reg;
  reg                       dec_valid_reg;
  reg                       wbd_valid_reg;
  reg                       err_reg;
  reg [          IDX_W-1:0] idx_reg;
  reg                       half_reg;
  reg [`BBL_HALF_WORDS-1:0] mask_reg;
  reg [`BBL_HALF_WORDS-1:0] lanes_reg;
  reg [    `BBL_HALF_W-1:0] data_reg;
  reg [`BBL_HALF_WORDS-1:0] poison_reg;
  reg [      WB_SLOT_W-1:0] wb_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      wr_en_reg     <= 1'b0;
      dec_valid_reg <= 1'b0;
      wbd_valid_reg <= 1'b0;
      err_reg       <= 1'b0;
    end else begin
      wr_en_reg     <= accept && is_rvk && (!to_victim || sel_copy);
      dec_valid_reg <= accept && last_half;
      wbd_valid_reg <= accept && is_rvk && to_victim;
      err_reg       <= rsp_valid && !accept;
    end
  end

  always @(posedge clk) begin
    if (rsp_valid) begin
      idx_reg     <= idx;
      half_reg    <= flit_half;
      mask_reg    <= half_mask;
      lanes_reg   <= half_mask & ~half_write_mask;
      data_reg    <= rsp_flit[`BBL_FLIT_DATA_MSB:`BBL_FLIT_DATA_LSB];
      poison_reg  <= rsp_flit[`BBL_FLIT_POISON_MSB:`BBL_FLIT_POISON_LSB];
      wb_slot_reg <= sel_wb_slot;
    end
  end

  // Count one message on its last flit
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_dec
      assign idx_dec[entry] = (idx == entry);
      assign dec[entry] = dec_valid_reg && (idx_reg == entry);
    end
  endgenerate

  // Merge revoked words of the line into the payload. A flushed line keeps
  // a copy of its recalled words there as well.
  assign pay_wr_en     = wr_en_reg;
  assign pay_wr_idx    = idx_reg;
  assign pay_wr_half   = half_reg;
  assign pay_wr_lanes  = lanes_reg;
  assign pay_wr_data   = data_reg;
  assign pay_wr_poison = poison_reg;

  // Send revoked victim words to the write-back slot
  assign wbd_valid     = wbd_valid_reg;
  assign wbd_slot      = wb_slot_reg;
  assign wbd_half      = half_reg;
  assign wbd_mask      = mask_reg;
  assign wbd_data      = data_reg;
  assign wbd_poison    = poison_reg;
  assign err_pulse     = err_reg;

endmodule
