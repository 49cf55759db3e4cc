// RAM-backed FIFO against the flop FIFO

module ram_fifo_check #(
    parameter string NAME       = "ram_fifo",
    parameter int    WIDTH      = 16,
    parameter int    DEPTH      = 8,
    parameter int    FLOP_LIMIT = 0,
    parameter int    BYPASS     = 1
) (
    input  logic clk,
    input  logic rst,
    input  logic start,
    output logic done,
    output int   errors
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               s_valid;
  logic [  WIDTH-1:0] s_data;
  logic               m_ready;
  logic               flop_s_ready;
  logic               flop_m_valid;
  logic [  WIDTH-1:0] flop_m_data;
  logic [COUNT_W-1:0] flop_count;
  logic               ram_s_ready;
  logic               ram_m_valid;
  logic [  WIDTH-1:0] ram_m_data;
  logic [COUNT_W-1:0] ram_count;
  int                 pushes = 0;
  int                 pops = 0;
  int                 full_cycles = 0;
  int                 push_rate;
  int                 pop_rate;
  logic               late_reg;
  logic [  WIDTH-1:0] late_data_reg;
  logic [  WIDTH-1:0] head_data;

  bbl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) flop_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_data (s_data),
      .s_ready(flop_s_ready),
      .m_valid(flop_m_valid),
      .m_data (flop_m_data),
      .m_ready(m_ready),
      .count  (flop_count)
  );

  bbl_ram_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .FLOP_LIMIT(FLOP_LIMIT),
      .BYPASS    (BYPASS)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_data (s_data),
      .s_ready(ram_s_ready),
      .m_valid(ram_m_valid),
      .m_data (ram_m_data),
      .m_ready(m_ready),
      .count  (ram_count)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] value;
    for (int chunk = 0; chunk < (WIDTH + 31) / 32; chunk++) begin
      value[chunk*32+:32] = $urandom;
    end
    return value[WIDTH-1:0];
  endfunction

  // Count transfers at the edge
  always @(posedge clk) begin
    if (!rst && start) begin
      pushes <= pushes + int'(s_valid && flop_s_ready);
      pops <= pops + int'(m_ready && flop_m_valid);
      full_cycles <= full_cycles + int'(!flop_s_ready);
    end
  end

  // Hold a push that is the head in the next cycle, as a user of the FIFO
  // without bypass must
  always @(posedge clk) begin
    late_reg <= !rst && s_valid && flop_s_ready &&
        ((flop_count == 0) || ((flop_count == 1) && m_ready && flop_m_valid));
    late_data_reg <= s_data;
  end

  assign head_data = ((BYPASS == 0) && late_reg) ? late_data_reg : ram_m_data;

  // Compare both FIFOs, then draw the next inputs
  task automatic step();
    @(negedge clk);
    if (ram_m_valid !== flop_m_valid || ram_s_ready !== flop_s_ready ||
        ram_count !== flop_count || (flop_m_valid && head_data !== flop_m_data)) begin
      errors++;
      if (errors <= 5) begin
        $display("  %s: valid %b/%b ready %b/%b count %0d/%0d data %h/%h (ram/flop)", NAME,
                 ram_m_valid, flop_m_valid, ram_s_ready, flop_s_ready, ram_count, flop_count,
                 head_data, flop_m_data);
      end
    end
    s_valid = ($urandom_range(99) < push_rate);
    s_data  = random_word();
    m_ready = ($urandom_range(99) < pop_rate);
  endtask

  task automatic phase(int push_pct, int pop_pct, int cycles);
    push_rate = push_pct;
    pop_rate  = pop_pct;
    repeat (cycles) step();
  endtask

  initial begin
    s_valid = 1'b0;
    s_data = '0;
    m_ready = 1'b0;
    done = 1'b0;
    errors = 0;
    wait (start && !rst);

    // Rates from empty to full and back
    phase(50, 50, 2000);
    phase(100, 100, 500);
    phase(90, 20, 1000);
    phase(100, 100, 500);
    phase(10, 90, 1000);
    phase(30, 100, 1000);
    phase(70, 60, 3000);
    phase(0, 100, DEPTH + 4);
    $display("  %s: %0d pushes, %0d pops, %0d cycles full, %0d errors", NAME, pushes, pops,
             full_cycles, errors);
    done = 1'b1;
  end

endmodule
