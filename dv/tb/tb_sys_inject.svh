// Error injection under back-to-back writes

// Requests taken at one slice port, that slice's memory reads and fills, and ERR_INJECT writes
typedef struct {
  longint cycle;
  hdr_t   hdr;
} port_req_t;

int inject_watch_slice = -1;
port_req_t inject_reqs[$];
laddr_t inject_reads[$];
laddr_t inject_read_ids[int];
laddr_t inject_fills[$];
longint inject_fill_cycles[$];
longint inject_apb_cycle = -1;

// Words of one line as they reach one agent
int line_watch_agent = -1;
laddr_t line_watch_addr;
line_t line_watch_data;
mask_t line_watch_poison;
mask_t line_watch_seen;

always @(posedge clk) begin
  if (inject_watch_slice >= 0 && slice_req_valid[inject_watch_slice])
    inject_reqs.push_back('{cycle, unpack_hdr(slice_req_flit[inject_watch_slice*REQ_W+:`BBL_HDR_W])});
  if (inject_watch_slice >= 0 && axi_arvalid[inject_watch_slice] && axi_arready[inject_watch_slice]) begin
    inject_reads.push_back(laddr_t'(axi_araddr[inject_watch_slice*40+6+:`BBL_LINE_ADDR_W]));
    inject_read_ids[int'(axi_arid[inject_watch_slice*4+:4])] = inject_reads[$];
  end
  if (inject_watch_slice >= 0 && axi_rvalid[inject_watch_slice] && axi_rready[inject_watch_slice] &&
      axi_rlast[inject_watch_slice] && inject_read_ids.exists(int'(axi_rid[inject_watch_slice*4+:4]))) begin
    inject_fills.push_back(inject_read_ids[int'(axi_rid[inject_watch_slice*4+:4])]);
    inject_fill_cycles.push_back(cycle);
  end
  if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == `BBL_REG_ERR_INJECT)
    inject_apb_cycle = cycle;
  if (line_watch_agent >= 0 && agent_rsp_valid[line_watch_agent]) begin
    automatic half_flit_t flit = agent_rsp_flit[line_watch_agent*HALF_W+:HALF_W];
    automatic hdr_t hdr = unpack_hdr(flit[`BBL_HDR_W-1:0]);
    automatic mask_t words = flit_words(hdr);
    if (hdr.addr == line_watch_addr && (hdr.mtype == `BBL_RSP_V || hdr.mtype == `BBL_RSP_S))
      for (int w = 0; w < 16; w++) begin
        if (!words[w]) continue;
        line_watch_data[w*32+:32] = flit[`BBL_FLIT_DATA_LSB+(w%8)*32+:32];
        line_watch_poison[w] = flit[`BBL_FLIT_POISON_LSB+w%8];
        line_watch_seen[w] = 1'b1;
      end
  end
end

// Read a whole line with a ReqV from compute unit 11 and keep what reaches its port
task automatic probe_line(laddr_t line);
  line_watch_addr = line;
  line_watch_data = '0;
  line_watch_poison = '0;
  line_watch_seen = '0;
  line_watch_agent = 11;
  g_cu[11].u_cu.probe_read(line, 16'hFFFF);
  line_watch_agent = -1;
  wait_quiet();
endtask

// Look a line up with a one-word ReqV from compute unit 10, data unchecked
task automatic probe_word(laddr_t line, int word);
  g_cu[10].u_cu.probe_read(line, 16'(1 << word));
  wait_quiet();
endtask

task automatic read_error_counts(int s, output longint ce, output longint ue);
  read_count(s, `BBL_SREG_CE_COUNT, ce);
  read_count(s, `BBL_SREG_UE_COUNT, ue);
endtask

// Hold the request links of the writers to slice s
function automatic void hold_writers(int s, int writers[$], bit hold);
  foreach (writers[i]) u_noc.u_req.hold_pair[s][writers[i]] = hold;
endfunction

function automatic int held_flits(int s, int writers[$]);
  int count = 0;
  bit seen[int];
  foreach (writers[i])
    if (!seen.exists(writers[i])) begin
      seen[writers[i]] = 1;
      count += u_noc.u_req.pair_size(s, writers[i]);
    end
  return count;
endfunction

// Wait until the held links hold the expected flits, then let them go in one cycle
task automatic release_when_held(int s, int writers[$], int expected);
  int waited = 0;
  while (held_flits(s, writers) < expected && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  check(held_flits(s, writers) == expected, $sformatf(
        "%0d of %0d requests reached the held links to slice %0d", held_flits(s, writers),
        expected, s));
  @(posedge clk);
  hold_writers(s, writers, 0);
endtask

// Cycles at which slice s took the requests to the given lines, in the order taken
function automatic void taken_at(laddr_t lines[$], int word, bit writes, output longint cycles[$],
                                 output int order[$], output string text);
  cycles.delete();
  order.delete();
  text = "";
  foreach (inject_reqs[i]) begin
    hdr_t hdr = inject_reqs[i].hdr;
    bit is_write = hdr.mtype == `BBL_REQ_WT || hdr.mtype == `BBL_REQ_WTFWD;
    if (writes && (!is_write || !hdr.mask[word])) continue;
    foreach (lines[k])
      if (hdr.addr == lines[k]) begin
        cycles.push_back(inject_reqs[i].cycle);
        order.push_back(k);
        text = {text, $sformatf(" %s from agent %0d for line %h at cycle %0d;", type_name(
                hdr.mtype), hdr.src, hdr.addr, inject_reqs[i].cycle)};
      end
  end
endfunction

function automatic bit consecutive(longint cycles[$]);
  foreach (cycles[i]) if (i > 0 && cycles[i] != cycles[i-1] + 1) return 0;
  return 1;
endfunction

// Check that the requests to the lines reached slice s in consecutive cycles; returns the order
function automatic void check_back_to_back(string what, int s, laddr_t lines[$], int word,
                                           bit writes, output int order[$]);
  longint cycles[$];
  string text;
  taken_at(lines, word, writes, cycles, order, text);
  note($sformatf("%s: slice %0d took%s", what, s, text));
  check(cycles.size() == lines.size(), $sformatf(
        "%s: slice %0d took %0d requests to the %0d lines", what, s, cycles.size(), lines.size()));
  check(consecutive(cycles), $sformatf(
        "%s: the requests did not reach slice %0d in consecutive cycles", what, s));
endfunction

function automatic int index_of(int order[$], int value);
  foreach (order[i]) if (order[i] == value) return i;
  return -1;
endfunction

// Compare a line read at the port with the model; returns the words that came back poisoned
function automatic mask_t check_line_words(string what, laddr_t line);
  mask_t poisoned = '0;
  check(line_watch_seen == '1, $sformatf(
        "%s: only words %h of line %h reached the reader", what, line_watch_seen, line));
  for (int w = 0; w < 16; w++) begin
    logic [31:0] expected = bbl_ref_pkg::committed_value({line, 4'(w)});
    if (line_watch_poison[w]) begin
      poisoned[w] = 1'b1;
      continue;
    end
    check(line_watch_data[w*32+:32] == expected, $sformatf(
          "%s: word %0d of line %h reads %h, the model expects %h", what, w, line,
          line_watch_data[w*32+:32], expected));
  end
  return poisoned;
endfunction

// Place lines with a compute unit store each, every line in the way given for it
task automatic place_lines(laddr_t lines[$], int ways[$]);
  bit placed[int];
  foreach (ways[i]) begin
    if (placed.exists(ways[i])) continue;
    placed[ways[i]] = 1;
    set_class_ways(1, 16'(1 << ways[i]));
    foreach (lines[k])
      if (ways[k] == ways[i]) add_store(4 + k, byte_addr(lines[k], 0), 32'(rng_next(prog_rng)));
    run_round();
  end
  set_class_ways(1, 16'hFFFF);
endtask

// Back-to-back data writes, counted over the test
int b2b_rounds = 0;
int b2b_first_flipped = 0;
int b2b_mixed_classes = 0;
int b2b_one_agent = 0;
int b2b_same_set = 0;

// One round: arm a data flip, let two or three writes of the chosen word reach slice s in
// consecutive cycles, then read every line back
task automatic data_round(int round, int s, bit double, int kind);
  int word = rng_below(prog_rng, 16);
  int bit_index = rng_below(prog_rng, double ? 38 : 39);
  int base_way = rng_below(prog_rng, 16);
  laddr_t lines[$];
  int ways[$];
  int writers[$];
  int order[$];
  int flipped[$];
  mask_t poisoned[$];
  longint ce_before;
  longint ue_before;
  longint ce_after;
  longint ue_after;
  err_log_t entry;
  string what;
  string kinds[4] = '{"two compute units", "two compute units and an accelerator",
                      "one compute unit", "two compute units, one set"};

  // Lines and their writers
  case (kind)
    0: writers = '{4, 5};
    1: writers = '{6, 7, 12};
    2: writers = '{8, 8, 8};
    default: writers = '{9, 10};
  endcase
  foreach (writers[k]) begin
    int set_index = (kind == 3) ? 8 + 3 * round : 8 + 3 * round + k;
    lines.push_back(make_line(s, set_index, 6000 + 4 * round + k));
    ways.push_back((kind == 3) ? (base_way + 7 * k) % 16 : base_way);
  end
  what = $sformatf("data round %0d (%s, %s flip of bit %0d in word %0d, slice %0d)", round,
                   kinds[kind], double ? "double" : "single", bit_index, word, s);
  note({what, ": start"});
  place_lines(lines, ways);

  // Arm, hold the writes in the NoC and let them go together
  clear_errors(s);
  read_error_counts(s, ce_before, ue_before);
  arm_injection(s, `BBL_ARRAY_DATA, double, bit_index, word);
  hold_writers(s, writers, 1);
  foreach (writers[k]) add_store(writers[k], byte_addr(lines[k], word), 32'(rng_next(prog_rng)));
  inject_reqs.delete();
  inject_watch_slice = s;
  fork
    run_round();
    release_when_held(s, writers, writers.size());
  join
  inject_watch_slice = -1;
  check_back_to_back(what, s, lines, word, 1, order);
  check_injection_used(what);

  // Read each line alone, so every error belongs to one line
  foreach (lines[k]) begin
    longint ce_line;
    longint ue_line;
    mask_t words;
    read_error_counts(s, ce_line, ue_line);
    probe_line(lines[k]);
    words = check_line_words(what, lines[k]);
    read_error_counts(s, ce_after, ue_after);
    note($sformatf("%s: line %h read, CE_COUNT +%0d, UE_COUNT +%0d, poisoned words %h", what,
                   lines[k], ce_after - ce_line, ue_after - ue_line, words));
    poisoned.push_back(words);
    if ((double ? ue_after - ue_line : ce_after - ce_line) != 0 || words != 0) flipped.push_back(k);
  end

  // Exactly one write took the flip
  read_error_counts(s, ce_after, ue_after);
  check(flipped.size() == 1, $sformatf("%s: %0d lines read back with an error, expected one", what,
                                       flipped.size()));
  check(ce_after - ce_before == (double ? 0 : 1) && ue_after - ue_before == (double ? 1 : 0),
        $sformatf("%s: CE_COUNT +%0d and UE_COUNT +%0d, expected +%0d and +%0d", what, ce_after -
                  ce_before, ue_after - ue_before, double ? 0 : 1, double ? 1 : 0));
  foreach (poisoned[k])
    check(poisoned[k] == ((double && flipped.size() == 1 && flipped[0] == k) ? mask_t'(1 << word) :
                          '0), $sformatf(
          "%s: line %h read back with poisoned words %h", what, lines[k], poisoned[k]));
  if (flipped.size() == 1) begin
    int k = flipped[0];
    int position = index_of(order, k);
    note($sformatf("%s: the write to line %h, taken %0d of %0d, holds the flip", what, lines[k],
                   position + 1, order.size()));
    check_err_log(what, s, `BBL_ARRAY_DATA, double, 0, lines[k], word, ways[k], flip_syndrome(
                  bit_index, double), entry);
    check(!entry.info[1], $sformatf("%s: OVERFLOW set after one error", what));
    check_cause(s, double ? 5'b00010 : 5'b00001, what);
    if (double) bbl_ref_pkg::expect_poison[{lines[k], 4'(word)}] = 1;
    if (position == 0) b2b_first_flipped++;
  end
  clear_errors(s);
  b2b_rounds++;
  if (kind == 1) b2b_mixed_classes++;
  if (kind == 2) b2b_one_agent++;
  if (kind == 3) b2b_same_set++;
endtask

task automatic test_inject_back_to_back();
  quiet_noc();
  hold_l2_lines();
  acc_config[0] = acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT);
  set_active(16'h1000);
  configure_accs();
  for (int round = 0; round < 16; round++)
    data_round(round, round % SLICES, round % 2, (round / 2) % 4);
  require_event("rounds with back-to-back data writes", b2b_rounds);
  require_event("rounds with writers of two classes", b2b_mixed_classes);
  require_event("rounds with writes of one compute unit", b2b_one_agent);
  require_event("rounds with writes to one set", b2b_same_set);
  note($sformatf("the first write taken held the flip in %0d of %0d rounds", b2b_first_flipped,
                 b2b_rounds));
endtask

// Misses of lines in two or three sets reach the slice back to back, each filling the chosen way.
// Which tag write takes the flip follows the fills, whose data the memory model may interleave.
// A set is looked up once after the fills.
task automatic test_inject_back_to_back_tag();
  int rounds = 0;
  int first_read_flipped = 0;
  int first_fill_flipped = 0;
  int fill_rounds = 0;
  quiet_noc();
  hold_l2_lines();
  for (int round = 0; round < 8; round++) begin
    int s = (round + 1) % SLICES;
    bit double = round % 2;
    int way = rng_below(prog_rng, 16);
    int bit_index = rng_below(prog_rng, 12);
    int count = 2 + (round / 2) % 2;
    int writers[$] = '{4, 5, 6};
    laddr_t lines[$];
    int order[$];
    int flipped[$];
    longint ce_before;
    longint ue_before;
    longint ce_after;
    longint ue_after;
    bit fills_together = 0;
    logic [31:0] retries_before;
    logic [31:0] retries_after;
    err_log_t entry;
    string what = $sformatf("tag round %0d (%s flip of bit %0d in way %0d, slice %0d, %0d misses)",
                            round, double ? "double" : "single", bit_index, way, s, count);
    writers = writers[0:count-1];
    for (int k = 0; k < count; k++) lines.push_back(make_line(s, 8 + 3 * round + k, 6500 + round));
    clear_errors(s);
    read_error_counts(s, ce_before, ue_before);
    u_llc_apb.read(counter_reg(s, 1, `BBL_CNT_RETRIES), retries_before);

    // Every miss fills the chosen way
    set_class_ways(1, 16'(1 << way));
    arm_injection(s, `BBL_ARRAY_TAG, double, bit_index, way);
    hold_writers(s, writers, 1);
    inject_reqs.delete();
    inject_reads.delete();
    inject_read_ids.delete();
    inject_fills.delete();
    inject_fill_cycles.delete();
    inject_watch_slice = s;
    fork
      if (count > 0) g_cu[4].u_cu.probe_read(lines[0], 16'h0001);
      if (count > 1) g_cu[5].u_cu.probe_read(lines[1], 16'h0001);
      if (count > 2) g_cu[6].u_cu.probe_read(lines[2], 16'h0001);
      release_when_held(s, writers, count);
    join
    wait_quiet();
    inject_watch_slice = -1;
    set_class_ways(1, 16'hFFFF);
    check_back_to_back(what, s, lines, 0, 0, order);
    begin
      string text = "";
      foreach (inject_reads[i]) text = {text, $sformatf(" %h", inject_reads[i])};
      text = {text, ", data back in order:"};
      foreach (inject_fills[i])
        text = {text, $sformatf(" %h (last beat at cycle %0d)", inject_fills[i], inject_fill_cycles[i])};
      foreach (inject_fill_cycles[i])
        if (i > 0 && inject_fill_cycles[i] == inject_fill_cycles[i-1] + 1) fills_together = 1;
      if (fills_together) fill_rounds++;
      u_llc_apb.read(counter_reg(s, 1, `BBL_CNT_RETRIES), retries_after);
      note($sformatf("%s: memory reads in order:%s; CU RETRIES +%0d", what, text, retries_after -
                     retries_before));
    end
    check_injection_used(what);

    // Look each set up once
    foreach (lines[k]) begin
      longint ce_line;
      longint ue_line;
      read_error_counts(s, ce_line, ue_line);
      probe_word(lines[k], 1);
      read_error_counts(s, ce_after, ue_after);
      note($sformatf("%s: line %h looked up, CE_COUNT +%0d, UE_COUNT +%0d", what, lines[k],
                     ce_after - ce_line, ue_after - ue_line));
      if (ce_after != ce_line || ue_after != ue_line) flipped.push_back(k);
    end

    // One set holds the error, of the kind armed
    read_error_counts(s, ce_after, ue_after);
    check(flipped.size() == 1, $sformatf("%s: %0d sets looked up with an error, expected one",
                                         what, flipped.size()));
    if (double)
      check(ue_after > ue_before && ce_after == ce_before, $sformatf(
            "%s: CE_COUNT +%0d and UE_COUNT +%0d, expected UE_COUNT alone to move", what, ce_after -
            ce_before, ue_after - ue_before));
    else
      check(ce_after > ce_before && ue_after == ue_before, $sformatf(
            "%s: CE_COUNT +%0d and UE_COUNT +%0d, expected CE_COUNT alone to move", what, ce_after -
            ce_before, ue_after - ue_before));
    if (flipped.size() == 1) begin
      int k = flipped[0];
      note($sformatf("%s: the miss of line %h, taken %0d of %0d, holds the flip", what, lines[k],
                     index_of(order, k) + 1, order.size()));
      if (inject_reads.size() != 0 && inject_reads[0] == lines[k]) first_read_flipped++;
      if (inject_fills.size() != 0 && inject_fills[0] == lines[k]) first_fill_flipped++;
      check_err_log(what, s, `BBL_ARRAY_TAG, double ? -1 : 0, double, lines[k], -1, way,
                    flip_syndrome(bit_index, double), entry);
      check_cause(s, double ? 5'b00100 : 5'b00001, what);
      if (double) lose_line(lines[k]);
    end
    clear_errors(s);
    rounds++;
  end
  require_event("rounds with misses taken back to back", rounds);
  require_event("rounds with fills whose last data beats came in consecutive cycles", fill_rounds);
  note($sformatf(
       "the miss that read memory first held the flip in %0d of %0d rounds, the miss whose data came back first in %0d",
       first_read_flipped, rounds, first_fill_flipped));
endtask

// ReqS from two or three compute units to Valid lines in different sets; each writes the line's
// directory entry, and the requests reach the slice back to back
task automatic test_inject_back_to_back_dir();
  int rounds = 0;
  int entry_bits = dir_entry_bits() + dir_check_bits();
  quiet_noc();
  hold_l2_lines();
  for (int round = 0; round < 8; round++) begin
    int s = (round + 2) % SLICES;
    bit double = round % 2;
    int bit_index = rng_below(prog_rng, entry_bits - 1);
    int count = 2 + (round / 2) % 2;
    int way = rng_below(prog_rng, 16);
    int writers[$] = '{4, 5, 6};
    laddr_t lines[$];
    int ways[$];
    int order[$];
    int flipped[$];
    longint ce_before;
    longint ue_before;
    longint ce_after;
    longint ue_after;
    err_log_t entry;
    string what = $sformatf(
        "directory round %0d (%s flip of bit %0d, slice %0d, %0d ReqS)", round, double ? "double" :
        "single", bit_index, s, count);
    writers = writers[0:count-1];
    for (int k = 0; k < count; k++) begin
      lines.push_back(make_line(s, 8 + 3 * round + k, 6700 + round));
      ways.push_back(way);
    end
    place_lines(lines, ways);
    clear_errors(s);
    read_error_counts(s, ce_before, ue_before);

    // Each ReqS adds a sharer, so it writes the entry
    arm_injection(s, `BBL_ARRAY_DIR, double, bit_index, 0);
    hold_writers(s, writers, 1);
    foreach (writers[k]) add_load(writers[k], byte_addr(lines[k], 1), VAR_SHARED);
    inject_reqs.delete();
    inject_watch_slice = s;
    fork
      run_round();
      release_when_held(s, writers, count);
    join
    inject_watch_slice = -1;
    check_back_to_back(what, s, lines, 0, 0, order);
    check_injection_used(what);

    // Look each line up once
    foreach (lines[k]) begin
      longint ce_line;
      longint ue_line;
      read_error_counts(s, ce_line, ue_line);
      probe_word(lines[k], 2);
      read_error_counts(s, ce_after, ue_after);
      note($sformatf("%s: line %h looked up, CE_COUNT +%0d, UE_COUNT +%0d", what, lines[k],
                     ce_after - ce_line, ue_after - ue_line));
      if (ce_after != ce_line || ue_after != ue_line) flipped.push_back(k);
    end

    // One entry holds the error, of the kind armed
    read_error_counts(s, ce_after, ue_after);
    check(flipped.size() == 1, $sformatf("%s: %0d lines looked up with an error, expected one",
                                         what, flipped.size()));
    if (double)
      check(ue_after > ue_before && ce_after == ce_before, $sformatf(
            "%s: CE_COUNT +%0d and UE_COUNT +%0d, expected UE_COUNT alone to move", what, ce_after -
            ce_before, ue_after - ue_before));
    else
      check(ce_after == ce_before + 1 && ue_after == ue_before, $sformatf(
            "%s: CE_COUNT +%0d and UE_COUNT +%0d, expected +1 and +0", what, ce_after - ce_before,
            ue_after - ue_before));
    if (flipped.size() == 1) begin
      int k = flipped[0];
      note($sformatf("%s: the ReqS of line %h, taken %0d of %0d, holds the flip", what, lines[k],
                     index_of(order, k) + 1, order.size()));
      check_err_log(what, s, `BBL_ARRAY_DIR, double ? -1 : 0, double, lines[k], -1, ways[k],
                    dir_syndrome(bit_index, double), entry);
      check_cause(s, double ? 5'b00100 : 5'b00001, what);
      if (double) for (int w = 0; w < 16; w++) bbl_ref_pkg::expect_poison[{lines[k], 4'(w)}] = 1;
    end
    clear_errors(s);
    rounds++;
  end
  require_event("rounds with back-to-back directory writes", rounds);
endtask

// ERR_INJECT written around the cycle an armed data flip is applied
typedef enum int {
  REARM_REPLACED,
  REARM_BOTH,
  REARM_FIRST_ONLY,
  REARM_NONE
} rearm_result_e;

function automatic string rearm_name(rearm_result_e result);
  case (result)
    REARM_REPLACED: return "second write flipped only (replaced before applied)";
    REARM_BOTH: return "both writes flipped (written at or after the apply)";
    REARM_FIRST_ONLY: return "first write flipped only";
    default: return "no write flipped";
  endcase
endfunction

// One round: arm a flip of word 3, send a ReqWT of word 3 of line A, and write ERR_INJECT again
// apb_wait cycles after the hold on that write starts to lift. Then write word 12 of line B.
task automatic rearm_round(int s, laddr_t line_a, laddr_t line_b, int way_a, int way_b,
                           int apb_wait, logic [31:0] second, output longint offset,
                           output rearm_result_e result);
  logic [31:0] first = inject_value(s, `BBL_ARRAY_DATA, 0, 9, 3);
  int writers[$] = '{4};
  int order[$];
  longint cycles[$];
  string text;
  logic [31:0] value;
  longint ce_0;
  longint ue_0;
  longint ce_1;
  longint ue_1;
  longint ce_2;
  longint ue_2;
  longint ue_end;
  mask_t words;
  err_log_t entry;
  bit armed_again = second[`BBL_INJ_ARMED_BIT];
  laddr_t lines[$] = '{line_a};
  string what;

  clear_errors(s);
  read_error_counts(s, ce_0, ue_0);
  u_llc_apb.write(`BBL_REG_ERR_INJECT, first);
  hold_writers(s, writers, 1);
  add_store(4, byte_addr(line_a, 3), 32'(rng_next(prog_rng)));
  inject_reqs.delete();
  inject_watch_slice = s;
  inject_apb_cycle = -1;
  fork
    run_round();
    begin
      while (held_flits(s, writers) == 0) @(posedge clk);
      @(posedge clk);
      fork
        begin
          repeat (4) @(posedge clk);
          hold_writers(s, writers, 0);
        end
        begin
          repeat (apb_wait) @(posedge clk);
          u_llc_apb.write(`BBL_REG_ERR_INJECT, second);
        end
      join
    end
  join
  inject_watch_slice = -1;
  taken_at(lines, 3, 1, cycles, order, text);
  offset = (cycles.size() == 1) ? inject_apb_cycle - cycles[0] : -1000;
  what = $sformatf("re-arm with %s, ERR_INJECT written %0d cycles after the write to line A was taken",
                   armed_again ? "ARMED" : "ARMED clear", offset);
  check(cycles.size() == 1, $sformatf("%s: slice %0d took %0d writes of line A", what, s, cycles.size()
        ));

  // The written value stays, armed or not
  u_llc_apb.read(`BBL_REG_ERR_INJECT, value);
  check(value == second, $sformatf("%s: ERR_INJECT reads %h, %h was written", what, value, second));

  // Line B takes the second injection when it was armed
  add_store(5, byte_addr(line_b, 12), 32'(rng_next(prog_rng)));
  run_round();
  u_llc_apb.read(`BBL_REG_ERR_INJECT, value);
  if (armed_again)
    check(!value[`BBL_INJ_ARMED_BIT], $sformatf(
          "%s: ERR_INJECT still armed (%h) after the write of word 12 of line B", what, value));
  else check(value == second, $sformatf("%s: ERR_INJECT reads %h after line B, %h was written",
                                        what, value, second));

  // Read both lines, each alone
  probe_line(line_a);
  words = check_line_words(what, line_a);
  check(words == 0, $sformatf("%s: line A read back with poisoned words %h", what, words));
  read_error_counts(s, ce_1, ue_1);
  probe_line(line_b);
  words = check_line_words(what, line_b);
  check(words == 0, $sformatf("%s: line B read back with poisoned words %h", what, words));
  read_error_counts(s, ce_2, ue_2);
  check(ue_2 == ue_0, $sformatf("%s: UE_COUNT +%0d after single flips", what, ue_2 - ue_0));
  if (ce_1 - ce_0 == 1 && ce_2 - ce_1 == 1) result = REARM_BOTH;
  else if (ce_1 == ce_0 && ce_2 - ce_1 == 1) result = REARM_REPLACED;
  else if (ce_1 - ce_0 == 1 && ce_2 == ce_1) result = REARM_FIRST_ONLY;
  else result = REARM_NONE;
  note($sformatf("%s: CE_COUNT +%0d for line A, +%0d for line B: %s", what, ce_1 - ce_0, ce_2 -
                 ce_1, rearm_name(result)));
  if (armed_again)
    check(result == REARM_BOTH || result == REARM_REPLACED, $sformatf(
          "%s: %s, but the written ARMED must flip line B in every case", what, rearm_name(result)));
  else
    check(result == REARM_FIRST_ONLY || result == REARM_NONE, $sformatf(
          "%s: %s, but ARMED was written clear", what, rearm_name(result)));

  // The log keeps the first error
  if (result == REARM_BOTH || result == REARM_FIRST_ONLY) begin
    check_err_log(what, s, `BBL_ARRAY_DATA, 0, 0, line_a, 3, way_a, flip_syndrome(9, 0), entry);
    check(entry.info[1] == (result == REARM_BOTH), $sformatf(
          "%s: OVERFLOW %0d with %0d errors", what, entry.info[1], result == REARM_BOTH ? 2 : 1));
  end else if (result == REARM_REPLACED) begin
    check_err_log(what, s, `BBL_ARRAY_DATA, 0, 0, line_b, 12, way_b, flip_syndrome(20, 0), entry);
    check(!entry.info[1], $sformatf("%s: OVERFLOW set after one error", what));
  end
  clear_errors(s);
endtask

task automatic test_inject_rearm();
  int s = 2;
  laddr_t line_a = make_line(s, 50, 6800);
  laddr_t line_b = make_line(s, 51, 6800);
  laddr_t lines[$] = '{line_a, line_b};
  int ways[$] = '{4, 11};
  logic [31:0] rearm = inject_value(s, `BBL_ARRAY_DATA, 0, 20, 12);
  logic [31:0] disarm = inject_value(s, `BBL_ARRAY_DATA, 1, 20, 12);
  longint offsets[$];
  rearm_result_e results[$];
  int waits[$];
  int first_applied = -1;
  int replaced = 0;
  int both = 0;
  disarm[`BBL_INJ_ARMED_BIT] = 1'b0;
  quiet_noc();
  hold_l2_lines();
  place_lines(lines, ways);

  // Sweep the write from before the ReqWT reaches the slice to well after its data write
  for (int apb_wait = 0; apb_wait < 16; apb_wait++) begin
    longint offset;
    rearm_result_e result;
    rearm_round(s, line_a, line_b, ways[0], ways[1], apb_wait, rearm, offset, result);
    offsets.push_back(offset);
    results.push_back(result);
    waits.push_back(apb_wait);
    if (result == REARM_REPLACED) replaced++;
    if (result == REARM_BOTH) both++;
    if (result != REARM_REPLACED && first_applied < 0) first_applied = offsets.size() - 1;
  end

  // One switch from replaced to applied, and the apply cycle and the one after both swept
  foreach (results[i])
    if (first_applied >= 0 && i > first_applied)
      check(results[i] != REARM_REPLACED, $sformatf(
            "ERR_INJECT written %0d cycles after the write replaced the injection, though at %0d it was already applied",
            offsets[i], offsets[first_applied]));
  check(replaced > 0, "no ERR_INJECT write of the sweep came before the injection was applied");
  check(first_applied > 0 && first_applied + 1 < offsets.size() &&
        offsets[first_applied+1] == offsets[first_applied] + 1, $sformatf(
        "the sweep does not cover the apply cycle and the cycle after (first applied at entry %0d)",
        first_applied));
  if (first_applied < 0) return;
  note($sformatf(
       "ERR_INJECT writes %0d cycles or more after the ReqWT was taken came at or after the apply: %0d rounds replaced, %0d with both flips",
       offsets[first_applied], replaced, both));

  // Around the apply cycle, writes with ARMED clear keep their value and arm nothing
  for (int i = first_applied - 2; i <= first_applied + 2; i++) begin
    longint offset;
    rearm_result_e result;
    if (i < 0 || i >= waits.size()) continue;
    rearm_round(s, line_a, line_b, ways[0], ways[1], waits[i], disarm, offset, result);
    check(offset == offsets[i], $sformatf(
          "a write after a wait of %0d cycles came %0d cycles after the ReqWT, %0d in the sweep",
          waits[i], offset, offsets[i]));
    check((result == REARM_FIRST_ONLY) == (offset >= offsets[first_applied]), $sformatf(
          "ERR_INJECT written clear %0d cycles after the write: %s, the sweep applied from %0d",
          offset, rearm_name(result), offsets[first_applied]));
  end
endtask
