// Atomic, forwarded write-through and owner prediction tests

// Port counts for these tests
longint rsp_wtdata_count[SLICES];
longint wtdata_times[$];
bit wtdata_timing = 0;
int wtdata_slice = 0;
int predicted_wtfwd_seen = 0;
int home_wtfwd_seen = 0;
int home_wtfwd_in_writeback = 0;
int predicted_wtfwd_in_writeback = 0;
int predicted_reqv_seen = 0;
int predicted_reqv_pending = 0;
int acc14_releases = 0;
int release_round[laddr_t];
int outstanding_samples[$];
int sample_from = 0;
int sample_to = 0;
longint unsigned atomic_rng;

// Program helpers
function automatic void add_amo(int agent, logic [39:0] addr, logic [3:0] code,
                                logic [63:0] operand, bit wide = 0, bit aq = 0, bit rl = 0);
  op_t op = make_op(OP_AMO, addr, operand[31:0]);
  op.data_hi = operand[63:32];
  op.amo = code;
  op.wide = wide;
  op.aq = aq;
  op.rl = rl;
  add(agent, op);
endfunction

function automatic op_t make_atomic(logic [39:0] addr, logic [3:0] code, logic [63:0] operand,
                                    bit wide = 0, bit aq = 0, bit rl = 0);
  op_t op = make_op(OP_ATOMIC, addr, operand[31:0]);
  op.data_hi = operand[63:32];
  op.amo = code;
  op.wide = wide;
  op.aq = aq;
  op.rl = rl;
  return op;
endfunction

function automatic void add_count(int agent, logic [39:0] addr, bit aq = 0, bit rl = 0);
  op_t op = make_op(OP_COUNT, addr);
  op.aq = aq;
  op.rl = rl;
  add(agent, op);
endfunction

function automatic void add_fence(int agent);
  add(agent, make_op(OP_RELEASE));
endfunction

function automatic logic [31:0] pred_cfg(bit r_en, logic [1:0] r_type, bit r_op, int r_cid, bit w_en,
                                         logic [1:0] w_type, bit w_op, int w_cid);
  logic [31:0] value = acc_cfg(r_en, r_type, w_en, w_type);
  value[`BBL_ACFG_R_OP_BIT] = r_op;
  value[`BBL_ACFG_R_CID_MSB:`BBL_ACFG_R_CID_LSB] = 4'(r_cid);
  value[`BBL_ACFG_W_OP_BIT] = w_op;
  value[`BBL_ACFG_W_CID_MSB:`BBL_ACFG_W_CID_LSB] = 4'(w_cid);
  return value;
endfunction

function automatic void set_cu_outstanding(int limit);
  g_cu[4].u_cu.max_outstanding  = limit;
  g_cu[5].u_cu.max_outstanding  = limit;
  g_cu[6].u_cu.max_outstanding  = limit;
  g_cu[7].u_cu.max_outstanding  = limit;
  g_cu[8].u_cu.max_outstanding  = limit;
  g_cu[9].u_cu.max_outstanding  = limit;
  g_cu[10].u_cu.max_outstanding = limit;
  g_cu[11].u_cu.max_outstanding = limit;
endfunction

function automatic void show_acc_configs();
  for (int i = 0; i < 4; i++) note($sformatf("acc%0d CONFIG %h", 12 + i, acc_config[i]));
endfunction

// A request of this agent on these words that is still open
function automatic bit open_track(int agent, laddr_t line, mask_t mask, logic [4:0] mtype);
  foreach (bbl_ref_pkg::tracks[key]) begin
    if (bbl_ref_pkg::tracks[key].agent == agent && bbl_ref_pkg::tracks[key].mtype == mtype &&
        bbl_ref_pkg::tracks[key].addr == line &&
        (mask & bbl_ref_pkg::tracks[key].mask & ~bbl_ref_pkg::tracks[key].covered) != 0)
      return 1;
  end
  return 0;
endfunction

