// Random test of one bbl_ram_1rw

module ram_1rw_check #(
    parameter string NAME  = "ram_1rw",
    parameter int    WIDTH = 39,
    parameter int    DEPTH = 64,
    parameter int    OPS   = 3000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] model         [DEPTH];
  logic [ WIDTH-1:0] expected;
  logic              check_pending;

  bbl_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] value;
    for (int chunk = 0; chunk < (WIDTH + 31) / 32; chunk++) begin
      value[chunk*32+:32] = $urandom;
    end
    return value[WIDTH-1:0];
  endfunction

  // Check the read issued last cycle, then drive the next access
  task automatic step(input logic next_en, input logic next_we, input int next_addr);
    @(negedge clk);
    if (check_pending && rdata !== expected) begin
      errors++;
      if (errors <= 5) begin
        $display("  %s: read mismatch got %h expected %h", NAME, rdata, expected);
      end
    end
    en = next_en;
    we = next_we;
    addr = ADDR_W'(next_addr);
    wdata = random_word();
    check_pending = next_en && !next_we;
    if (next_en) begin
      expected = model[next_addr];
      if (next_we) begin
        model[next_addr] = wdata;
      end
    end
  endtask

  initial begin
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    done = 1'b0;
    errors = 0;
    check_pending = 1'b0;
    wait (start);

    // Fill every address
    for (int index = 0; index < DEPTH; index++) begin
      step(1'b1, 1'b1, index);
    end

    // Random reads and writes
    for (int op = 0; op < OPS; op++) begin
      step($urandom_range(99) < 85, $urandom_range(99) < 40, $urandom_range(DEPTH - 1));
    end
    step(1'b0, 1'b0, 0);
    step(1'b0, 1'b0, 0);
    $display("  %s: %0d accesses, %0d errors", NAME, DEPTH + OPS, errors);
    done = 1'b1;
  end

endmodule
