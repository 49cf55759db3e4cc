// Accelerator miss status holding registers

`include "bbl_defs.vh"

module bbl_acc_mshr #(
    parameter PRED_EN = 1,
    parameter ENTRIES = 8,
    parameter IDX_W   = 3,
    parameter EPOCH_W = 3,
    parameter SET_W   = 6,
    parameter WAYS    = 4,
    parameter WAY_W   = 2,
    parameter WCB_W   = 3,
    parameter DPQ_W   = 3,
    parameter COUNT_W = $clog2(ENTRIES + 1),
    parameter LANE_W  = `BBL_WORD_W + 1,
    parameter ROW_W   = LANE_W * `BBL_WORDS,
    parameter BACKOFF = 8
) (
    input  wire                           clk,
    input  wire                           rst,
    input  wire [                    7:0] retry_limit,
    // Line search in P0, result in P1
    input  wire [   `BBL_LINE_ADDR_W-1:0] search_line,
    output reg                            lookup_hit,
    output reg  [              IDX_W-1:0] lookup_idx,
    output reg  [                    1:0] lookup_kind,
    output reg  [        `BBL_MASK_W-1:0] lookup_req_mask,
    output reg  [        `BBL_MASK_W-1:0] lookup_done_mask,
    output reg  [        `BBL_MASK_W-1:0] lookup_own_mask,
    output reg  [               WAYS-1:0] pinned_ways,
    output reg                            free_any,
    output reg  [              IDX_W-1:0] free_idx,
    output reg  [            COUNT_W-1:0] reserved_count,
    input  wire                           reserve_ok,
    // Allocation in P1
    input  wire                           alloc_en,
    input  wire [                    1:0] alloc_kind,
    input  wire [   `BBL_LINE_ADDR_W-1:0] alloc_line,
    input  wire [        `BBL_MASK_W-1:0] alloc_req_mask,
    input  wire [        `BBL_MASK_W-1:0] alloc_own_mask,
    input  wire [            EPOCH_W-1:0] alloc_epoch,
    input  wire                           alloc_reserve,
    input  wire [              WCB_W-1:0] alloc_wcb,
    input  wire                           alloc_pin,
    input  wire [              WAY_W-1:0] alloc_pin_way,
    input  wire [              DPQ_W-1:0] alloc_dp_idx,
    input  wire [         `BBL_AMO_W-1:0] alloc_amo,
    input  wire [        `BBL_WORD_W-1:0] alloc_operand,
    input  wire [    `BBL_WORD_IDX_W-1:0] alloc_word,
    // Response ejection, one flit per cycle: the header from the link, the
    // payload from the cache's flit register a cycle later
    input  wire                           link_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The sink needs only type, txn, mask and half
    input  wire [   `BBL_HALF_FLIT_W-1:0] link_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [        `BBL_HALF_W-1:0] rsp_half_data,
    input  wire [    `BBL_HALF_WORDS-1:0] rsp_half_poison,
    output reg                            sink_valid,
    output wire [              IDX_W-1:0] sink_idx,
    output reg  [        `BBL_MASK_W-1:0] sink_words,
    output wire                           sink_txn_valid,
    output wire                           sink_data_type,
    output wire                           sink_err_type,
    output wire [        `BBL_MASK_W-1:0] sink_flit_words,
    output reg  [ENTRIES*`BBL_MASK_W-1:0] pending_words,
    // Retry requests
    output reg                            retry_valid,
    output reg  [              IDX_W-1:0] retry_idx,
    output wire [         `BBL_MSG_W-1:0] retry_type,
    output wire [   `BBL_LINE_ADDR_W-1:0] retry_line,
    output wire [        `BBL_MASK_W-1:0] retry_mask,
    input  wire                           retry_take,
    // Write-through re-sends, which take their data from the buffer in P1
    output reg                            resend_valid,
    output reg  [              IDX_W-1:0] resend_idx,
    output wire [   `BBL_LINE_ADDR_W-1:0] resend_line,
    input  wire                           resend_take,
    input  wire                           resend_result,
    input  wire                           resend_accept,
    // Installs
    output reg                            install_valid,
    output reg  [              IDX_W-1:0] install_idx,
    output wire [   `BBL_LINE_ADDR_W-1:0] install_line,
    input  wire                           install_take,
    input  wire                           install_done,
    input  wire                           install_reject,
    // Entry fields for the install in P1, read from the entry chosen in P0
    input  wire [              IDX_W-1:0] entry_read_idx,
    output wire [                    1:0] entry_kind,
    output wire [        `BBL_MASK_W-1:0] entry_req_mask,
    output wire [        `BBL_MASK_W-1:0] entry_got_mask,
    output wire [        `BBL_MASK_W-1:0] entry_err_mask,
    output wire [        `BBL_MASK_W-1:0] entry_own_mask,
    output wire                           entry_pin,
    output wire [              WAY_W-1:0] entry_pin_way,
    output wire [            EPOCH_W-1:0] entry_epoch,
    output wire                           entry_reserve,
    output wire [              WCB_W-1:0] entry_wcb,
    output wire [              DPQ_W-1:0] entry_dp_idx,
    output wire [         `BBL_AMO_W-1:0] entry_amo,
    output wire [        `BBL_WORD_W-1:0] entry_operand,
    output wire [    `BBL_WORD_IDX_W-1:0] entry_word,
    output wire [         `BBL_MSG_W-1:0] entry_send_type,
    output wire [        `BBL_MASK_W-1:0] entry_refused_mask,
    // Line buffer read in P1, row in P2
    input  wire                           buffer_read_en,
    output wire [              ROW_W-1:0] buffer_row,
    output reg                            write_error,
    output wire                           empty
);

  localparam FIELDS_W = EPOCH_W + WCB_W + DPQ_W + `BBL_AMO_W + `BBL_WORD_W + `BBL_WORD_IDX_W;
  localparam [1:0] KIND_READ = 2'd0;
  localparam [1:0] KIND_FLUSH_WT = 2'd3;
  localparam BACKOFF_W = $clog2(BACKOFF + 1);
  localparam [BACKOFF_W-1:0] BACKOFF_COUNT = BACKOFF;
  localparam [`BBL_MASK_W-1:0] LOW_HALF = {{`BBL_HALF_WORDS{1'b0}}, {`BBL_HALF_WORDS{1'b1}}};
  localparam [COUNT_W-1:0] HELD_LIMIT = WAYS - 1;
  localparam [COUNT_W-1:0] HELD_BEFORE = WAYS - 2;

  reg     [         ENTRIES-1:0] valid_reg;
  reg     [                 1:0] kind_reg          [0:ENTRIES-1];
  reg     [`BBL_LINE_ADDR_W-1:0] line_reg          [0:ENTRIES-1];
  reg     [     `BBL_MASK_W-1:0] req_reg           [0:ENTRIES-1];
  reg     [     `BBL_MASK_W-1:0] own_reg           [0:ENTRIES-1];
  reg     [     `BBL_MASK_W-1:0] out_reg           [0:ENTRIES-1];
  reg     [     `BBL_MASK_W-1:0] refused_reg       [0:ENTRIES-1];
  reg     [     `BBL_MASK_W-1:0] got_reg           [0:ENTRIES-1];
  reg     [     `BBL_MASK_W-1:0] err_reg           [0:ENTRIES-1];
  reg     [                 7:0] nacks_reg         [0:ENTRIES-1];
  reg     [         ENTRIES-1:0] reserve_reg;
  reg     [         ENTRIES-1:0] send_reg;
  reg     [         ENTRIES-1:0] resending_reg;
  reg     [         ENTRIES-1:0] write_kind;
  reg     [         ENTRIES-1:0] installing_reg;
  reg     [         ENTRIES-1:0] blocked_reg;
  reg     [         ENTRIES-1:0] pin_reg;
  reg     [      `BBL_MSG_W-1:0] send_type_reg     [0:ENTRIES-1];
  reg     [           WAY_W-1:0] pin_way_reg       [0:ENTRIES-1];
  reg     [       BACKOFF_W-1:0] backoff_reg;
  wire    [        FIELDS_W-1:0] entry_fields;
  reg     [           IDX_W-1:0] entry_idx_reg;

  // Line search
  reg     [         ENTRIES-1:0] line_match;
  reg     [         ENTRIES-1:0] pin_match;
  reg     [         ENTRIES-1:0] pin_held;
  reg     [         COUNT_W-1:0] held_count;
  reg                            set_held;
  reg                            set_held_reg;
  reg     [         ENTRIES-1:0] line_match_reg;
  reg     [         ENTRIES-1:0] pin_match_reg;
  wire                           alloc_same_line;
  wire                           alloc_same_set;

  // Response header and decode
  reg                            rsp_valid_reg;
  reg     [      `BBL_MSG_W-1:0] rsp_type_reg;
  reg     [      `BBL_TXN_W-1:0] rsp_txn_reg;
  reg     [     `BBL_MASK_W-1:0] rsp_mask_reg;
  reg                            rsp_half_reg;
  wire    [      `BBL_MSG_W-1:0] rsp_type;
  wire    [      `BBL_TXN_W-1:0] rsp_txn;
  wire    [     `BBL_MASK_W-1:0] rsp_mask;
  wire                           rsp_half;
  wire    [     `BBL_MASK_W-1:0] rsp_half_words;
  wire                           rsp_known;
  wire                           rsp_data_type;
  wire                           rsp_ack_type;
  wire                           rsp_nack_type;
  wire                           rsp_err_type;
  wire    [           IDX_W-1:0] rsp_idx;
  wire                           rsp_txn_valid;
  reg     [     `BBL_MASK_W-1:0] sink_data_words;
  reg     [     `BBL_MASK_W-1:0] sink_err_words;
  reg     [     `BBL_MASK_W-1:0] sink_ack_words;
  reg     [     `BBL_MASK_W-1:0] sink_nack_words;
  reg     [           ROW_W-1:0] sink_row;

  // Retry scheduling
  reg                            schedule_valid;
  reg     [           IDX_W-1:0] schedule_idx;
  reg                            schedule_escalate;
  reg                            schedule_limit;
  wire                           schedule_go;
  wire    [      `BBL_MSG_W-1:0] write_retry_type;

  integer                        entry;
  integer                        word;

  // Register the header beside the cache's flit register, so that every
  // sink output leaves a flop of this unit
  always @(posedge clk) begin
    if (rst) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= link_valid;
    end
    if (link_valid) begin
      rsp_type_reg <= link_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB];
      rsp_txn_reg  <= link_flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB];
      rsp_mask_reg <= link_flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB];
      rsp_half_reg <= link_flit[`BBL_HDR_HALF_BIT];
    end
  end

  assign rsp_type = rsp_type_reg;
  assign rsp_txn = rsp_txn_reg;
  assign rsp_mask = rsp_mask_reg;
  assign rsp_half = rsp_half_reg;
  assign rsp_half_words = rsp_half ? ~LOW_HALF : LOW_HALF;
  assign rsp_idx = rsp_txn[IDX_W-1:0];
  assign rsp_txn_valid = rsp_valid_reg && (rsp_txn[`BBL_TXN_W-1:IDX_W] == {(`BBL_TXN_W - IDX_W) {1'b0}});
  assign rsp_known = rsp_txn_valid && valid_reg[rsp_idx];
  assign rsp_data_type    = (rsp_type == `BBL_RSP_V) || (rsp_type == `BBL_RSP_S) ||
                            (rsp_type == `BBL_RSP_ODATA);
  assign rsp_ack_type = (rsp_type == `BBL_RSP_O) || (rsp_type == `BBL_RSP_WT);
  assign rsp_nack_type = (rsp_type == `BBL_RSP_NACK);
  assign rsp_err_type = (rsp_type == `BBL_RSP_ERR);

  assign sink_idx = rsp_idx;

  // Pass the flit fields and outstanding words to the datapath queue
  assign sink_txn_valid = rsp_txn_valid;
  assign sink_data_type = rsp_data_type;
  assign sink_err_type = rsp_err_type;
  assign sink_flit_words = rsp_mask & rsp_half_words;

  always @* begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      pending_words[entry*`BBL_MASK_W+:`BBL_MASK_W] =
          valid_reg[entry] ? out_reg[entry] : {`BBL_MASK_W{1'b0}};
    end
  end

  // Sort the words of the flit
  always @* begin
    sink_valid      = rsp_known;
    sink_data_words = {`BBL_MASK_W{1'b0}};
    sink_ack_words  = {`BBL_MASK_W{1'b0}};
    sink_nack_words = {`BBL_MASK_W{1'b0}};
    sink_err_words  = {`BBL_MASK_W{1'b0}};
    if (rsp_known) begin
      if (rsp_data_type) begin
        sink_data_words = rsp_mask & rsp_half_words & out_reg[rsp_idx];
      end
      if (rsp_ack_type) begin
        sink_ack_words = rsp_mask & out_reg[rsp_idx];
      end
      if (rsp_nack_type) begin
        sink_nack_words = rsp_mask & out_reg[rsp_idx];
      end
      if (rsp_err_type) begin
        sink_err_words = out_reg[rsp_idx];
      end
    end
    sink_words  = sink_data_words | sink_ack_words | sink_nack_words | sink_err_words;
    write_error = rsp_known && rsp_err_type && (kind_reg[rsp_idx] != KIND_READ);
  end

  // Place the half in the line buffer row
  always @* begin
    for (word = 0; word < `BBL_WORDS; word = word + 1) begin
      sink_row[word*LANE_W+:LANE_W] = {
        rsp_half_poison[word%`BBL_HALF_WORDS],
        rsp_half_data[(word%`BBL_HALF_WORDS)*`BBL_WORD_W+:`BBL_WORD_W]
      };
    end
  end

  // Enable the write on the flit type alone and let the mask select the
  // words. The enable then skips the entry select and the mask reduction,
  // which left this path 42 ps of slack at 2,604 ps.
  bbl_ram_1r1w #(
      .WIDTH  (ROW_W),
      .DEPTH  (ENTRIES),
      .WMASK_W(`BBL_WORDS)
  ) line_buffer (
      .clk    (clk),
      .rd_en  (buffer_read_en),
      .rd_addr(entry_idx_reg),
      .rd_data(buffer_row),
      .wr_en  (rsp_valid_reg && rsp_data_type),
      .wr_addr(rsp_idx),
      .wr_data(sink_row),
      .wr_mask(sink_data_words)
  );

  // Keep the fields that only an install or re-send reads in a register
  // file. An entry is never chosen in P0 in the cycle it is allocated.
  bbl_ram_1r1w #(
      .WIDTH     (FIELDS_W),
      .DEPTH     (ENTRIES),
      .WMASK_W   (1),
      .FLOP_LIMIT(0)
  ) field_ram (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(entry_read_idx),
      .rd_data(entry_fields),
      .wr_en  (alloc_en),
      .wr_addr(free_idx),
      .wr_data({alloc_epoch, alloc_wcb, alloc_dp_idx, alloc_amo, alloc_operand, alloc_word}),
      .wr_mask(1'b1)
  );

  assign {entry_epoch, entry_wcb, entry_dp_idx, entry_amo, entry_operand, entry_word} = entry_fields;

  // Search the entries for the line that enters P1. An entry allocated in
  // this cycle is matched on the allocated line, and one freed in this cycle
  // is dropped in P1 by its valid bit, so the result in P1 is exact.
  assign alloc_same_line = alloc_en && (alloc_line == search_line);
  assign alloc_same_set  = alloc_en && alloc_pin &&
                           (alloc_line[SET_W-1:0] == search_line[SET_W-1:0]);

  always @* begin
    held_count = {COUNT_W{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      line_match[entry] = (valid_reg[entry] && line_reg[entry] == search_line) ||
                          (alloc_same_line && free_idx == entry[IDX_W-1:0]);
      pin_held[entry]   = valid_reg[entry] && pin_reg[entry] &&
                          line_reg[entry][SET_W-1:0] == search_line[SET_W-1:0];
      pin_match[entry] = pin_held[entry] || (alloc_same_set && free_idx == entry[IDX_W-1:0]);
      held_count = held_count + {{(COUNT_W - 1) {1'b0}}, pin_held[entry]};
    end
  end

  // Hold back a miss in a set whose pending misses hold all ways but one, so
  // that an install without a pin always finds a way. The allocation of this
  // cycle is added apart to keep alloc_en off the count, and an entry that
  // retires before P1 still counts, which only delays a miss by a cycle.
  always @* begin
    set_held = (held_count >= HELD_LIMIT) || (alloc_same_set && held_count >= HELD_BEFORE);
  end

  // Hold the search and the P0 entry for P1
  always @(posedge clk) begin
    line_match_reg <= line_match;
    pin_match_reg  <= pin_match;
    entry_idx_reg  <= entry_read_idx;
  end

  // Register the set limit for P1
  always @(posedge clk) begin
    if (rst) begin
      set_held_reg <= 1'b0;
    end else begin
      set_held_reg <= set_held;
    end
  end

  // Read the entry found, the set pins and the free entry
  always @* begin
    lookup_hit       = 1'b0;
    lookup_idx       = {IDX_W{1'b0}};
    lookup_kind      = KIND_READ;
    lookup_req_mask  = {`BBL_MASK_W{1'b0}};
    lookup_done_mask = {`BBL_MASK_W{1'b0}};
    lookup_own_mask  = {`BBL_MASK_W{1'b0}};
    pinned_ways      = {WAYS{1'b0}};
    free_any         = 1'b0;
    free_idx         = {IDX_W{1'b0}};
    reserved_count   = {COUNT_W{1'b0}};
    for (entry = ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      if (valid_reg[entry] && line_match_reg[entry]) begin
        lookup_hit       = 1'b1;
        lookup_idx       = entry[IDX_W-1:0];
        lookup_kind      = kind_reg[entry];
        lookup_req_mask  = req_reg[entry];
        lookup_done_mask = got_reg[entry] | err_reg[entry];
        lookup_own_mask  = own_reg[entry];
      end
      if (valid_reg[entry] && pin_match_reg[entry]) begin
        pinned_ways[pin_way_reg[entry]] = 1'b1;
      end
      if (!valid_reg[entry]) begin
        free_any = 1'b1;
        free_idx = entry[IDX_W-1:0];
      end
      if (valid_reg[entry] && reserve_reg[entry]) begin
        reserved_count = reserved_count + 1'b1;
      end
    end
    free_any = free_any && !set_held_reg;
  end

  // Write-through entries re-send buffer data through the pipeline
  always @* begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      write_kind[entry] = (kind_reg[entry] == KIND_FLUSH_WT);
    end
  end

  // Choose the entry whose refused words go out next
  always @* begin
    schedule_valid    = 1'b0;
    schedule_idx      = {IDX_W{1'b0}};
    schedule_escalate = 1'b0;
    schedule_limit    = 1'b0;
    for (entry = ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      if (valid_reg[entry] && !send_reg[entry] && out_reg[entry] == {`BBL_MASK_W{1'b0}} &&
          refused_reg[entry] != {`BBL_MASK_W{1'b0}}) begin
        schedule_valid = 1'b1;
        schedule_idx = entry[IDX_W-1:0];
        schedule_limit = ({1'b0, nacks_reg[entry]} + 1'b1 >= {1'b0, retry_limit});
        schedule_escalate = (kind_reg[entry] == KIND_READ) && !reserve_reg[entry] && schedule_limit;
      end
    end
  end

  // An escalation holds a write-back slot like any ownership request
  assign schedule_go = schedule_valid && (!schedule_escalate || (reserve_ok && !alloc_en));

  // Retry a write-through as WTfwd until its last try
  generate
    if (PRED_EN != 0) begin : pred_gen
      assign write_retry_type = schedule_limit ? `BBL_REQ_WT : `BBL_REQ_WTFWD;
    end else begin : pred_none_gen
      assign write_retry_type = `BBL_REQ_WT;
    end
  endgenerate

  // Offer pending retries and ready installs
  always @* begin
    retry_valid   = 1'b0;
    retry_idx     = {IDX_W{1'b0}};
    resend_valid  = 1'b0;
    resend_idx    = {IDX_W{1'b0}};
    install_valid = 1'b0;
    install_idx   = {IDX_W{1'b0}};
    for (entry = ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      if (valid_reg[entry] && send_reg[entry] && !write_kind[entry]) begin
        retry_valid = 1'b1;
        retry_idx   = entry[IDX_W-1:0];
      end
      if (valid_reg[entry] && send_reg[entry] && write_kind[entry] && !resending_reg[entry]) begin
        resend_valid = 1'b1;
        resend_idx   = entry[IDX_W-1:0];
      end
      if (valid_reg[entry] && !send_reg[entry] && !installing_reg[entry] &&
          !blocked_reg[entry] && out_reg[entry] == {`BBL_MASK_W{1'b0}} &&
          refused_reg[entry] == {`BBL_MASK_W{1'b0}}) begin
        install_valid = 1'b1;
        install_idx   = entry[IDX_W-1:0];
      end
    end
  end

  assign retry_type         = send_type_reg[retry_idx];
  assign retry_line         = line_reg[retry_idx];
  assign retry_mask         = refused_reg[retry_idx];
  assign install_line       = line_reg[install_idx];
  assign resend_line        = line_reg[resend_idx];

  assign entry_kind         = kind_reg[entry_idx_reg];
  assign entry_req_mask     = req_reg[entry_idx_reg];
  assign entry_got_mask     = got_reg[entry_idx_reg];
  assign entry_err_mask     = err_reg[entry_idx_reg];
  assign entry_own_mask     = own_reg[entry_idx_reg];
  assign entry_pin          = pin_reg[entry_idx_reg];
  assign entry_pin_way      = pin_way_reg[entry_idx_reg];
  assign entry_reserve      = reserve_reg[entry_idx_reg];
  assign entry_send_type    = send_type_reg[entry_idx_reg];
  assign entry_refused_mask = refused_reg[entry_idx_reg];

  assign empty              = (valid_reg == {ENTRIES{1'b0}});

  // Update control state
  always @(posedge clk) begin
    if (rst) begin
      valid_reg      <= {ENTRIES{1'b0}};
      reserve_reg    <= {ENTRIES{1'b0}};
      send_reg       <= {ENTRIES{1'b0}};
      resending_reg  <= {ENTRIES{1'b0}};
      installing_reg <= {ENTRIES{1'b0}};
      blocked_reg    <= {ENTRIES{1'b0}};
      pin_reg        <= {ENTRIES{1'b0}};
      backoff_reg    <= {BACKOFF_W{1'b0}};
    end else begin
      // A rejected install waits for a retire or the timer, so the others go first
      if (backoff_reg != {BACKOFF_W{1'b0}}) begin
        backoff_reg <= backoff_reg - 1'b1;
        if (backoff_reg == {{(BACKOFF_W - 1) {1'b0}}, 1'b1}) begin
          blocked_reg <= {ENTRIES{1'b0}};
        end
      end

      // Take responses
      if (rsp_known) begin
        out_reg[rsp_idx]     <= out_reg[rsp_idx] & ~sink_words;
        got_reg[rsp_idx]     <= got_reg[rsp_idx] | sink_data_words | sink_ack_words;
        err_reg[rsp_idx]     <= err_reg[rsp_idx] | sink_err_words;
        refused_reg[rsp_idx] <= refused_reg[rsp_idx] | sink_nack_words;
      end

      // Schedule a retry of the refused words
      // Count the nacked round that this retry ends
      if (schedule_go) begin
        send_reg[schedule_idx] <= 1'b1;
        if (nacks_reg[schedule_idx] != 8'hFF) begin
          nacks_reg[schedule_idx] <= nacks_reg[schedule_idx] + 1'b1;
        end
        if (schedule_escalate) begin
          reserve_reg[schedule_idx] <= 1'b1;
          own_reg[schedule_idx]     <= own_reg[schedule_idx] | refused_reg[schedule_idx];
        end
        if (write_kind[schedule_idx]) begin
          send_type_reg[schedule_idx] <= write_retry_type;
        end else if (schedule_escalate || own_reg[schedule_idx] != {`BBL_MASK_W{1'b0}}) begin
          send_type_reg[schedule_idx] <= `BBL_REQ_ODATA;
        end else begin
          send_type_reg[schedule_idx] <= `BBL_REQ_V;
        end
      end

      // Send it
      if (retry_take) begin
        send_reg[retry_idx]    <= 1'b0;
        out_reg[retry_idx]     <= refused_reg[retry_idx];
        refused_reg[retry_idx] <= {`BBL_MASK_W{1'b0}};
      end

      // A write-through re-send leaves from P1, or is offered again
      if (resend_take) begin
        resending_reg[resend_idx] <= 1'b1;
      end
      if (resend_result) begin
        resending_reg[entry_idx_reg] <= 1'b0;
      end
      if (resend_result && resend_accept) begin
        send_reg[entry_idx_reg]    <= 1'b0;
        out_reg[entry_idx_reg]     <= refused_reg[entry_idx_reg];
        refused_reg[entry_idx_reg] <= {`BBL_MASK_W{1'b0}};
      end

      // Install
      if (install_take) begin
        installing_reg[install_idx] <= 1'b1;
      end
      if (install_reject) begin
        installing_reg[entry_idx_reg] <= 1'b0;
        blocked_reg[entry_idx_reg]    <= 1'b1;
        backoff_reg                   <= BACKOFF_COUNT;
      end
      if (install_done) begin
        blocked_reg                   <= {ENTRIES{1'b0}};
        valid_reg[entry_idx_reg]      <= 1'b0;
        installing_reg[entry_idx_reg] <= 1'b0;
        reserve_reg[entry_idx_reg]    <= 1'b0;
      end

      // Allocate
      if (alloc_en) begin
        valid_reg[free_idx]      <= 1'b1;
        kind_reg[free_idx]       <= alloc_kind;
        line_reg[free_idx]       <= alloc_line;
        req_reg[free_idx]        <= alloc_req_mask;
        own_reg[free_idx]        <= alloc_own_mask;
        out_reg[free_idx]        <= alloc_req_mask;
        refused_reg[free_idx]    <= {`BBL_MASK_W{1'b0}};
        got_reg[free_idx]        <= {`BBL_MASK_W{1'b0}};
        err_reg[free_idx]        <= {`BBL_MASK_W{1'b0}};
        nacks_reg[free_idx]      <= 8'd0;
        reserve_reg[free_idx]    <= alloc_reserve;
        send_reg[free_idx]       <= 1'b0;
        resending_reg[free_idx]  <= 1'b0;
        installing_reg[free_idx] <= 1'b0;
        pin_reg[free_idx]        <= alloc_pin;
        pin_way_reg[free_idx]    <= alloc_pin_way;
      end
    end
  end

endmodule
