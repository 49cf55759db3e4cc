// Response injection links

`include "bbl_defs.vh"

module bbl_rsp_links #(
    parameter RSP_FIFO_DEPTH = 16,
    parameter RSP_CREDITS    = `BBL_RSP_CREDITS
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          s_valid,
    input  wire                          s_link,
    input  wire                          s_two,
    input  wire [  `BBL_HALF_FLIT_W-1:0] s_first,
    input  wire [  `BBL_HALF_FLIT_W-1:0] s_second,
    output wire [                   1:0] m_rsp_valid,
    output wire [2*`BBL_HALF_FLIT_W-1:0] m_rsp_flit,
    output wire [                   1:0] m_rsp_tx_ready,
    input  wire [                   1:0] m_rsp_credit,
    input  wire [                   1:0] m_rsp_rx_ready,
    output wire [                   1:0] rsp_flit_sent
);

  localparam FLIT_W = `BBL_HALF_FLIT_W;
  localparam ROW_W = 2 * FLIT_W + 1;
  localparam COUNT_W = $clog2(RSP_FIFO_DEPTH + 1);
  localparam CREDIT_W = $clog2(RSP_CREDITS + 1);
  localparam [COUNT_W-1:0] ROWS_NONE = 0;
  localparam [COUNT_W-1:0] ROWS_ONE = 1;

  // Each link queues whole messages, one row per message with both flits and
  // the flit count, so both flits are written in the cycle the message
  // arrives. Every message has at least one flit, so RSP_FIFO_DEPTH rows hold
  // the flits that S0 reserves. The rows are in register files.
  genvar link;
  generate
    for (link = 0; link < 2; link = link + 1) begin : link_gen
      reg                 second_reg;
      reg                 second_next;
      reg                 late_reg;
      reg                 late_two_reg;
      reg  [  FLIT_W-1:0] late_flit_reg;
      wire                push;
      wire                late;
      wire                pop;
      wire                row_pop;
      wire                head_valid;
      wire [   ROW_W-1:0] head_row;
      wire                head_two;
      wire [  FLIT_W-1:0] head_flit;
      wire [ COUNT_W-1:0] rows;
      /* verilator lint_off UNUSEDSIGNAL */
      // Space is reserved at S0, so readiness and link state are read only by
      // the checker
      wire                row_ready;
      wire                head_ready;
      wire                link_up;
      wire [CREDIT_W-1:0] credits;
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
          .s_data ({s_two, s_second, s_first}),
          .s_ready(row_ready),
          .m_valid(head_valid),
          .m_data (head_row),
          .m_ready(row_pop),
          .count  (rows)
      );

      // Keep the first flit of a message that is the head in the next cycle,
      // because the register file shows the row one cycle later. Its second
      // flit goes out a cycle later still, from the row.
      assign late = push && ((rows == ROWS_NONE) || ((rows == ROWS_ONE) && row_pop));

      always @(posedge clk) begin
        if (rst) begin
          late_reg <= 1'b0;
        end else begin
          late_reg <= late;
        end
      end

      always @(posedge clk) begin
        if (late) begin
          late_two_reg  <= s_two;
          late_flit_reg <= s_first;
        end
      end

      // Send the head row's flits in order
      assign head_two = late_reg ? late_two_reg : head_row[ROW_W-1];
      assign head_flit = late_reg ? late_flit_reg :
          second_reg ? head_row[FLIT_W+:FLIT_W] : head_row[0+:FLIT_W];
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

      assign m_rsp_valid[link] = pop;
      assign m_rsp_flit[link*FLIT_W+:FLIT_W] = head_flit;
      assign rsp_flit_sent[link] = pop;
    end
  endgenerate

endmodule
