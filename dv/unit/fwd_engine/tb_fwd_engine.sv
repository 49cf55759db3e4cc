// Forward engine testbench

`include "bbl_defs.vh"

module tb_fwd_engine #(
    parameter int ACC_EN  = 1,
    parameter int PRED_EN = 1
);

  localparam int FWD_JOBS = 8;
  localparam int FWD_CREDITS = `BBL_FWD_CREDITS;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam logic [1:0] SLICE = 2'd2;
  localparam logic [1:0] KIND_MULTICAST = 2'd0;
  localparam logic [1:0] KIND_SPLIT = 2'd1;
  localparam logic [1:0] KIND_SINGLE = 2'd2;

  typedef logic [`BBL_HALF_FLIT_W-1:0] flit_t;

  typedef struct {
    logic [1:0]                         kind;
    logic [`BBL_MSG_W-1:0]              msg_type;
    logic [`BBL_LINE_ADDR_W-1:0]        addr;
    logic [`BBL_MASK_W-1:0]             mask;
    logic [`BBL_AGENTS-1:0]             sharers;
    logic [`BBL_WORDS*`BBL_AGENT_W-1:0] owners;
    logic [`BBL_AGENT_W-1:0]            dst;
    logic [`BBL_AGENT_W-1:0]            req;
    logic [`BBL_TXN_W-1:0]              txn;
    logic [`BBL_TSB_IDX_W-1:0]          htxn;
    logic [`BBL_LINE_W-1:0]             data;
    logic [`BBL_WORDS-1:0]              poison;
  } job_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic rx_rst = 1'b1;
  int   seed;
  int   passed = 0;
  int   failed = 0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog: no progress after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog expired");
    end
  end

  task automatic report(string name);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
    errors = 0;
  endtask

  // ---------------------------------------------------------------------
  // Design and link partner

  logic  job_valid;
  job_t  job_drive;
  logic  slot_free;
  logic  link_valid;
  flit_t link_flit;
  logic  wire_valid;
  logic  tx_level;
  logic  credit_pulse;
  logic  rx_level;
  logic  entry_freed;
  logic  rx_link_up;

  bbl_fwd_engine #(
      .FWD_JOBS   (FWD_JOBS),
      .FWD_CREDITS(FWD_CREDITS),
      .ACC_EN     (ACC_EN),
      .PRED_EN    (PRED_EN)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .slice_id       (SLICE),
      .fwd_job_valid  (job_valid),
      .fwd_job_kind   (job_drive.kind),
      .fwd_job_type   (job_drive.msg_type),
      .fwd_job_addr   (job_drive.addr),
      .fwd_job_mask   (job_drive.mask),
      .fwd_job_sharers(job_drive.sharers),
      .fwd_job_owners (job_drive.owners),
      .fwd_job_dst    (job_drive.dst),
      .fwd_job_req    (job_drive.req),
      .fwd_job_txn    (job_drive.txn),
      .fwd_job_htxn   (job_drive.htxn),
      .fwd_job_data   (job_drive.data),
      .fwd_job_poison (job_drive.poison),
      .fwd_slot_free  (slot_free),
      .m_fwd_valid    (link_valid),
      .m_fwd_flit     (link_flit),
      .m_fwd_tx_ready (tx_level),
      .m_fwd_credit   (credit_pulse),
      .m_fwd_rx_ready (rx_level)
  );

  // Register the send onto the wire, as the slice does at its port
  always @(posedge clk) begin
    if (rst) begin
      wire_valid <= 1'b0;
    end else begin
      wire_valid <= link_valid;
    end
  end

  bbl_credit_rx #(
      .POOLS(1),
      .DEPTH(FWD_CREDITS)
  ) link_rx (
      .clk        (clk),
      .rst        (rx_rst),
      .s_valid    (wire_valid),
      .s_pool     (1'b0),
      .s_tx_ready (tx_level),
      .s_rx_ready (rx_level),
      .s_credit   (credit_pulse),
      .entry_freed(entry_freed),
      .link_up    (rx_link_up)
  );

  // ---------------------------------------------------------------------
  // Reference expansion of a job into flits

  function automatic flit_t make_flit(job_t job, logic [`BBL_AGENT_W-1:0] agent,
                                      logic [`BBL_MASK_W-1:0] words, logic half);
    flit_t flit = '0;
    flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] = job.msg_type;
    flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB] = `BBL_NODE_W'(16 + SLICE);
    flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB] = `BBL_NODE_W'(agent);
    flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB] = job.addr;
    flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB] = words;
    flit[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB] = job.req;
    flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB] = job.txn;
    flit[`BBL_HDR_HTXN_MSB:`BBL_HDR_HTXN_LSB] = job.htxn;
    flit[`BBL_HDR_HALF_BIT] = half;
    if (job.msg_type == `BBL_FWD_WTFWD) begin
      for (int slot = 0; slot < `BBL_HALF_WORDS; slot++) begin
        int word = half * `BBL_HALF_WORDS + slot;
        if (words[word]) begin
          flit[`BBL_FLIT_DATA_LSB+slot*`BBL_WORD_W+:`BBL_WORD_W] = job.data[word*`BBL_WORD_W+:`BBL_WORD_W];
          flit[`BBL_FLIT_POISON_LSB+slot] = job.poison[word];
        end
      end
    end
    return flit;
  endfunction

  function automatic void add_message(job_t job, logic [`BBL_AGENT_W-1:0] agent,
                                      logic [`BBL_MASK_W-1:0] words, ref flit_t flits[$]);
    if (job.msg_type == `BBL_FWD_WTFWD) begin
      if (words[7:0] != 0) flits.push_back(make_flit(job, agent, words, 1'b0));
      if (words[15:8] != 0) flits.push_back(make_flit(job, agent, words, 1'b1));
    end else begin
      flits.push_back(make_flit(job, agent, words, 1'b0));
    end
  endfunction

  function automatic void expand(job_t job, ref flit_t flits[$]);
    logic [`BBL_MASK_W-1:0] remaining;
    case (job.kind)
      KIND_MULTICAST: begin
        for (int agent = 0; agent < `BBL_AGENTS; agent++) begin
          if (job.sharers[agent]) add_message(job, `BBL_AGENT_W'(agent), job.mask, flits);
        end
      end
      KIND_SPLIT: begin
        remaining = job.mask;
        while (remaining != 0) begin
          int first = 0;
          logic [`BBL_AGENT_W-1:0] owner;
          logic [`BBL_MASK_W-1:0] words = '0;
          while (!remaining[first]) first++;
          owner = job.owners[first*`BBL_AGENT_W+:`BBL_AGENT_W];
          for (int word = 0; word < `BBL_WORDS; word++) begin
            if (remaining[word] && job.owners[word*`BBL_AGENT_W+:`BBL_AGENT_W] == owner) begin
              words[word] = 1'b1;
            end
          end
          add_message(job, owner, words, flits);
          remaining &= ~words;
        end
      end
      default: add_message(job, job.dst, job.mask, flits);
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // Scoreboard: flits in order, slot freed a cycle after the job's last flit

  flit_t expected      [$];
  int    job_flits_left[$];
  int    outstanding;
  int    flits_seen;
  int    jobs_done;
  job_t  pending_jobs  [$];
  logic  generate_on;
  int    generate_rate;
  int    free_rate;
  int    buffered;
  logic  rx_level_last;

  always @(posedge clk) begin
    rx_level_last <= rx_level;
    if (rst) begin
      expected.delete();
      job_flits_left.delete();
      outstanding = 0;
    end else begin
      // The slot of a job is freed in the cycle after its last flit, before
      // any flit of this cycle is counted against the next job
      if (slot_free) begin
        if (job_flits_left.size() == 0 || job_flits_left[0] != 0) begin
          errors++;
          $display("  slot freed before its job finished");
        end else begin
          void'(job_flits_left.pop_front());
        end
        outstanding--;
        jobs_done++;
      end
      if (link_valid) begin
        flits_seen++;
        if (!rx_level_last) begin
          errors++;
          $display("  flit sent after the receiver level was seen low");
        end
        if (expected.size() == 0 || job_flits_left.size() == 0) begin
          errors++;
          $display("  unexpected flit %h", link_flit);
        end else begin
          if (link_flit !== expected[0]) begin
            errors++;
            if (errors <= 5) begin
              $display("  flit mismatch\n    got      %h\n    expected %h", link_flit, expected[0]);
            end
          end
          void'(expected.pop_front());
          job_flits_left[0]--;
        end
      end
      if (job_valid) begin
        flit_t flits[$];
        flits.delete();
        expand(job_drive, flits);
        job_flits_left.push_back(flits.size());
        foreach (flits[index]) expected.push_back(flits[index]);
        outstanding++;
      end
    end

    // Offer queued directed jobs first, then random ones, within the slots
    job_valid <= 1'b0;
    if (!rst && outstanding < FWD_JOBS) begin
      if (pending_jobs.size() != 0) begin
        job_drive <= pending_jobs.pop_front();
        job_valid <= 1'b1;
      end else if (generate_on && $urandom_range(99) < generate_rate) begin
        job_drive <= random_job();
        job_valid <= 1'b1;
      end
    end
  end

  // Consumer behind the receiver
  always @(posedge clk) begin
    if (rx_rst) begin
      buffered = 0;
    end else begin
      buffered = buffered - entry_freed + wire_valid;
      if (buffered > FWD_CREDITS) begin
        errors++;
        $display("  forward buffer overrun");
      end
    end
    entry_freed <= !rx_rst && buffered > 0 && ($urandom_range(99) < free_rate);
  end

  // ---------------------------------------------------------------------
  // Job generation

  function automatic logic [`BBL_LINE_W-1:0] random_line();
    logic [`BBL_LINE_W-1:0] line;
    for (int chunk = 0; chunk < `BBL_LINE_W / 32; chunk++) line[chunk*32+:32] = $urandom;
    return line;
  endfunction

  function automatic job_t random_job();
    job_t job;
    int owner_count;
    logic [`BBL_AGENT_W-1:0] owner_pool[4];
    job.kind = 2'($urandom_range(2));
    job.addr = {2'($urandom), $urandom};
    job.req = 4'($urandom);
    job.txn = 5'($urandom);
    job.htxn = 5'($urandom);
    job.data = random_line();
    job.poison = ($urandom_range(3) == 0) ? 16'($urandom) : '0;
    job.dst = 4'($urandom);
    job.sharers = 16'($urandom);
    if ($urandom_range(3) == 0) job.sharers = 16'(1 << $urandom_range(15));
    job.mask = 16'($urandom);
    if ($urandom_range(4) == 0) job.mask = 16'hFFFF;
    if (job.mask == 0) job.mask = 16'h0001;
    // Without accelerator caches one CPU cluster owns the whole line
    owner_count = (ACC_EN != 0) ? $urandom_range(1, 4) : 1;
    for (int index = 0; index < 4; index++) owner_pool[index] = 4'($urandom);
    for (int word = 0; word < `BBL_WORDS; word++) begin
      job.owners[word*`BBL_AGENT_W+:`BBL_AGENT_W] = owner_pool[$urandom_range(owner_count-1)];
    end
    case (job.kind)
      KIND_MULTICAST: job.msg_type = `BBL_FWD_INV;
      KIND_SPLIT: begin
        case ($urandom_range(
            5
        ))
          0: job.msg_type = `BBL_FWD_REQ_V;
          1: job.msg_type = `BBL_FWD_REQ_S;
          2: job.msg_type = `BBL_FWD_REQ_O;
          3: job.msg_type = `BBL_FWD_REQ_ODATA;
          4: job.msg_type = `BBL_FWD_RVK_O;
          default: job.msg_type = (PRED_EN != 0) ? `BBL_FWD_WTFWD : `BBL_FWD_REQ_V;
        endcase
      end
      default: begin
        case ($urandom_range(
            2
        ))
          0: job.msg_type = `BBL_FWD_WB_ACK;
          1: job.msg_type = `BBL_FWD_RVK_O;
          default: job.msg_type = (PRED_EN != 0) ? `BBL_FWD_WTFWD : `BBL_FWD_WB_ACK;
        endcase
      end
    endcase
    return job;
  endfunction

  task automatic wait_idle(int limit);
    int waited = 0;
    while ((outstanding != 0 || job_valid || pending_jobs.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      errors++;
      $display("  jobs still outstanding: %0d", outstanding);
    end
    repeat (2) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------
  // Tests

  task automatic test_directed();
    job_t job;
    int   start_flits;
    start_flits = flits_seen;
    job = random_job();
    job.kind = KIND_MULTICAST;
    job.msg_type = `BBL_FWD_INV;
    job.sharers = 16'h8421;
    pending_jobs.push_back(job);
    job.kind = KIND_SPLIT;
    job.msg_type = `BBL_FWD_RVK_O;
    job.mask = 16'hFFFF;
    for (int word = 0; word < 16; word++) begin
      job.owners[word*4+:4] = (ACC_EN == 0) ? 4'd5 :
          (word < 4 || word == 8) ? 4'd5 : (word < 8) ? 4'd2 : 4'd12;
    end
    pending_jobs.push_back(job);
    job.kind = KIND_SINGLE;
    job.msg_type = `BBL_FWD_WB_ACK;
    job.dst = 4'd13;
    pending_jobs.push_back(job);
    if (PRED_EN != 0) begin
      job.msg_type = `BBL_FWD_WTFWD;
      job.mask = 16'h0F0F;
      pending_jobs.push_back(job);
      job.kind = KIND_SPLIT;
      job.mask = 16'hF00F;
      pending_jobs.push_back(job);
    end
    wait_idle(500);
    // Four FwdInv, one FwdRvkO per owner (three, or the one CPU), one
    // FwdWBAck, and with owner prediction two halves and two owners of one
    // half each
    if (flits_seen - start_flits != 4 + ((ACC_EN != 0) ? 3 : 1) + 1 + ((PRED_EN != 0) ? 2 + 2 : 0))
    begin
      errors++;
      $display("  directed jobs gave %0d flits", flits_seen - start_flits);
    end
    $display("  directed: %0d flits", flits_seen - start_flits);
  endtask

  // Write data stays with its own job: a full queue of FwdWTfwd jobs with
  // their own data and poison, one alone into an empty queue, then one behind
  // each job that finishes
  task automatic test_wtfwd_data();
    job_t job;
    int   start_flits;
    start_flits = flits_seen;
    free_rate   = 0;
    for (int index = 0; index < FWD_JOBS; index++) begin
      job = random_job();
      job.kind = (index % 2 == 0) ? KIND_SPLIT : KIND_SINGLE;
      job.msg_type = `BBL_FWD_WTFWD;
      job.mask = 16'hFFFF;
      job.poison = 16'h1 << index;
      pending_jobs.push_back(job);
    end
    repeat (40) @(posedge clk);
    free_rate = 100;
    wait_idle(500);
    job = random_job();
    job.kind = KIND_SINGLE;
    job.msg_type = `BBL_FWD_WTFWD;
    job.mask = 16'h8001;
    pending_jobs.push_back(job);
    wait_idle(100);
    for (int index = 0; index < 2 * FWD_JOBS; index++) begin
      job = random_job();
      job.kind = KIND_SINGLE;
      job.msg_type = `BBL_FWD_WTFWD;
      job.mask = 16'h00FF << (8 * (index % 2));
      pending_jobs.push_back(job);
    end
    wait_idle(500);
    $display("  FwdWTfwd data: %0d flits", flits_seen - start_flits);
  endtask

  task automatic test_random(int cycles);
    int start_flits;
    start_flits = flits_seen;
    generate_on = 1'b1;
    for (int phase = 0; phase < cycles / 500; phase++) begin
      generate_rate = $urandom_range(10, 100);
      free_rate = $urandom_range(5, 100);
      repeat (500) @(posedge clk);
    end
    generate_on = 1'b0;
    free_rate   = 100;
    wait_idle(5000);
    $display("  random: %0d jobs, %0d flits", jobs_done, flits_seen - start_flits);
  endtask

  task automatic test_full_rate();
    int sent;
    int busy_cycles;
    free_rate = 100;
    generate_rate = 100;
    generate_on = 1'b1;
    repeat (50) @(posedge clk);
    sent = 0;
    busy_cycles = 0;
    for (int index = 0; index < 1000; index++) begin
      @(negedge clk);
      if (dut.job_valid) busy_cycles++;
      if (link_valid) sent++;
    end
    generate_on = 1'b0;
    wait_idle(5000);
    $display("  full rate: %0d flits in %0d cycles with a job queued", sent, busy_cycles);
    if (sent < busy_cycles) begin
      errors++;
      $display("  engine left bubbles at full credit");
    end
  endtask

  task automatic test_receiver_reset();
    int resets = 0;
    generate_on   = 1'b1;
    generate_rate = 60;
    for (int round = 0; round < 20; round++) begin
      free_rate = $urandom_range(20, 100);
      repeat ($urandom_range(30, 200)) @(posedge clk);
      @(negedge clk);
      rx_rst = 1'b1;
      repeat ($urandom_range(1, 5)) @(negedge clk);
      rx_rst = 1'b0;
      resets++;
    end
    generate_on = 1'b0;
    free_rate   = 100;
    wait_idle(5000);
    $display("  receiver reset %0d times in traffic", resets);
  endtask

  task automatic test_engine_reset();
    job_t job;
    int   start_flits;
    generate_on = 1'b1;
    generate_rate = 80;
    free_rate = 50;
    for (int round = 0; round < 10; round++) begin
      repeat ($urandom_range(30, 200)) @(posedge clk);
      @(negedge clk);
      rst = 1'b1;
      generate_on = 1'b0;
      repeat ($urandom_range(1, 4)) @(negedge clk);
      // Offer a job in the first cycle after reset
      job = random_job();
      job.kind = KIND_SINGLE;
      job.msg_type = `BBL_FWD_WB_ACK;
      start_flits = flits_seen;
      job_drive = job;
      job_valid = 1'b1;
      rst = 1'b0;
      @(posedge clk);
      #1;
      if (dut.queue_count != 1) begin
        errors++;
        $display("  job offered in the first cycle after reset was not taken");
      end
      wait_idle(500);
      if (flits_seen != start_flits + 1) begin
        errors++;
        $display("  first job after reset gave %0d flits", flits_seen - start_flits);
      end
      generate_on = 1'b1;
    end
    generate_on = 1'b0;
    free_rate   = 100;
    wait_idle(5000);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_fwd_engine: seed %0d", seed);
    job_valid = 1'b0;
    job_drive = random_job();
    generate_on = 1'b0;
    generate_rate = 0;
    free_rate = 100;
    flits_seen = 0;
    jobs_done = 0;
    buffered = 0;
    outstanding = 0;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    rx_rst = 1'b0;
    repeat (5) @(posedge clk);

    $display("directed jobs");
    test_directed();
    report("multicast, split and single jobs");
    if (PRED_EN != 0) begin
      $display("FwdWTfwd data by job");
      test_wtfwd_data();
      report("each FwdWTfwd carries its own job's data and poison");
    end else begin
      $display("FwdWTfwd data by job: not built without owner prediction, skipped");
    end
    $display("random jobs with back-pressure");
    test_random(10000);
    report("random jobs against the reference expansion");
    $display("full rate");
    test_full_rate();
    report("one forward per cycle at full credit");
    $display("receiver reset");
    test_receiver_reset();
    report("receiver reset in traffic");
    $display("engine reset");
    test_engine_reset();
    report("engine reset in traffic and a job right after");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_fwd_engine failed");
    end
    $finish;
  end

endmodule
