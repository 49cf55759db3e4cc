// System tests, included in tb_sys

// Run settings
longint max_cycles = 400000;
int agent_mask = 16'hFFFF;
int phases = 8;
int lines_per_phase = 24;
int ops_per_phase = 24;
int pool_tags = 20;
bit counters = 1;
bit use_amo = 1;
logic [31:0] acc_config[4];
longint unsigned prog_rng;

// Lines that programs use, in a few sets of every slice so that ways run out
laddr_t pool[$];
laddr_t counter_line;
laddr_t used_lines[$];
bit used_line_set[laddr_t];
int pool_sets[4];

function automatic laddr_t make_line(int slice, int set_index, int tag);
  laddr_t line;
  line = laddr_t'(tag + 64) << (2 + SET_BITS);
  line |= laddr_t'(set_index % SETS) << 2;
  line |= laddr_t'(slice);
  return line;
endfunction

function automatic void build_pool();
  pool_sets = '{3, 17, SETS / 2 + 8, SETS - 1};
  pool.delete();
  for (int tag = 0; tag < pool_tags; tag++)
  for (int s = 0; s < SLICES; s++)
  foreach (pool_sets[k]) pool.push_back(make_line(s, pool_sets[k], tag));
  counter_line = make_line(1, 5, 7);
endfunction

function automatic int class_agent(int agent);
  if (agent < FIRST_CU) return 0;
  if (agent < FIRST_ACC) return 1;
  return 2;
endfunction

// Program building
function automatic op_t make_op(op_kind_e kind, logic [39:0] addr = '0, logic [31:0] data = '0);
  op_t op;
  op.kind = kind;
  op.addr = addr;
  op.data = data;
  op.data_hi = '0;
  op.amo = '0;
  op.wide = 0;
  op.aq = 0;
  op.rl = 0;
  op.variant = VAR_PLAIN;
  op.delay = 0;
  return op;
endfunction

function automatic void add(int agent, op_t op);
  prog[agent].push_back(op);
endfunction

function automatic void add_load(int agent, logic [39:0] addr, int variant = VAR_PLAIN);
  op_t op = make_op(OP_LOAD, addr);
  op.variant = variant;
  add(agent, op);
endfunction

function automatic void add_store(int agent, logic [39:0] addr, logic [31:0] data,
                                  int variant = VAR_PLAIN);
  op_t op = make_op(OP_STORE, addr, data);
  op.variant = variant;
  add(agent, op);
endfunction

function automatic void add_idle(int agent, int delay);
  op_t op = make_op(OP_IDLE);
  op.delay = delay;
  add(agent, op);
endfunction

function automatic void note_used(laddr_t line);
  if (!used_line_set.exists(line)) begin
    used_line_set[line] = 1;
    used_lines.push_back(line);
  end
endfunction

// Phase end for every active agent: release, barrier, acquire
function automatic void add_phase_end(bit last);
  for (int a = 0; a < AGENTS; a++) begin
    op_t op;
    if (!agent_active[a]) continue;
    op = make_op(OP_RELEASE);
    if (class_agent(a) == 2 && rng_pct(prog_rng, 30)) op.variant = VAR_FENCE_BOTH;
    add(a, op);
    add(a, make_op(OP_BARRIER));
    if (!last) add(a, make_op(OP_ACQUIRE));
  end
endfunction

// Final phase: every used word is read back by some agent
function automatic void add_final_reads();
  int reader = 0;
  int readers[$];
  for (int a = 0; a < AGENTS; a++) if (agent_active[a]) readers.push_back(a);
  foreach (used_lines[i]) begin
    for (int w = 0; w < 16; w++) begin
      add_load(readers[reader], byte_addr(used_lines[i], w));
      reader = (reader + 1) % readers.size();
    end
  end
  add_phase_end(1);
  for (int a = 0; a < AGENTS; a++) if (agent_active[a]) add(a, make_op(OP_END));
endfunction

// Write-through agents send atomics to the home, which needs AMO_EN
function automatic bit may_amo(int agent);
  bit write_through = class_agent(agent) == 1 || (agent >= FIRST_ACC && !cache_agent(agent));
  return use_amo && (!write_through || (knob_home_atomics && build_amo));
endfunction

