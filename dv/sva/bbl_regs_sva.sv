// Register block assertions

`include "bbl_defs.vh"

module bbl_regs_sva #(
    parameter SLICES = `BBL_SLICES
) (
    input logic                         clk,
    input logic                         rst_in,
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
    input logic [           SLICES-1:0] irq_status,
    input logic                         write,
    input logic [           SLICES-1:0] inject_armed,
    input logic                         inject_armed_reg,
    input logic                         inject_done,
    input logic [           SLICES-1:0] maint_start,
    input logic [           SLICES-1:0] maint_busy,
    input logic                         clear_reg
);

  // Hold the checks off until the first reset
  logic rst;
  logic reset_seen;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen(reset_seen)
  );

  logic inject_write;

  assign inject_write = write && (s_apb_paddr == `BBL_REG_ERR_INJECT);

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
  assert property (@(posedge clk) disable iff (!reset_seen) rst_in |=> !s_apb_pready);
  // The ready rises in the second cycle after reset, so an access whose setup
  // phase fell in reset waits one cycle
  zero_wait_a :
  assert property (@(posedge clk) disable iff (rst)
      s_apb_psel && s_apb_penable && !$past(rst) |-> s_apb_pready);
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
  assert property (@(posedge clk) disable iff (rst) irq == $past(irq_en && (|irq_status)));

  // One slice at most is armed, and ARMED falls only by an injection or a write
  inject_one_slice_a :
  assert property (@(posedge clk) disable iff (rst) $onehot0(inject_armed));
  inject_disarms_a :
  assert property (@(posedge clk) disable iff (rst) inject_done && !inject_write |=> !inject_armed_reg);
  inject_holds_a :
  assert property (@(posedge clk) disable iff (rst)
      inject_armed_reg && !inject_done && !inject_write |=> inject_armed_reg);

  // A walk starts with a single pulse, only in a slice that was idle
  logic [SLICES-1:0] prev_start;
  logic [SLICES-1:0] prev_busy;

  always_ff @(posedge clk) begin
    prev_start <= maint_start;
    prev_busy  <= maint_busy;
  end

  maint_start_pulse_a :
  assert property (@(posedge clk) disable iff (rst) (maint_start & prev_start) == '0);
  maint_start_idle_a :
  assert property (@(posedge clk) disable iff (rst) (maint_start & prev_busy) == '0);

  // Counter clear is a single pulse
  clear_pulse_a :
  assert property (@(posedge clk) disable iff (rst) clear_reg |=> !clear_reg);

endmodule

// Per-class counter assertions
module bbl_class_counters_sva #(
    parameter COUNTERS = 18,
    parameter COUNT_W  = 32
) (
    input logic                        clk,
    input logic                        rst_in,
    input logic                        freeze,
    input logic                        clear,
    input logic [COUNTERS*COUNT_W-1:0] count_flat
);

  // Hold the checks off until the first reset
  logic rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen()
  );

  // Keep the previous cycle, because $past inside a generate loop is not
  // reliable in the simulator in use
  logic [COUNTERS*COUNT_W-1:0] prev_flat;
  logic                        prev_clear;
  logic                        prev_freeze;
  logic                        prev_valid;

  always_ff @(posedge clk) begin
    prev_flat   <= count_flat;
    prev_clear  <= clear;
    prev_freeze <= freeze;
    prev_valid  <= !rst;
  end

  // Counters only grow, by two at most, hold while frozen and go to zero on clear
  for (genvar index = 0; index < COUNTERS; index++) begin : counter_gen
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] prev;

    assign count = count_flat[index*COUNT_W+:COUNT_W];
    assign prev  = prev_flat[index*COUNT_W+:COUNT_W];

    grows_by_two_at_most_a :
    assert property (@(posedge clk) disable iff (rst)
        prev_valid && !prev_clear |-> (count >= prev) && (count - prev <= 2));
    frozen_holds_a :
    assert property (@(posedge clk) disable iff (rst)
        prev_valid && prev_freeze && !prev_clear |-> count == prev);
    clear_zeroes_a :
    assert property (@(posedge clk) disable iff (rst) prev_valid && prev_clear |-> count == '0);
  end

endmodule

bind bbl_regs bbl_regs_sva #(
    .SLICES(SLICES)
) u_bbl_regs_sva (
    .clk             (clk),
    .rst_in          (rst),
    .s_apb_psel      (s_apb_psel),
    .s_apb_penable   (s_apb_penable),
    .s_apb_pwrite    (s_apb_pwrite),
    .s_apb_paddr     (s_apb_paddr),
    .s_apb_pwdata    (s_apb_pwdata),
    .s_apb_pstrb     (s_apb_pstrb),
    .s_apb_prdata    (s_apb_prdata),
    .s_apb_pready    (s_apb_pready),
    .s_apb_pslverr   (s_apb_pslverr),
    .irq             (irq),
    .irq_en          (irq_en_reg),
    .irq_status      (irq_status),
    .write           (write),
    .inject_armed    (inject_armed),
    .inject_armed_reg(inject_armed_reg),
    .inject_done     (inject_done),
    .maint_start     (maint_start),
    .maint_busy      (maint_busy),
    .clear_reg       (clear_reg)
);

bind bbl_class_counters bbl_class_counters_sva #(
    .COUNTERS(COUNTERS),
    .COUNT_W (COUNT_W)
) u_bbl_class_counters_sva (
    .clk       (clk),
    .rst_in    (rst),
    .freeze    (freeze),
    .clear     (clear),
    .count_flat(count_flat)
);
