// Forward engine

`include "bbl_defs.vh"

module bbl_fwd_engine #(
    parameter FWD_JOBS    = 8,
    parameter FWD_CREDITS = `BBL_FWD_CREDITS,
    parameter ACC_EN      = 1,
    parameter PRED_EN     = 1
) (
    input  wire                               clk,
    input  wire                               rst,
    input  wire [           `BBL_SLICE_W-1:0] slice_id,
    input  wire                               fwd_job_valid,
    input  wire [                        1:0] fwd_job_kind,
    input  wire [             `BBL_MSG_W-1:0] fwd_job_type,
    input  wire [       `BBL_LINE_ADDR_W-1:0] fwd_job_addr,
    input  wire [            `BBL_MASK_W-1:0] fwd_job_mask,
    input  wire [            `BBL_AGENTS-1:0] fwd_job_sharers,
    input  wire [`BBL_WORDS*`BBL_AGENT_W-1:0] fwd_job_owners,
    input  wire [           `BBL_AGENT_W-1:0] fwd_job_dst,
    input  wire [           `BBL_AGENT_W-1:0] fwd_job_req,
    input  wire [             `BBL_TXN_W-1:0] fwd_job_txn,
    input  wire [         `BBL_TSB_IDX_W-1:0] fwd_job_htxn,
    input  wire [            `BBL_LINE_W-1:0] fwd_job_data,
    input  wire [             `BBL_WORDS-1:0] fwd_job_poison,
    output wire                               fwd_slot_free,
    output wire                               m_fwd_valid,
    output wire [       `BBL_HALF_FLIT_W-1:0] m_fwd_flit,
    output wire                               m_fwd_tx_ready,
    input  wire                               m_fwd_credit,
    input  wire                               m_fwd_rx_ready
);

  // Job kinds
  localparam [1:0] KIND_MULTICAST = 2'd0;
  localparam [1:0] KIND_SPLIT = 2'd1;
  localparam [1:0] KIND_SINGLE = 2'd2;

  localparam OWNERS_W = `BBL_WORDS * `BBL_AGENT_W;
  localparam QUEUED_OWNERS_W = (ACC_EN != 0) ? OWNERS_W : `BBL_AGENT_W;
  localparam JOB_W = 2 + `BBL_MSG_W + `BBL_LINE_ADDR_W + `BBL_MASK_W + `BBL_AGENTS +
      QUEUED_OWNERS_W + 2 * `BBL_AGENT_W + `BBL_TXN_W + `BBL_TSB_IDX_W;
  localparam CREDIT_W = $clog2(FWD_CREDITS + 1);
  localparam PAY_W = `BBL_LINE_W + `BBL_WORDS;
  localparam PTR_W = (FWD_JOBS > 1) ? $clog2(FWD_JOBS) : 1;
  localparam integer LAST_JOB = FWD_JOBS - 1;
  localparam [PTR_W-1:0] PTR_LAST = LAST_JOB[PTR_W-1:0];
  localparam [`BBL_NODE_W-1:0] HOME_BASE = 1 << `BBL_NODE_SLICE_BIT;

  // Lowest set bit of a 16-bit vector
  function [`BBL_WORD_IDX_W-1:0] lowest_index;
    input [`BBL_WORDS-1:0] vector;
    integer index;
    begin
      lowest_index = {`BBL_WORD_IDX_W{1'b0}};
      for (index = `BBL_WORDS - 1; index >= 0; index = index - 1) begin
        if (vector[index]) begin
          lowest_index = index[`BBL_WORD_IDX_W-1:0];
        end
      end
    end
  endfunction

  // Job queue
  wire [   QUEUED_OWNERS_W-1:0] queued_owners;
  wire [   QUEUED_OWNERS_W-1:0] head_queued_owners;
  wire [             JOB_W-1:0] job_in;
  wire [             JOB_W-1:0] job;
  wire                          job_valid;
  wire                          job_done;

  /* verilator lint_off UNUSEDSIGNAL */
  // Slots are reserved by ingress, so the queue never refuses, and the count
  // is read only by the checker
  wire                          queue_ready;
  wire [$clog2(FWD_JOBS+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job_in = {
    fwd_job_kind,
    fwd_job_type,
    fwd_job_addr,
    fwd_job_mask,
    fwd_job_sharers,
    queued_owners,
    fwd_job_dst,
    fwd_job_req,
    fwd_job_txn,
    fwd_job_htxn
  };

  bbl_ram_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(FWD_JOBS)
  ) job_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(fwd_job_valid),
      .s_data (job_in),
      .s_ready(queue_ready),
      .m_valid(job_valid),
      .m_data (job),
      .m_ready(job_done),
      .count  (queue_count)
  );

  // Unpack the head job
  wire [                 1:0] head_kind;
  wire [      `BBL_MSG_W-1:0] head_type;
  wire [`BBL_LINE_ADDR_W-1:0] head_addr;
  wire [     `BBL_MASK_W-1:0] head_mask;
  wire [     `BBL_AGENTS-1:0] head_sharers;
  wire [    `BBL_AGENT_W-1:0] head_dst;
  wire [    `BBL_AGENT_W-1:0] head_req;
  wire [      `BBL_TXN_W-1:0] head_txn;
  wire [  `BBL_TSB_IDX_W-1:0] head_htxn;

  assign {
    head_kind,
    head_type,
    head_addr,
    head_mask,
    head_sharers,
    head_queued_owners,
    head_dst,
    head_req,
    head_txn,
    head_htxn
  } = job;

  // Progress through the head job
  reg  [     `BBL_WORDS-1:0] served_reg;
  reg  [     `BBL_WORDS-1:0] served_next;

  /* verilator lint_off UNUSEDSIGNAL */
  // Payload pointers, read only by the checker
  wire [          PTR_W-1:0] pay_wr_ptr;
  wire [          PTR_W-1:0] pay_rd_ptr;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [     `BBL_WORDS-1:0] pending;
  wire [     `BBL_WORDS-1:0] pending_first;
  wire [`BBL_WORD_IDX_W-1:0] first_index;
  wire [   `BBL_AGENT_W-1:0] first_owner;
  wire [     `BBL_WORDS-1:0] owner_words;
  wire [     `BBL_WORDS-1:0] served_now;
  wire                       job_empty;
  wire                       job_last;

  assign pending = (head_kind == KIND_MULTICAST) ? (head_sharers & ~served_reg) :
                   (head_mask & ~served_reg);
  assign pending_first = pending & (~pending + 1'b1);
  assign first_index = lowest_index(pending);

  // Queue one owner per line when only CPU clusters own, since they own whole
  // lines. Every pending word of a job then goes to that one owner.
  genvar word;
  generate
    if (ACC_EN != 0) begin : word_owner_gen
      assign queued_owners = fwd_job_owners;

      // Pick the words of the lowest pending word's owner
      assign first_owner   = head_queued_owners[first_index*`BBL_AGENT_W+:`BBL_AGENT_W];

      for (word = 0; word < `BBL_WORDS; word = word + 1) begin : owner_gen
        assign owner_words[word] = pending[word] &&
            (head_queued_owners[word*`BBL_AGENT_W+:`BBL_AGENT_W] == first_owner);
      end
    end else begin : line_owner_gen
      /* verilator lint_off UNUSEDSIGNAL */
      // Words 1 to 15 repeat the owner of word 0
      wire [OWNERS_W-1:0] job_owners;
      /* verilator lint_on UNUSEDSIGNAL */

      assign job_owners = fwd_job_owners;
      assign queued_owners = job_owners[`BBL_AGENT_W-1:0];
      assign first_owner = head_queued_owners;
      assign owner_words = pending;
    end
  endgenerate

  assign served_now = (head_kind == KIND_MULTICAST) ? pending_first : owner_words;
  assign job_empty  = (head_kind != KIND_SINGLE) && (pending == {`BBL_WORDS{1'b0}});
  assign job_last   = (head_kind == KIND_SINGLE) || ((pending & ~served_now) == {`BBL_WORDS{1'b0}});

  // Build the current message
  reg  [`BBL_AGENT_W-1:0] message_dst;
  reg  [ `BBL_MASK_W-1:0] message_mask;
  wire                    message_data;
  wire                    message_half;
  wire                    flit_last;

  always @* begin
    case (head_kind)
      KIND_MULTICAST: begin
        message_dst  = first_index;
        message_mask = head_mask;
      end
      KIND_SPLIT: begin
        message_dst  = first_owner;
        message_mask = owner_words;
      end
      default: begin
        message_dst  = head_dst;
        message_mask = head_mask;
      end
    endcase
  end

  // Assemble the flit
  wire [     `BBL_HDR_W-1:0] header;
  wire [    `BBL_HALF_W-1:0] flit_data;
  wire [    `BBL_NODE_W-1:0] home_node;
  wire [`BBL_HALF_WORDS-1:0] flit_poison;

  assign home_node = HOME_BASE | {{(`BBL_NODE_W - `BBL_SLICE_W) {1'b0}}, slice_id};
  assign header[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] = head_type;
  assign header[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB] = home_node;
  assign header[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB] = {1'b0, message_dst};
  assign header[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB] = head_addr;
  assign header[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB] = message_mask;
  assign header[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB] = head_req;
  assign header[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB] = head_txn;
  assign header[`BBL_HDR_HTXN_MSB:`BBL_HDR_HTXN_LSB] = head_htxn;
  assign header[`BBL_HDR_AMO_MSB:`BBL_HDR_AMO_LSB] = {`BBL_AMO_W{1'b0}};
  assign header[`BBL_HDR_HALF_BIT] = message_half;

  assign m_fwd_flit = {flit_poison, flit_data, header};

  // Injection link
  wire                offer;
  wire                offer_loaded;
  wire                data_loaded;
  /* verilator lint_off UNUSEDSIGNAL */
  // The handshake is read from m_fwd_valid, and link state and counts are read
  // only by the checker
  wire                offer_ready;
  wire                link_up;
  wire [CREDIT_W-1:0] credits;
  /* verilator lint_on UNUSEDSIGNAL */

  assign offer = job_valid && !job_empty;

  // A FwdWTfwd waits for its data
  assign offer_loaded = offer && (!message_data || data_loaded);

  bbl_credit_tx #(
      .POOLS  (1),
      .CREDITS(FWD_CREDITS)
  ) link_tx (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (offer_loaded),
      .s_pool    (1'b0),
      .s_ready   (offer_ready),
      .m_valid   (m_fwd_valid),
      .m_tx_ready(m_fwd_tx_ready),
      .m_credit  (m_fwd_credit),
      .m_rx_ready(m_fwd_rx_ready),
      .link_up   (link_up),
      .credits   (credits)
  );

  // Retire messages and jobs
  assign job_done = job_valid && (job_empty || (m_fwd_valid && flit_last && job_last));

  // Free the slot a cycle after its job retires, so the port leaves a flop.
  // Ingress then sees a slot free one cycle late and never early.
  reg slot_free_reg;

  always @(posedge clk) begin
    if (rst) begin
      slot_free_reg <= 1'b0;
    end else begin
      slot_free_reg <= job_done;
    end
  end

  assign fwd_slot_free = slot_free_reg;

  always @* begin
    served_next = served_reg;
    if (job_done) begin
      served_next = {`BBL_WORDS{1'b0}};
    end else if (m_fwd_valid && flit_last) begin
      served_next = served_reg | served_now;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      served_reg <= {`BBL_WORDS{1'b0}};
    end else begin
      served_reg <= served_next;
    end
  end

  // Write data of a FwdWTfwd, built only with owner prediction
  generate
    if (PRED_EN != 0) begin : pred_gen
      // Keep the write data of every job in a RAM slot that moves with the
      // job queue. The head's slot is read one cycle ahead, so a FwdWTfwd
      // waits one cycle only when it was written in the cycle its read was
      // issued.
      reg  [      PTR_W-1:0] pay_wr_ptr_reg;
      reg  [      PTR_W-1:0] pay_rd_ptr_reg;
      reg                    pay_loaded_reg;
      wire [      PTR_W-1:0] pay_wr_ptr_next;
      wire [      PTR_W-1:0] pay_rd_ptr_next;
      wire [      PAY_W-1:0] pay_rd_word;
      wire [`BBL_LINE_W-1:0] head_data;
      wire [ `BBL_WORDS-1:0] head_poison;

      assign pay_wr_ptr_next = !fwd_job_valid ? pay_wr_ptr_reg :
          (pay_wr_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : pay_wr_ptr_reg + 1'b1;
      assign pay_rd_ptr_next = !job_done ? pay_rd_ptr_reg :
          (pay_rd_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : pay_rd_ptr_reg + 1'b1;

      always @(posedge clk) begin
        if (rst) begin
          pay_wr_ptr_reg <= {PTR_W{1'b0}};
          pay_rd_ptr_reg <= {PTR_W{1'b0}};
          pay_loaded_reg <= 1'b0;
        end else begin
          pay_wr_ptr_reg <= pay_wr_ptr_next;
          pay_rd_ptr_reg <= pay_rd_ptr_next;
          pay_loaded_reg <= !(fwd_job_valid && (pay_wr_ptr_reg == pay_rd_ptr_next));
        end
      end

      bbl_ram_1r1w #(
          .WIDTH  (PAY_W),
          .DEPTH  (FWD_JOBS),
          .WMASK_W(1)
      ) payload_ram (
          .clk    (clk),
          .rd_en  (1'b1),
          .rd_addr(pay_rd_ptr_next),
          .rd_data(pay_rd_word),
          .wr_en  (fwd_job_valid && (fwd_job_type == `BBL_FWD_WTFWD)),
          .wr_addr(pay_wr_ptr_reg),
          .wr_data({fwd_job_poison, fwd_job_data}),
          .wr_mask(1'b1)
      );

      assign head_data   = pay_rd_word[`BBL_LINE_W-1:0];
      assign head_poison = pay_rd_word[`BBL_LINE_W+:`BBL_WORDS];
      assign data_loaded = pay_loaded_reg;
      assign pay_wr_ptr  = pay_wr_ptr_reg;
      assign pay_rd_ptr  = pay_rd_ptr_reg;

      // Send a FwdWTfwd that covers both halves as two flits
      reg                        second_half_reg;
      reg                        second_half_next;
      wire                       message_low;
      wire                       message_high;
      wire                       message_two;
      wire [    `BBL_HALF_W-1:0] half_data;
      wire [`BBL_HALF_WORDS-1:0] half_mask;
      wire [`BBL_HALF_WORDS-1:0] half_poison;

      assign message_data = (head_type == `BBL_FWD_WTFWD);
      assign message_low = |message_mask[`BBL_HALF_WORDS-1:0];
      assign message_high = |message_mask[`BBL_WORDS-1:`BBL_HALF_WORDS];
      assign message_two = message_data && message_low && message_high;
      assign message_half = message_data && (second_half_reg || !message_low);
      assign flit_last = !message_two || second_half_reg;

      always @* begin
        second_half_next = second_half_reg;
        if (job_done) begin
          second_half_next = 1'b0;
        end else if (m_fwd_valid) begin
          second_half_next = !flit_last;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          second_half_reg <= 1'b0;
        end else begin
          second_half_reg <= second_half_next;
        end
      end

      // Keep only this message's words of a FwdWTfwd, nothing for other types
      assign half_data = message_half ? head_data[`BBL_LINE_W-1:`BBL_HALF_W] :
          head_data[`BBL_HALF_W-1:0];
      assign half_mask = message_half ? message_mask[`BBL_WORDS-1:`BBL_HALF_WORDS] :
          message_mask[`BBL_HALF_WORDS-1:0];
      assign half_poison = message_half ? head_poison[`BBL_WORDS-1:`BBL_HALF_WORDS] :
          head_poison[`BBL_HALF_WORDS-1:0];

      for (word = 0; word < `BBL_HALF_WORDS; word = word + 1) begin : payload_gen
        assign flit_data[word*`BBL_WORD_W+:`BBL_WORD_W] =
            (message_data && half_mask[word]) ? half_data[word*`BBL_WORD_W+:`BBL_WORD_W] :
            {`BBL_WORD_W{1'b0}};
      end

      assign flit_poison = {`BBL_HALF_WORDS{message_data}} & half_mask & half_poison;
    end else begin : pred_none_gen
      /* verilator lint_off UNUSEDSIGNAL */
      // Every forward is one flit without data in this build
      wire data_unused;
      /* verilator lint_on UNUSEDSIGNAL */

      assign data_unused = ^{fwd_job_data, fwd_job_poison};
      assign message_data = 1'b0;
      assign message_half = 1'b0;
      assign flit_last = 1'b1;
      assign data_loaded = 1'b1;
      assign pay_wr_ptr = {PTR_W{1'b0}};
      assign pay_rd_ptr = {PTR_W{1'b0}};
      assign flit_data = {`BBL_HALF_W{1'b0}};
      assign flit_poison = {`BBL_HALF_WORDS{1'b0}};
    end
  endgenerate

endmodule