// Random data-race-free phases
function automatic void gen_drf();
  int writer[waddr_t];
  int actives[$];
  for (int a = 0; a < AGENTS; a++) if (agent_active[a]) actives.push_back(a);
  if (counters) for (int w = 0; w < 4; w++) bbl_ref_pkg::mark_counter(byte_addr(counter_line, w));
  note_used(counter_line);
  for (int phase = 0; phase < phases; phase++) begin
    laddr_t lines[$];
    logic [39:0] written[AGENTS][$];
    writer.delete();

    // Who writes which word in this phase
    for (int k = 0; k < lines_per_phase; k++) begin
      laddr_t line = pool[rng_below(prog_rng, pool.size())];
      int mode = rng_below(prog_rng, 10);
      int group[$];
      lines.push_back(line);
      note_used(line);
      if (mode >= 7) continue;
      group.push_back(actives[rng_below(prog_rng, actives.size())]);
      if (mode >= 3) begin
        group.push_back(actives[rng_below(prog_rng, actives.size())]);
        group.push_back(actives[rng_below(prog_rng, actives.size())]);
      end
      for (int w = 0; w < 16; w++) begin
        waddr_t waddr = {line, 4'(w)};
        if (writer.exists(waddr) || rng_pct(prog_rng, 40)) continue;
        writer[waddr] = group[rng_below(prog_rng, group.size())];
        written[writer[waddr]].push_back(byte_addr(line, w));
      end
    end

    // Each agent's operations, shuffled
    foreach (actives[i]) begin
      int a = actives[i];
      op_t ops[$];
      foreach (written[a][j]) begin
        int stores = 1 + rng_below(prog_rng, 2);
        for (int s = 0; s < stores; s++) begin
          op_t op = make_op(OP_STORE, written[a][j], 32'(rng_next(prog_rng)));
          if (class_agent(a) == 1 && rng_pct(prog_rng, 40)) op.variant = VAR_COALESCE;
          if (may_amo(a) && rng_pct(prog_rng, 15)) begin
            op.kind = OP_AMO;
            op.amo  = 4'(rng_below(prog_rng, 9));
          end
          ops.push_back(op);
        end
      end
      for (int r = 0; r < ops_per_phase; r++) begin
        for (int attempt = 0; attempt < 4; attempt++) begin
          laddr_t line = (rng_pct(
              prog_rng, 60
          ) || used_lines.size() == 0) ? lines[rng_below(
              prog_rng, lines.size()
          )] : used_lines[rng_below(
              prog_rng, used_lines.size()
          )];
          int w = rng_below(prog_rng, 16);
          waddr_t waddr = {line, 4'(w)};
          if (line == counter_line) continue;
          if (writer.exists(waddr) && writer[waddr] != a) continue;
          begin
            op_t op = make_op(OP_LOAD, byte_addr(line, w));
            if (class_agent(a) == 1 && rng_pct(prog_rng, 5)) op.variant = VAR_SHARED;
            ops.push_back(op);
          end
          break;
        end
      end
      if (counters && may_amo(a)) begin
        int count = rng_below(prog_rng, 3);
        for (int c = 0; c < count; c++)
        ops.push_back(make_op(OP_COUNT, byte_addr(counter_line, rng_below(prog_rng, 4))));
      end
      ops.shuffle();
      foreach (ops[j]) add(a, ops[j]);
    end
    add_phase_end(0);
  end
  add_final_reads();
endfunction

// Program the accelerator caches, which exist only with ACC_EN 1
task automatic configure_accs();
  if (ACC_EN == 0) return;
  for (int i = 0; i < 4; i++) begin
    if (!agent_active[12+i]) continue;
    case (i)
      0: g_acc[12].u_apb.write(`BBL_ACC_REG_CONFIG, acc_config[0]);
      1: g_acc[13].u_apb.write(`BBL_ACC_REG_CONFIG, acc_config[1]);
      2: g_acc[14].u_apb.write(`BBL_ACC_REG_CONFIG, acc_config[2]);
      default: g_acc[15].u_apb.write(`BBL_ACC_REG_CONFIG, acc_config[3]);
    endcase
  end
endtask

function automatic logic [31:0] random_acc_config();
  logic [31:0] value = '0;
  value[`BBL_ACFG_R_EN_BIT] = rng_pct(prog_rng, 50);
  value[`BBL_ACFG_R_TYPE_MSB:`BBL_ACFG_R_TYPE_LSB] = rng_pct(prog_rng, 50) ? `BBL_ACFG_RTYPE_ODATA :
      `BBL_ACFG_RTYPE_V;
  value[`BBL_ACFG_W_EN_BIT] = rng_pct(prog_rng, 60);
  value[`BBL_ACFG_W_TYPE_MSB:`BBL_ACFG_W_TYPE_LSB] = rng_pct(prog_rng, 50) ? `BBL_ACFG_WTYPE_O :
      `BBL_ACFG_WTYPE_WT;
  if (knob_wtfwd && rng_pct(prog_rng, 30))
    value[`BBL_ACFG_W_TYPE_MSB:`BBL_ACFG_W_TYPE_LSB] = `BBL_ACFG_WTYPE_WTFWD;
  return value;
endfunction

// Reset every block, then bring the links up
task automatic reset_all();
  noc_rst = 1'b1;
  llc_rst = 1'b1;
  tu_rst  = '1;
  acc_rst = '1;
  cu_rst  = '1;
  repeat (16) @(posedge clk);
  noc_rst <= 1'b0;
  llc_rst <= 1'b0;
  tu_rst  <= '0;
  acc_rst <= '0;
  cu_rst  <= '0;
  repeat (8) @(posedge clk);
endtask

task automatic check_llc_id();
  logic [31:0] value;
  u_llc_apb.read(`BBL_REG_ID, value);
  check(value == `BBL_ID_VALUE, $sformatf("LLC ID reads %h", value));
endtask

// BUILD value of the LLC and of an accelerator cache for the options the testbench was built with
function automatic logic [31:0] build_value(bit acc_cache);
  logic [31:0] value = '0;
  value[`BBL_BUILD_AMO_BIT] = acc_cache ? 1'b0 : AMO_EN[0];
  value[`BBL_BUILD_ACC_BIT] = acc_cache ? 1'b1 : ACC_EN[0];
  value[`BBL_BUILD_PRED_BIT] = PRED_EN[0];
  value[`BBL_BUILD_MINOR_MSB:`BBL_BUILD_MINOR_LSB] = `BBL_RELEASE_MINOR;
  value[`BBL_BUILD_MAJOR_MSB:`BBL_BUILD_MAJOR_LSB] = `BBL_RELEASE_MAJOR;
  return value;
endfunction

// Take the options from the BUILD register, and check that every module reports the same
task automatic read_build();
  logic [31:0] value;
  u_llc_apb.read(`BBL_REG_BUILD, value);
  build_amo  = value[`BBL_BUILD_AMO_BIT];
  build_acc  = value[`BBL_BUILD_ACC_BIT];
  build_pred = value[`BBL_BUILD_PRED_BIT];
  note($sformatf(
       "BUILD %h: AMO_EN %0d ACC_EN %0d PRED_EN %0d, release %0d.%0d",
       value,
       build_amo,
       build_acc,
       build_pred,
       value[`BBL_BUILD_MAJOR_MSB:`BBL_BUILD_MAJOR_LSB],
       value[`BBL_BUILD_MINOR_MSB:`BBL_BUILD_MINOR_LSB]
       ));
  check(value == build_value(0), $sformatf(
        "LLC BUILD reads %h, expected %h for the testbench's options", value, build_value(0)));
  if (build_acc != (ACC_EN != 0))
    $fatal(1, "LLC BUILD reports ACC_EN %0d, the testbench attached agents for ACC_EN %0d",
           build_acc, ACC_EN);
  if (ACC_EN == 0) return;
  for (int i = 0; i < 4; i++) begin
    acc_read(i, `BBL_ACC_REG_BUILD, value);
    check(value == build_value(1), $sformatf(
          "acc%0d BUILD reads %h, expected %h", 12 + i, value, build_value(1)));
    check(value[`BBL_BUILD_PRED_BIT] == build_pred, $sformatf(
          "acc%0d BUILD reports PRED_EN %0d, the LLC %0d", 12 + i, value[`BBL_BUILD_PRED_BIT],
          build_pred));
  end
endtask

// Wait for every active agent to finish its program
task automatic run_programs();
  active_count = 0;
  for (int a = 0; a < AGENTS; a++) begin
    agent_done[a] = 0;
    if (agent_active[a]) active_count++;
  end
  forever begin
    bit all_done = 1;
    @(posedge clk);
    for (int a = 0; a < AGENTS; a++) if (agent_active[a] && !agent_done[a]) all_done = 0;
    if (all_done) break;
    if (cycle % 20000 == 0) begin
      string text = "";
      for (int a = 0; a < AGENTS; a++)
      if (agent_active[a] && !agent_done[a])
        text = {text, $sformatf(" %0d:%0d", a, prog[a].size())};
      note($sformatf("running, phase %0d, operations left%s", barrier_phase, text));
    end
  end
  active_count = 0;
endtask

// Quiet period, then nothing may be left in flight
task automatic drain_and_check();
  int waited = 0;
  while ((bbl_ref_pkg::tracks.size() != 0 || u_noc.pending() != 0) && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  check(bbl_ref_pkg::tracks.size() == 0, $sformatf(
        "%0d requests still open at the end", bbl_ref_pkg::tracks.size()));
  check(u_noc.pending() == 0, $sformatf("%0d flits still in the NoC at the end", u_noc.pending()));
  bbl_ref_pkg::progress_report();
  foreach (bbl_ref_pkg::tracks[key])
    note($sformatf(
         "open: agent %0d %s line %h mask %h covered %h",
         bbl_ref_pkg::tracks[key].agent,
         type_name(
             bbl_ref_pkg::tracks[key].mtype
         ),
         bbl_ref_pkg::tracks[key].addr,
         bbl_ref_pkg::tracks[key].mask,
         bbl_ref_pkg::tracks[key].covered
         ));
endtask

function automatic void report_stats();
  note($sformatf(
       "requests retired %0d, longest %0d cycles, phases %0d",
       bbl_ref_pkg::retired_count,
       bbl_ref_pkg::retire_max_latency,
       barrier_phase
       ));
  for (int s = 0; s < SLICES; s++)
  note($sformatf(
       "slice %0d: %0d requests (cpu %0d, cu %0d, acc %0d), %0d response flits",
       s,
       bbl_ref_pkg::slice_req_count[s],
       bbl_ref_pkg::class_req_count[s][0],
       bbl_ref_pkg::class_req_count[s][1],
       bbl_ref_pkg::class_req_count[s][2],
       bbl_ref_pkg::slice_rsp_flits[s]
       ));
endfunction

// Knobs from the command line
function automatic void read_knobs();
  int value;
  if ($value$plusargs("seed=%d", value)) seed = longint'(value);
  if (!$value$plusargs("test=%s", test_name)) test_name = "drf_random";
  if ($test$plusargs("verbose")) verbose = 1;
  if ($value$plusargs("noc_delay=%d", value)) knob_noc_delay_max = '{value, value, value};
  if ($value$plusargs("credit_delay=%d", value)) knob_credit_delay_max = '{value, value, value};
  if ($value$plusargs("stall=%d", value)) knob_out_stall_pct = '{value, value, value};
  if ($value$plusargs("axi_lat_max=%d", value)) knob_axi_lat_max = value;
  if ($value$plusargs("axi_ready=%d", value)) knob_axi_ready_pct = value;
  if ($value$plusargs("agent_ready=%d", value)) knob_agent_ready_pct = value;
  if ($value$plusargs("agents=%h", value)) agent_mask = value;
  if ($value$plusargs("phases=%d", value)) phases = value;
  if ($value$plusargs("lines=%d", value)) lines_per_phase = value;
  if ($value$plusargs("ops=%d", value)) ops_per_phase = value;
  if ($value$plusargs("max_cycles=%d", value)) max_cycles = value;
  if ($value$plusargs("req_bound=%d", value)) knob_req_bound = value;
  if ($value$plusargs("home_atomics=%d", value)) knob_home_atomics = value[0];
  if ($value$plusargs("wtfwd=%d", value)) knob_wtfwd = value[0];
  if ($value$plusargs("whole_msgs=%d", value)) knob_whole_msgs = value[0];
  if ($value$plusargs("counters=%d", value)) counters = value[0];
  if ($value$plusargs("amo=%d", value)) use_amo = value[0];
endfunction

function automatic void set_active(int mask);
  for (int a = 0; a < AGENTS; a++) agent_active[a] = mask[a];
endfunction

// Global watchdog
initial begin
  wait (test_name != "");
  wait (cycle > max_cycles);
  fail($sformatf("test did not finish in %0d cycles", max_cycles));
  report_stats();
  finish_test();
end

// Test helpers
task automatic acc_write(int index, logic [3:0] addr, logic [31:0] data);
  if (addr == `BBL_ACC_REG_CTRL) bbl_ref_pkg::set_retry_limit(12 + index, int'(data[7:0]));
  case (index)
    0: g_acc[12].u_apb.write(addr, data);
    1: g_acc[13].u_apb.write(addr, data);
    2: g_acc[14].u_apb.write(addr, data);
    default: g_acc[15].u_apb.write(addr, data);
  endcase
endtask

task automatic acc_read(int index, logic [3:0] addr, output logic [31:0] data);
  case (index)
    0: g_acc[12].u_apb.read(addr, data);
    1: g_acc[13].u_apb.read(addr, data);
    2: g_acc[14].u_apb.read(addr, data);
    default: g_acc[15].u_apb.read(addr, data);
  endcase
endtask

function automatic logic [31:0] acc_cfg(bit r_en, logic [1:0] r_type, bit w_en, logic [1:0] w_type);
  logic [31:0] value = '0;
  value[`BBL_ACFG_R_EN_BIT] = r_en;
  value[`BBL_ACFG_R_TYPE_MSB:`BBL_ACFG_R_TYPE_LSB] = r_type;
  value[`BBL_ACFG_W_EN_BIT] = w_en;
  value[`BBL_ACFG_W_TYPE_MSB:`BBL_ACFG_W_TYPE_LSB] = w_type;
  return value;
endfunction

function automatic void set_plane(int plane, int delay, int credit_delay, int stall);
  knob_noc_delay_max[plane] = delay;
  knob_credit_delay_max[plane] = credit_delay;
  knob_out_stall_pct[plane] = stall;
endfunction

function automatic void quiet_noc();
  for (int plane = 0; plane < 3; plane++) set_plane(plane, 0, 0, 0);
  knob_agent_ready_pct = 100;
  knob_axi_ready_pct = 100;
  knob_axi_lat_min = 20;
  knob_axi_lat_max = 20;
endfunction

function automatic void store_words(int agent, laddr_t line, mask_t mask, int variant = VAR_PLAIN);
  note_used(line);
  for (int w = 0; w < 16; w++)
  if (mask[w]) add_store(agent, byte_addr(line, w), 32'(rng_next(prog_rng)), variant);
endfunction

function automatic void load_words(int agent, laddr_t line, mask_t mask, int variant = VAR_PLAIN);
  note_used(line);
  for (int w = 0; w < 16; w++) if (mask[w]) add_load(agent, byte_addr(line, w), variant);
endfunction

function automatic int sent_by(int first, int last, logic [4:0] mtype);
  int count = 0;
  for (int a = first; a <= last; a++) count += bbl_ref_pkg::sent_count[a][mtype];
  return count;
endfunction

function automatic void require_sent(int first, int last, logic [4:0] mtype);
  int count = sent_by(first, last, mtype);
  note($sformatf("agents %0d to %0d sent %0d %s", first, last, count, type_name(mtype)));
  check(count > 0, $sformatf("agents %0d to %0d never sent %s", first, last, type_name(mtype)));
endfunction

function automatic void require_event(string what, int count);
  note($sformatf("%s: %0d", what, count));
  check(count > 0, $sformatf("the test never produced %s", what));
endfunction

function automatic void all_end_phase();
  add_phase_end(0);
endfunction

// Put a stop point into an agent's program after its n-th acquire
function automatic void insert_point(int agent, int acquires, bit flush);
  int seen = 0;
  for (int i = 0; i < prog[agent].size(); i++) begin
    if (prog[agent][i].kind != OP_ACQUIRE) continue;
    seen++;
    if (seen == acquires) begin
      prog[agent].insert(i + 1, make_op(OP_POINT));
      if (flush) prog[agent].insert(i + 1, make_op(OP_FLUSH));
      return;
    end
  end
endfunction

// Tests
task automatic test_drf_random();

  // Without FwdWTfwd the home must still carry out ReqWTfwd from the compute units
  if (!build_pred) knob_wtfwd = 1;
  note($sformatf(
       "drf_random: %0d phases, %0d lines and %0d reads per agent per phase",
       phases,
       lines_per_phase,
       ops_per_phase
       ));
  for (int i = 0; i < 4; i++) begin
    acc_config[i] = random_acc_config();
    note($sformatf("acc%0d CONFIG %h", 12 + i, acc_config[i]));
  end
  configure_accs();
  gen_drf();
  run_programs();
  if (!build_pred) require_sent(FIRST_CU, FIRST_ACC - 1, `BBL_REQ_WTFWD);
  if (!build_acc) require_sent(FIRST_ACC, AGENTS - 1, `BBL_REQ_WTFWD);
endtask

// Every request type from each class that uses it, on a miss and on a hit
task automatic test_req_classes();
  laddr_t read_line [AGENTS];
  laddr_t write_line[AGENTS];
  acc_config = '{
      acc_cfg(1, `BBL_ACFG_RTYPE_ODATA, 0, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT),
      acc_cfg(1, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O),
      acc_cfg(1, `BBL_ACFG_RTYPE_ODATA, 1, `BBL_ACFG_WTYPE_O)
  };
  configure_accs();
  for (int a = 0; a < AGENTS; a++) begin
    read_line[a]  = make_line(a % 4, 9, 100 + a);
    write_line[a] = make_line(a % 4, 10, 100 + a);
  end
  for (int pass = 0; pass < 2; pass++) begin
    for (int a = 0; a < AGENTS; a++) begin
      load_words(a, read_line[a], 16'h000F);
      if (class_agent(a) == 1) load_words(a, read_line[a], 16'h0010, VAR_SHARED);
      store_words(a, write_line[a], 16'h00F0);
    end
    all_end_phase();
  end

  // Write-backs: the L2s flush, accelerator 12 overflows one set of its cache
  for (int a = 0; a < 4; a++) add(a, make_op(OP_FLUSH));
  for (int k = 0; k < 12; k++) store_words(12, make_line(0, 20, 200 + k), 16'h0003);
  all_end_phase();
  add_final_reads();
  run_programs();
  require_sent(0, 3, `BBL_REQ_S);
  require_sent(0, 3, `BBL_REQ_ODATA);
  require_sent(0, 3, `BBL_REQ_WB);
  require_sent(4, 11, `BBL_REQ_V);
  require_sent(4, 11, `BBL_REQ_S);
  require_sent(4, 11, `BBL_REQ_WT);
  require_sent(12, 15, `BBL_REQ_V);
  require_sent(12, 15, `BBL_REQ_WT);
  require_sent(12, 15, `BBL_REQ_O);
  require_sent(12, 15, `BBL_REQ_ODATA);
  require_sent(12, 15, `BBL_REQ_WB);
endtask

// Shared lines invalidated by a write from each class
task automatic test_shared_invalidate();
  laddr_t line[4];
  int writer[4] = '{0, 4, 12, 13};
  acc_config = '{
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 0, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT)
  };
  configure_accs();
  for (int round = 0; round < 3; round++) begin
    for (int k = 0; k < 4; k++) line[k] = make_line(k, 11 + round, 300 + k);
    for (int k = 0; k < 4; k++) begin
      for (int a = 1; a < 4; a++) load_words(a, line[k], 16'h0101);
      load_words(5 + k, line[k], 16'h0001, VAR_SHARED);
      load_words(14, line[k], 16'h0002);
    end
    all_end_phase();
    for (int k = 0; k < 4; k++) store_words(writer[k], line[k], 16'h000F);
    all_end_phase();
    for (int k = 0; k < 4; k++) begin
      for (int a = 1; a < 4; a++) load_words(a, line[k], 16'h000F);
      load_words(5 + k, line[k], 16'h000F);
      load_words(14, line[k], 16'h000F);
    end
    all_end_phase();
  end
  add_final_reads();
  run_programs();
  for (int a = 1; a < 4; a++)
    require_event($sformatf("FwdInv to cpu%0d", a), bbl_ref_pkg::got_count[a][`BBL_FWD_INV]);
  require_event("FwdInv to the compute units", sent_by(5, 8, `BBL_RSP_INV_ACK));
endtask

// Ownership moved by ReqO and ReqOdata, with data from the former owner
task automatic test_ownership_move();
  acc_config = '{
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 0, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 0, `BBL_ACFG_WTYPE_WT),
      acc_cfg(1, `BBL_ACFG_RTYPE_ODATA, 1, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT)
  };
  configure_accs();
  for (int round = 0; round < 4; round++) begin
    laddr_t line = make_line(round, 30, 400 + round);
    store_words(12, line, 16'h00FF);
    all_end_phase();
    store_words(13, line, 16'h000F);
    all_end_phase();
    store_words(round % 4, line, 16'h0100);
    all_end_phase();
    load_words(14, line, 16'h00FF);
    all_end_phase();
    load_words(4, line, 16'hFFFF);
    load_words(15, line, 16'hFFFF);
    load_words((round + 1) % 4, line, 16'hF0F0);
    all_end_phase();
  end
  add_final_reads();
  run_programs();
  require_event("RspO from a former owner", sent_by(12, 15, `BBL_RSP_O));
  require_event("RspOdata from an accelerator", sent_by(12, 15, `BBL_RSP_ODATA));
  require_event("RspOdata from a CPU", sent_by(0, 3, `BBL_RSP_ODATA));
endtask

// Write-backs racing forwards to the same words
task automatic test_wb_race();
  acc_config = '{
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 0, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 0, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT)
  };
  configure_accs();
  for (int round = 0; round < 12; round++) begin
    laddr_t acc_line = make_line(round % 4, 40, 500 + round);
    laddr_t cpu_line = make_line(round % 4, 41, 500 + round);
    store_words(12, acc_line, 16'hFFFF);
    store_words(round % 4, cpu_line, 16'hFFFF);
    all_end_phase();

    // Evict while others reach for the same words
    for (int k = 0; k < 6; k++) load_words(12, make_line(round % 4, 40, 600 + k), 16'h0001);
    add_idle(13, rng_below(prog_rng, 40));
    store_words(13, acc_line, 16'h000F);
    add_idle(4, rng_below(prog_rng, 40));
    load_words(4, acc_line, 16'hFF00);
    store_words(5, acc_line, 16'h00F0);
    add(round % 4, make_op(OP_FLUSH));
    add_idle(6, rng_below(prog_rng, 40));
    store_words(6, cpu_line, 16'h0003);
    load_words((round + 1) % 4, cpu_line, 16'hFF00);
    all_end_phase();
  end
  add_final_reads();
  run_programs();
  require_event("forwards that met a write-back", bbl_ref_pkg::wb_race_count);
endtask

// Eviction of clean, dirty, shared and owned lines, one owned by three agents
task automatic test_eviction();
  laddr_t line[24];
  acc_config = '{
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 0, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 0, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 0, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT)
  };
  configure_accs();
  for (int round = 0; round < 2; round++) begin
    for (int k = 0; k < 24; k++) line[k] = make_line(round, 50, 700 + 32 * round + k);
    load_words(4, line[0], 16'hFFFF);
    store_words(4, line[1], 16'h0F0F);
    load_words(0, line[2], 16'h0001);
    load_words(1, line[2], 16'h0001);
    load_words(6, line[2], 16'h0001, VAR_SHARED);
    store_words(12, line[3], 16'hFFFF);
    store_words(12, line[4], 16'h001F);
    store_words(13, line[4], 16'h03E0);
    store_words(14, line[4], 16'hFC00);
    store_words(2, line[5], 16'h0003);
    for (int k = 6; k < 16; k++) store_words(4 + k % 8, line[k], 16'h0001 << k);
    all_end_phase();
    for (int k = 16; k < 24; k++) load_words(4 + k % 8, line[k], 16'hFFFF);
    all_end_phase();
    for (int k = 0; k < 16; k++) load_words(k % 16, line[k], 16'hFFFF);
    all_end_phase();
  end
  add_final_reads();
  run_programs();
  require_event("line writes to memory", g_mem[0].u_mem.writes_done + g_mem[1].u_mem.writes_done);
  require_event("revocations of owned words", sent_by(12, 15, `BBL_RSP_RVK_O));
endtask

// Back-to-back lookups to one line from every agent
task automatic test_same_line();
  quiet_noc();
  for (int round = 0; round < 24; round++) begin
    laddr_t line = make_line(round % 4, 60, 800 + round);
    for (int a = 4; a < 12; a++) store_words(a, line, 16'h0001 << (a - 4));
    for (int a = 0; a < 4; a++) load_words(a, line, 16'h0100 << a);
    for (int a = 12; a < 16; a++) load_words(a, line, 16'h1000 << (a - 12));
    all_end_phase();
  end
  add_final_reads();
  run_programs();
endtask

// Releases that drain partly coalesced lines
task automatic test_release_partial();
  acc_config = '{
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 0, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT),
      acc_cfg(1, `BBL_ACFG_RTYPE_ODATA, 1, `BBL_ACFG_WTYPE_O),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT)
  };
  configure_accs();
  for (int round = 0; round < 16; round++) begin
    for (int a = 12; a < 16; a++)
    store_words(a, make_line(round % 4, 70, 900 + 4 * round + a - 12), mask_t'(rng_next(prog_rng
                )) | 16'h0001);
    for (int a = 4; a < 8; a++)
    store_words(a, make_line(round % 4, 71, 900 + 4 * round + a - 4), mask_t'(rng_next(prog_rng
                )) | 16'h0001, VAR_COALESCE);
    all_end_phase();
    for (int a = 12; a < 16; a++)
    load_words((a + 1) % 16 == 0 ? 4 : a - 12, make_line(round % 4, 70, 900 + 4 * round + a - 12),
               16'hFFFF);
    for (int a = 4; a < 8; a++)
    load_words(a + 8, make_line(round % 4, 71, 900 + 4 * round + a - 4), 16'hFFFF);
    all_end_phase();
  end
  add_final_reads();
  run_programs();
endtask

// An invalidation that reaches a translation unit in Invalid-to-Shared
task automatic test_inv_in_is();
  set_plane(PLANE_RSP, 40, 0, 0);
  set_plane(PLANE_FWD, 0, 0, 0);
  set_plane(PLANE_REQ, 0, 0, 0);
  for (int round = 0; round < 48; round++) begin
    laddr_t line = make_line(round % 4, 80, 1000 + round);
    load_words(round % 4, line, 16'h0001);
    add_idle(4 + round % 8, 2 + rng_below(prog_rng, 6));
    store_words(4 + round % 8, line, 16'h0002);
    all_end_phase();
  end
  add_final_reads();
  run_programs();
  require_event("use-once fills at the L2s",
                g_cpu[0].u_l2.use_once_fills +
                g_cpu[1].u_l2.use_once_fills + g_cpu[2].u_l2.use_once_fills +
                g_cpu[3].u_l2.use_once_fills);
endtask

// A valid-read forwarded to an owner whose data has not arrived
task automatic test_reqv_pending_owner();
  acc_config = '{
      acc_cfg(1, `BBL_ACFG_RTYPE_ODATA, 1, `BBL_ACFG_WTYPE_WT),
      acc_cfg(1, `BBL_ACFG_RTYPE_ODATA, 1, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT)
  };
  configure_accs();
  set_plane(PLANE_RSP, 30, 0, 0);
  set_plane(PLANE_FWD, 0, 0, 0);
  set_plane(PLANE_REQ, 0, 0, 0);
  for (int round = 0; round < 32; round++) begin
    laddr_t acc_line = make_line(round % 4, 90, 1100 + round);
    laddr_t cpu_line = make_line(round % 4, 91, 1100 + round);
    load_words(12 + round % 2, acc_line, 16'h000F);
    add_idle(4, 1 + rng_below(prog_rng, 4));
    load_words(4, acc_line, 16'h000F);
    store_words(round % 4, cpu_line, 16'h0100);
    add_idle(5, 1 + rng_below(prog_rng, 4));
    load_words(5, cpu_line, 16'h0200);
    all_end_phase();
  end
  add_final_reads();
  run_programs();
  require_event("RspNack", bbl_ref_pkg::nack_count);
endtask

// Forward credits run out on widely shared lines
task automatic test_fwd_starvation();
  laddr_t line[32];
  knob_agent_ready_pct = 15;
  set_plane(PLANE_FWD, 8, 8, 30);
  acc_config = '{
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O)
  };
  configure_accs();
  for (int round = 0; round < 3; round++) begin
    for (int k = 0; k < 32; k++) line[k] = make_line(k % 4, 100 + k / 4, 1200 + 32 * round + k);
    for (int k = 0; k < 32; k++) begin
      for (int a = 0; a < 4; a++) load_words(a, line[k], 16'h8000);
      for (int a = 4; a < 12; a++) load_words(a, line[k], 16'h4000, VAR_SHARED);
    end
    all_end_phase();
    for (int k = 0; k < 32; k++) store_words(12 + k % 4, line[k], 16'h0001 << (k % 8));
    for (int k = 0; k < 32; k++) store_words(4 + k % 8, line[k], 16'h0100 << (k % 4));
    all_end_phase();
  end
  add_final_reads();
  run_programs();
endtask

// Reset of one agent module in mid-traffic, then an access in its first cycle
task automatic reset_one(int agent);
  int waited = 0;
  wait (at_point[agent]);
  note($sformatf("agent %0d quiesced at its stop point", agent));
  if (agent < 4) begin
    case (agent)
      0: g_cpu[0].u_l2.quiesce = 1;
      1: g_cpu[1].u_l2.quiesce = 1;
      2: g_cpu[2].u_l2.quiesce = 1;
      default: g_cpu[3].u_l2.quiesce = 1;
    endcase
  end else if (agent >= 12) begin
    flush_acc(agent - 12);
    case (agent)
      12: g_acc[12].u_drv.quiesce = 1;
      13: g_acc[13].u_drv.quiesce = 1;
      14: g_acc[14].u_drv.quiesce = 1;
      default: g_acc[15].u_drv.quiesce = 1;
    endcase
  end
  if (agent < 4 || agent >= 12) begin
    while (!quiesce_ack_of(
        agent
    ) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(quiesce_ack_of(agent), $sformatf("agent %0d never raises quiesce_ack", agent));
    repeat (4) @(posedge clk);
    check(!agent_fwd_rx_ready[agent], $sformatf(
          "agent %0d keeps forward rx_ready high while quiesced", agent));
  end

  // Check that an accelerator owns nothing once its flush is done
  if (agent >= 12) begin
    int owned = 0;
    foreach (bbl_ref_pkg::owner[waddr]) if (bbl_ref_pkg::owner[waddr] == agent) owned++;
    check(owned == 0, $sformatf("acc%0d owns %0d words when its reset starts", agent, owned));
  end
  set_agent_reset(agent, 1);
  repeat (10) @(posedge clk);
  at_point[agent] = 0;
  repeat (2) @(posedge clk);
  set_agent_reset(agent, 0);
  if (agent < 4) begin
    case (agent)
      0: g_cpu[0].u_l2.quiesce = 0;
      1: g_cpu[1].u_l2.quiesce = 0;
      2: g_cpu[2].u_l2.quiesce = 0;
      default: g_cpu[3].u_l2.quiesce = 0;
    endcase
  end else if (agent >= 12) begin
    case (agent)
      12: g_acc[12].u_drv.quiesce = 0;
      13: g_acc[13].u_drv.quiesce = 0;
      14: g_acc[14].u_drv.quiesce = 0;
      default: g_acc[15].u_drv.quiesce = 0;
    endcase
  end
  note($sformatf("agent %0d out of reset", agent));
endtask

function automatic bit quiesce_ack_of(int agent);
  case (agent)
    0: return g_cpu[0].quiesce_ack;
    1: return g_cpu[1].quiesce_ack;
    2: return g_cpu[2].quiesce_ack;
    3: return g_cpu[3].quiesce_ack;
    12: return g_acc[12].quiesce_ack;
    13: return g_acc[13].quiesce_ack;
    14: return g_acc[14].quiesce_ack;
    default: return g_acc[15].quiesce_ack;
  endcase
endfunction

task automatic set_agent_reset(int agent, bit value);
  if (value) bbl_ref_pkg::progress_forget(agent);
  if (agent < 4) tu_rst[agent] <= value;
  else if (agent < 12) cu_rst[agent-4] <= value;
  else acc_rst[agent-12] <= value;
endtask

task automatic test_reset_agents();
  int order[] = '{0, 12, 4, 1, 13, 5, 2, 14, 3, 15};

  // Accelerators own words; CTRL.FLUSH writes them back before each reset
  acc_config = '{
      acc_cfg(1, `BBL_ACFG_RTYPE_ODATA, 1, `BBL_ACFG_WTYPE_O),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O),
      acc_cfg(1, `BBL_ACFG_RTYPE_ODATA, 1, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 0, `BBL_ACFG_WTYPE_WT)
  };
  configure_accs();
  phases = 12;
  gen_drf();
  foreach (order[i]) insert_point(order[i], 1 + i, order[i] < 4);
  fork
    run_programs();
    foreach (order[i]) reset_one(order[i]);
  join
  check_write_back_error();
endtask

// Reset of the LLC with every agent, then a new program from memory contents
task automatic test_reset_llc();
  phases = 4;
  configure_accs();
  gen_drf();
  for (int a = 0; a < AGENTS; a++) insert_point(a, 2, 0);
  fork
    run_programs();
    begin
      for (int a = 0; a < AGENTS; a++) wait (at_point[a]);
      note("every agent at its stop point, resetting the LLC with every agent");
      noc_rst <= 1'b1;
      llc_rst <= 1'b1;
      tu_rst  <= '1;
      acc_rst <= '1;
      cu_rst  <= '1;
      repeat (20) @(posedge clk);
      for (int a = 4; a < 12; a++) prog[a].delete();
      for (int a = 0; a < AGENTS; a++) begin
        prog[a].delete();
        agent_done[a] = 1;
        at_point[a]   = 0;
      end
      barrier_arrived = 0;
      bbl_ref_pkg::rebase_from_memory();
      noc_rst <= 1'b0;
      llc_rst <= 1'b0;
      tu_rst  <= '0;
      acc_rst <= '0;
      cu_rst  <= '0;
    end
  join
  repeat (8) @(posedge clk);
  configure_accs();
  used_lines.delete();
  used_line_set.delete();
  phases = 3;
  gen_drf();
  run_programs();
endtask

// Illegal requests are answered with RspErr, counted and dropped
task automatic illegal_count_sum(output int total);
  logic [31:0] count;
  total = 0;
  for (int s = 0; s < SLICES; s++) begin
    u_llc_apb.read(12'(`BBL_REG_SLICE_BASE + `BBL_REG_SLICE_STRIDE * s + `BBL_SREG_ILLEGAL_COUNT),
                   count);
    total += int'(count);
  end
endtask

task automatic send_illegal(string name, logic [4:0] mtype, laddr_t line, mask_t mask, int dst,
                            logic [3:0] amo, logic [3:0] expected, logic [3:0] also_ok = 4'hF);
  logic [3:0] code;
  logic [3:0] predicted;
  int count_before;
  int count_after;
  hdr_t hdr;
  hdr.mtype = mtype;
  hdr.src = 5'd4;
  hdr.addr = line;
  hdr.mask = mask;
  hdr.amo = amo;

  // Let the model take a class map written on the last edge
  repeat (2) @(posedge clk);
  predicted = bbl_ref_pkg::request_error(dst - AGENTS, hdr);
  check(predicted == expected || predicted == also_ok, $sformatf(
        "%s: the model predicts code %0d, the test expects %0d", name, predicted, expected));
  illegal_count_sum(count_before);
  g_cu[4].u_cu.send_raw(mtype, line, mask, dst, amo, code);
  illegal_count_sum(count_after);
  note($sformatf(
       "%s: RspErr code %0d, ILLEGAL_COUNT %0d to %0d", name, code, count_before, count_after));
  check(code == expected || code == also_ok, $sformatf(
        "%s answered with code %0d, expected %0d", name, code, expected));
  check(count_after == count_before + 1, $sformatf(
        "%s moved ILLEGAL_COUNT from %0d to %0d", name, count_before, count_after));
endtask

// Move agent 4 to another class while it is idle
task automatic set_agent4_class(logic [1:0] cls);
  logic [31:0] map = `BBL_CLASS_MAP_RESET;
  map[9:8] = cls;
  u_llc_apb.write(`BBL_REG_CLASS_MAP, map);
  class_map = map;
endtask

task automatic test_illegal();
  laddr_t line = make_line(1, 3, 1900);
  int home = AGENTS + home_of(line);
  logic [3:0] atomic_code;
  logic [3:0] no_acc_type;
  knob_home_atomics = 1;
  knob_wtfwd = 1;
  atomic_code = build_amo ? `BBL_ERR_AMO : `BBL_ERR_TYPE;
  no_acc_type = build_acc ? `BBL_ERR_CLASS : `BBL_ERR_TYPE;
  knob_allow_illegal = 1;
  g_cu[4].u_cu.expect_errors = 1;
  set_active(16'h0000);
  send_illegal("type 0", 5'h00, line, 16'h0001, home, 0, `BBL_ERR_TYPE);
  send_illegal("empty ReqV mask", `BBL_REQ_V, line, 16'h0000, home, 0, `BBL_ERR_MASK);
  send_illegal("partial ReqS", `BBL_REQ_S, line, 16'h00FF, home, 0, `BBL_ERR_MASK);
  send_illegal("ReqO from a CU", `BBL_REQ_O, line, 16'h0001, home, 0, no_acc_type);
  send_illegal("ReqWB from a CU", `BBL_REQ_WB, line, 16'hFFFF, home, 0, `BBL_ERR_CLASS);
  send_illegal("ReqV to the wrong slice", `BBL_REQ_V, line, 16'h0001, AGENTS + (home_of(line
               ) + 1) % SLICES, 0, `BBL_ERR_HOME);

  // Bad atomic masks and codes
  send_illegal("ReqWTdata on three words", `BBL_REQ_WTDATA, line, 16'h0007, home, 1, atomic_code);
  send_illegal("ReqWTdata with code 9", `BBL_REQ_WTDATA, line, 16'h0001, home, 9, atomic_code);
  if (!knob_home_atomics)
    send_illegal("ReqWTdata before home atomics", `BBL_REQ_WTDATA, line, 16'h0001, home, 1,
                 `BBL_ERR_TYPE);
  if (!knob_wtfwd)
    send_illegal("ReqWTfwd before it is built", `BBL_REQ_WTFWD, line, 16'h0001, home, 0,
                 `BBL_ERR_TYPE);

  // Requests that the build removes
  if (!build_amo) begin
    send_illegal("ReqWTdata with AMO_EN 0", `BBL_REQ_WTDATA, line, 16'h0001, home, 1,
                 `BBL_ERR_TYPE);
    send_illegal("ReqWTdata pair with AMO_EN 0", `BBL_REQ_WTDATA, line, 16'h0030, home, 0,
                 `BBL_ERR_TYPE);
  end
  if (!build_acc) begin
    send_illegal("ReqO with empty mask and ACC_EN 0", `BBL_REQ_O, line, 16'h0000, home, 0,
                 `BBL_ERR_TYPE);
    send_illegal("partial ReqOdata from a CU with ACC_EN 0", `BBL_REQ_ODATA, line, 16'h0003,
                 home, 0, `BBL_ERR_MASK);
    send_illegal("partial ReqWB from a CU with ACC_EN 0", `BBL_REQ_WB, line, 16'h0100, home, 0,
                 `BBL_ERR_MASK);
  end

  // Agent 4 moved to the CPU class while it is idle
  set_agent4_class(2'd0);
  send_illegal("partial ReqOdata from a CPU", `BBL_REQ_ODATA, line, 16'h000F, home, 0,
               `BBL_ERR_MASK);
  send_illegal("partial ReqWB from a CPU", `BBL_REQ_WB, line, 16'h000F, home, 0, `BBL_ERR_MASK);
  send_illegal("ReqV from a CPU", `BBL_REQ_V, line, 16'h0001, home, 0, `BBL_ERR_CLASS);
  if (!build_acc)
    send_illegal("ReqO from a CPU with ACC_EN 0", `BBL_REQ_O, line, 16'hFFFF, home, 0,
                 `BBL_ERR_TYPE);

  // Agent 4 in the ACC class: the types an accelerator without its cache may not send
  set_agent4_class(2'd2);
  if (build_acc)
    send_illegal("ReqS from an accelerator cache", `BBL_REQ_S, line, 16'hFFFF, home, 0,
                 `BBL_ERR_CLASS);
  else begin
    send_illegal("ReqO from an accelerator", `BBL_REQ_O, line, 16'h0001, home, 0, `BBL_ERR_TYPE);
    send_illegal("whole-line ReqO from an accelerator", `BBL_REQ_O, line, 16'hFFFF, home, 0,
                 `BBL_ERR_TYPE);
    send_illegal("partial ReqOdata from an accelerator", `BBL_REQ_ODATA, line, 16'h0010, home, 0,
                 `BBL_ERR_MASK);
    send_illegal("partial ReqWB from an accelerator", `BBL_REQ_WB, line, 16'h00F0, home, 0,
                 `BBL_ERR_MASK);
    send_illegal("whole-line ReqOdata from an accelerator", `BBL_REQ_ODATA, line, 16'hFFFF, home,
                 0, `BBL_ERR_CLASS);
    send_illegal("whole-line ReqWB from an accelerator", `BBL_REQ_WB, line, 16'hFFFF, home, 0,
                 `BBL_ERR_CLASS);
  end
  if (!build_amo)
    send_illegal("ReqWTdata from an accelerator with AMO_EN 0", `BBL_REQ_WTDATA, line, 16'h0001,
                 home, 1, `BBL_ERR_TYPE);
  else if (build_acc)
    send_illegal("ReqWTdata from an accelerator cache", `BBL_REQ_WTDATA, line, 16'h0001, home, 1,
                 `BBL_ERR_CLASS);
  u_llc_apb.write(`BBL_REG_CLASS_MAP, `BBL_CLASS_MAP_RESET);
  class_map = `BBL_CLASS_MAP_RESET;
  g_cu[4].u_cu.expect_errors = 0;
  knob_allow_illegal = 0;

  // An illegal request is no array error: the error logs and their counts stay clear
  for (int s = 0; s < SLICES; s++) begin
    logic [11:0] base = 12'(`BBL_REG_SLICE_BASE + `BBL_REG_SLICE_STRIDE * s);
    check_reg(base + `BBL_SREG_ERR_INFO, 32'h0, $sformatf("slice %0d ERR_INFO after illegal requests", s));
    check_reg(base + `BBL_SREG_CE_COUNT, 32'h0, $sformatf("slice %0d CE_COUNT after illegal requests", s));
    check_reg(base + `BBL_SREG_UE_COUNT, 32'h0, $sformatf("slice %0d UE_COUNT after illegal requests", s));
    check_reg(base + `BBL_SREG_IRQ_CAUSE, 32'h0, $sformatf(
              "slice %0d IRQ_CAUSE after illegal requests", s));
  end
endtask

// Register reset values, writes, byte strobes and unmapped offsets
task automatic check_reg(logic [11:0] addr, logic [31:0] expected, string name);
  logic [31:0] value;
  u_llc_apb.read(addr, value);
  check(value == expected, $sformatf("%s reads %h, expected %h", name, value, expected));
endtask

task automatic test_registers();
  logic [31:0] value;
  logic [31:0] unused_value;
  bit slverr;
  check_reg(`BBL_REG_ID, `BBL_ID_VALUE, "ID");
  check_reg(`BBL_REG_CTRL, 32'h1, "CTRL");
  check_reg(`BBL_REG_CLASS_MAP, `BBL_CLASS_MAP_RESET, "CLASS_MAP");
  check_reg(`BBL_REG_WEIGHTS, `BBL_WEIGHTS_RESET, "WEIGHTS");
  check_reg(`BBL_REG_QUOTAS, `BBL_QUOTAS_RESET, "QUOTAS");
  check_reg(`BBL_REG_WAYS_CPU, `BBL_WAYS_RESET, "WAYS_CPU");
  check_reg(`BBL_REG_WAYS_CU, `BBL_WAYS_RESET, "WAYS_CU");
  check_reg(`BBL_REG_WAYS_ACC, `BBL_WAYS_RESET, "WAYS_ACC");
  check_reg(`BBL_REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
  check_reg(`BBL_REG_BUILD, build_value(0), "BUILD");
  for (int s = 0; s < SLICES; s++) begin
    logic [11:0] base = 12'(`BBL_REG_SLICE_BASE + `BBL_REG_SLICE_STRIDE * s);
    check_reg(base + `BBL_SREG_STATUS, 32'h0, $sformatf("slice %0d STATUS", s));
    check_reg(base + `BBL_SREG_ERR_INFO, 32'h0, $sformatf("slice %0d ERR_INFO", s));
    check_reg(base + `BBL_SREG_CE_COUNT, 32'h0, $sformatf("slice %0d CE_COUNT", s));
    check_reg(base + `BBL_SREG_UE_COUNT, 32'h0, $sformatf("slice %0d UE_COUNT", s));
    check_reg(base + `BBL_SREG_ILLEGAL_COUNT, 32'h0, $sformatf("slice %0d ILLEGAL_COUNT", s));
  end
  u_llc_apb.write(`BBL_REG_WEIGHTS, 32'h0003_0502);
  check_reg(`BBL_REG_WEIGHTS, 32'h0003_0502, "WEIGHTS after a write");
  u_llc_apb.transfer(1, `BBL_REG_WEIGHTS, 32'h0011_2233, 4'b0010, unused_value, slverr);
  check_reg(`BBL_REG_WEIGHTS, 32'h0003_2202, "WEIGHTS after a write of byte 1");
  u_llc_apb.write(`BBL_REG_WEIGHTS, `BBL_WEIGHTS_RESET);
  u_llc_apb.write(`BBL_REG_CLASS_MAP, `BBL_CLASS_MAP_RESET | 32'hC000_0000);
  check_reg(`BBL_REG_CLASS_MAP, `BBL_CLASS_MAP_RESET, "CLASS_MAP with code 3 for agent 15");
  u_llc_apb.write(`BBL_REG_CLASS_MAP, `BBL_CLASS_MAP_RESET);
  u_llc_apb.transfer(0, 12'h0FC, '0, 4'b0, value, slverr);
  check(slverr && value == 0, $sformatf("unmapped offset 0x0FC: pslverr %0d, data %h", slverr, value
        ));
  u_llc_apb.transfer(1, 12'h0F8, 32'hFFFF_FFFF, 4'hF, value, slverr);
  check(slverr, "a write to unmapped offset 0x0F8 completes without pslverr");
  // BUILD is read-only
  u_llc_apb.transfer(1, `BBL_REG_BUILD, 32'hFFFF_FFFF, 4'hF, value, slverr);
  check_reg(`BBL_REG_BUILD, build_value(0), "BUILD after a write of ones");

  // Accelerator caches, whose prediction fields read zero with PRED_EN 0
  for (int i = 0; i < 4 && ACC_EN != 0; i++) begin
    logic [31:0] writable = 32'h0000_FFFF;
    if (!build_pred) begin
      writable[`BBL_ACFG_R_OP_BIT] = 1'b0;
      writable[`BBL_ACFG_R_CID_MSB:`BBL_ACFG_R_CID_LSB] = '0;
      writable[`BBL_ACFG_W_OP_BIT] = 1'b0;
      writable[`BBL_ACFG_W_CID_MSB:`BBL_ACFG_W_CID_LSB] = '0;
    end
    acc_read(i, `BBL_ACC_REG_CONFIG, value);
    check(value == 0, $sformatf("acc%0d CONFIG reads %h after reset", 12 + i, value));
    acc_read(i, `BBL_ACC_REG_CTRL, value);
    check(value == 32'(`BBL_ACC_RETRY_RESET), $sformatf(
          "acc%0d CTRL reads %h after reset", 12 + i, value));
    acc_read(i, `BBL_ACC_REG_BUILD, value);
    check(value == build_value(1), $sformatf(
          "acc%0d BUILD reads %h, expected %h", 12 + i, value, build_value(1)));
    acc_write(i, `BBL_ACC_REG_CONFIG, 32'hFFFF_FFFF);
    acc_read(i, `BBL_ACC_REG_CONFIG, value);
    check(value == writable, $sformatf(
          "acc%0d CONFIG reads %h after writing ones, expected %h", 12 + i, value, writable));
    acc_write(i, `BBL_ACC_REG_CONFIG, 32'h0);
  end
  check_error_registers();
endtask

// AXI read errors poison the words of their beat and are logged
task automatic test_axi_error();
  laddr_t line_a = make_line(2, 7, 2000);
  laddr_t line_b = make_line(2, 8, 2000);
  logic [31:0] info;
  logic [31:0] addr_lo;
  logic [31:0] irq_status;
  axi_read_error[line_a] = 1;
  axi_read_error[line_b] = 2;
  for (int w = 0; w < 8; w++) begin
    bbl_ref_pkg::expect_poison[{line_a, 4'(w)}]   = 1;
    bbl_ref_pkg::expect_poison[{line_b, 4'(w+8)}] = 1;
  end
  set_active(16'h0010);
  load_words(4, line_a, 16'hFFFF);
  load_words(4, line_b, 16'hFFFF);
  all_end_phase();
  store_words(4, line_a, 16'h00FF);
  store_words(4, line_b, 16'hFF00);
  all_end_phase();
  load_words(4, line_a, 16'hFFFF);
  load_words(4, line_b, 16'hFFFF);
  add_phase_end(1);
  add(4, make_op(OP_END));
  run_programs();
  u_llc_apb.read(12'(`BBL_REG_SLICE_BASE + `BBL_REG_SLICE_STRIDE * 2 + `BBL_SREG_ERR_INFO), info);
  u_llc_apb.read(12'(`BBL_REG_SLICE_BASE + `BBL_REG_SLICE_STRIDE * 2 + `BBL_SREG_ERR_ADDR_LO),
                 addr_lo);
  check(info[0] && info[3:2] == 2'd3 && info[4], $sformatf(
        "slice 2 ERR_INFO %h after AXI read errors", info));
  u_llc_apb.read(`BBL_REG_IRQ_STATUS, irq_status);
  check(irq_status[3:0] == 4'b0100, $sformatf("IRQ_STATUS %h after AXI read errors", irq_status));
  check(llc_irq, "irq is low after AXI read errors with IRQ_EN set");
  check(addr_lo[31:6] == {line_a, 6'b0} >> 6 || addr_lo[31:6] == {line_b, 6'b0} >> 6, $sformatf(
        "slice 2 ERR_ADDR_LO %h names neither failing line", addr_lo));
  axi_read_error.delete();
endtask

initial begin
  read_knobs();
  prog_rng = rng_seed(7777);
  set_active(agent_mask);
  build_pool();
  note($sformatf("test %s seed %0d sets %0d agents %h", test_name, seed, SETS, agent_mask));
  reset_all();
  check_llc_id();
  read_build();

  // Run each test in a fork of its own, which Verilator emits as a separate
  // coroutine. Called inline, every test and its helpers were compiled as one
  // C++ function of 134 MB.
  case (test_name)
    "drf_random": fork test_drf_random(); join
    "drf_stress": begin
      knob_noc_delay_max = '{12, 12, 12};
      knob_credit_delay_max = '{6, 6, 6};
      knob_out_stall_pct = '{30, 30, 30};
      knob_agent_ready_pct = 50;
      knob_axi_ready_pct = 40;
      knob_axi_lat_max = 120;
      fork test_drf_random(); join
    end
    "req_classes": fork test_req_classes(); join
    "shared_invalidate": fork test_shared_invalidate(); join
    "ownership_move": fork test_ownership_move(); join
    "wb_race": fork test_wb_race(); join
    "eviction": fork test_eviction(); join
    "same_line": fork test_same_line(); join
    "release_partial": fork test_release_partial(); join
    "inv_in_is": fork test_inv_in_is(); join
    "reqv_pending_owner": fork test_reqv_pending_owner(); join
    "fwd_starvation": fork test_fwd_starvation(); join
    "quota_flood": fork test_quota_flood(); join
    "perf_latency": fork test_perf_latency(); join
    "perf_throughput": fork test_perf_throughput(); join
    "class_share": fork test_class_share(); join
    "reader_progress": fork test_reader_progress(); join
    "eviction_three_owners": fork test_eviction_three_owners(); join
    "model_victim_during_hit": fork test_model_victim_during_hit(); join
    "model_victim_exempt_sharer": fork test_model_victim_exempt_sharer(); join
    "model_set_waiter_sleeps": fork test_model_set_waiter_sleeps(); join
    "model_victim_waiter_sleeps": fork test_model_victim_waiter_sleeps(); join
    "model_set_waiter_behind_line_waiter": fork test_model_set_waiter_behind_line_waiter(); join
    "model_inv_during_upgrade": fork test_model_inv_during_upgrade(); join
    "model_inv_in_writeback_window": fork test_model_inv_in_writeback_window(); join
    "model_wb_copy_predicted_read": fork test_model_wb_copy_predicted_read(); join
    "model_amo_on_owned_word": fork test_model_amo_on_owned_word(); join
    "model_wtfwd_during_writeback": fork test_model_wtfwd_during_writeback(); join
    "reset_agents": fork test_reset_agents(); join
    "reset_llc": fork test_reset_llc(); join
    "illegal_requests": fork test_illegal(); join
    "registers": fork test_registers(); join
    "axi_error": fork test_axi_error(); join
    "error_single": fork test_error_single(); join
    "error_scrub": fork test_error_scrub(); join
    "error_double_owned": fork test_error_double_owned(); join
    "error_tag_fatal": fork test_error_tag_fatal(); join
    "scrub_race": fork test_scrub_race(); join
    "flush_under_traffic": fork test_flush_under_traffic(); join
    "counters": fork test_counters(); join
    "poison_mesi": fork test_poison_mesi(); join
    "tag_error_count": fork test_tag_error_count(); join
    "tag_error_one_lookup": fork test_tag_error_one_lookup(); join
    "mixed_soak": fork test_mixed_soak(); join
    "reset_llc_traffic": fork test_reset_llc_traffic(); join
    "reset_acc_alone": fork test_reset_acc_alone(); join
    "walk_owned_words": fork test_walk_owned_words(); join
    "walk_commands": fork test_walk_commands(); join
    "wb_miss_victims": fork test_wb_miss_victims(); join
    "miss_victim_states": fork test_miss_victim_states(); join
    "walk_owned_held": fork test_walk_owned_held(); join
    "tag_error_clean_set": fork test_tag_error_clean_set(); join
    "acc_replay": fork test_acc_replay(); join
    "odata_half_fatal": fork test_odata_half_fatal(); join
    "class_code_three": fork test_class_code_three(); join
    "way_mask_zero": fork test_way_mask_zero(); join
    "inject_back_to_back": fork test_inject_back_to_back(); join
    "inject_back_to_back_tag": fork test_inject_back_to_back_tag(); join
    "inject_back_to_back_dir": fork test_inject_back_to_back_dir(); join
    "inject_rearm": fork test_inject_rearm(); join
    "amo_miss_valid_victim": fork test_amo_miss_valid_victim(); join
    "set_wait_cpu": fork test_set_wait_cpu(); join
    "error_unowned_lines": fork test_error_unowned_lines(); join
    "acc_held_ways": fork test_acc_held_ways(); join
    "putm_at_port": fork test_putm_at_port(); join
    default: run_coverage_test();
  endcase
  drain_and_check();
  report_stats();
  finish_test();
end

// Nothing starts a transfer and no port accepts one while its block is in reset
always @(posedge clk) begin
  if (llc_rst && llc_rst_seen && !noc_rst) begin
    if (slice_fwd_valid != 0 || slice_rspi_valid != 0 || axi_arvalid != 0 || axi_awvalid != 0 ||
        axi_wvalid != 0 || apb_pready || slice_req_rx_ready != 0 || slice_rsp_rx_ready != 0)
      fail("bbl_llc drives a transfer or a ready level during reset");
  end
  for (int a = 0; a < 4; a++) begin
    if (tu_rst[a] && tu_rst_seen[a] &&
        (agent_req_valid[a] || agent_rspi_valid[a] || agent_fwd_rx_ready[a] ||
         agent_rsp_rx_ready[a] || agent_req_tx_ready[a] || agent_rspi_tx_ready[a]))
      fail($sformatf("bbl_mesi_tu %0d drives a link during reset", a));
    if (acc_rst[a] && acc_rst_seen[a] &&
        (agent_req_valid[12+a] || agent_rspi_valid[12+a] || agent_fwdi_valid[12+a] ||
         agent_fwd_rx_ready[12+a] || agent_rsp_rx_ready[12+a]))
      fail($sformatf("bbl_acc_cache %0d drives a link during reset", 12 + a));
  end
  if (tu_rst[0] && tu_rst_seen[0] &&
      (g_cpu[0].l2req_ready || g_cpu[0].l2rsp_valid || g_cpu[0].l2fwd_valid ||
       g_cpu[0].l2ans_ready))
    fail("bbl_mesi_tu 0 drives its L2 side during reset");
  if (acc_rst[0] && acc_rst_seen[0] &&
      (g_acc[12].dp_ready || g_acc[12].done_valid || g_acc[12].pready))
    fail("bbl_acc_cache 12 drives its datapath or APB side during reset");
end
