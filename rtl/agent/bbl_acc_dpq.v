// Accelerator datapath queue and completions

`include "bbl_defs.vh"

module bbl_acc_dpq #(
    parameter ENTRIES = 8,
    parameter IDX_W   = 3,
    parameter MSHR_W  = 3,
    parameter MSHRS   = 8,
    parameter BACKOFF = 4
) (
    input  wire                         clk,
    input  wire                         rst,
    // Datapath port
    input  wire                         s_dp_valid,
    output wire                         s_dp_ready,
    input  wire                         s_dp_hold,
    input  wire                         s_dp_stop,
    input  wire [                  2:0] s_dp_op,
    /* verilator lint_off UNUSEDSIGNAL */
    // Byte offset of a word-aligned address
    input  wire [      `BBL_ADDR_W-1:0] s_dp_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [      `BBL_WORD_W-1:0] s_dp_wdata,
    input  wire [       `BBL_AMO_W-1:0] s_dp_amo,
    input  wire                         s_dp_aq,
    input  wire                         s_dp_rl,
    input  wire [                  1:0] s_dp_pred,
    input  wire [                  1:0] s_dp_succ,
    output reg                          m_dp_valid,
    output reg  [      `BBL_WORD_W-1:0] m_dp_rdata,
    output reg                          m_dp_error,
    // Issue into P0
    output reg                          issue_valid,
    output wire [            IDX_W-1:0] issue_idx,
    output wire [                  1:0] issue_op,
    output wire [ `BBL_LINE_ADDR_W-1:0] issue_line,
    output wire [  `BBL_WORD_IDX_W-1:0] issue_word,
    output wire [      `BBL_WORD_W-1:0] issue_wdata,
    output wire [       `BBL_AMO_W-1:0] issue_amo,
    input  wire                         issue_take,
    // Result in P1
    input  wire                         result_valid,
    input  wire [            IDX_W-1:0] result_idx,
    input  wire                         result_reject,
    input  wire                         result_wait,
    input  wire [           MSHR_W-1:0] result_mshr,
    // Completion in P2
    input  wire                         complete_valid,
    input  wire [            IDX_W-1:0] complete_idx,
    input  wire [      `BBL_WORD_W-1:0] complete_data,
    input  wire                         complete_error,
    // Response words for waiting loads
    input  wire                         sink_txn_valid,
    input  wire [           MSHR_W-1:0] sink_idx,
    input  wire                         sink_data_type,
    input  wire                         sink_err_type,
    input  wire [      `BBL_MASK_W-1:0] sink_flit_words,
    input  wire [MSHRS*`BBL_MASK_W-1:0] pending_words,
    input  wire [      `BBL_HALF_W-1:0] sink_half_data,
    input  wire [  `BBL_HALF_WORDS-1:0] sink_half_poison,
    // Ordering
    input  wire                         wcb_empty,
    output reg                          wcb_drain,
    output reg                          acquire_req,
    input  wire                         acquire_grant,
    // Write refused by the home, reported on the next release
    input  wire                         write_error,
    output wire                         empty
);

  localparam PTR_W = IDX_W + 1;
  localparam PAYLOAD_W = `BBL_LINE_ADDR_W + `BBL_WORD_W + `BBL_AMO_W;
  localparam [2:0] OP_LOAD = 3'd0;
  localparam [2:0] OP_AMO = 3'd2;
  localparam [2:0] OP_FENCE = 3'd3;
  localparam [1:0] ST_QUEUED = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_DONE = 2'd3;
  localparam BACKOFF_W = $clog2(BACKOFF + 1);
  localparam [BACKOFF_W-1:0] BACKOFF_COUNT = BACKOFF;
  localparam [PTR_W-1:0] FULL_COUNT = ENTRIES;
  localparam READ_BIT = 0;
  localparam WRITE_BIT = 1;

  reg     [                2:0] op_reg             [0:ENTRIES-1];
  reg     [`BBL_WORD_IDX_W-1:0] word_reg           [0:ENTRIES-1];
  reg     [        ENTRIES-1:0] release_reg;
  reg     [        ENTRIES-1:0] acquire_reg;
  reg     [        ENTRIES-1:0] serial_reg;
  reg     [                1:0] status_reg         [0:ENTRIES-1];
  reg     [    `BBL_WORD_W-1:0] result_reg         [0:ENTRIES-1];
  reg     [        ENTRIES-1:0] error_reg;
  reg     [         MSHR_W-1:0] wait_mshr_reg      [0:ENTRIES-1];

  reg     [          PTR_W-1:0] head_reg;
  reg     [          PTR_W-1:0] issue_reg;
  reg     [          PTR_W-1:0] issue_next;
  reg                           payload_bypass_reg;
  reg     [      PAYLOAD_W-1:0] payload_hold_reg;
  wire    [      PAYLOAD_W-1:0] payload_in;
  wire    [      PAYLOAD_W-1:0] payload_read;
  wire                          payload_bypass;
  reg     [          PTR_W-1:0] tail_reg;
  reg     [      BACKOFF_W-1:0] backoff_reg;
  reg                           ready_reg;

  wire    [          IDX_W-1:0] head_idx;
  wire    [          IDX_W-1:0] tail_idx;
  wire    [          PTR_W-1:0] used;
  wire    [          PTR_W-1:0] used_next;
  wire                          accept;
  wire                          issue_at_head;
  wire                          head_done;
  wire                          head_bypass;
  wire                          pop;
  wire                          pop_release;
  reg                           write_error_reg;
  reg                           fence_done;
  reg                           fence_error;
  reg                           acquire_done;
  reg     [        ENTRIES-1:0] sink_match;
  reg     [        ENTRIES-1:0] sink_fill;
  reg     [        ENTRIES-1:0] sink_fail;

  integer                       entry;

  assign used          = tail_reg - head_reg;
  assign s_dp_ready    = ready_reg && !rst && !s_dp_stop;
  assign accept        = s_dp_valid && s_dp_ready;
  assign head_idx      = head_reg[IDX_W-1:0];
  assign tail_idx      = tail_reg[IDX_W-1:0];
  assign issue_idx     = issue_reg[IDX_W-1:0];
  assign issue_at_head = (issue_reg == head_reg);
  assign empty         = (used == {PTR_W{1'b0}});

  assign issue_op      = op_reg[issue_idx][1:0];
  assign issue_word    = word_reg[issue_idx];

  // Decide whether the next entry may enter the pipeline
  always @* begin
    issue_valid  = 1'b0;
    wcb_drain    = 1'b0;
    acquire_req  = 1'b0;
    fence_done   = 1'b0;
    fence_error  = 1'b0;
    acquire_done = 1'b0;

    // Handle the fence or serializing operation at the head
    if (!empty && status_reg[head_idx] == ST_QUEUED && issue_at_head && op_reg[head_idx] > OP_AMO) begin
      if (op_reg[head_idx] != OP_FENCE) begin
        fence_done  = 1'b1;
        fence_error = 1'b1;
      end else if (release_reg[head_idx] && !wcb_empty) begin
        wcb_drain = 1'b1;
      end else if (acquire_reg[head_idx]) begin
        acquire_req  = 1'b1;
        fence_done   = acquire_grant;
        acquire_done = acquire_grant;
      end else begin
        fence_done = 1'b1;
      end
    end

    // Self-invalidate after an acquiring atomic completes
    if (!empty && status_reg[head_idx] == ST_DONE && op_reg[head_idx] == OP_AMO &&
        acquire_reg[head_idx]) begin
      acquire_req  = 1'b1;
      acquire_done = acquire_grant;
    end

    // Issue in order behind any unfinished acquire at the head
    if (issue_reg != tail_reg && backoff_reg == {BACKOFF_W{1'b0}} &&
        !(!issue_at_head && serial_reg[head_idx] && acquire_reg[head_idx])) begin
      if (op_reg[issue_idx] <= OP_AMO) begin
        if (serial_reg[issue_idx]) begin
          if (issue_at_head) begin
            if (release_reg[issue_idx] && !wcb_empty) begin
              wcb_drain = 1'b1;
            end else begin
              issue_valid = 1'b1;
            end
          end
        end else begin
          issue_valid = 1'b1;
        end
      end
    end
  end

  assign head_done = !empty && status_reg[head_idx] == ST_DONE && !acquire_reg[head_idx];
  assign head_bypass = !empty && status_reg[head_idx] != ST_DONE && complete_valid &&
                       (complete_idx == head_idx) && !acquire_reg[head_idx];
  assign pop = head_done || head_bypass;
  assign pop_release = pop && (op_reg[head_idx] == OP_FENCE ||
                               (op_reg[head_idx] == OP_AMO && release_reg[head_idx]));

  // Present completions in order; a release also reports an earlier write error
  always @(posedge clk) begin
    if (rst) begin
      m_dp_valid      <= 1'b0;
      write_error_reg <= 1'b0;
    end else begin
      m_dp_valid      <= pop;
      write_error_reg <= write_error || (write_error_reg && !pop_release);
    end
    if (head_bypass) begin
      m_dp_rdata <= complete_data;
      m_dp_error <= complete_error || (pop_release && write_error_reg);
    end else begin
      m_dp_rdata <= result_reg[head_idx];
      m_dp_error <= error_reg[head_idx] || (pop_release && write_error_reg);
    end
  end

  // Open the port for the next cycle from a flop. A hold counts from the
  // cycle after it is seen; the stop input closes the port at once.
  assign used_next = used + {{(PTR_W - 1) {1'b0}}, accept} - {{(PTR_W - 1) {1'b0}}, pop};

  // Move the pointers
  always @(posedge clk) begin
    if (rst) begin
      ready_reg   <= 1'b0;
      head_reg    <= {PTR_W{1'b0}};
      issue_reg   <= {PTR_W{1'b0}};
      tail_reg    <= {PTR_W{1'b0}};
      backoff_reg <= {BACKOFF_W{1'b0}};
    end else begin
      ready_reg <= !s_dp_hold && (used_next != FULL_COUNT);
      if (accept) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (pop) begin
        head_reg <= head_reg + 1'b1;
      end
      if (backoff_reg != {BACKOFF_W{1'b0}}) begin
        backoff_reg <= backoff_reg - 1'b1;
      end
      if (result_valid && result_reject) begin
        backoff_reg <= BACKOFF_COUNT;
      end
      issue_reg <= issue_next;
    end
  end

  // Step the issue pointer, or take it back to a rejected entry
  always @* begin
    issue_next = issue_reg;
    if (result_valid && result_reject) begin
      issue_next = head_reg + {1'b0, result_idx - head_idx};
    end else if (issue_take || fence_done) begin
      issue_next = issue_reg + 1'b1;
    end
  end

  // Keep line, data and atomic code in a register file that reads next
  // cycle's issue entry ahead. An entry written in the cycle it is read is
  // held in the bypass register instead.
  assign payload_in     = {s_dp_addr[`BBL_ADDR_W-1:`BBL_OFFSET_W], s_dp_wdata, s_dp_amo};
  assign payload_bypass = accept && (tail_idx == issue_next[IDX_W-1:0]);

  bbl_ram_1r1w #(
      .WIDTH     (PAYLOAD_W),
      .DEPTH     (ENTRIES),
      .WMASK_W   (1),
      .FLOP_LIMIT(0)
  ) payload_ram (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(issue_next[IDX_W-1:0]),
      .rd_data(payload_read),
      .wr_en  (accept),
      .wr_addr(tail_idx),
      .wr_data(payload_in),
      .wr_mask(1'b1)
  );

  always @(posedge clk) begin
    if (rst) begin
      payload_bypass_reg <= 1'b0;
    end else begin
      payload_bypass_reg <= payload_bypass;
    end
    if (payload_bypass) begin
      payload_hold_reg <= payload_in;
    end
  end

  assign {issue_line, issue_wdata, issue_amo} = payload_bypass_reg ? payload_hold_reg : payload_read;

  // Match response words to waiting loads. The outstanding bit is selected
  // by the entry's registered MSHR and word, not by the response index, to
  // keep the response decode and its fanout off the path to the status.
  always @* begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      sink_match[entry] = sink_txn_valid && wait_mshr_reg[entry] == sink_idx &&
                          pending_words[{wait_mshr_reg[entry], word_reg[entry]}] &&
                          status_reg[entry] == ST_WAIT && op_reg[entry] == OP_LOAD;
      sink_fill[entry] = sink_match[entry] && sink_data_type && sink_flit_words[word_reg[entry]];
      sink_fail[entry] = sink_match[entry] && sink_err_type;
    end
  end

  // Update entries
  always @(posedge clk) begin
    if (rst) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        status_reg[entry] <= ST_DONE;
      end
      acquire_reg <= {ENTRIES{1'b0}};
    end else begin
      if (accept) begin
        status_reg[tail_idx] <= ST_QUEUED;
        acquire_reg[tail_idx] <= (s_dp_op == OP_FENCE) ? s_dp_succ[READ_BIT] :
                                 (s_dp_op == OP_AMO) && s_dp_aq;
      end
      if (fence_done) begin
        status_reg[head_idx] <= ST_DONE;
      end
      if (acquire_done) begin
        acquire_reg[head_idx] <= 1'b0;
      end
      if (result_valid && !result_reject && result_wait) begin
        status_reg[result_idx] <= ST_WAIT;
      end
      if (complete_valid) begin
        status_reg[complete_idx] <= ST_DONE;
      end
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (sink_fill[entry] || sink_fail[entry]) begin
          status_reg[entry] <= ST_DONE;
        end
      end
    end
  end

  // Payload and results
  always @(posedge clk) begin
    if (accept) begin
      op_reg[tail_idx]      <= s_dp_op;
      word_reg[tail_idx]    <= s_dp_addr[`BBL_OFFSET_W-1:2];
      release_reg[tail_idx] <= (s_dp_op == OP_FENCE) ? s_dp_pred[WRITE_BIT] : s_dp_rl;
      serial_reg[tail_idx]  <= (s_dp_op == OP_AMO) && (s_dp_aq || s_dp_rl);
      result_reg[tail_idx]  <= {`BBL_WORD_W{1'b0}};
    end
    if (result_valid && !result_reject && result_wait) begin
      wait_mshr_reg[result_idx] <= result_mshr;
    end
    if (complete_valid) begin
      result_reg[complete_idx] <= complete_data;
    end
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (sink_fill[entry]) begin
        result_reg[entry] <= sink_half_data[word_reg[entry][2:0]*`BBL_WORD_W+:`BBL_WORD_W];
      end
    end
  end

  // Keep the error flags under reset, because m_dp_error reads them
  always @(posedge clk) begin
    if (rst) begin
      error_reg <= {ENTRIES{1'b0}};
    end else begin
      if (accept) begin
        error_reg[tail_idx] <= 1'b0;
      end
      if (fence_done) begin
        error_reg[head_idx] <= fence_error;
      end
      if (complete_valid) begin
        error_reg[complete_idx] <= complete_error;
      end
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (sink_fill[entry]) begin
          error_reg[entry] <= sink_half_poison[word_reg[entry][2:0]];
        end else if (sink_fail[entry]) begin
          error_reg[entry] <= 1'b1;
        end
      end
    end
  end

endmodule
