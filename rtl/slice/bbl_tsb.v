// Transient-state buffer

`include "bbl_defs.vh"

module bbl_tsb #(
    parameter ENTRIES = `BBL_TSB_ENTRIES,
    parameter IDX_W = `BBL_TSB_IDX_W,
    parameter LINE_W = `BBL_LINE_ADDR_W,
    parameter SET_W = 9,
    parameter SET_LSB = `BBL_SLICE_W,
    parameter COUNT_W = 5,
    parameter KIND_W = 3,
    parameter WAYS = 16,
    parameter WAY_W = 4,
    parameter WB_SLOT_W = 3,
    parameter SLOT_W = 3,
    parameter AMO_EN = 1
) (
    input wire clk,
    input wire rst,

    // S1 lookup and its S2 match. The set bits are compared through s1_lookup_set.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [LINE_W-1:0] s1_lookup_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ SET_W-1:0] s1_lookup_set,
    output wire [  WAYS-1:0] tsb_held_ways,
    output wire              tsb_match,
    output wire              tsb_match_owner,
    output wire [ IDX_W-1:0] tsb_match_idx,
    output wire [ IDX_W-1:0] tsb_free_idx,

    // S4 entry write
    input wire                    s4_tsb_alloc,
    input wire [       IDX_W-1:0] s4_tsb_idx,
    input wire                    s4_tsb_waiter,
    input wire                    s4_tsb_set_waiter,
    input wire [      KIND_W-1:0] s4_tsb_kind,
    input wire [  `BBL_MSG_W-1:0] s4_tsb_type,
    input wire [`BBL_AGENT_W-1:0] s4_tsb_src,
    input wire [`BBL_CLASS_W-1:0] s4_tsb_class,
    input wire [  `BBL_TXN_W-1:0] s4_tsb_txn,
    input wire [      LINE_W-1:0] s4_tsb_addr,
    input wire [       SET_W-1:0] s4_tsb_set,
    input wire [ `BBL_MASK_W-1:0] s4_tsb_mask,
    input wire [  `BBL_AMO_W-1:0] s4_tsb_amo,
    input wire [      SLOT_W-1:0] s4_tsb_slot,
    input wire                    s4_tsb_has_slot,
    input wire [     COUNT_W-1:0] s4_tsb_count,
    input wire                    s4_tsb_wait_mem,
    input wire                    s4_tsb_has_victim,
    input wire [      LINE_W-1:0] s4_tsb_victim_addr,
    input wire [       WAY_W-1:0] s4_tsb_victim_way,
    input wire [       WAY_W-1:0] s4_tsb_way,
    input wire [   WB_SLOT_W-1:0] s4_tsb_wb_slot,
    input wire [ `BBL_MASK_W-1:0] s4_tsb_write_mask,
    input wire                    s4_tsb_rvk_class_cpu,
    input wire                    s4_tsb_done_rsp,
    input wire                    s4_tsb_copy_victim,
    input wire                    s4_tsb_retire,
    input wire [       IDX_W-1:0] s4_tsb_retire_idx,

    // Way cleared by a walk in S4, in the set of s4_tsb_set
    input wire s4_tsb_way_free,

    // Completion flag of every entry
    output wire [ENTRIES-1:0] tsb_done_rsp,

    // S4 entry of an atomic: taken at once, and its operand
    input wire                     s4_tsb_taken,
    input wire                     s4_tsb_operand_valid,
    input wire [2*`BBL_WORD_W-1:0] s4_tsb_operand,
    input wire [              1:0] s4_tsb_operand_poison,

    // Payload read, S3 address and S4 data
    input  wire                   tsb_pay_rd_en,
    input  wire [      IDX_W-1:0] tsb_pay_rd_idx,
    output wire [`BBL_LINE_W-1:0] tsb_pay_rd_data,
    output wire [ `BBL_WORDS-1:0] tsb_pay_rd_poison,

    // Atomic operand read, S3 address and S4 data
    input  wire                     tsb_operand_rd_en,
    input  wire [        IDX_W-1:0] tsb_operand_rd_idx,
    output wire [2*`BBL_WORD_W-1:0] tsb_operand_rd_data,
    output wire [              1:0] tsb_operand_rd_poison,

    // Fields of the offered entry
    output wire [     KIND_W-1:0] ent_kind,
    output wire [      SET_W-1:0] ent_set,
    output wire [      WAY_W-1:0] ent_way,
    output wire                   ent_has_victim,
    output wire [     LINE_W-1:0] ent_victim_addr,
    output wire [      WAY_W-1:0] ent_victim_way,
    output wire [  WB_SLOT_W-1:0] ent_wb_slot,
    output wire [`BBL_MASK_W-1:0] ent_write_mask,
    output wire                   ent_rvk_class_cpu,

    // Response sink
    input  wire                        rsp_valid,
    input  wire [`BBL_HALF_FLIT_W-1:0] rsp_flit,
    output wire                        wbd_valid,
    output wire [       WB_SLOT_W-1:0] wbd_slot,
    output wire                        wbd_half,
    output wire [ `BBL_HALF_WORDS-1:0] wbd_mask,
    output wire [     `BBL_HALF_W-1:0] wbd_data,
    output wire [ `BBL_HALF_WORDS-1:0] wbd_poison,
    output wire                        wb_ready,
    output wire [       WB_SLOT_W-1:0] wb_ready_slot,

    // Fill
    input  wire                       fill_valid,
    input  wire [          IDX_W-1:0] fill_tsb,
    input  wire                       fill_half,
    input  wire [    `BBL_HALF_W-1:0] fill_data,
    input  wire [`BBL_HALF_WORDS-1:0] fill_poison,
    output wire                       fill_ready,

    // Completions and wakeups toward ingress
    output wire                    op_valid,
    output wire [      KIND_W-1:0] op_kind,
    output wire [  `BBL_MSG_W-1:0] op_type,
    output wire [`BBL_AGENT_W-1:0] op_src,
    output wire [`BBL_CLASS_W-1:0] op_class,
    output wire [  `BBL_TXN_W-1:0] op_txn,
    output wire [      LINE_W-1:0] op_addr,
    output wire [ `BBL_MASK_W-1:0] op_mask,
    output wire [  `BBL_AMO_W-1:0] op_amo,
    output wire [       IDX_W-1:0] op_tsb,
    output wire [      SLOT_W-1:0] op_slot,
    output wire                    op_has_slot,
    input  wire                    op_ready,

    // Quota and status
    output wire                    retire_valid,
    output wire [`BBL_CLASS_W-1:0] retire_class,
    output wire [         IDX_W:0] busy_count,
    output wire                    sink_err_pulse
);

  // Operation kinds offered to ingress
  localparam [KIND_W-1:0] OP_WAKE = 3'd1;
  localparam [KIND_W-1:0] OP_DONE = 3'd2;

  // Entry states
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_FREE = 3'd0;
  localparam [ST_W-1:0] ST_OWNER = 3'd1;
  localparam [ST_W-1:0] ST_WAIT_LINE = 3'd2;
  localparam [ST_W-1:0] ST_WAIT_SET = 3'd3;
  localparam [ST_W-1:0] ST_READY = 3'd4;

  // Payload lanes: one word and its poison bit
  localparam LANE_W = `BBL_WORD_W + 1;
  localparam PAY_W = `BBL_WORDS * LANE_W;
  localparam HALF_WORDS = `BBL_HALF_WORDS;
  localparam MASK_W = `BBL_MASK_W;

  // Age queries
  localparam Q_LINE = 0;
  localparam Q_VICTIM = 1;
  localparam Q_SET = 2;
  localparam Q_OFFER = 3;
  localparam QUERIES = 4;

  // A victim shares the set and slice bits of its line, so only its tag is kept
  localparam LOW_W = SET_LSB + SET_W;
  localparam TAG_W = LINE_W - LOW_W;

  // Control state
  reg  [     ENTRIES*ST_W-1:0] state_reg;
  reg  [     ENTRIES*ST_W-1:0] state_next;
  reg  [          ENTRIES-1:0] offered_reg;
  reg  [          ENTRIES-1:0] offered_next;
  reg  [  ENTRIES*COUNT_W-1:0] count_reg;
  reg  [  ENTRIES*COUNT_W-1:0] count_next;
  reg  [          ENTRIES-1:0] wait_mem_reg;
  reg  [          ENTRIES-1:0] wait_mem_next;
  reg  [        ENTRIES*2-1:0] fill_seen_reg;
  reg  [        ENTRIES*2-1:0] fill_seen_next;
  reg  [          ENTRIES-1:0] wb_pend_reg;
  reg  [          ENTRIES-1:0] wb_pend_next;
  reg  [              IDX_W:0] busy_reg;
  reg  [              IDX_W:0] busy_next;

  // Entry fields, written only by an allocation
  reg  [   ENTRIES*LINE_W-1:0] line_reg;
  reg  [    ENTRIES*WAY_W-1:0] way_reg;
  reg  [    ENTRIES*TAG_W-1:0] victim_tag_reg;
  reg  [    ENTRIES*WAY_W-1:0] victim_way_reg;
  reg  [          ENTRIES-1:0] has_victim_reg;
  reg  [ENTRIES*WB_SLOT_W-1:0] wb_slot_reg;
  reg  [   ENTRIES*MASK_W-1:0] write_mask_reg;
  reg  [          ENTRIES-1:0] done_rsp_reg;

  // Wake stage, the entry retired last cycle, and the entries it picked
  reg                          wake_valid_reg;
  reg                          wake_has_victim_reg;
  reg  [          ENTRIES-1:0] wake_pend_reg;
  wire [           LINE_W-1:0] wake_line;
  wire [            TAG_W-1:0] wake_victim_tag;

  // Way cleared last cycle, and its set
  reg                          free_valid_reg;
  reg  [            SET_W-1:0] free_set_reg;

  // Output registers
  reg                          wb_ready_reg;
  reg  [        WB_SLOT_W-1:0] wb_ready_slot_reg;
  reg                          retire_valid_reg;

  // Entry decode
  wire [          ENTRIES-1:0] is_free;
  wire [          ENTRIES-1:0] is_owner;
  wire [          ENTRIES-1:0] is_wait_line;
  wire [          ENTRIES-1:0] is_wait_set;
  wire [          ENTRIES-1:0] is_ready;
  wire [          ENTRIES-1:0] count_zero;

  // Lookup and wake compares
  wire [          ENTRIES-1:0] low_hit;
  wire [          ENTRIES-1:0] line_hit;
  wire [          ENTRIES-1:0] victim_hit;
  wire [          ENTRIES-1:0] owner_hit;
  wire [          ENTRIES-1:0] set_hit;
  wire [          ENTRIES-1:0] held_way_hit;
  wire [     ENTRIES*WAYS-1:0] entry_ways;
  wire [          ENTRIES-1:0] is_waiting;
  wire [          ENTRIES-1:0] is_wake_free;
  wire [          ENTRIES-1:0] is_ready_soon;
  wire [          ENTRIES-1:0] on_wake_low;
  wire [          ENTRIES-1:0] on_wake_line;
  wire [          ENTRIES-1:0] on_wake_victim;
  wire [          ENTRIES-1:0] on_wake_set;
  wire [          ENTRIES-1:0] on_free_set;
  wire [          ENTRIES-1:0] wake_line_member;
  wire [          ENTRIES-1:0] wake_victim_member;
  wire [          ENTRIES-1:0] wake_set_member;
  wire [          ENTRIES-1:0] done_cand_next;
  wire [          ENTRIES-1:0] ready_cand_next;
  wire [          ENTRIES-1:0] offer_cand_next;
  wire [          ENTRIES-1:0] wb_cand;

  // Sink outputs
  wire [          ENTRIES-1:0] sink_dec;
  wire                         sink_wr_en;
  wire [            IDX_W-1:0] sink_wr_idx;

  // Write selects
  wire [          ENTRIES-1:0] alloc_sel;
  wire [          ENTRIES-1:0] retire_sel;
  wire [          ENTRIES-1:0] fill_sel;
  wire [          ENTRIES-1:0] fill_dec;
  wire [          ENTRIES-1:0] fresh_sel;
  wire [          ENTRIES-1:0] wake_sel;
  wire [          ENTRIES-1:0] op_sel;
  wire [          ENTRIES-1:0] wb_sel;
  wire [  QUERIES*ENTRIES-1:0] age_query;
  wire [  QUERIES*ENTRIES-1:0] age_oldest;

  wire [             WAYS-1:0] way_one = {{(WAYS - 1) {1'b0}}, 1'b1};

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      wire [ ST_W-1:0] state = state_reg[entry*ST_W+:ST_W];
      wire [WAY_W-1:0] way = way_reg[entry*WAY_W+:WAY_W];
      wire [WAY_W-1:0] victim_way = victim_way_reg[entry*WAY_W+:WAY_W];

      // Decode the state
      assign is_free[entry] = (state == ST_FREE);
      assign is_owner[entry] = (state == ST_OWNER);
      assign is_wait_line[entry] = (state == ST_WAIT_LINE);
      assign is_wait_set[entry] = (state == ST_WAIT_SET);
      assign is_ready[entry] = (state == ST_READY);
      assign is_waiting[entry] = is_wait_line[entry] || is_wait_set[entry];
      assign is_wake_free[entry] = is_waiting[entry] && !wake_pend_reg[entry];
      assign is_ready_soon[entry] = is_ready[entry] || wake_pend_reg[entry];
      assign count_zero[entry] = (count_reg[entry*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}});

      wire [LINE_W-1:0] line = line_reg[entry*LINE_W+:LINE_W];
      wire [ TAG_W-1:0] victim_tag = victim_tag_reg[entry*TAG_W+:TAG_W];
      wire              slice_hit;
      wire              on_wake_slice;

      // Compare the slice bits below the set
      if (SET_LSB > 0) begin : g_slice
        assign slice_hit = (line[SET_LSB-1:0] == s1_lookup_addr[SET_LSB-1:0]);
        assign on_wake_slice = (line[SET_LSB-1:0] == wake_line[SET_LSB-1:0]);
      end else begin : g_no_slice
        assign slice_hit = 1'b1;
        assign on_wake_slice = 1'b1;
      end

      // Compare against the S1 lookup
      assign set_hit[entry] = (line[SET_LSB+:SET_W] == s1_lookup_set);
      assign low_hit[entry] = set_hit[entry] && slice_hit;
      assign line_hit[entry] = !is_free[entry] && low_hit[entry] &&
          (line[LINE_W-1:LOW_W] == s1_lookup_addr[LINE_W-1:LOW_W]);
      assign victim_hit[entry] = is_owner[entry] && has_victim_reg[entry] && low_hit[entry] &&
          (victim_tag == s1_lookup_addr[LINE_W-1:LOW_W]);
      assign owner_hit[entry] = (is_owner[entry] && line_hit[entry]) || victim_hit[entry];
      assign held_way_hit[entry] = is_owner[entry] && set_hit[entry];
      assign entry_ways[entry*WAYS+:WAYS] = held_way_hit[entry] ?
          (way_one << way) | ({{(WAYS - 1) {1'b0}}, has_victim_reg[entry]} << victim_way) :
          {WAYS{1'b0}};

      // Compare against the entry retired last cycle
      assign on_wake_set[entry] = (line[SET_LSB+:SET_W] == wake_line[SET_LSB+:SET_W]);
      assign on_wake_low[entry] = on_wake_set[entry] && on_wake_slice;
      assign on_wake_line[entry] = on_wake_low[entry] &&
          (line[LINE_W-1:LOW_W] == wake_line[LINE_W-1:LOW_W]);
      assign on_wake_victim[entry] = wake_has_victim_reg && on_wake_low[entry] &&
          (line[LINE_W-1:LOW_W] == wake_victim_tag);
      assign wake_line_member[entry] = wake_valid_reg && is_wake_free[entry] && on_wake_line[entry];
      assign wake_victim_member[entry] = wake_valid_reg && is_wake_free[entry] &&
          on_wake_victim[entry];
      assign on_free_set[entry] = (line[SET_LSB+:SET_W] == free_set_reg);
      assign wake_set_member[entry] = is_wait_set[entry] && is_wake_free[entry] &&
          ((wake_valid_reg && on_wake_set[entry] && !on_wake_line[entry] &&
            !on_wake_victim[entry]) || (free_valid_reg && on_free_set[entry]));

      // Candidate for the write-back port
      assign wb_cand[entry] = wb_pend_reg[entry] && count_zero[entry];

      // Write selects
      assign alloc_sel[entry] = s4_tsb_alloc && (s4_tsb_idx == entry);
      assign retire_sel[entry] = s4_tsb_retire && (s4_tsb_retire_idx == entry);
      assign fill_dec[entry] = (fill_tsb == entry);
      assign fill_sel[entry] = fill_valid && fill_ready && fill_dec[entry];
      assign fresh_sel[entry] = alloc_sel[entry] && is_free[entry];
    end
  endgenerate

  // Ways of the S1 set held by owners
  reg [WAYS-1:0] held_ways;
  integer held_index;

  always @* begin
    held_ways = {WAYS{1'b0}};
    for (held_index = 0; held_index < ENTRIES; held_index = held_index + 1) begin
      held_ways = held_ways | entry_ways[held_index*WAYS+:WAYS];
    end
  end

  assign tsb_held_ways = held_ways;

  // Age order of every entry
  assign age_query[Q_LINE*ENTRIES+:ENTRIES] = wake_line_member;
  assign age_query[Q_VICTIM*ENTRIES+:ENTRIES] = wake_victim_member;
  assign age_query[Q_SET*ENTRIES+:ENTRIES] = wake_set_member;
  assign age_query[Q_OFFER*ENTRIES+:ENTRIES] = offer_cand_next;

  bbl_tsb_age #(
      .ENTRIES(ENTRIES),
      .QUERIES(QUERIES)
  ) u_age (
      .clk   (clk),
      .rst   (rst),
      .touch (fresh_sel),
      .query (age_query),
      .oldest(age_oldest)
  );

  // One-hot vector to index
  function [IDX_W-1:0] encode;
    input [ENTRIES-1:0] onehot;
    integer bit_index;
    begin
      encode = {IDX_W{1'b0}};
      for (bit_index = 0; bit_index < ENTRIES; bit_index = bit_index + 1) begin
        if (onehot[bit_index]) begin
          encode = encode | bit_index[IDX_W-1:0];
        end
      end
    end
  endfunction

  // Lowest set bit as a one-hot vector
  function [ENTRIES-1:0] lowest;
    input [ENTRIES-1:0] vector;
    integer bit_index;
    reg found;
    begin
      lowest = {ENTRIES{1'b0}};
      found  = 1'b0;
      for (bit_index = 0; bit_index < ENTRIES; bit_index = bit_index + 1) begin
        if (vector[bit_index] && !found) begin
          lowest[bit_index] = 1'b1;
          found = 1'b1;
        end
      end
    end
  endfunction

  // Register the lookup results for the pipe's S2. The pipe reads the index
  // only with tsb_match_owner, so it names the owner and nothing else. The
  // registers load in every cycle and need no reset.
  reg             match_reg;
  reg             match_owner_reg;
  reg [IDX_W-1:0] match_idx_reg;

  always @(posedge clk) begin
    match_reg       <= |(line_hit | victim_hit);
    match_owner_reg <= |owner_hit;
    match_idx_reg   <= encode(owner_hit);
  end

  assign tsb_match = match_reg;
  assign tsb_match_owner = match_owner_reg;
  assign tsb_match_idx = match_idx_reg;
  assign tsb_free_idx = encode(lowest(is_free));

  // Wake the oldest waiter on the retired line, on its victim and in its set.
  // The line and victim wakeups are each dropped while that line has a ready
  // entry, so that entry replays first and keeps line order. A walk pass or a
  // victim choice can take a line after a waiter on it has been woken, and
  // the retirement of that holder must not wake a second waiter. The ready
  // entry keeps its line and passes the wakeup on when it retires. Every
  // retirement wakes a set waiter, because a woken set waiter that then hits
  // must pass the wakeup on.
  //
  // A way that a walk clears frees no entry, so it wakes the oldest set
  // waiter of its set on its own. A miss whose permitted ways are all retired
  // or fatal would otherwise wait forever.
  //
  // The picks are registered in wake_pend_reg and turn ready a cycle later,
  // which keeps the wake age queries and the offer query in separate cycles.
  // A picked entry is no longer a waiter and already counts as ready for the
  // next wake stage, so a second retirement never picks it again and never
  // wakes a younger entry on its line.
  wire line_has_ready;
  wire victim_has_ready;

  assign line_has_ready = |(is_ready_soon & on_wake_line);
  assign victim_has_ready = |(is_ready_soon & on_wake_victim);
  assign wake_sel = (line_has_ready ? {ENTRIES{1'b0}} : age_oldest[Q_LINE*ENTRIES+:ENTRIES]) |
      (victim_has_ready ? {ENTRIES{1'b0}} : age_oldest[Q_VICTIM*ENTRIES+:ENTRIES]) |
      age_oldest[Q_SET*ENTRIES+:ENTRIES];

  // Choose next cycle's offer from the next state, DONE before WAKE and
  // oldest first, so that the fields RAM is read a cycle ahead. One age query
  // serves both kinds, on DONE candidates when there are any. An entry
  // allocated now is the youngest, so it is picked only as the sole candidate,
  // while a rewritten entry keeps its age.
  wire               alloc_done;
  wire               any_done_base;
  wire               any_done_next;
  wire               any_ready_next;
  wire [ENTRIES-1:0] op_sel_next;
  wire [  IDX_W-1:0] op_idx_next;
  wire               op_take;
  reg                op_valid_reg;
  reg                op_done_reg;
  reg  [ENTRIES-1:0] op_sel_reg;
  reg  [  IDX_W-1:0] op_idx_reg;

  assign any_done_base = |done_cand_next;
  assign any_done_next = any_done_base || alloc_done;
  assign any_ready_next = |ready_cand_next;
  assign offer_cand_next = any_done_base ?
      (done_cand_next | ({ENTRIES{alloc_done}} & alloc_sel & ~fresh_sel)) :
      (alloc_done ? alloc_sel : ready_cand_next);
  assign op_sel_next = age_oldest[Q_OFFER*ENTRIES+:ENTRIES];
  assign op_idx_next = encode(op_sel_next);

  always @(posedge clk) begin
    if (rst) begin
      op_valid_reg <= 1'b0;
      op_done_reg  <= 1'b0;
      op_sel_reg   <= {ENTRIES{1'b0}};
      op_idx_reg   <= {IDX_W{1'b0}};
    end else begin
      op_valid_reg <= any_done_next || any_ready_next;
      op_done_reg  <= any_done_next;
      op_sel_reg   <= op_sel_next;
      op_idx_reg   <= op_idx_next;
    end
  end

  assign op_sel   = op_sel_reg;
  assign op_valid = !rst && op_valid_reg;
  assign op_take  = op_valid && op_ready;
  assign op_kind  = op_done_reg ? OP_DONE : OP_WAKE;
  assign op_tsb   = op_idx_reg;

  // Fields read only for the offered entry. Those the slice uses come last,
  // so that the register file tiles above them drive only unused ports.
  localparam REQ_W = `BBL_MSG_W + `BBL_AGENT_W + `BBL_TXN_W + MASK_W + `BBL_AMO_W + SLOT_W + 1;
  localparam ENT_W = KIND_W + SET_W + 2 * WAY_W + 1 + LINE_W + WB_SLOT_W + MASK_W + 1;
  localparam FIELDS_W = REQ_W + LINE_W + `BBL_CLASS_W + ENT_W;

  wire [FIELDS_W-1:0] fields_wr_data;
  wire [FIELDS_W-1:0] fields_rd_data;
  wire [FIELDS_W-1:0] fields_out;
  wire                fields_bypass;
  reg                 fields_bypass_sel_reg;
  reg  [FIELDS_W-1:0] fields_bypass_reg;

  assign fields_wr_data = {
    s4_tsb_kind,
    s4_tsb_set,
    s4_tsb_has_victim,
    s4_tsb_victim_addr,
    s4_tsb_victim_way,
    s4_tsb_wb_slot,
    s4_tsb_write_mask,
    s4_tsb_rvk_class_cpu,
    s4_tsb_way,
    s4_tsb_addr,
    s4_tsb_class,
    s4_tsb_type,
    s4_tsb_src,
    s4_tsb_txn,
    s4_tsb_mask,
    s4_tsb_amo,
    s4_tsb_slot,
    s4_tsb_has_slot
  };

  bbl_ram_1r1w #(
      .WIDTH     (FIELDS_W),
      .DEPTH     (ENTRIES),
      .WMASK_W   (1),
      .FLOP_LIMIT(0)
  ) u_fields (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(op_idx_next),
      .rd_data(fields_rd_data),
      .wr_en  (s4_tsb_alloc),
      .wr_addr(s4_tsb_idx),
      .wr_data(fields_wr_data),
      .wr_mask(1'b1)
  );

  // The read misses an entry written in the same cycle, so its fields are
  // kept in a bypass register for the offer. The register takes every
  // written entry, because an enable from the offer pick would reach all of
  // its bits late in the cycle.
  assign fields_bypass = s4_tsb_alloc && (s4_tsb_idx == op_idx_next);

  always @(posedge clk) begin
    if (rst) begin
      fields_bypass_sel_reg <= 1'b0;
    end else begin
      fields_bypass_sel_reg <= fields_bypass;
    end
  end

  always @(posedge clk) begin
    if (s4_tsb_alloc) begin
      fields_bypass_reg <= fields_wr_data;
    end
  end

  assign fields_out = fields_bypass_sel_reg ? fields_bypass_reg : fields_rd_data;

  assign {
    ent_kind,
    ent_set,
    ent_has_victim,
    ent_victim_addr,
    ent_victim_way,
    ent_wb_slot,
    ent_write_mask,
    ent_rvk_class_cpu,
    ent_way,
    op_addr,
    op_class,
    op_type,
    op_src,
    op_txn,
    op_mask,
    op_amo,
    op_slot,
    op_has_slot
  } = fields_out;

  // Response sink
  wire                   sink_wr_half;
  wire [ HALF_WORDS-1:0] sink_wr_lanes;
  wire [`BBL_HALF_W-1:0] sink_wr_data;
  wire [ HALF_WORDS-1:0] sink_wr_poison;

  bbl_tsb_sink #(
      .ENTRIES  (ENTRIES),
      .IDX_W    (IDX_W),
      .LINE_W   (LINE_W),
      .LOW_W    (LOW_W),
      .WB_SLOT_W(WB_SLOT_W)
  ) u_sink (
      .clk              (clk),
      .rst              (rst),
      .rsp_valid        (rsp_valid),
      .rsp_flit         (rsp_flit),
      .ent_owner        (is_owner),
      .ent_count_zero   (count_zero),
      .ent_line         (line_reg),
      .ent_victim_tag   (victim_tag_reg),
      .ent_has_victim   (has_victim_reg),
      .ent_wr_en        (s4_tsb_alloc),
      .ent_wr_idx       (s4_tsb_idx),
      .ent_wr_copy      (s4_tsb_copy_victim),
      .ent_wr_write_mask(s4_tsb_write_mask),
      .ent_wr_wb_slot   (s4_tsb_wb_slot),
      .dec              (sink_dec),
      .pay_wr_en        (sink_wr_en),
      .pay_wr_idx       (sink_wr_idx),
      .pay_wr_half      (sink_wr_half),
      .pay_wr_lanes     (sink_wr_lanes),
      .pay_wr_data      (sink_wr_data),
      .pay_wr_poison    (sink_wr_poison),
      .wbd_valid        (wbd_valid),
      .wbd_slot         (wbd_slot),
      .wbd_half         (wbd_half),
      .wbd_mask         (wbd_mask),
      .wbd_data         (wbd_data),
      .wbd_poison       (wbd_poison),
      .err_pulse        (sink_err_pulse)
  );

  // Write mask of the filled entry, an OR of decoded entries so that the
  // path from fill_tsb to the payload mask pins stays shallow
  reg [MASK_W-1:0] fill_mask_pick;
  integer fill_index;

  always @* begin
    fill_mask_pick = {MASK_W{1'b0}};
    for (fill_index = 0; fill_index < ENTRIES; fill_index = fill_index + 1) begin
      fill_mask_pick = fill_mask_pick |
          ({MASK_W{fill_dec[fill_index]}} & write_mask_reg[fill_index*MASK_W+:MASK_W]);
    end
  end

  // Fill beats wait for a cycle without a sink payload write
  wire                  fill_wr_en;
  wire [    MASK_W-1:0] fill_write_mask;
  wire [HALF_WORDS-1:0] fill_lanes;

  assign fill_ready = !rst && !sink_wr_en;
  assign fill_wr_en = fill_valid && fill_ready;
  assign fill_write_mask = fill_mask_pick;
  assign fill_lanes = fill_half ? ~fill_write_mask[MASK_W-1:HALF_WORDS] :
      ~fill_write_mask[HALF_WORDS-1:0];

  // Payload write port, sink first
  wire                   pay_wr_en;
  wire [      IDX_W-1:0] pay_wr_idx;
  wire                   pay_wr_half;
  wire [ HALF_WORDS-1:0] pay_wr_lanes;
  wire [`BBL_HALF_W-1:0] pay_wr_half_data;
  wire [ HALF_WORDS-1:0] pay_wr_half_poison;
  wire [     MASK_W-1:0] pay_wr_mask;
  wire [      PAY_W-1:0] pay_wr_data;
  wire [      PAY_W-1:0] pay_rd_data;

  assign pay_wr_en = sink_wr_en || fill_wr_en;
  assign pay_wr_idx = sink_wr_en ? sink_wr_idx : fill_tsb;
  assign pay_wr_half = sink_wr_en ? sink_wr_half : fill_half;
  assign pay_wr_lanes = sink_wr_en ? sink_wr_lanes : fill_lanes;
  assign pay_wr_half_data = sink_wr_en ? sink_wr_data : fill_data;
  assign pay_wr_half_poison = sink_wr_en ? sink_wr_poison : fill_poison;
  assign pay_wr_mask = pay_wr_half ? {pay_wr_lanes, {HALF_WORDS{1'b0}}} :
      {{HALF_WORDS{1'b0}}, pay_wr_lanes};

  genvar lane;
  generate
    for (lane = 0; lane < `BBL_WORDS; lane = lane + 1) begin : g_lane
      assign pay_wr_data[lane*LANE_W+:LANE_W] = {
        pay_wr_half_poison[lane%HALF_WORDS],
        pay_wr_half_data[(lane%HALF_WORDS)*`BBL_WORD_W+:`BBL_WORD_W]
      };
      assign tsb_pay_rd_data[lane*`BBL_WORD_W+:`BBL_WORD_W] = pay_rd_data[lane*LANE_W+:`BBL_WORD_W];
      assign tsb_pay_rd_poison[lane] = pay_rd_data[lane*LANE_W+`BBL_WORD_W];
    end
  endgenerate

  bbl_ram_1r1w #(
      .WIDTH  (PAY_W),
      .DEPTH  (ENTRIES),
      .WMASK_W(`BBL_WORDS)
  ) u_payload (
      .clk    (clk),
      .rd_en  (tsb_pay_rd_en),
      .rd_addr(tsb_pay_rd_idx),
      .rd_data(pay_rd_data),
      .wr_en  (pay_wr_en),
      .wr_addr(pay_wr_idx),
      .wr_data(pay_wr_data),
      .wr_mask(pay_wr_mask)
  );

  // Atomic operands, written with the entry and kept apart from the payload
  // so that revoked words never land on them
  localparam OPERAND_W = 2 * `BBL_WORD_W + 2;

  wire [OPERAND_W-1:0] operand_rd_word;

  generate
    if (AMO_EN != 0) begin : operand_gen
      bbl_ram_1r1w #(
          .WIDTH     (OPERAND_W),
          .DEPTH     (ENTRIES),
          .WMASK_W   (1),
          .FLOP_LIMIT(0)
      ) u_operand (
          .clk    (clk),
          .rd_en  (tsb_operand_rd_en),
          .rd_addr(tsb_operand_rd_idx),
          .rd_data(operand_rd_word),
          .wr_en  (s4_tsb_alloc && s4_tsb_operand_valid),
          .wr_addr(s4_tsb_idx),
          .wr_data({s4_tsb_operand_poison, s4_tsb_operand}),
          .wr_mask(1'b1)
      );
    end else begin : operand_none_gen
      /* verilator lint_off UNUSEDSIGNAL */
      // The operand ports stay idle in a build without atomics
      wire operand_unused;
      /* verilator lint_on UNUSEDSIGNAL */

      assign operand_unused = ^{
        tsb_operand_rd_en,
        tsb_operand_rd_idx,
        s4_tsb_operand_valid,
        s4_tsb_operand,
        s4_tsb_operand_poison
      };
      assign operand_rd_word = {OPERAND_W{1'b0}};
    end
  endgenerate

  assign tsb_operand_rd_data = operand_rd_word[2*`BBL_WORD_W-1:0];
  assign tsb_operand_rd_poison = operand_rd_word[2*`BBL_WORD_W+:2];

  // Hand one finished victim per cycle to the memory unit
  assign wb_sel = lowest(wb_cand);

  // Next state of every entry, first without the S4 retirement and write
  reg     [   ENTRIES*ST_W-1:0] state_base;
  reg     [        ENTRIES-1:0] offered_base;
  reg     [ENTRIES*COUNT_W-1:0] count_base;
  reg     [        ENTRIES-1:0] wait_mem_base;
  reg     [      ENTRIES*2-1:0] fill_seen_base;
  reg     [        ENTRIES-1:0] wb_pend_base;
  integer                       index;

  always @* begin
    state_base = state_reg;
    offered_base = offered_reg;
    count_base = count_reg;
    wait_mem_base = wait_mem_reg;
    fill_seen_base = fill_seen_reg;
    wb_pend_base = wb_pend_reg;
    for (index = 0; index < ENTRIES; index = index + 1) begin
      // Responses, fills and hand-offs
      if (sink_dec[index]) begin
        count_base[index*COUNT_W+:COUNT_W] = count_reg[index*COUNT_W+:COUNT_W] - 1'b1;
      end
      if (fill_sel[index]) begin
        fill_seen_base[index*2+fill_half] = 1'b1;
        if (fill_seen_reg[index*2+!fill_half]) begin
          wait_mem_base[index] = 1'b0;
        end
      end
      if (wb_sel[index]) begin
        wb_pend_base[index] = 1'b0;
      end
      if (op_take && op_sel[index]) begin
        offered_base[index] = 1'b1;
      end
      if (wake_pend_reg[index]) begin
        state_base[index*ST_W+:ST_W] = ST_READY;
      end
    end
  end

  always @* begin
    state_next = state_base;
    offered_next = offered_base;
    count_next = count_base;
    wait_mem_next = wait_mem_base;
    fill_seen_next = fill_seen_base;
    wb_pend_next = wb_pend_base;
    for (index = 0; index < ENTRIES; index = index + 1) begin
      // Retire
      if (retire_sel[index]) begin
        state_next[index*ST_W+:ST_W] = ST_FREE;
        offered_next[index] = 1'b0;
        wb_pend_next[index] = 1'b0;
      end

      // Allocate or rewrite
      if (alloc_sel[index]) begin
        if (s4_tsb_set_waiter) begin
          state_next[index*ST_W+:ST_W] = ST_WAIT_SET;
        end else if (s4_tsb_waiter) begin
          state_next[index*ST_W+:ST_W] = ST_WAIT_LINE;
        end else begin
          state_next[index*ST_W+:ST_W] = ST_OWNER;
        end
        offered_next[index] = s4_tsb_taken;
        count_next[index*COUNT_W+:COUNT_W] = s4_tsb_count;
        wait_mem_next[index] = s4_tsb_wait_mem;
        fill_seen_next[index*2+:2] = 2'b00;
        wb_pend_next[index] = s4_tsb_has_victim && !s4_tsb_waiter && !s4_tsb_set_waiter;
      end
    end
  end

  // Offer candidates of the next cycle, taken before the S4 retirement and
  // write. Both name only an offered entry or, for a write, a free one, and
  // neither is a candidate, so the written entry joins late as a DONE
  // candidate of its own. DONE also waits for the victim hand-off, so a
  // retirement never drops a wb_ready.
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_cand
      wire [ST_W-1:0] state = state_base[entry*ST_W+:ST_W];

      assign done_cand_next[entry] = (state == ST_OWNER) &&
          (count_base[entry*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}}) && !wait_mem_base[entry] &&
          !wb_pend_base[entry] && !offered_base[entry];
      assign ready_cand_next[entry] = (state == ST_READY) && !offered_base[entry];
    end
  endgenerate

  assign alloc_done = s4_tsb_alloc && !s4_tsb_waiter && !s4_tsb_set_waiter &&
      (s4_tsb_count == {COUNT_W{1'b0}}) && !s4_tsb_wait_mem && !s4_tsb_has_victim &&
      !s4_tsb_taken;

  // Entries in use
  always @* begin
    busy_next = busy_reg;
    if ((|fresh_sel) && !s4_tsb_retire) begin
      busy_next = busy_reg + 1'b1;
    end else if (!(|fresh_sel) && s4_tsb_retire) begin
      busy_next = busy_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= {ENTRIES * ST_W{1'b0}};
      offered_reg <= {ENTRIES{1'b0}};
      count_reg <= {ENTRIES * COUNT_W{1'b0}};
      wait_mem_reg <= {ENTRIES{1'b0}};
      fill_seen_reg <= {ENTRIES * 2{1'b0}};
      wb_pend_reg <= {ENTRIES{1'b0}};
      busy_reg <= {(IDX_W + 1) {1'b0}};
      wake_valid_reg <= 1'b0;
      free_valid_reg <= 1'b0;
      wake_pend_reg <= {ENTRIES{1'b0}};
      wb_ready_reg <= 1'b0;
      retire_valid_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      offered_reg <= offered_next;
      count_reg <= count_next;
      wait_mem_reg <= wait_mem_next;
      fill_seen_reg <= fill_seen_next;
      wb_pend_reg <= wb_pend_next;
      busy_reg <= busy_next;
      wake_valid_reg <= s4_tsb_retire;
      free_valid_reg <= s4_tsb_way_free;
      wake_pend_reg <= wake_sel;
      wb_ready_reg <= |wb_cand;
      retire_valid_reg <= s4_tsb_retire;
    end
  end

  // Victim flag of the retiring entry and slot of the finished victim
  reg                     retire_has_victim;
  reg     [WB_SLOT_W-1:0] wb_slot_pick;
  integer                 pick_index;

  always @* begin
    retire_has_victim = 1'b0;
    wb_slot_pick = {WB_SLOT_W{1'b0}};
    for (pick_index = 0; pick_index < ENTRIES; pick_index = pick_index + 1) begin
      retire_has_victim = retire_has_victim ||
          (retire_sel[pick_index] && is_owner[pick_index] && has_victim_reg[pick_index]);
      wb_slot_pick = wb_slot_pick |
          ({WB_SLOT_W{wb_sel[pick_index]}} & wb_slot_reg[pick_index*WB_SLOT_W+:WB_SLOT_W]);
    end
  end

  always @(posedge clk) begin
    if (s4_tsb_retire) begin
      wake_has_victim_reg <= retire_has_victim;
    end
    if (|wb_cand) begin
      wb_ready_slot_reg <= wb_slot_pick;
    end
    if (s4_tsb_way_free) begin
      free_set_reg <= s4_tsb_set;
    end
  end

  // Read the line, victim tag and class of the retiring entry into the wake
  // stage. Retirement and allocation never share a cycle, so the read always
  // sees the entry's own fields.
  localparam RETIRE_W = LINE_W + TAG_W + `BBL_CLASS_W;

  wire [RETIRE_W-1:0] retire_rd_data;

  bbl_ram_1r1w #(
      .WIDTH     (RETIRE_W),
      .DEPTH     (ENTRIES),
      .WMASK_W   (1),
      .FLOP_LIMIT(0)
  ) u_retire (
      .clk    (clk),
      .rd_en  (s4_tsb_retire),
      .rd_addr(s4_tsb_retire_idx),
      .rd_data(retire_rd_data),
      .wr_en  (s4_tsb_alloc),
      .wr_addr(s4_tsb_idx),
      .wr_data({s4_tsb_addr, s4_tsb_victim_addr[LINE_W-1:LOW_W], s4_tsb_class}),
      .wr_mask(1'b1)
  );

  assign {wake_line, wake_victim_tag, retire_class} = retire_rd_data;

  // Load the fields of an allocated entry
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_fields
      always @(posedge clk) begin
        if (alloc_sel[entry]) begin
          line_reg[entry*LINE_W+:LINE_W] <= s4_tsb_addr;
          way_reg[entry*WAY_W+:WAY_W] <= s4_tsb_way;
          victim_tag_reg[entry*TAG_W+:TAG_W] <= s4_tsb_victim_addr[LINE_W-1:LOW_W];
          victim_way_reg[entry*WAY_W+:WAY_W] <= s4_tsb_victim_way;
          has_victim_reg[entry] <= s4_tsb_has_victim;
          wb_slot_reg[entry*WB_SLOT_W+:WB_SLOT_W] <= s4_tsb_wb_slot;
          write_mask_reg[entry*MASK_W+:MASK_W] <= s4_tsb_write_mask;
          done_rsp_reg[entry] <= s4_tsb_done_rsp;
        end
      end
    end
  endgenerate

  assign wb_ready = wb_ready_reg;
  assign wb_ready_slot = wb_ready_slot_reg;
  assign retire_valid = retire_valid_reg;
  assign busy_count = busy_reg;
  assign tsb_done_rsp = done_rsp_reg;

endmodule
