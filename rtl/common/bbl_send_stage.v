// Credit link send stage

module bbl_send_stage #(
    parameter WIDTH   = 8,
    parameter CREDITS = 4
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_valid,
    input  wire [WIDTH-1:0] s_flit,
    output wire             s_ready,
    output wire             load,
    output wire             m_valid,
    output wire [WIDTH-1:0] m_flit,
    output wire             m_tx_ready,
    input  wire             m_credit,
    input  wire             m_rx_ready
);

  localparam CREDIT_W = $clog2(CREDITS + 1);

  reg                 valid_reg;
  reg  [   WIDTH-1:0] flit_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  // Link state and counts are seen only by the checkers
  wire                link_up;
  wire [CREDIT_W-1:0] credits;
  /* verilator lint_on UNUSEDSIGNAL */

  // Spend the credit when the stage is loaded, so the port is driven
  // straight from the stage's flops and each flit leaves one cycle later
  bbl_credit_tx #(
      .POOLS  (1),
      .CREDITS(CREDITS)
  ) link (
      .clk       (clk),
      .rst       (rst),
      .s_valid   (s_valid),
      .s_pool    (1'b0),
      .s_ready   (s_ready),
      .m_valid   (load),
      .m_tx_ready(m_tx_ready),
      .m_credit  (m_credit),
      .m_rx_ready(m_rx_ready),
      .link_up   (link_up),
      .credits   (credits)
  );

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= load;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      flit_reg <= s_flit;
    end
  end

  assign m_valid = valid_reg;
  assign m_flit  = flit_reg;

endmodule
