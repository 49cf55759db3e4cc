// Directory pipeline S0 to S4

`include "bbl_defs.vh"

module bbl_dir_pipe #(
    parameter SETS       = 512,
    parameter WAYS       = 16,
    parameter SET_W      = $clog2(SETS),
    parameter WAY_W      = $clog2(WAYS),
    parameter SLOT_W     = $clog2(`BBL_REQ_POOL_CREDITS),
    parameter WB_SLOT_W  = 3,
    parameter KIND_W     = 3,
    parameter COUNT_W    = 5,
    parameter CANDIDATES = 5,
    parameter FWD_KIND_W = 2,
    parameter AMO_EN     = 1,
    parameter ACC_EN     = 1,
    parameter PRED_EN    = 1
) (
    input wire clk,
    input wire rst,

    // Error injection, error location and counter events
    input  wire                        inject_tag,
    input  wire                        inject_dir,
    input  wire                        inject_double,
    input  wire [  `BBL_INJ_BIT_W-1:0] inject_bit,
    input  wire [           WAY_W-1:0] inject_way,
    output wire                        inject_applied,
    output wire [           SET_W-1:0] tag_err_set,
    output wire [           WAY_W-1:0] tag_err_way,
    output wire [           SET_W-1:0] dir_err_set,
    output wire [           WAY_W-1:0] dir_err_way,
    output wire [`BBL_LINE_ADDR_W-1:0] dir_err_addr,
    output wire [ `BBL_SYNDROME_W-1:0] tag_err_syndrome,
    output wire [ `BBL_SYNDROME_W-1:0] dir_err_syndrome,
    output wire                        count_lookup,
    output wire                        count_retry,
    output wire [    `BBL_AGENT_W-1:0] count_src,
    output wire                        count_hit,

    // Configuration
    input  wire [ `BBL_SLICE_W-1:0] slice_id,
    input  wire [2*`BBL_AGENTS-1:0] class_map,
    input  wire [         WAYS-1:0] ways_cpu,
    input  wire [         WAYS-1:0] ways_cu,
    input  wire [         WAYS-1:0] ways_acc,
    output wire                     init_busy,

    // Operation in S0
    input wire                        s0_valid,
    input wire [          KIND_W-1:0] s0_op_kind,
    input wire [      `BBL_MSG_W-1:0] s0_op_type,
    input wire [    `BBL_AGENT_W-1:0] s0_op_src,
    input wire [    `BBL_CLASS_W-1:0] s0_op_class,
    input wire [      `BBL_TXN_W-1:0] s0_op_txn,
    input wire [`BBL_LINE_ADDR_W-1:0] s0_op_addr,
    input wire [     `BBL_MASK_W-1:0] s0_op_mask,
    input wire [      `BBL_AMO_W-1:0] s0_op_amo,
    input wire [  `BBL_TSB_IDX_W-1:0] s0_op_tsb,
    input wire [          SLOT_W-1:0] s0_op_slot,
    input wire                        s0_op_has_slot,
    input wire [      `BBL_AMO_W-1:0] s0_op_illegal,
    input wire [           WAY_W-1:0] s0_op_way,
    input wire [           SET_W-1:0] s0_set,

    // Set hazard of the S0 candidates
    input  wire [CANDIDATES*SET_W-1:0] cand_set,
    output reg  [      CANDIDATES-1:0] pipe_set_busy_mask,

    // S0 slot for the write pass of an atomic now in S3
    output wire                        amo_slot_valid,
    output wire [`BBL_LINE_ADDR_W-1:0] amo_slot_addr,
    output wire [     `BBL_MASK_W-1:0] amo_slot_mask,

    // Scrub passes in S4, and the end of a scrub
    output wire s4_scrub_read,
    output wire s4_scrub_write,
    output wire scrub_end,

    // TSB lookup in S1, with its match in S2
    output wire [`BBL_LINE_ADDR_W-1:0] s1_lookup_addr,
    output wire [           SET_W-1:0] s1_lookup_set,
    input  wire [            WAYS-1:0] tsb_held_ways,
    input  wire                        tsb_match,
    input  wire                        tsb_match_owner,
    input  wire [  `BBL_TSB_IDX_W-1:0] tsb_match_idx,
    input  wire [  `BBL_TSB_IDX_W-1:0] tsb_free_idx,
    input  wire [`BBL_TSB_ENTRIES-1:0] tsb_done_rsp,

    // TSB update in S4
    output wire                        s4_tsb_alloc,
    output wire [  `BBL_TSB_IDX_W-1:0] s4_tsb_idx,
    output wire                        s4_tsb_waiter,
    output wire                        s4_tsb_set_waiter,
    output wire [          KIND_W-1:0] s4_tsb_kind,
    output wire [           SET_W-1:0] s4_tsb_set,
    output wire [      `BBL_MSG_W-1:0] s4_tsb_type,
    output wire [    `BBL_AGENT_W-1:0] s4_tsb_src,
    output wire [    `BBL_CLASS_W-1:0] s4_tsb_class,
    output wire [      `BBL_TXN_W-1:0] s4_tsb_txn,
    output wire [`BBL_LINE_ADDR_W-1:0] s4_tsb_addr,
    output wire [     `BBL_MASK_W-1:0] s4_tsb_mask,
    output wire [      `BBL_AMO_W-1:0] s4_tsb_amo,
    output wire [          SLOT_W-1:0] s4_tsb_slot,
    output wire                        s4_tsb_has_slot,
    output wire [         COUNT_W-1:0] s4_tsb_count,
    output wire                        s4_tsb_wait_mem,
    output wire                        s4_tsb_has_victim,
    output wire [`BBL_LINE_ADDR_W-1:0] s4_tsb_victim_addr,
    output wire [           WAY_W-1:0] s4_tsb_victim_way,
    output wire [           WAY_W-1:0] s4_tsb_way,
    output wire [       WB_SLOT_W-1:0] s4_tsb_wb_slot,
    output wire [     `BBL_MASK_W-1:0] s4_tsb_write_mask,
    output wire                        s4_tsb_rvk_class_cpu,
    output wire                        s4_tsb_done_rsp,
    output wire                        s4_tsb_taken,
    output wire                        s4_tsb_operand_valid,
    output wire [   2*`BBL_WORD_W-1:0] s4_tsb_operand,
    output wire [                 1:0] s4_tsb_operand_poison,
    output wire                        s4_tsb_retire,
    output wire [  `BBL_TSB_IDX_W-1:0] s4_tsb_retire_idx,
    output wire                        s4_tsb_way_free,
    output wire                        tsb_pay_rd_en,
    output wire [  `BBL_TSB_IDX_W-1:0] tsb_pay_rd_idx,
    input  wire [     `BBL_LINE_W-1:0] tsb_pay_rd_data,
    input  wire [      `BBL_WORDS-1:0] tsb_pay_rd_poison,
    output wire                        tsb_operand_rd_en,
    output wire [  `BBL_TSB_IDX_W-1:0] tsb_operand_rd_idx,
    input  wire [   2*`BBL_WORD_W-1:0] tsb_operand_rd_data,
    input  wire [                 1:0] tsb_operand_rd_poison,

    // Ingress payload, slots and reservations
    output wire                    pay_rd_en,
    output wire [`BBL_CLASS_W-1:0] pay_rd_class,
    output wire [      SLOT_W-1:0] pay_rd_slot,
    input  wire [ `BBL_LINE_W-1:0] pay_rd_data,
    input  wire [  `BBL_WORDS-1:0] pay_rd_poison,
    output wire                    rel_tsb_valid,
    output wire [`BBL_CLASS_W-1:0] rel_tsb_class,
    output wire                    rel_fwd,
    output wire                    rel_rsp_valid,
    output wire                    rel_rsp_link,
    output wire [             1:0] rel_rsp_count,
    output wire                    rel_wb,
    output wire                    slot_free_valid,
    output wire [`BBL_CLASS_W-1:0] slot_free_class,
    output wire [      SLOT_W-1:0] slot_free_index,

    // Replay after a tag correction
    output wire                        replay_valid,
    output wire [          KIND_W-1:0] replay_kind,
    output wire [      `BBL_MSG_W-1:0] replay_type,
    output wire [    `BBL_AGENT_W-1:0] replay_src,
    output wire [    `BBL_CLASS_W-1:0] replay_class,
    output wire [      `BBL_TXN_W-1:0] replay_txn,
    output wire [`BBL_LINE_ADDR_W-1:0] replay_addr,
    output wire [     `BBL_MASK_W-1:0] replay_mask,
    output wire [      `BBL_AMO_W-1:0] replay_amo,
    output wire [  `BBL_TSB_IDX_W-1:0] replay_tsb,
    output wire [          SLOT_W-1:0] replay_slot,
    output wire                        replay_has_slot,
    output wire [      `BBL_AMO_W-1:0] replay_illegal,
    output wire [           WAY_W-1:0] replay_way,

    // Forward job
    output wire                               fwd_job_valid,
    output wire [             FWD_KIND_W-1:0] fwd_job_kind,
    output wire [             `BBL_MSG_W-1:0] fwd_job_type,
    output wire [       `BBL_LINE_ADDR_W-1:0] fwd_job_addr,
    output wire [            `BBL_MASK_W-1:0] fwd_job_mask,
    output wire [            `BBL_AGENTS-1:0] fwd_job_sharers,
    output wire [`BBL_WORDS*`BBL_AGENT_W-1:0] fwd_job_owners,
    output wire [           `BBL_AGENT_W-1:0] fwd_job_dst,
    output wire [           `BBL_AGENT_W-1:0] fwd_job_req,
    output wire [             `BBL_TXN_W-1:0] fwd_job_txn,
    output wire [         `BBL_TSB_IDX_W-1:0] fwd_job_htxn,
    output wire [            `BBL_LINE_W-1:0] fwd_job_data,
    output wire [             `BBL_WORDS-1:0] fwd_job_poison,

    // Response and data array
    output wire                        s4_rsp_valid,
    output wire [      `BBL_MSG_W-1:0] s4_rsp_type,
    output wire [    `BBL_AGENT_W-1:0] s4_rsp_dst,
    output wire [      `BBL_TXN_W-1:0] s4_rsp_txn,
    output wire [`BBL_LINE_ADDR_W-1:0] s4_rsp_addr,
    output wire [     `BBL_MASK_W-1:0] s4_rsp_mask,
    output wire [      `BBL_AMO_W-1:0] s4_rsp_code,
    output wire                        s4_rsp_src_array,
    output wire [     `BBL_MASK_W-1:0] s4_rsp_line_words,
    output wire                        s4_amo_read,
    output wire [      `BBL_AMO_W-1:0] s4_amo_code,
    output wire                        s4_amo_wide,
    output wire                        s4_amo_odd,
    output wire [                 2:0] s4_amo_pair,
    output wire [   2*`BBL_WORD_W-1:0] s4_amo_operand,
    output wire [                 1:0] s4_amo_operand_poison,
    output wire                        s4_amo_write,
    output reg  [     `BBL_LINE_W-1:0] s4_line_data,
    output reg  [      `BBL_WORDS-1:0] s4_line_poison,
    output wire                        s4_data_en,
    output wire                        s4_data_we,
    output wire [     SET_W+WAY_W-1:0] s4_data_addr,
    output wire [     `BBL_MASK_W-1:0] s4_data_wmask,
    output wire [`BBL_LINE_ADDR_W-1:0] s4_data_line_addr,
    output wire                        s4_victim_valid,
    output wire [     `BBL_MASK_W-1:0] s4_victim_mask,
    output wire [       WB_SLOT_W-1:0] s4_victim_wb_slot,

    // Memory unit
    output wire                        mem_rd_valid,
    output wire [`BBL_LINE_ADDR_W-1:0] mem_rd_addr,
    output wire [  `BBL_TSB_IDX_W-1:0] mem_rd_tsb,
    input  wire [       WB_SLOT_W-1:0] wb_alloc_idx,
    output wire                        s4_wb_alloc,
    output wire [`BBL_LINE_ADDR_W-1:0] s4_wb_addr,
    output wire                        s4_wb_dirty,

    // Error events
    output wire tag_ce_pulse,
    output wire tag_ue_pulse,
    output wire dir_ce_pulse,
    output wire dir_ue_pulse,

    // Maintenance walk
    input  wire [`BBL_LINE_ADDR_W-`BBL_SLICE_W-SET_W-1:0] maint_tag_first,
    input  wire [`BBL_LINE_ADDR_W-`BBL_SLICE_W-SET_W-1:0] maint_tag_last,
    output wire                                           maint_report_valid,
    output wire                                           maint_report_sleep,
    output wire                                           maint_entry_alloc,
    output wire                                           maint_entry_retire,
    output wire                                           maint_wb_alloc,
    output wire                                           s4_tsb_copy_victim
);

  localparam TAG_W = `BBL_LINE_ADDR_W - `BBL_SLICE_W - SET_W;
  localparam TAG_LSB = `BBL_SLICE_W + SET_W;
  localparam OWNERS_W = `BBL_WORDS * `BBL_AGENT_W;
  localparam DIR_STORE_W = (ACC_EN != 0) ? `BBL_DIR_W : `BBL_DIRC_W;
  localparam [KIND_W-1:0] OP_REQ = `BBL_OP_REQ;
  localparam [KIND_W-1:0] OP_WAKE = `BBL_OP_WAKE;
  localparam [KIND_W-1:0] OP_DONE = `BBL_OP_DONE;
  localparam [KIND_W-1:0] OP_AMO = `BBL_OP_AMO;
  localparam [KIND_W-1:0] OP_SCRUB = `BBL_OP_SCRUB;
  localparam [KIND_W-1:0] OP_MAINT = `BBL_OP_MAINT;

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

  integer            index;

  // Operation fields per stage
  reg     [OP_W-1:0] s1_op_reg;
  reg     [OP_W-1:0] s2_op_reg;
  reg     [OP_W-1:0] s3_op_reg;
  reg     [OP_W-1:0] s4_op_reg;
  reg                s1_valid_reg;
  reg                s2_valid_reg;
  reg                s3_valid_reg;
  reg                s4_valid_reg;
  wire    [OP_W-1:0] s0_op;
  wire    [OP_W-1:0] s1_op_in;

  assign s0_op = {
    s0_op_way,
    s0_op_illegal,
    s0_op_has_slot,
    s0_op_slot,
    s0_op_tsb,
    s0_op_amo,
    s0_op_mask,
    s0_op_addr,
    s0_op_txn,
    s0_op_class,
    s0_op_src,
    s0_op_type,
    s0_op_kind
  };

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s0_valid;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    s1_op_reg <= s1_op_in;
    s2_op_reg <= s1_op_reg;
    s3_op_reg <= s2_op_reg;
    s4_op_reg <= s3_op_reg;
  end

  // Fatal directory lines and maintenance walk. A walk pass is told apart from
  // an illegal request of the same type by its internal class.
  localparam [DIR_STORE_W-1:0] FATAL_ENTRY = {1'b1, {(DIR_STORE_W - 1) {1'b0}}};
  localparam [`BBL_CLASS_W-1:0] INTERNAL_CLASS = 2'd3;

  wire s1_maint;
  wire s1_walk;
  wire s2_pick_live;
  wire s3_pick_found;
  wire s3_pick_held;
  wire s3_pick_retired;
  reg  s3_dir_fatal_reg;
  reg  s4_dir_fatal_reg;
  reg  s4_tag_drop_reg;
  reg  s4_copy_victim_reg;
  reg  s4_poison_all_reg;
  reg  s4_sleep_reg;
  wire s4_redo;
  wire s4_maint;
  wire s4_walk;
  wire mark_wr_en;

  // Hold candidates whose set is in flight
  bbl_dir_set_hazard #(
      .SETS      (SETS),
      .CANDIDATES(CANDIDATES)
  ) set_hazard (
      .busy_valid({s3_valid_reg, s2_valid_reg, s1_valid_reg, s0_valid}),
      .busy_set({
        s3_op_reg[O_ADDR+`BBL_SLICE_W+:SET_W],
        s2_op_reg[O_ADDR+`BBL_SLICE_W+:SET_W],
        s1_op_reg[O_ADDR+`BBL_SLICE_W+:SET_W],
        s0_set
      }),
      .cand_set(cand_set),
      .busy_mask(pipe_set_busy_mask)
  );

  // S1: tag compare, victim choice, directory read
  wire [`BBL_LINE_ADDR_W-1:0] s1_addr;
  wire [           SET_W-1:0] s1_set;
  wire [           TAG_W-1:0] s1_tag;
  wire [          KIND_W-1:0] s1_kind;
  wire [            WAYS-1:0] way_valid;
  wire [            WAYS-1:0] way_hit;
  wire [      WAYS*TAG_W-1:0] way_tag;
  wire [            WAYS-1:0] way_double;
  wire [            WAYS-1:0] way_used;
  wire [            WAYS-1:0] way_retired;
  wire [            WAYS-1:0] way_fatal;
  wire                        fix_valid;
  wire                        fix_entry_valid;
  wire [           TAG_W-1:0] fix_entry_tag;
  wire                        tag_wr_en;
  wire                        tag_wr_entry_valid;
  wire [           TAG_W-1:0] tag_wr_entry_tag;
  wire                        used_wr_en;
  reg  [            WAYS-1:0] s4_way_bit_reg;
  reg  [            WAYS-1:0] s4_tag_way_bit_reg;
  reg  [            WAYS-1:0] s4_used_wr_data_reg;
  wire                        tag_inject_applied;
  wire                        dir_inject_applied;
  wire [           WAY_W-1:0] tag_log_way;
  wire [ `BBL_SYNDROME_W-1:0] tag_log_syndrome;

  assign s1_addr = s1_op_reg[O_ADDR+:`BBL_LINE_ADDR_W];
  assign s1_set = s1_addr[`BBL_SLICE_W+:SET_W];
  assign s1_tag = s1_addr[TAG_LSB+:TAG_W];
  assign s1_kind = s1_op_reg[O_KIND+:KIND_W];
  assign s1_lookup_addr = s1_addr;
  assign s1_lookup_set = s1_set;

  bbl_tag_array #(
      .SETS (SETS),
      .WAYS (WAYS),
      .TAG_W(TAG_W)
  ) tag_array (
      .clk            (clk),
      .rst            (rst),
      .inject_armed   (inject_tag),
      .inject_double  (inject_double),
      .inject_bit     (inject_bit),
      .inject_way     (inject_way),
      .inject_applied (tag_inject_applied),
      .err_way        (tag_log_way),
      .err_syndrome   (tag_log_syndrome),
      .init_busy      (init_busy),
      .rd_en          (s0_valid),
      .rd_set         (s0_set),
      .cmp_tag        (s1_tag),
      .way_valid      (way_valid),
      .way_hit        (way_hit),
      .way_tag        (way_tag),
      .way_double     (way_double),
      .way_used       (way_used),
      .way_retired    (way_retired),
      .way_fatal      (way_fatal),
      .fix_valid      (fix_valid),
      .fix_entry_valid(fix_entry_valid),
      .fix_entry_tag  (fix_entry_tag),
      .wr_en          (tag_wr_en),
      .wr_set         (s4_op_reg[O_ADDR+`BBL_SLICE_W+:SET_W]),
      .wr_way_bit     (s4_tag_way_bit_reg),
      .wr_entry_valid (tag_wr_entry_valid),
      .wr_entry_tag   (tag_wr_entry_tag),
      .used_wr_en     (used_wr_en),
      .used_wr_data   (s4_used_wr_data_reg),
      .mark_wr_en     (mark_wr_en),
      .mark_wr_way_bit(s4_way_bit_reg),
      .mark_wr_fatal  (s4_dir_fatal_reg)
  );

  // Choose the hit way, the victim or the walked way
  assign s1_maint = (s1_op_reg[O_TYPE+:`BBL_MSG_W] == `BBL_MSG_MAINT) &&
      (s1_op_reg[O_CLASS+:`BBL_CLASS_W] == INTERNAL_CLASS);
  assign s1_walk = s1_maint && (s1_kind != OP_DONE);

  wire             s1_hit;
  wire [WAY_W-1:0] s1_way;
  wire             victim_found;
  wire             victim_valid;
  wire [TAG_W-1:0] victim_tag;

  bbl_dir_way_choice #(
      .WAYS  (WAYS),
      .TAG_W (TAG_W),
      .KIND_W(KIND_W)
  ) way_choice (
      .clk            (clk),
      .op_kind        (s1_kind),
      .op_class       (s1_op_reg[O_CLASS+:`BBL_CLASS_W]),
      .op_way         (s1_op_reg[O_WAY+:WAY_W]),
      .walk           (s1_walk),
      .walk_invalidate(s1_op_reg[O_AMO+:`BBL_MAINT_OP_W] == `BBL_MAINT_INVALIDATE),
      .walk_tag_first (maint_tag_first),
      .walk_tag_last  (maint_tag_last),
      .ways_cpu       (ways_cpu),
      .ways_cu        (ways_cu),
      .ways_acc       (ways_acc),
      .way_held       (tsb_held_ways),
      .way_valid      (way_valid),
      .way_hit        (way_hit),
      .way_tag        (way_tag),
      .way_double     (way_double),
      .way_used       (way_used),
      .way_retired    (way_retired),
      .way_fatal      (way_fatal),
      .hit            (s1_hit),
      .way            (s1_way),
      .victim_found   (victim_found),
      .victim_valid   (victim_valid),
      .victim_tag     (victim_tag),
      .s2_pick_live   (s2_pick_live),
      .s3_pick_found  (s3_pick_found),
      .s3_pick_held   (s3_pick_held),
      .s3_pick_retired(s3_pick_retired)
  );

  // Read the directory set, and in S2 the way that the operation works on
  wire [     `BBL_DIR_W-1:0] dir_rd_entry;
  wire [    DIR_STORE_W-1:0] dir_rd_word;
  wire [`BBL_SYNDROME_W-1:0] dir_log_syndrome;
  wire                       dir_rd_single;
  wire                       dir_rd_double;
  wire                       dir_wr_en;
  wire [    DIR_STORE_W-1:0] dir_wr_entry;
  reg  [          WAY_W-1:0] s2_way_reg;

  bbl_dir_array #(
      .SETS  (SETS),
      .WAYS  (WAYS),
      .DATA_W(DIR_STORE_W)
  ) dir_array (
      .clk           (clk),
      .inject_armed  (inject_dir),
      .inject_double (inject_double),
      .inject_bit    (inject_bit),
      .inject_applied(dir_inject_applied),
      .rd_syndrome   (dir_log_syndrome),

      .rd_en     (s1_valid_reg),
      .rd_set    (s1_set),
      .rd_way    (s2_way_reg),
      .rd_entry  (dir_rd_word),
      .rd_single (dir_rd_single),
      .rd_double (dir_rd_double),
      .wr_en     (dir_wr_en),
      .wr_set    (s4_data_addr[WAY_W+:SET_W]),
      .wr_way_bit(s4_way_bit_reg),
      .wr_entry  (dir_wr_entry)
  );

  // Retire a way whose tag is uncorrectable by writing the reserved entry
  // over it, then replay the operation as after a correction. When the set
  // also holds a single-bit error, the retirement goes first and the other
  // error is corrected and counted on the replay, so each is counted once.
  wire tag_retire;

  assign tag_retire = (way_double != {WAYS{1'b0}});
  assign inject_applied = tag_inject_applied || dir_inject_applied;

  // Log tag errors one stage late from flops, so that no error port leaves
  // through the tag decoders. The S2 way to fix is the logged way.
  reg                       tag_ce_reg;
  reg                       tag_ue_reg;
  reg [`BBL_SYNDROME_W-1:0] tag_syndrome_reg;

  always @(posedge clk) begin
    if (rst) begin
      tag_ce_reg <= 1'b0;
      tag_ue_reg <= 1'b0;
    end else begin
      tag_ce_reg <= s1_valid_reg && fix_valid && !tag_retire;
      tag_ue_reg <= s1_valid_reg && tag_retire;
    end
  end

  always @(posedge clk) begin
    tag_syndrome_reg <= tag_log_syndrome;
  end

  assign tag_ce_pulse = tag_ce_reg;
  assign tag_ue_pulse = tag_ue_reg;
  assign tag_err_set = s2_op_reg[O_ADDR+`BBL_SLICE_W+:SET_W];
  assign tag_err_syndrome = tag_syndrome_reg;

  // S1 to S2
  reg             s2_hit_reg;
  reg             s2_victim_found_reg;
  reg             s2_victim_valid_reg;
  reg [TAG_W-1:0] s2_victim_tag_reg;
  reg             s2_fix_reg;
  reg [WAY_W-1:0] s2_fix_way_reg;
  reg             s2_fix_valid_reg;
  reg [TAG_W-1:0] s2_fix_tag_reg;
  reg [ WAYS-1:0] s2_used_reg;

  always @(posedge clk) begin
    s2_hit_reg          <= s1_hit;
    s2_way_reg          <= s1_way;
    s2_victim_found_reg <= victim_found;
    s2_victim_valid_reg <= victim_valid;
    s2_victim_tag_reg   <= victim_tag;
    s2_fix_reg          <= fix_valid || tag_retire;
    s2_fix_way_reg      <= tag_log_way;
    s2_fix_valid_reg    <= !tag_retire && fix_entry_valid;
    s2_fix_tag_reg      <= tag_retire ? {TAG_W{1'b1}} : fix_entry_tag;
    s2_used_reg         <= way_used;
  end

  assign tag_err_way = s2_fix_way_reg;

  // S2: directory check, counted only for a way that holds the line or victim
  wire s2_dir_live;
  wire s2_walk;

  assign s2_walk = (s2_op_reg[O_TYPE+:`BBL_MSG_W] == `BBL_MSG_MAINT) &&
      (s2_op_reg[O_CLASS+:`BBL_CLASS_W] == INTERNAL_CLASS) &&
      (s2_op_reg[O_KIND+:KIND_W] != OP_DONE);

  assign s2_dir_live = s2_valid_reg && !s2_fix_reg &&
      (s2_op_reg[O_KIND+:KIND_W] != OP_AMO) &&
      (s2_hit_reg || s2_pick_live ||
       (s2_victim_found_reg && s2_victim_valid_reg && !s2_walk &&
        (s2_op_reg[O_KIND+:KIND_W] != OP_DONE)));

  // Log directory errors one stage late from flops, as for tags
  reg                        dir_ce_reg;
  reg                        dir_ue_reg;
  reg [ `BBL_SYNDROME_W-1:0] dir_syndrome_reg;
  reg [`BBL_LINE_ADDR_W-1:0] dir_addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      dir_ce_reg <= 1'b0;
      dir_ue_reg <= 1'b0;
    end else begin
      dir_ce_reg <= s2_dir_live && dir_rd_single;
      dir_ue_reg <= s2_dir_live && dir_rd_double;
    end
  end

  always @(posedge clk) begin
    dir_syndrome_reg <= dir_log_syndrome;
    dir_addr_reg <= s2_hit_reg ? s2_op_reg[O_ADDR+:`BBL_LINE_ADDR_W] :
        {s2_victim_tag_reg, s2_op_reg[O_ADDR+`BBL_SLICE_W+:SET_W], slice_id};
  end

  assign dir_ce_pulse = dir_ce_reg;
  assign dir_ue_pulse = dir_ue_reg;
  assign dir_err_set = s3_op_reg[O_ADDR+`BBL_SLICE_W+:SET_W];
  assign dir_err_addr = dir_addr_reg;
  assign dir_err_syndrome = dir_syndrome_reg;

  // Decide in S2 whether the pass will read for a write pass, so that the
  // write pass's S0 slot is asked for in S3 only when it will be used. This
  // must agree with the protocol decision in S3.
  wire [     KIND_W-1:0] s2_kind;
  wire [`BBL_MASK_W-1:0] s2_mask;
  wire [`BBL_MASK_W-1:0] s2_owned;
  wire                   s4_atomic;
  wire                   s2_amo_reads;
  wire                   s2_scrub_reads;
  reg                    s3_writes_later_reg;

  assign s2_kind = s2_op_reg[O_KIND+:KIND_W];
  assign s2_mask = s2_op_reg[O_MASK+:`BBL_MASK_W];
  assign s2_owned = dir_rd_entry[`BBL_DIR_OWNED_MSB:`BBL_DIR_OWNED_LSB];
  assign s2_scrub_reads = (s2_kind == OP_SCRUB) && s2_hit_reg && !tsb_match &&
      ((s2_mask & ~s2_owned) != {`BBL_MASK_W{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      s3_writes_later_reg <= 1'b0;
    end else begin
      s3_writes_later_reg <= s2_valid_reg && !s2_fix_reg && !(s2_dir_live && dir_rd_double) &&
          (s2_amo_reads || s2_scrub_reads);
    end
  end

  reg                       s3_hit_reg;
  reg  [         WAY_W-1:0] s3_way_reg;
  reg                       s3_victim_found_reg;
  reg                       s3_victim_valid_reg;
  reg  [         TAG_W-1:0] s3_victim_tag_reg;
  reg                       s3_tsb_match_reg;
  reg                       s3_tsb_match_owner_reg;
  reg  [`BBL_TSB_IDX_W-1:0] s3_tsb_match_idx_reg;
  reg                       s3_fix_reg;
  reg  [         WAY_W-1:0] s3_fix_way_reg;
  reg                       s3_fix_valid_reg;
  reg  [         TAG_W-1:0] s3_fix_tag_reg;
  reg  [          WAYS-1:0] s3_used_reg;
  reg  [   DIR_STORE_W-1:0] s3_dir_reg;
  wire [    `BBL_DIR_W-1:0] s3_dir;

  always @(posedge clk) begin
    s3_hit_reg             <= s2_hit_reg;
    s3_way_reg             <= s2_way_reg;
    s3_victim_found_reg    <= s2_victim_found_reg;
    s3_victim_valid_reg    <= s2_victim_valid_reg;
    s3_victim_tag_reg      <= s2_victim_tag_reg;
    s3_tsb_match_reg       <= tsb_match;
    s3_tsb_match_owner_reg <= tsb_match_owner;
    s3_tsb_match_idx_reg   <= tsb_match_idx;
    s3_fix_reg             <= s2_fix_reg;
    s3_fix_way_reg         <= s2_fix_way_reg;
    s3_fix_valid_reg       <= s2_fix_valid_reg;
    s3_fix_tag_reg         <= s2_fix_tag_reg;
    s3_used_reg            <= s2_used_reg;
    s3_dir_reg             <= dir_rd_word;
  end

  // Read the completion flag of a DONE's entry
  reg s3_done_rsp_reg;

  always @(posedge clk) begin
    s3_done_rsp_reg <= (s2_kind == OP_DONE) && tsb_done_rsp[s2_op_reg[O_TSB+:`BBL_TSB_IDX_W]];
  end

  assign dir_err_way = s3_way_reg;

  // S3: protocol decision and payload reads
  wire                    p_wait_line;
  wire                    p_wait_set;
  wire                    p_alloc_owner;
  wire                    p_fetch;
  wire                    p_evict;
  wire [     COUNT_W-1:0] p_count;
  wire [ `BBL_MASK_W-1:0] p_write_mask;
  wire                    p_rvk_cpu;
  wire                    p_install;
  wire                    p_touch;
  wire                    p_dir_we;
  wire [  `BBL_DIR_W-1:0] p_dir_new;
  wire [ DIR_STORE_W-1:0] p_dir_store;
  wire                    p_data_en;
  wire                    p_data_we;
  wire [ `BBL_MASK_W-1:0] p_data_wmask;
  wire [ `BBL_MASK_W-1:0] p_from_ingress;
  wire                    p_victim_dirty;
  wire [ `BBL_MASK_W-1:0] p_victim_mask;
  wire                    p_rsp_valid;
  wire [  `BBL_MSG_W-1:0] p_rsp_type;
  wire [ `BBL_MASK_W-1:0] p_rsp_mask;
  wire [  `BBL_AMO_W-1:0] p_rsp_code;
  wire                    p_rsp_from_array;
  wire                    p_fwd_valid;
  wire [  FWD_KIND_W-1:0] p_fwd_kind;
  wire [  `BBL_MSG_W-1:0] p_fwd_type;
  wire                    p_fwd_on_victim;
  wire [ `BBL_MASK_W-1:0] p_fwd_mask;
  wire [ `BBL_AGENTS-1:0] p_fwd_sharers;
  wire [`BBL_AGENT_W-1:0] p_fwd_dst;
  wire [ `BBL_MASK_W-1:0] p_rsp_line_words;
  wire                    p_amo_read;
  wire                    p_amo_write;
  wire                    p_scrub_read;
  wire                    p_scrub_write;
  wire                    p_tag_drop;
  wire                    p_copy_victim;
  wire                    p_done_rsp;
  wire                    p_rsp_poison_all;
  wire                    s3_maint;

  assign s3_maint = (s3_op_reg[O_TYPE+:`BBL_MSG_W] == `BBL_MSG_MAINT) &&
      (s3_op_reg[O_CLASS+:`BBL_CLASS_W] == INTERNAL_CLASS);

  bbl_protocol #(
      .KIND_W (KIND_W),
      .COUNT_W(COUNT_W),
      .AMO_EN (AMO_EN),
      .ACC_EN (ACC_EN),
      .PRED_EN(PRED_EN)
  ) protocol (
      .op_kind        (s3_op_reg[O_KIND+:KIND_W]),
      .op_type        (s3_op_reg[O_TYPE+:`BBL_MSG_W]),
      .op_src         (s3_op_reg[O_SRC+:`BBL_AGENT_W]),
      .op_mask        (s3_op_reg[O_MASK+:`BBL_MASK_W]),
      .op_illegal     (s3_op_reg[O_ILLEGAL+:`BBL_AMO_W]),
      .op_tsb         (s3_op_reg[O_TSB+:`BBL_TSB_IDX_W]),
      .hit            (s3_hit_reg),
      .dir            (s3_dir),
      .victim_found   (s3_victim_found_reg),
      .victim_valid   (s3_victim_valid_reg),
      .tsb_match      (s3_tsb_match_reg),
      .tsb_match_owner(s3_tsb_match_owner_reg),
      .tsb_match_idx  (s3_tsb_match_idx_reg),
      .entry_done_rsp (s3_done_rsp_reg),
      .class_map      (class_map),
      .maint          (s3_maint),
      .maint_flush    (s3_op_reg[O_AMO+:`BBL_MAINT_OP_W] == `BBL_MAINT_FLUSH),
      .maint_found    (s3_pick_found),
      .maint_held     (s3_pick_held),
      .maint_retired  (s3_pick_retired),
      .wait_line      (p_wait_line),
      .wait_set       (p_wait_set),
      .alloc_owner    (p_alloc_owner),
      .fetch          (p_fetch),
      .evict          (p_evict),
      .count          (p_count),
      .write_mask     (p_write_mask),
      .rvk_cpu        (p_rvk_cpu),
      .install        (p_install),
      .touch          (p_touch),
      .tag_drop       (p_tag_drop),
      .copy_victim    (p_copy_victim),
      .done_rsp       (p_done_rsp),
      .dir_we         (p_dir_we),
      .dir_new        (p_dir_new),
      .data_en        (p_data_en),
      .data_we        (p_data_we),
      .data_wmask     (p_data_wmask),
      .from_ingress   (p_from_ingress),
      .victim_dirty   (p_victim_dirty),
      .victim_mask    (p_victim_mask),
      .rsp_valid      (p_rsp_valid),
      .rsp_type       (p_rsp_type),
      .rsp_mask       (p_rsp_mask),
      .rsp_code       (p_rsp_code),
      .rsp_from_array (p_rsp_from_array),
      .rsp_line_words (p_rsp_line_words),
      .rsp_poison_all (p_rsp_poison_all),
      .amo_read       (p_amo_read),
      .amo_write      (p_amo_write),
      .scrub_read     (p_scrub_read),
      .scrub_write    (p_scrub_write),
      .fwd_valid      (p_fwd_valid),
      .fwd_kind       (p_fwd_kind),
      .fwd_type       (p_fwd_type),
      .fwd_on_victim  (p_fwd_on_victim),
      .fwd_mask       (p_fwd_mask),
      .fwd_sharers    (p_fwd_sharers),
      .fwd_dst        (p_fwd_dst)
  );

  assign pay_rd_en      = s3_valid_reg && s3_op_reg[O_HAS_SLOT];
  assign pay_rd_class   = s3_op_reg[O_CLASS+:`BBL_CLASS_W];
  assign pay_rd_slot    = s3_op_reg[O_SLOT+:SLOT_W];
  assign tsb_pay_rd_en  = s3_valid_reg && (s3_op_reg[O_KIND+:KIND_W] == OP_DONE);
  assign tsb_pay_rd_idx = s3_op_reg[O_TSB+:`BBL_TSB_IDX_W];

  // Ask ingress for the S0 slot four cycles behind a pass that reads for a
  // write pass, so that an atomic's write meets the ALU result in S4
  assign amo_slot_valid = s3_writes_later_reg;
  assign amo_slot_addr  = s3_op_reg[O_ADDR+:`BBL_LINE_ADDR_W];
  assign amo_slot_mask  = s3_op_reg[O_MASK+:`BBL_MASK_W];

  // Decode the write lanes and the next NRU bits in S3 and register them.
  // Decoded in S4, the way fanned out to every directory lane on its way to
  // the tag register files and left too little of the cycle.
  wire [WAYS-1:0] s3_way_bit;
  wire [WAYS-1:0] s3_tag_way_bit;
  wire [WAYS-1:0] s3_used_set;

  assign s3_way_bit = {{(WAYS - 1) {1'b0}}, 1'b1} << s3_way_reg;
  assign s3_tag_way_bit = s3_fix_reg ? ({{(WAYS - 1) {1'b0}}, 1'b1} << s3_fix_way_reg) : s3_way_bit;
  assign s3_used_set = s3_used_reg | s3_way_bit;

  always @(posedge clk) begin
    s4_way_bit_reg      <= s3_way_bit;
    s4_tag_way_bit_reg  <= s3_tag_way_bit;
    s4_used_wr_data_reg <= (s3_used_set == {WAYS{1'b1}}) ? s3_way_bit : s3_used_set;
  end

  // S3 to S4
  reg  [       WAY_W-1:0] s4_way_reg;
  reg  [       TAG_W-1:0] s4_victim_tag_reg;
  reg                     s4_fix_reg;
  reg                     s4_fix_valid_reg;
  reg  [       TAG_W-1:0] s4_fix_tag_reg;
  wire [    OWNERS_W-1:0] s4_owners;
  reg                     s4_wait_line_reg;
  reg                     s4_wait_set_reg;
  reg                     s4_alloc_owner_reg;
  reg                     s4_fetch_reg;
  reg                     s4_evict_reg;
  reg  [     COUNT_W-1:0] s4_count_reg;
  reg  [ `BBL_MASK_W-1:0] s4_write_mask_reg;
  reg                     s4_rvk_cpu_reg;
  reg                     s4_done_rsp_reg;
  reg                     s4_install_reg;
  reg                     s4_touch_reg;
  reg                     s4_dir_we_reg;
  reg  [ DIR_STORE_W-1:0] s4_dir_new_reg;
  reg                     s4_data_en_reg;
  reg                     s4_data_we_reg;
  reg  [ `BBL_MASK_W-1:0] s4_data_wmask_reg;
  reg  [ `BBL_MASK_W-1:0] s4_from_ingress_reg;
  reg                     s4_victim_dirty_reg;
  reg  [ `BBL_MASK_W-1:0] s4_victim_mask_reg;
  reg                     s4_rsp_valid_reg;
  reg  [  `BBL_MSG_W-1:0] s4_rsp_type_reg;
  reg  [ `BBL_MASK_W-1:0] s4_rsp_mask_reg;
  reg  [  `BBL_AMO_W-1:0] s4_rsp_code_reg;
  reg                     s4_rsp_from_array_reg;
  reg                     s4_fwd_valid_reg;
  reg  [  FWD_KIND_W-1:0] s4_fwd_kind_reg;
  reg  [  `BBL_MSG_W-1:0] s4_fwd_type_reg;
  reg                     s4_fwd_on_victim_reg;
  reg  [ `BBL_MASK_W-1:0] s4_fwd_mask_reg;
  reg  [ `BBL_AGENTS-1:0] s4_fwd_sharers_reg;
  reg  [`BBL_AGENT_W-1:0] s4_fwd_dst_reg;
  reg                     s4_scrub_read_reg;
  reg                     s4_scrub_write_reg;

  always @(posedge clk) begin
    s4_way_reg            <= s3_way_reg;
    s4_victim_tag_reg     <= s3_victim_tag_reg;
    s4_fix_reg            <= s3_fix_reg;
    s4_fix_valid_reg      <= s3_fix_valid_reg;
    s4_fix_tag_reg        <= s3_fix_tag_reg;
    s4_wait_line_reg      <= p_wait_line;
    s4_wait_set_reg       <= p_wait_set;
    s4_alloc_owner_reg    <= p_alloc_owner;
    s4_fetch_reg          <= p_fetch;
    s4_evict_reg          <= p_evict;
    s4_count_reg          <= p_count;
    s4_write_mask_reg     <= p_write_mask;
    s4_rvk_cpu_reg        <= p_rvk_cpu;
    s4_done_rsp_reg       <= p_done_rsp;
    s4_install_reg        <= p_install;
    s4_touch_reg          <= p_touch;
    s4_dir_we_reg         <= p_dir_we;
    s4_dir_new_reg        <= p_dir_store;
    s4_data_en_reg        <= p_data_en;
    s4_data_we_reg        <= p_data_we;
    s4_data_wmask_reg     <= p_data_wmask;
    s4_from_ingress_reg   <= p_from_ingress;
    s4_victim_dirty_reg   <= p_victim_dirty;
    s4_victim_mask_reg    <= p_victim_mask;
    s4_rsp_valid_reg      <= p_rsp_valid;
    s4_rsp_type_reg       <= p_rsp_type;
    s4_rsp_mask_reg       <= p_rsp_mask;
    s4_rsp_code_reg       <= p_rsp_code;
    s4_rsp_from_array_reg <= p_rsp_from_array;
    s4_fwd_valid_reg      <= p_fwd_valid;
    s4_fwd_kind_reg       <= p_fwd_kind;
    s4_fwd_type_reg       <= p_fwd_type;
    s4_fwd_on_victim_reg  <= p_fwd_on_victim;
    s4_fwd_mask_reg       <= p_fwd_mask;
    s4_fwd_sharers_reg    <= p_fwd_sharers;
    s4_fwd_dst_reg        <= p_fwd_dst;
    s4_scrub_read_reg     <= p_scrub_read;
    s4_scrub_write_reg    <= p_scrub_write;
  end

  // S4: act on the decision, or replay after a tag correction
  wire [          KIND_W-1:0] s4_kind;
  wire [`BBL_LINE_ADDR_W-1:0] s4_addr;
  wire [           SET_W-1:0] s4_set;
  wire [`BBL_LINE_ADDR_W-1:0] s4_victim_addr;
  wire                        s4_act;
  wire                        s4_keep;
  wire [  `BBL_TSB_IDX_W-1:0] s4_entry;
  wire                        s4_reserved_wb;
  wire                        s4_rsp_data;
  wire [                 1:0] s4_rsp_flits;
  wire                        s4_internal;
  wire [  `BBL_TSB_IDX_W-1:0] s4_fwd_htxn;
  wire                        s4_amo_read_pass;

  assign s4_kind = s4_op_reg[O_KIND+:KIND_W];
  assign s4_addr = s4_op_reg[O_ADDR+:`BBL_LINE_ADDR_W];
  assign s4_set = s4_addr[`BBL_SLICE_W+:SET_W];
  assign s4_victim_addr = {s4_victim_tag_reg, s4_set, slice_id};
  assign s4_act = s4_valid_reg && (!s4_redo || (s4_kind == OP_AMO));
  assign s4_keep = s4_wait_line_reg || s4_wait_set_reg || s4_alloc_owner_reg;
  assign s4_entry = ((s4_kind == OP_REQ) || (s4_kind == OP_SCRUB) || (s4_kind == OP_MAINT)) ?
      tsb_free_idx : s4_op_reg[O_TSB+:`BBL_TSB_IDX_W];
  assign s4_reserved_wb = (s4_kind == OP_REQ) || (s4_kind == OP_WAKE) || (s4_kind == OP_MAINT);
  assign s4_internal = (s4_kind == OP_AMO);

  // Patch the write pass in S0 with the entry, way and type of its read pass
  // here. A scrub's write pass keeps the scrub's type.
  assign s1_op_in = (s0_op_kind == OP_AMO) ? {
    s4_way_reg,
    s0_op_illegal,
    s0_op_has_slot,
    s0_op_slot,
    s4_entry,
    s0_op_amo,
    s0_op_mask,
    s0_op_addr,
    s0_op_txn,
    s0_op_class,
    s0_op_src,
    s4_op_reg[O_TYPE+:`BBL_MSG_W],
    s0_op_kind
  } : s0_op;

  // TSB
  assign s4_tsb_alloc = s4_act && s4_keep && (s4_kind != OP_DONE);
  assign s4_tsb_idx = s4_entry;
  assign s4_tsb_waiter = s4_wait_line_reg || s4_wait_set_reg;
  assign s4_tsb_set_waiter = s4_wait_set_reg;
  assign s4_tsb_kind = s4_kind;
  assign s4_tsb_set = s4_set;
  assign s4_tsb_type = s4_op_reg[O_TYPE+:`BBL_MSG_W];
  assign s4_tsb_src = s4_op_reg[O_SRC+:`BBL_AGENT_W];
  assign s4_tsb_class = s4_op_reg[O_CLASS+:`BBL_CLASS_W];
  assign s4_tsb_txn = s4_op_reg[O_TXN+:`BBL_TXN_W];
  assign s4_tsb_addr = s4_maint ? s4_victim_addr : s4_addr;
  assign s4_tsb_mask = s4_op_reg[O_MASK+:`BBL_MASK_W];
  assign s4_tsb_amo = s4_op_reg[O_AMO+:`BBL_AMO_W];
  assign s4_tsb_slot = s4_op_reg[O_SLOT+:SLOT_W];
  assign s4_tsb_has_slot = s4_op_reg[O_HAS_SLOT] && !s4_atomic;
  assign s4_tsb_count = s4_count_reg;
  assign s4_tsb_wait_mem = s4_fetch_reg;
  assign s4_tsb_has_victim = s4_evict_reg;
  assign s4_tsb_victim_addr = s4_victim_addr;
  assign s4_tsb_victim_way = s4_way_reg;
  assign s4_tsb_way = s4_way_reg;
  assign s4_tsb_wb_slot = wb_alloc_idx;
  assign s4_tsb_write_mask = s4_write_mask_reg;
  assign s4_tsb_rvk_class_cpu = s4_rvk_cpu_reg;
  assign s4_tsb_done_rsp = s4_done_rsp_reg;
  assign s4_tsb_retire = s4_act && (((s4_kind == OP_DONE) && !s4_amo_read_pass) || s4_internal ||
                                    ((s4_kind == OP_WAKE) && !s4_keep));
  assign s4_tsb_retire_idx = s4_op_reg[O_TSB+:`BBL_TSB_IDX_W];

  // Wake a set waiter whenever a walk clears a way
  assign s4_tsb_way_free = s4_act && s4_tag_drop_reg;

  // An atomic or scrub reading now holds its entry until its write pass
  // retires it
  assign s4_tsb_taken = s4_amo_read_pass || s4_scrub_read_reg;

  // A FwdWTfwd expects no answer at the home
  generate
    if (PRED_EN != 0) begin : pred_gen
      assign s4_fwd_htxn = (s4_fwd_type_reg == `BBL_FWD_WTFWD) ? {`BBL_TSB_IDX_W{1'b0}} : s4_entry;
    end else begin : pred_none_gen
      assign s4_fwd_htxn = s4_entry;
    end
  endgenerate

  // Scrub passes
  assign s4_scrub_read = s4_act && s4_scrub_read_reg;
  assign s4_scrub_write = s4_act && s4_scrub_write_reg;
  assign scrub_end = s4_act &&
      (((s4_kind == OP_SCRUB) && !s4_scrub_read_reg) || s4_scrub_write_reg);

  // Reservations and slots
  assign s4_rsp_data = (s4_rsp_type_reg == `BBL_RSP_V) || (s4_rsp_type_reg == `BBL_RSP_S) ||
      (s4_rsp_type_reg == `BBL_RSP_ODATA) || (s4_rsp_type_reg == `BBL_RSP_WTDATA);
  assign s4_rsp_flits = !s4_rsp_valid_reg ? 2'd0 : !s4_rsp_data ? 2'd1 :
      {1'b0, (s4_rsp_mask_reg[`BBL_HALF_WORDS-1:0] != {`BBL_HALF_WORDS{1'b0}})} +
      {1'b0, (s4_rsp_mask_reg[`BBL_WORDS-1:`BBL_HALF_WORDS] != {`BBL_HALF_WORDS{1'b0}})};

  assign rel_tsb_valid = s4_act && (s4_kind == OP_REQ) && !s4_keep;
  assign rel_tsb_class = s4_op_reg[O_CLASS+:`BBL_CLASS_W];
  assign rel_fwd = s4_act && !s4_fwd_valid_reg && !s4_internal;
  assign rel_rsp_valid = s4_act && (s4_rsp_flits != 2'd2) && !s4_internal;
  assign rel_rsp_link = s4_op_reg[O_SRC];
  assign rel_rsp_count = 2'd2 - s4_rsp_flits;
  assign rel_wb = s4_act && s4_reserved_wb && !s4_evict_reg;
  assign slot_free_valid = s4_act && s4_op_reg[O_HAS_SLOT] &&
      ((s4_kind == OP_DONE) || !s4_keep || s4_atomic);
  assign slot_free_class = s4_op_reg[O_CLASS+:`BBL_CLASS_W];
  assign slot_free_index = s4_op_reg[O_SLOT+:SLOT_W];

  // Replay
  assign replay_valid = s4_valid_reg && s4_redo && !s4_internal;
  assign replay_kind = s4_kind;
  assign replay_type = s4_op_reg[O_TYPE+:`BBL_MSG_W];
  assign replay_src = s4_op_reg[O_SRC+:`BBL_AGENT_W];
  assign replay_class = s4_op_reg[O_CLASS+:`BBL_CLASS_W];
  assign replay_txn = s4_op_reg[O_TXN+:`BBL_TXN_W];
  assign replay_addr = s4_addr;
  assign replay_mask = s4_op_reg[O_MASK+:`BBL_MASK_W];
  assign replay_amo = s4_op_reg[O_AMO+:`BBL_AMO_W];
  assign replay_tsb = s4_op_reg[O_TSB+:`BBL_TSB_IDX_W];
  assign replay_slot = s4_op_reg[O_SLOT+:SLOT_W];
  assign replay_has_slot = s4_op_reg[O_HAS_SLOT];
  assign replay_illegal = s4_op_reg[O_ILLEGAL+:`BBL_AMO_W];
  assign replay_way = s4_op_reg[O_WAY+:WAY_W];

  // Write back a corrected directory entry that the operation leaves unchanged
  reg                   s3_dir_fix_reg;
  reg                   s4_dir_fix_reg;
  reg [DIR_STORE_W-1:0] s4_dir_old_reg;
  reg                   s4_hit_reg;

  always @(posedge clk) begin
    s3_dir_fix_reg <= s2_dir_live && dir_rd_single;
    s4_dir_fix_reg <= s3_dir_fix_reg;
    s4_dir_old_reg <= s3_dir_reg;
    s4_hit_reg     <= s3_hit_reg;
  end

  // Count first passes and replays, decided in S3 so that the S4 events
  // leave from flops
  wire [KIND_W-1:0] s3_kind;
  wire              s3_act;
  reg               count_lookup_reg;
  reg               count_retry_reg;

  assign s3_kind = s3_op_reg[O_KIND+:KIND_W];
  assign s3_act  = s3_valid_reg && (!(s3_fix_reg || s3_dir_fatal_reg) || (s3_kind == OP_AMO));

  always @(posedge clk) begin
    if (rst) begin
      count_lookup_reg <= 1'b0;
      count_retry_reg  <= 1'b0;
    end else begin
      count_lookup_reg <= s3_act && (s3_kind == OP_REQ) &&
          (s3_op_reg[O_ILLEGAL+:`BBL_AMO_W] == {`BBL_AMO_W{1'b0}});
      count_retry_reg <= s3_act && (s3_kind == OP_WAKE) && !s3_maint;
    end
  end

  assign count_lookup = count_lookup_reg;
  assign count_retry = count_retry_reg;
  assign count_src = s4_op_reg[O_SRC+:`BBL_AGENT_W];
  assign count_hit = s4_hit_reg;

  // Tag, NRU and directory writes
  assign tag_wr_en = s4_valid_reg && (s4_fix_reg || s4_install_reg || (s4_act && s4_tag_drop_reg));
  assign tag_wr_entry_valid = s4_fix_reg ? s4_fix_valid_reg : !s4_tag_drop_reg;
  assign tag_wr_entry_tag = s4_fix_reg ? s4_fix_tag_reg :
      s4_tag_drop_reg ? {TAG_W{1'b0}} : s4_addr[TAG_LSB+:TAG_W];
  assign used_wr_en = s4_act && s4_touch_reg;
  assign dir_wr_en = (s4_act && (s4_dir_we_reg || s4_dir_fix_reg)) ||
      (s4_valid_reg && s4_dir_fatal_reg);
  assign dir_wr_entry = s4_dir_fatal_reg ? FATAL_ENTRY : s4_dir_we_reg ? s4_dir_new_reg :
      s4_dir_old_reg;

  // Data array access
  assign s4_data_en = s4_act && s4_data_en_reg;
  assign s4_data_we = s4_data_we_reg;
  assign s4_data_addr = {s4_set, s4_way_reg};
  assign s4_data_wmask = s4_data_wmask_reg;
  assign s4_data_line_addr = s4_evict_reg ? s4_victim_addr : s4_addr;

  // Merge the write line from the ingress and TSB payloads
  always @* begin
    for (index = 0; index < `BBL_WORDS; index = index + 1) begin
      if (s4_from_ingress_reg[index]) begin
        s4_line_data[index*`BBL_WORD_W+:`BBL_WORD_W] = pay_rd_data[index*`BBL_WORD_W+:`BBL_WORD_W];
        s4_line_poison[index] = pay_rd_poison[index];
      end else begin
        s4_line_data[index*`BBL_WORD_W+:`BBL_WORD_W] =
            tsb_pay_rd_data[index*`BBL_WORD_W+:`BBL_WORD_W];
        s4_line_poison[index] = tsb_pay_rd_poison[index];
      end
    end
    if (s4_poison_all_reg) begin
      s4_line_poison = {`BBL_WORDS{1'b1}};
    end
  end

  // Response
  assign s4_rsp_valid      = s4_act && s4_rsp_valid_reg;
  assign s4_rsp_type       = s4_rsp_type_reg;
  assign s4_rsp_dst        = s4_op_reg[O_SRC+:`BBL_AGENT_W];
  assign s4_rsp_txn        = s4_op_reg[O_TXN+:`BBL_TXN_W];
  assign s4_rsp_addr       = s4_addr;
  assign s4_rsp_mask       = s4_rsp_mask_reg;
  assign s4_rsp_code       = s4_rsp_code_reg;
  assign s4_rsp_src_array  = s4_rsp_from_array_reg;

  // Victim and memory
  assign s4_victim_valid   = s4_act && s4_evict_reg;
  assign s4_victim_mask    = s4_victim_mask_reg;
  assign s4_victim_wb_slot = wb_alloc_idx;
  assign s4_wb_alloc       = s4_act && s4_evict_reg;
  assign s4_wb_addr        = s4_victim_addr;
  assign s4_wb_dirty       = s4_victim_dirty_reg;
  assign mem_rd_valid      = s4_act && s4_fetch_reg;
  assign mem_rd_addr       = s4_addr;
  assign mem_rd_tsb        = s4_entry;

  // Forward job
  assign fwd_job_valid     = s4_act && s4_fwd_valid_reg;
  assign fwd_job_kind      = s4_fwd_kind_reg;
  assign fwd_job_type      = s4_fwd_type_reg;
  assign fwd_job_addr      = s4_fwd_on_victim_reg ? s4_victim_addr : s4_addr;
  assign fwd_job_mask      = s4_fwd_mask_reg;
  assign fwd_job_sharers   = s4_fwd_sharers_reg;
  assign fwd_job_owners    = s4_owners;
  assign fwd_job_dst       = s4_fwd_dst_reg;
  assign fwd_job_req       = s4_op_reg[O_SRC+:`BBL_AGENT_W];
  assign fwd_job_txn       = s4_op_reg[O_TXN+:`BBL_TXN_W];
  assign fwd_job_htxn      = s4_fwd_htxn;
  assign fwd_job_data      = pay_rd_data;
  assign fwd_job_poison    = pay_rd_poison;

  // Fatal directory lines and maintenance walk
  // An uncorrectable entry marks its line fatal and the operation replays
  always @(posedge clk) begin
    s3_dir_fatal_reg   <= s2_dir_live && dir_rd_double;
    s4_dir_fatal_reg   <= s3_dir_fatal_reg;
    s4_tag_drop_reg    <= p_tag_drop;
    s4_copy_victim_reg <= p_copy_victim;
    s4_poison_all_reg  <= p_rsp_poison_all;
    s4_sleep_reg       <= p_wait_line;
  end

  assign s4_redo = s4_fix_reg || s4_dir_fatal_reg;
  assign s4_maint = (s4_op_reg[O_TYPE+:`BBL_MSG_W] == `BBL_MSG_MAINT) &&
      (s4_op_reg[O_CLASS+:`BBL_CLASS_W] == INTERNAL_CLASS);
  assign s4_walk = s4_maint && (s4_kind != OP_DONE);

  // Set the mark with the fatal entry, and clear it when a way is dropped
  assign mark_wr_en = (s4_valid_reg && s4_dir_fatal_reg) || (s4_act && s4_tag_drop_reg);

  assign s4_tsb_copy_victim = s4_copy_victim_reg;

  // Report each walk pass, and the entries and write-back slots it takes
  assign maint_report_valid = s4_act && s4_walk;
  assign maint_report_sleep = s4_sleep_reg;
  assign maint_entry_alloc = s4_act && (s4_kind == OP_MAINT) && s4_keep;
  assign maint_entry_retire = s4_tsb_retire && s4_maint;
  assign maint_wb_alloc = s4_wb_alloc && s4_maint;

  // Atomics: decode, the operand kept in the entry, and the ALU fields
  generate
    if (AMO_EN != 0) begin : amo_gen
      wire                    s2_atomic;
      wire [`BBL_AGENT_W-1:0] s2_src;
      wire [ `BBL_AGENTS-1:0] s2_sharers;
      wire [ `BBL_AGENTS-1:0] s2_src_bit;
      wire                    s2_dir_fatal;
      wire                    s2_shared;
      reg  [ `BBL_MASK_W-1:0] s2_owned_other;
      wire                    s2_waits;
      wire                    s3_atomic;
      wire [ `BBL_MASK_W-1:0] s3_mask;
      wire                    s3_amo_wide;
      wire                    s3_amo_odd;
      reg  [             2:0] s3_amo_pair;
      reg                     s4_amo_wide_reg;
      reg                     s4_amo_odd_reg;
      reg  [             2:0] s4_amo_pair_reg;
      reg  [ `BBL_MASK_W-1:0] s4_rsp_line_words_reg;
      reg                     s4_amo_read_reg;
      reg                     s4_amo_write_reg;

      assign s2_atomic = (s2_op_reg[O_TYPE+:`BBL_MSG_W] == `BBL_REQ_WTDATA) &&
          (s2_op_reg[O_ILLEGAL+:`BBL_AMO_W] == {`BBL_AMO_W{1'b0}});

      // Decide whether an atomic reads in S2
      assign s2_src = s2_op_reg[O_SRC+:`BBL_AGENT_W];
      assign s2_sharers = dir_rd_entry[`BBL_DIR_SHARERS_MSB:`BBL_DIR_SHARERS_LSB];
      assign s2_src_bit = {{(`BBL_AGENTS - 1) {1'b0}}, 1'b1} << s2_src;
      assign s2_dir_fatal = dir_rd_entry[`BBL_DIR_FATAL_BIT];
      assign s2_shared = (dir_rd_entry[`BBL_DIR_STATE_MSB:`BBL_DIR_STATE_LSB] == `BBL_LSTATE_S);

      always @* begin
        for (index = 0; index < `BBL_WORDS; index = index + 1) begin
          s2_owned_other[index] = s2_owned[index] &&
              (dir_rd_entry[`BBL_DIR_OWNERS_LSB+index*`BBL_AGENT_W+:`BBL_AGENT_W] != s2_src);
        end
      end

      assign s2_waits = (s2_kind == OP_REQ) ? tsb_match :
          (tsb_match_owner && (tsb_match_idx != s2_op_reg[O_TSB+:`BBL_TSB_IDX_W]));
      assign s2_amo_reads = s2_atomic && !(s2_dir_fatal && (s2_hit_reg || (s2_kind != OP_DONE))) &&
          ((s2_kind == OP_DONE) ||
          (((s2_kind == OP_REQ) || (s2_kind == OP_WAKE)) && s2_hit_reg && !s2_waits &&
           !(s2_shared && ((s2_sharers & ~s2_src_bit) != {`BBL_AGENTS{1'b0}})) &&
           ((s2_mask & s2_owned_other) == {`BBL_MASK_W{1'b0}})));

      assign s3_atomic = (s3_op_reg[O_TYPE+:`BBL_MSG_W] == `BBL_REQ_WTDATA) &&
          (s3_op_reg[O_ILLEGAL+:`BBL_AMO_W] == {`BBL_AMO_W{1'b0}});
      assign s4_atomic = (s4_op_reg[O_TYPE+:`BBL_MSG_W] == `BBL_REQ_WTDATA);

      // Read the operand of an atomic that kept no slot from its entry
      assign tsb_operand_rd_en = s3_valid_reg && s3_atomic && !s3_op_reg[O_HAS_SLOT] &&
          (s3_op_reg[O_KIND+:KIND_W] != OP_AMO);
      assign tsb_operand_rd_idx = s3_op_reg[O_TSB+:`BBL_TSB_IDX_W];

      // Find the word pair and size
      assign s3_mask = s3_op_reg[O_MASK+:`BBL_MASK_W];
      assign s3_amo_wide = ((s3_mask & (s3_mask - 1'b1)) != {`BBL_MASK_W{1'b0}});
      assign s3_amo_odd = ((s3_mask & 16'hAAAA) != {`BBL_MASK_W{1'b0}});

      always @* begin
        s3_amo_pair = 3'd0;
        for (index = `BBL_WORDS / 2 - 1; index >= 0; index = index - 1) begin
          if (s3_mask[2*index+:2] != 2'b00) begin
            s3_amo_pair = index[2:0];
          end
        end
      end

      always @(posedge clk) begin
        s4_amo_wide_reg       <= s3_amo_wide;
        s4_amo_odd_reg        <= s3_amo_odd;
        s4_amo_pair_reg       <= s3_amo_pair;
        s4_rsp_line_words_reg <= p_rsp_line_words;
        s4_amo_read_reg       <= p_amo_read;
        s4_amo_write_reg      <= p_amo_write;
      end

      // Move the operand from the ingress payload into the entry
      assign s4_tsb_operand_valid = s4_op_reg[O_HAS_SLOT] && s4_atomic;
      assign s4_tsb_operand = pay_rd_data[s4_amo_pair_reg*2*`BBL_WORD_W+:2*`BBL_WORD_W];
      assign s4_tsb_operand_poison = pay_rd_poison[s4_amo_pair_reg*2+:2];

      // Send the old value and operand to the ALU, or its result into the array
      assign s4_amo_read_pass = s4_amo_read_reg;
      assign s4_amo_read = s4_act && s4_amo_read_reg;
      assign s4_amo_code = s4_op_reg[O_AMO+:`BBL_AMO_W];
      assign s4_amo_wide = s4_amo_wide_reg;
      assign s4_amo_odd = s4_amo_odd_reg;
      assign s4_amo_pair = s4_amo_pair_reg;
      assign s4_amo_operand = s4_op_reg[O_HAS_SLOT] ? s4_tsb_operand : tsb_operand_rd_data;
      assign s4_amo_operand_poison = s4_op_reg[O_HAS_SLOT] ? s4_tsb_operand_poison :
          tsb_operand_rd_poison;
      assign s4_amo_write = s4_act && s4_amo_write_reg;
      assign s4_rsp_line_words = s4_rsp_line_words_reg;
    end else begin : amo_none_gen
      /* verilator lint_off UNUSEDSIGNAL */
      // The operand read port and the atomic decision inputs stay idle in this build
      wire operand_unused;
      /* verilator lint_on UNUSEDSIGNAL */

      assign operand_unused = ^{tsb_operand_rd_data, tsb_operand_rd_poison, p_rsp_line_words,
                                p_amo_read, p_amo_write, dir_rd_entry};
      assign s2_amo_reads = 1'b0;
      assign s4_atomic = 1'b0;
      assign tsb_operand_rd_en = 1'b0;
      assign tsb_operand_rd_idx = {`BBL_TSB_IDX_W{1'b0}};
      assign s4_tsb_operand_valid = 1'b0;
      assign s4_tsb_operand = {(2 * `BBL_WORD_W) {1'b0}};
      assign s4_tsb_operand_poison = 2'b00;
      assign s4_amo_read = 1'b0;
      assign s4_amo_code = {`BBL_AMO_W{1'b0}};
      assign s4_amo_wide = 1'b0;
      assign s4_amo_odd = 1'b0;
      assign s4_amo_pair = 3'd0;
      assign s4_amo_operand = {(2 * `BBL_WORD_W) {1'b0}};
      assign s4_amo_operand_poison = 2'b00;
      assign s4_amo_write = 1'b0;
      assign s4_rsp_line_words = {`BBL_MASK_W{1'b0}};
      assign s4_amo_read_pass = 1'b0;
    end
  endgenerate

  // Directory entry as stored. Without accelerator caches only CPU clusters
  // own, always whole lines, so the array keeps one owner per line and the
  // pipe expands it to the per-word form on a read and compresses it on a write.
  generate
    if (ACC_EN != 0) begin : word_owner_gen
      reg [OWNERS_W-1:0] s4_owners_reg;

      always @(posedge clk) begin
        s4_owners_reg <= s3_dir_reg[`BBL_DIR_OWNERS_MSB:`BBL_DIR_OWNERS_LSB];
      end

      assign dir_rd_entry = dir_rd_word;
      assign s3_dir = s3_dir_reg;
      assign p_dir_store = p_dir_new;
      assign s4_owners = s4_owners_reg;
    end else begin : line_owner_gen
      reg  [`BBL_AGENT_W-1:0] s4_owner_reg;
      /* verilator lint_off UNUSEDSIGNAL */
      // Words 1 to 15 repeat the owner of word 0 in a line owned whole
      wire [  `BBL_DIR_W-1:0] dir_new;
      /* verilator lint_on UNUSEDSIGNAL */

      // Expand a stored entry to one owner per word
      function [`BBL_DIR_W-1:0] expand;
        input [`BBL_DIRC_W-1:0] entry;
        reg owned_line;
        begin
          owned_line = (entry[`BBL_DIRC_STATE_MSB:`BBL_DIRC_STATE_LSB] == `BBL_LSTATE_O);
          expand = {
            entry[`BBL_DIRC_FATAL_BIT],
            entry[`BBL_DIRC_SHARERS_MSB:`BBL_DIRC_SHARERS_LSB],
            {`BBL_WORDS{entry[`BBL_DIRC_OWNER_MSB:`BBL_DIRC_OWNER_LSB] & {`BBL_AGENT_W{owned_line}}}},
            {`BBL_WORDS{owned_line}},
            entry[`BBL_DIRC_DIRTY_BIT],
            entry[`BBL_DIRC_STATE_MSB:`BBL_DIRC_STATE_LSB]
          };
        end
      endfunction

      always @(posedge clk) begin
        s4_owner_reg <= s3_dir_reg[`BBL_DIRC_OWNER_MSB:`BBL_DIRC_OWNER_LSB];
      end

      assign dir_rd_entry = expand(dir_rd_word);
      assign s3_dir = expand(s3_dir_reg);
      assign s4_owners = {`BBL_WORDS{s4_owner_reg}};

      // Keep the owner of word 0
      assign dir_new = p_dir_new;
      assign p_dir_store = {
        dir_new[`BBL_DIR_FATAL_BIT],
        dir_new[`BBL_DIR_SHARERS_MSB:`BBL_DIR_SHARERS_LSB],
        dir_new[`BBL_DIR_OWNERS_LSB+:`BBL_AGENT_W],
        dir_new[`BBL_DIR_DIRTY_BIT],
        dir_new[`BBL_DIR_STATE_MSB:`BBL_DIR_STATE_LSB]
      };
    end
  endgenerate

endmodule
