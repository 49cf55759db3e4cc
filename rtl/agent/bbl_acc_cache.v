// Accelerator cache

`include "bbl_defs.vh"

module bbl_acc_cache #(
    parameter PRED_EN     = 1,
    parameter REQ_CREDITS = `BBL_REQ_POOL_CREDITS,
    parameter FWD_CREDITS = `BBL_FWD_CREDITS,
    parameter RSP_CREDITS = `BBL_RSP_CREDITS
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire [    `BBL_AGENT_W-1:0] agent_id,
    // Request injection
    output wire                        m_req_valid,
    output wire [ `BBL_REQ_FLIT_W-1:0] m_req_flit,
    output wire                        m_req_tx_ready,
    input  wire                        m_req_credit,
    input  wire                        m_req_rx_ready,
    // Forward ejection
    input  wire                        s_fwd_valid,
    input  wire [`BBL_HALF_FLIT_W-1:0] s_fwd_flit,
    input  wire                        s_fwd_tx_ready,
    output wire                        s_fwd_credit,
    output wire                        s_fwd_rx_ready,
    // Response ejection
    input  wire                        s_rsp_valid,
    input  wire [`BBL_HALF_FLIT_W-1:0] s_rsp_flit,
    input  wire                        s_rsp_tx_ready,
    output wire                        s_rsp_credit,
    output wire                        s_rsp_rx_ready,
    // Response injection
    output wire                        m_rsp_valid,
    output wire [`BBL_HALF_FLIT_W-1:0] m_rsp_flit,
    output wire                        m_rsp_tx_ready,
    input  wire                        m_rsp_credit,
    input  wire                        m_rsp_rx_ready,
    // Forward injection for owner prediction
    output wire                        m_fwd_valid,
    output wire [`BBL_HALF_FLIT_W-1:0] m_fwd_flit,
    output wire                        m_fwd_tx_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // The forward injection link is left idle where prediction is not built
    input  wire                        m_fwd_credit,
    input  wire                        m_fwd_rx_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    // Quiesce
    input  wire                        quiesce_req,
    output wire                        quiesce_ack,
    // Registers
    input  wire                        s_apb_psel,
    input  wire                        s_apb_penable,
    input  wire                        s_apb_pwrite,
    input  wire [                 3:0] s_apb_paddr,
    input  wire [                31:0] s_apb_pwdata,
    input  wire [                 3:0] s_apb_pstrb,
    output wire [                31:0] s_apb_prdata,
    output wire                        s_apb_pready,
    output wire                        s_apb_pslverr,
    // Datapath
    input  wire                        s_dp_valid,
    output wire                        s_dp_ready,
    input  wire [                 2:0] s_dp_op,
    input  wire [     `BBL_ADDR_W-1:0] s_dp_addr,
    input  wire [     `BBL_WORD_W-1:0] s_dp_wdata,
    input  wire [      `BBL_AMO_W-1:0] s_dp_amo,
    input  wire                        s_dp_aq,
    input  wire                        s_dp_rl,
    input  wire [                 1:0] s_dp_pred,
    input  wire [                 1:0] s_dp_succ,
    output wire                        m_dp_valid,
    output wire [     `BBL_WORD_W-1:0] m_dp_rdata,
    output wire                        m_dp_error
);

  // Geometry: 16 KiB, 4 ways of 64 sets
  localparam SET_W = 6;
  localparam WAYS = 4;
  localparam WAY_W = 2;
  localparam TAG_W = `BBL_LINE_ADDR_W - SET_W;
  localparam STATE_W = 4 * `BBL_WORDS;
  localparam EPOCH_W = 3;
  localparam LANE_W = `BBL_WORD_W + 1;
  localparam ROW_W = LANE_W * `BBL_WORDS;
  localparam IDX_W = 3;
  localparam MSHR_N = 8;
  localparam WB_N = 4;
  localparam WB_W = 2;
  localparam WB_COUNT_W = 3;
  localparam MSHR_COUNT_W = 4;
  localparam REQ_DEPTH = 4;
  localparam REQ_QUEUE_DEPTH = REQ_DEPTH + WB_N;
  localparam REQ_COUNT_W = 4;
  localparam RSP_DEPTH = 4;
  localparam QUEUE_COUNT_W = 3;
  localparam FWDQ_DEPTH = 2;
  localparam FWDQ_COUNT_W = 2;
  localparam [`BBL_TXN_W-1:0] WB_TXN_BASE = 5'd8;

  // Registers
  wire [                  15:0] config_word;
  wire [                   7:0] retry_limit;
  reg                           idle_reg;
  wire                          idle;
  wire                          quiet;
  wire                          flush_start;
  wire                          flush_busy;
  wire                          flush_drain;
  wire                          flush_drained;
  wire                          write_error;
  wire                          wb_fail;
  wire [              WB_W-1:0] wb_fail_idx;

  // Epoch and walk
  wire                          acquire_req;
  wire                          acquire_grant;
  wire [           EPOCH_W-1:0] epoch;
  wire                          walk_valid;
  wire                          walk_init;
  wire [             SET_W-1:0] walk_set;
  wire                          walk_take;
  wire                          walk_last_done;
  wire                          init_busy;
  wire                          sweep_busy;

  // Datapath queue
  wire                          dp_issue_valid;
  wire [             IDX_W-1:0] dp_issue_idx;
  wire [                   1:0] dp_issue_op;
  wire [  `BBL_LINE_ADDR_W-1:0] dp_issue_line;
  wire [   `BBL_WORD_IDX_W-1:0] dp_issue_word;
  wire [       `BBL_WORD_W-1:0] dp_issue_wdata;
  wire [        `BBL_AMO_W-1:0] dp_issue_amo;
  wire                          dp_take;
  wire                          wcb_drain;
  wire                          dpq_empty;

  // Pipeline P1
  wire                          array_read_en;
  wire [             SET_W-1:0] array_read_set;
  wire                          p1_valid;
  wire [                   2:0] p1_kind;
  wire [  `BBL_LINE_ADDR_W-1:0] p1_line;
  wire [             IDX_W-1:0] p1_idx;
  wire [                   1:0] p1_op;
  wire [   `BBL_WORD_IDX_W-1:0] p1_word;
  wire [       `BBL_WORD_W-1:0] p1_wdata;
  wire [        `BBL_AMO_W-1:0] p1_amo;
  wire                          p1_init;
  wire [  `BBL_LINE_ADDR_W-1:0] p0_line;
  wire [             IDX_W-1:0] p0_idx;
  wire                          issue_busy;
  wire                          resend_valid;
  wire [             IDX_W-1:0] resend_idx;
  wire [  `BBL_LINE_ADDR_W-1:0] resend_line;
  wire                          resend_take;
  wire                          clean_valid;
  wire [             SET_W-1:0] clean_set;
  wire                          clean_take;
  wire [        WAYS*TAG_W-1:0] tags;
  wire [      WAYS*STATE_W-1:0] states;
  wire [              WAYS-2:0] plru_bits;

  // Lookup outputs
  wire                          tag_wr_en;
  wire [        WAYS*TAG_W-1:0] tag_wr_tags;
  wire [      WAYS*STATE_W-1:0] tag_wr_states;
  wire                          touch_en;
  wire [             WAY_W-1:0] touch_way;
  wire                          data_rd_en;
  wire [       SET_W+WAY_W-1:0] data_rd_addr;
  wire                          p1_data_wr_en;
  wire [       SET_W+WAY_W-1:0] p1_data_wr_addr;
  wire [       `BBL_MASK_W-1:0] p1_data_wr_mask;
  wire [             ROW_W-1:0] p1_data_wr_row;
  wire                          dp_result_valid;
  wire                          dp_reject;
  wire                          dp_wait;
  wire [             IDX_W-1:0] dp_wait_mshr;
  wire                          alloc_en;
  wire [                   1:0] alloc_kind;
  wire [       `BBL_MASK_W-1:0] alloc_req_mask;
  wire [       `BBL_MASK_W-1:0] alloc_own_mask;
  wire                          alloc_reserve;
  wire                          alloc_pin;
  wire [             WAY_W-1:0] alloc_pin_way;
  wire                          install_done;
  wire                          install_reject;
  wire                          buffer_read_en;
  wire                          store_en;
  wire                          store_alloc;
  wire [             IDX_W-1:0] store_idx;
  wire                          wcb_read_en;
  wire [             IDX_W-1:0] wcb_read_idx;
  wire                          wcb_evict;
  wire                          wcb_line_flush;
  wire                          flush_done;
  wire                          flush_accept;
  wire                          wcb_release;
  wire [             IDX_W-1:0] wcb_release_idx;
  wire                          wb_clear_en;
  wire [       `BBL_MASK_W-1:0] wb_clear_mask;
  wire                          wb_ack_en;
  wire [              WB_W-1:0] wb_ack_idx;
  wire                          fwd_result_valid;
  wire                          fwd_accept;
  wire                          fwd_defer;
  wire                          resend_result;
  wire                          resend_accept;
  wire                          clean_result;
  wire                          clean_done;

  // P2 registers
  wire                          p2_valid;
  wire                          p2_complete;
  wire [             IDX_W-1:0] p2_complete_idx;
  wire [                   1:0] p2_complete_src;
  wire                          p2_complete_error;
  wire [   `BBL_WORD_IDX_W-1:0] p2_word;
  wire                          p2_amo;
  wire                          p2_amo_from_buffer;
  wire [        `BBL_AMO_W-1:0] p2_amo_code;
  wire [       `BBL_WORD_W-1:0] p2_operand;
  wire                          p2_write;
  wire [       SET_W+WAY_W-1:0] p2_write_addr;
  wire [       `BBL_MASK_W-1:0] p2_write_mask;
  wire                          p2_write_from_wcb;
  wire                          p2_req;
  wire [        `BBL_MSG_W-1:0] p2_req_type;
  wire [  `BBL_LINE_ADDR_W-1:0] p2_req_line;
  wire [       `BBL_MASK_W-1:0] p2_req_mask;
  wire [        `BBL_TXN_W-1:0] p2_req_txn;
  wire [                   1:0] p2_req_src;
  wire [             IDX_W-1:0] p2_req_buffer;
  wire                          p2_req_fwd;
  wire [      `BBL_AGENT_W-1:0] p2_req_target;
  wire                          p2_wb;
  wire [              WB_W-1:0] p2_wb_idx;
  wire                          p2_job;
  wire                          p2_job_a_valid;
  wire [        `BBL_MSG_W-1:0] p2_job_a_type;
  wire [       `BBL_NODE_W-1:0] p2_job_a_dst;
  wire [       `BBL_MASK_W-1:0] p2_job_a_mask;
  wire                          p2_job_a_data;
  wire                          p2_job_b_valid;
  wire [        `BBL_MSG_W-1:0] p2_job_b_type;
  wire [       `BBL_NODE_W-1:0] p2_job_b_dst;
  wire [       `BBL_MASK_W-1:0] p2_job_b_mask;
  wire                          p2_job_b_data;
  wire [  `BBL_LINE_ADDR_W-1:0] p2_job_line;
  wire [      `BBL_AGENT_W-1:0] p2_job_req;
  wire [        `BBL_TXN_W-1:0] p2_job_txn;
  wire [        `BBL_TXN_W-1:0] p2_job_htxn;
  wire [       `BBL_MASK_W-1:0] p2_job_cache;
  wire [       `BBL_MASK_W-1:0] p2_job_copy;

  // P2 results
  wire                          complete_valid;
  wire [             IDX_W-1:0] complete_idx;
  wire [       `BBL_WORD_W-1:0] complete_data;
  wire                          complete_error;
  wire                          p2_data_wr_en;
  wire [       SET_W+WAY_W-1:0] p2_data_wr_addr;
  wire [       `BBL_MASK_W-1:0] p2_data_wr_mask;
  wire [             ROW_W-1:0] p2_data_wr_row;
  wire                          p2_req_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the forward queue reads the header, where prediction is built
  wire [   `BBL_REQ_FLIT_W-1:0] p2_req_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                          wb_alloc_en;
  wire [              WB_W-1:0] wb_alloc_idx;
  wire [  `BBL_LINE_ADDR_W-1:0] wb_alloc_line;
  wire [       `BBL_MASK_W-1:0] wb_alloc_mask;
  wire [             ROW_W-1:0] wb_alloc_row;
  wire [             ROW_W-1:0] job_row;
  wire [             ROW_W-1:0] cache_row;

  // Miss status
  wire                          mshr_hit;
  wire [             IDX_W-1:0] mshr_idx;
  wire [                   1:0] mshr_kind;
  wire [       `BBL_MASK_W-1:0] mshr_req_mask;
  wire [       `BBL_MASK_W-1:0] mshr_done_mask;
  wire [       `BBL_MASK_W-1:0] mshr_own_mask;
  wire [              WAYS-1:0] pinned_ways;
  wire                          mshr_free_any;
  wire [             IDX_W-1:0] mshr_free_idx;
  wire [      MSHR_COUNT_W-1:0] reserved_count;
  wire                          sink_valid;
  wire [             IDX_W-1:0] sink_idx;
  wire [       `BBL_MASK_W-1:0] sink_words;
  wire                          sink_txn_valid;
  wire                          sink_data_type;
  wire                          sink_err_type;
  wire [       `BBL_MASK_W-1:0] sink_flit_words;
  wire [MSHR_N*`BBL_MASK_W-1:0] pending_words;
  wire                          retry_valid;
  wire [             IDX_W-1:0] retry_idx;
  wire [        `BBL_MSG_W-1:0] retry_type;
  wire [  `BBL_LINE_ADDR_W-1:0] retry_line;
  wire [       `BBL_MASK_W-1:0] retry_mask;
  wire                          retry_take;
  wire                          install_valid;
  wire [             IDX_W-1:0] install_idx;
  wire [  `BBL_LINE_ADDR_W-1:0] install_line;
  wire                          install_take;
  wire [                   1:0] entry_kind;
  wire [       `BBL_MASK_W-1:0] entry_req_mask;
  wire [       `BBL_MASK_W-1:0] entry_got_mask;
  wire [       `BBL_MASK_W-1:0] entry_err_mask;
  wire [       `BBL_MASK_W-1:0] entry_own_mask;
  wire                          entry_pin;
  wire [             WAY_W-1:0] entry_pin_way;
  wire [           EPOCH_W-1:0] entry_epoch;
  wire                          entry_reserve;
  wire [             IDX_W-1:0] entry_wcb;
  wire [             IDX_W-1:0] entry_dp_idx;
  wire [        `BBL_AMO_W-1:0] entry_amo;
  wire [       `BBL_WORD_W-1:0] entry_operand;
  wire [   `BBL_WORD_IDX_W-1:0] entry_word;
  wire [        `BBL_MSG_W-1:0] entry_send_type;
  wire [       `BBL_MASK_W-1:0] entry_refused_mask;
  wire                          mshr_write_error;
  wire [             ROW_W-1:0] buffer_row;
  wire                          mshr_empty;

  // Write-coalescing buffer
  wire                          wcb_hit;
  wire [             IDX_W-1:0] wcb_idx;
  wire                          wcb_flight;
  wire [       `BBL_MASK_W-1:0] wcb_mask;
  wire                          wcb_free_any;
  wire [             IDX_W-1:0] wcb_free_idx;
  wire [       `BBL_LINE_W-1:0] wcb_row;
  wire                          flush_valid;
  wire [             IDX_W-1:0] flush_idx;
  wire [  `BBL_LINE_ADDR_W-1:0] flush_line;
  wire                          flush_take;
  wire                          wcb_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // Seen only by the checkers
  wire                          wcb_open_any;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write-back copies
  wire [       `BBL_MASK_W-1:0] copy_mask;
  wire                          wb_free_any;
  wire [              WB_W-1:0] wb_free_idx;
  wire [        WB_COUNT_W-1:0] wb_free_count;
  wire [             ROW_W-1:0] copy_row;
  wire                          wb_empty;
  wire                          wb_spare;

  // Forwards
  wire                          fwd_cand_valid;
  wire [  `BBL_LINE_ADDR_W-1:0] fwd_cand_line;
  wire                          fwd_take;
  wire [        `BBL_MSG_W-1:0] fwd_type;
  wire [       `BBL_NODE_W-1:0] fwd_src;
  /* verilator lint_off UNUSEDSIGNAL */
  // The line of the forward in P1 is the pipeline line
  wire [  `BBL_LINE_ADDR_W-1:0] fwd_line;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       `BBL_MASK_W-1:0] fwd_mask;
  wire [      `BBL_AGENT_W-1:0] fwd_req;
  wire [        `BBL_TXN_W-1:0] fwd_txn;
  wire [        `BBL_TXN_W-1:0] fwd_htxn;
  wire                          fwd_half;
  wire [       `BBL_HALF_W-1:0] fwd_data;
  wire                          fwd_defer_ok;
  wire                          fwd_freed;
  wire                          fwd_empty;
  wire                          fwd_tx_gated;
  reg                           fwd_stop_reg;
  wire                          fwd_stop_next;
  reg  [                   1:0] fwd_closed_reg;
  reg                           quiesce_ack_reg;

  // Responses in and out
  reg                           rsp_valid_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  // The MSHR keeps its own register of the header fields it reads
  reg  [  `BBL_HALF_FLIT_W-1:0] rsp_flit_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       `BBL_HALF_W-1:0] rsp_half_data;
  wire [   `BBL_HALF_WORDS-1:0] rsp_half_poison;
  wire [     QUEUE_COUNT_W-1:0] job_count;
  wire                          rspq_empty;
  reg                           p1_writeback_reg;
  wire                          req_space;
  wire                          writeback_space;
  wire                          p1_req_space;
  wire                          rsp_space;
  wire                          fwd_space;
  wire                          fwdq_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the checkers where prediction is not built
  wire                          fwdq_push;
  wire [      FWDQ_COUNT_W-1:0] fwdq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Request injection
  wire                          req_push;
  reg  [        `BBL_MSG_W-1:0] req_push_type;
  reg  [  `BBL_LINE_ADDR_W-1:0] req_push_line;
  reg  [       `BBL_MASK_W-1:0] req_push_mask;
  reg  [        `BBL_TXN_W-1:0] req_push_txn;
  reg  [                   1:0] req_push_src;
  reg  [             IDX_W-1:0] req_push_buffer;
  reg  [       `BBL_LINE_W-1:0] req_push_data;
  reg  [       `BBL_MASK_W-1:0] req_push_poison;
  /* verilator lint_off UNUSEDSIGNAL */
  // Seen only by the checkers
  wire                          req_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                          reqq_empty;
  wire [       REQ_COUNT_W-1:0] req_count;
  wire [             IDX_W-1:0] send_wcb_idx;
  wire [       `BBL_LINE_W-1:0] send_wcb_row;
  wire [              WB_W-1:0] send_wb_idx;
  wire [             ROW_W-1:0] send_wb_row;
  reg                           fwd_open_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  // Link state and counts are seen only by the checkers
  wire                          fwd_rx_ready;
  wire                          fwd_in_link_up;
  wire                          rsp_in_link_up;
  /* verilator lint_on UNUSEDSIGNAL */

  // Registers
  bbl_acc_regs #(
      .PRED_EN(PRED_EN)
  ) regs (
      .clk          (clk),
      .rst          (rst),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .status_idle  (idle_reg),
      .status_sweep (sweep_busy),
      .flush_busy   (flush_busy),
      .write_error  (write_error),
      .config_word  (config_word),
      .retry_limit  (retry_limit),
      .flush_start  (flush_start)
  );

  bbl_acc_flush #(
      .SET_W(SET_W)
  ) flush (
      .clk         (clk),
      .rst         (rst),
      .start       (flush_start),
      .busy        (flush_busy),
      .drain       (flush_drain),
      .drained     (flush_drained),
      .clean_valid (clean_valid),
      .clean_set   (clean_set),
      .clean_take  (clean_take),
      .clean_result(clean_result),
      .clean_done  (clean_done),
      .wb_empty    (wb_empty),
      .pipe_empty  (!issue_busy && !p2_valid)
  );

  assign flush_drained = dpq_empty && wcb_empty && mshr_empty && !issue_busy && !p2_valid;

  bbl_acc_epoch #(
      .EPOCH_W(EPOCH_W),
      .SET_W  (SET_W)
  ) epoch_unit (
      .clk           (clk),
      .rst           (rst),
      .acquire_req   (acquire_req),
      .acquire_grant (acquire_grant),
      .epoch         (epoch),
      .walk_valid    (walk_valid),
      .walk_init     (walk_init),
      .walk_set      (walk_set),
      .walk_take     (walk_take),
      .walk_last_done(walk_last_done),
      .init_busy     (init_busy),
      .sweep_busy    (sweep_busy)
  );

  bbl_acc_dpq #(
      .IDX_W (IDX_W),
      .MSHR_W(IDX_W),
      .MSHRS (MSHR_N)
  ) dpq (
      .clk             (clk),
      .rst             (rst),
      .s_dp_valid      (s_dp_valid),
      .s_dp_ready      (s_dp_ready),
      .s_dp_hold       (quiesce_req || flush_start || flush_busy),
      .s_dp_stop       (quiesce_req),
      .s_dp_op         (s_dp_op),
      .s_dp_addr       (s_dp_addr),
      .s_dp_wdata      (s_dp_wdata),
      .s_dp_amo        (s_dp_amo),
      .s_dp_aq         (s_dp_aq),
      .s_dp_rl         (s_dp_rl),
      .s_dp_pred       (s_dp_pred),
      .s_dp_succ       (s_dp_succ),
      .m_dp_valid      (m_dp_valid),
      .m_dp_rdata      (m_dp_rdata),
      .m_dp_error      (m_dp_error),
      .issue_valid     (dp_issue_valid),
      .issue_idx       (dp_issue_idx),
      .issue_op        (dp_issue_op),
      .issue_line      (dp_issue_line),
      .issue_word      (dp_issue_word),
      .issue_wdata     (dp_issue_wdata),
      .issue_amo       (dp_issue_amo),
      .issue_take      (dp_take),
      .result_valid    (dp_result_valid),
      .result_idx      (p1_idx),
      .result_reject   (dp_reject),
      .result_wait     (dp_wait),
      .result_mshr     (dp_wait_mshr),
      .complete_valid  (complete_valid),
      .complete_idx    (complete_idx),
      .complete_data   (complete_data),
      .complete_error  (complete_error),
      .sink_txn_valid  (sink_txn_valid),
      .sink_idx        (sink_idx),
      .sink_data_type  (sink_data_type),
      .sink_err_type   (sink_err_type),
      .sink_flit_words (sink_flit_words),
      .pending_words   (pending_words),
      .sink_half_data  (rsp_half_data),
      .sink_half_poison(rsp_half_poison),
      .wcb_empty       (wcb_empty),
      .wcb_drain       (wcb_drain),
      .acquire_req     (acquire_req),
      .acquire_grant   (acquire_grant),
      .write_error     (write_error),
      .empty           (dpq_empty)
  );

  bbl_acc_issue #(
      .SET_W(SET_W),
      .IDX_W(IDX_W)
  ) issue (
      .clk           (clk),
      .rst           (rst),
      .walk_valid    (walk_valid),
      .walk_init     (walk_init),
      .walk_set      (walk_set),
      .init_busy     (init_busy),
      .walk_take     (walk_take),
      .install_valid (install_valid),
      .install_idx   (install_idx),
      .install_line  (install_line),
      .install_take  (install_take),
      .forward_valid (fwd_cand_valid),
      .forward_line  (fwd_cand_line),
      .forward_take  (fwd_take),
      .resend_valid  (resend_valid),
      .resend_idx    (resend_idx),
      .resend_line   (resend_line),
      .resend_take   (resend_take),
      .flush_valid   (flush_valid),
      .flush_idx     (flush_idx),
      .flush_line    (flush_line),
      .flush_take    (flush_take),
      .clean_valid   (clean_valid),
      .clean_set     (clean_set),
      .clean_take    (clean_take),
      .dp_valid      (dp_issue_valid),
      .dp_idx        (dp_issue_idx),
      .dp_op         (dp_issue_op),
      .dp_line       (dp_issue_line),
      .dp_word       (dp_issue_word),
      .dp_wdata      (dp_issue_wdata),
      .dp_amo        (dp_issue_amo),
      .dp_take       (dp_take),
      .dp_reject     (dp_reject),
      .array_read_en (array_read_en),
      .array_read_set(array_read_set),
      .p1_valid      (p1_valid),
      .p1_kind       (p1_kind),
      .p1_line       (p1_line),
      .p1_idx        (p1_idx),
      .p1_op         (p1_op),
      .p1_word       (p1_word),
      .p1_wdata      (p1_wdata),
      .p1_amo        (p1_amo),
      .p1_init       (p1_init),
      .p0_line       (p0_line),
      .p0_idx        (p0_idx),
      .busy          (issue_busy)
  );

  bbl_acc_array #(
      .SET_W(SET_W),
      .WAYS (WAYS),
      .WAY_W(WAY_W)
  ) array (
      .clk         (clk),
      .rst         (rst),
      .rd_en       (array_read_en),
      .rd_set      (array_read_set),
      .rd_tags     (tags),
      .rd_states   (states),
      .wr_en       (tag_wr_en),
      .wr_set      (p1_line[SET_W-1:0]),
      .wr_tags     (tag_wr_tags),
      .wr_states   (tag_wr_states),
      .plru_set    (p1_line[SET_W-1:0]),
      .plru_bits   (plru_bits),
      .touch_en    (touch_en),
      .touch_set   (p1_line[SET_W-1:0]),
      .touch_way   (touch_way),
      .data_rd_en  (data_rd_en),
      .data_rd_addr(data_rd_addr),
      .data_rd_row (cache_row),
      .data_wr_en  (p2_data_wr_en || p1_data_wr_en),
      .data_wr_addr(p2_data_wr_en ? p2_data_wr_addr : p1_data_wr_addr),
      .data_wr_mask(p2_data_wr_en ? p2_data_wr_mask : p1_data_wr_mask),
      .data_wr_row (p2_data_wr_en ? p2_data_wr_row : p1_data_wr_row)
  );

  bbl_acc_lookup #(
      .PRED_EN(PRED_EN),
      .SET_W  (SET_W),
      .WAYS   (WAYS),
      .WAY_W  (WAY_W),
      .EPOCH_W(EPOCH_W),
      .IDX_W  (IDX_W),
      .WB_W   (WB_W),
      .WB_N   (WB_N)
  ) lookup (
      .clk               (clk),
      .rst               (rst),
      .agent_id          (agent_id),
      .p1_valid          (p1_valid),
      .p1_kind           (p1_kind),
      .p1_line           (p1_line),
      .p1_idx            (p1_idx),
      .p1_op             (p1_op),
      .p1_word           (p1_word),
      .p1_wdata          (p1_wdata),
      .p1_amo            (p1_amo),
      .p1_init           (p1_init),
      .tags              (tags),
      .states            (states),
      .plru_bits         (plru_bits),
      .epoch             (epoch),
      .config_word       (config_word),
      .mshr_hit          (mshr_hit),
      .mshr_idx          (mshr_idx),
      .mshr_kind         (mshr_kind),
      .mshr_req_mask     (mshr_req_mask),
      .mshr_done_mask    (mshr_done_mask),
      .mshr_own_mask     (mshr_own_mask),
      .pinned_ways       (pinned_ways),
      .mshr_free_any     (mshr_free_any),
      .mshr_free_idx     (mshr_free_idx),
      .sink_valid        (sink_valid),
      .sink_idx          (sink_idx),
      .sink_words        (sink_words),
      .entry_kind        (entry_kind),
      .entry_req_mask    (entry_req_mask),
      .entry_got_mask    (entry_got_mask),
      .entry_err_mask    (entry_err_mask),
      .entry_own_mask    (entry_own_mask),
      .entry_pin         (entry_pin),
      .entry_pin_way     (entry_pin_way),
      .entry_epoch       (entry_epoch),
      .entry_reserve     (entry_reserve),
      .entry_wcb         (entry_wcb),
      .entry_dp_idx      (entry_dp_idx),
      .entry_amo         (entry_amo),
      .entry_operand     (entry_operand),
      .entry_word        (entry_word),
      .entry_send_type   (entry_send_type),
      .entry_refused_mask(entry_refused_mask),
      .wcb_hit           (wcb_hit),
      .wcb_idx           (wcb_idx),
      .wcb_flight        (wcb_flight),
      .wcb_mask          (wcb_mask),
      .wcb_free_any      (wcb_free_any),
      .wcb_free_idx      (wcb_free_idx),
      .copy_mask         (copy_mask),
      .wb_free_any       (wb_free_any),
      .wb_free_idx       (wb_free_idx),
      .wb_spare          (wb_spare),
      .req_space         (p1_req_space),
      .rsp_space         (rsp_space),
      .fwd_space         (fwd_space),
      .fwd_type          (fwd_type),
      .fwd_src           (fwd_src),
      .fwd_mask          (fwd_mask),
      .fwd_req           (fwd_req),
      .fwd_txn           (fwd_txn),
      .fwd_htxn          (fwd_htxn),
      .fwd_half          (fwd_half),
      .fwd_data          (fwd_data),
      .fwd_defer_ok      (fwd_defer_ok),
      .tag_wr_en         (tag_wr_en),
      .tag_wr_tags       (tag_wr_tags),
      .tag_wr_states     (tag_wr_states),
      .touch_en          (touch_en),
      .touch_way         (touch_way),
      .data_rd_en        (data_rd_en),
      .data_rd_addr      (data_rd_addr),
      .data_wr_en        (p1_data_wr_en),
      .data_wr_addr      (p1_data_wr_addr),
      .data_wr_mask      (p1_data_wr_mask),
      .data_wr_row       (p1_data_wr_row),
      .dp_result_valid   (dp_result_valid),
      .dp_reject         (dp_reject),
      .dp_wait           (dp_wait),
      .dp_wait_mshr      (dp_wait_mshr),
      .alloc_en          (alloc_en),
      .alloc_kind        (alloc_kind),
      .alloc_req_mask    (alloc_req_mask),
      .alloc_own_mask    (alloc_own_mask),
      .alloc_reserve     (alloc_reserve),
      .alloc_pin         (alloc_pin),
      .alloc_pin_way     (alloc_pin_way),
      .install_done      (install_done),
      .install_reject    (install_reject),
      .buffer_read_en    (buffer_read_en),
      .store_en          (store_en),
      .store_alloc       (store_alloc),
      .store_idx         (store_idx),
      .wcb_read_en       (wcb_read_en),
      .wcb_read_idx      (wcb_read_idx),
      .wcb_evict         (wcb_evict),
      .wcb_line_flush    (wcb_line_flush),
      .flush_done        (flush_done),
      .flush_accept      (flush_accept),
      .wcb_release       (wcb_release),
      .wcb_release_idx   (wcb_release_idx),
      .wb_clear_en       (wb_clear_en),
      .wb_clear_mask     (wb_clear_mask),
      .wb_ack_en         (wb_ack_en),
      .wb_ack_idx        (wb_ack_idx),
      .fwd_result_valid  (fwd_result_valid),
      .fwd_accept        (fwd_accept),
      .fwd_defer         (fwd_defer),
      .walk_last_done    (walk_last_done),
      .resend_result     (resend_result),
      .resend_accept     (resend_accept),
      .clean_result      (clean_result),
      .clean_done        (clean_done),
      .p2_valid          (p2_valid),
      .p2_complete       (p2_complete),
      .p2_complete_idx   (p2_complete_idx),
      .p2_complete_src   (p2_complete_src),
      .p2_complete_error (p2_complete_error),
      .p2_word           (p2_word),
      .p2_amo            (p2_amo),
      .p2_amo_from_buffer(p2_amo_from_buffer),
      .p2_amo_code       (p2_amo_code),
      .p2_operand        (p2_operand),
      .p2_write          (p2_write),
      .p2_write_addr     (p2_write_addr),
      .p2_write_mask     (p2_write_mask),
      .p2_write_from_wcb (p2_write_from_wcb),
      .p2_req            (p2_req),
      .p2_req_type       (p2_req_type),
      .p2_req_line       (p2_req_line),
      .p2_req_mask       (p2_req_mask),
      .p2_req_txn        (p2_req_txn),
      .p2_req_src        (p2_req_src),
      .p2_req_buffer     (p2_req_buffer),
      .p2_req_fwd        (p2_req_fwd),
      .p2_req_target     (p2_req_target),
      .p2_wb             (p2_wb),
      .p2_wb_idx         (p2_wb_idx),
      .p2_job            (p2_job),
      .p2_job_a_valid    (p2_job_a_valid),
      .p2_job_a_type     (p2_job_a_type),
      .p2_job_a_dst      (p2_job_a_dst),
      .p2_job_a_mask     (p2_job_a_mask),
      .p2_job_a_data     (p2_job_a_data),
      .p2_job_b_valid    (p2_job_b_valid),
      .p2_job_b_type     (p2_job_b_type),
      .p2_job_b_dst      (p2_job_b_dst),
      .p2_job_b_mask     (p2_job_b_mask),
      .p2_job_b_data     (p2_job_b_data),
      .p2_job_line       (p2_job_line),
      .p2_job_req        (p2_job_req),
      .p2_job_txn        (p2_job_txn),
      .p2_job_htxn       (p2_job_htxn),
      .p2_job_cache      (p2_job_cache),
      .p2_job_copy       (p2_job_copy)
  );

  bbl_acc_finish #(
      .SET_W(SET_W),
      .WAY_W(WAY_W),
      .IDX_W(IDX_W),
      .WB_W (WB_W)
  ) finish (
      .agent_id          (agent_id),
      .p2_complete       (p2_complete),
      .p2_complete_idx   (p2_complete_idx),
      .p2_complete_src   (p2_complete_src),
      .p2_complete_error (p2_complete_error),
      .p2_word           (p2_word),
      .p2_amo            (p2_amo),
      .p2_amo_from_buffer(p2_amo_from_buffer),
      .p2_amo_code       (p2_amo_code),
      .p2_operand        (p2_operand),
      .p2_write          (p2_write),
      .p2_write_addr     (p2_write_addr),
      .p2_write_mask     (p2_write_mask),
      .p2_write_from_wcb (p2_write_from_wcb),
      .p2_req            (p2_req),
      .p2_req_type       (p2_req_type),
      .p2_req_line       (p2_req_line),
      .p2_req_mask       (p2_req_mask),
      .p2_req_txn        (p2_req_txn),
      .p2_req_src        (p2_req_src),
      .p2_req_fwd        (p2_req_fwd),
      .p2_req_target     (p2_req_target),
      .p2_wb             (p2_wb),
      .p2_wb_idx         (p2_wb_idx),
      .p2_job_cache      (p2_job_cache),
      .p2_job_copy       (p2_job_copy),
      .cache_row         (cache_row),
      .buffer_row        (buffer_row),
      .wcb_row           (wcb_row),
      .copy_row          (copy_row),
      .complete_valid    (complete_valid),
      .complete_idx      (complete_idx),
      .complete_data     (complete_data),
      .complete_error    (complete_error),
      .write_en          (p2_data_wr_en),
      .write_addr        (p2_data_wr_addr),
      .write_mask        (p2_data_wr_mask),
      .write_row         (p2_data_wr_row),
      .req_valid         (p2_req_valid),
      .req_flit          (p2_req_flit),
      .wb_alloc_en       (wb_alloc_en),
      .wb_alloc_idx      (wb_alloc_idx),
      .wb_alloc_line     (wb_alloc_line),
      .wb_alloc_mask     (wb_alloc_mask),
      .wb_alloc_row      (wb_alloc_row),
      .job_row           (job_row)
  );

  bbl_acc_mshr #(
      .PRED_EN(PRED_EN),
      .ENTRIES(MSHR_N),
      .IDX_W  (IDX_W),
      .EPOCH_W(EPOCH_W),
      .SET_W  (SET_W),
      .WAYS   (WAYS),
      .WAY_W  (WAY_W),
      .WCB_W  (IDX_W),
      .DPQ_W  (IDX_W)
  ) mshr (
      .clk               (clk),
      .rst               (rst),
      .retry_limit       (retry_limit),
      .search_line       (p0_line),
      .lookup_hit        (mshr_hit),
      .lookup_idx        (mshr_idx),
      .lookup_kind       (mshr_kind),
      .lookup_req_mask   (mshr_req_mask),
      .lookup_done_mask  (mshr_done_mask),
      .lookup_own_mask   (mshr_own_mask),
      .pinned_ways       (pinned_ways),
      .free_any          (mshr_free_any),
      .free_idx          (mshr_free_idx),
      .reserved_count    (reserved_count),
      .reserve_ok        (wb_spare),
      .alloc_en          (alloc_en),
      .alloc_kind        (alloc_kind),
      .alloc_line        (p1_line),
      .alloc_req_mask    (alloc_req_mask),
      .alloc_own_mask    (alloc_own_mask),
      .alloc_epoch       (epoch),
      .alloc_reserve     (alloc_reserve),
      .alloc_wcb         (p1_idx),
      .alloc_pin         (alloc_pin),
      .alloc_pin_way     (alloc_pin_way),
      .alloc_dp_idx      (p1_idx),
      .alloc_amo         (p1_amo),
      .alloc_operand     (p1_wdata),
      .alloc_word        (p1_word),
      .link_valid        (s_rsp_valid),
      .link_flit         (s_rsp_flit),
      .rsp_half_data     (rsp_half_data),
      .rsp_half_poison   (rsp_half_poison),
      .sink_valid        (sink_valid),
      .sink_idx          (sink_idx),
      .sink_words        (sink_words),
      .sink_txn_valid    (sink_txn_valid),
      .sink_data_type    (sink_data_type),
      .sink_err_type     (sink_err_type),
      .sink_flit_words   (sink_flit_words),
      .pending_words     (pending_words),
      .retry_valid       (retry_valid),
      .retry_idx         (retry_idx),
      .retry_type        (retry_type),
      .retry_line        (retry_line),
      .retry_mask        (retry_mask),
      .retry_take        (retry_take),
      .resend_valid      (resend_valid),
      .resend_idx        (resend_idx),
      .resend_line       (resend_line),
      .resend_take       (resend_take),
      .resend_result     (resend_result),
      .resend_accept     (resend_accept),
      .install_valid     (install_valid),
      .install_idx       (install_idx),
      .install_line      (install_line),
      .install_take      (install_take),
      .install_done      (install_done),
      .install_reject    (install_reject),
      .entry_read_idx    (p0_idx),
      .entry_kind        (entry_kind),
      .entry_req_mask    (entry_req_mask),
      .entry_got_mask    (entry_got_mask),
      .entry_err_mask    (entry_err_mask),
      .entry_own_mask    (entry_own_mask),
      .entry_pin         (entry_pin),
      .entry_pin_way     (entry_pin_way),
      .entry_epoch       (entry_epoch),
      .entry_reserve     (entry_reserve),
      .entry_wcb         (entry_wcb),
      .entry_dp_idx      (entry_dp_idx),
      .entry_amo         (entry_amo),
      .entry_operand     (entry_operand),
      .entry_word        (entry_word),
      .entry_send_type   (entry_send_type),
      .entry_refused_mask(entry_refused_mask),
      .buffer_read_en    (buffer_read_en),
      .buffer_row        (buffer_row),
      .write_error       (mshr_write_error),
      .empty             (mshr_empty)
  );

  bbl_acc_wcb #(
      .IDX_W(IDX_W)
  ) wcb (
      .clk           (clk),
      .rst           (rst),
      .lookup_line   (p1_line),
      .lookup_hit    (wcb_hit),
      .lookup_idx    (wcb_idx),
      .lookup_flight (wcb_flight),
      .lookup_mask   (wcb_mask),
      .free_any      (wcb_free_any),
      .free_idx      (wcb_free_idx),
      .store_en      (store_en),
      .store_alloc   (store_alloc),
      .store_idx     (store_idx),
      .store_line    (p1_line),
      .store_word    (p1_word),
      .store_data    (p1_wdata),
      .read_en       (wcb_read_en),
      .read_idx      (wcb_read_idx),
      .read_row      (wcb_row),
      .send_read_idx (send_wcb_idx),
      .send_read_row (send_wcb_row),
      .drain         (wcb_drain || flush_drain),
      .evict         (wcb_evict),
      .line_flush    (wcb_line_flush),
      .line_flush_idx(wcb_idx),
      .flush_valid   (flush_valid),
      .flush_idx     (flush_idx),
      .flush_line    (flush_line),
      .flush_take    (flush_take),
      .flush_done    (flush_done),
      .flush_accept  (flush_accept),
      .release_en    (wcb_release),
      .release_idx   (wcb_release_idx),
      .empty         (wcb_empty),
      .open_any      (wcb_open_any)
  );

  bbl_acc_wb #(
      .ENTRIES(WB_N),
      .IDX_W  (WB_W)
  ) wb (
      .clk          (clk),
      .rst          (rst),
      .lookup_line  (p1_line),
      .lookup_mask  (copy_mask),
      .free_any     (wb_free_any),
      .free_idx     (wb_free_idx),
      .free_count   (wb_free_count),
      .clear_en     (wb_clear_en),
      .clear_mask   (wb_clear_mask),
      .ack_en       (wb_ack_en),
      .ack_idx      (wb_ack_idx),
      .fail_en      (wb_fail),
      .fail_idx     (wb_fail_idx),
      .alloc_en     (wb_alloc_en),
      .alloc_idx    (wb_alloc_idx),
      .alloc_line   (wb_alloc_line),
      .alloc_mask   (wb_alloc_mask),
      .alloc_row    (wb_alloc_row),
      .read_row     (copy_row),
      .send_read_idx(send_wb_idx),
      .send_read_row(send_wb_row),
      .empty        (wb_empty)
  );

  // A slot is spare when it is free, not promised to an ownership request,
  // and not about to be filled by the victim in P2
  assign wb_spare = ({1'b0, wb_free_count} - {3'b000, p2_wb}) > reserved_count;

  bbl_acc_fwd #(
      .DEPTH (FWD_CREDITS),
      .MSHR_W(IDX_W)
  ) fwd (
      .clk          (clk),
      .rst          (rst),
      .fwd_valid    (s_fwd_valid),
      .fwd_flit     (s_fwd_flit),
      .fwd_freed    (fwd_freed),
      .cand_valid   (fwd_cand_valid),
      .cand_line    (fwd_cand_line),
      .take         (fwd_take),
      .cur_type     (fwd_type),
      .cur_src      (fwd_src),
      .cur_line     (fwd_line),
      .cur_mask     (fwd_mask),
      .cur_req      (fwd_req),
      .cur_txn      (fwd_txn),
      .cur_htxn     (fwd_htxn),
      .cur_half     (fwd_half),
      .cur_data     (fwd_data),
      .defer_ok     (fwd_defer_ok),
      .result_valid (fwd_result_valid),
      .result_accept(fwd_accept),
      .result_defer (fwd_defer),
      .result_mshr  (mshr_idx),
      .wake_valid   (install_done),
      .wake_mshr    (p1_idx),
      .empty        (fwd_empty)
  );

  // Forward ejection, lowered while quiescing
  bbl_credit_rx #(
      .POOLS(1),
      .DEPTH(FWD_CREDITS)
  ) fwd_link (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (s_fwd_valid),
      .s_pool     (1'b0),
      .s_tx_ready (fwd_tx_gated),
      .s_rx_ready (fwd_rx_ready),
      .s_credit   (s_fwd_credit),
      .entry_freed(fwd_freed),
      .link_up    (fwd_in_link_up)
  );

  // Drive rx_ready from a flop that follows the link's own rx_ready and the
  // quiesce stop together. The link counts down in the cycle the stop is
  // decided, because the sender still sees rx_ready high in the next one.
  assign fwd_tx_gated   = s_fwd_tx_ready && !fwd_stop_next && !fwd_stop_reg;
  assign s_fwd_rx_ready = fwd_open_reg;

  // Response ejection: every flit is taken the cycle after it arrives
  bbl_credit_rx #(
      .POOLS(1),
      .DEPTH(RSP_CREDITS)
  ) rsp_link (
      .clk        (clk),
      .rst        (rst),
      .s_valid    (s_rsp_valid),
      .s_pool     (1'b0),
      .s_tx_ready (s_rsp_tx_ready),
      .s_rx_ready (s_rsp_rx_ready),
      .s_credit   (s_rsp_credit),
      .entry_freed(rsp_valid_reg),
      .link_up    (rsp_in_link_up)
  );

  always @(posedge clk) begin
    if (rst) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= s_rsp_valid;
    end
    if (s_rsp_valid) begin
      rsp_flit_reg <= s_rsp_flit;
    end
  end

  // Wire the payload to the datapath queue from here rather than through the
  // MSHR, to keep a 264-bit feedthrough out of the MSHR layout
  assign rsp_half_data   = rsp_flit_reg[`BBL_FLIT_DATA_MSB:`BBL_FLIT_DATA_LSB];
  assign rsp_half_poison = rsp_flit_reg[`BBL_FLIT_POISON_MSB:`BBL_FLIT_POISON_LSB];

  // A RspErr for a ReqWB closes its write-back window, since no FwdWBAck follows
  assign wb_fail = rsp_valid_reg &&
                   (rsp_flit_reg[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] == `BBL_RSP_ERR) &&
                   (rsp_flit_reg[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB+WB_W] == WB_TXN_BASE[`BBL_TXN_W-1:WB_W]);
  assign wb_fail_idx = rsp_flit_reg[`BBL_HDR_TXN_LSB+:WB_W];
  assign write_error = mshr_write_error || wb_fail;

  bbl_acc_rspq #(
      .DEPTH  (RSP_DEPTH),
      .CREDITS(RSP_CREDITS)
  ) rspq (
      .clk           (clk),
      .rst           (rst),
      .agent_id      (agent_id),
      .job_valid     (p2_job),
      .job_a_valid   (p2_job_a_valid),
      .job_a_type    (p2_job_a_type),
      .job_a_dst     (p2_job_a_dst),
      .job_a_mask    (p2_job_a_mask),
      .job_a_data    (p2_job_a_data),
      .job_b_valid   (p2_job_b_valid),
      .job_b_type    (p2_job_b_type),
      .job_b_dst     (p2_job_b_dst),
      .job_b_mask    (p2_job_b_mask),
      .job_b_data    (p2_job_b_data),
      .job_line      (p2_job_line),
      .job_req       (p2_job_req),
      .job_txn       (p2_job_txn),
      .job_htxn      (p2_job_htxn),
      .job_row       (job_row),
      .job_count     (job_count),
      .m_rsp_valid   (m_rsp_valid),
      .m_rsp_flit    (m_rsp_flit),
      .m_rsp_tx_ready(m_rsp_tx_ready),
      .m_rsp_credit  (m_rsp_credit),
      .m_rsp_rx_ready(m_rsp_rx_ready),
      .empty         (rspq_empty)
  );

  // Space for one more push after the one already in P2
  assign rsp_space = ({1'b0, job_count} + {3'b000, p2_job}) < RSP_DEPTH;
  assign req_space = ({1'b0, req_count} + {4'b0000, p2_req} + {4'b0000, retry_take}) < REQ_DEPTH;

  // Give a ReqWB the places beyond the four requests. Its write-back slot is
  // held until the FwdWBAck or RspErr that follows the send, so each slot has
  // at most one ReqWB queued, and an install or flush walk that has a slot
  // never waits for the request link.
  assign writeback_space = ({1'b0, req_count} + {4'b0000, req_push}) < REQ_QUEUE_DEPTH;

  // Select the bound by the kind that enters P1, from a flop
  always @(posedge clk) begin
    if (rst) begin
      p1_writeback_reg <= 1'b0;
    end else begin
      p1_writeback_reg <= install_take || clean_take;
    end
  end

  assign p1_req_space = p1_writeback_reg ? writeback_space : req_space;

  // Request injection: P2 first, then retries within the four places of
  // requests; a predicted forward leaves on the forward injection link instead
  assign retry_take = retry_valid && !p2_req_valid && (req_count < REQ_DEPTH);
  assign req_push = (p2_req_valid && !p2_req_fwd) || retry_take;

  // Queue the header alone, with the buffer that holds its data
  always @* begin
    req_push_type   = p2_req_type;
    req_push_line   = p2_req_line;
    req_push_mask   = p2_req_mask;
    req_push_txn    = p2_req_txn;
    req_push_src    = p2_req_src;
    req_push_buffer = p2_req_buffer;
    req_push_data   = p2_req_flit[`BBL_REQ_DATA_MSB:`BBL_REQ_DATA_LSB];
    req_push_poison = p2_req_flit[`BBL_REQ_POISON_MSB:`BBL_REQ_POISON_LSB];
    if (!p2_req_valid) begin
      req_push_type   = retry_type;
      req_push_line   = retry_line;
      req_push_mask   = retry_mask;
      req_push_txn    = {{(`BBL_TXN_W - IDX_W) {1'b0}}, retry_idx};
      req_push_src    = 2'd0;
      req_push_buffer = {IDX_W{1'b0}};
      req_push_data   = {`BBL_LINE_W{1'b0}};
      req_push_poison = {`BBL_MASK_W{1'b0}};
    end
  end

  bbl_acc_reqq #(
      .DEPTH  (REQ_QUEUE_DEPTH),
      .CREDITS(REQ_CREDITS),
      .IDX_W  (IDX_W),
      .WB_W   (WB_W)
  ) reqq (
      .clk           (clk),
      .rst           (rst),
      .agent_id      (agent_id),
      .s_valid       (req_push),
      .s_ready       (req_fifo_ready),
      .s_type        (req_push_type),
      .s_line        (req_push_line),
      .s_mask        (req_push_mask),
      .s_txn         (req_push_txn),
      .s_src         (req_push_src),
      .s_buffer      (req_push_buffer),
      .s_data        (req_push_data),
      .s_poison      (req_push_poison),
      .count         (req_count),
      .wcb_read_idx  (send_wcb_idx),
      .wcb_read_row  (send_wcb_row),
      .wb_read_idx   (send_wb_idx),
      .wb_read_row   (send_wb_row),
      .m_req_valid   (m_req_valid),
      .m_req_flit    (m_req_flit),
      .m_req_tx_ready(m_req_tx_ready),
      .m_req_credit  (m_req_credit),
      .m_req_rx_ready(m_req_rx_ready),
      .empty         (reqq_empty)
  );

  // Forward injection, idle where prediction is not built
  generate
    if (PRED_EN != 0) begin : predict_gen
      assign fwd_space = ({1'b0, fwdq_count} + {2'b00, p2_req && p2_req_fwd}) < FWDQ_DEPTH;
      assign fwdq_push = p2_req_valid && p2_req_fwd;

      bbl_acc_fwdq #(
          .DEPTH  (FWDQ_DEPTH),
          .CREDITS(FWD_CREDITS)
      ) fwdq (
          .clk           (clk),
          .rst           (rst),
          .push_valid    (fwdq_push),
          .push_flit     (p2_req_flit),
          .count         (fwdq_count),
          .m_fwd_valid   (m_fwd_valid),
          .m_fwd_flit    (m_fwd_flit),
          .m_fwd_tx_ready(m_fwd_tx_ready),
          .m_fwd_credit  (m_fwd_credit),
          .m_fwd_rx_ready(m_fwd_rx_ready),
          .empty         (fwdq_empty)
      );
    end else begin : no_predict_gen
      assign fwd_space      = 1'b0;
      assign fwdq_push      = 1'b0;
      assign fwdq_count     = {FWDQ_COUNT_W{1'b0}};
      assign fwdq_empty     = 1'b1;
      assign m_fwd_valid    = 1'b0;
      assign m_fwd_flit     = {`BBL_HALF_FLIT_W{1'b0}};
      assign m_fwd_tx_ready = 1'b0;
    end
  endgenerate

  // Quiesce: take no datapath request, close the forward link once nothing is
  // outstanding (a write-back still needs its FwdWBAck), then finish forwards
  assign quiet = dpq_empty && !issue_busy && !p2_valid && mshr_empty && wb_empty &&
                 reqq_empty && fwdq_empty && !init_busy && !flush_busy;
  assign idle = quiet && fwd_empty && rspq_empty && !rsp_valid_reg;
  assign fwd_stop_next = quiesce_req && (fwd_stop_reg || quiet);

  // Hold the ack until rx_ready has been low for three cycles. A forward can
  // still land in the cycle rx_ready falls and the one after, and it only
  // shows in idle a cycle after it lands.
  always @(posedge clk) begin
    if (rst) begin
      fwd_stop_reg    <= 1'b0;
      fwd_open_reg    <= 1'b0;
      fwd_closed_reg  <= 2'b00;
      quiesce_ack_reg <= 1'b0;
      idle_reg        <= 1'b0;
    end else begin
      fwd_stop_reg    <= fwd_stop_next;
      fwd_open_reg    <= !fwd_stop_next;
      fwd_closed_reg  <= {fwd_closed_reg[0], fwd_stop_reg} & {2{fwd_stop_next}};
      quiesce_ack_reg <= quiesce_req && fwd_closed_reg[1] && idle;
      idle_reg        <= idle;
    end
  end

  assign quiesce_ack = quiesce_ack_reg;

endmodule
