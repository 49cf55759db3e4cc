// MESI translation unit MSHR

`include "bbl_defs.vh"

module bbl_mesi_tu_mshr #(
    parameter ENTRIES = 8,
    parameter IDX_W   = 3,
    parameter CLAIM_W = 4
) (
    input wire                    clk,
    input wire                    rst,
    input wire [`BBL_AGENT_W-1:0] agent_id,
    input wire                    hold_requests,

    input  wire                        s_l2req_valid,
    output wire                        s_l2req_ready,
    input  wire [                 1:0] s_l2req_type,
    input  wire [`BBL_LINE_ADDR_W-1:0] s_l2req_addr,
    input  wire [     `BBL_LINE_W-1:0] s_l2req_data,
    input  wire [     `BBL_MASK_W-1:0] s_l2req_poison,

    output wire                       m_req_valid,
    input  wire                       m_req_ready,
    output reg  [`BBL_REQ_FLIT_W-1:0] m_req_flit,

    input  wire                        s_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Routing fields are not needed once txn names the entry.
    input  wire [`BBL_HALF_FLIT_W-1:0] s_rsp_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                        rsp_freed,

    output wire                        m_l2rsp_valid,
    input  wire                        m_l2rsp_ready,
    output wire [                 1:0] m_l2rsp_type,
    output wire [`BBL_LINE_ADDR_W-1:0] m_l2rsp_addr,
    output wire [     `BBL_LINE_W-1:0] m_l2rsp_data,
    output wire [     `BBL_MASK_W-1:0] m_l2rsp_poison,
    output wire                        m_l2rsp_inv,

    input  wire [`BBL_LINE_ADDR_W-1:0] lookup_addr,
    output wire                        lookup_hit,
    output wire [           IDX_W-1:0] lookup_idx,
    output wire                        lookup_gets,
    output wire                        lookup_getm,
    output wire                        lookup_wb,
    output wire                        lookup_owned,
    output wire                        lookup_busy,
    output wire                        lookup_deferred,
    output wire                        lookup_putm,
    output wire                        lookup_stage,

    input wire                      act_set_inv,
    input wire                      act_defer,
    input wire                      act_wb_ack,
    input wire                      act_disown,
    input wire [         IDX_W-1:0] act_idx,
    input wire [    `BBL_MSG_W-1:0] act_type,
    input wire [   `BBL_MASK_W-1:0] act_mask,
    input wire [  `BBL_AGENT_W-1:0] act_req,
    input wire [    `BBL_TXN_W-1:0] act_txn,
    input wire [`BBL_TSB_IDX_W-1:0] act_htxn,

    output wire                        replay_valid,
    output wire [           IDX_W-1:0] replay_idx,
    output wire [`BBL_LINE_ADDR_W-1:0] replay_addr,
    output wire [      `BBL_MSG_W-1:0] replay_type,
    output wire [     `BBL_MASK_W-1:0] replay_mask,
    output wire [    `BBL_AGENT_W-1:0] replay_req,
    output wire [      `BBL_TXN_W-1:0] replay_txn,
    output wire [  `BBL_TSB_IDX_W-1:0] replay_htxn,
    input  wire                        replay_take,

    input  wire                   copy_rd_en,
    input  wire [      IDX_W-1:0] copy_rd_idx,
    input  wire                   copy_disown,
    output wire [`BBL_LINE_W-1:0] copy_data,
    output wire [`BBL_MASK_W-1:0] copy_poison,
    input  wire                   copy_held,
    input  wire [      IDX_W-1:0] copy_held_idx,
    input  wire [`BBL_LINE_ADDR_W-1:0] search_addr,
    output wire [`BBL_LINE_W-1:0] stage_data,
    output wire [`BBL_MASK_W-1:0] stage_poison,
    input  wire                   stage_disown,
    input  wire [    CLAIM_W-1:0] claim_issued,
    input  wire [    CLAIM_W-1:0] claim_settled,

    output wire [               ENTRIES*3-1:0] state_flat,
    output wire [ENTRIES*`BBL_LINE_ADDR_W-1:0] addr_flat,
    output wire                                empty,
    output wire                                idle
);

  // L2 channel encodings
  localparam [1:0] L2_GETS = `BBL_L2_GETS;
  localparam [1:0] L2_GETM = `BBL_L2_GETM;
  localparam [1:0] L2_PUTS = `BBL_L2_PUTS;
  localparam [1:0] L2_PUTM = `BBL_L2_PUTM;
  localparam [1:0] L2_DATA = `BBL_L2_DATA;
  localparam [1:0] L2_PUTACK = `BBL_L2_PUTACK;

  // Entry states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_FREE = 3'd0;
  localparam [STATE_W-1:0] ST_WAIT = 3'd1;
  localparam [STATE_W-1:0] ST_DONE = 3'd2;
  localparam [STATE_W-1:0] ST_HAND = 3'd3;
  localparam [STATE_W-1:0] ST_REPLAY = 3'd4;
  localparam [STATE_W-1:0] ST_WB = 3'd5;
  localparam [STATE_W-1:0] ST_WBACK = 3'd6;

  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_GETS = 2'd0;
  localparam [KIND_W-1:0] KIND_GETM = 2'd1;
  localparam [KIND_W-1:0] KIND_PUTM = 2'd2;

  localparam ADDR_W = `BBL_LINE_ADDR_W;
  localparam MASK_W = `BBL_MASK_W;
  localparam REQ_W = 2 + ADDR_W + `BBL_LINE_W + MASK_W;
  localparam HALF_WORDS = `BBL_HALF_WORDS;
  localparam DEF_W = `BBL_MSG_W + MASK_W + `BBL_AGENT_W + `BBL_TXN_W + `BBL_TSB_IDX_W;
  localparam [MASK_W-1:0] MASK_FULL = {MASK_W{1'b1}};
  localparam [MASK_W-1:0] MASK_LOW = {{HALF_WORDS{1'b0}}, {HALF_WORDS{1'b1}}};
  localparam [MASK_W-1:0] MASK_HIGH = {{HALF_WORDS{1'b1}}, {HALF_WORDS{1'b0}}};

  function [IDX_W-1:0] lowest;
    input [ENTRIES-1:0] bits;
    integer index;
    begin
      lowest = {IDX_W{1'b0}};
      for (index = ENTRIES - 1; index >= 0; index = index - 1) begin
        if (bits[index]) begin
          lowest = index[IDX_W-1:0];
        end
      end
    end
  endfunction

  function [IDX_W-1:0] onehot_index;
    input [ENTRIES-1:0] bits;
    integer index;
    begin
      onehot_index = {IDX_W{1'b0}};
      for (index = 0; index < ENTRIES; index = index + 1) begin
        onehot_index = onehot_index | (bits[index] ? index[IDX_W-1:0] : {IDX_W{1'b0}});
      end
    end
  endfunction

  // Request stage
  wire                      req_valid;
  wire [               1:0] req_type;
  wire [        ADDR_W-1:0] req_addr;
  wire [   `BBL_LINE_W-1:0] req_data;
  wire [        MASK_W-1:0] req_poison;
  wire                      spare_valid;
  wire [               1:0] spare_type;
  wire [        ADDR_W-1:0] spare_addr;
  wire [   `BBL_LINE_W-1:0] spare_data;
  wire [        MASK_W-1:0] spare_poison;

  // PutM copies at the port and in the request stage
  wire                      port_take;
  wire                      port_to_head;
  wire                      port_putm_hit;
  wire                      head_putm_hit;
  wire                      spare_putm_hit;
  wire                      stage_disown_set;
  wire                      port_disown;
  wire                      head_disown;
  wire                      spare_disown;
  reg                       port_disown_reg;
  reg                       head_disown_reg;
  reg                       spare_disown_reg;
  reg                       lookup_stage_reg;
  reg                       stage_port_reg;
  reg                       stage_head_reg;
  wire [   `BBL_LINE_W-1:0] held_data;
  wire [        MASK_W-1:0] held_poison;

  // Response sink stage
  reg                       sink_valid_reg;
  reg  [    `BBL_MSG_W-1:0] sink_type_reg;
  reg  [         IDX_W-1:0] sink_idx_reg;
  reg                       sink_half_reg;
  reg  [        MASK_W-1:0] sink_mask_reg;
  reg  [   `BBL_HALF_W-1:0] sink_data_reg;
  reg  [    HALF_WORDS-1:0] sink_poison_reg;

  // Handoff to the L2
  reg                       puts_pending_reg;
  reg  [        ADDR_W-1:0] puts_addr_reg;
  reg                       load_pending_reg;
  reg                       load_puts_reg;
  reg  [         IDX_W-1:0] load_idx_reg;
  reg                       out_valid_reg;
  reg                       out_puts_reg;
  reg  [         IDX_W-1:0] out_idx_reg;
  reg  [               1:0] out_type_reg;
  reg  [        ADDR_W-1:0] out_addr_reg;
  reg  [   `BBL_LINE_W-1:0] out_data_reg;
  reg  [        MASK_W-1:0] out_poison_reg;
  reg                       out_inv_reg;
  reg  [        MASK_W-1:0] copy_poison_reg;
  reg                       lookup_putm_reg;

  // Per-entry views
  wire [       ENTRIES-1:0] live;
  wire [       ENTRIES-1:0] free;
  wire [       ENTRIES-1:0] req_match;
  wire [       ENTRIES-1:0] lookup_match;
  wire [       ENTRIES-1:0] hand_ready;
  wire [       ENTRIES-1:0] gets_flags;
  wire [       ENTRIES-1:0] getm_flags;
  wire [       ENTRIES-1:0] wb_flags;
  wire [       ENTRIES-1:0] busy_flags;
  wire [       ENTRIES-1:0] replay_ready;
  wire [ENTRIES*KIND_W-1:0] kind_flat;
  wire [ENTRIES*MASK_W-1:0] poison_flat;
  wire [       ENTRIES-1:0] inv_flat;
  wire [       ENTRIES-1:0] owned_flat;
  wire [       ENTRIES-1:0] def_valid_flat;
  wire [       ENTRIES-1:0] replay_ready_next;
  wire [         IDX_W-1:0] replay_idx_next;

  // RAM ports
  wire                      ram_rd_en;
  wire [         IDX_W-1:0] ram_rd_addr;
  wire [   `BBL_LINE_W-1:0] ram_rd_data;
  wire                      ram_wr_en;
  wire [         IDX_W-1:0] ram_wr_addr;
  wire [   `BBL_LINE_W-1:0] ram_wr_data;
  wire [        MASK_W-1:0] ram_wr_mask;

  // Request decode
  wire                      req_is_puts;
  wire                      req_is_putm;
  wire                      req_hit;
  wire                      any_free;
  wire [         IDX_W-1:0] alloc_idx;
  wire                      req_fire;
  wire                      alloc_fire;
  wire                      req_empty;

  // Sink decode
  wire                      sink_is_data;
  wire                      sink_is_err;
  wire [        MASK_W-1:0] sink_half_mask;
  wire [        MASK_W-1:0] sink_cover;
  wire [        MASK_W-1:0] sink_poison_wide;

  // Handoff decode
  wire                      hand_can;
  wire                      hand_puts;
  wire                      hand_entry;
  wire [         IDX_W-1:0] hand_idx;
  wire                      hand_kind_putm;
  wire                      out_done;

  assign req_is_puts = (req_type == L2_PUTS);
  assign req_is_putm = (req_type == L2_PUTM);
  assign req_hit = |req_match;
  assign any_free = |free;
  assign alloc_idx = lowest(free);

  // The PutM copy needs the RAM write port, which the response sink owns.
  assign m_req_valid = req_valid && !req_hit && !req_is_puts && any_free &&
      !(req_is_putm && sink_valid_reg);
  assign alloc_fire = m_req_valid && m_req_ready;
  assign req_fire = alloc_fire || (req_valid && req_is_puts && !req_hit && !puts_pending_reg);

  // Hold L2 requests in a two-entry stage behind the registered ready, so one
  // request can be taken in every cycle
  bbl_mesi_tu_skid #(
      .WIDTH (REQ_W),
      .BYPASS(0)
  ) u_req_stage (
      .clk        (clk),
      .rst        (rst),
      .admit      (!hold_requests),
      .s_valid    (s_l2req_valid),
      .s_ready    (s_l2req_ready),
      .s_data     ({s_l2req_type, s_l2req_addr, s_l2req_data, s_l2req_poison}),
      .m_valid    (req_valid),
      .m_ready    (req_fire),
      .m_data     ({req_type, req_addr, req_data, req_poison}),
      .spare_valid(spare_valid),
      .spare_data ({spare_type, spare_addr, spare_data, spare_poison}),
      .empty      (req_empty)
  );

  // Track the PutMs at the port and in the stage whose words an owner answer
  // gave away, so that their entries are allocated without ownership. The
  // port's mark follows its PutM into the stage: to the head when the head is
  // empty or leaving, otherwise to the spare entry, which is always empty
  // while the ready is high.
  assign port_take = s_l2req_valid && s_l2req_ready;
  assign port_to_head = !req_valid || req_fire;
  assign stage_disown_set = stage_disown && lookup_stage_reg;
  assign port_disown = port_disown_reg || (stage_disown_set && stage_port_reg);
  assign head_disown = head_disown_reg || (stage_disown_set && !stage_port_reg && stage_head_reg);
  assign spare_disown = spare_disown_reg ||
      (stage_disown_set && !stage_port_reg && !stage_head_reg);

  always @(posedge clk) begin
    if (rst) begin
      port_disown_reg  <= 1'b0;
      head_disown_reg  <= 1'b0;
      spare_disown_reg <= 1'b0;
    end else begin
      port_disown_reg  <= port_disown && !port_take;
      head_disown_reg  <= (port_take && port_to_head) ? port_disown :
          req_fire ? (spare_valid && spare_disown) : head_disown;
      spare_disown_reg <= (port_take && !port_to_head) ? port_disown :
          (spare_valid && !req_fire && spare_disown);
    end
  end

  // Build the request flit
  always @* begin
    m_req_flit = {`BBL_REQ_FLIT_W{1'b0}};
    case (req_type)
      L2_GETS: m_req_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] = `BBL_REQ_S;
      L2_GETM: m_req_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] = `BBL_REQ_ODATA;
      default: m_req_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] = `BBL_REQ_WB;
    endcase
    m_req_flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB] = {1'b0, agent_id};
    m_req_flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB] = {
      1'b1, {(`BBL_NODE_W - 1 - `BBL_SLICE_W) {1'b0}}, req_addr[`BBL_SLICE_LSB+:`BBL_SLICE_W]
    };
    m_req_flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB] = req_addr;
    m_req_flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB] = MASK_FULL;
    m_req_flit[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB] = agent_id;
    m_req_flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB] = {{(`BBL_TXN_W - IDX_W) {1'b0}}, alloc_idx};
    if (req_is_putm) begin
      m_req_flit[`BBL_REQ_DATA_MSB:`BBL_REQ_DATA_LSB] = req_data;
      m_req_flit[`BBL_REQ_POISON_MSB:`BBL_REQ_POISON_LSB] = req_poison;
    end
  end

  // Register the response flit
  always @(posedge clk) begin
    if (rst) begin
      sink_valid_reg <= 1'b0;
    end else begin
      sink_valid_reg <= s_rsp_valid;
    end
  end

  always @(posedge clk) begin
    if (s_rsp_valid) begin
      sink_type_reg   <= s_rsp_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB];
      sink_idx_reg    <= s_rsp_flit[`BBL_HDR_TXN_LSB+:IDX_W];
      sink_half_reg   <= s_rsp_flit[`BBL_HDR_HALF_BIT];
      sink_mask_reg   <= s_rsp_flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB];
      sink_data_reg   <= s_rsp_flit[`BBL_FLIT_DATA_MSB:`BBL_FLIT_DATA_LSB];
      sink_poison_reg <= s_rsp_flit[`BBL_FLIT_POISON_MSB:`BBL_FLIT_POISON_LSB];
    end
  end

  // Every response names an MSHR entry by its txn, and that entry's line
  // buffer has room for every word, so the sink writes each flit in the cycle
  // after it arrives and returns the credit at once. Nothing downstream can
  // hold it back.
  assign rsp_freed = sink_valid_reg;

  assign sink_is_data = (sink_type_reg == `BBL_RSP_S) || (sink_type_reg == `BBL_RSP_ODATA) ||
      (sink_type_reg == `BBL_RSP_V);
  assign sink_is_err = (sink_type_reg == `BBL_RSP_ERR);
  assign sink_half_mask = sink_half_reg ? MASK_HIGH : MASK_LOW;
  assign sink_cover = sink_is_err ? MASK_FULL :
      sink_is_data ? (sink_mask_reg & sink_half_mask) : sink_mask_reg;
  assign sink_poison_wide = sink_is_err ? MASK_FULL :
      sink_half_reg ? {sink_poison_reg, {HALF_WORDS{1'b0}}} :
      {{HALF_WORDS{1'b0}}, sink_poison_reg};

  // Line buffer
  assign ram_wr_en = (sink_valid_reg && sink_is_data) || (alloc_fire && req_is_putm);
  assign ram_wr_addr = sink_valid_reg ? sink_idx_reg : alloc_idx;
  assign ram_wr_data = sink_valid_reg ? {sink_data_reg, sink_data_reg} : req_data;
  assign ram_wr_mask = sink_valid_reg ? sink_cover : MASK_FULL;
  assign ram_rd_en = copy_rd_en || (hand_entry && !hand_kind_putm);
  assign ram_rd_addr = copy_rd_en ? copy_rd_idx : hand_idx;

  bbl_ram_1r1w #(
      .WIDTH     (`BBL_LINE_W),
      .DEPTH     (ENTRIES),
      .WMASK_W   (`BBL_WORDS),
      .FLOP_LIMIT(0)
  ) u_line_ram (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .wr_mask(ram_wr_mask)
  );

  assign copy_data   = ram_rd_data;
  assign copy_poison = copy_poison_reg;

  always @(posedge clk) begin
    if (copy_rd_en) begin
      copy_poison_reg <= poison_flat[copy_rd_idx*MASK_W+:MASK_W];
    end
  end

  // Entries
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : entry_gen
      reg  [STATE_W-1:0] state_reg;
      reg  [STATE_W-1:0] state_next;
      reg  [ KIND_W-1:0] kind_reg;
      reg  [ ADDR_W-1:0] addr_reg;
      reg  [ MASK_W-1:0] got_reg;
      reg  [ MASK_W-1:0] poison_reg;
      reg                inv_reg;
      reg                owned_reg;
      reg                def_valid_reg;
      reg                claim_wait_reg;
      reg  [CLAIM_W-1:0] claim_mark_reg;

      wire               alloc_here;
      wire               sink_here;
      wire               act_here;
      wire [ MASK_W-1:0] got_merged;

      assign alloc_here = alloc_fire && (alloc_idx == entry);
      assign sink_here = sink_valid_reg && (sink_idx_reg == entry);
      assign act_here = (act_idx == entry);
      assign got_merged = got_reg | sink_cover;

      assign live[entry] = (state_reg != ST_FREE);
      assign free[entry] = (state_reg == ST_FREE);
      assign req_match[entry] = live[entry] && (addr_reg == req_addr);
      assign lookup_match[entry] = live[entry] && (addr_reg == lookup_addr);
      assign hand_ready[entry] = ((state_reg == ST_DONE) || ((state_reg == ST_WBACK) &&
          !claim_wait_reg)) && !(copy_held && (copy_held_idx == entry));
      assign gets_flags[entry] = (kind_reg == KIND_GETS) &&
          ((state_reg == ST_WAIT) || (state_reg == ST_DONE));
      assign getm_flags[entry] = (kind_reg == KIND_GETM) &&
          ((state_reg == ST_WAIT) || (state_reg == ST_DONE));
      assign wb_flags[entry] = (state_reg == ST_WB);
      assign busy_flags[entry] = (state_reg == ST_HAND) || (state_reg == ST_REPLAY) ||
          (state_reg == ST_WBACK);
      assign replay_ready[entry] = (state_reg == ST_REPLAY);

      assign state_flat[entry*STATE_W+:STATE_W] = state_reg;
      assign addr_flat[entry*ADDR_W+:ADDR_W] = addr_reg;
      assign kind_flat[entry*KIND_W+:KIND_W] = kind_reg;
      assign poison_flat[entry*MASK_W+:MASK_W] = poison_reg;
      assign inv_flat[entry] = inv_reg;
      assign owned_flat[entry] = owned_reg;
      assign def_valid_flat[entry] = def_valid_reg;
      assign replay_ready_next[entry] = (state_next == ST_REPLAY);

      // Step the entry state
      always @* begin
        state_next = state_reg;
        if (alloc_here) begin
          state_next = req_is_putm ? ST_WB : ST_WAIT;
        end
        if (sink_here && (state_reg == ST_WAIT) && (got_merged == MASK_FULL)) begin
          state_next = ST_DONE;
        end
        if (sink_here && (state_reg == ST_WB) && sink_is_err) begin
          state_next = ST_WBACK;
        end
        if (act_wb_ack && act_here && (state_reg == ST_WB)) begin
          state_next = ST_WBACK;
        end
        if (hand_entry && (hand_idx == entry)) begin
          state_next = ST_HAND;
        end
        if (out_done && !out_puts_reg && (out_idx_reg == entry)) begin
          state_next = def_valid_reg ? ST_REPLAY : ST_FREE;
        end
        if (replay_take && (replay_idx == entry)) begin
          state_next = ST_FREE;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          state_reg     <= ST_FREE;
          def_valid_reg <= 1'b0;
          got_reg       <= {MASK_W{1'b0}};
          poison_reg    <= {MASK_W{1'b0}};
          inv_reg       <= 1'b0;
          owned_reg     <= 1'b0;
        end else begin
          state_reg <= state_next;
          if (alloc_here) begin
            got_reg       <= {MASK_W{1'b0}};
            poison_reg    <= req_is_putm ? req_poison : {MASK_W{1'b0}};
            inv_reg       <= 1'b0;
            owned_reg     <= req_is_putm && !head_disown;
            def_valid_reg <= 1'b0;
          end else begin
            if (sink_here) begin
              got_reg    <= got_merged;
              poison_reg <= poison_reg | (sink_poison_wide & sink_cover);
            end
            if (act_set_inv && act_here) begin
              inv_reg <= 1'b1;
            end
            if ((act_disown && act_here) || (copy_rd_en && copy_disown &&
                                               (copy_rd_idx == entry))) begin
              owned_reg <= 1'b0;
            end
            if (act_defer && act_here) begin
              def_valid_reg <= 1'b1;
            end
            if (replay_take && (replay_idx == entry)) begin
              def_valid_reg <= 1'b0;
            end
          end
        end
      end

      always @(posedge clk) begin
        if (alloc_here) begin
          kind_reg <= req_is_putm ? KIND_PUTM : (req_type == L2_GETM) ? KIND_GETM : KIND_GETS;
          addr_reg <= req_addr;
        end
      end

      // Keep a write-back entry from the L2 until every marked forward that
      // was decoded before its PutM has been answered. Such a forward found no
      // entry of its line, so the L2 may answer it without data, and then only
      // this copy has the words. A forward decoded in the cycle of the
      // allocation counts as earlier, because it missed the entry too.
      always @(posedge clk) begin
        if (rst) begin
          claim_wait_reg <= 1'b0;
        end else if (alloc_here) begin
          claim_wait_reg <= req_is_putm;
        end else if ((claim_settled == claim_mark_reg) || (claim_settled == claim_issued)) begin
          claim_wait_reg <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (alloc_here) begin
          claim_mark_reg <= claim_issued + 1'b1;
        end
      end
    end
  endgenerate

  // Look up a forward. At most one live entry holds a line, because a request
  // waits while an entry of its line is live, so each result is an AND-OR of
  // the match with a flag of each entry.
  assign lookup_hit = |lookup_match;
  assign lookup_idx = onehot_index(lookup_match);
  assign lookup_gets = |(lookup_match & gets_flags);
  assign lookup_getm = |(lookup_match & getm_flags);
  assign lookup_wb = |(lookup_match & wb_flags);
  assign lookup_owned = |(lookup_match & owned_flat);
  assign lookup_busy = |(lookup_match & busy_flags);
  assign lookup_deferred = |(lookup_match & def_valid_flat);

  // Look up a PutM of the line at the port and in the request stage. One that
  // is allocated in this cycle is found in its entry by the next search. One
  // that stays gives its words in the next cycle from where it is then: the
  // port, when the port does not take it now, because the L2 keeps presenting
  // it; otherwise the head or the spare entry, where the port's PutM arrives
  // and to which the spare entry moves when the head leaves.
  assign port_putm_hit = s_l2req_valid && (s_l2req_type == L2_PUTM) && !port_disown_reg &&
      (s_l2req_addr == search_addr);
  assign head_putm_hit = req_valid && req_is_putm && !head_disown_reg && (req_addr == search_addr);
  assign spare_putm_hit = spare_valid && (spare_type == L2_PUTM) && !spare_disown_reg &&
      (spare_addr == search_addr);

  always @(posedge clk) begin
    lookup_putm_reg  <= head_putm_hit && alloc_fire;
    lookup_stage_reg <= (head_putm_hit && !alloc_fire) || spare_putm_hit || port_putm_hit;
    stage_port_reg   <= port_putm_hit && !s_l2req_ready;
    stage_head_reg   <= (head_putm_hit && !alloc_fire) || (spare_putm_hit && req_fire) ||
        (port_putm_hit && port_to_head);
  end

  // Select the port's words last, with a registered select, so that the port
  // passes through one mux to the output
  assign held_data    = stage_head_reg ? req_data : spare_data;
  assign held_poison  = stage_head_reg ? req_poison : spare_poison;
  assign lookup_putm  = lookup_putm_reg;
  assign lookup_stage = lookup_stage_reg;
  assign stage_data   = stage_port_reg ? s_l2req_data : held_data;
  assign stage_poison = stage_port_reg ? s_l2req_poison : held_poison;

  // Offer deferred forwards
  assign replay_valid = |replay_ready;
  assign replay_idx = lowest(replay_ready);
  assign replay_addr = addr_flat[replay_idx*ADDR_W+:ADDR_W];

  // Read next cycle's replay entry in every cycle, because the register file
  // does not hold its output. A forward is deferred while its entry waits for
  // data, at least two cycles before the entry can replay, so the read never
  // meets the write of the same entry.
  assign replay_idx_next = lowest(replay_ready_next);

  bbl_ram_1r1w #(
      .WIDTH     (DEF_W),
      .DEPTH     (ENTRIES),
      .WMASK_W   (1),
      .FLOP_LIMIT(0)
  ) u_defer_ram (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(replay_idx_next),
      .rd_data({replay_type, replay_mask, replay_req, replay_txn, replay_htxn}),
      .wr_en  (act_defer),
      .wr_addr(act_idx),
      .wr_data({act_type, act_mask, act_req, act_txn, act_htxn}),
      .wr_mask(1'b1)
  );

  // Pick the next answer for the L2
  assign hand_can = !load_pending_reg && !out_valid_reg && !copy_rd_en;
  assign hand_puts = hand_can && puts_pending_reg;
  assign hand_entry = hand_can && !puts_pending_reg && (|hand_ready);
  assign hand_idx = lowest(hand_ready);
  assign hand_kind_putm = (kind_flat[hand_idx*KIND_W+:KIND_W] == KIND_PUTM);
  assign out_done = out_valid_reg && m_l2rsp_ready;

  always @(posedge clk) begin
    if (rst) begin
      puts_pending_reg <= 1'b0;
    end else if (req_fire && req_is_puts) begin
      puts_pending_reg <= 1'b1;
    end else if (hand_puts) begin
      puts_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (req_fire && req_is_puts) begin
      puts_addr_reg <= req_addr;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      load_pending_reg <= 1'b0;
      load_puts_reg    <= 1'b0;
      load_idx_reg     <= {IDX_W{1'b0}};
    end else begin
      load_pending_reg <= hand_puts || hand_entry;
      if (hand_puts || hand_entry) begin
        load_puts_reg <= hand_puts;
        load_idx_reg  <= hand_idx;
      end
    end
  end

  // Load the L2 answer register
  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      out_puts_reg  <= 1'b0;
      out_type_reg  <= L2_DATA;
      out_inv_reg   <= 1'b0;
      out_idx_reg   <= {IDX_W{1'b0}};
    end else if (load_pending_reg) begin
      out_valid_reg <= 1'b1;
      out_puts_reg  <= load_puts_reg;
      out_idx_reg   <= load_idx_reg;
      if (load_puts_reg || (kind_flat[load_idx_reg*KIND_W+:KIND_W] == KIND_PUTM)) begin
        out_type_reg <= L2_PUTACK;
        out_inv_reg  <= 1'b0;
      end else begin
        out_type_reg <= L2_DATA;
        out_inv_reg  <= inv_flat[load_idx_reg];
      end
    end else if (out_done) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_pending_reg) begin
      if (load_puts_reg || (kind_flat[load_idx_reg*KIND_W+:KIND_W] == KIND_PUTM)) begin
        out_data_reg   <= {`BBL_LINE_W{1'b0}};
        out_poison_reg <= {MASK_W{1'b0}};
      end else begin
        out_data_reg   <= ram_rd_data;
        out_poison_reg <= poison_flat[load_idx_reg*MASK_W+:MASK_W];
      end
      out_addr_reg <= load_puts_reg ? puts_addr_reg : addr_flat[load_idx_reg*ADDR_W+:ADDR_W];
    end
  end

  assign m_l2rsp_valid = out_valid_reg;
  assign m_l2rsp_type = out_type_reg;
  assign m_l2rsp_addr = out_addr_reg;
  assign m_l2rsp_data = out_data_reg;
  assign m_l2rsp_poison = out_poison_reg;
  assign m_l2rsp_inv = out_inv_reg;

  assign empty = !(|live) && req_empty;
  assign idle = empty && !puts_pending_reg && !load_pending_reg && !out_valid_reg &&
      !sink_valid_reg;

endmodule
