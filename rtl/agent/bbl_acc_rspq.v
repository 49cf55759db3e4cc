// Accelerator response injection

`include "bbl_defs.vh"

module bbl_acc_rspq #(
    parameter DEPTH   = 4,
    parameter CREDITS = `BBL_RSP_CREDITS,
    parameter COUNT_W = $clog2(DEPTH + 1),
    parameter LANE_W  = `BBL_WORD_W + 1,
    parameter ROW_W   = LANE_W * `BBL_WORDS
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire [    `BBL_AGENT_W-1:0] agent_id,
    // Job from P2: up to two messages about one line
    input  wire                        job_valid,
    input  wire                        job_a_valid,
    input  wire [      `BBL_MSG_W-1:0] job_a_type,
    input  wire [     `BBL_NODE_W-1:0] job_a_dst,
    input  wire [     `BBL_MASK_W-1:0] job_a_mask,
    input  wire                        job_a_data,
    input  wire                        job_b_valid,
    input  wire [      `BBL_MSG_W-1:0] job_b_type,
    input  wire [     `BBL_NODE_W-1:0] job_b_dst,
    input  wire [     `BBL_MASK_W-1:0] job_b_mask,
    input  wire                        job_b_data,
    input  wire [`BBL_LINE_ADDR_W-1:0] job_line,
    input  wire [    `BBL_AGENT_W-1:0] job_req,
    input  wire [      `BBL_TXN_W-1:0] job_txn,
    input  wire [      `BBL_TXN_W-1:0] job_htxn,
    input  wire [           ROW_W-1:0] job_row,
    output wire [         COUNT_W-1:0] job_count,
    // Response injection link
    output wire                        m_rsp_valid,
    output wire [`BBL_HALF_FLIT_W-1:0] m_rsp_flit,
    output wire                        m_rsp_tx_ready,
    input  wire                        m_rsp_credit,
    input  wire                        m_rsp_rx_ready,
    output wire                        empty
);

  localparam MSG_W = 1 + `BBL_MSG_W + `BBL_NODE_W + `BBL_MASK_W + 1;
  localparam JOB_W = 2 * MSG_W + `BBL_LINE_ADDR_W + `BBL_AGENT_W + 2 * `BBL_TXN_W + ROW_W;

  wire    [           JOB_W-1:0] push_data;
  wire    [           JOB_W-1:0] head_data;
  wire                           head_valid;
  wire                           head_pop;

  wire    [           MSG_W-1:0] head_a;
  wire    [           MSG_W-1:0] head_b;
  wire    [`BBL_LINE_ADDR_W-1:0] head_line;
  wire    [    `BBL_AGENT_W-1:0] head_req;
  wire    [      `BBL_TXN_W-1:0] head_txn;
  wire    [      `BBL_TXN_W-1:0] head_htxn;
  wire    [           ROW_W-1:0] head_row;

  reg     [                 3:0] needed;
  reg     [                 3:0] sent_reg;
  reg     [                 3:0] sent_next;
  reg     [                 3:0] current;
  /* verilator lint_off UNUSEDSIGNAL */
  // The valid bit of a message is read by the flit list, not the builder
  reg     [           MSG_W-1:0] message;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                            half;
  reg     [     `BBL_MASK_W-1:0] half_mask;
  reg     [     `BBL_HALF_W-1:0] payload;
  reg     [ `BBL_HALF_WORDS-1:0] poison;
  reg     [`BBL_HALF_FLIT_W-1:0] flit;
  wire                           load_want;
  wire                           load;
  /* verilator lint_off UNUSEDSIGNAL */
  // Readiness is seen only by the checkers
  wire                           job_ready;
  wire                           send_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  integer                        word;

  assign push_data = {
    job_a_valid,
    job_a_type,
    job_a_dst,
    job_a_mask,
    job_a_data,
    job_b_valid,
    job_b_type,
    job_b_dst,
    job_b_mask,
    job_b_data,
    job_line,
    job_req,
    job_txn,
    job_htxn,
    job_row
  };

  bbl_ram_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(DEPTH)
  ) job_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(job_valid),
      .s_data (push_data),
      .s_ready(job_ready),
      .m_valid(head_valid),
      .m_data (head_data),
      .m_ready(head_pop),
      .count  (job_count)
  );

  assign {head_a, head_b, head_line, head_req, head_txn, head_htxn, head_row} = head_data;

  // List the flits of the job: A low, A high, B low, B high
  always @* begin
    needed = 4'b0000;
    if (head_a[MSG_W-1]) begin
      if (head_a[0]) begin
        needed[0] = (head_a[`BBL_HALF_WORDS:1] != {`BBL_HALF_WORDS{1'b0}});
        needed[1] = (head_a[`BBL_MASK_W:`BBL_HALF_WORDS+1] != {`BBL_HALF_WORDS{1'b0}});
      end else begin
        needed[0] = 1'b1;
      end
    end
    if (head_b[MSG_W-1]) begin
      if (head_b[0]) begin
        needed[2] = (head_b[`BBL_HALF_WORDS:1] != {`BBL_HALF_WORDS{1'b0}});
        needed[3] = (head_b[`BBL_MASK_W:`BBL_HALF_WORDS+1] != {`BBL_HALF_WORDS{1'b0}});
      end else begin
        needed[2] = 1'b1;
      end
    end
  end

  // Pick the next flit
  always @* begin
    current = 4'b0000;
    if (needed[0] && !sent_reg[0]) begin
      current[0] = 1'b1;
    end else if (needed[1] && !sent_reg[1]) begin
      current[1] = 1'b1;
    end else if (needed[2] && !sent_reg[2]) begin
      current[2] = 1'b1;
    end else if (needed[3] && !sent_reg[3]) begin
      current[3] = 1'b1;
    end
    message = (current[2] || current[3]) ? head_b : head_a;
    half    = current[1] || current[3];
  end

  // Build the flit
  always @* begin
    half_mask = message[`BBL_MASK_W:1];
    payload   = {`BBL_HALF_W{1'b0}};
    poison    = {`BBL_HALF_WORDS{1'b0}};
    if (message[0]) begin
      for (word = 0; word < `BBL_HALF_WORDS; word = word + 1) begin
        if (half && half_mask[word+`BBL_HALF_WORDS]) begin
          payload[word*`BBL_WORD_W+:`BBL_WORD_W] =
              head_row[(word+`BBL_HALF_WORDS)*LANE_W+:`BBL_WORD_W];
          poison[word] = head_row[(word+`BBL_HALF_WORDS)*LANE_W+`BBL_WORD_W];
        end else if (!half && half_mask[word]) begin
          payload[word*`BBL_WORD_W+:`BBL_WORD_W] = head_row[word*LANE_W+:`BBL_WORD_W];
          poison[word] = head_row[word*LANE_W+`BBL_WORD_W];
        end
      end
    end
    flit = {`BBL_HALF_FLIT_W{1'b0}};
    flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] = message[MSG_W-2-:`BBL_MSG_W];
    flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB] = {1'b0, agent_id};
    flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB] = message[MSG_W-2-`BBL_MSG_W-:`BBL_NODE_W];
    flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB] = head_line;
    flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB] = half_mask;
    flit[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB] = head_req;
    flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB] = head_txn;
    flit[`BBL_HDR_HTXN_MSB:`BBL_HDR_HTXN_LSB] = head_htxn;
    flit[`BBL_HDR_HALF_BIT] = half;
    flit[`BBL_FLIT_DATA_MSB:`BBL_FLIT_DATA_LSB] = payload;
    flit[`BBL_FLIT_POISON_MSB:`BBL_FLIT_POISON_LSB] = poison;
  end

  // Stage the next flit of the head job
  assign load_want = head_valid && (current != 4'b0000);

  bbl_send_stage #(
      .WIDTH  (`BBL_HALF_FLIT_W),
      .CREDITS(CREDITS)
  ) send_stage (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (load_want),
      .s_flit    (flit),
      .s_ready   (send_ready),
      .load      (load),
      .m_valid   (m_rsp_valid),
      .m_flit    (m_rsp_flit),
      .m_tx_ready(m_rsp_tx_ready),
      .m_credit  (m_rsp_credit),
      .m_rx_ready(m_rsp_rx_ready)
  );

  assign head_pop = head_valid && ((load && ((needed & ~sent_next) == 4'b0000)) || needed == 4'b0000);

  // Mark staged flits and retire the job after its last one
  always @* begin
    sent_next = sent_reg;
    if (load) begin
      sent_next = sent_reg | current;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sent_reg <= 4'b0000;
    end else if (head_pop) begin
      sent_reg <= 4'b0000;
    end else begin
      sent_reg <= sent_next;
    end
  end

  assign empty = !head_valid && !m_rsp_valid;

endmodule
