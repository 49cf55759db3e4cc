// MESI translation unit

`include "bbl_defs.vh"

module bbl_mesi_tu (
    input wire                    clk,
    input wire                    rst,
    input wire [`BBL_AGENT_W-1:0] agent_id,

    output wire                       m_req_valid,
    output wire [`BBL_REQ_FLIT_W-1:0] m_req_flit,
    output wire                       m_req_tx_ready,
    input  wire                       m_req_credit,
    input  wire                       m_req_rx_ready,

    input  wire                        s_fwd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Forward payloads carry FwdWTfwd data, which a CPU cluster always nacks.
    input  wire [`BBL_HALF_FLIT_W-1:0] s_fwd_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        s_fwd_tx_ready,
    output wire                        s_fwd_credit,
    output wire                        s_fwd_rx_ready,

    input  wire                        s_rsp_valid,
    input  wire [`BBL_HALF_FLIT_W-1:0] s_rsp_flit,
    input  wire                        s_rsp_tx_ready,
    output wire                        s_rsp_credit,
    output wire                        s_rsp_rx_ready,

    output wire                        m_rsp_valid,
    output wire [`BBL_HALF_FLIT_W-1:0] m_rsp_flit,
    output wire                        m_rsp_tx_ready,
    input  wire                        m_rsp_credit,
    input  wire                        m_rsp_rx_ready,

    input  wire                        s_l2req_valid,
    output wire                        s_l2req_ready,
    input  wire [                 1:0] s_l2req_type,
    input  wire [`BBL_LINE_ADDR_W-1:0] s_l2req_addr,
    input  wire [     `BBL_LINE_W-1:0] s_l2req_data,
    input  wire [     `BBL_MASK_W-1:0] s_l2req_poison,

    output wire                        m_l2rsp_valid,
    input  wire                        m_l2rsp_ready,
    output wire [                 1:0] m_l2rsp_type,
    output wire [`BBL_LINE_ADDR_W-1:0] m_l2rsp_addr,
    output wire [     `BBL_LINE_W-1:0] m_l2rsp_data,
    output wire [     `BBL_MASK_W-1:0] m_l2rsp_poison,
    output wire                        m_l2rsp_inv,

    output wire                        m_l2fwd_valid,
    input  wire                        m_l2fwd_ready,
    output wire [                 1:0] m_l2fwd_type,
    output wire [`BBL_LINE_ADDR_W-1:0] m_l2fwd_addr,

    input  wire                   s_l2ans_valid,
    output wire                   s_l2ans_ready,
    input  wire [`BBL_LINE_W-1:0] s_l2ans_data,
    input  wire [`BBL_MASK_W-1:0] s_l2ans_poison,
    input  wire                   s_l2ans_has_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // Revoked data goes home whether or not the L2 modified it.
    input  wire                   s_l2ans_dirty,
    /* verilator lint_on UNUSEDSIGNAL */

    input  wire quiesce_req,
    output wire quiesce_ack
);

  localparam ENTRIES = 8;
  localparam IDX_W = 3;

  // Up to seven marked forwards wait in the dispatch stage, at the L2 and in
  // the answer stage, so the claim counts need four bits
  localparam CLAIM_W = 4;
  localparam ADDR_W = `BBL_LINE_ADDR_W;
  localparam MASK_W = `BBL_MASK_W;
  localparam REQ_CREDIT_W = $clog2(`BBL_REQ_POOL_CREDITS + 1);
  localparam RSP_CREDIT_W = $clog2(`BBL_RSP_CREDITS + 1);

  // Quiesce control
  reg                         quiesce_reg;
  reg                         fwd_hold_reg;
  reg  [                 1:0] fwd_drain_reg;
  reg                         quiesce_ack_reg;

  // Link views
  wire                        req_ready;
  wire                        req_offer;
  wire                        req_send;
  wire [ `BBL_REQ_FLIT_W-1:0] req_flit;
  wire                        rsp_offer;
  wire                        rsp_ready;
  wire                        rsp_send;
  wire [`BBL_HALF_FLIT_W-1:0] rsp_flit;
  wire                        rsp_freed;
  wire                        fwd_freed;
  reg                         fwd_rx_ready_reg;
  reg                         req_valid_reg;
  reg  [ `BBL_REQ_FLIT_W-1:0] req_flit_reg;
  reg                         rsp_valid_reg;
  reg  [`BBL_HALF_FLIT_W-1:0] rsp_flit_reg;

  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        fwd_rx_link_up;
  wire                        rsp_rx_link_up;
  wire                        req_link_up;
  wire                        rsp_tx_link_up;
  wire [    REQ_CREDIT_W-1:0] req_credits;
  wire [    RSP_CREDIT_W-1:0] rsp_credits;
  wire                        fwd_rx_ready;
  wire                        fifo_ready;
  wire [       ENTRIES*3-1:0] state_flat;
  wire [  ENTRIES*ADDR_W-1:0] addr_flat;
  wire [           IDX_W-1:0] replay_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  // MSHR and forward interface
  wire [          ADDR_W-1:0] lookup_addr;
  wire                        lookup_hit;
  wire [           IDX_W-1:0] lookup_idx;
  wire                        lookup_gets;
  wire                        lookup_getm;
  wire                        lookup_wb;
  wire                        lookup_owned;
  wire                        lookup_busy;
  wire                        lookup_deferred;
  wire                        lookup_putm;
  wire                        lookup_stage;
  wire                        act_set_inv;
  wire                        act_defer;
  wire                        act_wb_ack;
  wire                        act_disown;
  wire [           IDX_W-1:0] act_idx;
  wire [      `BBL_MSG_W-1:0] act_type;
  wire [          MASK_W-1:0] act_mask;
  wire [    `BBL_AGENT_W-1:0] act_req;
  wire [      `BBL_TXN_W-1:0] act_txn;
  wire [  `BBL_TSB_IDX_W-1:0] act_htxn;
  wire                        replay_valid;
  wire [          ADDR_W-1:0] replay_addr;
  wire [      `BBL_MSG_W-1:0] replay_type;
  wire [          MASK_W-1:0] replay_mask;
  wire [    `BBL_AGENT_W-1:0] replay_req;
  wire [      `BBL_TXN_W-1:0] replay_txn;
  wire [  `BBL_TSB_IDX_W-1:0] replay_htxn;
  wire                        replay_take;
  wire                        copy_rd_en;
  wire [           IDX_W-1:0] copy_rd_idx;
  wire                        copy_disown;
  wire [     `BBL_LINE_W-1:0] copy_data;
  wire [          MASK_W-1:0] copy_poison;
  wire                        copy_held;
  wire [           IDX_W-1:0] copy_held_idx;
  wire [          ADDR_W-1:0] search_addr;
  wire [     `BBL_LINE_W-1:0] stage_data;
  wire [          MASK_W-1:0] stage_poison;
  wire                        stage_disown;
  wire [         CLAIM_W-1:0] claim_issued;
  wire [         CLAIM_W-1:0] claim_settled;
  wire                        mshr_empty;
  wire                        mshr_idle;
  wire                        fwd_idle;

  // Hold forwards once the MSHR has drained, because a write-back still open
  // needs its FwdWBAck from the forward link. The forward rx_ready level falls
  // with the hold, and the receiver below sees the hold through the sender's
  // level in the same cycle and the one after, so that it counts the link
  // down whenever the level is low and in the cycle after it rises again.
  wire                        fwd_hold_next;

  assign fwd_hold_next = quiesce_reg && (fwd_hold_reg || mshr_empty);

  // Wait two cycles of hold before the ack, because a forward can still land
  // in the two cycles after the level falls. The ack also takes quiesce_req
  // itself, so that it falls in the same cycle as s_l2req_ready rises.
  always @(posedge clk) begin
    if (rst) begin
      quiesce_reg      <= 1'b0;
      fwd_hold_reg     <= 1'b0;
      fwd_drain_reg    <= 2'b00;
      fwd_rx_ready_reg <= 1'b0;
      quiesce_ack_reg  <= 1'b0;
    end else begin
      quiesce_reg      <= quiesce_req;
      fwd_hold_reg     <= fwd_hold_next;
      fwd_drain_reg    <= {fwd_hold_next && fwd_drain_reg[0], fwd_hold_next && fwd_hold_reg};
      fwd_rx_ready_reg <= !fwd_hold_next;
      quiesce_ack_reg  <= quiesce_req && quiesce_reg && fwd_drain_reg[1] && mshr_idle && fwd_idle;
    end
  end

  assign quiesce_ack = quiesce_ack_reg;

  // Register both injection links
  always @(posedge clk) begin
    if (rst) begin
      req_valid_reg <= 1'b0;
      rsp_valid_reg <= 1'b0;
    end else begin
      req_valid_reg <= req_send;
      rsp_valid_reg <= rsp_send;
    end
  end

  always @(posedge clk) begin
    if (req_send) begin
      req_flit_reg <= req_flit;
    end
    if (rsp_send) begin
      rsp_flit_reg <= rsp_flit;
    end
  end

  assign m_req_valid = req_valid_reg;
  assign m_req_flit  = req_flit_reg;
  assign m_rsp_valid = rsp_valid_reg;
  assign m_rsp_flit  = rsp_flit_reg;

  // Request plane injection
  bbl_credit_tx #(
      .POOLS  (1),
      .CREDITS(`BBL_REQ_POOL_CREDITS)
  ) u_req_tx (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (req_offer),
      .s_pool    (1'b0),
      .s_ready   (req_ready),
      .m_valid   (req_send),
      .m_tx_ready(m_req_tx_ready),
      .m_credit  (m_req_credit),
      .m_rx_ready(m_req_rx_ready),
      .link_up   (req_link_up),
      .credits   (req_credits)
  );

  // Forward plane ejection
  bbl_credit_rx #(
      .POOLS(1),
      .DEPTH(`BBL_FWD_CREDITS)
  ) u_fwd_rx (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (s_fwd_valid),
      .s_pool     (1'b0),
      .s_tx_ready (s_fwd_tx_ready && !fwd_hold_next && !fwd_hold_reg),
      .s_rx_ready (fwd_rx_ready),
      .s_credit   (s_fwd_credit),
      .entry_freed(fwd_freed),
      .link_up    (fwd_rx_link_up)
  );

  assign s_fwd_rx_ready = fwd_rx_ready_reg;

  // Response plane ejection
  bbl_credit_rx #(
      .POOLS(1),
      .DEPTH(`BBL_RSP_CREDITS)
  ) u_rsp_rx (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (s_rsp_valid),
      .s_pool     (1'b0),
      .s_tx_ready (s_rsp_tx_ready),
      .s_rx_ready (s_rsp_rx_ready),
      .s_credit   (s_rsp_credit),
      .entry_freed(rsp_freed),
      .link_up    (rsp_rx_link_up)
  );

  // Response plane injection
  bbl_credit_tx #(
      .POOLS  (1),
      .CREDITS(`BBL_RSP_CREDITS)
  ) u_rsp_tx (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (rsp_offer),
      .s_pool    (1'b0),
      .s_ready   (rsp_ready),
      .m_valid   (rsp_send),
      .m_tx_ready(m_rsp_tx_ready),
      .m_credit  (m_rsp_credit),
      .m_rx_ready(m_rsp_rx_ready),
      .link_up   (rsp_tx_link_up),
      .credits   (rsp_credits)
  );

  bbl_mesi_tu_mshr #(
      .ENTRIES(ENTRIES),
      .IDX_W  (IDX_W),
      .CLAIM_W(CLAIM_W)
  ) u_mshr (
      .clk            (clk),
      .rst            (rst),
      .agent_id       (agent_id),
      .hold_requests  (quiesce_req),
      .s_l2req_valid  (s_l2req_valid),
      .s_l2req_ready  (s_l2req_ready),
      .s_l2req_type   (s_l2req_type),
      .s_l2req_addr   (s_l2req_addr),
      .s_l2req_data   (s_l2req_data),
      .s_l2req_poison (s_l2req_poison),
      .m_req_valid    (req_offer),
      .m_req_ready    (req_ready),
      .m_req_flit     (req_flit),
      .s_rsp_valid    (s_rsp_valid),
      .s_rsp_flit     (s_rsp_flit),
      .rsp_freed      (rsp_freed),
      .m_l2rsp_valid  (m_l2rsp_valid),
      .m_l2rsp_ready  (m_l2rsp_ready),
      .m_l2rsp_type   (m_l2rsp_type),
      .m_l2rsp_addr   (m_l2rsp_addr),
      .m_l2rsp_data   (m_l2rsp_data),
      .m_l2rsp_poison (m_l2rsp_poison),
      .m_l2rsp_inv    (m_l2rsp_inv),
      .lookup_addr    (lookup_addr),
      .lookup_hit     (lookup_hit),
      .lookup_idx     (lookup_idx),
      .lookup_gets    (lookup_gets),
      .lookup_getm    (lookup_getm),
      .lookup_wb      (lookup_wb),
      .lookup_owned   (lookup_owned),
      .lookup_busy    (lookup_busy),
      .lookup_deferred(lookup_deferred),
      .lookup_putm    (lookup_putm),
      .lookup_stage   (lookup_stage),
      .act_set_inv    (act_set_inv),
      .act_defer      (act_defer),
      .act_wb_ack     (act_wb_ack),
      .act_disown     (act_disown),
      .act_idx        (act_idx),
      .act_type       (act_type),
      .act_mask       (act_mask),
      .act_req        (act_req),
      .act_txn        (act_txn),
      .act_htxn       (act_htxn),
      .replay_valid   (replay_valid),
      .replay_idx     (replay_idx),
      .replay_addr    (replay_addr),
      .replay_type    (replay_type),
      .replay_mask    (replay_mask),
      .replay_req     (replay_req),
      .replay_txn     (replay_txn),
      .replay_htxn    (replay_htxn),
      .replay_take    (replay_take),
      .copy_rd_en     (copy_rd_en),
      .copy_rd_idx    (copy_rd_idx),
      .copy_disown    (copy_disown),
      .copy_data      (copy_data),
      .copy_poison    (copy_poison),
      .copy_held      (copy_held),
      .copy_held_idx  (copy_held_idx),
      .search_addr    (search_addr),
      .stage_data     (stage_data),
      .stage_poison   (stage_poison),
      .stage_disown   (stage_disown),
      .claim_issued   (claim_issued),
      .claim_settled  (claim_settled),
      .state_flat     (state_flat),
      .addr_flat      (addr_flat),
      .empty          (mshr_empty),
      .idle           (mshr_idle)
  );

  bbl_mesi_tu_fwd #(
      .IDX_W  (IDX_W),
      .DEPTH  (`BBL_FWD_CREDITS),
      .CLAIM_W(CLAIM_W)
  ) u_fwd (
      .clk             (clk),
      .rst             (rst),
      .agent_id        (agent_id),
      .s_fwd_valid     (s_fwd_valid),
      .s_fwd_hdr       (s_fwd_flit[`BBL_HDR_W-1:0]),
      .fwd_freed       (fwd_freed),
      .fifo_ready      (fifo_ready),
      .lookup_addr     (lookup_addr),
      .lookup_hit      (lookup_hit),
      .lookup_idx      (lookup_idx),
      .lookup_gets     (lookup_gets),
      .lookup_getm     (lookup_getm),
      .lookup_wb       (lookup_wb),
      .lookup_owned    (lookup_owned),
      .lookup_busy     (lookup_busy),
      .lookup_deferred (lookup_deferred),
      .lookup_putm     (lookup_putm),
      .lookup_stage    (lookup_stage),
      .act_set_inv     (act_set_inv),
      .act_defer       (act_defer),
      .act_wb_ack      (act_wb_ack),
      .act_disown      (act_disown),
      .act_idx         (act_idx),
      .act_type        (act_type),
      .act_mask        (act_mask),
      .act_req         (act_req),
      .act_txn         (act_txn),
      .act_htxn        (act_htxn),
      .replay_valid    (replay_valid),
      .replay_addr     (replay_addr),
      .replay_type     (replay_type),
      .replay_mask     (replay_mask),
      .replay_req      (replay_req),
      .replay_txn      (replay_txn),
      .replay_htxn     (replay_htxn),
      .replay_take     (replay_take),
      .copy_rd_en      (copy_rd_en),
      .copy_rd_idx     (copy_rd_idx),
      .copy_disown     (copy_disown),
      .copy_data       (copy_data),
      .copy_poison     (copy_poison),
      .copy_held       (copy_held),
      .copy_held_idx   (copy_held_idx),
      .search_addr     (search_addr),
      .stage_data      (stage_data),
      .stage_poison    (stage_poison),
      .stage_disown    (stage_disown),
      .claim_issued    (claim_issued),
      .claim_settled   (claim_settled),
      .m_l2fwd_valid   (m_l2fwd_valid),
      .m_l2fwd_ready   (m_l2fwd_ready),
      .m_l2fwd_type    (m_l2fwd_type),
      .m_l2fwd_addr    (m_l2fwd_addr),
      .s_l2ans_valid   (s_l2ans_valid),
      .s_l2ans_ready   (s_l2ans_ready),
      .s_l2ans_data    (s_l2ans_data),
      .s_l2ans_poison  (s_l2ans_poison),
      .s_l2ans_has_data(s_l2ans_has_data),
      .m_rsp_valid     (rsp_offer),
      .m_rsp_ready     (rsp_ready),
      .m_rsp_flit      (rsp_flit),
      .idle            (fwd_idle)
  );

endmodule
