// Accelerator line operations and P2 register

`include "bbl_defs.vh"

module bbl_acc_line #(
    parameter SET_W   = 6,
    parameter WAYS    = 4,
    parameter WAY_W   = 2,
    parameter TAG_W   = `BBL_LINE_ADDR_W - SET_W,
    parameter STATE_W = 4 * `BBL_WORDS,
    parameter EPOCH_W = 3,
    parameter IDX_W   = 3,
    parameter WB_W    = 2
) (
    input  wire                        clk,
    input  wire                        rst,
    // Operation in P1
    input  wire                        p1_valid,
    input  wire [                 2:0] p1_kind,
    input  wire [`BBL_LINE_ADDR_W-1:0] p1_line,
    input  wire [           IDX_W-1:0] p1_idx,
    input  wire [ `BBL_WORD_IDX_W-1:0] p1_word,
    input  wire [     `BBL_WORD_W-1:0] p1_wdata,
    input  wire [      `BBL_AMO_W-1:0] p1_amo,
    input  wire                        p1_init,
    // Arrays
    input  wire [      WAYS*TAG_W-1:0] tags,
    input  wire [    WAYS*STATE_W-1:0] states,
    input  wire [            WAYS-2:0] plru_bits,
    input  wire [            WAYS-1:0] pinned_ways,
    input  wire [         EPOCH_W-1:0] epoch,
    // Miss status entry to install
    input  wire [                 1:0] entry_kind,
    input  wire [     `BBL_MASK_W-1:0] entry_req_mask,
    input  wire [     `BBL_MASK_W-1:0] entry_got_mask,
    input  wire [     `BBL_MASK_W-1:0] entry_err_mask,
    input  wire [     `BBL_MASK_W-1:0] entry_own_mask,
    input  wire                        entry_pin,
    input  wire [           WAY_W-1:0] entry_pin_way,
    input  wire [         EPOCH_W-1:0] entry_epoch,
    input  wire                        entry_reserve,
    input  wire [           IDX_W-1:0] entry_wcb,
    input  wire [           IDX_W-1:0] entry_dp_idx,
    input  wire [      `BBL_AMO_W-1:0] entry_amo,
    input  wire [     `BBL_WORD_W-1:0] entry_operand,
    input  wire [ `BBL_WORD_IDX_W-1:0] entry_word,
    // Write-back copies and queue space
    input  wire                        wb_free_any,
    input  wire [            WB_W-1:0] wb_free_idx,
    input  wire                        wb_spare,
    input  wire                        req_space,
    // Access decision
    input  wire                        dp_reject,
    input  wire                        dp_wait,
    input  wire                        access_touch_en,
    input  wire                        access_data_rd_en,
    input  wire                        access_data_wr_en,
    input  wire [     `BBL_MASK_W-1:0] access_data_wr_mask,
    input  wire                        access_wcb_read_en,
    input  wire [           IDX_W-1:0] access_wcb_read_idx,
    input  wire                        access_wcb_release,
    input  wire                        access_complete_next,
    input  wire [                 1:0] access_complete_src_next,
    input  wire                        access_amo_next,
    input  wire                        access_write_next,
    input  wire [     `BBL_MASK_W-1:0] access_write_mask_next,
    input  wire                        access_write_from_wcb_next,
    input  wire                        access_req_next,
    input  wire [      `BBL_MSG_W-1:0] access_req_type_next,
    input  wire [     `BBL_MASK_W-1:0] access_req_mask_next,
    input  wire [      `BBL_TXN_W-1:0] access_req_txn_next,
    input  wire [                 1:0] access_req_src_next,
    // Forward answer
    input  wire                        answer_read,
    input  wire                        answer_write,
    input  wire [     `BBL_MASK_W-1:0] answer_write_mask,
    input  wire                        answer_state_write,
    input  wire [         STATE_W-1:0] answer_state,
    // Lookup
    output wire [            WAYS-1:0] hit_ways,
    output wire                        hit,
    output wire [         STATE_W-1:0] hit_state,
    output wire [     `BBL_MASK_W-1:0] owned,
    output wire [     `BBL_MASK_W-1:0] valid_now,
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
    // Miss status and buffer updates
    output reg                         alloc_pin,
    output reg  [           WAY_W-1:0] alloc_pin_way,
    output reg                         install_done,
    output reg                         install_reject,
    output reg                         buffer_read_en,
    output reg                         wcb_read_en,
    output reg  [           IDX_W-1:0] wcb_read_idx,
    output reg                         wcb_release,
    // Set walk and flush walk results
    output reg                         walk_last_done,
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
    output reg                         p2_wb,
    output reg  [            WB_W-1:0] p2_wb_idx
);

  // Operation kinds
  localparam [2:0] KIND_INSTALL = 3'd1;
  localparam [2:0] KIND_FORWARD = 3'd3;
  localparam [2:0] KIND_WALK = 3'd4;
  localparam [2:0] KIND_CLEAN = 3'd6;

  // Miss kinds
  localparam [1:0] MISS_READ = 2'd0;
  localparam [1:0] MISS_AMO = 2'd1;
  localparam [1:0] MISS_FLUSH_O = 2'd2;
  localparam [1:0] MISS_FLUSH_WT = 2'd3;

  // Word states: Valid carries its epoch in the low bits
  localparam [3:0] WORD_OWNED = 4'b0001;

  // Completion and request data sources
  localparam [1:0] FROM_AMO = 2'd3;
  localparam [1:0] REQ_FROM_VICTIM = 2'd2;

  localparam [`BBL_TXN_W-1:0] WB_TXN_BASE = 5'd8;
  localparam [SET_W-1:0] LAST_SET = {SET_W{1'b1}};

  // Lookup
  wire    [           SET_W-1:0] set;
  wire    [           TAG_W-1:0] tag;
  wire    [                 3:0] valid_code;
  wire    [           WAY_W-1:0] hit_way;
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

  // Decision scratch
  reg     [     `BBL_MASK_W-1:0] install_own;
  reg     [     `BBL_MASK_W-1:0] install_valid;
  reg     [     `BBL_MASK_W-1:0] data_ok;
  reg     [     `BBL_MASK_W-1:0] write_words;
  reg     [         STATE_W-1:0] new_state;
  reg     [           WAY_W-1:0] target_way;
  reg                            allocate;
  reg                            proceed;
  reg                            evict_owned;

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
  reg                            wb_next;

  wire                           is_install;
  wire                           is_forward;
  wire                           is_walk;
  wire                           is_clean;

  integer                        way;
  integer                        word;

  assign set = p1_line[SET_W-1:0];
  assign tag = p1_line[`BBL_LINE_ADDR_W-1:SET_W];
  assign valid_code = {1'b1, epoch};
  assign is_install = p1_valid && (p1_kind == KIND_INSTALL);
  assign is_forward = p1_valid && (p1_kind == KIND_FORWARD);
  assign is_walk = p1_valid && (p1_kind == KIND_WALK);
  assign is_clean = p1_valid && (p1_kind == KIND_CLEAN);

  bbl_acc_match #(
      .WAYS   (WAYS),
      .WAY_W  (WAY_W),
      .TAG_W  (TAG_W),
      .STATE_W(STATE_W),
      .EPOCH_W(EPOCH_W)
  ) tag_match (
      .tag          (tag),
      .tags         (tags),
      .states       (states),
      .plru_bits    (plru_bits),
      .pinned_ways  (pinned_ways),
      .entry_pin    (entry_pin),
      .entry_pin_way(entry_pin_way),
      .epoch        (epoch),
      .hit_ways     (hit_ways),
      .hit          (hit),
      .hit_way      (hit_way),
      .hit_state    (hit_state),
      .owned        (owned),
      .valid_now    (valid_now),
      .swept        (swept),
      .victim_any   (victim_any),
      .victim_way   (victim_way),
      .victim_owned (victim_owned),
      .victim_tag   (victim_tag),
      .clean_any    (clean_any),
      .clean_way    (clean_way),
      .clean_tag    (clean_tag),
      .clean_state  (clean_state),
      .clean_owned  (clean_owned)
  );

  // Decide the line operation, starting from the access decision, which
  // leaves every field idle outside datapath, flush and re-send operations
  always @* begin
    tag_wr_en            = 1'b0;
    tag_wr_tags          = tags;
    tag_wr_states        = states;
    way_write            = 1'b0;
    write_way            = hit_way;
    touch_en             = access_touch_en;
    touch_way            = hit_way;
    data_rd_en           = access_data_rd_en;
    data_rd_addr         = {set, hit_way};
    data_wr_en           = access_data_wr_en;
    data_wr_addr         = {set, hit_way};
    data_wr_mask         = access_data_wr_mask;
    alloc_pin            = hit;
    alloc_pin_way        = hit_way;
    install_done         = 1'b0;
    install_reject       = 1'b0;
    buffer_read_en       = 1'b0;
    wcb_read_en          = access_wcb_read_en;
    wcb_read_idx         = access_wcb_read_idx;
    wcb_release          = access_wcb_release;
    walk_last_done       = 1'b0;
    clean_result         = 1'b0;
    clean_done           = 1'b0;

    complete_next        = access_complete_next;
    complete_src_next    = access_complete_src_next;
    complete_error_next  = 1'b0;
    complete_idx_next    = p1_idx;
    amo_next             = access_amo_next;
    amo_from_buffer_next = 1'b0;
    amo_code_next        = p1_amo;
    operand_next         = p1_wdata;
    word_next            = p1_word;
    write_next           = access_write_next;
    write_addr_next      = {set, hit_way};
    write_mask_next      = access_write_mask_next;
    write_from_wcb_next  = access_write_from_wcb_next;
    req_next             = access_req_next;
    req_type_next        = access_req_type_next;
    req_line_next        = p1_line;
    req_mask_next        = access_req_mask_next;
    req_txn_next         = access_req_txn_next;
    req_src_next         = access_req_src_next;
    wb_next              = 1'b0;

    install_own          = {`BBL_MASK_W{1'b0}};
    install_valid        = {`BBL_MASK_W{1'b0}};
    data_ok              = entry_got_mask & ~entry_err_mask;
    write_words          = {`BBL_MASK_W{1'b0}};
    new_state            = hit_state;
    target_way           = hit_way;
    allocate             = 1'b0;
    proceed              = 1'b0;
    evict_owned          = 1'b0;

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
      data_rd_en   = answer_read;
      data_wr_en   = answer_write;
      data_wr_mask = answer_write_mask;
      new_state    = answer_state;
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
    end else begin
      p2_valid    <= p1_valid;
      p2_complete <= complete_next && !dp_reject && !dp_wait;
      p2_amo      <= amo_next;
      p2_write    <= write_next;
      p2_req      <= req_next;
      p2_wb       <= wb_next;
    end
    p2_complete_idx <= complete_idx_next;
    p2_complete_src <= complete_src_next;
    p2_complete_error <= complete_error_next;
    p2_word <= word_next;
    p2_amo_from_buffer <= amo_from_buffer_next;
    p2_amo_code <= amo_code_next;
    p2_operand <= operand_next;
    p2_write_addr <= write_addr_next;
    p2_write_mask <= write_mask_next;
    p2_write_from_wcb <= write_from_wcb_next;
    p2_req_type <= req_type_next;
    p2_req_line <= req_line_next;
    p2_req_mask <= req_mask_next;
    p2_req_txn <= req_txn_next;
    p2_req_src <= req_src_next;
    p2_req_buffer      <= (req_src_next == REQ_FROM_VICTIM) ? {{(IDX_W - WB_W) {1'b0}}, wb_free_idx} :
                          wcb_read_idx;
    p2_wb_idx <= wb_free_idx;
  end

endmodule
