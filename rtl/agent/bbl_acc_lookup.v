// Accelerator lookup and protocol decision

`include "bbl_defs.vh"

module bbl_acc_lookup #(
    parameter PRED_EN = 1,
    parameter SET_W   = 6,
    parameter WAYS    = 4,
    parameter WAY_W   = 2,
    parameter TAG_W   = `BBL_LINE_ADDR_W - SET_W,
    parameter STATE_W = 4 * `BBL_WORDS,
    parameter EPOCH_W = 3,
    parameter IDX_W   = 3,
    parameter WB_W    = 2,
    parameter WB_N    = 4,
    parameter LANE_W  = `BBL_WORD_W + 1,
    parameter ROW_W   = LANE_W * `BBL_WORDS
) (
    input  wire                        clk,
    input  wire                        rst,
    /* verilator lint_off UNUSEDSIGNAL */
    // The agent and the prediction fields are read only where prediction is built
    input  wire [    `BBL_AGENT_W-1:0] agent_id,
    /* verilator lint_on UNUSEDSIGNAL */
    // Operation in P1
    input  wire                        p1_valid,
    input  wire [                 2:0] p1_kind,
    input  wire [`BBL_LINE_ADDR_W-1:0] p1_line,
    input  wire [           IDX_W-1:0] p1_idx,
    input  wire [                 1:0] p1_op,
    input  wire [ `BBL_WORD_IDX_W-1:0] p1_word,
    input  wire [     `BBL_WORD_W-1:0] p1_wdata,
    input  wire [      `BBL_AMO_W-1:0] p1_amo,
    input  wire                        p1_init,
    // Arrays
    input  wire [      WAYS*TAG_W-1:0] tags,
    input  wire [    WAYS*STATE_W-1:0] states,
    input  wire [            WAYS-2:0] plru_bits,
    input  wire [         EPOCH_W-1:0] epoch,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                15:0] config_word,
    /* verilator lint_on UNUSEDSIGNAL */
    // Miss status
    input  wire                        mshr_hit,
    input  wire [           IDX_W-1:0] mshr_idx,
    input  wire [                 1:0] mshr_kind,
    input  wire [     `BBL_MASK_W-1:0] mshr_req_mask,
    input  wire [     `BBL_MASK_W-1:0] mshr_done_mask,
    input  wire [     `BBL_MASK_W-1:0] mshr_own_mask,
    input  wire [            WAYS-1:0] pinned_ways,
    input  wire                        mshr_free_any,
    input  wire [           IDX_W-1:0] mshr_free_idx,
    input  wire                        sink_valid,
    input  wire [           IDX_W-1:0] sink_idx,
    input  wire [     `BBL_MASK_W-1:0] sink_words,
    input  wire [                 1:0] entry_kind,
    input  wire [     `BBL_MASK_W-1:0] entry_req_mask,
    input  wire [     `BBL_MASK_W-1:0] entry_got_mask,
    input  wire [     `BBL_MASK_W-1:0] entry_err_mask,
    input  wire [     `BBL_MASK_W-1:0] entry_own_mask,
    input  wire [         EPOCH_W-1:0] entry_epoch,
    input  wire                        entry_reserve,
    input  wire [           IDX_W-1:0] entry_wcb,
    input  wire [           IDX_W-1:0] entry_dp_idx,
    input  wire [      `BBL_AMO_W-1:0] entry_amo,
    input  wire [     `BBL_WORD_W-1:0] entry_operand,
    input  wire [ `BBL_WORD_IDX_W-1:0] entry_word,
    input  wire [      `BBL_MSG_W-1:0] entry_send_type,
    input  wire [     `BBL_MASK_W-1:0] entry_refused_mask,
    // Write-coalescing buffer
    input  wire                        wcb_hit,
    input  wire [           IDX_W-1:0] wcb_idx,
    input  wire                        wcb_flight,
    input  wire [     `BBL_MASK_W-1:0] wcb_mask,
    input  wire                        wcb_free_any,
    input  wire [           IDX_W-1:0] wcb_free_idx,
    // Write-back copies
    input  wire [     `BBL_MASK_W-1:0] copy_mask,
    input  wire                        wb_free_any,
    input  wire [            WB_W-1:0] wb_free_idx,
    input  wire                        wb_spare,
    // Queue space
    input  wire                        req_space,
    input  wire                        rsp_space,
    /* verilator lint_off UNUSEDSIGNAL */
    // Forward injection space matters only where prediction is built
    input  wire                        fwd_space,
    /* verilator lint_on UNUSEDSIGNAL */
    // Forward in P1
    input  wire [      `BBL_MSG_W-1:0] fwd_type,
    input  wire [     `BBL_NODE_W-1:0] fwd_src,
    input  wire [     `BBL_MASK_W-1:0] fwd_mask,
    input  wire [    `BBL_AGENT_W-1:0] fwd_req,
    input  wire [      `BBL_TXN_W-1:0] fwd_txn,
    input  wire [      `BBL_TXN_W-1:0] fwd_htxn,
    input  wire                        fwd_half,
    input  wire [     `BBL_HALF_W-1:0] fwd_data,
    input  wire                        fwd_defer_ok,
    // Tag and state write, replacement, data in P1
    output reg                         tag_wr_en,
    output reg  [      WAYS*TAG_W-1:0] tag_wr_tags,
    output reg  [    WAYS*STATE_W-1:0] tag_wr_states,
    output reg                         touch_en,
    output reg  [           WAY_W-1:0] touch_way,
    output reg                         data_rd_en,
    output reg  [     SET_W+WAY_W-1:0] data_rd_addr,
    output reg                         data_wr_en,
    output reg  [     SET_W+WAY_W-1:0] data_wr_addr,
    output reg  [     `BBL_MASK_W-1:0] data_wr_mask,
    output reg  [           ROW_W-1:0] data_wr_row,
    // Datapath result
    output reg                         dp_result_valid,
    output reg                         dp_reject,
    output reg                         dp_wait,
    output reg  [           IDX_W-1:0] dp_wait_mshr,
    // Miss status updates
    output reg                         alloc_en,
    output reg  [                 1:0] alloc_kind,
    output reg  [     `BBL_MASK_W-1:0] alloc_req_mask,
    output reg  [     `BBL_MASK_W-1:0] alloc_own_mask,
    output reg                         alloc_reserve,
    output reg                         alloc_pin,
    output reg  [           WAY_W-1:0] alloc_pin_way,
    output reg                         install_done,
    output reg                         install_reject,
    output reg                         buffer_read_en,
    // Buffer updates
    output reg                         store_en,
    output reg                         store_alloc,
    output reg  [           IDX_W-1:0] store_idx,
    output reg                         wcb_read_en,
    output reg  [           IDX_W-1:0] wcb_read_idx,
    output reg                         wcb_evict,
    output reg                         wcb_line_flush,
    output reg                         flush_done,
    output reg                         flush_accept,
    output reg                         wcb_release,
    output reg  [           IDX_W-1:0] wcb_release_idx,
    output reg                         wb_clear_en,
    output reg  [     `BBL_MASK_W-1:0] wb_clear_mask,
    output reg                         wb_ack_en,
    output reg  [            WB_W-1:0] wb_ack_idx,
    // Forward result
    output reg                         fwd_result_valid,
    output reg                         fwd_accept,
    output reg                         fwd_defer,
    output reg                         walk_last_done,
    // Write-through re-send and flush write-back results
    output reg                         resend_result,
    output reg                         resend_accept,
    output reg                         clean_result,
    output reg                         clean_done,
    // P2 registers
    output reg                         p2_valid,
    output reg                         p2_complete,
    output reg  [           IDX_W-1:0] p2_complete_idx,
    output reg  [                 1:0] p2_complete_src,
    output reg                         p2_complete_error,
    output reg  [ `BBL_WORD_IDX_W-1:0] p2_word,
    output reg                         p2_amo,
    output reg                         p2_amo_from_buffer,
    output reg  [      `BBL_AMO_W-1:0] p2_amo_code,
    output reg  [     `BBL_WORD_W-1:0] p2_operand,
    output reg                         p2_write,
    output reg  [     SET_W+WAY_W-1:0] p2_write_addr,
    output reg  [     `BBL_MASK_W-1:0] p2_write_mask,
    output reg                         p2_write_from_wcb,
    output reg                         p2_req,
    output reg  [      `BBL_MSG_W-1:0] p2_req_type,
    output reg  [`BBL_LINE_ADDR_W-1:0] p2_req_line,
    output reg  [     `BBL_MASK_W-1:0] p2_req_mask,
    output reg  [      `BBL_TXN_W-1:0] p2_req_txn,
    output reg  [                 1:0] p2_req_src,
    output reg  [           IDX_W-1:0] p2_req_buffer,
    output wire                        p2_req_fwd,
    output wire [    `BBL_AGENT_W-1:0] p2_req_target,
    output reg                         p2_wb,
    output reg  [            WB_W-1:0] p2_wb_idx,
    output reg                         p2_job,
    output reg                         p2_job_a_valid,
    output reg  [      `BBL_MSG_W-1:0] p2_job_a_type,
    output reg  [     `BBL_NODE_W-1:0] p2_job_a_dst,
    output reg  [     `BBL_MASK_W-1:0] p2_job_a_mask,
    output reg                         p2_job_a_data,
    output reg                         p2_job_b_valid,
    output reg  [      `BBL_MSG_W-1:0] p2_job_b_type,
    output reg  [     `BBL_NODE_W-1:0] p2_job_b_dst,
    output reg  [     `BBL_MASK_W-1:0] p2_job_b_mask,
    output reg                         p2_job_b_data,
    output reg  [`BBL_LINE_ADDR_W-1:0] p2_job_line,
    output reg  [    `BBL_AGENT_W-1:0] p2_job_req,
    output reg  [      `BBL_TXN_W-1:0] p2_job_txn,
    output reg  [      `BBL_TXN_W-1:0] p2_job_htxn,
    output reg  [     `BBL_MASK_W-1:0] p2_job_cache,
    output reg  [     `BBL_MASK_W-1:0] p2_job_copy
);

  // Operation kinds and datapath codes
  localparam [2:0] KIND_DP = 3'd0;
  localparam [2:0] KIND_INSTALL = 3'd1;
  localparam [2:0] KIND_FLUSH = 3'd2;
  localparam [2:0] KIND_FORWARD = 3'd3;
  localparam [2:0] KIND_WALK = 3'd4;
  localparam [2:0] KIND_RESEND = 3'd5;
  localparam [2:0] KIND_CLEAN = 3'd6;
  localparam [1:0] DP_LOAD = 2'd0;
  localparam [1:0] DP_STORE = 2'd1;
  localparam [1:0] DP_AMO = 2'd2;

  // Miss kinds
  localparam [1:0] MISS_READ = 2'd0;
  localparam [1:0] MISS_AMO = 2'd1;
  localparam [1:0] MISS_FLUSH_O = 2'd2;
  localparam [1:0] MISS_FLUSH_WT = 2'd3;

  // Word states: Valid carries its epoch in the low bits
  localparam [3:0] WORD_OWNED = 4'b0001;

  // Completion and request data sources
  localparam [1:0] FROM_NONE = 2'd0;
  localparam [1:0] FROM_CACHE = 2'd1;
  localparam [1:0] FROM_WCB = 2'd2;
  localparam [1:0] FROM_AMO = 2'd3;
  localparam [1:0] REQ_FROM_WCB = 2'd1;
  localparam [1:0] REQ_FROM_VICTIM = 2'd2;

  localparam [`BBL_TXN_W-1:0] WB_TXN_BASE = 5'd8;
  localparam [SET_W-1:0] LAST_SET = {SET_W{1'b1}};

  // Lookup
  wire    [           SET_W-1:0] set;
  wire    [           TAG_W-1:0] tag;
  wire    [                 3:0] valid_code;
  /* verilator lint_off UNUSEDSIGNAL */
  // Seen only by the checker
  wire    [            WAYS-1:0] hit_ways;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                           hit;
  wire    [           WAY_W-1:0] hit_way;
  wire    [         STATE_W-1:0] hit_state;
  wire    [     `BBL_MASK_W-1:0] owned;
  wire    [     `BBL_MASK_W-1:0] valid_now;
  wire    [    WAYS*STATE_W-1:0] swept;

  // Victim and flush walk way
  wire                           victim_any;
  wire    [           WAY_W-1:0] victim_way;
  wire    [     `BBL_MASK_W-1:0] victim_owned;
  wire    [           TAG_W-1:0] victim_tag;
  wire                           clean_any;
  wire    [           WAY_W-1:0] clean_way;
  wire    [           TAG_W-1:0] clean_tag;
  wire    [         STATE_W-1:0] clean_state;
  wire    [     `BBL_MASK_W-1:0] clean_owned;
  reg                            way_write;
  reg     [           WAY_W-1:0] write_way;

  // Configuration
  wire                           read_odata;
  wire                           write_through;
  wire                           write_forward;
  wire    [    `BBL_AGENT_W-1:0] read_target;
  wire    [    `BBL_AGENT_W-1:0] write_target;
  wire                           read_predict;
  wire                           write_predict;

  // Decision scratch
  reg     [     `BBL_MASK_W-1:0] word_bit;
  reg     [     `BBL_MASK_W-1:0] miss_mask;
  wire    [     `BBL_MASK_W-1:0] pending;
  wire    [     `BBL_MASK_W-1:0] own_words;
  wire    [     `BBL_MASK_W-1:0] copy_words;
  reg     [     `BBL_MASK_W-1:0] install_own;
  reg     [     `BBL_MASK_W-1:0] install_valid;
  reg     [     `BBL_MASK_W-1:0] data_ok;
  reg     [     `BBL_MASK_W-1:0] write_words;
  reg     [         STATE_W-1:0] new_state;
  reg     [           WAY_W-1:0] target_way;
  reg                            allocate;
  reg                            proceed;
  reg                            evict_owned;
  reg                            predict;

  // P2 next values
  reg                            complete_next;
  reg     [                 1:0] complete_src_next;
  reg                            complete_error_next;
  reg     [           IDX_W-1:0] complete_idx_next;
  reg                            amo_next;
  reg                            amo_from_buffer_next;
  reg     [      `BBL_AMO_W-1:0] amo_code_next;
  reg     [     `BBL_WORD_W-1:0] operand_next;
  reg     [ `BBL_WORD_IDX_W-1:0] word_next;
  reg                            write_next;
  reg     [     SET_W+WAY_W-1:0] write_addr_next;
  reg     [     `BBL_MASK_W-1:0] write_mask_next;
  reg                            write_from_wcb_next;
  reg                            req_next;
  reg     [      `BBL_MSG_W-1:0] req_type_next;
  reg     [`BBL_LINE_ADDR_W-1:0] req_line_next;
  reg     [     `BBL_MASK_W-1:0] req_mask_next;
  reg     [      `BBL_TXN_W-1:0] req_txn_next;
  reg     [                 1:0] req_src_next;
  /* verilator lint_off UNUSEDSIGNAL */
  // Registered only where prediction is built
  reg                            req_fwd_next;
  reg     [    `BBL_AGENT_W-1:0] req_target_next;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                            wb_next;
  wire                           job_next;
  wire                           job_a_valid_next;
  wire    [      `BBL_MSG_W-1:0] job_a_type_next;
  wire    [     `BBL_NODE_W-1:0] job_a_dst_next;
  wire    [     `BBL_MASK_W-1:0] job_a_mask_next;
  wire                           job_a_data_next;
  wire                           job_b_valid_next;
  wire    [      `BBL_MSG_W-1:0] job_b_type_next;
  wire    [     `BBL_NODE_W-1:0] job_b_dst_next;
  wire    [     `BBL_MASK_W-1:0] job_b_mask_next;
  wire                           job_b_data_next;
  wire    [     `BBL_MASK_W-1:0] job_cache_next;
  wire    [     `BBL_MASK_W-1:0] job_copy_next;

  // Forward answer
  wire                           answer_accept;
  wire                           answer_defer;
  wire                           answer_read;
  wire                           answer_write;
  wire    [     `BBL_MASK_W-1:0] answer_write_mask;
  wire                           answer_state_write;
  wire    [         STATE_W-1:0] answer_state;
  wire                           answer_clear;
  wire    [     `BBL_MASK_W-1:0] answer_clear_mask;
  wire                           answer_ack;
  wire    [            WB_W-1:0] answer_ack_idx;

  wire                           is_dp;
  wire                           is_install;
  wire                           is_flush;
  wire                           is_forward;
  wire                           is_walk;
  wire                           is_resend;
  wire                           is_clean;

  integer                        way;
  integer                        word;

  assign set = p1_line[SET_W-1:0];
  assign tag = p1_line[`BBL_LINE_ADDR_W-1:SET_W];
  assign valid_code = {1'b1, epoch};
  assign read_odata     = config_word[`BBL_ACFG_R_EN_BIT] &&
                          (config_word[`BBL_ACFG_R_TYPE_MSB:`BBL_ACFG_R_TYPE_LSB] == `BBL_ACFG_RTYPE_ODATA);
  assign write_through  = config_word[`BBL_ACFG_W_EN_BIT] &&
                          (config_word[`BBL_ACFG_W_TYPE_MSB:`BBL_ACFG_W_TYPE_LSB] == `BBL_ACFG_WTYPE_WTFWD ||
                           config_word[`BBL_ACFG_W_TYPE_MSB:`BBL_ACFG_W_TYPE_LSB] == `BBL_ACFG_WTYPE_WT);

  // Predict only another accelerator of the reset class map, and send ReqWT
  // in place of ReqWTfwd where prediction is not built
  generate
    if (PRED_EN != 0) begin : predict_gen
      reg                    req_fwd_reg;
      reg [`BBL_AGENT_W-1:0] req_target_reg;

      assign write_forward  = config_word[`BBL_ACFG_W_EN_BIT] &&
                              (config_word[`BBL_ACFG_W_TYPE_MSB:`BBL_ACFG_W_TYPE_LSB] == `BBL_ACFG_WTYPE_WTFWD);
      assign read_target = config_word[`BBL_ACFG_R_CID_MSB:`BBL_ACFG_R_CID_LSB];
      assign write_target = config_word[`BBL_ACFG_W_CID_MSB:`BBL_ACFG_W_CID_LSB];
      assign read_predict   = config_word[`BBL_ACFG_R_EN_BIT] && config_word[`BBL_ACFG_R_OP_BIT] &&
                              (config_word[`BBL_ACFG_R_TYPE_MSB:`BBL_ACFG_R_TYPE_LSB] == `BBL_ACFG_RTYPE_V) &&
                              accelerator(
          read_target
      ) && (read_target != agent_id);
      assign write_predict = write_through && config_word[`BBL_ACFG_W_OP_BIT] && accelerator(
          write_target
      ) && (write_target != agent_id);

      always @(posedge clk) begin
        req_fwd_reg    <= req_fwd_next;
        req_target_reg <= req_target_next;
      end

      assign p2_req_fwd    = req_fwd_reg;
      assign p2_req_target = req_target_reg;
    end else begin : no_predict_gen
      assign write_forward = 1'b0;
      assign read_target   = {`BBL_AGENT_W{1'b0}};
      assign write_target  = {`BBL_AGENT_W{1'b0}};
      assign read_predict  = 1'b0;
      assign write_predict = 1'b0;
      assign p2_req_fwd    = 1'b0;
      assign p2_req_target = {`BBL_AGENT_W{1'b0}};
    end
  endgenerate

  // A word still in a write-back copy can only be asked about its old owner,
  // because FwdWBAck follows every earlier forward for it
  assign copy_words = copy_mask;
  assign pending = (mshr_hit ? mshr_own_mask : {`BBL_MASK_W{1'b0}}) & ~copy_words;
  assign own_words = owned & ~pending & ~copy_words;
  assign is_dp = p1_valid && (p1_kind == KIND_DP);
  assign is_install = p1_valid && (p1_kind == KIND_INSTALL);
  assign is_flush = p1_valid && (p1_kind == KIND_FLUSH);
  assign is_forward = p1_valid && (p1_kind == KIND_FORWARD);
  assign is_walk = p1_valid && (p1_kind == KIND_WALK);
  assign is_resend = p1_valid && (p1_kind == KIND_RESEND);
  assign is_clean = p1_valid && (p1_kind == KIND_CLEAN);

  function automatic accelerator;
    input [`BBL_AGENT_W-1:0] agent;
    reg [`BBL_AGENTS*`BBL_CLASS_W-1:0] class_map;
    begin
      class_map   = `BBL_CLASS_MAP_RESET;
      accelerator = (class_map[agent*`BBL_CLASS_W+:`BBL_CLASS_W] == `BBL_CLASS_ACC);
    end
  endfunction

  bbl_acc_match #(
      .WAYS   (WAYS),
      .WAY_W  (WAY_W),
      .TAG_W  (TAG_W),
      .STATE_W(STATE_W),
      .EPOCH_W(EPOCH_W)
  ) tag_match (
      .tag         (tag),
      .tags        (tags),
      .states      (states),
      .plru_bits   (plru_bits),
      .pinned_ways (pinned_ways),
      .epoch       (epoch),
      .hit_ways    (hit_ways),
      .hit         (hit),
      .hit_way     (hit_way),
      .hit_state   (hit_state),
      .owned       (owned),
      .valid_now   (valid_now),
      .swept       (swept),
      .victim_any  (victim_any),
      .victim_way  (victim_way),
      .victim_owned(victim_owned),
      .victim_tag  (victim_tag),
      .clean_any   (clean_any),
      .clean_way   (clean_way),
      .clean_tag   (clean_tag),
      .clean_state (clean_state),
      .clean_owned (clean_owned)
  );

  bbl_acc_snoop #(
      .STATE_W(STATE_W),
      .WB_W   (WB_W),
      .WB_N   (WB_N)
  ) snoop (
      .forward    (is_forward),
      .type_code  (fwd_type),
      .src        (fwd_src),
      .mask       (fwd_mask),
      .req        (fwd_req),
      .txn        (fwd_txn),
      .half       (fwd_half),
      .defer_ok   (fwd_defer_ok),
      .own_words  (own_words),
      .copy_words (copy_words),
      .pending    (pending),
      .hit_state  (hit_state),
      .valid_code (valid_code),
      .rsp_space  (rsp_space),
      .accept     (answer_accept),
      .defer      (answer_defer),
      .read_en    (answer_read),
      .write_en   (answer_write),
      .write_mask (answer_write_mask),
      .state_write(answer_state_write),
      .new_state  (answer_state),
      .clear_en   (answer_clear),
      .clear_mask (answer_clear_mask),
      .ack_en     (answer_ack),
      .ack_idx    (answer_ack_idx),
      .job        (job_next),
      .job_a_valid(job_a_valid_next),
      .job_a_type (job_a_type_next),
      .job_a_dst  (job_a_dst_next),
      .job_a_mask (job_a_mask_next),
      .job_a_data (job_a_data_next),
      .job_b_valid(job_b_valid_next),
      .job_b_type (job_b_type_next),
      .job_b_dst  (job_b_dst_next),
      .job_b_mask (job_b_mask_next),
      .job_b_data (job_b_data_next),
      .job_cache  (job_cache_next),
      .job_copy   (job_copy_next)
  );

  // Write data: a forwarded half on both halves, or the store word in every
  // lane, with the mask choosing the words
  always @* begin
    for (word = 0; word < `BBL_WORDS; word = word + 1) begin
      if (is_forward) begin
        data_wr_row[word*LANE_W+:LANE_W] = {
          1'b0, fwd_data[(word%`BBL_HALF_WORDS)*`BBL_WORD_W+:`BBL_WORD_W]
        };
      end else begin
        data_wr_row[word*LANE_W+:LANE_W] = {1'b0, p1_wdata};
      end
    end
  end

  // Decide the operation
  always @* begin
    tag_wr_en            = 1'b0;
    tag_wr_tags          = tags;
    tag_wr_states        = states;
    way_write            = 1'b0;
    write_way            = hit_way;
    touch_en             = 1'b0;
    touch_way            = hit_way;
    data_rd_en           = 1'b0;
    data_rd_addr         = {set, hit_way};
    data_wr_en           = 1'b0;
    data_wr_addr         = {set, hit_way};
    data_wr_mask         = {`BBL_MASK_W{1'b0}};
    dp_result_valid      = 1'b0;
    dp_reject            = 1'b0;
    dp_wait              = 1'b0;
    dp_wait_mshr         = mshr_idx;
    alloc_en             = 1'b0;
    alloc_kind           = MISS_READ;
    alloc_req_mask       = {`BBL_MASK_W{1'b0}};
    alloc_own_mask       = {`BBL_MASK_W{1'b0}};
    alloc_reserve        = 1'b0;
    alloc_pin            = hit;
    alloc_pin_way        = hit_way;
    install_done         = 1'b0;
    install_reject       = 1'b0;
    buffer_read_en       = 1'b0;
    store_en             = 1'b0;
    store_alloc          = 1'b0;
    store_idx            = wcb_idx;
    wcb_read_en          = 1'b0;
    wcb_read_idx         = wcb_idx;
    wcb_evict            = 1'b0;
    wcb_line_flush       = 1'b0;
    flush_done           = 1'b0;
    flush_accept         = 1'b0;
    wcb_release          = 1'b0;
    wcb_release_idx      = entry_wcb;
    wb_clear_en          = 1'b0;
    wb_clear_mask        = {`BBL_MASK_W{1'b0}};
    wb_ack_en            = 1'b0;
    wb_ack_idx           = {WB_W{1'b0}};
    fwd_result_valid     = 1'b0;
    fwd_accept           = 1'b0;
    fwd_defer            = 1'b0;
    walk_last_done       = 1'b0;
    resend_result        = 1'b0;
    resend_accept        = 1'b0;
    clean_result         = 1'b0;
    clean_done           = 1'b0;

    complete_next        = 1'b0;
    complete_src_next    = FROM_NONE;
    complete_error_next  = 1'b0;
    complete_idx_next    = p1_idx;
    amo_next             = 1'b0;
    amo_from_buffer_next = 1'b0;
    amo_code_next        = p1_amo;
    operand_next         = p1_wdata;
    word_next            = p1_word;
    write_next           = 1'b0;
    write_addr_next      = {set, hit_way};
    write_mask_next      = {`BBL_MASK_W{1'b0}};
    write_from_wcb_next  = 1'b0;
    req_next             = 1'b0;
    req_type_next        = `BBL_REQ_V;
    req_line_next        = p1_line;
    req_mask_next        = {`BBL_MASK_W{1'b0}};
    req_txn_next         = {{(`BBL_TXN_W - IDX_W) {1'b0}}, mshr_free_idx};
    req_src_next         = FROM_NONE;
    req_fwd_next         = 1'b0;
    req_target_next      = read_target;
    wb_next              = 1'b0;

    word_bit             = {`BBL_MASK_W{1'b0}};
    word_bit[p1_word]    = 1'b1;
    miss_mask            = {`BBL_MASK_W{1'b0}};
    install_own          = {`BBL_MASK_W{1'b0}};
    install_valid        = {`BBL_MASK_W{1'b0}};
    data_ok              = entry_got_mask & ~entry_err_mask;
    write_words          = {`BBL_MASK_W{1'b0}};
    new_state            = hit_state;
    target_way           = hit_way;
    allocate             = 1'b0;
    proceed              = 1'b0;
    evict_owned          = 1'b0;
    predict              = 1'b0;

    // Loads
    if (is_dp && p1_op == DP_LOAD) begin
      dp_result_valid = 1'b1;
      if (wcb_hit && wcb_mask[p1_word]) begin
        wcb_read_en       = 1'b1;
        complete_next     = 1'b1;
        complete_src_next = FROM_WCB;
      end else if (mshr_hit && mshr_kind == MISS_AMO && mshr_req_mask[p1_word]) begin
        // An older atomic on this word has not run yet, so its result must be read
        dp_reject = 1'b1;
      end else if (owned[p1_word] || valid_now[p1_word]) begin
        data_rd_en        = 1'b1;
        touch_en          = 1'b1;
        complete_next     = 1'b1;
        complete_src_next = FROM_CACHE;
      end else if (mshr_hit) begin
        if (mshr_kind == MISS_READ && mshr_req_mask[p1_word] && !mshr_done_mask[p1_word] &&
            !(sink_valid && sink_idx == mshr_idx && sink_words[p1_word])) begin
          dp_wait = 1'b1;
        end else begin
          dp_reject = 1'b1;
        end
      end else if (mshr_free_any && (read_predict ? fwd_space : req_space) &&
                   (!read_odata || wb_spare)) begin
        miss_mask = ~owned & ~(wcb_hit ? wcb_mask : {`BBL_MASK_W{1'b0}});
        if (read_odata) begin
          miss_mask = miss_mask & ~valid_now;
        end
        alloc_en       = 1'b1;
        alloc_kind     = MISS_READ;
        alloc_req_mask = miss_mask;
        alloc_own_mask = read_odata ? miss_mask : {`BBL_MASK_W{1'b0}};
        alloc_reserve  = read_odata;
        dp_wait        = 1'b1;
        dp_wait_mshr   = mshr_free_idx;
        req_next       = 1'b1;
        req_type_next  = read_odata ? `BBL_REQ_ODATA : read_predict ? `BBL_FWD_REQ_V : `BBL_REQ_V;
        req_mask_next  = miss_mask;
        req_fwd_next   = read_predict;
      end else begin
        dp_reject = 1'b1;
      end
    end

    // Stores
    if (is_dp && p1_op == DP_STORE) begin
      dp_result_valid = 1'b1;
      if (wcb_hit && wcb_flight) begin
        dp_reject = 1'b1;
      end else if (wcb_hit) begin
        store_en      = 1'b1;
        complete_next = 1'b1;
      end else if (owned[p1_word]) begin
        data_wr_en    = 1'b1;
        data_wr_mask  = word_bit;
        touch_en      = 1'b1;
        complete_next = 1'b1;
      end else if (wcb_free_any) begin
        store_en      = 1'b1;
        store_alloc   = 1'b1;
        store_idx     = wcb_free_idx;
        complete_next = 1'b1;
      end else begin
        dp_reject = 1'b1;
        wcb_evict = 1'b1;
      end
    end

    // Atomics
    if (is_dp && p1_op == DP_AMO) begin
      dp_result_valid = 1'b1;
      if (wcb_hit) begin
        dp_reject      = 1'b1;
        wcb_line_flush = !wcb_flight;
      end else if (owned[p1_word]) begin
        data_rd_en        = 1'b1;
        touch_en          = 1'b1;
        complete_next     = 1'b1;
        complete_src_next = FROM_AMO;
        amo_next          = 1'b1;
        write_next        = 1'b1;
        write_mask_next   = word_bit;
      end else if (!mshr_hit && mshr_free_any && wb_spare && req_space) begin
        alloc_en       = 1'b1;
        alloc_kind     = MISS_AMO;
        alloc_req_mask = word_bit;
        alloc_own_mask = word_bit;
        alloc_reserve  = 1'b1;
        req_next       = 1'b1;
        req_type_next  = `BBL_REQ_ODATA;
        req_mask_next  = word_bit;
      end else begin
        dp_reject = 1'b1;
      end
    end

    // Installs
    if (is_install) begin
      buffer_read_en = 1'b1;
      wcb_read_idx   = entry_wcb;
      case (entry_kind)
        MISS_READ: begin
          install_own   = data_ok & entry_own_mask;
          install_valid = (entry_epoch == epoch) ? data_ok & ~entry_own_mask : {`BBL_MASK_W{1'b0}};
        end
        MISS_AMO: begin
          install_own = data_ok & entry_own_mask;
        end
        MISS_FLUSH_O: begin
          install_own = entry_req_mask & data_ok;
          wcb_read_en = 1'b1;
        end
        default: begin
          install_valid = hit ? entry_req_mask & data_ok : {`BBL_MASK_W{1'b0}};
          wcb_read_en   = 1'b1;
        end
      endcase

      // Owned words always need a way, valid words only take a spare one
      allocate    = !hit && (install_own != {`BBL_MASK_W{1'b0}} ||
                             install_valid != {`BBL_MASK_W{1'b0}});
      evict_owned = allocate && (victim_owned != {`BBL_MASK_W{1'b0}});
      if (!allocate) begin
        proceed = 1'b1;
      end else if (victim_any && (!evict_owned ||
                                  (req_space && (entry_reserve ? wb_free_any : wb_spare)))) begin
        proceed = 1'b1;
      end else if (install_own == {`BBL_MASK_W{1'b0}}) begin
        proceed     = 1'b1;
        allocate    = 1'b0;
        evict_owned = 1'b0;
      end

      if (!proceed) begin
        install_reject = 1'b1;
      end else begin
        install_done = 1'b1;
        wcb_release  = (entry_kind == MISS_FLUSH_O) || (entry_kind == MISS_FLUSH_WT);
        if (!hit && !allocate) begin
          install_own   = {`BBL_MASK_W{1'b0}};
          install_valid = {`BBL_MASK_W{1'b0}};
        end
        target_way  = allocate ? victim_way : hit_way;
        new_state   = allocate ? {STATE_W{1'b0}} : hit_state;
        write_words = install_own | install_valid;
        for (word = 0; word < `BBL_WORDS; word = word + 1) begin
          if (install_own[word]) begin
            new_state[word*4+:4] = WORD_OWNED;
          end else if (install_valid[word]) begin
            new_state[word*4+:4] = valid_code;
          end
        end
        if (write_words != {`BBL_MASK_W{1'b0}}) begin
          tag_wr_en = 1'b1;
          way_write = 1'b1;
          write_way = target_way;
          touch_en = 1'b1;
          touch_way = target_way;
          write_next = 1'b1;
          write_addr_next = {set, target_way};
          write_mask_next = write_words;
          write_from_wcb_next = (entry_kind == MISS_FLUSH_O) || (entry_kind == MISS_FLUSH_WT);
        end

        // Write the evicted owner's words back
        if (evict_owned) begin
          data_rd_en    = 1'b1;
          data_rd_addr  = {set, victim_way};
          req_next      = 1'b1;
          req_type_next = `BBL_REQ_WB;
          req_line_next = {victim_tag, set};
          req_mask_next = victim_owned;
          req_txn_next  = WB_TXN_BASE + {{(`BBL_TXN_W - WB_W) {1'b0}}, wb_free_idx};
          req_src_next  = REQ_FROM_VICTIM;
          wb_next       = 1'b1;
        end

        // Run the atomic on the arrived word
        if (entry_kind == MISS_AMO) begin
          complete_next        = 1'b1;
          complete_idx_next    = entry_dp_idx;
          complete_src_next    = FROM_AMO;
          complete_error_next  = (install_own == {`BBL_MASK_W{1'b0}});
          amo_next             = (install_own != {`BBL_MASK_W{1'b0}});
          amo_from_buffer_next = 1'b1;
          amo_code_next        = entry_amo;
          operand_next         = entry_operand;
          word_next            = entry_word;
        end
      end
    end

    // Buffer flushes: words already owned are written in place in P2, and only
    // the others are requested, so no forward ever waits on a word it owns
    if (is_flush) begin
      flush_done      = 1'b1;
      miss_mask       = wcb_mask & ~owned;
      wcb_read_idx    = p1_idx;
      wcb_release_idx = p1_idx;
      predict         = write_predict;
      if (!mshr_hit && (miss_mask == {`BBL_MASK_W{1'b0}} ||
                        (mshr_free_any && (predict ? fwd_space : req_space) &&
                         (write_through || wb_spare)))) begin
        flush_accept        = 1'b1;
        wcb_read_en         = 1'b1;
        write_next          = ((wcb_mask & owned) != {`BBL_MASK_W{1'b0}});
        write_mask_next     = wcb_mask & owned;
        write_from_wcb_next = 1'b1;
        if (miss_mask == {`BBL_MASK_W{1'b0}}) begin
          wcb_release = 1'b1;
        end else begin
          alloc_en = 1'b1;
          alloc_kind = write_through ? MISS_FLUSH_WT : MISS_FLUSH_O;
          alloc_req_mask = miss_mask;
          alloc_own_mask = write_through ? {`BBL_MASK_W{1'b0}} : miss_mask;
          alloc_reserve = !write_through;
          req_next = 1'b1;
          req_type_next  = !write_through ? `BBL_REQ_O : predict ? `BBL_FWD_WTFWD :
                           write_forward ? `BBL_REQ_WTFWD : `BBL_REQ_WT;
          req_mask_next = miss_mask;
          req_src_next = write_through ? REQ_FROM_WCB : FROM_NONE;
          req_fwd_next = predict;
          req_target_next = write_target;
        end
      end
    end

    // Refused write-through words go to the home again with the buffer data
    if (is_resend) begin
      resend_result = 1'b1;
      wcb_read_idx  = entry_wcb;
      if (req_space) begin
        resend_accept = 1'b1;
        wcb_read_en   = 1'b1;
        req_next      = 1'b1;
        req_type_next = entry_send_type;
        req_mask_next = entry_refused_mask;
        req_txn_next  = {{(`BBL_TXN_W - IDX_W) {1'b0}}, p1_idx};
        req_src_next  = REQ_FROM_WCB;
      end
    end

    // Flush walk: write back the owned words of one way and keep them valid
    if (is_clean) begin
      clean_result = 1'b1;
      if (!clean_any) begin
        clean_done = 1'b1;
      end else if (wb_spare && req_space) begin
        data_rd_en    = 1'b1;
        data_rd_addr  = {set, clean_way};
        req_next      = 1'b1;
        req_type_next = `BBL_REQ_WB;
        req_line_next = {clean_tag, set};
        req_mask_next = clean_owned;
        req_txn_next  = WB_TXN_BASE + {{(`BBL_TXN_W - WB_W) {1'b0}}, wb_free_idx};
        req_src_next  = REQ_FROM_VICTIM;
        wb_next       = 1'b1;
        new_state     = clean_state;
        for (word = 0; word < `BBL_WORDS; word = word + 1) begin
          if (clean_owned[word]) begin
            new_state[word*4+:4] = valid_code;
          end
        end
        tag_wr_en = 1'b1;
        way_write = 1'b1;
        write_way = clean_way;
      end
    end

    // Forwards
    if (is_forward) begin
      fwd_result_valid = 1'b1;
      fwd_accept       = answer_accept;
      fwd_defer        = answer_defer;
      data_rd_en       = answer_read;
      data_wr_en       = answer_write;
      data_wr_mask     = answer_write_mask;
      wb_clear_en      = answer_clear;
      wb_clear_mask    = answer_clear_mask;
      wb_ack_en        = answer_ack;
      wb_ack_idx       = answer_ack_idx;
      new_state        = answer_state;
      if (answer_state_write) begin
        tag_wr_en = 1'b1;
        way_write = 1'b1;
      end
    end

    // Set walk: clear the stale half, or everything after reset
    if (is_walk) begin
      tag_wr_en      = 1'b1;
      tag_wr_states  = p1_init ? {WAYS * STATE_W{1'b0}} : swept;
      walk_last_done = (set == LAST_SET);
    end

    // Write the new state of one way, and its tag unless the flush walk,
    // whose line holds only the set, is writing
    for (way = 0; way < WAYS; way = way + 1) begin
      if (way_write && write_way == way[WAY_W-1:0]) begin
        if (!is_clean) begin
          tag_wr_tags[way*TAG_W+:TAG_W] = tag;
        end
        tag_wr_states[way*STATE_W+:STATE_W] = new_state;
      end
    end

  end

  // Register P2
  always @(posedge clk) begin
    if (rst) begin
      p2_valid    <= 1'b0;
      p2_complete <= 1'b0;
      p2_amo      <= 1'b0;
      p2_write    <= 1'b0;
      p2_req      <= 1'b0;
      p2_wb       <= 1'b0;
      p2_job      <= 1'b0;
    end else begin
      p2_valid    <= p1_valid;
      p2_complete <= complete_next && !dp_reject && !dp_wait;
      p2_amo      <= amo_next;
      p2_write    <= write_next;
      p2_req      <= req_next;
      p2_wb       <= wb_next;
      p2_job      <= job_next;
    end
    p2_complete_idx    <= complete_idx_next;
    p2_complete_src    <= complete_src_next;
    p2_complete_error  <= complete_error_next;
    p2_word            <= word_next;
    p2_amo_from_buffer <= amo_from_buffer_next;
    p2_amo_code        <= amo_code_next;
    p2_operand         <= operand_next;
    p2_write_addr      <= write_addr_next;
    p2_write_mask      <= write_mask_next;
    p2_write_from_wcb  <= write_from_wcb_next;
    p2_req_type        <= req_type_next;
    p2_req_line        <= req_line_next;
    p2_req_mask        <= req_mask_next;
    p2_req_txn         <= req_txn_next;
    p2_req_src         <= req_src_next;
    p2_req_buffer      <= (req_src_next == REQ_FROM_VICTIM) ? {{(IDX_W - WB_W) {1'b0}}, wb_free_idx} :
                          wcb_read_idx;
    p2_wb_idx          <= wb_free_idx;
    p2_job_a_valid     <= job_a_valid_next;
    p2_job_a_type      <= job_a_type_next;
    p2_job_a_dst       <= job_a_dst_next;
    p2_job_a_mask      <= job_a_mask_next;
    p2_job_a_data      <= job_a_data_next;
    p2_job_b_valid     <= job_b_valid_next;
    p2_job_b_type      <= job_b_type_next;
    p2_job_b_dst       <= job_b_dst_next;
    p2_job_b_mask      <= job_b_mask_next;
    p2_job_b_data      <= job_b_data_next;
    p2_job_line        <= p1_line;
    p2_job_req         <= fwd_req;
    p2_job_txn         <= fwd_txn;
    p2_job_htxn        <= fwd_htxn;
    p2_job_cache       <= job_cache_next;
    p2_job_copy        <= job_copy_next;
  end

endmodule
