// Directed cases for home victims, walks and errors

// Count requests at the slice ports by type, and ReqOdata by mask shape
localparam int SHAPE_ONE_WORD = 0;
localparam int SHAPE_ONE_HALF = 1;
localparam int SHAPE_BOTH_HALVES = 2;
localparam int SHAPE_WHOLE_LINE = 3;

int home_req_seen[SLICES][32];
int odata_shape_seen[4];
int odata_fatal_seen;
bit fatal_line_set[laddr_t];
bit show_odata = 0;

function automatic int mask_shape(mask_t mask);
  if ($countones(mask) == 1) return SHAPE_ONE_WORD;
  if (mask == '1) return SHAPE_WHOLE_LINE;
  if (mask[7:0] != 0 && mask[15:8] != 0) return SHAPE_BOTH_HALVES;
  return SHAPE_ONE_HALF;
endfunction

function automatic string shape_name(int shape);
  case (shape)
    SHAPE_ONE_WORD: return "one word";
    SHAPE_ONE_HALF: return "one half";
    SHAPE_BOTH_HALVES: return "both halves";
    default: return "whole line";
  endcase
endfunction

always @(posedge clk) begin
  for (int s = 0; s < SLICES; s++) begin
    if (slice_req_valid[s]) begin
      automatic hdr_t hdr = unpack_hdr(slice_req_flit[s*REQ_W+:`BBL_HDR_W]);
      home_req_seen[s][hdr.mtype]++;
      if (hdr.mtype == `BBL_REQ_ODATA) begin
        odata_shape_seen[mask_shape(hdr.mask)]++;
        if (fatal_line_set.exists(hdr.addr)) odata_fatal_seen++;
        if (show_odata)
          note($sformatf("ReqOdata from agent %0d to slice %0d: line %h mask %h (%s)", hdr.src, s,
                         hdr.addr, hdr.mask, shape_name(mask_shape(hdr.mask))));
      end
    end
  end
end

function automatic int seen_at(int s, logic [4:0] mtype);
  return home_req_seen[s][mtype];
endfunction

task automatic read_counter(int s, int cls, int index, output longint count);
  logic [31:0] value;
  u_llc_apb.read(counter_reg(s, cls, index), value);
  count = longint'(value);
endtask

// Wait until an agent has received one more message of a type
task automatic wait_got(int agent, logic [4:0] mtype, int earlier, int limit);
  int waited = 0;
  while (bbl_ref_pkg::got_count[agent][mtype] == earlier && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  check(waited < limit, $sformatf("agent %0d got no %s within %0d cycles", agent,
                                  type_name(mtype), limit));
endtask

// Use the word-owning protocol with ReqO for every store of the accelerators
task automatic accs_write_owned();
  acc_config = '{default: acc_cfg(0, `BBL_ACFG_RTYPE_V, 0, `BBL_ACFG_WTYPE_WT)};
  configure_accs();
endtask

// A ReqWB that misses after its line left the LLC, with each state in the victim way
task automatic test_wb_miss_victims();
  int s = 3;
  string victims[3] = '{"Shared", "Owned", "free"};
  int missed = 0;
  quiet_noc();
  hold_l2_lines();
  accs_write_owned();

  for (int round = 0; round < 3; round++) begin
    int way = 5 + round;
    laddr_t line = make_line(s, 20 + round, 5600);
    laddr_t other = make_line(s, 20 + round, 5601);
    int write_backs = bbl_ref_pkg::sent_count[12][`BBL_REQ_WB];
    int recalls = bbl_ref_pkg::got_count[12][`BBL_FWD_RVK_O];
    int acks = bbl_ref_pkg::got_count[12][`BBL_FWD_WB_ACK];
    int wb_seen;
    longint hits;
    longint misses;
    longint hits_after;
    longint misses_after;

    // Give ACC12 four words of a line in a chosen way
    set_class_ways(2, 16'(1 << way));
    store_words(12, line, 16'h000F);
    run_round();
    set_class_ways(2, 16'hFFFF);

    // Hold ACC12's requests to the slice, so that the ReqWB of its flush waits in the NoC
    u_noc.u_req.hold_pair[s][12] = 1;
    start_acc_flush(0);
    wait_sent(12, `BBL_REQ_WB, write_backs);

    // Evict the line with a miss into its way; ACC12 answers the recall from its write-back copy
    case (round)
      0: begin
        set_class_ways(0, 16'(1 << way));
        add_load(1, byte_addr(other, 0));
      end
      1: begin
        set_class_ways(2, 16'(1 << way));
        store_words(13, other, 16'h0030);
      end
      default: begin
        set_class_ways(1, 16'(1 << way));
        add_load(4, byte_addr(other, 0), VAR_WORD);
      end
    endcase
    note_used(other);
    run_round_programs();
    set_ways(16'hFFFF, 16'hFFFF, 16'hFFFF);
    check(bbl_ref_pkg::got_count[12][`BBL_FWD_RVK_O] > recalls, $sformatf(
          "round %0d: the miss evicted the line without a FwdRvkO to ACC12", round));
    check(bbl_ref_pkg::got_count[12][`BBL_FWD_WB_ACK] == acks, $sformatf(
          "round %0d: ACC12 got FwdWBAck while its ReqWB was held", round));

    // Let the ReqWB go, with the accelerator class limited to the way of the new line or a free one
    set_class_ways(2, (round == 2) ? 16'(1 << (way + 8)) : 16'(1 << way));
    read_hits(s, 2, hits, misses);
    wb_seen = seen_at(s, `BBL_REQ_WB);
    u_noc.u_req.hold_pair[s][12] = 0;
    wait_acc_flush(0);
    wait_quiet();
    read_hits(s, 2, hits_after, misses_after);
    set_class_ways(2, 16'hFFFF);
    note($sformatf(
         "round %0d (%s victim way): ReqWB at slice %0d: %0d, ACC HITS +%0d MISSES +%0d, FwdRvkO to ACC12 during the hold: %0d",
         round, victims[round], s, seen_at(s, `BBL_REQ_WB) - wb_seen, hits_after - hits,
         misses_after - misses, bbl_ref_pkg::got_count[12][`BBL_FWD_RVK_O] - recalls));
    check(seen_at(s, `BBL_REQ_WB) - wb_seen == 1, $sformatf(
          "round %0d: %0d ReqWB reached the slice after the hold, expected 1", round,
          seen_at(s, `BBL_REQ_WB) - wb_seen));
    check(misses_after - misses == 1 && hits_after == hits, $sformatf(
          "round %0d: the held ReqWB moved ACC HITS by %0d and MISSES by %0d, expected one miss",
          round, hits_after - hits, misses_after - misses));
    check(bbl_ref_pkg::got_count[12][`BBL_FWD_WB_ACK] > acks, $sformatf(
          "round %0d: the ReqWB that missed got no FwdWBAck", round));
    if (misses_after - misses == 1) missed++;

    // The recalled words went to memory with the victim; read them back
    check_memory(line, $sformatf("round %0d, after the eviction", round));
    load_words(6, line, 16'h000F);
    load_words(7, other, 16'h0031);
    run_round();
  end
  require_event("ReqWB that missed after their line was evicted", missed);
  check(missed == 3, $sformatf("%0d of 3 held ReqWB missed", missed));
  check_all_exact_counters("after the write-backs that missed");
endtask

// A ReqO that evicts a Shared line and a ReqWTfwd that evicts a Valid one
task automatic test_miss_victim_states();
  int s = 2;
  laddr_t shared_line = make_line(s, 30, 5700);
  laddr_t owned_line = make_line(s, 30, 5701);
  laddr_t valid_line = make_line(s, 31, 5700);
  laddr_t forwarded_line = make_line(s, 31, 5701);
  int invalidations;
  int forwarded;
  int owners[16];
  longint hits;
  longint misses;
  longint hits_after;
  longint misses_after;
  longint writes_before;
  quiet_noc();
  hold_l2_lines();
  accs_write_owned();

  // Share a line with CPU1 in way 4, then miss into way 4 with a ReqO from ACC12
  set_class_ways(0, 16'h0010);
  note_used(shared_line);
  add_load(1, byte_addr(shared_line, 0));
  run_round();
  set_class_ways(0, 16'hFFFF);
  invalidations = bbl_ref_pkg::got_count[1][`BBL_FWD_INV];
  read_hits(s, 2, hits, misses);
  set_class_ways(2, 16'h0010);
  store_words(12, owned_line, 16'h0003);
  run_round();
  set_class_ways(2, 16'hFFFF);
  read_hits(s, 2, hits_after, misses_after);
  note($sformatf("ReqO into the Shared way: ACC MISSES +%0d HITS +%0d, FwdInv to CPU1: %0d",
                 misses_after - misses, hits_after - hits,
                 bbl_ref_pkg::got_count[1][`BBL_FWD_INV] - invalidations));
  check(misses_after - misses == 1 && hits_after == hits, $sformatf(
        "the ReqO moved ACC MISSES by %0d and HITS by %0d, expected one miss",
        misses_after - misses, hits_after - hits));
  check(bbl_ref_pkg::got_count[1][`BBL_FWD_INV] > invalidations,
        "the ReqO evicted the Shared line without a FwdInv to CPU1");
  owners = '{default: -1};
  owners[0] = 12;
  owners[1] = 12;
  expect_owners("after the ReqO", owned_line, owners);

  // Write a line in way 9 from CU4, then miss into way 9 with a ReqWTfwd from CU5
  set_class_ways(1, 16'h0200);
  store_words(4, valid_line, 16'h0001);
  run_round();
  read_hits(s, 1, hits, misses);
  forwarded = sent_by(5, 5, `BBL_REQ_WTFWD);
  writes_before = axi_writes(s);
  note_used(forwarded_line);
  add_store(5, byte_addr(forwarded_line, 2), 32'(rng_next(prog_rng)), VAR_WTFWD);
  run_round();
  set_class_ways(1, 16'hFFFF);
  read_hits(s, 1, hits_after, misses_after);
  note($sformatf(
       "ReqWTfwd into the Valid way: %0d sent, CU MISSES +%0d HITS +%0d, %0d line writes to memory",
       sent_by(5, 5, `BBL_REQ_WTFWD) - forwarded, misses_after - misses, hits_after - hits,
       axi_writes(s) - writes_before));
  check(sent_by(5, 5, `BBL_REQ_WTFWD) - forwarded == 1, "CU5 did not send its write as ReqWTfwd");
  check(misses_after - misses == 1 && hits_after == hits, $sformatf(
        "the ReqWTfwd moved CU MISSES by %0d and HITS by %0d, expected one miss",
        misses_after - misses, hits_after - hits));
  check(axi_writes(s) > writes_before, "the dirty Valid victim was not written to memory");
  check_memory(valid_line, "after its eviction");

  // Read every line back
  load_words(2, shared_line, 16'hFFFF);
  load_words(13, owned_line, 16'h0003);
  load_words(6, valid_line, 16'h0001);
  load_words(7, forwarded_line, 16'h0004);
  run_round();
  check_all_exact_counters("after the misses into chosen victims");
endtask

// FLUSH and INVALIDATE over an Owned line while a write waits for its recall
task automatic test_walk_owned_held();
  int s = 1;
  int owners[16];
  quiet_noc();
  hold_l2_lines();
  accs_write_owned();

  for (int round = 0; round < 2; round++) begin
    logic [1:0] op = (round == 0) ? `BBL_MAINT_FLUSH : `BBL_MAINT_INVALIDATE;
    laddr_t line = make_line(s, 24 + round, 5800);
    int recalls;

    // Give ACC13 four words, then write one of them from CU4 with ACC13's answers held
    store_words(13, line, 16'h000F);
    run_round();
    recalls = bbl_ref_pkg::got_count[13][`BBL_FWD_RVK_O];
    hold_answers(13, s, 1);
    add_store(4, byte_addr(line, 0), 32'(rng_next(prog_rng)));
    fork
      run_round();
      begin
        bit busy;
        bit done;
        wait_got(13, `BBL_FWD_RVK_O, recalls, 2000);
        walk_start(op, s, line, line);
        repeat (400) @(posedge clk);
        walk_status(s, busy, done);
        note($sformatf("round %0d: 400 cycles into the walk with the recall held: BUSY %0d DONE %0d",
                       round, busy, done));
        check(busy && !done, "the walk ended while the Owned line was held for a recall");
        check(open_track(4, line, 16'h0001, `BBL_REQ_WT), "the write ended while its recall was held");
        hold_answers(13, s, 0);
        walk_wait(s, 20000);
      end
    join

    // The walk recalled the other three words and wrote the line
    owners = '{default: -1};
    expect_owners($sformatf("round %0d, after the walk", round), line, owners);
    check_memory(line, $sformatf("round %0d, after the walk", round));
    load_words(6, line, 16'h000F);
    run_round();
  end
  check_all_exact_counters("after the walks over held Owned lines");
endtask

// Tag errors in a set whose every way holds a line that no agent owns
task automatic test_tag_error_clean_set();
  int s = 0;
  int way = 9;
  int bit_index = 3;
  longint count_before;
  longint count_after;
  quiet_noc();
  hold_l2_lines();

  for (int round = 0; round < 2; round++) begin
    bit double = round == 1;
    int set_index = 36 + round;
    laddr_t incoming = make_line(s, set_index, 5950);
    laddr_t lines[16];
    string kind = "corrected tag";
    if (double) kind = "uncorrectable tag";

    // Fill every way of the set with lines read from memory
    for (int k = 0; k < 16; k++) begin
      lines[k] = make_line(s, set_index, 5900 + k);
      load_words(4 + k % 8, lines[k], 16'h0001, VAR_WORD);
    end
    run_round();

    // Refill one way; the fill's tag write takes the flip
    set_class_ways(1, 16'(1 << way));
    arm_injection(s, `BBL_ARRAY_TAG, double, bit_index, way);
    g_cu[4].u_cu.probe_read(incoming, 16'h0001);
    wait_quiet();
    set_class_ways(1, 16'hFFFF);
    check_injection_used($sformatf("tag of way %0d", way));
    read_count(s, double ? `BBL_SREG_UE_COUNT : `BBL_SREG_CE_COUNT, count_before);

    // Look the set up again, which finds the flipped tag
    note_used(incoming);
    load_words(5, incoming, 16'h0001, VAR_WORD);
    run_round();
    read_count(s, double ? `BBL_SREG_UE_COUNT : `BBL_SREG_CE_COUNT, count_after);
    note($sformatf("%s tag flip in a set of clean lines: %s moved by %0d",
                   double ? "double" : "single", double ? "UE_COUNT" : "CE_COUNT",
                   count_after - count_before));
    check(count_after > count_before, $sformatf(
          "%s did not move for a tag error", double ? "UE_COUNT" : "CE_COUNT"));
    check_err_log(kind, s, `BBL_ARRAY_TAG,
                  double ? -1 : 0, double, incoming, -1, way, flip_syndrome(bit_index, double),
                  err_entry);
    clear_errors(s);

    // Read every line of the set back
    for (int k = 0; k < 16; k++) load_words(6 + k % 6, lines[k], 16'h0001, VAR_WORD);
    run_round();
    clear_errors(s);
  end
endtask

// Accelerator requests that meet a corrected directory entry or tag
task automatic test_acc_replay();
  int s = 1;
  int single_bit = 5;
  longint ce_before;
  longint ce_after;
  int corrected = 0;
  quiet_noc();
  hold_l2_lines();
  accs_write_owned();

  for (int round = 0; round < 3; round++) begin
    int way = 3 + round;
    int agent = 12 + round;
    laddr_t line = make_line(s, 52 + round, 6000);
    bit tag = round == 2;
    string flipped = "directory entry";
    int requests;

    // Leave a single flip in the directory entry or the tag of the line
    if (tag) begin
      flipped = "tag";
      set_class_ways(1, 16'(1 << way));
      arm_injection(s, `BBL_ARRAY_TAG, 0, 3, way);
      g_cu[4].u_cu.probe_read(line, 16'h0001);
      wait_quiet();
      set_class_ways(1, 16'hFFFF);
      check_injection_used("tag of the line");
    end else begin
      place_line(4, line, way);
      arm_injection(s, `BBL_ARRAY_DIR, 0, single_bit, 0);
      add_load(1, byte_addr(line, 15));
      run_round();
      check_injection_used("directory entry of the line");
    end
    read_count(s, `BBL_SREG_CE_COUNT, ce_before);

    // An accelerator reads or writes the line first
    requests = seen_at(s, (round == 1) ? `BBL_REQ_O : `BBL_REQ_V);
    if (round == 1) store_words(agent, line, 16'h0030);
    else load_words(agent, line, 16'h0030);
    run_round();
    read_count(s, `BBL_SREG_CE_COUNT, ce_after);
    note($sformatf("round %0d: ACC%0d %s to a line with a flipped %s: %0d at the slice, CE_COUNT +%0d",
                   round, agent, (round == 1) ? "ReqO" : "ReqV", flipped,
                   seen_at(s, (round == 1) ? `BBL_REQ_O : `BBL_REQ_V) - requests,
                   ce_after - ce_before));
    check(seen_at(s, (round == 1) ? `BBL_REQ_O : `BBL_REQ_V) > requests, $sformatf(
          "round %0d: ACC%0d sent no request to the slice", round, agent));
    check(ce_after >= ce_before + 1, $sformatf(
          "round %0d: the accelerator's request corrected nothing", round));
    if (tag)
      check_err_log("corrected tag", s, `BBL_ARRAY_TAG, 0, 0, line, -1, way, flip_syndrome(3, 0),
                    err_entry);
    else
      check_err_log("corrected directory entry", s, `BBL_ARRAY_DIR, 0, 0, line, -1, way,
                    dir_syndrome(single_bit, 0), err_entry);
    if (ce_after > ce_before) corrected++;
    clear_errors(s);
    load_words(8, line, 16'h8031);
    run_round();
  end
  require_event("accelerator requests that met a corrected entry", corrected);
  check_all_exact_counters("after the accelerator replays");
endtask

// ReqOdata for part of one half, and ReqOdata to a fatal line
task automatic test_odata_half_fatal();
  laddr_t owned_line = make_line(0, 40, 6100);
  laddr_t fresh_line = make_line(0, 41, 6100);
  laddr_t fatal_line = make_line(1, 42, 6100);
  int dir_bit = build_acc ? 1 : dir_entry_bits() + dir_check_bits() - 2;
  int shapes_before[4];
  int fatal_before;
  int poisoned_before;
  quiet_noc();
  hold_l2_lines();
  acc_config = '{default: acc_cfg(1, `BBL_ACFG_RTYPE_ODATA, 0, `BBL_ACFG_WTYPE_WT)};
  configure_accs();
  show_odata = 1;
  shapes_before = odata_shape_seen;

  // Read two words of a half whose other half ACC12 owns, and two words of a line no one holds
  store_words(12, owned_line, 16'hFF00);
  run_round();
  load_words(12, owned_line, 16'h0003);
  load_words(13, fresh_line, 16'h0030);
  run_round();
  for (int k = 0; k < 4; k++)
    note($sformatf("ReqOdata of %s: %0d", shape_name(k), odata_shape_seen[k] - shapes_before[k]));
  require_event("ReqOdata for two to eight words of one half",
                odata_shape_seen[SHAPE_ONE_HALF] - shapes_before[SHAPE_ONE_HALF]);

  // Make a line fatal, then read it from ACC14 with ReqOdata and from CPU2 with ReqS
  make_fatal(fatal_line, 6, dir_bit);
  fatal_line_set[fatal_line] = 1;
  fatal_before = odata_fatal_seen;
  poisoned_before = bbl_ref_pkg::got_count[14][`BBL_RSP_ODATA];
  load_words(14, fatal_line, 16'h0006);
  run_round();
  note($sformatf("ReqOdata to the fatal line: %0d, RspOdata to ACC14: %0d",
                 odata_fatal_seen - fatal_before,
                 bbl_ref_pkg::got_count[14][`BBL_RSP_ODATA] - poisoned_before));
  require_event("ReqOdata to a fatal line", odata_fatal_seen - fatal_before);

  // Give the words back; the ReqWB to the fatal line is dropped and the line still reads poisoned
  flush_acc(2);
  load_words(2, fatal_line, 16'h0001);
  load_words(9, fatal_line, 16'h0006);
  run_round();
  clear_errors(1);
  show_odata = 0;
  check_all_exact_counters("after the ReqOdata cases");
endtask

// Requests from agents whose CLASS_MAP code is 3, which the home takes as ACC
task automatic test_class_code_three();
  int s = 2;
  laddr_t lines[3];
  logic [31:0] map = `BBL_CLASS_MAP_RESET;
  logic [31:0] readback;
  logic [31:0] expected;
  longint lookups[3];
  longint lookups_after[3];
  int sent_before;
  int sent_after;
  quiet_noc();
  hold_l2_lines();
  accs_write_owned();
  for (int k = 0; k < 3; k++) lines[k] = make_line(s, 10 + k, 6200);

  // Move CU4 and ACC14, both idle and owning nothing, to code 3
  map[9:8] = 2'd3;
  map[29:28] = 2'd3;
  u_llc_apb.write(`BBL_REG_CLASS_MAP, map);
  class_map = map;
  expected = map;
  expected[9:8] = `BBL_CLASS_ACC;
  expected[29:28] = `BBL_CLASS_ACC;
  u_llc_apb.read(`BBL_REG_CLASS_MAP, readback);
  note($sformatf("CLASS_MAP written %h, reads %h", map, readback));
  check(readback == expected, $sformatf("CLASS_MAP reads %h, expected %h", readback, expected));
  for (int c = 0; c < 3; c++) read_counter(s, c, `BBL_CNT_LOOKUPS, lookups[c]);
  sent_before = 0;
  for (int t = 1; t <= `BBL_REQ_WTFWD; t++) sent_before += sent_by(4, 4, 5'(t)) + sent_by(14, 14, 5'(t));

  // Read and write through CU4, and own and read words in ACC14
  load_words(4, lines[0], 16'h0003, VAR_WORD);
  store_words(4, lines[1], 16'h0001);
  store_words(14, lines[2], 16'h00F0);
  load_words(14, lines[0], 16'h0100);
  run_round();
  flush_acc(2);
  wait_quiet();
  sent_after = 0;
  for (int t = 1; t <= `BBL_REQ_WTFWD; t++) sent_after += sent_by(4, 4, 5'(t)) + sent_by(14, 14, 5'(t));
  for (int c = 0; c < 3; c++) read_counter(s, c, `BBL_CNT_LOOKUPS, lookups_after[c]);
  note($sformatf("requests from class code 3: %0d; slice %0d LOOKUPS moved CPU %0d CU %0d ACC %0d",
                 sent_after - sent_before, s, lookups_after[0] - lookups[0],
                 lookups_after[1] - lookups[1], lookups_after[2] - lookups[2]));
  require_event("requests from agents of class code 3", sent_after - sent_before);
  check(lookups_after[2] - lookups[2] == longint'(sent_after - sent_before) &&
            lookups_after[1] == lookups[1], $sformatf(
        "the %0d requests of code 3 moved ACC LOOKUPS by %0d and CU LOOKUPS by %0d",
        sent_after - sent_before, lookups_after[2] - lookups[2], lookups_after[1] - lookups[1]));

  // A ReqS is no request of an accelerator cache, so it is refused under code 3
  if (build_acc) begin
    knob_allow_illegal = 1;
    g_cu[4].u_cu.expect_errors = 1;
    send_illegal("ReqS from CU4 under code 3", `BBL_REQ_S, lines[0], 16'hFFFF, AGENTS + s, 0,
                 `BBL_ERR_CLASS);
    g_cu[4].u_cu.expect_errors = 0;
    knob_allow_illegal = 0;
  end

  // Restore the map and read the words back from their usual classes
  u_llc_apb.write(`BBL_REG_CLASS_MAP, `BBL_CLASS_MAP_RESET);
  class_map = `BBL_CLASS_MAP_RESET;
  load_words(5, lines[1], 16'h0001);
  load_words(15, lines[2], 16'h00F0);
  load_words(0, lines[0], 16'h0003);
  run_round();
  check_all_exact_counters("after the requests of code 3");
endtask

// Fills while a class's way mask is zero, which acts as all ones
task automatic test_way_mask_zero();
  int s = 0;
  logic [31:0] value;
  int classes[2] = '{1, 2};
  quiet_noc();
  hold_l2_lines();
  accs_write_owned();

  foreach (classes[i]) begin
    int cls = classes[i];
    int set_index = 44 + i;
    laddr_t lines[16];
    longint hits;
    longint misses;
    longint hits_after;
    longint misses_after;
    longint reads_before;
    longint writes_before;

    // Fill sixteen lines of one set under a zero mask
    set_class_ways(cls, 16'h0000);
    u_llc_apb.read(12'(`BBL_REG_WAYS_CPU + 4 * cls), value);
    check(value == 0, $sformatf("way mask of class %0d reads %h after writing 0", cls, value));
    read_hits(s, cls, hits, misses);
    writes_before = axi_writes(s);
    for (int k = 0; k < 16; k++) begin
      lines[k] = make_line(s, set_index, 6300 + k);
      if (cls == 1) load_words(4 + k % 8, lines[k], 16'h0001, VAR_WORD);
      else store_words(12 + k % 4, lines[k], 16'(1 << k));
    end
    run_round();
    read_hits(s, cls, hits_after, misses_after);
    note($sformatf("class %0d, way mask 0: sixteen new lines moved MISSES by %0d and HITS by %0d",
                   cls, misses_after - misses, hits_after - hits));
    check(misses_after - misses == 16, $sformatf(
          "sixteen new lines under a zero mask moved MISSES by %0d", misses_after - misses));

    // Every line stays: compute units read them again, which hits and goes to no memory
    read_hits(s, 1, hits, misses);
    reads_before = axi_reads(s);
    for (int k = 0; k < 16; k++) load_words(4 + (k + 3) % 8, lines[k], 16'(1 << k), VAR_WORD);
    run_round();
    read_hits(s, 1, hits_after, misses_after);
    note($sformatf(
         "class %0d, way mask 0: reads of the sixteen lines moved CU HITS by %0d and MISSES by %0d, %0d memory reads, %0d memory writes",
         cls, hits_after - hits, misses_after - misses, axi_reads(s) - reads_before,
         axi_writes(s) - writes_before));
    check(hits_after - hits == 16 && misses_after == misses, $sformatf(
          "reads of sixteen lines filled under a zero mask: %0d hits, %0d misses",
          hits_after - hits, misses_after - misses));
    check(axi_reads(s) == reads_before, $sformatf(
          "%0d lines filled under a zero mask had left the LLC", axi_reads(s) - reads_before));
    check(axi_writes(s) == writes_before, $sformatf(
          "%0d lines were written back while sixteen fitted the set", axi_writes(s) - writes_before));
    set_class_ways(cls, 16'hFFFF);
  end
  check_all_exact_counters("after the fills under a zero mask");
endtask