// Watch atomic answers and forwards at the ports
always @(posedge clk) begin
  for (int k = 0; k < 2 * SLICES; k++) begin
    if (slice_rspi_valid[k]) begin
      automatic hdr_t hdr = unpack_hdr(slice_rspi_flit[k*HALF_W+:`BBL_HDR_W]);
      if (hdr.mtype == `BBL_RSP_WTDATA && (hdr.half == 0 || hdr.mask[7:0] == 0)) begin
        rsp_wtdata_count[k/2]++;
        if (wtdata_timing && k / 2 == wtdata_slice) wtdata_times.push_back(cycle);
      end
    end
  end
  for (int a = 0; a < AGENTS; a++) begin
    if (agent_fwd_valid[a]) begin
      automatic hdr_t hdr = unpack_hdr(agent_fwd_flit[a*HALF_W+:`BBL_HDR_W]);
      automatic bit first = hdr.half == 0 || hdr.mask[7:0] == 0;
      automatic bit predicted = int'(hdr.src) < AGENTS;
      if (first && hdr.mtype == `BBL_FWD_WTFWD) begin
        if (predicted) predicted_wtfwd_seen++;
        else home_wtfwd_seen++;
        if (open_track(a, hdr.addr, hdr.mask, `BBL_REQ_WB)) begin
          if (predicted) predicted_wtfwd_in_writeback++;
          else home_wtfwd_in_writeback++;
        end
      end
      if (first && predicted && hdr.mtype == `BBL_FWD_REQ_V) begin
        predicted_reqv_seen++;
        if (open_track(a, hdr.addr, hdr.mask, `BBL_REQ_ODATA) ||
            open_track(a, hdr.addr, hdr.mask, `BBL_REQ_O))
          predicted_reqv_pending++;
      end
    end
  end
  if (wtdata_timing && wtdata_times.size() >= sample_from && wtdata_times.size() < sample_to) begin
    automatic int total = 0;
    for (int a = FIRST_CU; a < FIRST_ACC; a++) total += bbl_ref_pkg::outstanding(a);
    outstanding_samples.push_back(total);
  end
end

// Release watch on accelerator 14
typedef struct {
  bit     is_release;
  bit     is_store;
  laddr_t line;
  bit     met;
  int     writes_before;
} acc14_op_t;

bit watch_releases = 0;
acc14_op_t acc14_ops[$];
int predicted_writes[laddr_t];
int round_met[12];
int round_waiting[12];
int round_coalesced[12];
int releases_met = 0;
int releases_checked = 0;
int write_overlaps = 0;

// Read the cache's own state through the hierarchy
function automatic bit acc14_write_open(laddr_t line, int skip_txn);
  for (int e = 0; e < 8; e++)
  if (e != skip_txn && g_acc[14].peek_write_open[e] && g_acc[14].peek_write_line[e] == line)
    return 1;
  return 0;
endfunction

function automatic bit acc14_line_coalesced(laddr_t line);
  for (int e = 0; e < 8; e++)
  if (g_acc[14].peek_coalesced[e] && g_acc[14].peek_coalesced_line[e] == line)
    return 1;
  return 0;
endfunction

// Count open write tracks of accelerator 14 on a line, other than one txn
function automatic int acc14_write_tracks(laddr_t line, int skip_txn);
  int count = 0;
  foreach (bbl_ref_pkg::tracks[key]) begin
    if (bbl_ref_pkg::tracks[key].agent == 14 && bbl_ref_pkg::tracks[key].addr == line &&
        key % 32 != skip_txn &&
        (bbl_ref_pkg::tracks[key].mtype == `BBL_FWD_WTFWD ||
         bbl_ref_pkg::tracks[key].mtype == `BBL_REQ_WTFWD ||
         bbl_ref_pkg::tracks[key].mtype == `BBL_REQ_WT))
      count++;
  end
  return count;
endfunction

function automatic int acc14_stores_waiting(laddr_t line);
  int count = 0;
  foreach (acc14_ops[i]) if (acc14_ops[i].is_store && acc14_ops[i].line == line) count++;
  return count;
endfunction

// Check a completed release that met an earlier predicted write
function automatic void check_release_done(acc14_op_t entry);
  laddr_t line = entry.line;
  releases_checked++;
  check(!acc14_write_open(line, -1), $sformatf(
        "acc14 release completed while a write of line %h was still in its MSHR", line));
  check(acc14_write_tracks(line, -1) == 0, $sformatf(
        "acc14 release completed while a write of line %h was unanswered at its port", line));
  check(predicted_writes[line] > entry.writes_before, $sformatf(
        "acc14 release completed without writing out the waiting words of line %h", line));
endfunction

// Count a write of a watched line, and any write sent while an earlier one is open
function automatic void note_acc14_write(hdr_t hdr);
  if (!release_round.exists(hdr.addr)) return;
  if (hdr.mtype != `BBL_FWD_WTFWD && hdr.mtype != `BBL_REQ_WTFWD && hdr.mtype != `BBL_REQ_WT)
    return;
  if (hdr.mtype == `BBL_FWD_WTFWD) predicted_writes[hdr.addr]++;
  if (acc14_write_open(hdr.addr, int'(hdr.txn)) || acc14_write_tracks(hdr.addr, int'(hdr.txn)) != 0)
  begin
    write_overlaps++;
    note($sformatf("acc14 sent %s of line %h txn %0d while an earlier write of the line was open",
                   type_name(hdr.mtype), hdr.addr, hdr.txn));
  end
endfunction

// Follow the releases of accelerator 14 and its writes of the watched lines
always @(posedge clk) begin
  if (g_acc[14].dp_valid && g_acc[14].dp_ready && g_acc[14].dp_op == `BBL_DP_FENCE &&
      g_acc[14].dp_pred[1])
    acc14_releases++;
  if (watch_releases) begin
    if (agent_fwdi_valid[14]) begin
      automatic hdr_t hdr = unpack_hdr(agent_fwdi_flit[14*HALF_W+:`BBL_HDR_W]);
      if (hdr.half == 0 || hdr.mask[7:0] == 0) note_acc14_write(hdr);
    end
    if (agent_req_valid[14]) note_acc14_write(unpack_hdr(agent_req_flit[14*REQ_W+:`BBL_HDR_W]));

    // Record each accepted request, and judge a release when it is accepted
    if (g_acc[14].dp_valid && g_acc[14].dp_ready) begin
      automatic acc14_op_t entry;
      entry.is_release = g_acc[14].dp_op == `BBL_DP_FENCE && g_acc[14].dp_pred[1];
      entry.is_store = g_acc[14].dp_op == `BBL_DP_STORE;
      entry.line = g_acc[14].dp_addr[`BBL_ADDR_W-1:`BBL_OFFSET_W];
      entry.met = 0;
      entry.writes_before = 0;
      if (entry.is_release) begin
        foreach (release_round[line]) begin
          automatic int waiting = acc14_stores_waiting(line);
          automatic bit coalesced = acc14_line_coalesced(line);
          if (acc14_write_open(line, -1) && (waiting != 0 || coalesced)) begin
            entry.met = 1;
            entry.line = line;
            entry.writes_before = predicted_writes.exists(line) ? predicted_writes[line] : 0;
            releases_met++;
            round_met[release_round[line]]++;
            round_waiting[release_round[line]] += waiting;
            if (coalesced) round_coalesced[release_round[line]]++;
          end
        end
      end
      acc14_ops.push_back(entry);
    end
    if (g_acc[14].done_valid) begin
      if (acc14_ops.size() == 0) fail("acc14 completion with no request recorded");
      else begin
        automatic acc14_op_t entry = acc14_ops.pop_front();
        if (entry.met) check_release_done(entry);
      end
    end
  end
end

// Every compute unit and accelerator adds to one word, then all sixteen agents
task automatic test_amo_counter();
  laddr_t line = make_line(2, 12, 2200);
  waddr_t word0 = {line, 4'd0};
  waddr_t word1 = {line, 4'd1};
  logic [31:0] base0;
  logic [31:0] base1;
  int adds0 = 0;
  int adds1 = 0;
  knob_home_atomics = 1;
  acc_config = '{
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 0, `BBL_ACFG_WTYPE_WT),
      acc_cfg(1, `BBL_ACFG_RTYPE_ODATA, 1, `BBL_ACFG_WTYPE_O),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT),
      acc_cfg(1, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WTFWD)
  };
  configure_accs();
  bbl_ref_pkg::mark_counter(byte_addr(line, 0));
  bbl_ref_pkg::mark_counter(byte_addr(line, 1));
  base0 = bbl_ref_pkg::committed_value(word0);
  base1 = bbl_ref_pkg::committed_value(word1);
  note_used(line);

  // Compute units and accelerators, some accelerator adds with aq or rl
  for (int a = FIRST_CU; a < AGENTS; a++) begin
    for (int k = 0; k < 32; k++) begin
      bit second = (k % 4 == 3);
      if (rng_pct(prog_rng, 25)) add_idle(a, rng_below(prog_rng, 24));
      add_count(a, byte_addr(line, second ? 1 : 0), class_agent(a) == 2 && k % 8 == 5,
                class_agent(a) == 2 && k % 8 == 2);
      if (second) adds1++;
      else adds0++;
    end
  end
  all_end_phase();

  // All sixteen agents on word 0
  for (int a = 0; a < AGENTS; a++) begin
    for (int k = 0; k < 12; k++) begin
      if (rng_pct(prog_rng, 25)) add_idle(a, rng_below(prog_rng, 24));
      add_count(a, byte_addr(line, 0));
      adds0++;
    end
  end
  all_end_phase();
  add_final_reads();
  run_programs();
  note($sformatf(
       "word 0: %0d adds from %h, reference final %h; word 1: %0d adds from %h, reference final %h",
       adds0,
       base0,
       bbl_ref_pkg::committed_value(
           word0
       ),
       adds1,
       base1,
       bbl_ref_pkg::committed_value(
           word1
       )
       ));
  check(bbl_ref_pkg::committed_value(word0) == base0 + 32'(adds0), "word 0 final value is not exact");
  check(bbl_ref_pkg::committed_value(word1) == base1 + 32'(adds1), "word 1 final value is not exact");
  require_sent(FIRST_CU, FIRST_ACC - 1, `BBL_REQ_WTDATA);
  require_event("RspWTdata from the home", rsp_wtdata_count[2]);
  require_event("revocations answered by accelerators", sent_by(FIRST_ACC, AGENTS - 1,
                                                                `BBL_RSP_RVK_O));
endtask

// Boundary cases: word, old value, operand and size
typedef struct {
  int          word;
  bit          wide;
  logic [63:0] old_value;
  logic [63:0] operand;
} amo_case_t;

function automatic void amo_cases(ref amo_case_t cases[$]);
  amo_case_t entry;
  cases.delete();
  entry = '{0, 0, 64'h7FFF_FFFF, 64'h8000_0000};
  cases.push_back(entry);
  entry = '{1, 0, 64'hFFFF_FFFF, 64'h0000_0001};
  cases.push_back(entry);
  entry = '{10, 0, 64'h8000_0000, 64'h8000_0000};
  cases.push_back(entry);
  entry = '{11, 0, 64'h0000_0000, 64'hFFFF_FFFF};
  cases.push_back(entry);
  entry = '{2, 1, 64'h7FFF_FFFF_FFFF_FFFF, 64'h8000_0000_0000_0000};
  cases.push_back(entry);
  entry = '{4, 1, 64'hFFFF_FFFF_FFFF_FFFF, 64'h0000_0000_0000_0001};
  cases.push_back(entry);
  entry = '{6, 1, 64'h0000_0000_8000_0000, 64'h0000_0000_7FFF_FFFF};
  cases.push_back(entry);
  entry = '{8, 1, 64'h0000_0000_FFFF_FFFF, 64'h0000_0000_0000_0001};
  cases.push_back(entry);
endfunction

function automatic void store_case(int agent, laddr_t line, amo_case_t entry);
  note_used(line);
  add_store(agent, byte_addr(line, entry.word), entry.old_value[31:0]);
  if (entry.wide) add_store(agent, byte_addr(line, entry.word + 1), entry.old_value[63:32]);
endfunction

function automatic void amo_case(int agent, laddr_t line, int code, amo_case_t entry);
  add_amo(agent, byte_addr(line, entry.word), 4'(code), entry.operand, entry.wide);
endfunction

// Every operation at both sizes on Valid, Shared and Owned lines
task automatic test_amo_ops();
  amo_case_t cases[$];
  laddr_t valid_line[9];
  laddr_t acc_line[9];
  laddr_t cpu_line[9];
  laddr_t own_line[9];
  laddr_t fetch_line[9];
  laddr_t shared_line[9][8];
  int inv_before[AGENTS];
  int cpu_case[9];
  laddr_t home = make_line(1, 3, 2390);
  knob_home_atomics = 1;
  amo_cases(cases);
  acc_config = '{
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT)
  };
  configure_accs();
  g_cpu[2].u_l2.evict_pct = 0;
  g_cpu[3].u_l2.evict_pct = 0;

  // Lines, each owned line in a set of its own in the accelerator cache
  for (int code = 0; code < 9; code++) begin
    valid_line[code] = make_line(code % 4, 2 + code, 2300);
    acc_line[code] = make_line(code % 4, 16 + code, 2301);
    cpu_line[code] = make_line(code % 4, 32 + code, 2302);
    own_line[code] = make_line(code % 4, 48 + code, 2303);
    fetch_line[code] = make_line(code % 4, 2 + code, 2304);
    cpu_case[code] = code % cases.size();
    for (int c = 0; c < cases.size(); c++)
    shared_line[code][c] = make_line((code + c) % 4, 8 * c + code % 8, 2310 + code);
  end

  // Old values: home copies, accelerator owners, CPU owners
  for (int code = 0; code < 9; code++) begin
    foreach (cases[c]) begin
      store_case(5, valid_line[code], cases[c]);
      store_case(6, shared_line[code][c], cases[c]);
      if (!cases[c].wide) begin
        store_case(14, own_line[code], cases[c]);
        store_case(8, fetch_line[code], cases[c]);
      end
      note_used(acc_line[code]);
      for (int k = 0; k < (cases[c].wide ? 2 : 1); k++)
      add_store((cases[c].word + k) % 2 == 0 ? 12 : 13, byte_addr(acc_line[code], cases[c].word + k),
                cases[c].old_value[32*k+:32]);
    end
    store_case(2 + code % 2, cpu_line[code], cases[cpu_case[code]]);
  end
  all_end_phase();

  // Sharers: two CPUs and two compute units
  for (int code = 0; code < 9; code++)
  foreach (cases[c]) begin
    add_load(code % 2, byte_addr(shared_line[code][c], 15));
    add_load(7 + c % 2, byte_addr(shared_line[code][c], 14), VAR_SHARED);
  end
  all_end_phase();

  // Atomics: Valid, Shared, accelerator-owned, CPU-owned, and the accelerators' own
  for (int code = 0; code < 9; code++) begin
    foreach (cases[c]) begin
      amo_case(4, valid_line[code], code, cases[c]);
      amo_case(9, shared_line[code][c], code, cases[c]);
      amo_case(10, acc_line[code], code, cases[c]);
      if (!cases[c].wide) begin
        add_amo(14, byte_addr(own_line[code], cases[c].word), 4'(code), cases[c].operand);
        add_amo(15, byte_addr(fetch_line[code], cases[c].word), 4'(code), cases[c].operand);
      end
    end
    amo_case(11, cpu_line[code], code, cases[cpu_case[code]]);
  end
  all_end_phase();
  add_final_reads();
  fork
    run_programs();
    begin
      wait (barrier_phase == 2);
      for (int a = 0; a < AGENTS; a++) inv_before[a] = bbl_ref_pkg::got_count[a][`BBL_FWD_INV];
      for (int code = 0; code < 9; code++) begin
        foreach (cases[c])
        for (int k = 0; k < (cases[c].wide ? 2 : 1); k++) begin
          int word = cases[c].word + k;
          int owner = bbl_ref_pkg::owner_of({acc_line[code], 4'(word)});
          check(owner == (word % 2 == 0 ? 12 : 13), $sformatf(
                "line %h word %0d owned by %0d before the atomics", acc_line[code], word, owner));
        end
        check(bbl_ref_pkg::owner_of({cpu_line[code], 4'(cases[cpu_case[code]].word)}) == 2 +
                  code % 2, $sformatf("line %h is not owned by cpu%0d before the atomic",
                                      cpu_line[code], 2 + code % 2));
      end
      note("owners checked before the atomics");
    end
  join
  for (int a = 0; a < 2; a++)
  require_event($sformatf("FwdInv to cpu%0d during the atomics", a),
                bbl_ref_pkg::got_count[a][`BBL_FWD_INV] - inv_before[a]);
  require_event("FwdInv to the sharing compute units during the atomics",
                bbl_ref_pkg::got_count[7][`BBL_FWD_INV] + bbl_ref_pkg::got_count[8][`BBL_FWD_INV] -
                inv_before[7] - inv_before[8]);
  require_event("RspRvkO from accelerators 12 and 13", sent_by(12, 13, `BBL_RSP_RVK_O));
  require_event("RspRvkO from cpu2 and cpu3", sent_by(2, 3, `BBL_RSP_RVK_O));
  require_event("RspWTdata from the home", rsp_wtdata_count[0] + rsp_wtdata_count[1] +
                rsp_wtdata_count[2] + rsp_wtdata_count[3]);

  // Illegal atomics
  knob_allow_illegal = 1;
  g_cu[4].u_cu.expect_errors = 1;
  send_illegal("ReqWTdata on a misaligned pair", `BBL_REQ_WTDATA, home, 16'h0006,
               AGENTS + home_of(home), 1, `BBL_ERR_AMO);
  send_illegal("ReqWTdata on two words apart", `BBL_REQ_WTDATA, home, 16'h0101,
               AGENTS + home_of(home), 1, `BBL_ERR_AMO);
  send_illegal("ReqWTdata with code 9", `BBL_REQ_WTDATA, home, 16'h0001, AGENTS + home_of(home),
               9, `BBL_ERR_AMO);
  send_illegal("ReqWTdata with code 15 on a pair", `BBL_REQ_WTDATA, home, 16'h0030,
               AGENTS + home_of(home), 15, `BBL_ERR_AMO);
  g_cu[4].u_cu.expect_errors = 0;
  knob_allow_illegal = 0;
endtask

// The example of the specification: the owner's value, never the home copy
task automatic test_amo_on_owned_word();
  laddr_t line = make_line(1, 14, 2400);
  waddr_t word3 = {line, 4'd3};
  int revokes_before;
  knob_home_atomics = 1;
  acc_config = '{
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT)
  };
  configure_accs();
  note_used(line);
  add_store(5, byte_addr(line, 3), 32'd4);
  all_end_phase();
  add_store(12, byte_addr(line, 3), 32'd10);
  all_end_phase();
  add_amo(4, byte_addr(line, 3), `BBL_AMO_ADD, 64'd1);
  all_end_phase();
  add_load(6, byte_addr(line, 3));
  all_end_phase();

  // The race of the message model: an atomic meets a pending ownership request
  set_plane(PLANE_RSP, 30, 0, 0);
  for (int round = 0; round < 16; round++) begin
    laddr_t race = make_line(round % 4, 20 + round, 2401);
    bbl_ref_pkg::mark_counter(byte_addr(race, 0));
    note_used(race);
    add_idle(4, rng_below(prog_rng, 12));
    add_count(4, byte_addr(race, 0));
    add_count(12 + round % 2, byte_addr(race, 0));
    add_idle(5, rng_below(prog_rng, 40));
    add_count(5, byte_addr(race, 0));
    add_count(12 + round % 2, byte_addr(race, 0));
    all_end_phase();
  end
  add_final_reads();
  fork
    run_programs();
    begin
      wait (barrier_phase == 1);
      check(bbl_ref_pkg::committed_value(word3) == 32'd4, $sformatf(
            "home copy of word 3 is %h in the reference, expected 4", bbl_ref_pkg::committed_value(
            word3)));
      wait (barrier_phase == 2);
      revokes_before = bbl_ref_pkg::sent_count[12][`BBL_RSP_RVK_O];
      check(bbl_ref_pkg::owner_of(word3) == 12, $sformatf(
            "word 3 is owned by %0d before the atomic, expected 12", bbl_ref_pkg::owner_of(word3)));
      check(bbl_ref_pkg::committed_value(word3) == 32'd10, $sformatf(
            "ACC12 value of word 3 is %h in the reference, expected 10",
            bbl_ref_pkg::committed_value(word3)));
      wait (barrier_phase == 3);
      note($sformatf("word 3 after CU4 AMOADD 1: %h (expected 11)", bbl_ref_pkg::committed_value(
           word3)));
      check(bbl_ref_pkg::committed_value(word3) == 32'd11, "word 3 does not end at 11");
      check(bbl_ref_pkg::sent_count[12][`BBL_RSP_RVK_O] > revokes_before,
            "ACC12 answered no revocation for the atomic");
    end
  join
  require_event("ReqOdata from accelerators in the race rounds", sent_by(12, 13, `BBL_REQ_ODATA));
endtask

// A poisoned old value comes back poisoned and the word stays poisoned
task automatic test_amo_poison();
  laddr_t line = make_line(3, 15, 2500);
  int loaders[4] = '{4, 5, 6, 7};
  logic [31:0] info;
  knob_home_atomics = 1;
  set_active(16'h0FF0);
  axi_read_error[line] = 1;
  for (int w = 0; w < 8; w++) bbl_ref_pkg::expect_poison[{line, 4'(w)}] = 1;

  // The first atomic takes the failing fill
  add_amo(4, byte_addr(line, 2), `BBL_AMO_ADD, 64'd5);
  add_idle(5, 40);
  add_amo(5, byte_addr(line, 4), `BBL_AMO_SWAP, 64'h1111_2222_3333_4444, 1);
  add_idle(6, 40);
  add_amo(6, byte_addr(line, 9), `BBL_AMO_OR, 64'h0000_0100);
  all_end_phase();

  // A clean store beside a poisoned word, then a 64-bit atomic over both
  add_store(7, byte_addr(line, 7), 32'h5A5A_0007);
  all_end_phase();
  add_amo(4, byte_addr(line, 6), `BBL_AMO_ADD, 64'h0000_0001_0000_0001, 1);
  add_amo(5, byte_addr(line, 0), `BBL_AMO_MAXU, 64'hFFFF_FFFF);
  all_end_phase();

  // Every word read back, with ReqV and ReqS
  for (int w = 0; w < 16; w++) add_load(loaders[w%4], byte_addr(line, w));
  add_load(8, byte_addr(line, 3), VAR_SHARED);
  add_load(9, byte_addr(line, 12), VAR_SHARED);
  add_phase_end(1);
  for (int a = 4; a < 12; a++) add(a, make_op(OP_END));
  fork
    run_programs();
    begin
      wait (barrier_phase == 1);
      axi_read_error.delete();
    end
  join
  u_llc_apb.read(12'(`BBL_REG_SLICE_BASE + `BBL_REG_SLICE_STRIDE * 3 + `BBL_SREG_ERR_INFO), info);
  check(info[0] && info[3:2] == 2'd3, $sformatf("slice 3 ERR_INFO %h after the failing fill", info));
  require_event("RspWTdata from slice 3", rsp_wtdata_count[3]);
endtask

// Mean of the load samples taken in a rate window
function automatic real mean_load();
  real total = 0.0;
  if (outstanding_samples.size() == 0) return 0.0;
  foreach (outstanding_samples[i]) total += real'(outstanding_samples[i]);
  return total / real'(outstanding_samples.size());
endfunction

// Issue rates of atomics at the home
task automatic test_amo_rate();
  laddr_t one_line = make_line(0, 5, 2600);
  laddr_t lines[64];
  longint span;
  real per_atomic;
  real rate;
  knob_home_atomics = 1;
  quiet_noc();
  knob_axi_lat_min = 8;
  knob_axi_lat_max = 8;
  set_active(16'h0FF0);
  set_cu_outstanding(8);
  wtdata_slice = 0;

  // Warm every line so that each atomic hits on a Valid line
  for (int k = 0; k < 64; k++) lines[k] = make_line(0, k, 2601);
  load_words(4, one_line, 16'h0001, VAR_FULL);
  for (int k = 0; k < 64; k++) load_words(4 + k % 8, lines[k], 16'h0001, VAR_FULL);
  for (int a = 4; a < 12; a++) begin
    add(a, make_op(OP_RELEASE));
    add(a, make_op(OP_ACQUIRE));
    add(a, make_op(OP_END));
  end
  run_programs();
  note("lines warmed");

  // One compute unit, eight AMOADDs to one word outstanding
  bbl_ref_pkg::mark_counter(byte_addr(one_line, 0));
  set_active(16'h0010);
  for (int k = 0; k < 96; k++) add_count(4, byte_addr(one_line, 0));
  add_phase_end(1);
  add(4, make_op(OP_END));
  wtdata_times.delete();
  outstanding_samples.delete();
  sample_from = 16;
  sample_to = 88;
  wtdata_timing = 1;
  run_programs();
  wtdata_timing = 0;
  if (wtdata_times.size() >= sample_to) begin
    span = wtdata_times[sample_to-1] - wtdata_times[sample_from-1];
    per_atomic = real'(span) / real'(sample_to - sample_from);
    note($sformatf("one word: load %0.2f AMOADDs outstanding from compute unit 4 in the window of %0d atomics",
                   mean_load(), sample_to - sample_from));
    note($sformatf(
         "back-to-back atomics to one word: measured one per %0.1f cycles, target one per 24 or faster",
         per_atomic));
    check(per_atomic <= 24.0, "back-to-back atomics to one word are slower than one per 24 cycles");
  end else begin
    fail($sformatf("only %0d RspWTdata for the one-word rate", wtdata_times.size()));
  end

  // Eight compute units, eight AMOADDs each to distinct lines of slice 0
  set_active(16'h0FF0);
  for (int k = 0; k < 64; k++) bbl_ref_pkg::mark_counter(byte_addr(lines[k], 0));
  for (int a = 4; a < 12; a++) begin
    add(a, make_op(OP_ACQUIRE));
    for (int k = 0; k < 64; k++) add_count(a, byte_addr(lines[8*(a-4)+k%8], 0));
  end
  add_phase_end(1);
  for (int a = 4; a < 12; a++) add(a, make_op(OP_END));
  wtdata_times.delete();
  outstanding_samples.delete();
  sample_from = 64;
  sample_to = 448;
  wtdata_timing = 1;
  run_programs();
  wtdata_timing = 0;
  if (wtdata_times.size() >= sample_to) begin
    span = wtdata_times[sample_to-1] - wtdata_times[sample_from-1];
    rate = real'(sample_to - sample_from) / real'(span);
    note($sformatf(
         "distinct lines: load %0.2f AMOADDs outstanding per compute unit in the window of %0d atomics over %0d cycles",
         mean_load() / 8.0, sample_to - sample_from, span));
    note($sformatf(
         "atomics to different lines: measured %0.3f per cycle per slice, target 0.33 or faster", rate));
    check(rate >= 0.33, "atomics to different lines are below 0.33 per cycle per slice");
  end else begin
    fail($sformatf("only %0d RspWTdata for the distinct-line rate", wtdata_times.size()));
  end
  set_cu_outstanding(12);
endtask

// Forwarded write-throughs aimed at former owners
task automatic test_wtfwd_former_owner();
  knob_wtfwd = 1;
  acc_config = '{
      pred_cfg(0, `BBL_ACFG_RTYPE_V, 0, 0, 1, `BBL_ACFG_WTYPE_O, 0, 0),
      pred_cfg(0, `BBL_ACFG_RTYPE_V, 0, 0, 1, `BBL_ACFG_WTYPE_O, 0, 0),
      pred_cfg(0, `BBL_ACFG_RTYPE_V, 0, 0, 1, `BBL_ACFG_WTYPE_WTFWD, 1, 12),
      pred_cfg(0, `BBL_ACFG_RTYPE_V, 0, 0, 1, `BBL_ACFG_WTYPE_WTFWD, 1, 13)
  };
  show_acc_configs();
  configure_accs();
  for (int round = 0; round < 6; round++) begin
    laddr_t la = make_line(round % 4, 4 * round + 1, 2700);
    laddr_t lb = make_line((round + 1) % 4, 4 * round + 2, 2700);
    laddr_t lc = make_line((round + 2) % 4, 4 * round + 3, 2700);
    laddr_t ld = make_line((round + 3) % 4, 4 * round + 4, 2700);
    int cu = 4 + round % 8;
    int cpu = round % 4;

    // First owners
    store_words(12, la, 16'h00FF);
    store_words(13, lb, 16'h0FFF);
    store_words(12, lc, 16'h000F);
    all_end_phase();

    // Ownership moves to another accelerator and to a CPU
    store_words(13, la, 16'h000F);
    store_words(12, lb, 16'h000F);
    store_words(cpu, lc, 16'h0100);
    all_end_phase();

    // Predictions that name former, current and never owners
    store_words(14, la, 16'h00FF);
    store_words(14, lc, 16'h000F);
    store_words(14, ld, 16'h000F);
    store_words(15, lb, 16'h00FF);
    store_words(cu, lb, 16'h0F00, VAR_WTFWD);
    store_words(cu, la, 16'h0F00, VAR_WTFWD);
    all_end_phase();
    load_words(4 + (round + 1) % 8, la, 16'hFFFF);
    load_words(4 + (round + 2) % 8, lb, 16'hFFFF);
    load_words(4 + (round + 3) % 8, lc, 16'hFFFF);
    load_words(4 + (round + 4) % 8, ld, 16'hFFFF);
    load_words(12, la, 16'h00F0);
    all_end_phase();

    // The other way round
    store_words(15, la, 16'h00FF);
    store_words(14, lb, 16'h00FF);
    all_end_phase();
  end
  add_final_reads();
  run_programs();
  note($sformatf("FwdWTfwd delivered: %0d predicted by accelerators, %0d from the home",
                 predicted_wtfwd_seen, home_wtfwd_seen));
  require_event("predicted FwdWTfwd", predicted_wtfwd_seen);
  require_event("FwdWTfwd from the home", home_wtfwd_seen);
  require_event("RspNack to accelerators 14 and 15", bbl_ref_pkg::got_count[14][`BBL_RSP_NACK] +
                bbl_ref_pkg::got_count[15][`BBL_RSP_NACK]);
  require_sent(14, 15, `BBL_REQ_WTFWD);
  require_sent(4, 11, `BBL_REQ_WTFWD);
  require_event("forwarded writes applied by accelerators 12 and 13", sent_by(12, 13, `BBL_RSP_WT));
endtask

// A write-back window meets forwarded write-throughs for the same words
task automatic test_wtfwd_in_writeback();
  int flush_delay[24];
  knob_wtfwd = 1;
  acc_config = '{
      pred_cfg(0, `BBL_ACFG_RTYPE_V, 0, 0, 1, `BBL_ACFG_WTYPE_O, 0, 0),
      pred_cfg(0, `BBL_ACFG_RTYPE_V, 0, 0, 1, `BBL_ACFG_WTYPE_O, 0, 0),
      pred_cfg(0, `BBL_ACFG_RTYPE_V, 0, 0, 1, `BBL_ACFG_WTYPE_WTFWD, 1, 12),
      pred_cfg(0, `BBL_ACFG_RTYPE_V, 0, 0, 1, `BBL_ACFG_WTYPE_WTFWD, 1, 13)
  };
  show_acc_configs();
  configure_accs();
  set_plane(PLANE_FWD, 24, 2, 10);
  for (int round = 0; round < 24; round++) begin
    int owner = 12 + round % 2;
    int writer = 14 + round % 2;
    int slice = round % 4;
    int set = 8 + round;
    laddr_t line = make_line(slice, set, 2800 + round);

    // The owner takes words 4 to 7
    store_words(owner, line, 16'h00F0);
    all_end_phase();

    // Five more owned lines in the set push the line out, or CTRL.FLUSH writes it back
    if (round < 12) begin
      for (int k = 0; k < 5; k++)
      store_words(owner, make_line(slice, set, 2900 + 8 * round + k), 16'h0001);
      add_fence(owner);
    end
    flush_delay[round] = rng_below(prog_rng, 60);
    add_idle(writer, rng_below(prog_rng, 80));
    store_words(writer, line, 16'h0020);
    add_fence(writer);
    add_idle(4 + round % 8, rng_below(prog_rng, 80));
    store_words(4 + round % 8, line, 16'h0040, VAR_WTFWD);
    all_end_phase();
    load_words(4 + (round + 3) % 8, line, 16'h00F0);
    all_end_phase();
  end
  add_final_reads();
  fork
    run_programs();
    for (int round = 12; round < 24; round++) begin
      wait (barrier_phase >= 3 * round + 1);
      repeat (flush_delay[round]) @(posedge clk);
      acc_write(round % 2, `BBL_ACC_REG_CTRL, (32'h1 << `BBL_ACC_CTRL_FLUSH_BIT) |
                32'(`BBL_ACC_RETRY_RESET));
    end
  join
  require_sent(12, 13, `BBL_REQ_WB);
  note($sformatf("FwdWTfwd in a write-back window: %0d from the home, %0d predicted",
                 home_wtfwd_in_writeback, predicted_wtfwd_in_writeback));
  require_event("FwdWTfwd delivered to an accelerator with a ReqWB open for its words",
                home_wtfwd_in_writeback + predicted_wtfwd_in_writeback);
  require_event("RspNack from accelerators 12 and 13", sent_by(12, 13, `BBL_RSP_NACK));
endtask

// A release flushes a partly coalesced line while a predicted write to it is in flight
task automatic test_release_during_predicted_write();
  int rounds = 12;
  int hold_cycles[12];
  int met_rounds = 0;
  knob_wtfwd = 1;
  acc_config = '{
      pred_cfg(0, `BBL_ACFG_RTYPE_V, 0, 0, 1, `BBL_ACFG_WTYPE_O, 0, 0),
      pred_cfg(0, `BBL_ACFG_RTYPE_V, 0, 0, 1, `BBL_ACFG_WTYPE_O, 0, 0),
      pred_cfg(0, `BBL_ACFG_RTYPE_V, 0, 0, 1, `BBL_ACFG_WTYPE_WTFWD, 1, 12),
      pred_cfg(0, `BBL_ACFG_RTYPE_V, 0, 0, 1, `BBL_ACFG_WTYPE_WTFWD, 1, 13)
  };
  show_acc_configs();
  configure_accs();
  set_plane(PLANE_RSP, 12, 2, 10);

  // Let ACC14 queue both releases of a round behind its blocked stores
  g_acc[14].u_drv.max_inflight = 8;
  watch_releases = 1;
  for (int round = 0; round < rounds; round++) begin
    int home = round % 4;
    laddr_t line = make_line(home, 12 + round, 3000);
    release_round[line] = round;
    hold_cycles[round] = 20 + rng_below(prog_rng, 60);
    store_words(12, line, 16'h00FF);
    all_end_phase();

    // Fifteen lines of the other slices walk the buffer's write-out pointer over every entry
    store_words(14, line, 16'h0307);
    for (int k = 0; k < 15; k++)
    store_words(14, make_line((home + 1 + k % 3) % 4, 40 + k, 3001 + round), 16'h0001);
    add_idle(14, rng_below(prog_rng, 16));

    // Part of the line again, word 0 written twice, then the release
    store_words(14, line, 16'h0411);
    add_idle(14, rng_below(prog_rng, 8));
    add_fence(14);

    // A third part and a second release once the first has started its write-out
    add_idle(14, 16 + rng_below(prog_rng, 16));
    store_words(14, line, 16'h0800);
    add_fence(14);
    all_end_phase();
    load_words(4 + round % 8, line, 16'hFFFF);
    all_end_phase();
  end
  add_final_reads();
  fork
    run_programs();

    // ACC12 owns words 0 to 7, so it nacks the other words of each predicted write to the line.
    // Hold their re-sends to the line's home, the only slice that ACC14 writes in this phase,
    // until both releases of the round have been accepted.
    for (int round = 0; round < rounds; round++) begin
      int releases;
      int waited = 0;
      int home = round % 4;
      wait (barrier_phase == 3 * round + 1);
      releases = acc14_releases;
      u_noc.u_req.hold_pair[home][14] = 1;
      while (acc14_releases < releases + 2 && waited < 4000) begin
        @(posedge clk);
        waited++;
      end
      repeat (hold_cycles[round]) @(posedge clk);
      u_noc.u_req.hold_pair[home][14] = 0;
      wait (barrier_phase >= 3 * round + 2);
      note($sformatf(
           "round %0d: line %h, re-sends to slice %0d held %0d cycles, %0d releases accepted, %0d of them while a predicted write of the line was in flight (%0d stores to it waiting, %0d with an open buffer line)",
           round,
           make_line(home, 12 + round, 3000),
           home,
           waited + hold_cycles[round],
           acc14_releases - releases,
           round_met[round],
           round_waiting[round],
           round_coalesced[round]
           ));
      if (round_met[round] != 0) met_rounds++;
    end
  join
  watch_releases = 0;
  g_acc[14].u_drv.max_inflight = 4;
  require_event("predicted FwdWTfwd", predicted_wtfwd_seen);
  require_event("predicted writes of ACC14 re-sent as ReqWTfwd", sent_by(14, 14, `BBL_REQ_WTFWD));
  note($sformatf(
       "releases of ACC14 accepted while a predicted write of the line was in flight and further stores to it were waiting: %0d, in %0d of %0d rounds, %0d checked at completion",
       releases_met,
       met_rounds,
       rounds,
       releases_checked
       ));
  check(met_rounds > 0, "no release met a predicted write of its line in flight");
  check(met_rounds == rounds, $sformatf(
        "a release met a predicted write of its line in flight in only %0d of %0d rounds",
        met_rounds, rounds));
  check(releases_checked == releases_met, $sformatf(
        "%0d of %0d releases that met the case completed", releases_checked, releases_met));
  note($sformatf("writes of a watched line sent while an earlier write of it was open: %0d",
                 write_overlaps));
  check(write_overlaps == 0, "ACC14 sent a write of a line while an earlier write of it was open");
endtask

// An owner-predicted FwdReqV reaches an owner whose data has not arrived
task automatic test_predicted_read_pending_owner();
  int limit = 3;
  acc_config = '{
      pred_cfg(1, `BBL_ACFG_RTYPE_ODATA, 0, 0, 1, `BBL_ACFG_WTYPE_WT, 0, 0),
      pred_cfg(1, `BBL_ACFG_RTYPE_ODATA, 0, 0, 1, `BBL_ACFG_WTYPE_WT, 0, 0),
      pred_cfg(1, `BBL_ACFG_RTYPE_V, 1, 13, 1, `BBL_ACFG_WTYPE_WT, 0, 0),
      pred_cfg(1, `BBL_ACFG_RTYPE_V, 1, 12, 1, `BBL_ACFG_WTYPE_WT, 0, 0)
  };
  show_acc_configs();
  configure_accs();
  acc_write(2, `BBL_ACC_REG_CTRL, limit);
  set_plane(PLANE_RSP, 40, 0, 0);
  set_plane(PLANE_FWD, 0, 0, 0);
  set_plane(PLANE_REQ, 0, 0, 0);
  for (int round = 0; round < 24; round++) begin
    laddr_t line = make_line(round % 4, 8 + round, 3100);
    store_words(4 + round % 8, line, 16'h00FF);
    all_end_phase();
    load_words(13, line, 16'h000F);
    add_idle(14, 1 + rng_below(prog_rng, 8));
    load_words(14, line, 16'h000F);
    load_words(12, line, 16'h00F0);
    add_idle(15, 1 + rng_below(prog_rng, 8));
    load_words(15, line, 16'h00F0);
    all_end_phase();
  end
  add_final_reads();
  run_programs();
  note($sformatf("predicted FwdReqV delivered %0d, of which %0d met a pending ownership request",
                 predicted_reqv_seen, predicted_reqv_pending));
  require_event("predicted FwdReqV at an owner whose data has not arrived", predicted_reqv_pending);
  require_event("RspNack to accelerator 14", bbl_ref_pkg::got_count[14][`BBL_RSP_NACK]);
  note($sformatf("accelerator 14: longest run of nacks on one word %0d, retry limit %0d",
                 bbl_ref_pkg::progress_longest[14], limit));
  check(bbl_ref_pkg::progress_longest[14] <= limit,
        "a predicted read was nacked more often than the retry limit before it escalated");
endtask

// Accelerator cache flush started through CTRL.FLUSH, and its end
task automatic start_acc_flush(int index);
  logic [31:0] value;
  acc_read(index, `BBL_ACC_REG_CTRL, value);
  value[`BBL_ACC_CTRL_FLUSH_BIT] = 1'b1;
  acc_write(index, `BBL_ACC_REG_CTRL, value);
endtask

task automatic wait_acc_flush(int index);
  logic [31:0] value;
  int reads = 0;
  do begin
    acc_read(index, `BBL_ACC_REG_CTRL, value);
    reads++;
  end while (value[`BBL_ACC_CTRL_FLUSH_BIT] && reads < 1000);
  check(!value[`BBL_ACC_CTRL_FLUSH_BIT], $sformatf(
        "acc%0d CTRL.FLUSH still reads 1 after %0d reads", 12 + index, reads));
endtask

// Wait until an agent has sent one more message of a type
task automatic wait_sent(int agent, logic [4:0] mtype, int earlier);
  int waited = 0;
  while (bbl_ref_pkg::sent_count[agent][mtype] == earlier && waited < 3000) begin
    @(posedge clk);
    waited++;
  end
  check(waited < 3000, $sformatf("agent %0d sent no %s within 3000 cycles", agent, type_name(mtype)
        ));
endtask

// model_wb_copy_predicted_read: an owner-predicted FwdReqV in the write-back window is nacked.
// Only accelerator caches predict, and only toward accelerators, so ACC13 takes the place of
// the message model's CPU0 and ACC14 predicts it.
task automatic test_model_wb_copy_predicted_read();
  int home_answered = 0;
  int predicted_nacked = 0;
  acc_config = '{
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O),
      pred_cfg(1, `BBL_ACFG_RTYPE_V, 1, 13, 1, `BBL_ACFG_WTYPE_WT, 0, 0),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT)
  };
  show_acc_configs();
  configure_accs();
  quiet_noc();
  for (int round = 0; round < 4; round++) begin
    int home = round;
    laddr_t line_x = make_line(round, 28, 8500 + round);
    int answers;
    int nacks;
    int refused;
    bit ok;

    // ACC13 owns words 0 and 1 and writes them back, the ReqWB held in the request link
    store_words(13, line_x, 16'h0003);
    run_stage(16'h2000);
    u_noc.u_req.hold_pair[home][13] = 1;
    start_acc_flush(1);
    wait_queued(0, home, 13, `BBL_REQ_WB);

    // Answer a FwdReqV from the home in the window from the copy
    answers = bbl_ref_pkg::sent_count[13][`BBL_RSP_V];
    nacks = bbl_ref_pkg::sent_count[13][`BBL_RSP_NACK];
    load_words(5, line_x, 16'h0002);
    run_stage(16'h0020);
    note($sformatf(
         "round %0d: FwdReqV from the home in the window: ACC13 sent %0d RspV, %0d RspNack",
         round,
         bbl_ref_pkg::sent_count[13][`BBL_RSP_V] - answers,
         bbl_ref_pkg::sent_count[13][`BBL_RSP_NACK] - nacks
         ));
    ok = bbl_ref_pkg::sent_count[13][`BBL_RSP_V] > answers &&
        bbl_ref_pkg::sent_count[13][`BBL_RSP_NACK] == nacks;
    if (ok) home_answered++;
    check(ok, $sformatf(
          "round %0d: a FwdReqV from the home in the write-back window was not answered from the copy",
          round));
    u_noc.u_req.hold_pair[home][13] = 0;
    wait_acc_flush(1);

    // ACC13 owns the words again and writes them back, the FwdWBAck held in the forward link
    store_words(13, line_x, 16'h0003);
    run_stage(16'h2000);
    u_noc.u_fwd.hold_pair[13][home] = 1;
    start_acc_flush(1);
    wait_queued(1, 13, home, `BBL_FWD_WB_ACK);

    // CU4 writes word 0 at the home, then ACC14 reads it predicting ACC13 as owner
    store_words(4, line_x, 16'h0001);
    run_stage(16'h0010);
    answers = bbl_ref_pkg::sent_count[13][`BBL_RSP_V];
    nacks = bbl_ref_pkg::sent_count[13][`BBL_RSP_NACK];
    refused = bbl_ref_pkg::got_count[14][`BBL_RSP_NACK];
    load_words(14, line_x, 16'h0001);
    run_stage(16'h4000);
    note($sformatf(
         "round %0d: predicted FwdReqV in the window: ACC13 sent %0d RspV, %0d RspNack",
         round,
         bbl_ref_pkg::sent_count[13][`BBL_RSP_V] - answers,
         bbl_ref_pkg::sent_count[13][`BBL_RSP_NACK] - nacks
         ));
    ok = bbl_ref_pkg::sent_count[13][`BBL_RSP_NACK] > nacks &&
        bbl_ref_pkg::sent_count[13][`BBL_RSP_V] == answers &&
        bbl_ref_pkg::got_count[14][`BBL_RSP_NACK] > refused;
    if (ok) predicted_nacked++;
    check(ok, $sformatf(
          "round %0d: an owner-predicted FwdReqV in the write-back window was not nacked", round));
    u_noc.u_fwd.hold_pair[13][home] = 0;
    wait_acc_flush(1);
  end
  note($sformatf("FwdReqV from the home answered from the copy in %0d of 4 rounds", home_answered));
  note($sformatf("predicted FwdReqV nacked in the window in %0d of 4 rounds", predicted_nacked));
  require_event("predicted FwdReqV from ACC14 to ACC13", sent_by(14, 14, `BBL_FWD_REQ_V));
  run_final_reads();
endtask

// model_wtfwd_during_writeback: a forwarded write-through in the write-back window is nacked.
// ACC14 predicts ACC12 as owner in place of the message model's compute unit, which never
// predicts.
task automatic test_model_wtfwd_during_writeback();
  string names[3] = '{"home FwdWTfwd, ReqWB held", "predicted FwdWTfwd, ReqWB held",
                      "predicted FwdWTfwd, FwdWBAck held"};
  int nacked[3] = '{0, 0, 0};
  int delivered[3] = '{0, 0, 0};
  acc_config = '{
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O),
      pred_cfg(0, `BBL_ACFG_RTYPE_V, 0, 0, 1, `BBL_ACFG_WTYPE_WTFWD, 1, 12),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT)
  };
  show_acc_configs();
  configure_accs();
  quiet_noc();
  for (int round = 0; round < 4; round++) begin
    int home = round;
    for (int kind = 0; kind < 3; kind++) begin
      laddr_t line_x = make_line(home, 44 + kind, 8700 + round);
      int writer = (kind == 0) ? 4 : 14;
      int nacks;
      int seen;

      // ACC12 owns word 1 and writes it back
      store_words(12, line_x, 16'h0002);
      run_stage(16'h1000);
      if (kind == 2) u_noc.u_fwd.hold_pair[12][home] = 1;
      else u_noc.u_req.hold_pair[home][12] = 1;
      start_acc_flush(0);
      if (kind == 2) wait_queued(1, 12, home, `BBL_FWD_WB_ACK);
      else wait_queued(0, home, 12, `BBL_REQ_WB);

      // Write word 1 by ReqWTfwd from CU4 or by prediction from ACC14
      nacks = bbl_ref_pkg::sent_count[12][`BBL_RSP_NACK];
      seen = (kind == 0) ? home_wtfwd_in_writeback : predicted_wtfwd_in_writeback;
      store_words(writer, line_x, 16'h0002, (kind == 0) ? VAR_WTFWD : VAR_PLAIN);
      fork
        run_stage(1 << writer);
        if (kind != 2) begin
          wait_sent(12, `BBL_RSP_NACK, nacks);
          u_noc.u_req.hold_pair[home][12] = 0;
        end
      join
      u_noc.u_fwd.hold_pair[12][home] = 0;
      wait_acc_flush(0);
      seen = ((kind == 0) ? home_wtfwd_in_writeback : predicted_wtfwd_in_writeback) - seen;
      nacks = bbl_ref_pkg::sent_count[12][`BBL_RSP_NACK] - nacks;
      note($sformatf("round %0d, %s: %0d FwdWTfwd reached the window, ACC12 sent %0d RspNack",
                     round, names[kind], seen, nacks));
      if (seen > 0) delivered[kind]++;
      if (seen > 0 && nacks > 0) nacked[kind]++;
      check(seen > 0 && nacks > 0, $sformatf(
            "round %0d, %s: no FwdWTfwd in the write-back window was nacked", round, names[kind]));
    end
  end
  for (int kind = 0; kind < 3; kind++)
  note($sformatf("%s: reached the window in %0d of 4 rounds, nacked in %0d", names[kind],
                 delivered[kind], nacked[kind]));
  run_final_reads();
endtask

// Random prediction fields on top of a random configuration
function automatic logic [31:0] random_prediction(logic [31:0] value);
  value[`BBL_ACFG_R_OP_BIT] = rng_pct(atomic_rng, 50);
  value[`BBL_ACFG_R_CID_MSB:`BBL_ACFG_R_CID_LSB] = rng_pct(
      atomic_rng, 80
  ) ? 4'(12 + rng_below(
      atomic_rng, 4
  )) : 4'(rng_below(
      atomic_rng, 16
  ));
  value[`BBL_ACFG_W_OP_BIT] = rng_pct(atomic_rng, 50);
  value[`BBL_ACFG_W_CID_MSB:`BBL_ACFG_W_CID_LSB] = rng_pct(
      atomic_rng, 80
  ) ? 4'(12 + rng_below(
      atomic_rng, 4
  )) : 4'(rng_below(
      atomic_rng, 16
  ));
  if (rng_pct(atomic_rng, 40) && value[`BBL_ACFG_W_EN_BIT] && knob_wtfwd)
    value[`BBL_ACFG_W_TYPE_MSB:`BBL_ACFG_W_TYPE_LSB] = `BBL_ACFG_WTYPE_WTFWD;
  return value;
endfunction

function automatic logic [63:0] random_operand();
  case (rng_below(atomic_rng, 6))
    0: return 64'h0000_0000_7FFF_FFFF;
    1: return 64'hFFFF_FFFF_8000_0000;
    2: return 64'(rng_below(atomic_rng, 4));
    default: return {32'(rng_next(atomic_rng)), 32'(rng_next(atomic_rng))};
  endcase
endfunction

// Shared atomic words and aq/rl synchronization on top of a random program
function automatic void add_shared_atomics(laddr_t line);
  int barriers_seen[AGENTS];
  for (int w = 0; w < 8; w++) bbl_ref_pkg::mark_atomic(byte_addr(line, w), 0);
  for (int w = 8; w < 16; w += 2) bbl_ref_pkg::mark_atomic(byte_addr(line, w), 1);
  for (int a = 0; a < AGENTS; a++) begin
    int phase = 0;
    if (!agent_active[a]) continue;
    for (int i = 0; i < prog[a].size(); i++) begin
      op_kind_e kind = prog[a][i].kind;
      if (kind == OP_BARRIER) phase++;

      // Accelerators synchronize with AMO.rl and AMO.aq on a counter instead of fences
      if (class_agent(a) == 2 && counters && phase < phases && rng_pct(atomic_rng, 40)) begin
        if (kind == OP_RELEASE && i + 1 < prog[a].size() && prog[a][i+1].kind == OP_BARRIER) begin
          op_t op = make_op(OP_COUNT, byte_addr(counter_line, rng_below(atomic_rng, 4)));
          op.rl = 1;
          op.aq = rng_pct(atomic_rng, 30);
          prog[a][i] = op;
        end else if (kind == OP_ACQUIRE && phase > 0) begin
          op_t op = make_op(OP_COUNT, byte_addr(counter_line, rng_below(atomic_rng, 4)));
          op.aq = 1;
          prog[a][i] = op;
        end
      end
    end
  end

  // Atomics go in front of the release that ends each phase but the last
  for (int a = 0; a < AGENTS; a++) begin
    int phase = 0;
    int segment_start = 0;
    if (!agent_active[a]) continue;
    for (int i = 0; i < prog[a].size(); i++) begin
      if (prog[a][i].kind != OP_BARRIER) continue;
      if (phase < phases && i > segment_start) begin
        int count = rng_below(atomic_rng, 3);
        for (int n = 0; n < count; n++) begin
          bit wide = (class_agent(a) != 2) && rng_pct(atomic_rng, 35);
          int word = wide ? 8 + 2 * rng_below(atomic_rng, 4) : rng_below(atomic_rng, 8);
          bit aq = (class_agent(a) == 2) && rng_pct(atomic_rng, 20);
          bit rl = (class_agent(a) == 2) && rng_pct(atomic_rng, 20);
          op_t op = make_atomic(byte_addr(line, word), 4'(rng_below(atomic_rng, 9)),
                                random_operand(), wide, aq, rl);
          int at = segment_start + rng_below(atomic_rng, i - segment_start);
          if (class_agent(a) == 1 && !knob_home_atomics) continue;
          prog[a].insert(at, op);
          i++;
        end
      end
      phase++;
      segment_start = i + 1;
    end
  end

  // Final reads of the atomic words, in the last phase
  for (int w = 0; w < 16; w++) begin
    int a;
    do a = rng_below(atomic_rng, AGENTS); while (!agent_active[a]);
    for (int i = prog[a].size() - 1; i >= 0; i--) begin
      if (prog[a][i].kind == OP_RELEASE) begin
        prog[a].insert(i, make_op(OP_LOAD, byte_addr(line, w)));
        break;
      end
    end
  end
endfunction

// Random data-race-free programs with home atomics, ReqWTfwd and owner prediction
task automatic test_drf_atomics();
  laddr_t atomic_line = make_line(2, 6, 11);
  int value;

  // Both are on unless the command line turns one off
  knob_home_atomics = 1;
  knob_wtfwd = 1;
  if ($value$plusargs("home_atomics=%d", value)) knob_home_atomics = value[0];
  if ($value$plusargs("wtfwd=%d", value)) knob_wtfwd = value[0];
  atomic_rng = rng_seed(8888);
  note($sformatf(
       "drf_atomics: %0d phases, %0d lines and %0d reads per agent per phase, shared atomics on line %h",
       phases,
       lines_per_phase,
       ops_per_phase,
       atomic_line
       ));
  for (int i = 0; i < 4; i++) acc_config[i] = random_prediction(random_acc_config());
  show_acc_configs();
  configure_accs();
  gen_drf();
  add_shared_atomics(atomic_line);
  run_programs();
  note($sformatf("shared atomics settled: %0d; predicted forwards delivered: %0d FwdWTfwd, %0d FwdReqV",
                 bbl_ref_pkg::atomic_settled, predicted_wtfwd_seen, predicted_reqv_seen));
  require_event("shared atomics settled", bbl_ref_pkg::atomic_settled);
  if (knob_home_atomics) require_sent(4, 11, `BBL_REQ_WTDATA);
endtask

// Tests of this file by name, each forked as in the main dispatch
task automatic run_atomics_test();
  case (test_name)
    "amo_counter": fork test_amo_counter(); join
    "amo_ops": fork test_amo_ops(); join
    "amo_on_owned_word": fork test_amo_on_owned_word(); join
    "amo_poison": fork test_amo_poison(); join
    "amo_rate": fork test_amo_rate(); join
    "wtfwd_former_owner": fork test_wtfwd_former_owner(); join
    "wtfwd_in_writeback": fork test_wtfwd_in_writeback(); join
    "release_during_predicted_write": fork test_release_during_predicted_write(); join
    "predicted_read_pending_owner": fork test_predicted_read_pending_owner(); join
    "drf_atomics": fork test_drf_atomics(); join
    default: fail($sformatf("no test named %s", test_name));
  endcase
endtask
