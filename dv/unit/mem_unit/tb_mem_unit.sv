// Memory unit testbench

`include "bbl_defs.vh"

module tb_mem_unit;

  localparam ADDR_W = `BBL_ADDR_W;
  localparam LINE_ADDR_W = `BBL_LINE_ADDR_W;
  localparam OFFSET_W = `BBL_OFFSET_W;
  localparam TSB_IDX_W = `BBL_TSB_IDX_W;
  localparam TSB = `BBL_TSB_ENTRIES;
  localparam WORDS = `BBL_WORDS;
  localparam WORD_W = `BBL_WORD_W;
  localparam LINE_W = `BBL_LINE_W;
  localparam HALF_W = `BBL_HALF_W;
  localparam HALF_WORDS = `BBL_HALF_WORDS;
  localparam ID_W = `BBL_AXI_ID_W;
  localparam DATA_W = `BBL_AXI_DATA_W;
  localparam USER_W = `BBL_AXI_USER_W;
  localparam READS = `BBL_AXI_READS;
  localparam SLOTS = `BBL_AXI_WRITES;
  localparam SLOT_W = $clog2(SLOTS);
  localparam POOL = 48;
  localparam longint CYCLE_LIMIT = 400000;
  localparam int DRAIN_LIMIT = 20000;

  typedef enum int {
    LINE_IDLE,
    LINE_FETCH,
    LINE_CACHED,
    LINE_EVICT
  } line_state_t;

  typedef struct {
    int line;
    int slot;
    logic [WORDS-1:0] remaining;
    int delay;
    bit fresh;
  } evict_t;

  typedef struct {
    int line;
    bit dirty;
    bit full;
  } evict_req_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  // Unit ports
  logic mem_rd_valid = 1'b0;
  logic [LINE_ADDR_W-1:0] mem_rd_addr = '0;
  logic [TSB_IDX_W-1:0] mem_rd_tsb = '0;
  logic [SLOT_W-1:0] wb_alloc_idx;
  logic s4_wb_alloc = 1'b0;
  logic [LINE_ADDR_W-1:0] s4_wb_addr = '0;
  logic s4_wb_dirty = 1'b0;
  logic victim_valid = 1'b0;
  logic [SLOT_W-1:0] victim_slot = '0;
  logic [WORDS-1:0] victim_mask = '0;
  logic [LINE_W-1:0] victim_data = '0;
  logic [WORDS-1:0] victim_poison = '0;
  logic wbd_valid = 1'b0;
  logic [SLOT_W-1:0] wbd_slot = '0;
  logic wbd_half = 1'b0;
  logic [HALF_WORDS-1:0] wbd_mask = '0;
  logic [HALF_W-1:0] wbd_data = '0;
  logic [HALF_WORDS-1:0] wbd_poison = '0;
  logic wb_ready = 1'b0;
  logic [SLOT_W-1:0] wb_ready_slot = '0;
  logic wb_slot_free;
  logic fill_valid;
  logic [TSB_IDX_W-1:0] fill_tsb;
  logic fill_half;
  logic [HALF_W-1:0] fill_data;
  logic [HALF_WORDS-1:0] fill_poison;
  logic fill_ready = 1'b0;
  logic axi_err_valid;
  logic [ADDR_W-1:0] axi_err_addr;

  // AXI
  logic [ID_W-1:0] m_axi_awid;
  logic [ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [DATA_W-1:0] m_axi_wdata;
  logic [DATA_W/8-1:0] m_axi_wstrb;
  logic [USER_W-1:0] m_axi_wuser;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [ID_W-1:0] m_axi_arid;
  logic [ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [ID_W-1:0] m_axi_rid;
  logic [DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic [USER_W-1:0] m_axi_ruser;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  bbl_mem_unit dut (
      .clk          (clk),
      .rst          (rst),
      .port_rst     (rst),
      .mem_rd_valid (mem_rd_valid),
      .mem_rd_addr  (mem_rd_addr),
      .mem_rd_tsb   (mem_rd_tsb),
      .wb_alloc_idx (wb_alloc_idx),
      .s4_wb_alloc  (s4_wb_alloc),
      .s4_wb_addr   (s4_wb_addr),
      .s4_wb_dirty  (s4_wb_dirty),
      .victim_valid (victim_valid),
      .victim_slot  (victim_slot),
      .victim_mask  (victim_mask),
      .victim_data  (victim_data),
      .victim_poison(victim_poison),
      .wbd_valid    (wbd_valid),
      .wbd_slot     (wbd_slot),
      .wbd_half     (wbd_half),
      .wbd_mask     (wbd_mask),
      .wbd_data     (wbd_data),
      .wbd_poison   (wbd_poison),
      .wb_ready     (wb_ready),
      .wb_ready_slot(wb_ready_slot),
      .wb_slot_free (wb_slot_free),
      .fill_valid   (fill_valid),
      .fill_tsb     (fill_tsb),
      .fill_half    (fill_half),
      .fill_data    (fill_data),
      .fill_poison  (fill_poison),
      .fill_ready   (fill_ready),
      .axi_err_valid(axi_err_valid),
      .axi_err_addr (axi_err_addr),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wuser  (m_axi_wuser),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_ruser  (m_axi_ruser),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  bbl_axi_mem_model u_mem (
      .clk          (clk),
      .rst          (rst),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wuser  (m_axi_wuser),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_ruser  (m_axi_ruser),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // Reference state of every line in the pool
  logic [LINE_ADDR_W-1:0] pool_addr[POOL];
  logic [LINE_W-1:0] truth_data[POOL];
  logic [WORDS-1:0] truth_poison[POOL];
  logic [WORDS-1:0] cache_poison[POOL];
  line_state_t line_state[POOL];
  bit read_error_line[POOL];

  // Model of the TSB entries and write-back slots
  bit tsb_busy[TSB];
  int tsb_line[TSB];
  bit tsb_half[TSB];
  evict_t evicts[$];
  bit slot_open[SLOTS];
  int free_slots;
  bit alloc_pending;
  int alloc_line;
  logic [WORDS-1:0] alloc_mask;

  // Knobs
  bit random_on = 0;
  int pool_active = POOL;
  int fetch_pct = 30;
  int evict_pct = 30;
  int fill_ready_pct = 80;
  int wbd_pct = 60;
  int ready_delay_max = 6;
  int full_victim_pct = 50;
  int dirty_pct = 60;

  // Directed requests and reset control
  int fetch_queue[$];
  evict_req_t evict_queue[$];
  int reset_hold = 4;
  bit fetch_after_reset = 0;
  int after_reset_line = 0;

  // Results
  longint cycle = 0;
  int errors = 0;
  int passed = 0;
  int failed = 0;
  int test_errors_start;
  int fills_start;
  int evictions_start;
  int reads_start;
  int writes_start;
  string test_name;
  int expected_errors[logic [ADDR_W-1:0]];
  int fills_checked = 0;
  int fetches_issued = 0;
  int evictions = 0;
  int slot_frees = 0;
  int error_reports = 0;

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] value;
    for (int word = 0; word < WORDS; word++) begin
      value[word*WORD_W+:WORD_W] = $urandom;
    end
    return value;
  endfunction

  function automatic logic [ADDR_W-1:0] byte_addr(int line);
    return {pool_addr[line], {OFFSET_W{1'b0}}};
  endfunction

  function automatic void error(string text);
    errors++;
    $display("[%0t] ERROR %s: %s", $time, test_name, text);
  endfunction

  function automatic int free_tsb();
    for (int entry = 0; entry < TSB; entry++) begin
      if (!tsb_busy[entry]) begin
        return entry;
      end
    end
    return -1;
  endfunction

  function automatic int lines_in(line_state_t state);
    int count = 0;
    for (int line = 0; line < POOL; line++) begin
      if (line_state[line] == state) begin
        count++;
      end
    end
    return count;
  endfunction

  // Forget everything the unit held, as its own reset does
  function automatic void clear_model();
    logic [LINE_W-1:0] data;
    logic [ WORDS-1:0] poison;
    foreach (tsb_busy[entry]) tsb_busy[entry] = 0;
    foreach (slot_open[slot]) slot_open[slot] = 0;
    evicts.delete();
    fetch_queue.delete();
    evict_queue.delete();
    expected_errors.delete();
    free_slots = SLOTS;
    alloc_pending = 0;
    for (int line = 0; line < POOL; line++) begin
      u_mem.peek(pool_addr[line], data, poison);
      truth_data[line]   = data;
      truth_poison[line] = poison;
      line_state[line]   = LINE_IDLE;
    end
  endfunction

  task automatic issue_fetch(int line);
    int entry;
    entry = free_tsb();
    tsb_busy[entry] = 1;
    tsb_line[entry] = line;
    tsb_half[entry] = 0;
    line_state[line] = LINE_FETCH;
    mem_rd_valid <= 1'b1;
    mem_rd_addr  <= pool_addr[line];
    mem_rd_tsb   <= entry[TSB_IDX_W-1:0];
    fetches_issued++;
    if (read_error_line[line]) begin
      if (expected_errors.exists(byte_addr(line))) begin
        expected_errors[byte_addr(line)]++;
      end else begin
        expected_errors[byte_addr(line)] = 1;
      end
    end
  endtask

  task automatic issue_evict(int line, bit dirty, bit full);
    logic [WORDS-1:0] mask;
    if (dirty) begin
      truth_data[line]   = random_line();
      truth_poison[line] = chance(20) ? (WORDS'(1) << ($urandom % WORDS)) : '0;
    end else begin
      truth_poison[line] = cache_poison[line];
    end
    mask = full ? {WORDS{1'b1}} : WORDS'($urandom);

    // Owners may have changed the words they return, whatever the home's dirty bit says
    for (int word = 0; word < WORDS; word++) begin
      if (!mask[word]) begin
        truth_data[line][word*WORD_W+:WORD_W] = $urandom;
      end
    end
    s4_wb_alloc <= 1'b1;
    s4_wb_addr  <= pool_addr[line];
    s4_wb_dirty <= dirty;
    alloc_pending = 1;
    alloc_line = line;
    alloc_mask = mask;
    line_state[line] = LINE_EVICT;
    free_slots--;
    evictions++;
    if (u_mem.write_error.exists(pool_addr[line]) && (dirty || !full)) begin
      if (expected_errors.exists(byte_addr(line))) begin
        expected_errors[byte_addr(line)]++;
      end else begin
        expected_errors[byte_addr(line)] = 1;
      end
    end
  endtask

  // Check one fill beat against the reference line
  task automatic check_fill();
    int entry;
    int line;
    logic [HALF_W-1:0] want_data;
    logic [HALF_WORDS-1:0] want_poison;
    entry = int'(fill_tsb);
    if (!tsb_busy[entry]) begin
      error($sformatf("fill for idle TSB entry %0d", entry));
      return;
    end
    line = tsb_line[entry];
    want_data = truth_data[line][fill_half*HALF_W+:HALF_W];
    want_poison = truth_poison[line][fill_half*HALF_WORDS+:HALF_WORDS];
    if (read_error_line[line]) begin
      want_poison = {HALF_WORDS{1'b1}};
    end
    if (fill_half != tsb_half[entry]) begin
      error($sformatf("TSB entry %0d got half %0d out of order", entry, fill_half));
    end
    if (fill_data !== want_data || fill_poison !== want_poison) begin
      error($sformatf(
            "line %h half %0d: data %h poison %h, expected %h poison %h",
            pool_addr[line],
            fill_half,
            fill_data,
            fill_poison,
            want_data,
            want_poison
            ));
    end
    fills_checked++;
    if (fill_half) begin
      tsb_busy[entry] = 0;
      line_state[line] = LINE_CACHED;
      cache_poison[line] = read_error_line[line] ? {WORDS{1'b1}} : truth_poison[line];
    end else begin
      tsb_half[entry] = 1;
    end
  endtask

  // Send the victim read of the slot opened last cycle
  task automatic send_victim();
    int slot;
    logic [LINE_W-1:0] data;
    logic [WORDS-1:0] poison;
    slot = int'(wb_alloc_idx);
    if (slot_open[slot]) begin
      error($sformatf("slot %0d allocated while still open", slot));
    end
    slot_open[slot] = 1;
    data = random_line();
    poison = WORDS'($urandom);
    for (int word = 0; word < WORDS; word++) begin
      if (alloc_mask[word]) begin
        data[word*WORD_W+:WORD_W] = truth_data[alloc_line][word*WORD_W+:WORD_W];
        poison[word] = truth_poison[alloc_line][word];
      end
    end
    victim_valid  <= 1'b1;
    victim_slot   <= slot[SLOT_W-1:0];
    victim_mask   <= alloc_mask;
    victim_data   <= data;
    victim_poison <= poison;
    evicts.push_back('{alloc_line, slot, ~alloc_mask, int'($urandom % (ready_delay_max + 1)), 1});
    alloc_pending = 0;
  endtask

  // Send some recalled words of one eviction
  task automatic send_recall();
    int candidates[$];
    int pick;
    int half;
    int line;
    logic [HALF_WORDS-1:0] bits;
    logic [HALF_WORDS-1:0] mask;
    logic [HALF_W-1:0] data;
    logic [HALF_WORDS-1:0] poison;
    foreach (evicts[index]) begin
      if (evicts[index].remaining != 0 && !evicts[index].fresh) begin
        candidates.push_back(index);
      end
    end
    if (candidates.size() == 0 || !chance(wbd_pct)) begin
      return;
    end
    pick = candidates[$urandom%candidates.size()];
    line = evicts[pick].line;
    if (evicts[pick].remaining[HALF_WORDS-1:0] == 0) begin
      half = 1;
    end else if (evicts[pick].remaining[WORDS-1:HALF_WORDS] == 0) begin
      half = 0;
    end else begin
      half = $urandom % 2;
    end
    bits = evicts[pick].remaining[half*HALF_WORDS+:HALF_WORDS];
    mask = bits & HALF_WORDS'($urandom);
    if (mask == 0) begin
      mask = bits;
    end
    data   = {8{$urandom}};
    poison = HALF_WORDS'($urandom);
    for (int word = 0; word < HALF_WORDS; word++) begin
      if (mask[word]) begin
        data[word*WORD_W+:WORD_W] = truth_data[line][(half*HALF_WORDS+word)*WORD_W+:WORD_W];
        poison[word] = truth_poison[line][half*HALF_WORDS+word];
      end
    end
    wbd_valid  <= 1'b1;
    wbd_slot   <= evicts[pick].slot[SLOT_W-1:0];
    wbd_half   <= half[0];
    wbd_mask   <= mask;
    wbd_data   <= data;
    wbd_poison <= poison;
    evicts[pick].remaining[half*HALF_WORDS+:HALF_WORDS] = bits & ~mask;
  endtask

  // Report one victim complete, a cycle after its victim words at the earliest
  task automatic send_ready();
    int candidates[$];
    int pick;
    foreach (evicts[index]) begin
      if (evicts[index].remaining == 0 && !evicts[index].fresh) begin
        if (evicts[index].delay > 0) begin
          evicts[index].delay--;
        end else begin
          candidates.push_back(index);
        end
      end
      evicts[index].fresh = 0;
    end
    if (candidates.size() == 0) begin
      return;
    end
    pick = candidates[$urandom%candidates.size()];
    wb_ready <= 1'b1;
    wb_ready_slot <= evicts[pick].slot[SLOT_W-1:0];
    slot_open[evicts[pick].slot]  = 0;
    line_state[evicts[pick].line] = LINE_IDLE;
    evicts.delete(pick);
  endtask

  task automatic choose_fetch();
    int line;
    line = -1;
    if (free_tsb() < 0) begin
      return;
    end
    if (fetch_queue.size() > 0) begin
      if (line_state[fetch_queue[0]] == LINE_IDLE) begin
        line = fetch_queue.pop_front();
      end
    end else if (random_on && chance(fetch_pct)) begin
      for (int attempt = 0; attempt < 4 && line < 0; attempt++) begin
        int candidate;
        candidate = $urandom % pool_active;
        if (line_state[candidate] == LINE_IDLE && !read_error_line[candidate]) begin
          line = candidate;
        end
      end
    end
    if (line >= 0) begin
      issue_fetch(line);
    end
  endtask

  task automatic choose_evict();
    int line;
    bit dirty;
    bit full;
    line = -1;
    if (free_slots == 0 || alloc_pending) begin
      return;
    end
    if (evict_queue.size() > 0) begin
      if (line_state[evict_queue[0].line] == LINE_CACHED) begin
        line  = evict_queue[0].line;
        dirty = evict_queue[0].dirty;
        full  = evict_queue[0].full;
        void'(evict_queue.pop_front());
      end
    end else if (random_on && chance(evict_pct)) begin
      for (int attempt = 0; attempt < 4 && line < 0; attempt++) begin
        int candidate;
        candidate = $urandom % pool_active;
        if (line_state[candidate] == LINE_CACHED) begin
          line = candidate;
        end
      end
      dirty = chance(dirty_pct);
      full  = chance(full_victim_pct);
    end
    if (line >= 0) begin
      issue_evict(line, dirty, full);
    end
  endtask

  // Model of the TSB and data path, one step per cycle
  always @(posedge clk) begin
    bit release_now;
    cycle++;
    if (cycle > CYCLE_LIMIT) begin
      $display("watchdog: %0d cycles, test %s hung", cycle, test_name);
      $fatal(1, "watchdog expired");
    end

    mem_rd_valid <= 1'b0;
    s4_wb_alloc  <= 1'b0;
    victim_valid <= 1'b0;
    wbd_valid    <= 1'b0;
    wb_ready     <= 1'b0;

    release_now = 0;
    if (reset_hold > 0) begin
      rst <= 1'b1;
      reset_hold--;
    end else if (rst) begin
      rst <= 1'b0;
      release_now = 1;
    end

    // Drive a fetch into the first cycle after reset
    if (rst) begin
      clear_model();
      if (release_now && fetch_after_reset) begin
        issue_fetch(after_reset_line);
        fetch_after_reset = 0;
      end
    end else begin
      if (fill_valid && fill_ready) begin
        check_fill();
      end
      if (s4_wb_alloc) begin
        send_victim();
      end
      send_recall();
      send_ready();
      if (wb_slot_free) begin
        free_slots++;
        slot_frees++;
        if (free_slots > SLOTS) begin
          error("more slots freed than allocated");
        end
      end
      if (axi_err_valid) begin
        error_reports++;
        if (expected_errors.exists(axi_err_addr) && expected_errors[axi_err_addr] > 0) begin
          expected_errors[axi_err_addr]--;
        end else begin
          error($sformatf("unexpected memory error report for %h", axi_err_addr));
        end
      end
      choose_fetch();
      choose_evict();
    end
    fill_ready <= chance(fill_ready_pct);
  end

  // Sequencing helpers, all on the falling edge
  function automatic bit quiet();
    for (int entry = 0; entry < TSB; entry++) begin
      if (tsb_busy[entry]) begin
        return 0;
      end
    end
    return evicts.size() == 0 && free_slots == SLOTS && !alloc_pending &&
        fetch_queue.size() == 0 && evict_queue.size() == 0 && u_mem.idle();
  endfunction

  task automatic drain();
    int waited;
    random_on = 0;
    waited = 0;
    while (!quiet()) begin
      @(negedge clk);
      waited++;
      if (waited > DRAIN_LIMIT) begin
        error($sformatf(
              "did not drain: %0d evictions open, %0d free slots, memory idle %0d",
              evicts.size(),
              free_slots,
              u_mem.idle()
              ));
        $fatal(1, "drain timeout");
      end
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic wait_state(int line, line_state_t state);
    int waited;
    waited = 0;
    while (line_state[line] != state) begin
      @(negedge clk);
      waited++;
      if (waited > DRAIN_LIMIT) begin
        error($sformatf("line %0d never reached state %0d", line, state));
        $fatal(1, "wait timeout");
      end
    end
  endtask

  task automatic run_cycles(int count);
    random_on = 1;
    for (int step = 0; step < count; step++) begin
      @(negedge clk);
      if (step % 2000 == 1999) begin
        $display("  %s: %0d cycles, %0d fills checked", test_name, step + 1, fills_checked);
      end
    end
    random_on = 0;
  endtask

  task automatic start_test(string name);
    test_name = name;
    test_errors_start = errors + u_mem.violations;
    fills_start = fills_checked;
    evictions_start = evictions;
    reads_start = u_mem.reads_accepted;
    writes_start = u_mem.writes_done;
    $display("test %s: start", name);
  endtask

  task automatic finish_test();
    int count;
    foreach (expected_errors[addr]) begin
      if (expected_errors[addr] != 0) begin
        error($sformatf("%0d memory error reports missing for %h", expected_errors[addr], addr));
      end
    end
    expected_errors.delete();
    count = errors + u_mem.violations - test_errors_start;
    if (count == 0) begin
      passed++;
      $display("test %s: pass (%0d fill beats, %0d evictions, %0d reads, %0d writes)", test_name,
               fills_checked - fills_start, evictions - evictions_start,
               u_mem.reads_accepted - reads_start, u_mem.writes_done - writes_start);
    end else begin
      failed++;
      $display("test %s: FAIL (%0d errors)", test_name, count);
    end
  endtask

  task automatic set_memory_speed(int ready_pct, int valid_pct, int read_min, int read_max,
                                  int write_min, int write_max);
    u_mem.ar_ready_pct  = ready_pct;
    u_mem.aw_ready_pct  = ready_pct;
    u_mem.w_ready_pct   = ready_pct;
    u_mem.r_valid_pct   = valid_pct;
    u_mem.b_valid_pct   = valid_pct;
    u_mem.read_lat_min  = read_min;
    u_mem.read_lat_max  = read_max;
    u_mem.write_lat_min = write_min;
    u_mem.write_lat_max = write_max;
  endtask

  task automatic restore_knobs();
    set_memory_speed(70, 80, 4, 40, 4, 40);
    u_mem.hold_reads = 0;
    pool_active = POOL;
    fetch_pct = 30;
    evict_pct = 30;
    fill_ready_pct = 80;
    wbd_pct = 60;
    full_victim_pct = 50;
    dirty_pct = 60;
  endtask

  function automatic int idle_line(int from);
    for (int line = from; line < POOL; line++) begin
      if (line_state[line] == LINE_IDLE && !read_error_line[line]) begin
        return line;
      end
    end
    return -1;
  endfunction

  function automatic int reads_of(int line);
    return u_mem.reads_by_line.exists(pool_addr[line]) ? u_mem.reads_by_line[pool_addr[line]] : 0;
  endfunction

  // Write back every cached line so that directed tests start from memory
  task automatic flush_lines();
    for (int line = 0; line < POOL; line++) begin
      if (line_state[line] == LINE_CACHED) begin
        evict_queue.push_back('{line, chance(50), chance(50)});
      end
    end
    drain();
  endtask

  // Tests
  task automatic test_random(string name, int cycles);
    start_test(name);
    run_cycles(cycles);
    drain();
    finish_test();
    restore_knobs();
  endtask

  task automatic test_fill_from_slot();
    int line;
    int reads_before;
    start_test("fill_from_slot");
    flush_lines();
    set_memory_speed(70, 80, 4, 20, 300, 300);
    line = idle_line(0);
    fetch_queue.push_back(line);
    wait_state(line, LINE_CACHED);
    reads_before = reads_of(line);
    evict_queue.push_back('{line, 1, 1});
    wait_state(line, LINE_EVICT);
    wait_state(line, LINE_IDLE);
    fetch_queue.push_back(line);
    wait_state(line, LINE_CACHED);
    if (!(u_mem.writes_pending.exists(
            pool_addr[line]
        ) && u_mem.writes_pending[pool_addr[line]] > 0)) begin
      error("write-back finished before the fetch, so the slot was not exercised");
    end
    if (reads_of(line) != reads_before) begin
      error("fetch of a line held in a write-back slot went to memory");
    end
    drain();
    finish_test();
    restore_knobs();
  endtask

  task automatic test_repeated_eviction();
    int line;
    int reads_before;
    start_test("repeated_eviction");
    flush_lines();
    set_memory_speed(70, 80, 4, 20, 200, 260);
    line = idle_line(0);
    reads_before = reads_of(line);
    fetch_queue.push_back(line);
    wait_state(line, LINE_CACHED);
    for (int round = 0; round < 3; round++) begin
      evict_queue.push_back('{line, 1, round != 1});
      wait_state(line, LINE_EVICT);
      wait_state(line, LINE_IDLE);
      fetch_queue.push_back(line);
      wait_state(line, LINE_CACHED);
    end
    evict_queue.push_back('{line, 0, 1});
    wait_state(line, LINE_IDLE);
    drain();
    fetch_queue.push_back(line);
    wait_state(line, LINE_CACHED);
    drain();
    if (reads_of(line) != reads_before + 2) begin
      error($sformatf("expected 2 memory reads of the line, saw %0d", reads_of(line) - reads_before
            ));
    end
    finish_test();
    restore_knobs();
  endtask

  task automatic test_tracker_full();
    int lines[$];
    int line;
    int accepted_before;
    start_test("tracker_full");
    flush_lines();
    u_mem.hold_reads = 1;
    u_mem.reads_out_max = 0;
    accepted_before = u_mem.reads_accepted;
    line = 0;
    while (lines.size() < READS + 4) begin
      line = idle_line(line);
      lines.push_back(line);
      fetch_queue.push_back(line);
      line++;
    end
    repeat (200) @(negedge clk);
    if (u_mem.reads_out != READS || u_mem.reads_accepted - accepted_before != READS) begin
      error($sformatf(
            "%0d reads outstanding with the tracker full, expected %0d", u_mem.reads_out, READS));
    end
    if (m_axi_arvalid) begin
      error("read address offered with every tracker entry busy");
    end
    u_mem.hold_reads = 0;
    foreach (lines[index]) wait_state(lines[index], LINE_CACHED);
    if (u_mem.reads_out_max != READS) begin
      error($sformatf("peak of %0d reads outstanding", u_mem.reads_out_max));
    end
    drain();
    finish_test();
    restore_knobs();
  endtask

  task automatic test_read_error();
    int lines[$];
    int line;
    start_test("read_error");
    flush_lines();
    line = 0;
    for (int index = 0; index < 8; index++) begin
      line = idle_line(line);
      lines.push_back(line);
      if (index < 4) begin
        read_error_line[line] = 1;
        u_mem.read_error[pool_addr[line]] = (index % 2) + 1;
      end
      line++;
    end
    foreach (lines[index]) fetch_queue.push_back(lines[index]);
    foreach (lines[index]) wait_state(lines[index], LINE_CACHED);
    drain();
    finish_test();
    // Drop the poisoned copies
    foreach (lines[index]) begin
      if (read_error_line[lines[index]]) begin
        u_mem.read_error.delete(pool_addr[lines[index]]);
        read_error_line[lines[index]] = 0;
        line_state[lines[index]] = LINE_IDLE;
      end
    end
  endtask

  task automatic test_write_error();
    int line;
    logic [LINE_W-1:0] data;
    logic [WORDS-1:0] poison;
    start_test("write_error");
    flush_lines();
    line = idle_line(0);
    u_mem.write_error[pool_addr[line]] = 1;
    fetch_queue.push_back(line);
    wait_state(line, LINE_CACHED);
    evict_queue.push_back('{line, 1, 1});
    wait_state(line, LINE_EVICT);
    wait_state(line, LINE_IDLE);
    drain();
    u_mem.write_error.delete(pool_addr[line]);
    // The failed write left the old line in memory
    u_mem.peek(pool_addr[line], data, poison);
    truth_data[line]   = data;
    truth_poison[line] = poison;
    fetch_queue.push_back(line);
    wait_state(line, LINE_CACHED);
    drain();
    finish_test();
  endtask

  task automatic test_reset_in_traffic();
    int line;
    start_test("reset_in_traffic");
    run_cycles(600);
    random_on = 1;
    repeat ($urandom % 50) @(negedge clk);
    random_on = 0;
    after_reset_line = $urandom % POOL;
    fetch_after_reset = 1;
    reset_hold = 3;
    @(negedge clk);
    while (rst) @(negedge clk);
    line = after_reset_line;
    if (line_state[line] != LINE_FETCH) begin
      error("fetch in the first cycle after reset was not issued");
    end
    wait_state(line, LINE_CACHED);
    $display("  %s: fetch in the first cycle after reset filled", test_name);
    run_cycles(1000);
    drain();
    finish_test();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $display("tb_mem_unit: seed %0d", seed);
    void'($urandom(seed));

    // Pick distinct lines
    for (int line = 0; line < POOL; line++) begin
      bit fresh;
      do begin
        pool_addr[line] = {$urandom, $urandom} & {LINE_ADDR_W{1'b1}};
        fresh = 1;
        for (int other = 0; other < line; other++) begin
          if (pool_addr[other] == pool_addr[line]) begin
            fresh = 0;
          end
        end
      end while (!fresh);
      read_error_line[line] = 0;
    end
    restore_knobs();
    while (rst) @(negedge clk);
    @(negedge clk);

    test_random("random_traffic", 4000);

    set_memory_speed(25, 40, 4, 60, 4, 60);
    fill_ready_pct = 30;
    test_random("random_backpressure", 4000);

    pool_active = 5;
    set_memory_speed(70, 80, 4, 40, 80, 300);
    test_random("random_hot_lines", 4000);

    set_memory_speed(90, 90, 30, 80, 4, 20);
    fetch_pct = 80;
    evict_pct = 10;
    fill_ready_pct = 95;
    test_random("random_many_reads", 3000);

    test_fill_from_slot();
    test_repeated_eviction();
    test_tracker_full();
    test_read_error();
    test_write_error();
    test_reset_in_traffic();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_mem_unit failed");
    end
    $finish;
  end

endmodule
