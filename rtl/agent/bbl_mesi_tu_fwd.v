// MESI translation unit forward handling

`include "bbl_defs.vh"

module bbl_mesi_tu_fwd #(
    parameter IDX_W   = 3,
    parameter DEPTH   = `BBL_FWD_CREDITS,
    parameter ANSWERS = 4,
    parameter CLAIM_W = 4
) (
    input wire                    clk,
    input wire                    rst,
    input wire [`BBL_AGENT_W-1:0] agent_id,

    input  wire                  s_fwd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Answers are routed by req and by the line's home, never by src.
    input  wire [`BBL_HDR_W-1:0] s_fwd_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                  fwd_freed,
    output wire                  fifo_ready,

    output wire [`BBL_LINE_ADDR_W-1:0] lookup_addr,
    input  wire                        lookup_hit,
    input  wire [           IDX_W-1:0] lookup_idx,
    input  wire                        lookup_gets,
    input  wire                        lookup_getm,
    input  wire                        lookup_wb,
    input  wire                        lookup_owned,
    input  wire                        lookup_busy,
    input  wire                        lookup_deferred,
    input  wire                        lookup_putm,
    input  wire                        lookup_stage,

    output wire                      act_set_inv,
    output wire                      act_defer,
    output wire                      act_wb_ack,
    output wire                      act_disown,
    output wire [         IDX_W-1:0] act_idx,
    output wire [    `BBL_MSG_W-1:0] act_type,
    output wire [   `BBL_MASK_W-1:0] act_mask,
    output wire [  `BBL_AGENT_W-1:0] act_req,
    output wire [    `BBL_TXN_W-1:0] act_txn,
    output wire [`BBL_TSB_IDX_W-1:0] act_htxn,

    input  wire                        replay_valid,
    input  wire [`BBL_LINE_ADDR_W-1:0] replay_addr,
    input  wire [      `BBL_MSG_W-1:0] replay_type,
    input  wire [     `BBL_MASK_W-1:0] replay_mask,
    input  wire [    `BBL_AGENT_W-1:0] replay_req,
    input  wire [      `BBL_TXN_W-1:0] replay_txn,
    input  wire [  `BBL_TSB_IDX_W-1:0] replay_htxn,
    output wire                        replay_take,

    output wire                   copy_rd_en,
    output wire [      IDX_W-1:0] copy_rd_idx,
    output wire                   copy_disown,
    input  wire [`BBL_LINE_W-1:0] copy_data,
    input  wire [`BBL_MASK_W-1:0] copy_poison,
    output wire                   copy_held,
    output wire [      IDX_W-1:0] copy_held_idx,
    output wire [`BBL_LINE_ADDR_W-1:0] search_addr,
    input  wire [`BBL_LINE_W-1:0] stage_data,
    input  wire [`BBL_MASK_W-1:0] stage_poison,
    output wire                   stage_disown,
    output wire [    CLAIM_W-1:0] claim_issued,
    output wire [    CLAIM_W-1:0] claim_settled,

    output wire                        m_l2fwd_valid,
    input  wire                        m_l2fwd_ready,
    output wire [                 1:0] m_l2fwd_type,
    output wire [`BBL_LINE_ADDR_W-1:0] m_l2fwd_addr,

    input  wire                   s_l2ans_valid,
    output wire                   s_l2ans_ready,
    input  wire [`BBL_LINE_W-1:0] s_l2ans_data,
    input  wire [`BBL_MASK_W-1:0] s_l2ans_poison,
    input  wire                   s_l2ans_has_data,

    output wire                        m_rsp_valid,
    input  wire                        m_rsp_ready,
    output reg  [`BBL_HALF_FLIT_W-1:0] m_rsp_flit,

    output wire idle
);

  // L2 forward encodings
  localparam [1:0] L2_FWD_GETS = `BBL_L2_FWD_GETS;
  localparam [1:0] L2_FWD_GETM = `BBL_L2_FWD_GETM;
  localparam [1:0] L2_FWD_INV = `BBL_L2_FWD_INV;
  localparam [1:0] L2_FWD_GETV = `BBL_L2_FWD_GETV;

  localparam ADDR_W = `BBL_LINE_ADDR_W;
  localparam MASK_W = `BBL_MASK_W;
  localparam MSG_W = `BBL_MSG_W;
  localparam AGENT_W = `BBL_AGENT_W;
  localparam TXN_W = `BBL_TXN_W;
  localparam HTXN_W = `BBL_TSB_IDX_W;
  localparam HALF_WORDS = `BBL_HALF_WORDS;
  localparam HALF_W = `BBL_HALF_W;
  localparam ANS_W = 2 + MSG_W + ADDR_W + MASK_W + AGENT_W + TXN_W + HTXN_W;
  localparam TAKEN_W = ANS_W + `BBL_LINE_W + MASK_W + 1;
  localparam HEAD_W = MSG_W + ADDR_W + MASK_W + AGENT_W + TXN_W + HTXN_W + 2;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam ANS_COUNT_W = $clog2(ANSWERS + 1);
  localparam [ANS_COUNT_W-1:0] ANS_FULL = ANSWERS;
  localparam [MASK_W-1:0] MASK_FULL = {MASK_W{1'b1}};

  // Forward FIFO
  wire                   fifo_m_valid;
  wire                   fifo_m_ready;
  wire [     HEAD_W-1:0] fifo_s_data;
  wire [     HEAD_W-1:0] fifo_m_data;
  wire [      MSG_W-1:0] head_type;
  wire [     ADDR_W-1:0] head_addr;
  wire [     MASK_W-1:0] head_mask;
  wire [    AGENT_W-1:0] head_req;
  wire [      TXN_W-1:0] head_txn;
  wire [     HTXN_W-1:0] head_htxn;
  wire                   head_half;
  wire                   head_from_home;

  // Occupancy is bounded by the link credits and needs no other check
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ANS_COUNT_W-1:0] ans_count;
  wire [ANS_COUNT_W-1:0] ans_count_next;

  // Candidate forward
  wire                   from_replay;
  wire                   cand_valid;
  wire [      MSG_W-1:0] cand_type;
  wire [     ADDR_W-1:0] cand_addr;
  wire [     MASK_W-1:0] cand_mask;
  wire [    AGENT_W-1:0] cand_req;
  wire [      TXN_W-1:0] cand_txn;
  wire [     HTXN_W-1:0] cand_htxn;
  wire                   cand_half;
  wire                   cand_claim;

  // Decode results
  reg                    dec_stall;
  reg                    dec_need_stage;
  reg                    dec_l2;
  reg                    dec_ack;
  reg                    dec_nack;
  reg                    dec_copy;
  reg                    dec_set_inv;
  reg                    dec_defer;
  reg                    dec_wb_ack;
  reg                    dec_disown;
  reg  [            1:0] dec_l2_type;
  wire                   dec_fire;

  // Dispatch stage
  reg                    stage_valid_reg;
  reg                    stage_valid_next;
  reg                    stage_l2_reg;
  reg                    stage_l2_next;
  reg                    l2fwd_valid_reg;
  reg                    stage_direct_reg;
  reg                    stage_ack_reg;
  reg                    stage_nack_reg;
  reg                    stage_copy_reg;
  reg                    stage_claim_reg;
  reg  [            1:0] stage_l2_type_reg;
  reg  [      IDX_W-1:0] stage_idx_reg;
  reg  [      MSG_W-1:0] stage_type_reg;
  reg  [     ADDR_W-1:0] stage_addr_reg;
  reg  [     MASK_W-1:0] stage_mask_reg;
  reg  [    AGENT_W-1:0] stage_req_reg;
  reg  [      TXN_W-1:0] stage_txn_reg;
  reg  [     HTXN_W-1:0] stage_htxn_reg;
  wire                   stage_free;
  wire                   stage_leave;
  wire                   l2_fire;

  // Answer queue
  /* verilator lint_off UNUSEDSIGNAL */
  // The forward valid already waits for room, so the push always finds it
  wire                   ans_s_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   ans_m_valid;
  wire                   ans_pop;
  wire [      ANS_W-1:0] ans_s_data;
  wire [      ANS_W-1:0] ans_m_data;

  // Answers taken from the L2
  wire                   answer_owed;
  wire [    TAKEN_W-1:0] taken_head;
  wire                   ans_valid;
  wire                   ans_use;
  wire                   ans_empty;
  wire                   ans_discard;
  wire                   ans_waiting;
  wire                   ans_claim;
  wire                   ans_find;
  wire                   ans_copy;
  wire                   ans_retry;
  wire                   ans_stage;
  wire [      MSG_W-1:0] ans_type;
  wire [     ADDR_W-1:0] ans_addr;
  wire [     MASK_W-1:0] ans_mask;
  wire [    AGENT_W-1:0] ans_req;
  wire [      TXN_W-1:0] ans_txn;
  wire [     HTXN_W-1:0] ans_htxn;
  wire [`BBL_LINE_W-1:0] ans_data;
  wire [     MASK_W-1:0] ans_poison;
  wire                   ans_has_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   taken_spare_valid;
  wire [    TAKEN_W-1:0] taken_spare;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write-back copy search for an answer without data
  reg                    look_reg;
  reg  [     ADDR_W-1:0] search_addr_reg;
  wire                   look_next;
  reg                    found_valid_reg;
  reg                    found_reg;
  reg  [      IDX_W-1:0] found_idx_reg;
  reg  [    CLAIM_W-1:0] claim_issued_reg;
  reg  [    CLAIM_W-1:0] claim_settled_reg;

  // Response builder
  reg  [            3:0] pend_reg;
  reg  [            3:0] pend_next;
  reg                    wait_data_next;
  reg                    wait_data_reg;
  reg  [      MSG_W-1:0] req_type_reg;
  reg  [     MASK_W-1:0] req_mask_reg;
  reg                    req_data_reg;
  reg  [      MSG_W-1:0] home_type_reg;
  reg  [     MASK_W-1:0] home_mask_reg;
  reg                    home_data_reg;
  reg  [     ADDR_W-1:0] build_addr_reg;
  reg  [    AGENT_W-1:0] build_req_reg;
  reg  [      TXN_W-1:0] build_txn_reg;
  reg  [     HTXN_W-1:0] build_htxn_reg;
  reg  [`BBL_LINE_W-1:0] line_reg;
  reg  [     MASK_W-1:0] poison_reg;
  wire                   build_free;
  wire                   take_ans;
  wire                   take_stage;
  wire                   build_load;

  // Builder load plan
  reg  [      MSG_W-1:0] load_type;
  reg  [     MASK_W-1:0] load_mask;
  reg                    load_req_valid;
  reg  [      MSG_W-1:0] load_req_type;
  reg                    load_req_data;
  reg                    load_home_valid;
  reg  [      MSG_W-1:0] load_home_type;
  reg  [     MASK_W-1:0] load_home_mask;
  reg  [     MASK_W-1:0] load_poison;
  reg  [            3:0] load_pend;

  // Flit emission
  reg  [            1:0] flit_sel;
  wire                   flit_home;
  wire                   flit_half;
  wire                   flit_data;
  wire                   flit_sent;
  wire [     MASK_W-1:0] flit_mask;

  // Keep the header fields that the unit uses
  assign fifo_s_data = {
    s_fwd_hdr[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB],
    s_fwd_hdr[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB],
    s_fwd_hdr[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB],
    s_fwd_hdr[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB],
    s_fwd_hdr[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB],
    s_fwd_hdr[`BBL_HDR_HTXN_MSB:`BBL_HDR_HTXN_LSB],
    s_fwd_hdr[`BBL_HDR_HALF_BIT],
    s_fwd_hdr[`BBL_HDR_SRC_LSB+`BBL_NODE_SLICE_BIT]
  };
  assign {head_type, head_addr, head_mask, head_req, head_txn, head_htxn, head_half, head_from_home} =
      fifo_m_data;

  bbl_fifo #(
      .WIDTH(HEAD_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_fwd_valid),
      .s_data (fifo_s_data),
      .s_ready(fifo_ready),
      .m_valid(fifo_m_valid),
      .m_data (fifo_m_data),
      .m_ready(fifo_m_ready),
      .count  (fifo_count)
  );

  // Deferred forwards go first, because later forwards to the same line wait
  // for them.
  assign from_replay = replay_valid;
  assign cand_valid = replay_valid || fifo_m_valid;
  assign cand_type = from_replay ? replay_type : head_type;
  assign cand_addr = from_replay ? replay_addr : head_addr;
  assign cand_mask = from_replay ? replay_mask : head_mask;
  assign cand_req = from_replay ? replay_req : head_req;
  assign cand_txn = from_replay ? replay_txn : head_txn;
  assign cand_htxn = from_replay ? replay_htxn : head_htxn;
  assign cand_half = !from_replay && head_half;

  // Mark the forwards that the L2 may answer without data after a PutM of
  // their line, so that they can be answered from the write-back copy
  assign cand_claim = (cand_type == `BBL_FWD_REQ_S) || (cand_type == `BBL_FWD_REQ_O) ||
      (cand_type == `BBL_FWD_REQ_ODATA) || (cand_type == `BBL_FWD_RVK_O) ||
      ((cand_type == `BBL_FWD_REQ_V) && !from_replay && head_from_home);

  // Lend the lookup to the copy search, which holds the decode for that cycle
  assign lookup_addr = look_reg ? ans_addr : cand_addr;

  // Decide the action
  always @* begin
    dec_stall      = 1'b0;
    dec_need_stage = 1'b0;
    dec_l2         = 1'b0;
    dec_ack        = 1'b0;
    dec_nack       = 1'b0;
    dec_copy       = 1'b0;
    dec_set_inv    = 1'b0;
    dec_defer      = 1'b0;
    dec_wb_ack     = 1'b0;
    dec_disown     = 1'b0;

    case (cand_type)
      `BBL_FWD_REQ_S: dec_l2_type = L2_FWD_GETS;
      `BBL_FWD_REQ_O: dec_l2_type = L2_FWD_GETM;
      `BBL_FWD_REQ_ODATA: dec_l2_type = L2_FWD_GETM;
      `BBL_FWD_REQ_V: dec_l2_type = L2_FWD_GETV;
      default: dec_l2_type = L2_FWD_INV;
    endcase

    if (from_replay) begin
      dec_need_stage = 1'b1;
      dec_l2         = 1'b1;
    end else if (lookup_busy) begin
      dec_stall = 1'b1;
    end else begin
      case (cand_type)
        `BBL_FWD_INV: begin
          dec_need_stage = 1'b1;
          dec_ack        = 1'b1;
          if (!lookup_hit) begin
            dec_l2 = 1'b1;
          end else if (lookup_gets) begin
            dec_set_inv = 1'b1;
          end else if (lookup_getm) begin
            // The home sends this upgrade's data only after the ack, and the
            // ack is sent only after the L2 took the FwdInv, so the L2 always
            // sees the FwdInv before the data.
            dec_l2 = 1'b1;
          end
        end
        `BBL_FWD_WB_ACK: begin
          dec_wb_ack = lookup_wb;
        end
        `BBL_FWD_WTFWD: begin
          if (cand_half || !(|cand_mask[MASK_W-1:HALF_WORDS])) begin
            dec_need_stage = 1'b1;
            dec_nack       = 1'b1;
          end
        end
        `BBL_FWD_REQ_V: begin
          dec_need_stage = 1'b1;
          if (!lookup_hit) begin
            dec_l2 = 1'b1;
          end else if (lookup_wb && lookup_owned && head_from_home) begin
            // A predicted read may arrive after the home took the write-back
            // and a newer write, so only the home's own FwdReqV uses the copy.
            dec_copy = 1'b1;
          end else begin
            dec_nack = 1'b1;
          end
        end
        `BBL_FWD_REQ_S, `BBL_FWD_REQ_O, `BBL_FWD_REQ_ODATA, `BBL_FWD_RVK_O: begin
          if (!lookup_hit) begin
            dec_need_stage = 1'b1;
            dec_l2         = 1'b1;
          end else if (lookup_gets || lookup_getm) begin
            // One slot per entry is enough. The home sends at most one owner
            // forward per word of a pending request, and a cluster's request
            // covers the whole line.
            dec_stall = lookup_deferred;
            dec_defer = !lookup_deferred;
          end else begin
            dec_need_stage = 1'b1;
            dec_copy       = 1'b1;
            dec_disown     = 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign dec_fire = cand_valid && !dec_stall && (!dec_need_stage || stage_free) && !look_reg;
  assign fifo_m_ready = dec_fire && !from_replay;
  assign fwd_freed = fifo_m_valid && fifo_m_ready;
  assign replay_take = dec_fire && from_replay;

  assign act_set_inv = dec_fire && dec_set_inv;
  assign act_defer = dec_fire && dec_defer;
  assign act_wb_ack = dec_fire && dec_wb_ack;
  assign act_disown = dec_fire && dec_disown;
  assign act_idx = lookup_idx;
  assign act_type = cand_type;
  assign act_mask = cand_mask;
  assign act_req = cand_req;
  assign act_txn = cand_txn;
  assign act_htxn = cand_htxn;

  // Dispatch stage
  assign l2_fire = m_l2fwd_valid && m_l2fwd_ready;
  assign stage_leave = (l2_fire && !stage_direct_reg) || take_stage;
  assign stage_free = !stage_valid_reg || stage_leave;

  always @* begin
    stage_valid_next = stage_valid_reg;
    stage_l2_next    = stage_l2_reg;
    if (dec_fire && dec_need_stage) begin
      stage_valid_next = 1'b1;
      stage_l2_next    = dec_l2;
    end else if (stage_leave) begin
      stage_valid_next = 1'b0;
      stage_l2_next    = 1'b0;
    end else if (l2_fire) begin
      stage_l2_next = 1'b0;
    end
  end

  // Register the forward valid from next cycle's stage and answer room
  assign ans_count_next = ans_count + {{(ANS_COUNT_W - 1) {1'b0}}, l2_fire} -
      {{(ANS_COUNT_W - 1) {1'b0}}, ans_pop};

  always @(posedge clk) begin
    if (rst) begin
      stage_valid_reg <= 1'b0;
      stage_l2_reg    <= 1'b0;
      l2fwd_valid_reg <= 1'b0;
    end else begin
      stage_valid_reg <= stage_valid_next;
      stage_l2_reg    <= stage_l2_next;
      l2fwd_valid_reg <= stage_valid_next && stage_l2_next && (ans_count_next != ANS_FULL);
    end
  end

  always @(posedge clk) begin
    if (dec_fire && dec_need_stage) begin
      stage_direct_reg  <= dec_ack || dec_nack || dec_copy;
      stage_ack_reg     <= dec_ack;
      stage_nack_reg    <= dec_nack;
      stage_copy_reg    <= dec_copy;
      stage_claim_reg   <= dec_l2 && cand_claim;
      stage_l2_type_reg <= dec_l2_type;
      stage_idx_reg     <= lookup_idx;
      stage_type_reg    <= cand_type;
      stage_addr_reg    <= cand_addr;
      stage_mask_reg    <= cand_mask;
      stage_req_reg     <= cand_req;
      stage_txn_reg     <= cand_txn;
      stage_htxn_reg    <= cand_htxn;
    end
  end

  assign m_l2fwd_valid = l2fwd_valid_reg;
  assign m_l2fwd_type = stage_l2_type_reg;
  assign m_l2fwd_addr = stage_addr_reg;

  // Answer queue
  assign ans_s_data = {
    stage_ack_reg,
    stage_claim_reg,
    stage_type_reg,
    stage_addr_reg,
    stage_mask_reg,
    stage_req_reg,
    stage_txn_reg,
    stage_htxn_reg
  };

  bbl_fifo #(
      .WIDTH(ANS_W),
      .DEPTH(ANSWERS)
  ) u_answers (
      .clk    (clk),
      .rst    (rst),
      .s_valid(l2_fire),
      .s_data (ans_s_data),
      .s_ready(ans_s_ready),
      .m_valid(ans_m_valid),
      .m_data (ans_m_data),
      .m_ready(ans_pop),
      .count  (ans_count)
  );

  // Take L2 answers into a two-entry skid stage behind the registered ready,
  // which rises while an answer is owed. The queue entry leaves with its
  // answer, so the queue counts only forwards that the L2 still holds.
  assign ans_pop = s_l2ans_valid && s_l2ans_ready;
  assign answer_owed = (ans_count_next != {ANS_COUNT_W{1'b0}});

  bbl_mesi_tu_skid #(
      .WIDTH (TAKEN_W),
      .BYPASS(1)
  ) u_taken (
      .clk        (clk),
      .rst        (rst),
      .admit      (answer_owed),
      .s_valid    (s_l2ans_valid),
      .s_ready    (s_l2ans_ready),
      .s_data     ({ans_m_data, s_l2ans_data, s_l2ans_poison, s_l2ans_has_data}),
      .m_valid    (ans_valid),
      .m_ready    (ans_use),
      .m_data     (taken_head),
      .spare_valid(taken_spare_valid),
      .spare_data (taken_spare),
      .empty      (ans_empty)
  );

  assign {ans_discard, ans_claim, ans_type, ans_addr, ans_mask, ans_req, ans_txn, ans_htxn,
          ans_data, ans_poison, ans_has_data} = taken_head;

  // An answer without data to a marked forward waits at the head of the
  // answer stage while the MSHR is searched for a write-back entry of its
  // line. The L2 gave the line up with a PutM, and the copy holds its words.
  assign ans_find = ans_claim && !ans_has_data;
  assign ans_copy = found_valid_reg && found_reg;

  // Search again when the PutM of the line left the request stage for an entry
  // during the search. A PutM that stayed in the stage gives its words from
  // there, because its entry may wait for a FwdWBAck behind this answer.
  assign ans_retry = found_valid_reg && !found_reg && lookup_putm;
  assign ans_stage = found_valid_reg && !found_reg && lookup_stage;
  assign look_next = ans_valid && ans_find && build_free && !look_reg &&
      (!found_valid_reg || ans_retry);

  always @(posedge clk) begin
    if (rst) begin
      look_reg        <= 1'b0;
      found_valid_reg <= 1'b0;
    end else begin
      look_reg <= look_next;
      if (look_reg) begin
        found_valid_reg <= 1'b1;
      end else if (take_ans || ans_retry) begin
        found_valid_reg <= 1'b0;
      end
    end
  end

  // Register the answer's line for the request stage search, which keeps the
  // compare off the lookup port
  always @(posedge clk) begin
    search_addr_reg <= ans_addr;
  end

  assign search_addr = search_addr_reg;

  // Take only an entry that still owns the words. The MSHR keeps such an
  // entry until the marked forwards before its PutM have been answered.
  always @(posedge clk) begin
    if (look_reg) begin
      found_reg     <= lookup_hit && lookup_owned;
      found_idx_reg <= lookup_idx;
    end
  end

  // The answer to a FwdInv that only drops a Shared copy carries nothing, and
  // the ack has already gone, so it is dropped here
  assign ans_waiting = ans_valid && !ans_discard;
  assign ans_use = ans_discard || (build_free && (!ans_find || (found_valid_reg && !ans_retry)));
  assign take_ans = ans_waiting && build_free && (!ans_find || (found_valid_reg && !ans_retry));
  assign take_stage = build_free && !ans_waiting && stage_valid_reg && !stage_l2_reg &&
      stage_direct_reg;
  assign build_load = take_ans || take_stage;

  // A found answer is at the head and the builder is free, so it loads in
  // this cycle. The read is decoded from flops to keep it off the L2 inputs.
  assign copy_rd_en = (take_stage && stage_copy_reg) || (ans_copy && build_free);
  assign copy_rd_idx = found_valid_reg ? found_idx_reg : stage_idx_reg;
  assign copy_disown = ans_copy && (ans_type != `BBL_FWD_REQ_V);
  assign stage_disown = found_valid_reg && !found_reg && (ans_type != `BBL_FWD_REQ_V);

  // Count the marked forwards handed toward the L2 and those answered
  always @(posedge clk) begin
    if (rst) begin
      claim_issued_reg  <= {CLAIM_W{1'b0}};
      claim_settled_reg <= {CLAIM_W{1'b0}};
    end else begin
      if (dec_fire && dec_l2 && cand_claim) begin
        claim_issued_reg <= claim_issued_reg + 1'b1;
      end
      if (take_ans && ans_claim) begin
        claim_settled_reg <= claim_settled_reg + 1'b1;
      end
    end
  end

  assign claim_issued = claim_issued_reg;
  assign claim_settled = claim_settled_reg;

  // Keep the copied entry in its window until the copy is read
  assign copy_held = stage_valid_reg && stage_copy_reg;
  assign copy_held_idx = stage_idx_reg;

  // Plan the answer messages
  always @* begin
    load_type       = take_ans ? ans_type : stage_type_reg;
    load_mask       = take_ans ? ans_mask : stage_mask_reg;
    load_req_valid  = 1'b0;
    load_req_type   = `BBL_RSP_NACK;
    load_req_data   = 1'b0;
    load_home_valid = 1'b0;
    load_home_type  = `BBL_RSP_RVK_O;
    load_home_mask  = MASK_FULL;
    load_poison     = (take_ans && ans_has_data) ? ans_poison :
        (take_ans && ans_stage) ? stage_poison : {MASK_W{1'b0}};

    if (!take_ans && stage_ack_reg) begin
      load_home_valid = 1'b1;
      load_home_type  = `BBL_RSP_INV_ACK;
      load_home_mask  = load_mask;
    end else if (!take_ans && stage_nack_reg) begin
      load_req_valid = 1'b1;
    end else if (load_type == `BBL_FWD_REQ_V) begin
      load_req_valid = 1'b1;
      if (!take_ans || ans_has_data || ans_copy || ans_stage) begin
        load_req_type = `BBL_RSP_V;
        load_req_data = 1'b1;
      end
    end else begin
      // An owner forward that finds neither an M copy nor a write-back copy
      // is a protocol error. Its words are answered poisoned so that the home
      // still retires it.
      if (take_ans && !ans_has_data && !ans_copy && !ans_stage) begin
        load_poison = MASK_FULL;
      end
      case (load_type)
        `BBL_FWD_REQ_S: begin
          load_req_valid  = 1'b1;
          load_req_type   = `BBL_RSP_S;
          load_req_data   = 1'b1;
          load_home_valid = 1'b1;
        end
        `BBL_FWD_REQ_O: begin
          load_req_valid  = 1'b1;
          load_req_type   = `BBL_RSP_O;
          load_home_valid = (load_mask != MASK_FULL);
          load_home_mask  = ~load_mask;
        end
        `BBL_FWD_REQ_ODATA: begin
          load_req_valid  = 1'b1;
          load_req_type   = `BBL_RSP_ODATA;
          load_req_data   = 1'b1;
          load_home_valid = (load_mask != MASK_FULL);
          load_home_mask  = ~load_mask;
        end
        default: begin
          load_home_valid = 1'b1;
        end
      endcase
    end

    // One flit per half touched by a data message, one flit otherwise
    load_pend[0] = load_req_valid && (!load_req_data || (|load_mask[HALF_WORDS-1:0]));
    load_pend[1] = load_req_valid && load_req_data && (|load_mask[MASK_W-1:HALF_WORDS]);
    load_pend[2] = load_home_valid && ((load_home_type == `BBL_RSP_INV_ACK) ||
        (|load_home_mask[HALF_WORDS-1:0]));
    load_pend[3] = load_home_valid && (load_home_type == `BBL_RSP_RVK_O) &&
        (|load_home_mask[MASK_W-1:HALF_WORDS]);
  end

  // Response builder
  assign build_free = (pend_reg == 4'd0) && !wait_data_reg;

  always @* begin
    if (pend_reg[0]) begin
      flit_sel = 2'd0;
    end else if (pend_reg[1]) begin
      flit_sel = 2'd1;
    end else if (pend_reg[2]) begin
      flit_sel = 2'd2;
    end else begin
      flit_sel = 2'd3;
    end
  end

  assign flit_home   = flit_sel[1];
  assign flit_half   = flit_sel[0];
  assign flit_data   = flit_home ? home_data_reg : req_data_reg;
  assign flit_mask   = flit_home ? home_mask_reg : req_mask_reg;
  assign m_rsp_valid = (pend_reg != 4'd0) && !wait_data_reg;
  assign flit_sent   = m_rsp_valid && m_rsp_ready;

  always @* begin
    pend_next      = pend_reg;
    wait_data_next = 1'b0;
    if (build_load) begin
      pend_next      = load_pend;
      wait_data_next = copy_rd_en;
    end else if (flit_sent) begin
      pend_next[flit_sel] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pend_reg      <= 4'd0;
      wait_data_reg <= 1'b0;
    end else begin
      pend_reg      <= pend_next;
      wait_data_reg <= wait_data_next;
    end
  end

  always @(posedge clk) begin
    if (build_load) begin
      req_type_reg   <= load_req_type;
      req_mask_reg   <= load_mask;
      req_data_reg   <= load_req_data;
      home_type_reg  <= load_home_type;
      home_mask_reg  <= load_home_mask;
      home_data_reg  <= (load_home_type == `BBL_RSP_RVK_O);
      build_addr_reg <= take_ans ? ans_addr : stage_addr_reg;
      build_req_reg  <= take_ans ? ans_req : stage_req_reg;
      build_txn_reg  <= take_ans ? ans_txn : stage_txn_reg;
      build_htxn_reg <= take_ans ? ans_htxn : stage_htxn_reg;
      poison_reg     <= load_poison;
      if (take_ans) begin
        line_reg <= ans_stage ? stage_data : ans_data;
      end
    end else if (wait_data_reg) begin
      line_reg   <= copy_data;
      poison_reg <= copy_poison;
    end
  end

  // Assemble the flit
  always @* begin
    m_rsp_flit = {`BBL_HALF_FLIT_W{1'b0}};
    m_rsp_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] = flit_home ? home_type_reg : req_type_reg;
    m_rsp_flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB] = {1'b0, agent_id};
    if (flit_home) begin
      m_rsp_flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB] = {
        1'b1,
        {(`BBL_NODE_W - 1 - `BBL_SLICE_W) {1'b0}},
        build_addr_reg[`BBL_SLICE_LSB+:`BBL_SLICE_W]
      };
    end else begin
      m_rsp_flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB] = {1'b0, build_req_reg};
    end
    m_rsp_flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB] = build_addr_reg;
    m_rsp_flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB] = flit_mask;
    m_rsp_flit[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB] = build_req_reg;
    m_rsp_flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB] = build_txn_reg;
    m_rsp_flit[`BBL_HDR_HTXN_MSB:`BBL_HDR_HTXN_LSB] = build_htxn_reg;
    m_rsp_flit[`BBL_HDR_HALF_BIT] = flit_half;
    if (flit_data) begin
      m_rsp_flit[`BBL_FLIT_DATA_MSB:`BBL_FLIT_DATA_LSB] = line_reg[flit_half*HALF_W+:HALF_W];
      m_rsp_flit[`BBL_FLIT_POISON_MSB:`BBL_FLIT_POISON_LSB] =
          poison_reg[flit_half*HALF_WORDS+:HALF_WORDS] & flit_mask[flit_half*HALF_WORDS+:HALF_WORDS];
    end
  end

  assign idle = !fifo_m_valid && !stage_valid_reg && !ans_m_valid && ans_empty && build_free;

endmodule
