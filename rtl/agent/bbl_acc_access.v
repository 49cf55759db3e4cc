// Accelerator access and buffer write-out decision

`include "bbl_defs.vh"

module bbl_acc_access #(
    parameter PRED_EN = 1,
    parameter IDX_W   = 3
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // The clock, the agent and the prediction fields are read only where
    // prediction is built
    input  wire                       clk,
    input  wire [   `BBL_AGENT_W-1:0] agent_id,
    input  wire [               15:0] config_word,
    /* verilator lint_on UNUSEDSIGNAL */
    // Operation in P1
    input  wire                       p1_valid,
    input  wire [                2:0] p1_kind,
    input  wire [          IDX_W-1:0] p1_idx,
    input  wire [                1:0] p1_op,
    input  wire [`BBL_WORD_IDX_W-1:0] p1_word,
    input  wire [    `BBL_MASK_W-1:0] owned,
    input  wire [    `BBL_MASK_W-1:0] valid_now,
    // Miss status
    input  wire                       mshr_hit,
    input  wire [          IDX_W-1:0] mshr_idx,
    input  wire [                1:0] mshr_kind,
    input  wire [    `BBL_MASK_W-1:0] mshr_req_mask,
    input  wire [    `BBL_MASK_W-1:0] mshr_done_mask,
    input  wire                       mshr_free_any,
    input  wire [          IDX_W-1:0] mshr_free_idx,
    input  wire                       sink_valid,
    input  wire [          IDX_W-1:0] sink_idx,
    input  wire [    `BBL_MASK_W-1:0] sink_words,
    input  wire [          IDX_W-1:0] entry_wcb,
    input  wire [     `BBL_MSG_W-1:0] entry_send_type,
    input  wire [    `BBL_MASK_W-1:0] entry_refused_mask,
    // Write-coalescing buffer, write-back copies and queue space
    input  wire                       wcb_hit,
    input  wire [          IDX_W-1:0] wcb_idx,
    input  wire                       wcb_flight,
    input  wire [    `BBL_MASK_W-1:0] wcb_mask,
    input  wire                       wcb_free_any,
    input  wire [          IDX_W-1:0] wcb_free_idx,
    input  wire                       wb_spare,
    input  wire                       req_space,
    input  wire                       fwd_space,
    // Datapath result
    output reg                        dp_result_valid,
    output reg                        dp_reject,
    output reg                        dp_wait,
    output reg  [          IDX_W-1:0] dp_wait_mshr,
    // Miss status and buffer updates
    output reg                        alloc_en,
    output reg  [                1:0] alloc_kind,
    output reg  [    `BBL_MASK_W-1:0] alloc_req_mask,
    output reg  [    `BBL_MASK_W-1:0] alloc_own_mask,
    output reg                        alloc_reserve,
    output reg                        store_en,
    output reg                        store_alloc,
    output reg  [          IDX_W-1:0] store_idx,
    output reg                        wcb_evict,
    output reg                        wcb_line_flush,
    output reg                        flush_done,
    output reg                        flush_accept,
    output reg  [          IDX_W-1:0] wcb_release_idx,
    output reg                        resend_result,
    output reg                        resend_accept,
    // Shared array and buffer controls
    output reg                        touch_en,
    output reg                        data_rd_en,
    output reg                        data_wr_en,
    output reg  [    `BBL_MASK_W-1:0] data_wr_mask,
    output reg                        wcb_read_en,
    output reg  [          IDX_W-1:0] wcb_read_idx,
    output reg                        wcb_release,
    // Shared P2 next values
    output reg                        complete_next,
    output reg  [                1:0] complete_src_next,
    output reg                        amo_next,
    output reg                        write_next,
    output reg  [    `BBL_MASK_W-1:0] write_mask_next,
    output reg                        write_from_wcb_next,
    output reg                        req_next,
    output reg  [     `BBL_MSG_W-1:0] req_type_next,
    output reg  [    `BBL_MASK_W-1:0] req_mask_next,
    output reg  [     `BBL_TXN_W-1:0] req_txn_next,
    output reg  [                1:0] req_src_next,
    // Predicted forward in P2
    output wire                       p2_req_fwd,
    output wire [   `BBL_AGENT_W-1:0] p2_req_target
);

  // Operation kinds and datapath codes
  localparam [2:0] KIND_DP = 3'd0;
  localparam [2:0] KIND_FLUSH = 3'd2;
  localparam [2:0] KIND_RESEND = 3'd5;
  localparam [1:0] DP_LOAD = 2'd0;
  localparam [1:0] DP_STORE = 2'd1;
  localparam [1:0] DP_AMO = 2'd2;

  // Miss kinds
  localparam [1:0] MISS_READ = 2'd0;
  localparam [1:0] MISS_AMO = 2'd1;
  localparam [1:0] MISS_FLUSH_O = 2'd2;
  localparam [1:0] MISS_FLUSH_WT = 2'd3;

  // Completion and request data sources
  localparam [1:0] FROM_NONE = 2'd0;
  localparam [1:0] FROM_CACHE = 2'd1;
  localparam [1:0] FROM_WCB = 2'd2;
  localparam [1:0] FROM_AMO = 2'd3;
  localparam [1:0] REQ_FROM_WCB = 2'd1;

  // Configuration
  wire                    read_odata;
  wire                    write_through;
  wire                    write_forward;
  wire [`BBL_AGENT_W-1:0] read_target;
  wire [`BBL_AGENT_W-1:0] write_target;
  wire                    read_predict;
  wire                    write_predict;

  // Decision scratch
  reg  [ `BBL_MASK_W-1:0] word_bit;
  reg  [ `BBL_MASK_W-1:0] miss_mask;
  reg                     predict;
  /* verilator lint_off UNUSEDSIGNAL */
  // Registered only where prediction is built
  reg                     req_fwd_next;
  reg  [`BBL_AGENT_W-1:0] req_target_next;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                    is_dp;
  wire                    is_flush;
  wire                    is_resend;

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

  assign is_dp = p1_valid && (p1_kind == KIND_DP);
  assign is_flush = p1_valid && (p1_kind == KIND_FLUSH);
  assign is_resend = p1_valid && (p1_kind == KIND_RESEND);

  function automatic accelerator;
    input [`BBL_AGENT_W-1:0] agent;
    reg [`BBL_AGENTS*`BBL_CLASS_W-1:0] class_map;
    begin
      class_map   = `BBL_CLASS_MAP_RESET;
      accelerator = (class_map[agent*`BBL_CLASS_W+:`BBL_CLASS_W] == `BBL_CLASS_ACC);
    end
  endfunction

  // Decide the datapath operation, buffer flush or re-send
  always @* begin
    touch_en            = 1'b0;
    data_rd_en          = 1'b0;
    data_wr_en          = 1'b0;
    data_wr_mask        = {`BBL_MASK_W{1'b0}};
    dp_result_valid     = 1'b0;
    dp_reject           = 1'b0;
    dp_wait             = 1'b0;
    dp_wait_mshr        = mshr_idx;
    alloc_en            = 1'b0;
    alloc_kind          = MISS_READ;
    alloc_req_mask      = {`BBL_MASK_W{1'b0}};
    alloc_own_mask      = {`BBL_MASK_W{1'b0}};
    alloc_reserve       = 1'b0;
    store_en            = 1'b0;
    store_alloc         = 1'b0;
    store_idx           = wcb_idx;
    wcb_read_en         = 1'b0;
    wcb_read_idx        = wcb_idx;
    wcb_evict           = 1'b0;
    wcb_line_flush      = 1'b0;
    flush_done          = 1'b0;
    flush_accept        = 1'b0;
    wcb_release         = 1'b0;
    wcb_release_idx     = entry_wcb;
    resend_result       = 1'b0;
    resend_accept       = 1'b0;

    complete_next       = 1'b0;
    complete_src_next   = FROM_NONE;
    amo_next            = 1'b0;
    write_next          = 1'b0;
    write_mask_next     = {`BBL_MASK_W{1'b0}};
    write_from_wcb_next = 1'b0;
    req_next            = 1'b0;
    req_type_next       = `BBL_REQ_V;
    req_mask_next       = {`BBL_MASK_W{1'b0}};
    req_txn_next        = {{(`BBL_TXN_W - IDX_W) {1'b0}}, mshr_free_idx};
    req_src_next        = FROM_NONE;
    req_fwd_next        = 1'b0;
    req_target_next     = read_target;

    word_bit            = {`BBL_MASK_W{1'b0}};
    word_bit[p1_word]   = 1'b1;
    miss_mask           = {`BBL_MASK_W{1'b0}};
    predict             = 1'b0;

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
  end

endmodule
