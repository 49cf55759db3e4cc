// Request ingress and S0 selection

`include "bbl_defs.vh"

module bbl_ingress #(
    parameter SETS           = 512,
    parameter SET_W          = $clog2(SETS),
    parameter SLOTS          = `BBL_REQ_POOL_CREDITS,
    parameter SLOT_W         = $clog2(SLOTS),
    parameter FWD_JOBS       = 8,
    parameter RSP_FIFO_DEPTH = 17,
    parameter WB_SLOTS       = 8,
    parameter CANDIDATES     = 5,
    parameter KIND_W         = 3,
    parameter WAY_W          = 4,
    parameter AMO_EN         = 1,
    parameter ACC_EN         = 1
) (
    input wire clk,
    input wire rst,

    // Request plane ejection
    input  wire                       s_req_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Routing fields (dst, req, htxn, half) play no part here
    input  wire [`BBL_REQ_FLIT_W-1:0] s_req_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   `BBL_CLASS_W-1:0] s_req_pool,
    input  wire                       s_req_tx_ready,
    output wire [   `BBL_CLASSES-1:0] s_req_credit,
    output wire                       s_req_rx_ready,

    // Configuration
    input wire [              `BBL_SLICE_W-1:0] slice_id,
    input wire [             2*`BBL_AGENTS-1:0] class_map,
    input wire [`BBL_CLASSES*`BBL_WEIGHT_W-1:0] weights,
    input wire [ `BBL_CLASSES*`BBL_QUOTA_W-1:0] quotas,
    input wire                                  pipe_init,

    // Operation into S0
    output wire                        s0_valid,
    output wire [          KIND_W-1:0] s0_op_kind,
    output wire [      `BBL_MSG_W-1:0] s0_op_type,
    output wire [    `BBL_AGENT_W-1:0] s0_op_src,
    output wire [    `BBL_CLASS_W-1:0] s0_op_class,
    output wire [      `BBL_TXN_W-1:0] s0_op_txn,
    output wire [`BBL_LINE_ADDR_W-1:0] s0_op_addr,
    output wire [     `BBL_MASK_W-1:0] s0_op_mask,
    output wire [      `BBL_AMO_W-1:0] s0_op_amo,
    output wire [  `BBL_TSB_IDX_W-1:0] s0_op_tsb,
    output wire [          SLOT_W-1:0] s0_op_slot,
    output wire                        s0_op_has_slot,
    output wire [      `BBL_AMO_W-1:0] s0_op_illegal,
    output wire [           WAY_W-1:0] s0_op_way,
    output wire [           SET_W-1:0] s0_set,

    // Hazard check of every candidate
    output wire [CANDIDATES*SET_W-1:0] cand_set,
    input  wire [      CANDIDATES-1:0] pipe_set_busy_mask,

    // Completions and wakeups from the TSB
    input  wire                        tsb_op_valid,
    input  wire [          KIND_W-1:0] tsb_op_kind,
    input  wire [      `BBL_MSG_W-1:0] tsb_op_type,
    input  wire [    `BBL_AGENT_W-1:0] tsb_op_src,
    input  wire [    `BBL_CLASS_W-1:0] tsb_op_class,
    input  wire [      `BBL_TXN_W-1:0] tsb_op_txn,
    input  wire [`BBL_LINE_ADDR_W-1:0] tsb_op_addr,
    input  wire [     `BBL_MASK_W-1:0] tsb_op_mask,
    input  wire [      `BBL_AMO_W-1:0] tsb_op_amo,
    input  wire [  `BBL_TSB_IDX_W-1:0] tsb_op_tsb,
    input  wire [          SLOT_W-1:0] tsb_op_slot,
    input  wire                        tsb_op_has_slot,
    input  wire [           WAY_W-1:0] tsb_op_way,
    output wire                        tsb_op_ready,

    // Write pass of an atomic, placed in S0 in the next cycle
    input wire                        amo_slot_valid,
    input wire [`BBL_LINE_ADDR_W-1:0] amo_slot_addr,
    input wire [     `BBL_MASK_W-1:0] amo_slot_mask,

    // Replay after a tag correction
    input wire                        replay_valid,
    input wire [          KIND_W-1:0] replay_kind,
    input wire [      `BBL_MSG_W-1:0] replay_type,
    input wire [    `BBL_AGENT_W-1:0] replay_src,
    input wire [    `BBL_CLASS_W-1:0] replay_class,
    input wire [      `BBL_TXN_W-1:0] replay_txn,
    input wire [`BBL_LINE_ADDR_W-1:0] replay_addr,
    input wire [     `BBL_MASK_W-1:0] replay_mask,
    input wire [      `BBL_AMO_W-1:0] replay_amo,
    input wire [  `BBL_TSB_IDX_W-1:0] replay_tsb,
    input wire [          SLOT_W-1:0] replay_slot,
    input wire                        replay_has_slot,
    input wire [      `BBL_AMO_W-1:0] replay_illegal,
    input wire [           WAY_W-1:0] replay_way,

    // Reservation returns
    input wire                    rel_tsb_valid,
    input wire [`BBL_CLASS_W-1:0] rel_tsb_class,
    input wire                    tsb_retire_valid,
    input wire [`BBL_CLASS_W-1:0] tsb_retire_class,
    input wire                    rel_fwd,
    input wire                    fwd_slot_free,
    input wire                    rel_rsp_valid,
    input wire                    rel_rsp_link,
    input wire [             1:0] rel_rsp_count,
    input wire [             1:0] rsp_flit_sent,
    input wire                    rel_wb,
    input wire                    wb_slot_free,

    // Slot release and payload read
    input  wire                    slot_free_valid,
    input  wire [`BBL_CLASS_W-1:0] slot_free_class,
    input  wire [      SLOT_W-1:0] slot_free_index,
    input  wire                    pay_rd_en,
    input  wire [`BBL_CLASS_W-1:0] pay_rd_class,
    input  wire [      SLOT_W-1:0] pay_rd_slot,
    output wire [ `BBL_LINE_W-1:0] pay_rd_data,
    output wire [  `BBL_WORDS-1:0] pay_rd_poison,

    output wire illegal_pulse
);

  // Operation kinds
  localparam [KIND_W-1:0] OP_REQ = `BBL_OP_REQ;
  localparam [KIND_W-1:0] OP_WAKE = `BBL_OP_WAKE;
  localparam [KIND_W-1:0] OP_AMO = `BBL_OP_AMO;
  localparam [KIND_W-1:0] OP_MAINT = `BBL_OP_MAINT;

  // Slot header layout
  localparam H_TYPE = 0;
  localparam H_SRC = H_TYPE + `BBL_MSG_W;
  localparam H_TXN = H_SRC + `BBL_AGENT_W;
  localparam H_ADDR = H_TXN + `BBL_TXN_W;
  localparam H_MASK = H_ADDR + `BBL_LINE_ADDR_W;
  localparam H_AMO = H_MASK + `BBL_MASK_W;
  localparam H_ILLEGAL = H_AMO + `BBL_AMO_W;
  localparam HDR_W = H_ILLEGAL + `BBL_AMO_W;

  // Operation layout
  localparam O_KIND = 0;
  localparam O_TYPE = O_KIND + KIND_W;
  localparam O_SRC = O_TYPE + `BBL_MSG_W;
  localparam O_CLASS = O_SRC + `BBL_AGENT_W;
  localparam O_TXN = O_CLASS + `BBL_CLASS_W;
  localparam O_ADDR = O_TXN + `BBL_TXN_W;
  localparam O_MASK = O_ADDR + `BBL_LINE_ADDR_W;
  localparam O_AMO = O_MASK + `BBL_MASK_W;
  localparam O_TSB = O_AMO + `BBL_AMO_W;
  localparam O_SLOT = O_TSB + `BBL_TSB_IDX_W;
  localparam O_HAS_SLOT = O_SLOT + SLOT_W;
  localparam O_ILLEGAL = O_HAS_SLOT + 1;
  localparam O_WAY = O_ILLEGAL + `BBL_AMO_W;
  localparam OP_W = O_WAY + WAY_W;

  localparam PAY_W = `BBL_LINE_W + `BBL_WORDS;
  localparam PAY_DEPTH = `BBL_CLASSES * SLOTS;
  localparam QUOTA_CAP = `BBL_TSB_ENTRIES - `BBL_TSB_RESERVED;
  localparam FWD_W = $clog2(FWD_JOBS + 1);
  localparam RSP_W = $clog2(RSP_FIFO_DEPTH + 1);
  localparam WB_W = $clog2(WB_SLOTS + 1);
  localparam HELD_W = `BBL_QUOTA_W;
  localparam [HELD_W-1:0] HELD_CAP = QUOTA_CAP;
  localparam [FWD_W-1:0] FWD_LIMIT = FWD_JOBS;
  localparam [RSP_W-1:0] RSP_LIMIT = RSP_FIFO_DEPTH - 2;
  localparam [WB_W-1:0] WB_LIMIT = WB_SLOTS;
  localparam [RSP_W-1:0] RSP_PAIR = 2;
  localparam C_REPLAY = 0;
  localparam C_TSB = 1;
  localparam C_CLASS = 2;

  genvar cls;
  integer index;

  // Link receiver
  /* verilator lint_off UNUSEDSIGNAL */
  // Link state is read only by the checker
  wire link_up;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`BBL_CLASSES-1:0] release_pulse;

  bbl_credit_rx #(
      .POOLS(`BBL_CLASSES),
      .DEPTH(SLOTS)
  ) credit_rx (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (s_req_valid),
      .s_pool     (s_req_pool),
      .s_tx_ready (s_req_tx_ready),
      .s_rx_ready (s_req_rx_ready),
      .s_credit   (s_req_credit),
      .entry_freed(release_pulse),
      .link_up    (link_up)
  );

  // Decode the arriving header
  wire [      `BBL_MSG_W-1:0] flit_type;
  wire [    `BBL_AGENT_W-1:0] flit_src;
  wire [      `BBL_TXN_W-1:0] flit_txn;
  wire [`BBL_LINE_ADDR_W-1:0] flit_addr;
  wire [     `BBL_MASK_W-1:0] flit_mask;
  wire [      `BBL_AMO_W-1:0] flit_amo;
  wire [    `BBL_CLASS_W-1:0] src_class_raw;
  wire [    `BBL_CLASS_W-1:0] src_class;
  wire                        arrive;

  assign flit_type = s_req_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB];
  assign flit_src = s_req_flit[`BBL_HDR_SRC_LSB+:`BBL_AGENT_W];
  assign flit_txn = s_req_flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB];
  assign flit_addr = s_req_flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB];
  assign flit_mask = s_req_flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB];
  assign flit_amo = s_req_flit[`BBL_HDR_AMO_MSB:`BBL_HDR_AMO_LSB];
  assign src_class_raw = class_map[flit_src*`BBL_CLASS_W+:`BBL_CLASS_W];
  assign src_class = (src_class_raw == 2'd3) ? `BBL_CLASS_ACC : src_class_raw;

  // Take a flit that lands while the link is down, because its place is
  // counted and the sender may still send in the two cycles after the level falls
  assign arrive = s_req_valid && (s_req_pool < `BBL_CLASSES);

  // Check legality
  reg                   is_request;
  reg                   line_request;
  reg                   class_allowed;
  wire                  amo_bad;
  reg  [`BBL_AMO_W-1:0] illegal_code;

  // Check the mask and code of an atomic, a request type only with AMO_EN
  generate
    if (AMO_EN != 0) begin : amo_check_gen
      reg amo_mask_ok;

      always @* begin
        amo_mask_ok = ((flit_mask & (flit_mask - 1'b1)) == {`BBL_MASK_W{1'b0}});
        for (index = 0; index < `BBL_WORDS / 2; index = index + 1) begin
          if (flit_mask == ({{(`BBL_MASK_W - 2) {1'b0}}, 2'b11} << (2 * index))) begin
            amo_mask_ok = 1'b1;
          end
        end
      end

      assign amo_bad = (flit_type == `BBL_REQ_WTDATA) && (!amo_mask_ok || (flit_amo > `BBL_AMO_LAST));
    end else begin : amo_none_gen
      assign amo_bad = 1'b0;
    end
  endgenerate

  // Without accelerator caches there is no ReqO, only CPU clusters own and
  // they own whole lines, and accelerators send what compute units send
  localparam WORD_OWNERS = (ACC_EN != 0);

  wire cu_allowed;
  wire acc_allowed;

  assign cu_allowed = (flit_type == `BBL_REQ_V) || (flit_type == `BBL_REQ_S) ||
      (flit_type == `BBL_REQ_WT) || (flit_type == `BBL_REQ_WTDATA) ||
      (flit_type == `BBL_REQ_WTFWD);

  generate
    if (ACC_EN != 0) begin : acc_types_gen
      assign acc_allowed = (flit_type == `BBL_REQ_V) || (flit_type == `BBL_REQ_WT) ||
          (flit_type == `BBL_REQ_O) || (flit_type == `BBL_REQ_ODATA) ||
          (flit_type == `BBL_REQ_WB) || (flit_type == `BBL_REQ_WTFWD);
    end else begin : acc_as_cu_gen
      assign acc_allowed = cu_allowed;
    end
  endgenerate

  always @* begin
    is_request = (flit_type >= `BBL_REQ_V) && (flit_type <= `BBL_REQ_WTFWD) &&
        ((AMO_EN != 0) || (flit_type != `BBL_REQ_WTDATA)) &&
        (WORD_OWNERS || (flit_type != `BBL_REQ_O));
    line_request = (flit_type == `BBL_REQ_S) ||
        (((flit_type == `BBL_REQ_ODATA) || (flit_type == `BBL_REQ_WB)) &&
         ((src_class == `BBL_CLASS_CPU) || !WORD_OWNERS));
    case (src_class)
      `BBL_CLASS_CPU:
      class_allowed = (flit_type == `BBL_REQ_S) || (flit_type == `BBL_REQ_ODATA) ||
          (flit_type == `BBL_REQ_WB);
      `BBL_CLASS_CU: class_allowed = cu_allowed;
      default: class_allowed = acc_allowed;
    endcase
    if (!is_request) begin
      illegal_code = `BBL_ERR_TYPE;
    end else if ((flit_mask == {`BBL_MASK_W{1'b0}}) ||
                 (line_request && (flit_mask != {`BBL_MASK_W{1'b1}}))) begin
      illegal_code = `BBL_ERR_MASK;
    end else if (!class_allowed) begin
      illegal_code = `BBL_ERR_CLASS;
    end else if (flit_addr[`BBL_SLICE_LSB+:`BBL_SLICE_W] != slice_id) begin
      illegal_code = `BBL_ERR_HOME;
    end else if (amo_bad) begin
      illegal_code = `BBL_ERR_AMO;
    end else begin
      illegal_code = {`BBL_AMO_W{1'b0}};
    end
  end

  assign illegal_pulse = arrive && (illegal_code != {`BBL_AMO_W{1'b0}});

  wire [HDR_W-1:0] arrive_hdr;
  wire             arrive_has_slot;

  assign arrive_hdr = {illegal_code, flit_amo, flit_mask, flit_addr, flit_txn, flit_src, flit_type};
  assign arrive_has_slot = (illegal_code == {`BBL_AMO_W{1'b0}}) &&
      ((flit_type == `BBL_REQ_WT) || (flit_type == `BBL_REQ_WTDATA) ||
       (flit_type == `BBL_REQ_WB) || (flit_type == `BBL_REQ_WTFWD));

  // Class slots
  wire [                    1:0] rsp_free;
  wire [       `BBL_CLASSES-1:0] head_valid;
  wire [`BBL_CLASSES*SLOT_W-1:0] head_slot;
  wire [       `BBL_CLASSES-1:0] head_link;
  wire [ `BBL_CLASSES*SET_W-1:0] head_set;
  wire [`BBL_CLASSES*SLOT_W-1:0] arrive_slot;
  wire [       `BBL_CLASSES-1:0] class_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker
  wire [ `BBL_CLASSES*SLOTS-1:0] slot_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       `BBL_CLASSES-1:0] head_has_slot;

  generate
    for (cls = 0; cls < `BBL_CLASSES; cls = cls + 1) begin : class_gen
      bbl_ingress_class #(
          .SET_W(SET_W),
          .SLOTS(SLOTS)
      ) slots (
          .clk            (clk),
          .rst            (rst),
          .arrive_valid   (arrive && (s_req_pool == cls)),
          .arrive_link    (flit_src[0]),
          .arrive_set     (flit_addr[`BBL_SLICE_W+:SET_W]),
          .arrive_has_slot(arrive_has_slot),
          .arrive_slot    (arrive_slot[cls*SLOT_W+:SLOT_W]),
          .link_free      (rsp_free),
          .head_valid     (head_valid[cls]),
          .head_slot      (head_slot[cls*SLOT_W+:SLOT_W]),
          .head_link      (head_link[cls]),
          .head_set       (head_set[cls*SET_W+:SET_W]),
          .head_has_slot  (head_has_slot[cls]),
          .pop            (class_pop[cls]),
          .free_valid     (slot_free_valid && (slot_free_class == cls)),
          .free_slot      (slot_free_index),
          .release_pulse  (release_pulse[cls]),
          .slot_busy      (slot_busy[cls*SLOTS+:SLOTS])
      );
    end
  endgenerate

  // Payload store
  wire [PAY_W-1:0] pay_rd_word;

  bbl_ram_1r1w #(
      .WIDTH  (PAY_W),
      .DEPTH  (PAY_DEPTH),
      .WMASK_W(1)
  ) payload_ram (
      .clk(clk),
      .rd_en(pay_rd_en),
      .rd_addr({pay_rd_class, pay_rd_slot}),
      .rd_data(pay_rd_word),
      .wr_en(arrive),
      .wr_addr({s_req_pool, arrive_slot[s_req_pool*SLOT_W+:SLOT_W]}),
      .wr_data({
        s_req_flit[`BBL_REQ_POISON_MSB:`BBL_REQ_POISON_LSB],
        s_req_flit[`BBL_REQ_DATA_MSB:`BBL_REQ_DATA_LSB]
      }),
      .wr_mask(1'b1)
  );

  assign pay_rd_data   = pay_rd_word[`BBL_LINE_W-1:0];
  assign pay_rd_poison = pay_rd_word[`BBL_LINE_W+:`BBL_WORDS];

  // Candidate operations
  wire [             OP_W-1:0] replay_op;
  wire [             OP_W-1:0] tsb_op;
  wire [`BBL_CLASSES*OP_W-1:0] class_op;
  wire                         replay_head_valid;
  wire [             OP_W-1:0] replay_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed by the bound checker
  wire                         replay_ready;
  wire [                  3:0] replay_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                         replay_pop;

  assign replay_op = {
    replay_way,
    replay_illegal,
    replay_has_slot,
    replay_slot,
    replay_tsb,
    replay_amo,
    replay_mask,
    replay_addr,
    replay_txn,
    replay_class,
    replay_src,
    replay_type,
    replay_kind
  };
  assign tsb_op = {
    tsb_op_way,
    {`BBL_AMO_W{1'b0}},
    tsb_op_has_slot,
    tsb_op_slot,
    tsb_op_tsb,
    tsb_op_amo,
    tsb_op_mask,
    tsb_op_addr,
    tsb_op_txn,
    tsb_op_class,
    tsb_op_src,
    tsb_op_type,
    tsb_op_kind
  };

  // The header of a class request is read from the header store into S0, so
  // its operation carries only the set, which S0 needs ahead of the store.
  generate
    for (cls = 0; cls < `BBL_CLASSES; cls = cls + 1) begin : op_gen
      localparam [`BBL_CLASS_W-1:0] CLASS_CODE = cls;
      wire [`BBL_LINE_ADDR_W-1:0] set_addr;

      assign set_addr = {
        {(`BBL_LINE_ADDR_W - `BBL_SLICE_W - SET_W) {1'b0}},
        head_set[cls*SET_W+:SET_W],
        {`BBL_SLICE_W{1'b0}}
      };
      assign class_op[cls*OP_W+:OP_W] = {
        {WAY_W{1'b0}},
        {`BBL_AMO_W{1'b0}},
        head_has_slot[cls],
        head_slot[cls*SLOT_W+:SLOT_W],
        {`BBL_TSB_IDX_W{1'b0}},
        {`BBL_AMO_W{1'b0}},
        {`BBL_MASK_W{1'b0}},
        set_addr,
        {`BBL_TXN_W{1'b0}},
        CLASS_CODE,
        {`BBL_AGENT_W{1'b0}},
        {`BBL_MSG_W{1'b0}},
        OP_REQ
      };
      assign cand_set[(C_CLASS+cls)*SET_W+:SET_W] = head_set[cls*SET_W+:SET_W];
    end
  endgenerate

  // Queue replays, which keep the reservations they took the first time
  bbl_ram_fifo #(
      .WIDTH(OP_W),
      .DEPTH(8)
  ) replay_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(replay_valid),
      .s_data (replay_op),
      .s_ready(replay_ready),
      .m_valid(replay_head_valid),
      .m_data (replay_head),
      .m_ready(replay_pop),
      .count  (replay_count)
  );

  assign cand_set[C_REPLAY*SET_W+:SET_W] = replay_head[O_ADDR+`BBL_SLICE_W+:SET_W];
  assign cand_set[C_TSB*SET_W+:SET_W] = tsb_op_addr[`BBL_SLICE_W+:SET_W];

  // A replayed waiter can miss and a maintenance pass can evict, so both
  // take a write-back slot
  wire tsb_op_evicts;

  assign tsb_op_evicts = (tsb_op_kind == OP_WAKE) || (tsb_op_kind == OP_MAINT);

  // Reservation counters
  reg [HELD_W-1:0] held_reg      [0:`BBL_CLASSES-1];
  reg [HELD_W-1:0] held_next     [0:`BBL_CLASSES-1];
  reg [ FWD_W-1:0] fwd_used_reg;
  reg [ FWD_W-1:0] fwd_used_next;
  reg [ RSP_W-1:0] rsp_used_reg  [             0:1];
  reg [ RSP_W-1:0] rsp_used_next [             0:1];
  reg [  WB_W-1:0] wb_used_reg;
  reg [  WB_W-1:0] wb_used_next;
  reg [  HELD_W:0] held_total;
  reg [HELD_W-1:0] quota_cap     [0:`BBL_CLASSES-1];

  assign rsp_free[0] = (rsp_used_reg[0] <= RSP_LIMIT);
  assign rsp_free[1] = (rsp_used_reg[1] <= RSP_LIMIT);

  // Decide eligibility
  reg  [`BBL_CLASSES-1:0] class_eligible;
  reg                     tsb_eligible;
  reg                     replay_eligible;
  reg                     fwd_free;
  reg                     wb_free;
  wire [`BBL_CLASSES-1:0] class_grant;
  reg                     sel_amo;
  reg                     sel_replay;
  reg                     sel_tsb;
  reg  [`BBL_CLASSES-1:0] sel_class;
  reg                     sel_any;
  reg  [        OP_W-1:0] sel_op;
  reg                     sel_reserve_tsb;
  reg                     sel_reserve_wb;
  reg  [`BBL_CLASS_W-1:0] sel_class_code;
  reg  [      SLOT_W-1:0] sel_slot;
  reg                     sel_link;

  always @* begin
    held_total = {(HELD_W + 1) {1'b0}};
    for (index = 0; index < `BBL_CLASSES; index = index + 1) begin
      held_total = held_total + {1'b0, held_reg[index]};
      quota_cap[index] = (quotas[index*`BBL_QUOTA_W+:`BBL_QUOTA_W] > HELD_CAP) ? HELD_CAP :
          quotas[index*`BBL_QUOTA_W+:`BBL_QUOTA_W];
    end
    fwd_free = (fwd_used_reg < FWD_LIMIT);
    wb_free = (wb_used_reg < WB_LIMIT);

    replay_eligible = replay_head_valid && !pipe_set_busy_mask[C_REPLAY];
    tsb_eligible = tsb_op_valid && !replay_head_valid && !pipe_init &&
        !pipe_set_busy_mask[C_TSB] && fwd_free && rsp_free[tsb_op_src[0]] &&
        (!tsb_op_evicts || wb_free);
    for (index = 0; index < `BBL_CLASSES; index = index + 1) begin
      class_eligible[index] = head_valid[index] && !replay_head_valid && !pipe_init &&
          !pipe_set_busy_mask[C_CLASS+index] && (held_reg[index] < quota_cap[index]) &&
          (held_total < {1'b0, HELD_CAP}) && fwd_free && wb_free &&
          rsp_free[head_link[index]];
    end
  end

  bbl_arbiter #(
      .REQUESTERS(`BBL_CLASSES),
      .WEIGHT_W  (`BBL_WEIGHT_W)
  ) arbiter (
      .clk    (clk),
      .rst    (rst),
      .waiting(head_valid),
      .request(class_eligible),
      .weights(weights),
      .advance(sel_class != {`BBL_CLASSES{1'b0}}),
      .grant  (class_grant)
  );

  // Select one operation
  // The write pass of an atomic goes first and reserves nothing, because it
  // sends no message and must meet the ALU result four cycles later.
  always @* begin
    sel_amo = amo_slot_valid;
    sel_replay = !sel_amo && replay_eligible;
    sel_tsb = !sel_amo && !sel_replay && tsb_eligible;
    sel_class = (sel_amo || sel_replay || sel_tsb) ? {`BBL_CLASSES{1'b0}} : class_grant;
    sel_any = sel_amo || sel_replay || sel_tsb || (sel_class != {`BBL_CLASSES{1'b0}});
    sel_op = {OP_W{1'b0}};
    sel_class_code = `BBL_CLASS_CPU;
    sel_slot = {SLOT_W{1'b0}};
    if (sel_amo) begin
      sel_op[O_KIND+:KIND_W] = OP_AMO;
      sel_op[O_TYPE+:`BBL_MSG_W] = `BBL_REQ_WTDATA;
      sel_op[O_ADDR+:`BBL_LINE_ADDR_W] = amo_slot_addr;
      sel_op[O_MASK+:`BBL_MASK_W] = amo_slot_mask;
    end else if (sel_replay) begin
      sel_op = replay_head;
    end else if (sel_tsb) begin
      sel_op = tsb_op;
    end
    sel_link = sel_op[O_SRC];
    for (index = 0; index < `BBL_CLASSES; index = index + 1) begin
      if (sel_class[index]) begin
        sel_op = class_op[index*OP_W+:OP_W];
        sel_class_code = index[`BBL_CLASS_W-1:0];
        sel_slot = head_slot[index*SLOT_W+:SLOT_W];
        sel_link = head_link[index];
      end
    end
    sel_reserve_tsb = (sel_class != {`BBL_CLASSES{1'b0}});
    sel_reserve_wb  = sel_reserve_tsb || (sel_tsb && tsb_op_evicts);
  end

  assign tsb_op_ready = sel_tsb;
  assign replay_pop   = sel_replay;
  assign class_pop    = sel_class;

  // Update reservations
  always @* begin
    for (index = 0; index < `BBL_CLASSES; index = index + 1) begin
      held_next[index] = held_reg[index];
      if (sel_reserve_tsb && (sel_class_code == index[`BBL_CLASS_W-1:0])) begin
        held_next[index] = held_next[index] + 1'b1;
      end
      if (rel_tsb_valid && (rel_tsb_class == index[`BBL_CLASS_W-1:0])) begin
        held_next[index] = held_next[index] - 1'b1;
      end
      if (tsb_retire_valid && (tsb_retire_class == index[`BBL_CLASS_W-1:0])) begin
        held_next[index] = held_next[index] - 1'b1;
      end
    end
    fwd_used_next = fwd_used_reg + {{(FWD_W - 1) {1'b0}}, sel_any && !sel_replay && !sel_amo} -
        {{(FWD_W - 1) {1'b0}}, rel_fwd} - {{(FWD_W - 1) {1'b0}}, fwd_slot_free};
    wb_used_next = wb_used_reg + {{(WB_W - 1) {1'b0}}, sel_reserve_wb} -
        {{(WB_W - 1) {1'b0}}, rel_wb} - {{(WB_W - 1) {1'b0}}, wb_slot_free};
    for (index = 0; index < 2; index = index + 1) begin
      rsp_used_next[index] = rsp_used_reg[index] - {{(RSP_W - 1) {1'b0}}, rsp_flit_sent[index]};
      if (sel_any && !sel_replay && !sel_amo && (sel_link == index[0])) begin
        rsp_used_next[index] = rsp_used_next[index] + RSP_PAIR;
      end
      if (rel_rsp_valid && (rel_rsp_link == index[0])) begin
        rsp_used_next[index] = rsp_used_next[index] - {{(RSP_W - 2) {1'b0}}, rel_rsp_count};
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (index = 0; index < `BBL_CLASSES; index = index + 1) begin
        held_reg[index] <= {HELD_W{1'b0}};
      end
      fwd_used_reg <= {FWD_W{1'b0}};
      wb_used_reg <= {WB_W{1'b0}};
      rsp_used_reg[0] <= {RSP_W{1'b0}};
      rsp_used_reg[1] <= {RSP_W{1'b0}};
    end else begin
      for (index = 0; index < `BBL_CLASSES; index = index + 1) begin
        held_reg[index] <= held_next[index];
      end
      fwd_used_reg <= fwd_used_next;
      wb_used_reg <= wb_used_next;
      rsp_used_reg[0] <= rsp_used_next[0];
      rsp_used_reg[1] <= rsp_used_next[1];
    end
  end

  // Read the header of the granted class request into S0
  wire [HDR_W-1:0] s0_hdr;

  bbl_ram_1r1w #(
      .WIDTH     (HDR_W),
      .DEPTH     (PAY_DEPTH),
      .WMASK_W   (1),
      .FLOP_LIMIT(0)
  ) header_ram (
      .clk    (clk),
      .rd_en  (sel_reserve_tsb),
      .rd_addr({sel_class_code, sel_slot}),
      .rd_data(s0_hdr),
      .wr_en  (arrive),
      .wr_addr({s_req_pool, arrive_slot[s_req_pool*SLOT_W+:SLOT_W]}),
      .wr_data(arrive_hdr),
      .wr_mask(1'b1)
  );

  // S0 register
  reg            s0_valid_reg;
  reg            s0_class_reg;
  reg [OP_W-1:0] s0_op_reg;

  always @(posedge clk) begin
    if (rst) begin
      s0_valid_reg <= 1'b0;
      s0_class_reg <= 1'b0;
    end else begin
      s0_valid_reg <= sel_any;
      s0_class_reg <= sel_reserve_tsb;
    end
  end

  always @(posedge clk) begin
    if (sel_any) begin
      s0_op_reg <= sel_op;
    end
  end

  assign s0_valid = s0_valid_reg;
  assign s0_op_kind = s0_op_reg[O_KIND+:KIND_W];
  assign s0_op_type = s0_class_reg ? s0_hdr[H_TYPE+:`BBL_MSG_W] : s0_op_reg[O_TYPE+:`BBL_MSG_W];
  assign s0_op_src = s0_class_reg ? s0_hdr[H_SRC+:`BBL_AGENT_W] : s0_op_reg[O_SRC+:`BBL_AGENT_W];
  assign s0_op_class = s0_op_reg[O_CLASS+:`BBL_CLASS_W];
  assign s0_op_txn = s0_class_reg ? s0_hdr[H_TXN+:`BBL_TXN_W] : s0_op_reg[O_TXN+:`BBL_TXN_W];
  assign s0_op_addr     = s0_class_reg ? s0_hdr[H_ADDR+:`BBL_LINE_ADDR_W] :
      s0_op_reg[O_ADDR+:`BBL_LINE_ADDR_W];
  assign s0_op_mask = s0_class_reg ? s0_hdr[H_MASK+:`BBL_MASK_W] : s0_op_reg[O_MASK+:`BBL_MASK_W];
  assign s0_op_amo = s0_class_reg ? s0_hdr[H_AMO+:`BBL_AMO_W] : s0_op_reg[O_AMO+:`BBL_AMO_W];
  assign s0_op_tsb = s0_op_reg[O_TSB+:`BBL_TSB_IDX_W];
  assign s0_op_slot = s0_op_reg[O_SLOT+:SLOT_W];
  assign s0_op_has_slot = s0_op_reg[O_HAS_SLOT];
  assign s0_op_illegal  = s0_class_reg ? s0_hdr[H_ILLEGAL+:`BBL_AMO_W] :
      s0_op_reg[O_ILLEGAL+:`BBL_AMO_W];
  assign s0_op_way = s0_op_reg[O_WAY+:WAY_W];
  assign s0_set = s0_op_reg[O_ADDR+`BBL_SLICE_W+:SET_W];

endmodule
