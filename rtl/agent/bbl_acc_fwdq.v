// Accelerator forward injection

`include "bbl_defs.vh"

module bbl_acc_fwdq #(
    parameter DEPTH   = 2,
    parameter CREDITS = `BBL_FWD_CREDITS,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire                        clk,
    input  wire                        rst,
    // Predicted forward from P2, built as a request flit
    input  wire                        push_valid,
    input  wire [ `BBL_REQ_FLIT_W-1:0] push_flit,
    output wire [         COUNT_W-1:0] count,
    // Forward injection link
    output wire                        m_fwd_valid,
    output wire [`BBL_HALF_FLIT_W-1:0] m_fwd_flit,
    output wire                        m_fwd_tx_ready,
    input  wire                        m_fwd_credit,
    input  wire                        m_fwd_rx_ready,
    output wire                        empty
);

  localparam HALF_POISON_W = `BBL_HALF_WORDS;

  wire [ `BBL_REQ_FLIT_W-1:0] head_flit;
  wire                        head_valid;
  wire                        head_pop;
  wire [      `BBL_MSG_W-1:0] head_type;
  wire [     `BBL_MASK_W-1:0] head_mask;
  wire                        head_data;
  wire                        need_low;
  wire                        need_high;
  reg                         low_sent_reg;
  wire                        half;
  wire                        last;
  reg  [`BBL_HALF_FLIT_W-1:0] flit;
  wire                        load;
  /* verilator lint_off UNUSEDSIGNAL */
  // Readiness is seen only by the checkers
  wire                        push_ready;
  wire                        send_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bbl_ram_fifo #(
      .WIDTH(`BBL_REQ_FLIT_W),
      .DEPTH(DEPTH)
  ) flit_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push_valid),
      .s_data (push_flit),
      .s_ready(push_ready),
      .m_valid(head_valid),
      .m_data (head_flit),
      .m_ready(head_pop),
      .count  (count)
  );

  // Split a forward with data into one flit per half it touches
  assign head_type = head_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB];
  assign head_mask = head_flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB];
  assign head_data = (head_type == `BBL_FWD_WTFWD);
  assign need_low = !head_data || (head_mask[`BBL_HALF_WORDS-1:0] != {`BBL_HALF_WORDS{1'b0}});
  assign need_high = head_data &&
                     (head_mask[`BBL_MASK_W-1:`BBL_HALF_WORDS] != {`BBL_HALF_WORDS{1'b0}});
  assign half = low_sent_reg || !need_low;
  assign last = half || !need_high;

  always @* begin
    flit = {`BBL_HALF_FLIT_W{1'b0}};
    flit[`BBL_HDR_W-1:0] = head_flit[`BBL_HDR_W-1:0];
    flit[`BBL_HDR_HALF_BIT] = half;
    if (half) begin
      flit[`BBL_FLIT_DATA_MSB:`BBL_FLIT_DATA_LSB] =
          head_flit[`BBL_REQ_DATA_LSB+`BBL_HALF_W+:`BBL_HALF_W];
      flit[`BBL_FLIT_POISON_MSB:`BBL_FLIT_POISON_LSB] =
          head_flit[`BBL_REQ_POISON_LSB+HALF_POISON_W+:HALF_POISON_W];
    end else begin
      flit[`BBL_FLIT_DATA_MSB:`BBL_FLIT_DATA_LSB] = head_flit[`BBL_REQ_DATA_LSB+:`BBL_HALF_W];
      flit[`BBL_FLIT_POISON_MSB:`BBL_FLIT_POISON_LSB] = head_flit[`BBL_REQ_POISON_LSB+:HALF_POISON_W];
    end
  end

  // Stage the next flit of the head forward
  bbl_send_stage #(
      .WIDTH  (`BBL_HALF_FLIT_W),
      .CREDITS(CREDITS)
  ) send_stage (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (head_valid),
      .s_flit    (flit),
      .s_ready   (send_ready),
      .load      (load),
      .m_valid   (m_fwd_valid),
      .m_flit    (m_fwd_flit),
      .m_tx_ready(m_fwd_tx_ready),
      .m_credit  (m_fwd_credit),
      .m_rx_ready(m_fwd_rx_ready)
  );

  assign head_pop = load && last;

  // Remember the low half of a two-flit forward
  always @(posedge clk) begin
    if (rst) begin
      low_sent_reg <= 1'b0;
    end else if (load) begin
      low_sent_reg <= !last;
    end
  end

  assign empty = !head_valid && !m_fwd_valid;

endmodule
