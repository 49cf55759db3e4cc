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
  line |= laddr_t'(set_index) << 2;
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

function automatic bit may_amo(int agent);
  return use_amo && (class_agent(agent) != 1 || knob_home_atomics);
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

// Program the accelerator caches
task automatic configure_accs();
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

// Tests
task automatic test_drf_random();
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
endtask

initial begin
  read_knobs();
  prog_rng = rng_seed(7777);
  set_active(agent_mask);
  build_pool();
  note($sformatf("test %s seed %0d sets %0d agents %h", test_name, seed, SETS, agent_mask));
  reset_all();
  check_llc_id();
  case (test_name)
    "drf_random": test_drf_random();
    default: fail($sformatf("no test named %s", test_name));
  endcase
  drain_and_check();
  report_stats();
  finish_test();
end
