// Register block assertions

`include "bbl_defs.vh"

module bbl_regs_sva #(
    parameter SLICES = `BBL_SLICES
) (
    input logic                         clk,
    input logic                         rst,
    input logic                         s_apb_psel,
    input logic                         s_apb_penable,
    input logic                         s_apb_pwrite,
    input logic [  `BBL_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [  `BBL_APB_DATA_W-1:0] s_apb_pwdata,
    input logic [`BBL_APB_DATA_W/8-1:0] s_apb_pstrb,
    input logic [  `BBL_APB_DATA_W-1:0] s_apb_prdata,
    input logic                         s_apb_pready,
    input logic                         s_apb_pslverr,
    input logic                         irq,
    input logic                         irq_en,
    input logic [           SLICES-1:0] irq_status
);

  // Requester side of the protocol
  enable_needs_select_a :
  assert property (@(posedge clk) disable iff (rst) s_apb_penable |-> s_apb_psel);
  setup_then_access_a :
  assert property (@(posedge clk) disable iff (rst)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);
  setup_stable_a :
  assert property (@(posedge clk) disable iff (rst) s_apb_psel && !s_apb_penable |=> $stable(
      {s_apb_paddr, s_apb_pwrite, s_apb_pwdata, s_apb_pstrb}
  ));
  access_ends_a :
  assert property (@(posedge clk) disable iff (rst)
      s_apb_psel && s_apb_penable && s_apb_pready |=> !s_apb_penable);

  // Completer side
  ready_low_in_reset_a :
  assert property (@(posedge clk) rst |-> !s_apb_pready);
  zero_wait_a :
  assert property (@(posedge clk) disable iff (rst) s_apb_psel && s_apb_penable |-> s_apb_pready);
  error_in_access_a :
  assert property (@(posedge clk) disable iff (rst) s_apb_pslverr |-> s_apb_psel && s_apb_penable);
  error_reads_zero_a :
  assert property (@(posedge clk) disable iff (rst)
      s_apb_pslverr && !s_apb_pwrite |-> s_apb_prdata == '0);
  no_unknown_a :
  assert property (@(posedge clk) disable iff (rst) s_apb_psel && s_apb_penable |-> !$isunknown(
      {s_apb_prdata, s_apb_pslverr}
  ));

  // Interrupt follows enable and status
  irq_a :
  assert property (@(posedge clk) disable iff (rst) irq == (irq_en && (|irq_status)));

endmodule

bind bbl_regs bbl_regs_sva #(
    .SLICES(SLICES)
) u_bbl_regs_sva (
    .clk          (clk),
    .rst          (rst),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .irq          (irq),
    .irq_en       (irq_en_reg),
    .irq_status   (irq_status_reg)
);
