// Directed cases for rare home decisions

// Watch RspS to the CPUs and home FwdWTfwd to the accelerators
longint rsp_s_cycle[4];
int home_wtfwd_to[AGENTS];
int tsb_status_max[SLICES];
err_log_t err_entry;

always @(posedge clk) begin
  for (int a = 0; a < 4; a++) begin
    if (agent_rsp_valid[a]) begin
      automatic hdr_t hdr = unpack_hdr(agent_rsp_flit[a*HALF_W+:`BBL_HDR_W]);
      if (hdr.mtype == `BBL_RSP_S && hdr.half == 1) rsp_s_cycle[a] = cycle;
    end
  end
  for (int a = FIRST_ACC; a < AGENTS; a++) begin
    if (agent_fwd_valid[a]) begin
      automatic hdr_t hdr = unpack_hdr(agent_fwd_flit[a*HALF_W+:`BBL_HDR_W]);
      if (hdr.mtype == `BBL_FWD_WTFWD && int'(hdr.src) >= AGENTS &&
          (hdr.half == 0 || hdr.mask[7:0] == 0))
        home_wtfwd_to[a]++;
    end
  end
end

// Start a walk and wait for it apart, so that traffic can run between
task automatic walk_start(logic [1:0] op, int s, laddr_t first, laddr_t last);
  logic [39:0] base = byte_addr(first, 0);
  logic [39:0] final_byte = byte_addr(last, 15);
  u_llc_apb.write(`BBL_REG_MAINT_BASE_L, base[31:0]);
  u_llc_apb.write(`BBL_REG_MAINT_BASE_H, {24'b0, base[39:32]});
  u_llc_apb.write(`BBL_REG_MAINT_LAST_L, final_byte[31:0]);
  u_llc_apb.write(`BBL_REG_MAINT_LAST_H, {24'b0, final_byte[39:32]});
  u_llc_apb.write(`BBL_REG_MAINT_CMD, {24'b0, 4'(1 << s), 2'b0, op});
  note($sformatf("%s walk of slice %0d from %h to %h started",
                 op == `BBL_MAINT_FLUSH ? "FLUSH" : "INVALIDATE", s, base, final_byte));
endtask

task automatic walk_status(int s, output bit busy, output bit done);
  logic [31:0] status;
  u_llc_apb.read(`BBL_REG_MAINT_STATUS, status);
  busy = status[s];
  done = status[4+s];
endtask

task automatic walk_wait(int s, int limit);
  bit busy;
  bit done;
  longint start = cycle;
  do begin
    repeat (16) @(posedge clk);
    walk_status(s, busy, done);
  end while (!done && cycle - start < limit);
  note($sformatf("walk of slice %0d DONE after %0d cycles", s, cycle - start));
  check(done && !busy, $sformatf("walk of slice %0d: BUSY %0d DONE %0d after %0d cycles", s, busy,
                                 done, cycle - start));
  u_llc_apb.write(slice_reg(s, `BBL_SREG_IRQ_CAUSE), 32'(1 << `BBL_IRQ_MAINT_DONE));
endtask

task automatic read_tsb_status(int s, output int used);
  logic [31:0] value;
  u_llc_apb.read(slice_reg(s, `BBL_SREG_STATUS), value);
  used = int'(value[5:0]);
  if (used > tsb_status_max[s]) tsb_status_max[s] = used;
endtask

// Hold or release the responses of one agent to one slice
function automatic void hold_answers(int agent, int s, bit hold);
  u_noc.u_rsp.hold_pair[AGENTS+s][2*SLICES+agent] = hold;
endfunction

function automatic void set_memory_latency(int cycles);
  knob_axi_lat_min = cycles;
  knob_axi_lat_max = cycles;
endfunction

// Write a whole line from one compute unit in one write-through
function automatic void write_whole_line(int agent, laddr_t line, bit forwarded);
  note_used(line);
  for (int w = 0; w < 16; w++)
    add_store(agent, byte_addr(line, w), 32'(rng_next(prog_rng)),
              (forwarded && w == 15) ? VAR_WTFWD : VAR_COALESCE);
endfunction

function automatic void check_owners(laddr_t line, int expected[16], string when);
  for (int w = 0; w < 16; w++)
    check(bbl_ref_pkg::owner_of({line, 4'(w)}) == expected[w], $sformatf(
          "%s: word %0d of line %h is owned by %0d, expected %0d", when, w, line,
          bbl_ref_pkg::owner_of({line, 4'(w)}), expected[w]));
endfunction

// Run the programs as one round, leaving the quiet wait to the caller
task automatic run_round_programs();
  int mask = 0;
  for (int a = 0; a < AGENTS; a++) if (prog[a].size() != 0) mask[a] = 1'b1;
  set_active(mask);
  add_phase_end(0);
  for (int a = 0; a < AGENTS; a++) if (agent_active[a]) add(a, make_op(OP_END));
  run_programs();
endtask

// Compare the exactly counted events of every slice
task automatic check_all_exact_counters(string when);
  void'(bbl_ref_pkg::settle_counts());
  for (int s = 0; s < SLICES; s++) check_exact_counters(s, when);
endtask

// Every atomic operation at both sizes on old values poisoned by a failed fill
task automatic test_amo_poison_ops();
  laddr_t lines[3];
  logic [31:0] info;
  logic [31:0] cause;
  logic [31:0] addr_lo;
  longint ue_before;
  int answers_before;
  logic [63:0] operands[9] = '{
      64'h1234_5678_9ABC_DEF0, 64'h0000_0001_0000_0001, 64'hFFFF_0000_FFFF_0000,
      64'h0F0F_0F0F_0F0F_0F0F, 64'hAAAA_AAAA_5555_5555, 64'h8000_0000_8000_0000,
      64'h7FFF_FFFF_7FFF_FFFF, 64'h0000_0000_0000_0000, 64'hFFFF_FFFF_FFFF_FFFF
  };
  knob_home_atomics = 1;
  quiet_noc();
  hold_l2_lines();
  read_count(2, `BBL_SREG_UE_COUNT, ue_before);

  // Fill three lines with one beat failing: words 0 to 7, 8 to 15, 0 to 7
  for (int k = 0; k < 3; k++) begin
    lines[k] = make_line(2, 20 + k, 4700);
    axi_read_error[lines[k]] = (k == 1) ? 2 : 1;
    for (int w = 0; w < 16; w++)
      if ((w < 8) == (k != 1)) bbl_ref_pkg::expect_poison[{lines[k], 4'(w)}] = 1;
    load_words(4 + k, lines[k], 16'h0001, VAR_FULL);
  end
  run_round();
  axi_read_error.delete();
  answers_before = rsp_wtdata_count[2];

  // Run one-word atomics of every operation, each on a poisoned word
  for (int code = 0; code < 9; code++) begin
    laddr_t line = (code < 8) ? lines[0] : lines[1];
    int word = (code < 8) ? code : 8;
    add_amo(4 + code % 8, byte_addr(line, word), 4'(code), operands[code]);
  end
  run_round();

  // Run 64-bit atomics of every operation, each on a poisoned pair
  for (int code = 0; code < 9; code++) begin
    laddr_t line = (code < 4) ? lines[0] : (code < 8) ? lines[1] : lines[2];
    int word = (code < 4) ? 2 * code : (code < 8) ? 8 + 2 * (code - 4) : 0;
    add_amo(4 + code % 8, byte_addr(line, word), 4'(code), operands[code], 1);
  end
  run_round();

  // Write a clean word beside a poisoned one; a 64-bit atomic over both writes neither
  add_store(9, byte_addr(lines[0], 7), 32'h5A5A_0007);
  add_store(10, byte_addr(lines[2], 3), 32'h5A5A_0003);
  run_round();
  add_amo(9, byte_addr(lines[0], 6), `BBL_AMO_MINU, 64'h0, 1);
  add_amo(10, byte_addr(lines[2], 2), `BBL_AMO_XOR, 64'hFFFF_FFFF_FFFF_FFFF, 1);
  add_amo(11, byte_addr(lines[0], 8), `BBL_AMO_OR, 64'h0000_0100);
  run_round();

  // Read every word back with ReqV and ReqS
  for (int k = 0; k < 3; k++) begin
    load_words(5 + k, lines[k], 16'hFFFF);
    add_load(8 + k, byte_addr(lines[k], 4), VAR_SHARED);
  end
  run_round();

  // Check the answers and the log of the failed fills
  note($sformatf("RspWTdata from slice 2: %0d", rsp_wtdata_count[2] - answers_before));
  check(rsp_wtdata_count[2] - answers_before == 21, $sformatf(
        "slice 2 sent %0d RspWTdata for 21 atomics", rsp_wtdata_count[2] - answers_before));
  u_llc_apb.read(slice_reg(2, `BBL_SREG_ERR_INFO), info);
  u_llc_apb.read(slice_reg(2, `BBL_SREG_ERR_ADDR_LO), addr_lo);
  u_llc_apb.read(slice_reg(2, `BBL_SREG_IRQ_CAUSE), cause);
  note($sformatf("slice 2 ERR_INFO %h ERR_ADDR_LO %h IRQ_CAUSE %h", info, addr_lo, cause));
  check(info[0] && info[3:2] == 2'd3 && info[4] && !info[5], $sformatf(
        "slice 2 ERR_INFO %h after three failed fills", info));
  check(info[1], $sformatf("slice 2 ERR_INFO %h without OVERFLOW after three failed fills", info));
  check(addr_lo[31:6] == 26'(lines[0]) || addr_lo[31:6] == 26'(lines[1]) ||
            addr_lo[31:6] == 26'(lines[2]), $sformatf(
        "slice 2 ERR_ADDR_LO %h names none of the failed lines", addr_lo));
  check(cause[4:0] == 5'b01000, $sformatf("slice 2 IRQ_CAUSE %h, expected AXI only", cause));
  read_err_log(2, err_entry);
  check(longint'(err_entry.ue) == ue_before, $sformatf(
        "slice 2 UE_COUNT went from %0d to %0d on AXI errors", ue_before, err_entry.ue));
  clear_errors(2);
  check_all_exact_counters("after the poisoned atomics");
endtask

// ReqO and ReqWTfwd over the words of two and three owners, and whole-line write-throughs
task automatic test_owner_split();
  laddr_t three[4];
  laddr_t two[4];
  laddr_t plain[2];
  int owners_three[16];
  int owners_two[16];
  int taken[16];
  int forwards_before[AGENTS];
  int acc_wtfwd_before;
  quiet_noc();
  hold_l2_lines();
  acc_config = '{
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O)
  };
  configure_accs();
  for (int w = 0; w < 16; w++) begin
    owners_three[w] = (w < 12) ? 12 + w / 4 : -1;
    owners_two[w] = 12 + w / 8;
    taken[w] = (w < 12) ? 15 : -1;
  end
  for (int k = 0; k < 4; k++) begin
    three[k] = make_line(k, 24 + k, 4800);
    two[k] = make_line(k, 28 + k, 4800);
  end
  plain[0] = make_line(1, 33, 4800);
  plain[1] = make_line(2, 34, 4800);

  // Give four lines to ACC12, ACC13 and ACC14 and four more to ACC12 and ACC13
  for (int k = 0; k < 4; k++) begin
    store_words(12, three[k], 16'h000F);
    store_words(13, three[k], 16'h00F0);
    store_words(14, three[k], 16'h0F00);
    store_words(12, two[k], 16'h00FF);
    store_words(13, two[k], 16'hFF00);
  end
  run_round();
  for (int k = 0; k < 4; k++) begin
    check_owners(three[k], owners_three, "three owners");
    check_owners(two[k], owners_two, "two owners");
  end
  for (int a = 0; a < AGENTS; a++) forwards_before[a] = bbl_ref_pkg::got_count[a][`BBL_FWD_REQ_O];

  // Send ReqO from ACC15 and ReqWTfwd from compute units over three and two owners
  store_words(15, three[0], 16'h0FFF);
  store_words(15, two[0], 16'hFFFF);
  write_whole_line(4, three[1], 1);
  write_whole_line(5, two[1], 1);
  write_whole_line(6, plain[0], 0);
  run_round();
  check_owners(three[0], taken, "after ReqO from ACC15");
  for (int w = 0; w < 16; w++) taken[w] = 15;
  check_owners(two[0], taken, "after ReqO from ACC15");
  check_owners(three[1], owners_three, "after ReqWTfwd from CU4");
  check_owners(two[1], owners_two, "after ReqWTfwd from CU5");
  for (int a = 12; a < 15; a++)
    require_event($sformatf("FwdReqO to ACC%0d", a), bbl_ref_pkg::got_count[a][`BBL_FWD_REQ_O] -
                  forwards_before[a]);
  for (int a = 12; a < 15; a++)
    require_event($sformatf("FwdWTfwd from the home to ACC%0d", a), home_wtfwd_to[a]);

  // Write whole lines through from ACC15, forwarded and plain
  acc_wtfwd_before = sent_by(15, 15, `BBL_REQ_WTFWD);
  acc_write(3, `BBL_ACC_REG_CONFIG, acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WTFWD));
  store_words(15, three[2], 16'hFFFF);
  store_words(15, two[2], 16'hFFFF);
  run_round();
  acc_write(3, `BBL_ACC_REG_CONFIG, acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT));
  store_words(15, plain[1], 16'hFFFF);
  run_round();
  check_owners(three[2], owners_three, "after ReqWTfwd from ACC15");
  check_owners(two[2], owners_two, "after ReqWTfwd from ACC15");
  require_event("ReqWTfwd from ACC15", sent_by(15, 15, `BBL_REQ_WTFWD) - acc_wtfwd_before);
  require_sent(15, 15, `BBL_REQ_WT);

  // Read every word back from the owners and the home
  for (int k = 0; k < 4; k++) begin
    load_words(4 + k, three[k], 16'hFFFF);
    load_words(8 + k, two[k], 16'hFFFF);
    load_words(k, three[k], 16'hFFFF);
  end
  load_words(12, plain[0], 16'hFFFF);
  load_words(13, plain[1], 16'hFFFF);
  run_round();
  require_event("forwarded writes applied by ACC12 to ACC14", sent_by(12, 14, `BBL_RSP_WT));
  check_all_exact_counters("after the split forwards");
endtask

// Walks that meet lines held by TSB entries
task automatic test_walk_held();
  int s = 1;
  quiet_noc();
  hold_l2_lines();

  // Hold the invalidation ack of a Shared line while a walk reaches it
  for (int round = 0; round < 2; round++) begin
    logic [1:0] op = (round == 0) ? `BBL_MAINT_FLUSH : `BBL_MAINT_INVALIDATE;
    laddr_t line = make_line(s, 20 + round, 4900);
    logic [31:0] value = 32'(rng_next(prog_rng));
    int invalidations = bbl_ref_pkg::got_count[1][`BBL_FWD_INV];
    line_t memory;
    note_used(line);
    add_load(1, byte_addr(line, 2));
    add_load(5, byte_addr(line, 3), VAR_SHARED);
    run_round();
    hold_answers(1, s, 1);
    add_store(4, byte_addr(line, 0), value);
    fork
      run_round();
      begin
        bit busy;
        bit done;
        int waited = 0;
        while (bbl_ref_pkg::got_count[1][`BBL_FWD_INV] == invalidations && waited < 2000) begin
          @(posedge clk);
          waited++;
        end
        check(waited < 2000, "CPU1 got no FwdInv for the write to its Shared line");
        walk_start(op, s, line, line);
        repeat (400) @(posedge clk);
        walk_status(s, busy, done);
        note($sformatf("round %0d: 400 cycles into the walk with the ack held: BUSY %0d DONE %0d",
                       round, busy, done));
        check(busy && !done, "the walk ended while the line was held for an invalidation ack");
        check(open_track(4, line, 16'h0001, `BBL_REQ_WT), "the write ended while its ack was held");
        hold_answers(1, s, 0);
        walk_wait(s, 20000);
      end
    join

    // Check that the walk wrote the line after the write made it dirty
    memory = ddr_read(line);
    check(memory[31:0] == value, $sformatf(
          "round %0d: memory word 0 of line %h holds %h after the walk, expected %h", round, line,
          memory[31:0], value));
  end

  // Walk over a way held by a slow miss, the victim dirty or clean
  for (int round = 0; round < 4; round++) begin
    logic [1:0] op = (round < 2) ? `BBL_MAINT_FLUSH : `BBL_MAINT_INVALIDATE;
    bit dirty = round % 2 == 0;
    int way = 3 + round;
    laddr_t victim = make_line(s, 30 + round, 4910);
    laddr_t incoming = make_line(s, 30 + round, 4911);
    longint requests;
    set_class_ways(1, 16'(1 << way));
    if (dirty) store_words(6, victim, 16'h0003);
    else load_words(6, victim, 16'h0003);
    run_round();
    requests = bbl_ref_pkg::slice_req_count[s];
    set_memory_latency(900);
    load_words(7, incoming, 16'h0010);
    fork
      run_round();
      begin
        bit busy;
        bit done;
        wait (bbl_ref_pkg::slice_req_count[s] > requests);
        repeat (40) @(posedge clk);
        walk_start(op, s, victim, incoming);
        repeat (400) @(posedge clk);
        walk_status(s, busy, done);
        note($sformatf("round %0d (%s victim): 400 cycles into the walk during the fill: BUSY %0d DONE %0d",
                       round, dirty ? "dirty" : "clean", busy, done));
        walk_wait(s, 20000);
      end
    join
    set_memory_latency(20);
    set_class_ways(1, 16'hFFFF);
  end

  // Keep a dirty line busy with atomics from every compute unit while two walks pass
  begin
    laddr_t busy_line = make_line(s, 50, 4920);
    int sent = sent_by(4, 11, `BBL_REQ_WTDATA);
    knob_home_atomics = 1;
    note_used(busy_line);
    for (int w = 0; w < 4; w++) bbl_ref_pkg::mark_counter(byte_addr(busy_line, w));
    store_words(8, busy_line, 16'h00F0);
    run_round();
    for (int a = 4; a < 12; a++)
      for (int k = 0; k < 12; k++) add_count(a, byte_addr(busy_line, (a + k) % 4));
    fork
      run_round();
      begin
        while (sent_by(4, 11, `BBL_REQ_WTDATA) < sent + 16) @(posedge clk);
        walk_start(`BBL_MAINT_FLUSH, s, busy_line, busy_line);
        walk_wait(s, 20000);
        walk_start(`BBL_MAINT_INVALIDATE, s, busy_line, busy_line);
        walk_wait(s, 20000);
        note($sformatf("walks done after %0d of 96 atomics were sent",
                       sent_by(4, 11, `BBL_REQ_WTDATA) - sent));
      end
    join
    load_words(9, busy_line, 16'hFFFF);
    run_round();
  end
  check_all_exact_counters("after the walks");
endtask

// Make the directory entry of a line uncorrectable with the ReqS that writes it, then read it
task automatic make_fatal(laddr_t line, int way, int dir_bit);
  int s = home_of(line);
  place_line(4, line, way);
  arm_injection(s, `BBL_ARRAY_DIR, 1, dir_bit, 0);
  add_load(5, byte_addr(line, 3), VAR_SHARED);
  run_round();
  check_injection_used("directory entry");
  for (int w = 0; w < 16; w++) bbl_ref_pkg::expect_poison[{line, 4'(w)}] = 1;
  load_words(6, line, 16'hFFFF);
  run_round();
  check_err_log("uncorrectable directory entry", s, `BBL_ARRAY_DIR, -1, 1, line, -1, way,
                dir_syndrome(dir_bit, 1), err_entry);
  clear_errors(s);
endtask

// Walks over a line whose directory entry is uncorrectable
task automatic test_walk_fatal();
  int s = 1;
  laddr_t line = make_line(s, 40, 5000);
  int dir_bit = build_acc ? 1 : dir_entry_bits() + dir_check_bits() - 2;
  longint writes_before;
  bit traffic_done;
  int walks = 0;
  quiet_noc();
  hold_l2_lines();
  knob_home_atomics = 1;
  knob_wtfwd = 1;

  make_fatal(line, 4, dir_bit);

  // Flush the quiet fatal line, which must stay fatal
  writes_before = axi_writes(s);
  walk_start(`BBL_MAINT_FLUSH, s, line, line);
  walk_wait(s, 20000);
  note($sformatf("FLUSH of the fatal line: %0d line writes to memory", axi_writes(s) -
                                                                          writes_before));
  load_words(7, line, 16'hFFFF);
  add_load(8, byte_addr(line, 9), VAR_SHARED);
  run_round();

  // Repeat FLUSH walks while compute units send atomics and write-throughs
  for (int a = 4; a < 12; a++) begin
    for (int k = 0; k < 6; k++) begin
      add_amo(a, byte_addr(line, a - 4), 4'((a + k) % 9), 64'(rng_next(prog_rng)));
      add_store(a, byte_addr(line, 8 + a - 4), 32'(rng_next(prog_rng)), (a % 2 == 0) ? VAR_WTFWD :
                VAR_PLAIN);
      if (k % 2 == 1) add_load(a, byte_addr(line, a - 4), VAR_SHARED);
    end
  end
  traffic_done = 0;
  fork
    begin
      run_round_programs();
      traffic_done = 1;
    end
    while (!traffic_done) begin
      walk_start(`BBL_MAINT_FLUSH, s, line, line);
      walk_wait(s, 20000);
      walks++;
    end
  join
  wait_quiet();
  note($sformatf("%0d FLUSH walks ran beside the traffic on the fatal line", walks));

  // Read every word poisoned, since writes to the fatal line are dropped
  for (int w = 0; w < 16; w++) bbl_ref_pkg::expect_poison[{line, 4'(w)}] = 1;
  load_words(9, line, 16'hFFFF);
  run_round();
  read_err_log(s, err_entry);
  note($sformatf("after the traffic: %s", err_log_text(s, err_entry)));
  clear_errors(s);

  // Invalidate two fatal lines while atomics arrive. A fill after the drop fails in both
  // beats, so every old value returns poisoned whichever pass comes first.
  for (int attempt = 0; attempt < 2; attempt++) begin
    laddr_t target = (attempt == 0) ? line : make_line(s, 42, 5000);
    if (attempt != 0) make_fatal(target, 5, dir_bit);
    axi_read_error[target] = 3;
    for (int a = 4; a < 12; a++)
      for (int k = 0; k < 6; k++)
        add_amo(a, byte_addr(target, a - 4), 4'((a + k) % 9), 64'(rng_next(prog_rng)));
    fork
      run_round();
      begin
        repeat (20 + 80 * attempt) @(posedge clk);
        walk_start(`BBL_MAINT_INVALIDATE, s, target, target);
        walk_wait(s, 20000);
      end
    join
    axi_read_error.delete();

    // Write the line whole and read it back clean
    for (int w = 0; w < 16; w++) bbl_ref_pkg::expect_poison.delete({target, 4'(w)});
    write_whole_line(10, target, 0);
    run_round();
    load_words(11, target, 16'hFFFF);
    load_words(2, target, 16'hFFFF);
    run_round();
    clear_errors(s);
  end
  check_all_exact_counters("after the walks over the fatal line");
endtask

// Class quotas at every TSB occupancy
task automatic test_tsb_quota();
  laddr_t held_line = make_line(2, 40, 5100);
  laddr_t scrub_line = make_line(2, 41, 5100);
  logic [31:0] value;
  longint gap;
  longint ce_before;
  int used;
  int cpus[3] = '{0, 2, 3};
  quiet_noc();
  hold_l2_lines();
  set_memory_latency(20);

  // Set quota 0 for two classes while a third misses into an empty TSB
  u_llc_apb.write(`BBL_REG_QUOTAS, 32'h0000_0C00);
  add_load(4, byte_addr(make_line(0, 10, 5100), 0));
  run_round();
  u_llc_apb.write(`BBL_REG_QUOTAS, 32'h000C_000C);
  add_load(0, byte_addr(make_line(0, 11, 5100), 0));
  run_round();

  // Check that two CPU misses under quota 1 take their entries in turn
  set_memory_latency(400);
  u_llc_apb.write(`BBL_REG_QUOTAS, 32'h0001_1C01);
  rsp_s_cycle = '{0, 0, 0, 0};
  load_words(0, make_line(0, 20, 5100), 16'h0001);
  load_words(1, make_line(0, 21, 5100), 16'h0001);
  load_words(12, make_line(0, 22, 5100), 16'h0001);
  for (int a = 4; a < 12; a++) begin
    add_idle(a, 40 + 8 * (a - 4));
    load_words(a, make_line(0, 24 + a - 4, 5100), 16'h0001, VAR_WORD);
    add_idle(a, 100);
    load_words(a, make_line(0, 32 + a - 4, 5100), 16'h0001, VAR_WORD);
  end
  fork
    run_round();
    repeat (40) begin
      repeat (20) @(posedge clk);
      read_tsb_status(0, used);
    end
  join
  gap = rsp_s_cycle[1] - rsp_s_cycle[0];
  if (gap < 0) gap = -gap;
  note($sformatf("CPU quota 1: RspS to CPU0 at %0d, to CPU1 at %0d, %0d cycles apart; memory latency 400; at most %0d TSB entries seen",
                 rsp_s_cycle[0], rsp_s_cycle[1], gap, tsb_status_max[0]));
  check(gap >= 400, "two CPU misses under quota 1 overlapped in memory");

  // Check that the same two misses overlap under quota 2
  u_llc_apb.write(`BBL_REG_QUOTAS, 32'h0001_1C02);
  rsp_s_cycle = '{0, 0, 0, 0};
  load_words(0, make_line(0, 40, 5100), 16'h0001);
  load_words(1, make_line(0, 41, 5100), 16'h0001);
  run_round();
  gap = rsp_s_cycle[1] - rsp_s_cycle[0];
  if (gap < 0) gap = -gap;
  note($sformatf("CPU quota 2: RspS to CPU0 and CPU1 %0d cycles apart", gap));
  check(gap < 200, "two CPU misses under quota 2 did not overlap in memory");

  // Flip one bit of a word that a read will correct and scrub later
  set_memory_latency(20);
  u_llc_apb.write(`BBL_REG_QUOTAS, 32'h001C_1C1C);
  load_words(6, scrub_line, 16'h0001);
  run_round();
  arm_injection(2, `BBL_ARRAY_DATA, 0, 3, 5);
  store_words(6, scrub_line, 16'h0020);
  run_round();
  check_injection_used("word 5 of the scrub line");

  // Share a line with CPU1, then hold CPU1's answers so that a write to the line waits
  note_used(held_line);
  add_load(1, byte_addr(held_line, 15));
  run_round();
  read_count(2, `BBL_SREG_CE_COUNT, ce_before);
  hold_answers(1, 2, 1);
  add_store(4, byte_addr(held_line, 0), 32'(rng_next(prog_rng)));

  // Queue twenty-seven requests behind the write, then add a walk and a scrub beside them
  foreach (cpus[i]) begin
    add_idle(cpus[i], 60);
    add_load(cpus[i], byte_addr(held_line, 1 + cpus[i]));
  end
  for (int a = 4; a < 12; a++) begin
    add_idle(a, 60);
    for (int k = 0; k < 3; k++) add_load(a, byte_addr(held_line, 4 + (a + k) % 11), VAR_WORD);
  end
  add_idle(14, 600);
  add_load(14, byte_addr(scrub_line, 5));
  fork
    run_round();
    begin
      longint ce_now = ce_before;
      int waited = 0;
      do begin
        repeat (8) @(posedge clk);
        waited += 10;
        read_tsb_status(2, used);
      end while (used < 28 && waited < 2000);
      note($sformatf("slice 2 STATUS shows %0d TSB entries in use", used));
      walk_start(`BBL_MAINT_FLUSH, 2, held_line, held_line);
      waited = 0;
      while (ce_now == ce_before && waited < 3000) begin
        repeat (8) @(posedge clk);
        waited += 16;
        read_tsb_status(2, used);
        read_count(2, `BBL_SREG_CE_COUNT, ce_now);
      end
      note($sformatf("word 5 corrected with %0d TSB entries in use, %0d at most so far", used,
                     tsb_status_max[2]));
      repeat (10) begin
        repeat (10) @(posedge clk);
        read_tsb_status(2, used);
      end
      hold_answers(1, 2, 0);
      walk_wait(2, 20000);
    end
  join
  note($sformatf("most TSB entries in use seen in slice 2: %0d", tsb_status_max[2]));
  check(tsb_status_max[2] <= 32, "slice 2 STATUS counts more than 32 TSB entries");
  check_err_log("corrected word 5", 2, `BBL_ARRAY_DATA, 0, 0, scrub_line, 5, -1,
                flip_syndrome(3, 0), err_entry);
  clear_errors(2);
  set_memory_latency(20);
  u_llc_apb.write(`BBL_REG_QUOTAS, `BBL_QUOTAS_RESET);
  u_llc_apb.read(`BBL_REG_QUOTAS, value);
  check(value == `BBL_QUOTAS_RESET, $sformatf("QUOTAS reads %h after restoring it", value));
  check_all_exact_counters("after the quota phases");
endtask

// Predicted write-throughs nacked up to a retry limit of 1, then sent as ReqWT
task automatic test_write_escalation();
  int rounds = 6;
  int predicted = sent_by(12, 12, `BBL_FWD_WTFWD);
  int forwarded = sent_by(12, 12, `BBL_REQ_WTFWD);
  int plain = sent_by(12, 12, `BBL_REQ_WT);
  int refused = bbl_ref_pkg::got_count[12][`BBL_RSP_NACK];
  mask_t masks[6] = '{16'h0001, 16'h00F0, 16'h0303, 16'hF00F, 16'h7FFE, 16'hFFFF};
  quiet_noc();
  acc_config = '{
      pred_cfg(0, `BBL_ACFG_RTYPE_V, 0, 0, 1, `BBL_ACFG_WTYPE_WTFWD, 1, 13),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT)
  };
  show_acc_configs();
  configure_accs();
  acc_write(0, `BBL_ACC_REG_CTRL, 32'd1);

  // Predict ACC13, which owns none of the words and nacks every predicted write
  for (int round = 0; round < rounds; round++) begin
    laddr_t line = make_line(round % 4, 12 + round, 5200);
    store_words(12, line, masks[round]);
    run_round();
    load_words(4 + round % 8, line, masks[round]);
    load_words(13, line, masks[round]);
    run_round();
  end
  predicted = sent_by(12, 12, `BBL_FWD_WTFWD) - predicted;
  forwarded = sent_by(12, 12, `BBL_REQ_WTFWD) - forwarded;
  plain = sent_by(12, 12, `BBL_REQ_WT) - plain;
  refused = bbl_ref_pkg::got_count[12][`BBL_RSP_NACK] - refused;
  note($sformatf("ACC12 at retry limit 1: %0d predicted FwdWTfwd, %0d RspNack, %0d ReqWTfwd, %0d ReqWT",
                 predicted, refused, forwarded, plain));
  check(predicted == rounds, $sformatf("ACC12 predicted %0d of %0d writes", predicted, rounds));
  check(refused >= rounds, $sformatf("ACC12 got %0d RspNack for %0d writes", refused, rounds));
  check(forwarded == 0, $sformatf("ACC12 sent %0d ReqWTfwd at retry limit 1", forwarded));
  check(plain == rounds, $sformatf("ACC12 sent %0d ReqWT for %0d refused writes", plain, rounds));
  acc_write(0, `BBL_ACC_REG_CTRL, 32'(`BBL_ACC_RETRY_RESET));
  check_all_exact_counters("after the escalated writes");
endtask

// Walks over a line that turns fatal while a write to it waits for an ack
task automatic test_walk_fatal_held();
  int s = 1;
  int single_bit = 5;
  int double_bit = build_acc ? 1 : dir_entry_bits() + dir_check_bits() - 2;
  quiet_noc();
  hold_l2_lines();

  for (int round = 0; round < 2; round++) begin
    logic [1:0] op = (round == 0) ? `BBL_MAINT_FLUSH : `BBL_MAINT_INVALIDATE;
    int way = 6 + round;
    laddr_t line = make_line(s, 44 + round, 5300);
    int invalidations;
    longint ce_before;
    longint ue_before;
    longint writes_before;
    longint count;
    longint hits;
    longint misses;
    longint hits_after;
    longint misses_after;

    // Share a dirty line with CPU1 and leave a single flip in its directory entry
    place_line(4, line, way);
    arm_injection(s, `BBL_ARRAY_DIR, 0, single_bit, 0);
    add_load(1, byte_addr(line, 15));
    run_round();
    check_injection_used("directory entry of the shared line");
    read_count(s, `BBL_SREG_CE_COUNT, ce_before);
    read_count(s, `BBL_SREG_UE_COUNT, ue_before);

    // The write corrects the entry, and its write-back of the entry takes the double flip
    arm_injection(s, `BBL_ARRAY_DIR, 1, double_bit, 0);
    invalidations = bbl_ref_pkg::got_count[1][`BBL_FWD_INV];
    hold_answers(1, s, 1);
    add_store(4, byte_addr(line, 0), 32'(rng_next(prog_rng)));
    fork
      run_round();
      begin
        bit busy;
        bit done;
        int waited = 0;
        while (bbl_ref_pkg::got_count[1][`BBL_FWD_INV] == invalidations && waited < 2000) begin
          @(posedge clk);
          waited++;
        end
        check(waited < 2000, "CPU1 got no FwdInv for the write to its Shared line");
        repeat (20) @(posedge clk);
        check_injection_used("directory write-back of the corrected entry");
        read_count(s, `BBL_SREG_CE_COUNT, count);
        check(count == ce_before + 1, $sformatf(
              "round %0d: CE_COUNT rose by %0d for one corrected directory entry", round,
              count - ce_before));
        check_err_log("corrected directory entry", s, `BBL_ARRAY_DIR, 0, 0, line, -1, way,
                      dir_syndrome(single_bit, 0), err_entry);
        clear_errors(s);

        // The walk finds the entry uncorrectable while the write still holds the line
        writes_before = axi_writes(s);
        walk_start(op, s, line, line);
        repeat (400) @(posedge clk);
        walk_status(s, busy, done);
        note($sformatf("round %0d: 400 cycles into the walk with the ack held: BUSY %0d DONE %0d",
                       round, busy, done));
        check_err_log("uncorrectable directory entry of a held line", s, `BBL_ARRAY_DIR, -1, 1,
                      line, -1, way, dir_syndrome(double_bit, 1), err_entry);
        read_count(s, `BBL_SREG_UE_COUNT, count);
        check(count == ue_before + 1, $sformatf(
              "round %0d: UE_COUNT rose by %0d for one uncorrectable directory entry", round,
              count - ue_before));
        check(open_track(4, line, 16'h0001, `BBL_REQ_WT), "the write ended while its ack was held");
        if (op == `BBL_MAINT_INVALIDATE)
          check(busy && !done, "the INVALIDATE walk ended while the line was held");
        hold_answers(1, s, 0);
        walk_wait(s, 20000);
        note($sformatf("round %0d: %0d line writes to memory during the walk", round,
                       axi_writes(s) - writes_before));
        if (op == `BBL_MAINT_INVALIDATE)
          check(axi_writes(s) == writes_before, $sformatf(
                "INVALIDATE wrote the fatal line to memory (%0d writes)",
                axi_writes(s) - writes_before));
      end
    join
    clear_errors(s);

    // A flushed fatal line stays and reads poisoned; an invalidated one is written whole again
    if (op == `BBL_MAINT_FLUSH) begin
      for (int w = 0; w < 16; w++) bbl_ref_pkg::expect_poison[{line, 4'(w)}] = 1;
      load_words(6, line, 16'hFFFF);
      run_round();
    end else begin
      read_hits(s, 1, hits, misses);
      write_whole_line(10, line, 0);
      run_round();
      read_hits(s, 1, hits_after, misses_after);
      note($sformatf("round %0d: whole-line write after the INVALIDATE: CU MISSES +%0d HITS +%0d",
                     round, misses_after - misses, hits_after - hits));
      check(misses_after - misses == 1 && hits_after == hits, $sformatf(
            "INVALIDATE left the fatal line present: the next write moved CU MISSES by %0d and HITS by %0d",
            misses_after - misses, hits_after - hits));
      load_words(11, line, 16'hFFFF);
      load_words(2, line, 16'hFFFF);
      run_round();
    end
    clear_errors(s);
  end
  check_all_exact_counters("after the walks over held fatal lines");
endtask

// A FLUSH walk whose own line turns fatal while it waits for an invalidation ack
task automatic test_walk_flush_fatal();
  int s = 1;
  int way = 8;
  int single_bit = 5;
  int double_bit = build_acc ? 1 : dir_entry_bits() + dir_check_bits() - 2;
  laddr_t line = make_line(s, 46, 5300);
  int invalidations;
  int waited = 0;
  longint ce_before;
  longint ue_before;
  longint count;
  quiet_noc();
  hold_l2_lines();

  // Share a dirty line with CPU1 and leave a single flip in its directory entry
  place_line(4, line, way);
  arm_injection(s, `BBL_ARRAY_DIR, 0, single_bit, 0);
  add_load(1, byte_addr(line, 15));
  run_round();
  check_injection_used("directory entry of the shared line");
  read_count(s, `BBL_SREG_CE_COUNT, ce_before);
  read_count(s, `BBL_SREG_UE_COUNT, ue_before);

  // The walk corrects the entry, and its write-back of the entry takes the double flip
  arm_injection(s, `BBL_ARRAY_DIR, 1, double_bit, 0);
  invalidations = bbl_ref_pkg::got_count[1][`BBL_FWD_INV];
  hold_answers(1, s, 1);
  walk_start(`BBL_MAINT_FLUSH, s, line, line);
  while (bbl_ref_pkg::got_count[1][`BBL_FWD_INV] == invalidations && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  check(waited < 2000, "CPU1 got no FwdInv from the FLUSH walk");
  repeat (20) @(posedge clk);
  check_injection_used("directory write-back of the corrected entry");
  read_count(s, `BBL_SREG_CE_COUNT, count);
  check(count == ce_before + 1, $sformatf(
        "CE_COUNT rose by %0d for one corrected directory entry", count - ce_before));
  check_err_log("corrected directory entry", s, `BBL_ARRAY_DIR, 0, 0, line, -1, way,
                dir_syndrome(single_bit, 0), err_entry);
  clear_errors(s);
  hold_answers(1, s, 0);
  walk_wait(s, 20000);

  // Read the line, which must stay in its way as a fatal line and answer poisoned
  for (int w = 0; w < 16; w++) bbl_ref_pkg::expect_poison[{line, 4'(w)}] = 1;
  load_words(6, line, 16'hFFFF);
  run_round();
  check_err_log("uncorrectable directory entry of the flushed line", s, `BBL_ARRAY_DIR, -1, 1,
                line, -1, way, dir_syndrome(double_bit, 1), err_entry);
  read_count(s, `BBL_SREG_UE_COUNT, count);
  check(count == ue_before + 1, $sformatf(
        "UE_COUNT rose by %0d for one uncorrectable directory entry", count - ue_before));
  clear_errors(s);

  // Drop the line, then write it whole and read it back clean
  for (int w = 0; w < 16; w++) bbl_ref_pkg::expect_poison.delete({line, 4'(w)});
  walk_start(`BBL_MAINT_INVALIDATE, s, line, line);
  walk_wait(s, 20000);
  write_whole_line(10, line, 0);
  run_round();
  load_words(11, line, 16'hFFFF);
  run_round();
  clear_errors(s);
  check_all_exact_counters("after the FLUSH over a line that turned fatal");
endtask

// A walk takes two reserved TSB entries while requests hold all 28 shared ones
task automatic test_tsb_reserved();
  int s = 2;
  laddr_t held_line = make_line(s, 40, 5400);
  laddr_t walked[2];
  logic [31:0] values[2];
  logic [31:0] value;
  int cpus[3] = '{0, 2, 3};
  line_t memory;
  int used;
  int invalidations;
  quiet_noc();
  hold_l2_lines();
  set_memory_latency(20);
  u_llc_apb.write(`BBL_REG_QUOTAS, 32'h001C_1C1C);

  // Write two lines from a compute unit, then share them and the held line with CPU1
  for (int k = 0; k < 2; k++) begin
    walked[k] = make_line(s, 43 + k, 5400);
    values[k] = 32'(rng_next(prog_rng));
    note_used(walked[k]);
    add_store(5, byte_addr(walked[k], 0), values[k]);
  end
  run_round();
  note_used(held_line);
  add_load(1, byte_addr(held_line, 15));
  add_load(1, byte_addr(walked[0], 15));
  add_load(1, byte_addr(walked[1], 15));
  run_round();

  // Hold CPU1's answers, so that a write to the held line waits with 27 requests behind it
  invalidations = bbl_ref_pkg::got_count[1][`BBL_FWD_INV];
  hold_answers(1, s, 1);
  add_store(4, byte_addr(held_line, 0), 32'(rng_next(prog_rng)));
  foreach (cpus[i]) begin
    add_idle(cpus[i], 60);
    add_load(cpus[i], byte_addr(held_line, 1 + cpus[i]));
  end
  for (int a = 4; a < 12; a++) begin
    add_idle(a, 60);
    for (int k = 0; k < 3; k++) add_load(a, byte_addr(held_line, 4 + (a + k) % 11), VAR_WORD);
  end
  fork
    run_round();
    begin
      bit busy;
      bit done;
      int waited = 0;
      do begin
        repeat (8) @(posedge clk);
        waited += 10;
        read_tsb_status(s, used);
      end while (used < 28 && waited < 2000);
      note($sformatf("slice %0d STATUS shows %0d TSB entries in use before the walk", s, used));
      check(used == 28, $sformatf("requests hold %0d TSB entries, expected the 28 shared ones",
                                  used));

      // Flush both walked lines; each waits for CPU1's invalidation ack
      walk_start(`BBL_MAINT_FLUSH, s, walked[0], walked[1]);
      waited = 0;
      while (bbl_ref_pkg::got_count[1][`BBL_FWD_INV] < invalidations + 3 && waited < 3000) begin
        repeat (8) @(posedge clk);
        waited += 10;
        read_tsb_status(s, used);
      end
      repeat (10) begin
        repeat (10) @(posedge clk);
        read_tsb_status(s, used);
      end
      note($sformatf("CPU1 got %0d FwdInv; slice %0d used %0d TSB entries at most",
                     bbl_ref_pkg::got_count[1][`BBL_FWD_INV] - invalidations, s,
                     tsb_status_max[s]));
      check(bbl_ref_pkg::got_count[1][`BBL_FWD_INV] == invalidations + 3, $sformatf(
            "CPU1 got %0d FwdInv for the write and the two walked lines, expected 3",
            bbl_ref_pkg::got_count[1][`BBL_FWD_INV] - invalidations));
      walk_status(s, busy, done);
      check(busy && !done, "the walk ended while its lines waited for invalidation acks");
      hold_answers(1, s, 0);
      walk_wait(s, 20000);
    end
  join

  // Check that the flush left both released words in memory, then read them back
  for (int k = 0; k < 2; k++) begin
    memory = ddr_read(walked[k]);
    check(memory[31:0] == values[k], $sformatf(
          "memory word 0 of line %h holds %h after the flush, expected %h", walked[k],
          memory[31:0], values[k]));
    load_words(6, walked[k], 16'h0001);
  end
  run_round();
  check(tsb_status_max[s] <= 32, "STATUS counts more than 32 TSB entries");
  u_llc_apb.write(`BBL_REG_QUOTAS, `BBL_QUOTAS_RESET);
  u_llc_apb.read(`BBL_REG_QUOTAS, value);
  check(value == `BBL_QUOTAS_RESET, $sformatf("QUOTAS reads %h after restoring it", value));
  check_all_exact_counters("after the reserved entries");
endtask

// Tests of this file by name, the others passed on
task automatic run_coverage_test();
  case (test_name)
    "amo_poison_ops": fork test_amo_poison_ops(); join
    "owner_split": fork test_owner_split(); join
    "walk_held": fork test_walk_held(); join
    "walk_fatal": fork test_walk_fatal(); join
    "tsb_quota": fork test_tsb_quota(); join
    "write_escalation": fork test_write_escalation(); join
    "walk_fatal_held": fork test_walk_fatal_held(); join
    "tsb_reserved": fork test_tsb_reserved(); join
    "walk_flush_fatal": fork test_walk_flush_fatal(); join
    default: run_atomics_test();
  endcase
endtask
