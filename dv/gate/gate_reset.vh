// Reset from X for netlist testbenches

localparam RESET_CYCLES = 16;
localparam CHECK_CYCLES = 64;
localparam REPORT_LIMIT = 40;

reg     clk = 1'b0;
reg     rst = 1'b1;
reg     link_up = 1'b0;
reg     checking = 1'b0;
integer cycle = 0;
integer errors = 0;

always #5 clk = ~clk;

always @(posedge clk) cycle <= cycle + 1;

// Report an output that holds X or Z in the middle of a checked cycle
`define CHECK_KNOWN(sig) \
  if (checking && ^(sig) === 1'bx) begin \
    if (errors < REPORT_LIMIT) \
      $display("gate: FAIL %s = %b in cycle %0d (reset released after cycle %0d)", \
               `"sig`", sig, cycle, RESET_CYCLES); \
    errors = errors + 1; \
  end

// Hold reset, check the last reset cycle, release it and check again
initial begin
  $display("gate: %m starts from X and holds reset for %0d cycles", RESET_CYCLES);
  repeat (RESET_CYCLES - 1) @(posedge clk);
  #1 checking = 1'b1;
  @(posedge clk);
  #1 rst = 1'b0;
  link_up = 1'b1;
  $display("gate: reset released, checking %0d cycles", CHECK_CYCLES);
  repeat (CHECK_CYCLES) @(posedge clk);
  #1 checking = 1'b0;
  if (errors != 0) begin
    $display("gate: %m FAILED with %0d unknown control outputs", errors);
    $fatal(1, "unknown control outputs");
  end
  $display("gate: %m passed");
  $finish;
end
