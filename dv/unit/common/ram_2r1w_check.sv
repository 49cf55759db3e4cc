// Random test of one bbl_ram_2r1w

module ram_2r1w_check #(
    parameter string NAME    = "ram_2r1w",
    parameter int    WIDTH   = 64,
    parameter int    DEPTH   = 8,
    parameter int    WMASK_W = 4,
    parameter int    OPS     = 3000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int LANE_W = WIDTH / WMASK_W;

  logic               rd_en;
  logic [ ADDR_W-1:0] rd_addr;
  logic [  WIDTH-1:0] rd_data;
  logic               rd2_en;
  logic [ ADDR_W-1:0] rd2_addr;
  logic [  WIDTH-1:0] rd2_data;
  logic               wr_en;
  logic [ ADDR_W-1:0] wr_addr;
  logic [  WIDTH-1:0] wr_data;
  logic [WMASK_W-1:0] wr_mask;
  logic [  WIDTH-1:0] model         [DEPTH];
  logic [  WIDTH-1:0] expected;
  logic               check_pending;
  logic [  WIDTH-1:0] expected2;
  logic               check2_pending;
  int                 collisions;

  bbl_ram_2r1w #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .WMASK_W(WMASK_W)
  ) dut (
      .clk     (clk),
      .rd_en   (rd_en),
      .rd_addr (rd_addr),
      .rd_data (rd_data),
      .rd2_en  (rd2_en),
      .rd2_addr(rd2_addr),
      .rd2_data(rd2_data),
      .wr_en   (wr_en),
      .wr_addr (wr_addr),
      .wr_data (wr_data),
      .wr_mask (wr_mask)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] value;
    for (int chunk = 0; chunk < (WIDTH + 31) / 32; chunk++) begin
      value[chunk*32+:32] = $urandom;
    end
    return value[WIDTH-1:0];
  endfunction

  // Check last cycle's reads, then drive every port
  task automatic step(input logic next_rd, input int next_rd_addr, input logic next_rd2,
                      input int next_rd2_addr, input logic next_wr, input int next_wr_addr,
                      input logic [WMASK_W-1:0] next_mask);
    @(negedge clk);
    if (check_pending && rd_data !== expected) begin
      errors++;
      if (errors <= 5) begin
        $display("  %s: read mismatch got %h expected %h", NAME, rd_data, expected);
      end
    end
    if (check2_pending && rd2_data !== expected2) begin
      errors++;
      if (errors <= 5) begin
        $display("  %s: second read mismatch got %h expected %h", NAME, rd2_data, expected2);
      end
    end
    rd_en = next_rd;
    rd_addr = ADDR_W'(next_rd_addr);
    rd2_en = next_rd2;
    rd2_addr = ADDR_W'(next_rd2_addr);
    check2_pending = next_rd2;
    expected2 = model[next_rd2_addr];
    wr_en = next_wr;
    wr_addr = ADDR_W'(next_wr_addr);
    wr_mask = next_mask;
    wr_data = random_word();
    check_pending = next_rd;
    expected = model[next_rd_addr];
    if (((next_rd && next_rd_addr == next_wr_addr) || (next_rd2 && next_rd2_addr == next_wr_addr)) &&
        next_wr) begin
      collisions++;
    end
    if (next_wr) begin
      for (int lane = 0; lane < WMASK_W; lane++) begin
        if (next_mask[lane]) begin
          model[next_wr_addr][lane*LANE_W+:LANE_W] = wr_data[lane*LANE_W+:LANE_W];
        end
      end
    end
  endtask

  initial begin
    int read_addr;
    int read2_addr;
    rd_en = 1'b0;
    rd_addr = '0;
    rd2_en = 1'b0;
    rd2_addr = '0;
    check2_pending = 1'b0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    wr_mask = '0;
    done = 1'b0;
    errors = 0;
    collisions = 0;
    check_pending = 1'b0;
    wait (start);

    // Fill every address
    for (int index = 0; index < DEPTH; index++) begin
      step(1'b0, 0, 1'b0, 0, 1'b1, index, '1);
    end

    // Random traffic, a quarter of each port's reads at the address being written
    for (int op = 0; op < OPS; op++) begin
      int write_addr;
      write_addr = $urandom_range(DEPTH - 1);
      read_addr  = ($urandom_range(3) == 0) ? write_addr : $urandom_range(DEPTH - 1);
      read2_addr = ($urandom_range(3) == 0) ? write_addr : $urandom_range(DEPTH - 1);
      step($urandom_range(99) < 80, read_addr, $urandom_range(99) < 80, read2_addr,
           $urandom_range(99) < 60, write_addr, WMASK_W'($urandom));
    end
    step(1'b0, 0, 1'b0, 0, 1'b0, 0, '0);
    step(1'b0, 0, 1'b0, 0, 1'b0, 0, '0);
    $display("  %s: %0d accesses, %0d same-address, %0d errors", NAME, DEPTH + OPS, collisions,
             errors);
    done = 1'b1;
  end

endmodule
