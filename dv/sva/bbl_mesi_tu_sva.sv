// MESI translation unit checker

`include "bbl_defs.vh"

module bbl_mesi_tu_sva #(
    parameter int ENTRIES = 8,
    parameter int IDX_W = 3,
    parameter int REQ_CREDIT_W = 4,
    parameter int RSP_CREDIT_W = 3,
    parameter int CLAIM_W = 4,
    parameter int DEFER_W = `BBL_MSG_W + `BBL_MASK_W + `BBL_AGENT_W + `BBL_TXN_W + `BBL_TSB_IDX_W
) (
    input logic                                clk,
    input logic                                rst_in,
    input logic                                m_req_valid,
    input logic [         `BBL_REQ_FLIT_W-1:0] m_req_flit,
    input logic                                m_req_tx_ready,
    input logic                                m_req_rx_ready,
    input logic                                s_fwd_valid,
    input logic [        `BBL_HALF_FLIT_W-1:0] s_fwd_flit,
    input logic                                s_fwd_tx_ready,
    input logic                                s_fwd_rx_ready,
    input logic                                s_rsp_valid,
    input logic [        `BBL_HALF_FLIT_W-1:0] s_rsp_flit,
    input logic                                s_rsp_tx_ready,
    input logic                                s_rsp_rx_ready,
    input logic                                m_rsp_valid,
    input logic [        `BBL_HALF_FLIT_W-1:0] m_rsp_flit,
    input logic                                m_rsp_tx_ready,
    input logic                                m_rsp_rx_ready,
    input logic                                s_l2req_valid,
    input logic                                s_l2req_ready,
    input logic [                         1:0] s_l2req_type,
    input logic [        `BBL_LINE_ADDR_W-1:0] s_l2req_addr,
    input logic                                m_l2rsp_valid,
    input logic                                m_l2rsp_ready,
    input logic [                         1:0] m_l2rsp_type,
    input logic [        `BBL_LINE_ADDR_W-1:0] m_l2rsp_addr,
    input logic [             `BBL_LINE_W-1:0] m_l2rsp_data,
    input logic [             `BBL_MASK_W-1:0] m_l2rsp_poison,
    input logic                                m_l2rsp_inv,
    input logic                                m_l2fwd_valid,
    input logic                                m_l2fwd_ready,
    input logic [                         1:0] m_l2fwd_type,
    input logic [        `BBL_LINE_ADDR_W-1:0] m_l2fwd_addr,
    input logic                                s_l2ans_valid,
    input logic                                s_l2ans_ready,
    input logic                                quiesce_ack,
    input logic                                fifo_ready,
    input logic [            REQ_CREDIT_W-1:0] req_credits,
    input logic [            RSP_CREDIT_W-1:0] rsp_credits,
    input logic [               ENTRIES*3-1:0] state_flat,
    input logic [ENTRIES*`BBL_LINE_ADDR_W-1:0] addr_flat,
    input logic                                act_defer,
    input logic [                   IDX_W-1:0] act_idx,
    input logic [                 DEFER_W-1:0] act_fields,
    input logic                                replay_valid,
    input logic [                   IDX_W-1:0] replay_idx,
    input logic [                 DEFER_W-1:0] replay_fields,
    input logic                                act_wb_ack,
    input logic                                copy_rd_en,
    input logic [                   IDX_W-1:0] copy_rd_idx,
    input logic [                 ENTRIES-1:0] lookup_match,
    input logic                                lookup_getm,
    input logic                                lookup_deferred,
    input logic                                fwd_freed,
    input logic [              `BBL_MSG_W-1:0] head_type,
    input logic                                answers_pending,
    input logic                                ans_take,
    input logic [              `BBL_MSG_W-1:0] ans_type,
    input logic [        `BBL_LINE_ADDR_W-1:0] ans_addr,
    input logic                                ans_has_data,
    input logic                                ans_stage,
    input logic                                stage_head_valid,
    input logic [                         1:0] stage_head_type,
    input logic [        `BBL_LINE_ADDR_W-1:0] stage_head_addr,
    input logic                                stage_spare_valid,
    input logic [                         1:0] stage_spare_type,
    input logic [        `BBL_LINE_ADDR_W-1:0] stage_spare_addr,
    input logic                                stage_from_port,
    input logic                                stage_from_head,
    input logic                                alloc_fire,
    input logic                                alloc_putm,
    input logic [                   IDX_W-1:0] alloc_idx,
    input logic [        `BBL_LINE_ADDR_W-1:0] alloc_addr,
    input logic [                 ENTRIES-1:0] owned_flat,
    input logic [                 CLAIM_W-1:0] claim_issued,
    input logic [                 CLAIM_W-1:0] claim_settled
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

  localparam logic [2:0] ST_FREE = 3'd0;
  localparam logic [2:0] ST_WAIT = 3'd1;
  localparam logic [2:0] ST_WB = 3'd5;
  localparam logic [2:0] ST_WBACK = 3'd6;
  localparam logic [1:0] L2_DATA = 2'd0;
  localparam int ADDR_W = `BBL_LINE_ADDR_W;

  function automatic logic [2:0] state_of(input int entry);
    return state_flat[entry*3+:3];
  endfunction

  function automatic logic [ADDR_W-1:0] addr_of(input int entry);
    return addr_flat[entry*ADDR_W+:ADDR_W];
  endfunction

  function automatic logic [`BBL_NODE_W-1:0] home_of(input logic [ADDR_W-1:0] addr);
    return {1'b1, {(`BBL_NODE_W - 1 - `BBL_SLICE_W) {1'b0}}, addr[`BBL_SLICE_LSB+:`BBL_SLICE_W]};
  endfunction

  // Header fields
  logic [ `BBL_MSG_W-1:0] req_type;
  logic [`BBL_MASK_W-1:0] req_mask;
  logic [     ADDR_W-1:0] req_addr;
  logic [`BBL_NODE_W-1:0] req_dst;
  logic [ `BBL_TXN_W-1:0] req_txn;
  logic [ `BBL_MSG_W-1:0] rsp_in_type;
  logic [ `BBL_TXN_W-1:0] rsp_in_txn;
  logic [ `BBL_MSG_W-1:0] rsp_out_type;
  logic [`BBL_NODE_W-1:0] rsp_out_dst;
  logic [`BBL_MASK_W-1:0] rsp_out_mask;
  logic                   rsp_out_half;
  logic                   rsp_out_has_data;

  assign req_type = m_req_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB];
  assign req_mask = m_req_flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB];
  assign req_addr = m_req_flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB];
  assign req_dst = m_req_flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB];
  assign req_txn = m_req_flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB];
  assign rsp_in_type = s_rsp_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB];
  assign rsp_in_txn = s_rsp_flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB];
  assign rsp_out_type = m_rsp_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB];
  assign rsp_out_dst = m_rsp_flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB];
  assign rsp_out_mask = m_rsp_flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB];
  assign rsp_out_half = m_rsp_flit[`BBL_HDR_HALF_BIT];
  assign rsp_out_has_data = (rsp_out_type == `BBL_RSP_S) || (rsp_out_type == `BBL_RSP_ODATA) ||
      (rsp_out_type == `BBL_RSP_V) || (rsp_out_type == `BBL_RSP_RVK_O);

  // Quiet from the cycle after reset
  reset_quiet :
  assert property (@(posedge clk) disable iff (!reset_seen) rst_in |=> !m_req_valid && !m_rsp_valid && !m_l2rsp_valid &&
      !m_l2fwd_valid && !s_l2req_ready && !s_l2ans_ready && !quiesce_ack && !m_req_tx_ready &&
      !m_rsp_tx_ready && !s_fwd_rx_ready && !s_rsp_rx_ready);

  // L2 channels hold until taken
  l2rsp_hold :
  assert property (@(posedge clk) disable iff (rst) m_l2rsp_valid && !m_l2rsp_ready |=>
      m_l2rsp_valid && $stable(
      {m_l2rsp_type, m_l2rsp_addr, m_l2rsp_data, m_l2rsp_poison, m_l2rsp_inv}
  ));

  l2fwd_hold :
  assert property (@(posedge clk) disable iff (rst) m_l2fwd_valid && !m_l2fwd_ready |=>
      m_l2fwd_valid && $stable(
      {m_l2fwd_type, m_l2fwd_addr}
  ));

  l2rsp_inv_on_data :
  assert property (@(posedge clk) disable iff (rst) m_l2rsp_valid && m_l2rsp_inv |->
      m_l2rsp_type == L2_DATA);

  l2ans_expected :
  assert property (@(posedge clk) disable iff (rst) s_l2ans_valid |-> answers_pending);

  // A flit is sent only while the own level is high and the partner level
  // was high a cycle before, and arrives at most two cycles after it falls
  req_link_up :
  assert property (@(posedge clk) disable iff (!reset_seen)
      m_req_valid |-> m_req_tx_ready && $past(m_req_rx_ready));

  rsp_out_link_up :
  assert property (@(posedge clk) disable iff (!reset_seen)
      m_rsp_valid |-> m_rsp_tx_ready && $past(m_rsp_rx_ready));

  fwd_in_link_up :
  assert property (@(posedge clk) disable iff (!reset_seen)
      s_fwd_valid |-> s_fwd_tx_ready && $past(s_fwd_rx_ready, 2));

  rsp_in_link_up :
  assert property (@(posedge clk) disable iff (!reset_seen)
      s_rsp_valid |-> s_rsp_tx_ready && $past(s_rsp_rx_ready, 2));

  fwd_fifo_room :
  assert property (@(posedge clk) disable iff (rst) s_fwd_valid |-> fifo_ready);

  req_credit_bound :
  assert property (@(posedge clk) disable iff (rst) req_credits <= `BBL_REQ_POOL_CREDITS);

  rsp_credit_bound :
  assert property (@(posedge clk) disable iff (rst) rsp_credits <= `BBL_RSP_CREDITS);

  // Requests are whole-line, homed and tagged by entry
  req_format :
  assert property (@(posedge clk) disable iff (rst) m_req_valid |->
      (req_mask == {`BBL_MASK_W{1'b1}}) && (req_dst == home_of(
      req_addr
  )) && (req_txn < ENTRIES) && ((req_type == `BBL_REQ_S) || (req_type == `BBL_REQ_ODATA) ||
                                (req_type == `BBL_REQ_WB)) && (state_of(
      req_txn
  ) == ST_FREE));

  // Responses land in a waiting entry
  rsp_names_entry :
  assert property (@(posedge clk) disable iff (rst) s_rsp_valid |-> (rsp_in_txn < ENTRIES) &&
      ((state_of(
      rsp_in_txn
  ) == ST_WAIT) || ((state_of(
      rsp_in_txn
  ) == ST_WB) && (rsp_in_type == `BBL_RSP_ERR))));

  rsp_type_expected :
  assert property (@(posedge clk) disable iff (rst) s_rsp_valid |->
      (rsp_in_type == `BBL_RSP_S) || (rsp_in_type == `BBL_RSP_ODATA) ||
      (rsp_in_type == `BBL_RSP_O) || (rsp_in_type == `BBL_RSP_ERR));

  // One entry per line
  always_comb begin
    if (!rst) begin
      for (int first = 0; first < ENTRIES; first++) begin
        for (int second = first + 1; second < ENTRIES; second++) begin
          entry_lines_distinct :
          assert (state_of(
              first
          ) == ST_FREE || state_of(
              second
          ) == ST_FREE || addr_of(
              first
          ) != addr_of(
              second
          ));
        end
      end
    end
  end

  // At most one live entry holds a line, so the lookup results can be an
  // AND-OR of the match with each entry's flags
  lookup_match_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(lookup_match));

  // Deferred forwards wait only on an ownership request, one per entry
  defer_on_getm :
  assert property (@(posedge clk) disable iff (rst) act_defer |-> lookup_getm && !lookup_deferred);

  // Replayed fields are those deferred in the entry
  logic [DEFER_W-1:0] deferred_reg[ENTRIES];

  always_ff @(posedge clk) begin
    if (!rst && act_defer) deferred_reg[act_idx] <= act_fields;
  end

  replay_fields_kept :
  assert property (@(posedge clk) disable iff (rst) replay_valid |->
      replay_fields == deferred_reg[replay_idx]);

  // A copy reads an entry that is still in its write-back window
  copy_reads_window :
  assert property (@(posedge clk) disable iff (rst) copy_rd_en |-> (state_of(
      copy_rd_idx
  ) == ST_WB) || (state_of(
      copy_rd_idx
  ) == ST_WBACK));

  // An owner forward that the L2 answers without data while its line is in a
  // write-back entry, a PutM of the request stage or a PutM at the port takes
  // its words from that copy, never poisoned
  logic ans_owner;
  logic ans_window;
  logic ans_staged;
  logic ans_at_port;
  logic ans_at_head;
  logic ans_at_spare;

  assign ans_owner = (ans_type == `BBL_FWD_REQ_S) || (ans_type == `BBL_FWD_REQ_O) ||
      (ans_type == `BBL_FWD_REQ_ODATA) || (ans_type == `BBL_FWD_RVK_O);

  always_comb begin
    ans_window = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (((state_of(entry) == ST_WB) || (state_of(entry) == ST_WBACK)) &&
          (addr_of(entry) == ans_addr)) begin
        ans_window = 1'b1;
      end
    end
  end

  assign ans_at_port = s_l2req_valid && (s_l2req_type == 2'(`BBL_L2_PUTM)) &&
      (s_l2req_addr == ans_addr);
  assign ans_at_head = stage_head_valid && (stage_head_type == 2'(`BBL_L2_PUTM)) &&
      (stage_head_addr == ans_addr);
  assign ans_at_spare = stage_spare_valid && (stage_spare_type == 2'(`BBL_L2_PUTM)) &&
      (stage_spare_addr == ans_addr);
  assign ans_staged = ans_at_port || ans_at_head || ans_at_spare;

  window_answer_from_copy :
  assert property (@(posedge clk) disable iff (rst) ans_take && ans_owner && !ans_has_data &&
      (ans_window || ans_staged) |-> copy_rd_en || ans_stage);

  // The stage copy is read in the cycle after the search, so the answer must
  // load in that cycle
  stage_copy_taken :
  assert property (@(posedge clk) disable iff (rst) ans_stage |-> ans_take);

  // The stage copy is taken from where the PutM of the line is in that cycle:
  // the port, which the L2 keeps presenting until it is taken, or the head or
  // spare entry of the request stage
  stage_copy_source :
  assert property (@(posedge clk) disable iff (rst) ans_stage |->
      (stage_from_port ? ans_at_port : stage_from_head ? ans_at_head : ans_at_spare));

  // An owner answer that takes a PutM's words from the port or the stage
  // gives them away, so the PutM's entry is allocated without ownership, and
  // no later answer takes them again. A PutM that gave nothing away is
  // allocated owned.
  logic                 gone_valid_reg;
  logic [ADDR_W-1:0]    gone_addr_reg;
  logic                 gone_now;
  logic                 alloc_gone;

  assign gone_now = ans_take && ans_stage && (ans_type != `BBL_FWD_REQ_V);
  assign alloc_gone = alloc_fire && alloc_putm &&
      ((gone_valid_reg && (alloc_addr == gone_addr_reg)) || (gone_now && (alloc_addr == ans_addr)));

  always_ff @(posedge clk) begin
    if (rst) begin
      gone_valid_reg <= 1'b0;
    end else if (gone_now && !alloc_gone) begin
      gone_valid_reg <= 1'b1;
      gone_addr_reg  <= ans_addr;
    end else if (alloc_gone) begin
      gone_valid_reg <= 1'b0;
    end
  end

  stage_copy_once :
  assert property (@(posedge clk) disable iff (rst) ans_stage |->
      !(gone_valid_reg && (gone_addr_reg == ans_addr)));

  putm_owned_unless_given :
  assert property (@(posedge clk) disable iff (rst) alloc_fire && alloc_putm |=>
      owned_flat[$past(alloc_idx)] == !$past(alloc_gone));

  // The marks of the write-back entries assume at most seven marked forwards
  // between the decode and the answer
  claim_bound :
  assert property (@(posedge clk) disable iff (rst) CLAIM_W'(claim_issued - claim_settled) <= 7);

  wb_ack_finds_window :
  assert property (@(posedge clk) disable iff (rst) fwd_freed && (head_type == `BBL_FWD_WB_ACK)
      |-> act_wb_ack);

  // Idle when acknowledged
  logic all_free;
  always_comb begin
    all_free = 1'b1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (state_of(entry) != ST_FREE) all_free = 1'b0;
    end
  end

  quiesce_idle :
  assert property (@(posedge clk) disable iff (rst) quiesce_ack |-> !s_fwd_rx_ready && all_free &&
      !m_l2fwd_valid && !m_l2rsp_valid && !m_rsp_valid && !m_req_valid && !s_l2req_ready);

  // Keep the two flits of a message together
  logic                   second_due_reg;
  logic [ `BBL_MSG_W-1:0] second_type_reg;
  logic [`BBL_NODE_W-1:0] second_dst_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      second_due_reg <= 1'b0;
    end else if (m_rsp_valid) begin
      second_due_reg  <= rsp_out_has_data && !rsp_out_half &&
          (|rsp_out_mask[`BBL_MASK_W-1:`BBL_HALF_WORDS]);
      second_type_reg <= rsp_out_type;
      second_dst_reg <= rsp_out_dst;
    end
  end

  rsp_second_half :
  assert property (@(posedge clk) disable iff (rst) m_rsp_valid && second_due_reg |->
      rsp_out_half && (rsp_out_type == second_type_reg) && (rsp_out_dst == second_dst_reg));

  // Poison marks only data words of the message, and only a ReqWB among requests
  logic [`BBL_HALF_WORDS-1:0] rsp_out_words;
  logic [`BBL_HALF_WORDS-1:0] rsp_out_poison;

  assign rsp_out_words = !rsp_out_has_data ? '0 :
      rsp_out_half ? rsp_out_mask[`BBL_MASK_W-1:`BBL_HALF_WORDS] :
      rsp_out_mask[`BBL_HALF_WORDS-1:0];
  assign rsp_out_poison = m_rsp_flit[`BBL_FLIT_POISON_MSB:`BBL_FLIT_POISON_LSB];

  rsp_poison_in_mask :
  assert property (@(posedge clk) disable iff (rst) m_rsp_valid |->
      (rsp_out_poison & ~rsp_out_words) == '0);

  req_poison_on_writeback :
  assert property (@(posedge clk) disable iff (rst) m_req_valid && (req_type != `BBL_REQ_WB) |->
      m_req_flit[`BBL_REQ_POISON_MSB:`BBL_REQ_POISON_LSB] == '0);

  l2rsp_poison_on_data :
  assert property (@(posedge clk) disable iff (rst) m_l2rsp_valid && (m_l2rsp_type != L2_DATA) |->
      m_l2rsp_poison == '0);

  rsp_first_half :
  assert property (@(posedge clk) disable iff (rst) m_rsp_valid && !second_due_reg &&
      rsp_out_half |-> rsp_out_has_data && !(|rsp_out_mask[`BBL_HALF_WORDS-1:0]));

endmodule

// Check the injection links at the send, a cycle before the flit leaves its
// output flop, where the flit still lines up with the entry state
bind bbl_mesi_tu bbl_mesi_tu_sva #(
    .ENTRIES     (ENTRIES),
    .IDX_W       (IDX_W),
    .REQ_CREDIT_W(REQ_CREDIT_W),
    .RSP_CREDIT_W(RSP_CREDIT_W),
    .CLAIM_W     (CLAIM_W)
) u_sva (
    .clk            (clk),
    .rst_in         (rst),
    .m_req_valid    (req_send),
    .m_req_flit     (req_flit),
    .m_req_tx_ready (m_req_tx_ready),
    .m_req_rx_ready (m_req_rx_ready),
    .s_fwd_valid    (s_fwd_valid),
    .s_fwd_flit     (s_fwd_flit),
    .s_fwd_tx_ready (s_fwd_tx_ready),
    .s_fwd_rx_ready (s_fwd_rx_ready),
    .s_rsp_valid    (s_rsp_valid),
    .s_rsp_flit     (s_rsp_flit),
    .s_rsp_tx_ready (s_rsp_tx_ready),
    .s_rsp_rx_ready (s_rsp_rx_ready),
    .m_rsp_valid    (rsp_send),
    .m_rsp_flit     (rsp_flit),
    .m_rsp_tx_ready (m_rsp_tx_ready),
    .m_rsp_rx_ready (m_rsp_rx_ready),
    .s_l2req_valid  (s_l2req_valid),
    .s_l2req_ready  (s_l2req_ready),
    .s_l2req_type   (s_l2req_type),
    .s_l2req_addr   (s_l2req_addr),
    .m_l2rsp_valid  (m_l2rsp_valid),
    .m_l2rsp_ready  (m_l2rsp_ready),
    .m_l2rsp_type   (m_l2rsp_type),
    .m_l2rsp_addr   (m_l2rsp_addr),
    .m_l2rsp_data   (m_l2rsp_data),
    .m_l2rsp_poison (m_l2rsp_poison),
    .m_l2rsp_inv    (m_l2rsp_inv),
    .m_l2fwd_valid  (m_l2fwd_valid),
    .m_l2fwd_ready  (m_l2fwd_ready),
    .m_l2fwd_type   (m_l2fwd_type),
    .m_l2fwd_addr   (m_l2fwd_addr),
    .s_l2ans_valid  (s_l2ans_valid),
    .s_l2ans_ready  (s_l2ans_ready),
    .quiesce_ack    (quiesce_ack),
    .fifo_ready     (fifo_ready),
    .req_credits    (req_credits),
    .rsp_credits    (rsp_credits),
    .state_flat     (state_flat),
    .addr_flat      (addr_flat),
    .act_defer      (act_defer),
    .act_idx        (act_idx),
    .act_fields     ({act_type, act_mask, act_req, act_txn, act_htxn}),
    .replay_valid   (replay_valid),
    .replay_idx     (replay_idx),
    .replay_fields  ({replay_type, replay_mask, replay_req, replay_txn, replay_htxn}),
    .act_wb_ack     (act_wb_ack),
    .copy_rd_en     (copy_rd_en),
    .copy_rd_idx    (copy_rd_idx),
    .lookup_match   (u_mshr.lookup_match),
    .lookup_getm    (lookup_getm),
    .lookup_deferred(lookup_deferred),
    .fwd_freed      (fwd_freed),
    .head_type      (u_fwd.head_type),
    .answers_pending(u_fwd.ans_m_valid),
    .ans_take       (u_fwd.take_ans),
    .ans_type       (u_fwd.ans_type),
    .ans_addr       (u_fwd.ans_addr),
    .ans_has_data   (u_fwd.ans_has_data),
    .ans_stage      (u_fwd.ans_stage),
    .stage_head_valid (u_mshr.req_valid),
    .stage_head_type  (u_mshr.req_type),
    .stage_head_addr  (u_mshr.req_addr),
    .stage_spare_valid(u_mshr.spare_valid),
    .stage_spare_type (u_mshr.spare_type),
    .stage_spare_addr (u_mshr.spare_addr),
    .stage_from_port  (u_mshr.stage_port_reg),
    .stage_from_head  (u_mshr.stage_head_reg),
    .alloc_fire       (u_mshr.alloc_fire),
    .alloc_putm       (u_mshr.req_is_putm),
    .alloc_idx        (u_mshr.alloc_idx),
    .alloc_addr       (u_mshr.req_addr),
    .owned_flat       (u_mshr.owned_flat),
    .claim_issued   (claim_issued),
    .claim_settled  (claim_settled)
);
