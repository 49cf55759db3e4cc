// Shared primitives testbench

`include "bbl_defs.vh"

module tb_common;

  localparam int FIFO_WIDTH = 16;
  localparam int FIFO_DEPTH = 5;
  localparam int POOLS = 3;
  localparam int CREDITS = 4;
  localparam int POOL_W = 2;
  localparam int CREDIT_W = 3;
  localparam int WATCHDOG_CYCLES = 400000;

  // Poison pattern written by bbl_data_array
  localparam logic [`BBL_ECC_WORD_CHECK-1:0] POISON_CHECK = 7'h5C;

  logic clk = 1'b0;
  logic rst = 1'b1;
  int   seed;
  int   passed = 0;
  int   failed = 0;
  int   cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog: no progress after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog expired");
    end
  end

  task automatic report(string name, int errors);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
  endtask

  // ---------------------------------------------------------------------
  // FIFO against a queue model

  logic                  fifo_s_valid;
  logic [FIFO_WIDTH-1:0] fifo_s_data;
  logic                  fifo_s_ready;
  logic                  fifo_m_valid;
  logic [FIFO_WIDTH-1:0] fifo_m_data;
  logic                  fifo_m_ready;
  logic [           2:0] fifo_count;
  logic [FIFO_WIDTH-1:0] fifo_model     [$];
  int                    fifo_errors;
  int                    fifo_pushes;
  int                    fifo_pops;
  int                    fifo_push_rate;
  int                    fifo_pop_rate;
  logic                  fifo_run;

  bbl_fifo #(
      .WIDTH(FIFO_WIDTH),
      .DEPTH(FIFO_DEPTH)
  ) fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(fifo_s_valid),
      .s_data (fifo_s_data),
      .s_ready(fifo_s_ready),
      .m_valid(fifo_m_valid),
      .m_data (fifo_m_data),
      .m_ready(fifo_m_ready),
      .count  (fifo_count)
  );

  // Compare with the model at each edge, then draw new inputs
  always @(posedge clk) begin
    if (!rst && fifo_run) begin
      if (fifo_m_valid !== (fifo_model.size() != 0) || fifo_count !== fifo_model.size() ||
          fifo_s_ready !== (fifo_model.size() < FIFO_DEPTH)) begin
        fifo_errors++;
        $display("  fifo: status valid %b count %0d ready %b, model holds %0d", fifo_m_valid,
                 fifo_count, fifo_s_ready, fifo_model.size());
      end
      if (fifo_m_valid && fifo_m_ready) begin
        if (fifo_model.size() == 0 || fifo_m_data !== fifo_model[0]) begin
          fifo_errors++;
          $display("  fifo: popped %h", fifo_m_data);
        end
        void'(fifo_model.pop_front());
        fifo_pops++;
      end
      if (fifo_s_valid && fifo_s_ready) begin
        fifo_model.push_back(fifo_s_data);
        fifo_pushes++;
      end
    end
    fifo_s_valid <= fifo_run && ($urandom_range(99) < fifo_push_rate);
    fifo_s_data  <= FIFO_WIDTH'($urandom);
    fifo_m_ready <= fifo_run && ($urandom_range(99) < fifo_pop_rate);
  end

  task automatic run_fifo_phase(string name, int push_rate, int pop_rate, int cycles);
    fifo_push_rate = push_rate;
    fifo_pop_rate  = pop_rate;
    repeat (cycles) @(posedge clk);
    $display("  fifo %s: %0d pushes, %0d pops so far", name, fifo_pushes, fifo_pops);
  endtask

  task automatic test_fifo();
    fifo_errors = 0;
    fifo_pushes = 0;
    fifo_pops = 0;
    fifo_run = 1'b1;
    run_fifo_phase("balanced", 50, 50, 2000);
    run_fifo_phase("filling", 90, 20, 1000);
    run_fifo_phase("draining", 10, 90, 1000);
    run_fifo_phase("full rate", 100, 100, 500);
    run_fifo_phase("bursty", 70, 60, 3000);
    fifo_push_rate = 0;
    fifo_pop_rate  = 100;
    repeat (20) @(posedge clk);
    fifo_run = 1'b0;
    if (fifo_model.size() != 0) begin
      fifo_errors++;
    end
    report("fifo random push and pop", fifo_errors);
  endtask

  // ---------------------------------------------------------------------
  // Credit link pair with independent resets

  logic                      tx_rst;
  logic                      rx_rst;
  logic                      send_pending;
  logic [        POOL_W-1:0] send_pool;
  logic                      send_ready;
  logic                      link_valid;
  logic                      wire_valid;
  logic [        POOL_W-1:0] wire_pool;
  logic                      tx_level;
  logic                      rx_level;
  logic [         POOLS-1:0] credit_pulse;
  logic [         POOLS-1:0] entry_freed;
  logic                      tx_link_up;
  logic                      rx_link_up;
  logic [POOLS*CREDIT_W-1:0] tx_credits;

  int                        send_rate;
  int                        free_rate;
  int                        fixed_pool;
  logic                      push_after_reset;
  int                        occupancy         [POOLS];
  int                        sent_total;
  int                        received_total;
  int                        link_errors;
  int                        first_cycle_sends;
  int                        dropped_total;

  bbl_credit_tx #(
      .POOLS  (POOLS),
      .CREDITS(CREDITS)
  ) credit_tx (
      .clk       (clk),
      .rst       (tx_rst),
      .s_valid   (send_pending),
      .s_pool    (send_pool),
      .s_ready   (send_ready),
      .m_valid   (link_valid),
      .m_tx_ready(tx_level),
      .m_credit  (credit_pulse),
      .m_rx_ready(rx_level),
      .link_up   (tx_link_up),
      .credits   (tx_credits)
  );

  bbl_credit_rx #(
      .POOLS(POOLS),
      .DEPTH(CREDITS)
  ) credit_rx (
      .clk        (clk),
      .rst        (rx_rst),
      .s_valid    (wire_valid),
      .s_pool     (wire_pool),
      .s_tx_ready (tx_level),
      .s_rx_ready (rx_level),
      .s_credit   (credit_pulse),
      .entry_freed(entry_freed),
      .link_up    (rx_link_up)
  );

  function automatic logic [POOL_W-1:0] next_pool();
    return (fixed_pool >= 0) ? POOL_W'(fixed_pool) : POOL_W'($urandom_range(POOLS - 1));
  endfunction

  // Sender: hold a flit until it leaves. With push_after_reset set it offers one
  // through the whole reset and in the first cycle after it.
  always @(posedge clk) begin
    if (tx_rst) begin
      send_pending <= push_after_reset;
      send_pool    <= next_pool();
      if (link_valid) begin
        link_errors++;
        $display("  credit: flit sent while the sender is in reset");
      end
    end else begin
      if (!send_pending || link_valid) begin
        send_pending <= push_after_reset || ($urandom_range(99) < send_rate);
        send_pool    <= next_pool();
      end
    end
  end

  // Register the flit onto the wire, as every sender of the block does
  always @(posedge clk) begin
    if (tx_rst) begin
      wire_valid <= 1'b0;
    end else begin
      wire_valid <= link_valid;
    end
    wire_pool <= send_pool;
    if (wire_valid) begin
      sent_total++;
    end
  end

  // Count sends that happen as early as the link allows
  logic tx_rst_last;
  int   cycles_since_tx_reset;
  always @(posedge clk) begin
    tx_rst_last <= tx_rst;
    if (tx_rst) begin
      cycles_since_tx_reset <= 0;
    end else begin
      cycles_since_tx_reset <= cycles_since_tx_reset + 1;
      if (link_valid && cycles_since_tx_reset < 4) begin
        first_cycle_sends++;
      end
    end
  end

  // Consumer: buffer per pool, frees entries at random. A flit may still
  // arrive in the first three cycles of a receiver reset, and is dropped there.
  int rx_reset_cycles;
  always @(posedge clk) begin
    for (int pool = 0; pool < POOLS; pool++) begin
      if (rx_rst) begin
        occupancy[pool] = 0;
      end else begin
        occupancy[pool] -= entry_freed[pool];
        if (wire_valid && wire_pool == pool) begin
          occupancy[pool]++;
          if (occupancy[pool] > CREDITS) begin
            link_errors++;
            $display("  credit: pool %0d overrun, %0d flits buffered", pool, occupancy[pool]);
          end
        end
      end
    end
    rx_reset_cycles = rx_rst ? rx_reset_cycles + 1 : 0;
    if (rx_rst && wire_valid) begin
      dropped_total++;
      if (rx_reset_cycles > 3) begin
        link_errors++;
        $display("  credit: flit arrived in cycle %0d of a receiver reset", rx_reset_cycles);
      end
    end
    if (!rx_rst && wire_valid) begin
      received_total++;
    end
    for (int pool = 0; pool < POOLS; pool++) begin
      entry_freed[pool] <= !rx_rst && (occupancy[pool] > 0) && ($urandom_range(99) < free_rate);
    end
  end

  // Stop, drain and check that every credit came home
  task automatic check_credits_home(string when);
    int saved_send_rate;
    int saved_free_rate;
    saved_send_rate = send_rate;
    saved_free_rate = free_rate;
    send_rate = 0;
    push_after_reset = 1'b0;
    free_rate = 100;
    repeat (40) @(posedge clk);
    for (int pool = 0; pool < POOLS; pool++) begin
      if (tx_credits[pool*CREDIT_W+:CREDIT_W] != CREDITS || occupancy[pool] != 0) begin
        link_errors++;
        $display("  credit: %s pool %0d holds %0d credits, %0d buffered", when, pool,
                 tx_credits[pool*CREDIT_W+:CREDIT_W], occupancy[pool]);
      end
    end
    send_rate = saved_send_rate;
    free_rate = saved_free_rate;
  endtask

  task automatic reset_end(input int which, input int length);
    @(negedge clk);
    push_after_reset = 1'b1;
    if (which != 1) tx_rst = 1'b1;
    if (which != 0) rx_rst = 1'b1;
    repeat (length) @(negedge clk);
    tx_rst = 1'b0;
    rx_rst = 1'b0;
    repeat (3) @(negedge clk);
    push_after_reset = 1'b0;
  endtask

  task automatic test_credit();
    int start_sent;
    int resets[3];

    // Full rate on one pool
    link_errors = 0;
    fixed_pool  = 0;
    send_rate   = 100;
    free_rate   = 100;
    repeat (20) @(posedge clk);
    start_sent = sent_total;
    repeat (200) @(posedge clk);
    if (sent_total - start_sent < 199) begin
      link_errors++;
      $display("  credit: only %0d flits in 200 cycles at full credit", sent_total - start_sent);
    end
    $display("  credit: %0d flits in 200 cycles at full credit", sent_total - start_sent);
    check_credits_home("after full rate");
    report("credit link sustains one flit per cycle", link_errors);

    // Random traffic with each end reset alone, then both
    link_errors = 0;
    first_cycle_sends = 0;
    fixed_pool = -1;
    resets = '{0, 0, 0};
    for (int round = 0; round < 30; round++) begin
      int which;
      send_rate = $urandom_range(30, 100);
      free_rate = $urandom_range(10, 100);
      repeat ($urandom_range(50, 300)) @(posedge clk);
      which = $urandom_range(2);
      resets[which]++;
      reset_end(which, $urandom_range(1, 4));
      repeat ($urandom_range(0, 40)) @(posedge clk);
      if (round % 5 == 4) begin
        check_credits_home($sformatf("round %0d", round));
      end
    end
    check_credits_home("end of resets");
    $display(
        "  credit: %0d sent, %0d received, %0d dropped in reset, resets tx %0d rx %0d both %0d",
        sent_total, received_total, dropped_total, resets[0], resets[1], resets[2]);
    report("credit link survives reset of either end in traffic", link_errors);

    // Every reset was followed by a flit as soon as the link allowed
    report("credit link sends right after reset",
           (first_cycle_sends >= resets[0] + resets[2]) ? 0 : 1);
    $display("  credit: %0d early sends after %0d sender resets", first_cycle_sends,
             resets[0] + resets[2]);
    report("credit link loses nothing outside a receiver reset",
           (sent_total == received_total + dropped_total) ? 0 : 1);
  endtask

  // ---------------------------------------------------------------------
  // SECDED widths and the poison pattern

  logic secded_start;
  logic secded_done  [3];
  int   secded_errors[3];

  secded_check #(
      .DATA_W(32)
  ) secded_32 (
      .start (secded_start),
      .done  (secded_done[0]),
      .errors(secded_errors[0])
  );

  secded_check #(
      .DATA_W(24)
  ) secded_24 (
      .start (secded_start),
      .done  (secded_done[1]),
      .errors(secded_errors[1])
  );

  secded_check #(
      .DATA_W(100)
  ) secded_100 (
      .start (secded_start),
      .done  (secded_done[2]),
      .errors(secded_errors[2])
  );

  logic [`BBL_WORD_W-1:0] poison_out;
  logic                   poison_single;
  logic                   poison_double;
  logic [            6:0] poison_syndrome;

  bbl_secded_dec #(
      .DATA_W(`BBL_WORD_W)
  ) poison_decoder (
      .data    (`BBL_POISON_DATA),
      .check   (POISON_CHECK),
      .data_out(poison_out),
      .single  (poison_single),
      .double  (poison_double),
      .syndrome(poison_syndrome)
  );

  task automatic test_secded();
    secded_start = 1'b1;
    wait (secded_done[0] && secded_done[1] && secded_done[2]);
    report("secded 32 bits", secded_errors[0]);
    report("secded 24 bits", secded_errors[1]);
    report("secded 100 bits", secded_errors[2]);
    $display("  poison pattern: single %b double %b syndrome %h", poison_single, poison_double,
             poison_syndrome);
    report("poison pattern decodes as uncorrectable", (poison_double && !poison_single) ? 0 : 1);
  endtask

  // ---------------------------------------------------------------------
  // RAM wrappers, flops and macro tiles

  logic ram_start;
  logic ram_done  [9];
  int   ram_errors[9];

  ram_1rw_check #(
      .NAME ("1rw 39x64 flops"),
      .WIDTH(39),
      .DEPTH(64)
  ) ram_1rw_flops (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[0]),
      .errors(ram_errors[0])
  );

  ram_1rw_check #(
      .NAME ("1rw 50x2100 fakeram tiles"),
      .WIDTH(50),
      .DEPTH(2100)
  ) ram_1rw_macro (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[1]),
      .errors(ram_errors[1])
  );

  ram_1r1w_check #(
      .NAME   ("1r1w 64x16 flops"),
      .WIDTH  (64),
      .DEPTH  (16),
      .WMASK_W(4)
  ) ram_1r1w_flops (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[2]),
      .errors(ram_errors[2])
  );

  ram_1r1w_check #(
      .NAME   ("1r1w 150x30 regfile 32x46"),
      .WIDTH  (150),
      .DEPTH  (30),
      .WMASK_W(3)
  ) ram_1r1w_rf32 (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[3]),
      .errors(ram_errors[3])
  );

  ram_1r1w_check #(
      .NAME   ("1r1w 80x60 regfile 64x64"),
      .WIDTH  (80),
      .DEPTH  (60),
      .WMASK_W(5)
  ) ram_1r1w_rf64 (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[4]),
      .errors(ram_errors[4])
  );

  ram_1r1w_check #(
      .NAME   ("1r1w 66x200 regfile 128x64"),
      .WIDTH  (66),
      .DEPTH  (200),
      .WMASK_W(2)
  ) ram_1r1w_rf128 (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[5]),
      .errors(ram_errors[5])
  );

  // Keep shallow arrays in flops even past the bit limit
  ram_1rw_check #(
      .NAME ("1rw 600x8 flops past the bit limit"),
      .WIDTH(600),
      .DEPTH(8)
  ) ram_1rw_shallow (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[6]),
      .errors(ram_errors[6])
  );

  ram_1r1w_check #(
      .NAME   ("1r1w 612x8 flops past the bit limit"),
      .WIDTH  (612),
      .DEPTH  (8),
      .WMASK_W(4)
  ) ram_1r1w_shallow (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[7]),
      .errors(ram_errors[7])
  );

  ram_2r1w_check #(
      .NAME   ("2r1w 528x8 flops"),
      .WIDTH  (528),
      .DEPTH  (8),
      .WMASK_W(16)
  ) ram_2r1w_flops (
      .clk   (clk),
      .start (ram_start),
      .done  (ram_done[8]),
      .errors(ram_errors[8])
  );

  task automatic test_ram();
    ram_start = 1'b1;
    wait (ram_done[0] && ram_done[1] && ram_done[2] && ram_done[3] && ram_done[4] && ram_done[5] &&
          ram_done[6] && ram_done[7] && ram_done[8]);
    report("ram 1rw in flops", ram_errors[0]);
    report("ram 1rw on fakeram tiles", ram_errors[1]);
    report("ram 1r1w in flops", ram_errors[2]);
    report("ram 1r1w on 32x46 register files", ram_errors[3]);
    report("ram 1r1w on 64x64 register files", ram_errors[4]);
    report("ram 1r1w on 128x64 register files", ram_errors[5]);
    report("ram 1rw of eight entries in flops", ram_errors[6]);
    report("ram 1r1w of eight entries in flops", ram_errors[7]);
    report("ram 2r1w, both read ports", ram_errors[8]);
  endtask

  // ---------------------------------------------------------------------
  // RAM-backed FIFOs cycle by cycle against the flop FIFO

  logic ram_fifo_start;
  logic ram_fifo_done  [5];
  int   ram_fifo_errors[5];

  ram_fifo_check #(
      .NAME ("ram fifo 16x5 flops"),
      .WIDTH(16),
      .DEPTH(5)
  ) ram_fifo_small (
      .clk   (clk),
      .rst   (rst),
      .start (ram_fifo_start),
      .done  (ram_fifo_done[0]),
      .errors(ram_fifo_errors[0])
  );

  ram_fifo_check #(
      .NAME ("ram fifo 348x8 flops"),
      .WIDTH(348),
      .DEPTH(8)
  ) ram_fifo_flit (
      .clk   (clk),
      .rst   (rst),
      .start (ram_fifo_start),
      .done  (ram_fifo_done[1]),
      .errors(ram_fifo_errors[1])
  );

  ram_fifo_check #(
      .NAME      ("ram fifo 39x32 flops"),
      .WIDTH     (39),
      .DEPTH     (32),
      .FLOP_LIMIT(4096)
  ) ram_fifo_flops (
      .clk   (clk),
      .rst   (rst),
      .start (ram_fifo_start),
      .done  (ram_fifo_done[2]),
      .errors(ram_fifo_errors[2])
  );

  ram_fifo_check #(
      .NAME  ("ram fifo 598x16 regfile 32x46 without bypass"),
      .WIDTH (598),
      .DEPTH (16),
      .BYPASS(0)
  ) ram_fifo_rows (
      .clk   (clk),
      .rst   (rst),
      .start (ram_fifo_start),
      .done  (ram_fifo_done[3]),
      .errors(ram_fifo_errors[3])
  );

  ram_fifo_check #(
      .NAME ("ram fifo 348x9 regfile 32x46"),
      .WIDTH(348),
      .DEPTH(9)
  ) ram_fifo_nine (
      .clk   (clk),
      .rst   (rst),
      .start (ram_fifo_start),
      .done  (ram_fifo_done[4]),
      .errors(ram_fifo_errors[4])
  );

  task automatic test_ram_fifo();
    ram_fifo_start = 1'b1;
    wait (ram_fifo_done[0] && ram_fifo_done[1] && ram_fifo_done[2] && ram_fifo_done[3] &&
          ram_fifo_done[4]);
    report("ram fifo matches flop fifo, 16x5 in flops", ram_fifo_errors[0]);
    report("ram fifo matches flop fifo, 348x8 in flops", ram_fifo_errors[1]);
    report("ram fifo matches flop fifo, 39x32 in flops", ram_fifo_errors[2]);
    report("ram fifo without bypass matches flop fifo, 598x16 on register files",
           ram_fifo_errors[3]);
    report("ram fifo matches flop fifo, 348x9 on register files", ram_fifo_errors[4]);
  endtask

  // ---------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_common: seed %0d", seed);

    fifo_run = 1'b0;
    fifo_push_rate = 0;
    fifo_pop_rate = 0;
    tx_rst = 1'b1;
    rx_rst = 1'b1;
    send_rate = 0;
    free_rate = 0;
    fixed_pool = -1;
    push_after_reset = 1'b0;
    sent_total = 0;
    received_total = 0;
    secded_start = 1'b0;
    ram_start = 1'b0;
    ram_fifo_start = 1'b0;
    for (int pool = 0; pool < POOLS; pool++) begin
      occupancy[pool] = 0;
    end

    repeat (4) @(negedge clk);
    rst = 1'b0;
    tx_rst = 1'b0;
    rx_rst = 1'b0;

    $display("fifo");
    test_fifo();
    $display("credit link");
    test_credit();
    $display("secded");
    test_secded();
    $display("ram wrappers");
    test_ram();
    $display("ram fifos");
    test_ram_fifo();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_common failed");
    end
    $finish;
  end

endmodule
