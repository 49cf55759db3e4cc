// Response injection links

`include "bbl_defs.vh"

module bbl_rsp_links #(
    parameter RSP_FIFO_DEPTH = 17,
    parameter RSP_CREDITS    = `BBL_RSP_CREDITS
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          port_rst,
    input  wire [      `BBL_SLICE_W-1:0] slice_id,
    input  wire                          s_valid,
    input  wire                          s_link,
    input  wire                          s_two,
    input  wire                          s_first_high,
    input  wire [        `BBL_MSG_W-1:0] s_type,
    input  wire [      `BBL_AGENT_W-1:0] s_dst,
    input  wire [        `BBL_TXN_W-1:0] s_txn,
    input  wire [  `BBL_LINE_ADDR_W-1:0] s_addr,
    input  wire [       `BBL_MASK_W-1:0] s_mask,
    input  wire [        `BBL_AMO_W-1:0] s_code,
    input  wire [       `BBL_LINE_W-1:0] s_data,
    input  wire [        `BBL_WORDS-1:0] s_poison,
    output wire [                   1:0] m_rsp_valid,
    output wire [2*`BBL_HALF_FLIT_W-1:0] m_rsp_flit,
    output wire [                   1:0] m_rsp_tx_ready,
    input  wire [                   1:0] m_rsp_credit,
    input  wire [                   1:0] m_rsp_rx_ready,
    output wire [                   1:0] rsp_flit_sent
);

  localparam FLIT_W = `BBL_HALF_FLIT_W;
  localparam HALF_W = `BBL_HALF_W;
  localparam HALF_WORDS = `BBL_HALF_WORDS;
  localparam COUNT_W = $clog2(RSP_FIFO_DEPTH + 1);
  localparam CREDIT_W = $clog2(RSP_CREDITS + 1);
  localparam [COUNT_W-1:0] ROWS_NONE = 0;
  localparam [COUNT_W-1:0] ROWS_ONE = 1;
  localparam [`BBL_NODE_W-1:0] HOME_BASE = 1 << `BBL_NODE_SLICE_BIT;

  // Header fields kept per message
  localparam F_TYPE = 0;
  localparam F_DST = F_TYPE + `BBL_MSG_W;
  localparam F_TXN = F_DST + `BBL_AGENT_W;
  localparam F_ADDR = F_TXN + `BBL_TXN_W;
  localparam F_MASK = F_ADDR + `BBL_LINE_ADDR_W;
  localparam F_CODE = F_MASK + `BBL_MASK_W;
  localparam FIELDS_W = F_CODE + `BBL_AMO_W;

  // Row layout: the line, its poison, the fields, the first half and the count
  localparam R_POISON = `BBL_LINE_W;
  localparam R_FIELDS = R_POISON + `BBL_WORDS;
  localparam R_FIRST_HIGH = R_FIELDS + FIELDS_W;
  localparam R_TWO = R_FIRST_HIGH + 1;
  localparam ROW_W = R_TWO + 1;

  // Late copy layout: the first flit's half, its poison, the fields and flags
  localparam L_POISON = HALF_W;
  localparam L_FIELDS = L_POISON + HALF_WORDS;
  localparam L_FIRST_HIGH = L_FIELDS + FIELDS_W;
  localparam L_TWO = L_FIRST_HIGH + 1;
  localparam LATE_W = L_TWO + 1;

  wire [`BBL_NODE_W-1:0] home_node;
  wire [   FIELDS_W-1:0] s_fields;
  wire [      ROW_W-1:0] s_row;

  assign home_node = HOME_BASE | {{(`BBL_NODE_W - `BBL_SLICE_W) {1'b0}}, slice_id};
  assign s_fields = {s_code, s_mask, s_addr, s_txn, s_dst, s_type};
  assign s_row = {s_two, s_first_high, s_fields, s_poison, s_data};

  // Build a flit from the fields of its message and one half of the line
  function [FLIT_W-1:0] flit_of;
    input [FIELDS_W-1:0] fields;
    input high;
    input [HALF_WORDS-1:0] poison;
    input [HALF_W-1:0] data;
    input [`BBL_NODE_W-1:0] home;
    reg [`BBL_HDR_W-1:0] header;
    begin
      header = {`BBL_HDR_W{1'b0}};
      header[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] = fields[F_TYPE+:`BBL_MSG_W];
      header[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB] = home;
      header[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB] = {1'b0, fields[F_DST+:`BBL_AGENT_W]};
      header[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB] = fields[F_ADDR+:`BBL_LINE_ADDR_W];
      header[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB] = fields[F_MASK+:`BBL_MASK_W];
      header[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB] = fields[F_DST+:`BBL_AGENT_W];
      header[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB] = fields[F_TXN+:`BBL_TXN_W];
      header[`BBL_HDR_AMO_MSB:`BBL_HDR_AMO_LSB] = fields[F_CODE+:`BBL_AMO_W];
      header[`BBL_HDR_HALF_BIT] = high;
      flit_of = {poison, data, header};
    end
  endfunction

  // Keep the first flit of every message for the cycle after it arrives.
  // The copy is taken in every cycle without an enable, because a link reads
  // it only in the cycle after its own push, and one message arrives per
  // cycle, so one copy serves both links.
  reg [LATE_W-1:0] late_copy_reg;

  always @(posedge clk) begin
    late_copy_reg <= {
      s_two,
      s_first_high,
      s_fields,
      s_first_high ? s_poison[HALF_WORDS+:HALF_WORDS] : s_poison[0+:HALF_WORDS],
      s_first_high ? s_data[HALF_W+:HALF_W] : s_data[0+:HALF_W]
    };
  end

  // Each link queues whole messages, one row per message with the line, the
  // fields and the flit count, so both flits are written in the cycle the
  // message arrives. Every message has at least one flit, so RSP_FIFO_DEPTH
  // rows hold the flits that S0 reserves. The rows are in register files.
  genvar link;
  generate
    for (link = 0; link < 2; link = link + 1) begin : link_gen
      reg                   second_reg;
      reg                   second_next;
      reg                   late_reg;
      wire                  push;
      wire                  late;
      wire                  pop;
      wire                  row_pop;
      wire                  head_valid;
      wire [     ROW_W-1:0] head_row;
      wire                  row_high;
      wire                  head_two;
      wire                  head_high;
      wire [  FIELDS_W-1:0] head_fields;
      wire [HALF_WORDS-1:0] head_poison;
      wire [    HALF_W-1:0] head_data;
      wire [   COUNT_W-1:0] rows;
      /* verilator lint_off UNUSEDSIGNAL */
      // Space is reserved at S0, so readiness and link state are read only by
      // the checker
      wire                  row_ready;
      wire                  head_ready;
      wire                  link_up;
      wire [  CREDIT_W-1:0] credits;
      /* verilator lint_on UNUSEDSIGNAL */

      assign push = s_valid && (s_link == link);

      bbl_ram_fifo #(
          .WIDTH (ROW_W),
          .DEPTH (RSP_FIFO_DEPTH),
          .BYPASS(0)
      ) queue (
          .clk    (clk),
          .rst    (rst),
          .s_valid(push),
          .s_data (s_row),
          .s_ready(row_ready),
          .m_valid(head_valid),
          .m_data (head_row),
          .m_ready(row_pop),
          .count  (rows)
      );

      // Send the first flit from the late copy when the row is not shown yet
      assign late = push && ((rows == ROWS_NONE) || ((rows == ROWS_ONE) && row_pop));

      always @(posedge clk) begin
        if (rst) begin
          late_reg <= 1'b0;
        end else begin
          late_reg <= late;
        end
      end

      // Send the head row's flits in order
      assign row_high = second_reg || head_row[R_FIRST_HIGH];
      assign head_two = late_reg ? late_copy_reg[L_TWO] : head_row[R_TWO];
      assign head_high = late_reg ? late_copy_reg[L_FIRST_HIGH] : row_high;
      assign head_fields = late_reg ? late_copy_reg[L_FIELDS+:FIELDS_W] :
          head_row[R_FIELDS+:FIELDS_W];
      assign head_poison = late_reg ? late_copy_reg[L_POISON+:HALF_WORDS] :
          head_row[R_POISON+row_high*HALF_WORDS+:HALF_WORDS];
      assign head_data = late_reg ? late_copy_reg[0+:HALF_W] : head_row[row_high*HALF_W+:HALF_W];
      assign row_pop = pop && (second_reg || !head_two);

      always @* begin
        second_next = second_reg;
        if (pop) begin
          second_next = !row_pop;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          second_reg <= 1'b0;
        end else begin
          second_reg <= second_next;
        end
      end

      bbl_credit_tx #(
          .POOLS  (1),
          .CREDITS(RSP_CREDITS)
      ) link_tx (
          .clk       (clk),
          .rst       (rst),
          .s_valid   (head_valid),
          .s_pool    (1'b0),
          .s_ready   (head_ready),
          .m_valid   (pop),
          .m_tx_ready(m_rsp_tx_ready[link]),
          .m_credit  (m_rsp_credit[link]),
          .m_rx_ready(m_rsp_rx_ready[link]),
          .link_up   (link_up),
          .credits   (credits)
      );

      // Register the sent flit at the port. The port reset clears the valid a
      // cycle before the unit enters reset, so no flit leaves in the second
      // cycle of the slice's reset. The ingress counts the flit from this
      // flop, a cycle after it left the queue.
      reg              send_reg;
      reg [FLIT_W-1:0] flit_reg;

      always @(posedge clk) begin
        if (rst || port_rst) begin
          send_reg <= 1'b0;
        end else begin
          send_reg <= pop;
        end
      end

      always @(posedge clk) begin
        if (pop) begin
          flit_reg <= flit_of(head_fields, head_high, head_poison, head_data, home_node);
        end
      end

      assign m_rsp_valid[link] = send_reg;
      assign m_rsp_flit[link*FLIT_W+:FLIT_W] = flit_reg;
      assign rsp_flit_sent[link] = send_reg;
    end
  endgenerate

endmodule
