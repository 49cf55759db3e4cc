// Tag error count and mixed soak tests

// Counters of one slice that the model counts exactly: LOOKUPS, FORWARDS and ERRORS
task automatic check_exact_counters(int s, string when);
  string names[3] = '{"CPU", "CU", "ACC"};
  logic [31:0] value[`BBL_CNT_EVENTS];
  longint model;
  for (int c = 0; c < 3; c++) begin
    for (int k = 0; k < `BBL_CNT_EVENTS; k++) u_llc_apb.read(counter_reg(s, c, k), value[k]);
    note($sformatf(
         "%s: slice %0d %s LOOKUPS %0d/%0d HITS %0d/%0d MISSES %0d/%0d FORWARDS %0d/%0d RETRIES %0d/%0d ERRORS %0d/%0d (read/model, %0d undecided)",
         when, s, names[c], value[0], bbl_ref_pkg::class_events[s][c][0], value[1],
         bbl_ref_pkg::class_events[s][c][1], value[2], bbl_ref_pkg::class_events[s][c][2],
         value[3], bbl_ref_pkg::class_events[s][c][3], value[4],
         bbl_ref_pkg::class_events[s][c][4], value[5], bbl_ref_pkg::class_events[s][c][5],
         bbl_ref_pkg::undecided[s][c]));
    foreach (value[k]) begin
      if (k != `BBL_CNT_LOOKUPS && k != `BBL_CNT_FORWARDS && k != `BBL_CNT_ERRORS) continue;
      model = bbl_ref_pkg::class_events[s][c][k];
      check(longint'(value[k]) == model, $sformatf(
            "%s: slice %0d %s %s reads %0d, the model counted %0d", when, s, names[c],
            counter_name(k), value[k], model));
    end

    // Every lookup is exactly one hit or one miss
    check(longint'(value[1]) + longint'(value[2]) == longint'(value[0]), $sformatf(
          "%s: slice %0d %s HITS %0d plus MISSES %0d is not LOOKUPS %0d", when, s, names[c],
          value[1], value[2], value[0]));
  end
endtask

// Two concurrent misses in one set: both miss lookups read the set before either fill writes
// its tag, so the first lookup after the fills finds the single and the double error together.
// The double flip can only be armed once the single one has landed, so each round delays the
// second miss a little more until both flips land and nothing has read them yet.
task automatic tag_errors_in_one_lookup(int s, int single_way, int double_way, int single_bit,
                                        int double_bit);
  err_log_t entry;
  logic [31:0] value;
  longint ce_before;
  longint ue_before;
  longint ce_after;
  longint ue_after;
  bit landed = 0;
  int round;
  laddr_t single_line;
  laddr_t double_line;
  for (round = 0; round < 6 && !landed; round++) begin
    int set_index = 46 + 2 * round;
    longint delivered;
    int waited = 0;
    bit double_armed = 0;
    single_line = make_line(s, set_index, 3500);
    double_line = make_line(s, set_index, 3501);
    clear_errors(s);
    read_count(s, `BBL_SREG_CE_COUNT, ce_before);
    read_count(s, `BBL_SREG_UE_COUNT, ue_before);

    // A compute unit fills way 3, a CPU fills way 9; slow memory keeps both lookups ahead of the fills
    knob_axi_lat_min = 300;
    knob_axi_lat_max = 300;
    set_class_ways(1, 16'(1 << single_way));
    set_class_ways(0, 16'(1 << double_way));
    arm_injection(s, `BBL_ARRAY_TAG, 0, single_bit, single_way);
    delivered = bbl_ref_pkg::slice_req_count[s];
    fork
      g_cu[4].u_cu.probe_read(single_line, 16'h0001);
      begin
        while (bbl_ref_pkg::slice_req_count[s] == delivered) @(posedge clk);
        repeat (4 * round) @(posedge clk);
        add_load(0, byte_addr(double_line, 0));
        run_round();
      end
      begin

        // Arm the double flip as soon as the single one has landed
        do begin
          u_llc_apb.read(`BBL_REG_ERR_INJECT, value);
          waited++;
        end while (value[`BBL_INJ_ARMED_BIT] && waited < 600);
        if (!value[`BBL_INJ_ARMED_BIT]) begin
          u_llc_apb.write(`BBL_REG_ERR_INJECT, inject_value(s, `BBL_ARRAY_TAG, 1, double_bit,
                                                            double_way));
          double_armed = 1;
        end
      end
    join
    wait_quiet();
    knob_axi_lat_min = 20;
    knob_axi_lat_max = 20;
    set_class_ways(0, 16'hFFFF);
    set_class_ways(1, 16'hFFFF);

    // Keep the round only if both flips landed and no lookup has read them
    u_llc_apb.read(`BBL_REG_ERR_INJECT, value);
    read_count(s, `BBL_SREG_CE_COUNT, ce_after);
    read_count(s, `BBL_SREG_UE_COUNT, ue_after);
    landed = double_armed && !value[`BBL_INJ_ARMED_BIT] && ce_after == ce_before &&
        ue_after == ue_before;
    note($sformatf(
         "round %0d, second miss %0d cycles later: double flip %s, CE_COUNT %0d to %0d, UE_COUNT %0d to %0d",
         round, 4 * round, !double_armed ? "not armed" : value[`BBL_INJ_ARMED_BIT] ?
         "still armed" : "landed", ce_before, ce_after, ue_before, ue_after));
    if (value[`BBL_INJ_ARMED_BIT]) u_llc_apb.write(`BBL_REG_ERR_INJECT, 32'h0);
  end
  check(landed, "no round put both tag flips into one set before a lookup read it");
  if (!landed) return;

  // One hit reads both bad tags; the double error is the worse and is logged
  clear_errors(s);
  add_load(6, byte_addr(single_line, 1));
  run_round();
  check_err_log("single and double tag error in one lookup", s, `BBL_ARRAY_TAG, -1, 1, single_line,
                -1, double_way, flip_syndrome(double_bit, 1), entry);
  check(entry.info[1], "OVERFLOW is not set with two errors in one lookup");
  check(entry.ce == ce_before + 1, $sformatf(
        "CE_COUNT went from %0d to %0d in one lookup, expected one more", ce_before, entry.ce));
  check(entry.ue == ue_before + 1, $sformatf(
        "UE_COUNT went from %0d to %0d in one lookup, expected exactly one more", ue_before,
        entry.ue));
  check_cause(s, 5'b00101, "single and double tag error in one lookup");
  check_irq(4'(1 << s), "FATAL enabled at reset");
  clear_errors(s);
  check_irq(4'b0000, "FATAL cleared");
endtask

// Single and double tag error in one set, then a ReqO to a fatal line
task automatic test_tag_error_count();
  int s = 2;
  int set_index = 44;
  int single_way = 3;
  int double_way = 9;
  int single_bit = 2;
  int double_bit = 5;
  laddr_t kept_line = make_line(s, set_index, 3400);
  laddr_t dropped_line = make_line(s, set_index, 3401);
  laddr_t fatal_line = make_line(0, 45, 3400);
  int fatal_way = 2;
  err_log_t entry;
  longint ce_before;
  longint ue_before;
  longint forwards_before;
  int rsp_o_before;
  int req_o_before;
  quiet_noc();
  hold_l2_lines();
  set_active(16'hFFFF);

  // Start from an empty log
  note($sformatf("tag errors in slice %0d set %0d: double in way %0d, then single in way %0d", s,
                 set_index, double_way, single_way));
  clear_errors(s);
  read_count(s, `BBL_SREG_CE_COUNT, ce_before);
  read_count(s, `BBL_SREG_UE_COUNT, ue_before);

  // Fill one line with two tag bits flipped; its first answer is not specified
  set_class_ways(1, 16'(1 << double_way));
  arm_injection(s, `BBL_ARRAY_TAG, 1, double_bit, double_way);
  g_cu[5].u_cu.probe_read(dropped_line, 16'h0001);
  wait_quiet();
  check_injection_used("tag of the first line");
  read_err_log(s, entry);
  note({"after the double flip: ", err_log_text(s, entry)});

  // Fill a second line with one tag bit flipped, so the set holds both errors
  set_class_ways(1, 16'(1 << single_way));
  arm_injection(s, `BBL_ARRAY_TAG, 0, single_bit, single_way);
  add_load(4, byte_addr(kept_line, 0));
  run_round();
  set_class_ways(1, 16'hFFFF);
  check_injection_used("tag of the second line");
  read_err_log(s, entry);
  note({"after the single flip: ", err_log_text(s, entry)});

  // Two more lookups hit the line whose tag holds the single error
  add_load(6, byte_addr(kept_line, 1));
  run_round();
  read_err_log(s, entry);
  note({"after the first hit: ", err_log_text(s, entry)});
  add_load(7, byte_addr(kept_line, 2));
  run_round();

  // The double error is found first, so it is the one logged
  check_err_log("single and double tag error in one set", s, `BBL_ARRAY_TAG, -1, 1, kept_line, -1,
                double_way, flip_syndrome(double_bit, 1), entry);
  check(entry.info[1], "OVERFLOW is not set after two tag errors");
  check(entry.ce >= ce_before + 1, $sformatf(
        "CE_COUNT went from %0d to %0d, so the single tag error was never counted", ce_before,
        entry.ce));
  check(entry.ue == ue_before + 1, $sformatf(
        "UE_COUNT went from %0d to %0d, expected exactly one more for one double tag error",
        ue_before, entry.ue));
  check_cause(s, 5'b00101, "single and double tag error");
  check_irq(4'(1 << s), "FATAL enabled at reset");
  clear_errors(s);
  check_irq(4'b0000, "FATAL cleared");

  // Make a directory entry uncorrectable with the ReqS that writes it
  place_line(7, fatal_line, fatal_way);
  arm_injection(0, `BBL_ARRAY_DIR, 1, 1, 0);
  add_load(8, byte_addr(fatal_line, 3), VAR_SHARED);
  run_round();
  check_injection_used("directory entry of the ReqO line");
  for (int w = 0; w < 16; w++) bbl_ref_pkg::expect_poison[{fatal_line, 4'(w)}] = 1;
  add_load(9, byte_addr(fatal_line, 4));
  run_round();
  check_err_log("uncorrectable directory entry", 0, `BBL_ARRAY_DIR, -1, 1, fatal_line, -1,
                fatal_way, flip_syndrome(1, 1), entry);
  clear_errors(0);

  // ACC13 takes words 0 to 3 with ReqO; the home answers RspO and sends no forward
  acc_write(1, `BBL_ACC_REG_CONFIG, acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O));
  read_count(0, `BBL_SREG_UE_COUNT, ue_before);
  forwards_before = 0;
  for (int c = 0; c < 3; c++)
    forwards_before += bbl_ref_pkg::class_events[0][c][`BBL_CNT_FORWARDS];
  rsp_o_before = bbl_ref_pkg::got_count[13][`BBL_RSP_O];
  req_o_before = bbl_ref_pkg::sent_count[13][`BBL_REQ_O];
  store_words(13, fatal_line, 16'h000F);
  run_round();
  note($sformatf("acc13 sent %0d ReqO and got %0d RspO for the fatal line",
                 bbl_ref_pkg::sent_count[13][`BBL_REQ_O] - req_o_before,
                 bbl_ref_pkg::got_count[13][`BBL_RSP_O] - rsp_o_before));
  check(bbl_ref_pkg::sent_count[13][`BBL_REQ_O] > req_o_before, "acc13 sent no ReqO");
  check(bbl_ref_pkg::got_count[13][`BBL_RSP_O] > rsp_o_before,
        "the ReqO to the fatal line was not answered with RspO");
  for (int w = 0; w < 4; w++)
    check(bbl_ref_pkg::owner_of({fatal_line, 4'(w)}) == 13, $sformatf(
          "acc13 was not granted word %0d of the fatal line", w));

  // The home recorded no owner: a read is answered from the home, poisoned, without FwdReqV
  for (int w = 0; w < 16; w++) bbl_ref_pkg::expect_poison[{fatal_line, 4'(w)}] = 1;
  load_words(10, fatal_line, 16'h001F);
  run_round();
  begin
    longint forwards = 0;
    for (int c = 0; c < 3; c++) forwards += bbl_ref_pkg::class_events[0][c][`BBL_CNT_FORWARDS];
    check(forwards == forwards_before, $sformatf(
          "slice 0 sent %0d forwards for the ReqO and ReqV to a fatal line, expected none",
          forwards - forwards_before));
  end

  // The write-back of the granted words is acknowledged and dropped
  flush_acc(1);
  wait_quiet();
  load_words(11, fatal_line, 16'h000F);
  run_round();
  read_err_log(0, entry);
  note($sformatf("after the ReqO, the read and the write-back: %s (UE_COUNT was %0d)",
                 err_log_text(0, entry), ue_before));
  check_exact_counters(0, "fatal line");
  check_exact_counters(s, "tag errors");
  clear_errors(0);
endtask

// Single and double tag error read by one lookup
task automatic test_tag_error_one_lookup();
  quiet_noc();
  hold_l2_lines();
  set_active(16'hFFFF);
  tag_errors_in_one_lookup(2, 3, 9, 2, 5);
  check_exact_counters(2, "tag errors in one lookup");
endtask

// Soak state
longint unsigned soak_rng;
bit soak_running = 0;
int soak_walks_done = 0;
int soak_armed = 0;
int soak_applied = 0;
int soak_counter_reads = 0;
logic [31:0] soak_counter_last[SLICES][3][`BBL_CNT_EVENTS];

// Memory after a walk holds the last value released before it started, or a value stored later
function automatic void check_walked_memory(logic [1:0] op, int s, int start_phase,
                                            logic [31:0] snapshot[waddr_t],
                                            logic [31:0] released[waddr_t]);
  int checked = 0;
  int exact = 0;
  int wrong = 0;
  foreach (snapshot[waddr]) begin
    line_t memory = ddr_read(waddr[37:4]);
    logic [31:0] value = memory[waddr[3:0]*32+:32];
    bit ok;
    int later = -1;
    bbl_ref_pkg::stored_t stores[$];
    if (bbl_ref_pkg::store_log.exists(waddr)) stores = bbl_ref_pkg::store_log[waddr];
    if (released.exists(waddr))
      for (int j = stores.size() - 1; j >= 0 && later < 0; j--)
        if (stores[j].value == released[waddr]) later = j + 1;
    if (later >= 0) begin
      exact++;
      ok = value == released[waddr];
      for (int j = later; j < stores.size(); j++) if (stores[j].value == value) ok = 1;
    end else begin
      ok = value == snapshot[waddr];
      foreach (stores[j]) if (stores[j].phase >= start_phase && stores[j].value == value) ok = 1;
    end
    checked++;
    if (!ok) begin
      wrong++;
      if (wrong <= 8)
        fail($sformatf("after walk %0d memory holds %h for %s; released before it: %h",
                       soak_walks_done, value, bbl_ref_pkg::word_text(waddr),
                       later >= 0 ? released[waddr] : snapshot[waddr]));
    end
  end
  note($sformatf(
       "%s walk %0d from phase %0d: %0d words of the range checked in memory, %0d against a release seen at the ports, %0d wrong",
       op == `BBL_MAINT_FLUSH ? "FLUSH" : "INVALIDATE", soak_walks_done, start_phase, checked,
       exact, wrong));
  check(wrong == 0, "memory lost words released before the walk");
endfunction

// Read one slice's counters; without CLEAR none may fall
task automatic soak_read_counters(int s);
  logic [31:0] value;
  for (int c = 0; c < 3; c++)
  for (int k = 0; k < `BBL_CNT_EVENTS; k++) begin
    u_llc_apb.read(counter_reg(s, c, k), value);
    check(value >= soak_counter_last[s][c][k], $sformatf(
          "slice %0d class %0d %s fell from %0d to %0d", s, c, counter_name(k),
          soak_counter_last[s][c][k], value));
    soak_counter_last[s][c][k] = value;
  end
  soak_counter_reads++;
endtask

// Walks, error injections and counter reads beside the programs; one process owns the APB
task automatic soak_background(int s, laddr_t first, laddr_t last, int walk_phase[$]);
  logic [1:0] walk_op = `BBL_MAINT_FLUSH;
  logic [31:0] snapshot[waddr_t];
  logic [31:0] released[waddr_t];
  logic [31:0] value;
  logic [39:0] base = byte_addr(first, 0);
  logic [39:0] final_byte = byte_addr(last, 15);
  bit walking = 0;
  bit armed = 0;
  int next_walk = 0;
  int start_phase = 0;
  longint walk_start = 0;
  int counter_slice = 0;
  foreach (soak_counter_last[k, c, i]) soak_counter_last[k][c][i] = '0;
  while (soak_running || walking || next_walk < walk_phase.size()) begin
    repeat (64 + rng_below(soak_rng, 192)) @(posedge clk);

    // Poll a running walk, or start the next one when its phase is reached
    if (walking) begin
      u_llc_apb.read(`BBL_REG_MAINT_STATUS, value);
      if (value[4+s]) begin
        check(!value[s], $sformatf("BUSY still set with DONE: MAINT_STATUS %h", value));
        note($sformatf("walk %0d of slice %0d DONE after %0d cycles", soak_walks_done, s,
                       cycle - walk_start));
        check_walked_memory(walk_op, s, start_phase, snapshot, released);
        u_llc_apb.write(slice_reg(s, `BBL_SREG_IRQ_CAUSE), 32'(1 << `BBL_IRQ_MAINT_DONE));
        soak_walks_done++;
        walking = 0;
      end else begin
        check(cycle - walk_start < 200000, $sformatf(
              "walk of slice %0d not DONE after 200000 cycles: MAINT_STATUS %h", s, value));
        if (cycle - walk_start >= 200000) walking = 0;
      end
    end else if (next_walk < walk_phase.size() && (barrier_phase >= walk_phase[next_walk] ||
                                                     !soak_running)) begin
      snapshot.delete();
      start_phase = bbl_ref_pkg::phase;
      foreach (used_lines[i])
      if (home_of(used_lines[i]) == s && used_lines[i] >= first && used_lines[i] <= last)
        for (int w = 0; w < 16; w++)
          snapshot[{used_lines[i], 4'(w)}] = bbl_ref_pkg::committed_value({used_lines[i], 4'(w)});
      released = bbl_ref_pkg::released;
      walk_op = next_walk % 2 == 0 ? `BBL_MAINT_FLUSH : `BBL_MAINT_INVALIDATE;
      u_llc_apb.write(`BBL_REG_MAINT_BASE_L, base[31:0]);
      u_llc_apb.write(`BBL_REG_MAINT_BASE_H, {24'b0, base[39:32]});
      u_llc_apb.write(`BBL_REG_MAINT_LAST_L, final_byte[31:0]);
      u_llc_apb.write(`BBL_REG_MAINT_LAST_H, {24'b0, final_byte[39:32]});
      u_llc_apb.write(`BBL_REG_MAINT_CMD, {24'b0, 4'(1 << s), 2'b0, walk_op});
      note($sformatf("%s walk %0d of slice %0d from %h to %h started in phase %0d",
                     walk_op == `BBL_MAINT_FLUSH ? "FLUSH" : "INVALIDATE",
                     soak_walks_done, s, base, final_byte, barrier_phase));
      walk_start = cycle;
      walking = 1;
      next_walk++;
    end

    // Arm the next single data flip once the last one has landed
    if (soak_running) begin
      u_llc_apb.read(`BBL_REG_ERR_INJECT, value);
      if (!value[`BBL_INJ_ARMED_BIT]) begin
        if (armed) soak_applied++;
        u_llc_apb.write(`BBL_REG_ERR_INJECT, inject_value(
                        rng_below(soak_rng, SLICES), `BBL_ARRAY_DATA, 0,
                        rng_below(soak_rng, `BBL_WORD_W + `BBL_ECC_WORD_CHECK),
                        rng_below(soak_rng, 16)));
        soak_armed++;
        armed = 1;
      end
    end

    // Read one slice's counters per turn
    soak_read_counters(counter_slice);
    counter_slice = (counter_slice + 1) % SLICES;
  end

  // Disarm a flip that found no write
  u_llc_apb.read(`BBL_REG_ERR_INJECT, value);
  if (armed && !value[`BBL_INJ_ARMED_BIT]) soak_applied++;
  u_llc_apb.write(`BBL_REG_ERR_INJECT, 32'h0);
endtask

// Data-race-free programs with atomics, ReqWTfwd and prediction, beside walks, flips and reads
task automatic test_mixed_soak();
  int s = 3;
  laddr_t atomic_line = make_line(2, 6, 11);
  laddr_t first = make_line(s, 0, 0);
  laddr_t last = make_line(s, SETS - 1, pool_tags / 2 - 1);
  int walk_phase[$];
  int value;
  longint ce_total = 0;
  longint ue_total = 0;
  longint requests[3] = '{0, 0, 0};
  longint forwards = 0;
  logic [31:0] cause;
  if (!$value$plusargs("phases=%d", value)) phases = 24;
  if (!$value$plusargs("max_cycles=%d", value)) max_cycles = 2000000;
  knob_home_atomics = 1;
  knob_wtfwd = 1;
  atomic_rng = rng_seed(8888);
  soak_rng = rng_seed(9999);
  for (int p = 1; p < phases; p += 4) walk_phase.push_back(p);
  note($sformatf(
       "mixed_soak: %0d phases, %0d lines and %0d reads per agent per phase, %0d walks of slice %0d lines %h to %h",
       phases, lines_per_phase, ops_per_phase, walk_phase.size(), s, first, last));

  // Fixed roles for two accelerators so that every feature runs on every seed
  acc_config[0] = pred_cfg(1, `BBL_ACFG_RTYPE_V, 1, 13, 1, `BBL_ACFG_WTYPE_WTFWD, 1, 14);
  acc_config[1] = pred_cfg(1, `BBL_ACFG_RTYPE_ODATA, 0, 0, 1, `BBL_ACFG_WTYPE_O, 0, 0);
  acc_config[2] = random_prediction(random_acc_config());
  acc_config[3] = random_prediction(random_acc_config());
  show_acc_configs();
  configure_accs();
  gen_drf();
  add_shared_atomics(atomic_line);
  bbl_ref_pkg::store_log_on = 1;
  bbl_ref_pkg::released.delete();

  // Run the programs with the walks, flips and counter reads beside them
  soak_running = 1;
  fork
    begin
      run_programs();
      soak_running = 0;
    end
    soak_background(s, first, last, walk_phase);
  join
  bbl_ref_pkg::store_log_on = 0;
  wait_quiet();

  // Walks, errors and interrupts
  check(soak_walks_done == walk_phase.size(), $sformatf("%0d of %0d walks reached DONE",
                                                         soak_walks_done, walk_phase.size()));
  for (int k = 0; k < SLICES; k++) begin
    longint count;
    read_count(k, `BBL_SREG_CE_COUNT, count);
    ce_total += count;
    read_count(k, `BBL_SREG_UE_COUNT, count);
    ue_total += count;
    u_llc_apb.read(slice_reg(k, `BBL_SREG_IRQ_CAUSE), cause);
    check(cause[3:1] == 0, $sformatf(
          "slice %0d IRQ_CAUSE %h after single flips only", k, cause));
  end
  check(ue_total == 0, $sformatf("UE_COUNT sums to %0d after single flips only", ue_total));

  // Counters against the model at the quiet end
  void'(bbl_ref_pkg::settle_counts());
  for (int k = 0; k < SLICES; k++) check_exact_counters(k, "end of soak");

  // Load the soak put on the design
  foreach (bbl_ref_pkg::class_req_count[k, c]) requests[c] += bbl_ref_pkg::class_req_count[k][c];
  foreach (bbl_ref_pkg::class_events[k, c]) forwards += bbl_ref_pkg::class_events[k][c][3];
  note($sformatf("requests delivered: CPU %0d, CU %0d, ACC %0d", requests[0], requests[1],
                 requests[2]));
  note($sformatf("atomics: %0d ReqWTdata from CUs, %0d shared atomics settled",
                 sent_by(4, 11, `BBL_REQ_WTDATA), bbl_ref_pkg::atomic_settled));
  note($sformatf(
       "forwards: %0d from the home, %0d ReqWTfwd, %0d predicted FwdWTfwd, %0d predicted FwdReqV",
       forwards, sent_by(12, 15, `BBL_REQ_WTFWD), predicted_wtfwd_seen, predicted_reqv_seen));
  note($sformatf("MESI write-backs (ReqWB from CPUs): %0d", sent_by(0, 3, `BBL_REQ_WB)));
  note($sformatf(
       "walks done: %0d; data flips armed %0d, applied %0d; CE_COUNT sum %0d; counter reads %0d",
       soak_walks_done, soak_armed, soak_applied, ce_total, soak_counter_reads));
  require_event("shared atomics settled", bbl_ref_pkg::atomic_settled);
  require_sent(4, 11, `BBL_REQ_WTDATA);
  require_sent(12, 15, `BBL_REQ_WTFWD);
  require_sent(0, 3, `BBL_REQ_WB);
  require_event("predicted FwdWTfwd", predicted_wtfwd_seen);
  require_event("predicted FwdReqV", predicted_reqv_seen);
  require_event("applied data flips", soak_applied);
  require_event("corrected errors", int'(ce_total));
endtask
