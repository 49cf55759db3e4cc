// Fairness, progress and performance tests, and directed model cases

localparam int FLOOD_MISSES = 300;
localparam int SHARE_WINDOW = 10000;
localparam int THROUGHPUT_WINDOW = 10000;
localparam int READER_READS = 150;
localparam int READER_RSP_DELAY = 40;
localparam int READER_WRITERS = 4;

localparam int FEED_FLOOD = 0;
localparam int FEED_SHARE = 1;
localparam int FEED_MIX = 2;
localparam int FEED_WRITERS = 3;

// Agents fed while a measurement runs
bit feeding;
int feed_mode;
int fed[AGENTS];
longint mix_writes;
longint mix_reads;
longint mix_base;
laddr_t reader_line;
bit flood_window;
int flood_fresh;

// Percentile of a list of latencies
function automatic int percentile(int values[$], int per_mille);
  int sorted[$] = values;
  int index;
  if (sorted.size() == 0) return 0;
  sorted.sort();
  index = (sorted.size() * per_mille + 999) / 1000 - 1;
  if (index < 0) index = 0;
  return sorted[index];
endfunction

// AXI counts of one slice
function automatic longint axi_reads(int slice);
  case (slice)
    0: return g_mem[0].u_mem.reads_done;
    1: return g_mem[1].u_mem.reads_done;
    2: return g_mem[2].u_mem.reads_done;
    default: return g_mem[3].u_mem.reads_done;
  endcase
endfunction

function automatic longint axi_writes(int slice);
  case (slice)
    0: return g_mem[0].u_mem.writes_done;
    1: return g_mem[1].u_mem.writes_done;
    2: return g_mem[2].u_mem.writes_done;
    default: return g_mem[3].u_mem.writes_done;
  endcase
endfunction

task automatic set_ways(logic [15:0] cpu, logic [15:0] cu, logic [15:0] acc);
  u_llc_apb.write(`BBL_REG_WAYS_CPU, {16'b0, cpu});
  u_llc_apb.write(`BBL_REG_WAYS_CU, {16'b0, cu});
  u_llc_apb.write(`BBL_REG_WAYS_ACC, {16'b0, acc});
endtask

function automatic void set_acc_inflight(int count);
  g_acc[12].u_drv.max_inflight = count;
  g_acc[13].u_drv.max_inflight = count;
  g_acc[14].u_drv.max_inflight = count;
  g_acc[15].u_drv.max_inflight = count;
endfunction

// Flood of slice 0 by the compute units: one-word ReqWT and whole-line ReqV in
// turn over 64 lines of each unit, and with flood_fresh set every so many requests
// to a line new to the LLC
function automatic void add_flood_op(int agent, int n);
  int unit = agent - FIRST_CU;
  bit fresh = (flood_fresh != 0) && (n % flood_fresh == flood_fresh - 1);
  int serial = (flood_fresh != 0) ? n / flood_fresh : 0;
  bit write = fresh ? (serial % 2 == 0) : (n % 2 == 0);
  laddr_t line = make_line(0, (n + 8 * unit) % SETS, 4000 + unit);
  if (fresh) line = make_line(0, (serial + 8 * unit) % SETS, 4100 + 8 * (serial / SETS) + unit);
  if (write) begin
    add_store(agent, byte_addr(line, unit), 32'(rng_next(prog_rng)));
  end else begin
    add_load(agent, byte_addr(line, unit + 8), VAR_FULL);
    add(agent, make_op(OP_ACQUIRE));
  end
endfunction

// Share lines of one agent: every way of its own four sets of slice 0
localparam int SHARE_SETS = 4;

function automatic laddr_t share_line(int agent, int index);
  return make_line(0, SHARE_SETS * agent + index % SHARE_SETS, 6000 + index / SHARE_SETS);
endfunction

// Class whose ways hold a share line, from its tag
function automatic int share_class(int index);
  int way = index / SHARE_SETS;
  return (way < 4) ? 0 : (way < 12) ? 1 : 2;
endfunction

// Counter word of a compute unit, in a CU way of the last of its own sets
localparam int SHARE_COUNT_EVERY = 4;
localparam int SHARE_COUNTERS = 8;

function automatic logic [39:0] share_counter(int agent, int n);
  return byte_addr(share_line(agent, (4 + n % SHARE_COUNTERS) * SHARE_SETS + SHARE_SETS - 1), 5);
endfunction

// Reads that hit the reader's own sets, which no other agent reads in the window.
// Compute units read one word, so that the response links keep room. Every fourth
// request of a compute unit is an AMOADD instead, because the write pass of an
// atomic takes an S0 cycle from every class, so lookups queue at the slice and the
// arbiter, not the NoC, decides the shares. The AMOADDs go to the one set that the
// unit's reads skip, because the set stays in flight until the write pass leaves S3.
function automatic void add_share_op(int agent, int n);
  int index = n % (16 * SHARE_SETS);
  case (class_agent(agent))
    0: add_load(agent, byte_addr(share_line(agent, index), 0));
    1: begin
      if (n % SHARE_COUNT_EVERY == SHARE_COUNT_EVERY - 1) begin
        add_count(agent, share_counter(agent, n / SHARE_COUNT_EVERY));
      end else begin
        add_load(agent, byte_addr(share_line(agent, index), 2), VAR_WORD);
        add(agent, make_op(OP_ACQUIRE));
      end
    end
    default: add_load(agent, byte_addr(share_line(agent, index), 1));
  endcase
endfunction

// The 70/30 hit mix: compute units write while writes are under 30% of the requests so far
function automatic void add_mix_op(int agent, int n);
  case (class_agent(agent))
    0: add_load(agent, byte_addr(make_line(0, (5 * n + 16 * agent) % SETS, 1800 + agent), 0));
    1: begin
      longint others = sent_by(0, 3, `BBL_REQ_S) + sent_by(12, 15, `BBL_REQ_V) - mix_base;
      if (mix_writes * 10 < 3 * (mix_writes + mix_reads + others)) begin
        add_store(agent, byte_addr(make_line(0, (3 * n + 8 * agent) % SETS, 1809), agent),
                  32'(rng_next(prog_rng)));
        mix_writes++;
      end else begin
        add_load(agent, byte_addr(make_line(0, (3 * n + 8 * agent + 4) % SETS, 1808), 2), VAR_FULL);
        add(agent, make_op(OP_ACQUIRE));
        mix_reads++;
      end
    end
    default: begin
      add_load(agent, byte_addr(make_line(0, (7 * n + 16 * agent) % SETS, 1804 + agent - FIRST_ACC),
                                1));
      add(agent, make_op(OP_ACQUIRE));
    end
  endcase
endfunction

function automatic void feed_next(int agent);
  int n = fed[agent];
  fed[agent]++;
  case (feed_mode)
    FEED_FLOOD: add_flood_op(agent, n);
    FEED_SHARE: add_share_op(agent, n);
    FEED_MIX: add_mix_op(agent, n);
    default: add_store(agent, byte_addr(reader_line, agent), 32'(rng_next(prog_rng)));
  endcase
endfunction

// Keep the programs of the masked agents topped up until feeding is cleared
task automatic feed_agents(int mask, bit close_phase);
  for (int a = 0; a < AGENTS; a++) fed[a] = 0;
  while (feeding) begin
    for (int a = 0; a < AGENTS; a++) if (mask[a]) while (prog[a].size() < 8) feed_next(a);
    @(posedge clk);
  end

  // Drop what was not issued and close each program
  for (int a = 0; a < AGENTS; a++) begin
    if (!mask[a]) continue;
    prog[a].delete();
    add(a, make_op(OP_RELEASE));
    if (close_phase) begin
      add(a, make_op(OP_BARRIER));
      add(a, make_op(OP_ACQUIRE));
    end
    add(a, make_op(OP_END));
  end
endtask

// CPU misses of every cluster, one outstanding each, to lines new to the LLC
function automatic void add_cpu_misses(int count, int tag_base);
  for (int a = 0; a < 4; a++)
  for (int k = 0; k < count; k++) begin
    add_load(a, byte_addr(make_line(0, k % SETS, tag_base + 4 * (k / SETS) + a), 0));
    add(a, make_op(OP_RELEASE));
  end
endfunction

function automatic void report_latency(string name, int samples[$], longint cycles,
                                       longint fills);
  note($sformatf(
       "%s: %0d CPU misses in %0d cycles, %0d lines read from memory; latency p50 %0d, p99 %0d, p99.9 %0d, max %0d cycles",
       name,
       samples.size(),
       cycles,
       fills,
       percentile(
           samples, 500
       ),
       percentile(
           samples, 990
       ),
       percentile(
           samples, 999
       ),
       percentile(
           samples, 1000
       )
       ));
endfunction

// One run of CPU misses while the compute units flood slice 0 from before the
// first miss to after the last
task automatic flood_run(string name, int fresh, int tag_base, output int samples[$]);
  longint fills;
  longint cycles;
  longint lookups;
  int tsb_peak = 0;
  set_active(16'h0FFF);
  for (int a = 0; a < 4; a++) add_idle(a, 400);
  add_cpu_misses(FLOOD_MISSES, tag_base);
  for (int a = 0; a < 4; a++) add(a, make_op(OP_END));
  bbl_ref_pkg::cpu_latency.delete();
  flood_fresh = fresh;
  feed_mode = FEED_FLOOD;
  feeding = 1;
  fork
    run_programs();
    feed_agents(16'h0FF0, 0);
    begin
      repeat (300) @(posedge clk);
      fills = axi_reads(0);
      u_noc.u_req.measure_start();
      flood_window = 1;
      note($sformatf("%s running, CPU misses start", name));
      while (!(agent_done[0] && agent_done[1] && agent_done[2] && agent_done[3])) begin
        repeat (64) @(posedge clk);
        if (cycle % 20000 < 64)
          note($sformatf(
               "%s: %0d CPU misses done, CU pool backlogged in %0d of %0d cycles",
               name,
               bbl_ref_pkg::cpu_latency.size(),
               u_noc.u_req.measure_waiting[0][1],
               u_noc.u_req.measure_cycles
               ));
      end
      u_noc.u_req.measure_stop();
      flood_window = 0;
      feeding = 0;
    end
    begin
      logic [31:0] status;
      wait (flood_window);
      while (flood_window) begin
        u_llc_apb.read(12'(`BBL_REG_SLICE_BASE + `BBL_SREG_STATUS), status);
        if (int'(status[5:0]) > tsb_peak) tsb_peak = int'(status[5:0]);
        repeat (8) @(posedge clk);
      end
    end
  join
  samples = bbl_ref_pkg::cpu_latency;
  cycles = u_noc.u_req.measure_cycles;
  lookups = u_noc.u_req.measure_taken[0][0] + u_noc.u_req.measure_taken[0][1] +
      u_noc.u_req.measure_taken[0][2];
  report_latency(name, samples, cycles, axi_reads(0) - fills);
  note($sformatf(
       "%s window %0d cycles: CU pool of slice 0 backlogged in %0d, out of credits in %0d; slice 0 took %0d lookups (%0.3f per cycle; CPU %0d, CU %0d), TSB peak %0d entries",
       name,
       cycles,
       u_noc.u_req.measure_waiting[0][1],
       u_noc.u_req.measure_full[0][1],
       lookups,
       real'(lookups) / real'(cycles),
       u_noc.u_req.measure_taken[0][0],
       u_noc.u_req.measure_taken[0][1],
       tsb_peak
       ));
  check(u_noc.u_req.measure_waiting[0][1] == cycles, $sformatf(
        "the CU pool of slice 0 was not backlogged in every cycle of the %s window", name));
  check(samples.size() >= 4 * FLOOD_MISSES, $sformatf(
        "%0d CPU misses under the %s, expected %0d", samples.size(), name, 4 * FLOOD_MISSES));
endtask

function automatic void judge_flood(string name, int unloaded[$], int loaded[$]);
  int base_p999 = percentile(unloaded, 999);
  int flood_p999 = percentile(loaded, 999);
  note($sformatf(
       "CPU miss latency p99.9: unloaded %0d, under the %s %0d cycles, ratio %0.2f, target 4.00",
       base_p999,
       name,
       flood_p999,
       real'(flood_p999) / real'(base_p999 == 0 ? 1 : base_p999)
       ));
  check(flood_p999 <= 4 * base_p999, $sformatf(
        "CPU p99.9 miss latency under the %s is above 4x its unloaded value", name));
endfunction

// CPU miss latency under a compute-unit flood of the same slice, against unloaded
task automatic test_quota_flood();
  int unloaded[$];
  int hit_flood[$];
  int miss_flood[$];
  longint start;
  longint fills;
  quiet_noc();
  note($sformatf("quota_flood: %0d misses per CPU cluster in each run, weights and quotas at reset",
                 FLOOD_MISSES));

  // Let the tag walk after reset finish, because lookups wait for it
  repeat (2 * SETS) @(posedge clk);

  // Unloaded: CPU misses alone
  set_active(16'h000F);
  add_cpu_misses(FLOOD_MISSES, 5000);
  for (int a = 0; a < 4; a++) add(a, make_op(OP_END));
  bbl_ref_pkg::cpu_latency.delete();
  fills = axi_reads(0);
  start = cycle;
  run_programs();
  unloaded = bbl_ref_pkg::cpu_latency;
  report_latency("unloaded", unloaded, cycle - start, axi_reads(0) - fills);
  check(unloaded.size() >= 4 * FLOOD_MISSES, $sformatf(
        "%0d unloaded CPU misses, expected %0d", unloaded.size(), 4 * FLOOD_MISSES));

  // Bring the compute units' lines into the LLC
  set_active(16'h0FF0);
  flood_fresh = 0;
  for (int a = FIRST_CU; a < FIRST_ACC; a++) begin
    for (int k = 0; k < SETS; k++)
    add_load(a, byte_addr(make_line(0, k, 4000 + a - FIRST_CU), a - FIRST_CU + 8), VAR_FULL);
    add(a, make_op(OP_RELEASE));
    add(a, make_op(OP_END));
  end
  run_programs();

  // A flood of hits, which fills the lookup pipeline, then one with a quarter misses,
  // which fills the CU quota of TSB entries
  flood_run("hit flood", 0, 5100, hit_flood);
  flood_run("miss flood", 4, 5200, miss_flood);
  judge_flood("hit flood", unloaded, hit_flood);
  judge_flood("miss flood", unloaded, miss_flood);
endtask

// Unloaded shared-read hit latency at the slice ports
task automatic test_perf_latency();
  int samples;
  longint fills;
  quiet_noc();
  set_active(16'h0010);
  for (int k = 0; k < 16; k++) load_words(4, make_line(0, k, 1700), 16'h0001, VAR_FULL);
  add(4, make_op(OP_RELEASE));
  add(4, make_op(OP_END));
  run_programs();
  bbl_ref_pkg::lat_samples.delete();
  bbl_ref_pkg::lat_enable = 1;
  fills = axi_reads(0);
  set_active(16'h0001);
  for (int k = 0; k < 16; k++) begin
    load_words(0, make_line(0, k, 1700), 16'h0001);
    add(0, make_op(OP_RELEASE));
    add_idle(0, 30);
  end
  add(0, make_op(OP_END));
  run_programs();
  bbl_ref_pkg::lat_enable = 0;
  samples = bbl_ref_pkg::lat_samples.size();
  note($sformatf(
       "shared-read hit latency: measured %0d cycles (max of %0d, min %0d), target 10",
       percentile(
           bbl_ref_pkg::lat_samples, 1000
       ),
       samples,
       percentile(
           bbl_ref_pkg::lat_samples, 1
       )
       ));
  check(samples == 16, $sformatf("%0d latency samples, expected 16", samples));
  check(axi_reads(0) == fills, "a measured ReqS missed in the LLC");
  check(percentile(bbl_ref_pkg::lat_samples, 1000) <= 10,
        "shared-read hit latency is above its target of 10 cycles");
endtask

// Warm lines of slice 0 so that the measured requests all hit
task automatic warm_slice0();
  quiet_noc();
  knob_axi_lat_min = 8;
  knob_axi_lat_max = 8;
  set_active(16'h0FF0);
  for (int k = 0; k < 10 * SETS; k++)
  load_words(4 + k % 8, make_line(0, k % SETS, 1800 + k / SETS), 16'h0001, VAR_FULL);
  for (int a = 4; a < 12; a++) begin
    add(a, make_op(OP_RELEASE));
    add(a, make_op(OP_ACQUIRE));
    add(a, make_op(OP_END));
  end
  run_programs();
endtask

// Lookups per cycle of one slice on a 70/30 read/write hit mix from sixteen agents
task automatic test_perf_throughput();
  longint fills;
  longint cycles;
  longint lookups;
  longint reads;
  longint writes;
  longint fewest;
  real rate;
  real read_share;
  warm_slice0();
  set_active(16'hFFFF);
  mix_writes = 0;
  mix_reads = 0;
  mix_base = sent_by(0, 3, `BBL_REQ_S) + sent_by(12, 15, `BBL_REQ_V);
  feed_mode = FEED_MIX;
  feeding = 1;
  fork
    run_programs();
    feed_agents(16'hFFFF, 0);
    begin
      repeat (300) @(posedge clk);
      fills = axi_reads(0);
      u_noc.u_req.measure_start();
      repeat (THROUGHPUT_WINDOW) @(posedge clk);
      u_noc.u_req.measure_stop();
      feeding = 0;
    end
  join

  // Mix, rate and sources in the window
  cycles = u_noc.u_req.measure_cycles;
  lookups = u_noc.u_req.measure_taken[0][0] + u_noc.u_req.measure_taken[0][1] +
      u_noc.u_req.measure_taken[0][2];
  reads = u_noc.u_req.measure_types[0][`BBL_REQ_S] + u_noc.u_req.measure_types[0][`BBL_REQ_V];
  writes = u_noc.u_req.measure_types[0][`BBL_REQ_WT];
  read_share = real'(reads) / real'(reads + writes);
  rate = real'(lookups) / real'(cycles);
  fewest = lookups;
  for (int a = 0; a < AGENTS; a++)
  if (u_noc.u_req.measure_source[0][a] < fewest) fewest = u_noc.u_req.measure_source[0][a];
  note($sformatf(
       "window of %0d cycles: %0d lookups, %0d ReqS (CPU), %0d ReqV (CU %0d, ACC %0d), %0d one-word ReqWT (CU), %0d other",
       cycles,
       lookups,
       u_noc.u_req.measure_types[0][`BBL_REQ_S],
       u_noc.u_req.measure_types[0][`BBL_REQ_V],
       u_noc.u_req.measure_taken[0][1] - writes,
       u_noc.u_req.measure_taken[0][2],
       writes,
       lookups - reads - writes
       ));
  note($sformatf(
       "mix in the window: %0.1f%% reads, %0.1f%% writes; every agent sent at least %0d requests; %0d lines read from memory",
       100.0 * read_share,
       100.0 * (1.0 - read_share),
       fewest,
       axi_reads(
           0
       ) - fills
       ));
  note($sformatf(
       "slice 0 lookups per cycle: measured %0.3f over %0d cycles, target 0.85", rate, cycles));
  check(read_share >= 0.69 && read_share <= 0.71, $sformatf(
        "the window mix has %0.1f%% reads, not 70%%", 100.0 * read_share));
  check(reads + writes == lookups, "the window holds requests other than the mix");
  check(fewest > 0, "an agent sent no request in the window");
  check(axi_reads(0) == fills, "a request in the window missed in the LLC");
  check(rate >= 0.85, "slice 0 lookups per cycle are below the target of 0.85");
endtask

`define SHARE_INGRESS u_llc.slice_gen[0].u_slice.ingress

localparam int BLOCK_EMPTY = 0;
localparam int BLOCK_REPLAY = 1;
localparam int BLOCK_SET = 2;
localparam int BLOCK_QUOTA = 3;
localparam int BLOCK_TSB = 4;
localparam int BLOCK_SLOTS = 5;
localparam int BLOCK_LINK = 6;
localparam int BLOCK_CAUSES = 7;

// Arbiter view of each class at slice 0 in a share window
bit share_watch;
longint watch_cycles;
longint watch_eligible[3];
longint watch_granted[3];
longint watch_unfunded[3];
longint watch_taken_internal[3];
longint watch_blocked[3][BLOCK_CAUSES];
longint watch_other_link_empty[3];
int watch_run_cycles[3];
int watch_run_grants[3];
int watch_longest_cycles[3];
int watch_longest_grants[3];
int watch_deficit_start[3];
int watch_deficit_low[3];

function automatic int class_deficit(int c);
`ifdef BBL_NETLIST
  return 0;
`else
  return int'($signed(`SHARE_INGRESS.arbiter.deficit_reg[c]));
`endif
endfunction

function automatic void watch_clear();
  watch_cycles = 0;
  for (int c = 0; c < 3; c++) begin
    watch_eligible[c] = 0;
    watch_granted[c] = 0;
    watch_unfunded[c] = 0;
    watch_taken_internal[c] = 0;
    watch_other_link_empty[c] = 0;
    watch_run_cycles[c] = 0;
    watch_run_grants[c] = 0;
    watch_longest_cycles[c] = 0;
    watch_longest_grants[c] = 0;
    for (int b = 0; b < BLOCK_CAUSES; b++) watch_blocked[c][b] = 0;
    watch_deficit_start[c] = class_deficit(c);
    watch_deficit_low[c] = watch_deficit_start[c];
  end
endfunction

// Longest wait of a class that is eligible in every cycle, in grants to the other
// classes: N sums (ceil(257 / w) + 1) * w_o + 256 over the other weighted classes,
// and the wait is at most 3N + 2
function automatic int wait_bound(int weight[3], int c);
  int refills = (257 + weight[c] - 1) / (weight[c] == 0 ? 1 : weight[c]);
  int others = 0;
  for (int o = 0; o < 3; o++)
  if (o != c && weight[o] != 0) others += (refills + 1) * weight[o] + 256;
  return 3 * others + 2;
endfunction

// Sample the ingress between clock edges while share_watch is set
task automatic watch_ingress();
`ifdef BBL_NETLIST
  if (share_watch) fail("the share window samples the ingress, which a netlist does not keep");
`else
  while (share_watch) begin
    logic [2:0] eligible;
    logic [2:0] waiting;
    logic [2:0] pop;
    logic [2:0] funded;
    logic [4:0] set_busy;
    logic [1:0] queued[3];
    logic [2:0] head_link;
    bit internal;
    @(negedge clk);
    eligible = `SHARE_INGRESS.class_eligible;
    waiting = `SHARE_INGRESS.head_valid;
    pop = `SHARE_INGRESS.class_pop;
    funded = `SHARE_INGRESS.arbiter.funded;
    set_busy = `SHARE_INGRESS.pipe_set_busy_mask;
    queued[0] = `SHARE_INGRESS.class_gen[0].slots.queued;
    queued[1] = `SHARE_INGRESS.class_gen[1].slots.queued;
    queued[2] = `SHARE_INGRESS.class_gen[2].slots.queued;
    head_link = {
      `SHARE_INGRESS.class_gen[2].slots.pick,
      `SHARE_INGRESS.class_gen[1].slots.pick,
      `SHARE_INGRESS.class_gen[0].slots.pick
    };
    internal = `SHARE_INGRESS.sel_amo || `SHARE_INGRESS.sel_replay || `SHARE_INGRESS.sel_tsb;
    watch_cycles++;
    for (int c = 0; c < 3; c++) begin
      int others = 0;
      for (int o = 0; o < 3; o++) if (o != c && pop[o]) others++;

      // Name the first rule that holds the class back
      if (eligible[c]) begin
        watch_eligible[c]++;
        if (internal) watch_taken_internal[c]++;
      end else if (!waiting[c]) begin
        watch_blocked[c][BLOCK_EMPTY]++;
      end else if (`SHARE_INGRESS.replay_head_valid || `SHARE_INGRESS.pipe_init) begin
        watch_blocked[c][BLOCK_REPLAY]++;
      end else if (set_busy[2+c]) begin
        watch_blocked[c][BLOCK_SET]++;
      end else if (`SHARE_INGRESS.held_reg[c] >= `SHARE_INGRESS.quota_cap[c]) begin
        watch_blocked[c][BLOCK_QUOTA]++;
      end else if (`SHARE_INGRESS.held_total >= `BBL_TSB_ENTRIES - `BBL_TSB_RESERVED) begin
        watch_blocked[c][BLOCK_TSB]++;
      end else if (!`SHARE_INGRESS.fwd_free || !`SHARE_INGRESS.wb_free) begin
        watch_blocked[c][BLOCK_SLOTS]++;
      end else begin
        watch_blocked[c][BLOCK_LINK]++;
        if (!queued[c][!head_link[c]]) watch_other_link_empty[c]++;
      end

      // Count grants and the wait of an eligible class
      if (pop[c]) begin
        watch_granted[c]++;
        if (!funded[c]) watch_unfunded[c]++;
      end
      if (eligible[c] && !pop[c]) begin
        watch_run_cycles[c]++;
        watch_run_grants[c] += others;
      end else begin
        watch_run_cycles[c] = 0;
        watch_run_grants[c] = 0;
      end
      if (watch_run_cycles[c] > watch_longest_cycles[c])
        watch_longest_cycles[c] = watch_run_cycles[c];
      if (watch_run_grants[c] > watch_longest_grants[c])
        watch_longest_grants[c] = watch_run_grants[c];
      if (class_deficit(c) < watch_deficit_low[c]) watch_deficit_low[c] = class_deficit(c);
    end
  end
`endif
endtask

function automatic string percent_of(longint part, longint whole);
  return $sformatf("%0.2f%%", 100.0 * real'(part) / real'(whole == 0 ? 1 : whole));
endfunction

// Report each class at the arbiter and check its longest wait
function automatic void watch_report(string names[3], int weight[3]);
  for (int c = 0; c < 3; c++) begin
    longint idle = watch_cycles - watch_eligible[c];
    int bound = wait_bound(weight, c);
    note($sformatf(
         "  %s at the arbiter: eligible in %s of %0d cycles, granted %0d (%0d unfunded), deficit %0d at start, %0d at end, lowest %0d",
         names[c],
         percent_of(
             watch_eligible[c], watch_cycles
         ),
         watch_cycles,
         watch_granted[c],
         watch_unfunded[c],
         watch_deficit_start[c],
         class_deficit(
             c
         ),
         watch_deficit_low[c]
         ));
    if (idle != 0)
      note($sformatf(
           "  %s not eligible in %0d cycles: empty queues %0d, replay or pipeline init %0d, set in flight %0d, class quota %0d, shared TSB entries %0d, forward or write-back slots %0d, response link full %0d (other link queue empty in %0d)",
           names[c],
           idle,
           watch_blocked[c][BLOCK_EMPTY],
           watch_blocked[c][BLOCK_REPLAY],
           watch_blocked[c][BLOCK_SET],
           watch_blocked[c][BLOCK_QUOTA],
           watch_blocked[c][BLOCK_TSB],
           watch_blocked[c][BLOCK_SLOTS],
           watch_blocked[c][BLOCK_LINK],
           watch_other_link_empty[c]
           ));
    note($sformatf(
         "  %s longest wait while eligible: %0d cycles, %0d grants to other classes, bound %0d grants; S0 taken by internal operations in %0d eligible cycles",
         names[c],
         watch_longest_cycles[c],
         watch_longest_grants[c],
         bound,
         watch_taken_internal[c]
         ));
    if (weight[c] != 0)
      check(watch_longest_grants[c] <= bound, $sformatf(
            "%s waited %0d grants to other classes, over its bound of %0d",
            names[c],
            watch_longest_grants[c],
            bound
            ));
  end
endfunction

// One window of class shares at slice 0
task automatic measure_share(int weight[3]);
  string names[3] = '{"CPU", "CU", "ACC"};
  longint fills = axi_reads(0);
  longint total;
  longint cycles;
  int sum = weight[0] + weight[1] + weight[2];
  u_noc.u_req.measure_start();
  watch_clear();
  share_watch = 1;
  fork
    watch_ingress();
  join_none
  repeat (SHARE_WINDOW) @(posedge clk);
  u_noc.u_req.measure_stop();
  share_watch = 0;
  cycles = u_noc.u_req.measure_cycles;
  total = u_noc.u_req.measure_taken[0][0] + u_noc.u_req.measure_taken[0][1] +
      u_noc.u_req.measure_taken[0][2];
  note($sformatf(
       "weights %0d, %0d, %0d: %0d lookups in %0d cycles (%0.3f per cycle), %0d lines read from memory",
       weight[0],
       weight[1],
       weight[2],
       total,
       cycles,
       real'(total) / real'(cycles),
       axi_reads(
           0
       ) - fills
       ));
  for (int c = 0; c < 3; c++) begin
    real target = real'(weight[c]) / real'(sum);
    real share = real'(u_noc.u_req.measure_taken[0][c]) / real'(total);
    note($sformatf(
         "  %s share %0.2f%%, target %0.2f%%, band %0.2f%% to %0.2f%%; backlogged in %0d cycles, out of credits in %0d",
         names[c],
         100.0 * share,
         100.0 * target,
         95.0 * target,
         105.0 * target,
         u_noc.u_req.measure_waiting[0][c],
         u_noc.u_req.measure_full[0][c]
         ));
    check(u_noc.u_req.measure_waiting[0][c] == cycles, $sformatf(
          "%s was not backlogged in every cycle of the window, so its share cannot be judged",
          names[c]
          ));
    check(share >= 0.95 * target && share <= 1.05 * target, $sformatf(
          "%s share %0.2f%% is outside 5%% of its weight share %0.2f%%",
          names[c],
          100.0 * share,
          100.0 * target
          ));
  end
  watch_report(names, weight);
  check(axi_reads(0) == fills, "a lookup in the share window missed in the LLC");
endtask

// Delivered lookups per class against the programmed weights, every class backlogged
task automatic test_class_share();
  int weights[4][3] = '{'{4, 8, 4}, '{1, 14, 1}, '{6, 6, 4}, '{1, 12, 3}};
  longint fills;
  quiet_noc();
  set_ways(16'h000F, 16'h0FF0, 16'hF000);
  u_llc_apb.write(`BBL_REG_QUOTAS, 32'h0008_1008);
  note("class_share: ways 0-3 CPU, 4-11 CU, 12-15 ACC; quotas CPU 8, CU 16, ACC 8");

  // Fill every way of each agent's sets, each class its own ways
  set_active(16'hFFFF);
  fills = axi_reads(0);
  for (int owner = 0; owner < AGENTS; owner++) begin
    for (int k = 0; k < 16 * SHARE_SETS; k++) begin
      laddr_t line = share_line(owner, k);
      case (share_class(k))
        0: add_load(owner % 4, byte_addr(line, 0));
        1: begin
          add_load(FIRST_CU + owner % 8, byte_addr(line, 2), VAR_FULL);
          add(FIRST_CU + owner % 8, make_op(OP_ACQUIRE));
        end
        default: add_load(FIRST_ACC + owner % 4, byte_addr(line, 1));
      endcase
    end
  end
  for (int a = 0; a < AGENTS; a++) begin
    add(a, make_op(OP_RELEASE));
    add(a, make_op(OP_END));
  end
  run_programs();
  note($sformatf("warm-up filled %0d lines of slice 0", axi_reads(0) - fills));
  check(axi_reads(0) - fills == 16 * SETS, "the warm-up did not fill each line exactly once");

  // Every class backlogged under each weight setting
  for (int a = FIRST_CU; a < FIRST_ACC; a++)
  for (int k = 0; k < SHARE_COUNTERS; k++) bbl_ref_pkg::mark_counter(share_counter(a, k));
  set_acc_inflight(8);
  feed_mode = FEED_SHARE;
  feeding = 1;
  fork
    run_programs();
    feed_agents(16'hFFFF, 1);
    begin
      foreach (weights[s]) begin
        u_llc_apb.write(`BBL_REG_WEIGHTS, {8'b0, 8'(weights[s][2]), 8'(weights[s][1]), 8'(weights[s][0])
                                          });
        repeat (300) @(posedge clk);
        measure_share(weights[s]);
      end
      feeding = 0;
    end
  join
  for (int a = FIRST_ACC; a < AGENTS; a++)
  note($sformatf(
       "acc%0d: %0d loads fed, %0d ReqV sent", a, fed[a], bbl_ref_pkg::sent_count[a][`BBL_REQ_V]));
endtask

// One reader against the writers at one retry limit
task automatic reader_part(int part, int limit);
  int writer_mask = (1 << READER_WRITERS) - 1;
  string stores = "";
  reader_line = make_line(3, 33 + part, 2100 + part);

  // A write-through accelerator takes the testbench's retry limit
  if (cache_agent(12)) acc_write(0, `BBL_ACC_REG_CTRL, limit);
  else knob_retry_limit = limit;
  bbl_ref_pkg::progress_clear();
  set_active(16'h1000 | writer_mask);

  // Read the words above the writers' own, one at a time
  for (int k = 0; k < READER_READS; k++) begin
    add_load(12, byte_addr(reader_line, READER_WRITERS + k % (16 - READER_WRITERS)), VAR_WORD);
    add(12, make_op(OP_ACQUIRE));
  end
  add(12, make_op(OP_RELEASE));
  add(12, make_op(OP_BARRIER));
  add(12, make_op(OP_ACQUIRE));
  add(12, make_op(OP_END));
  feed_mode = FEED_WRITERS;
  feeding = 1;
  fork
    run_programs();
    feed_agents(writer_mask, 1);
    begin
      while (prog[12].size() > 4) @(posedge clk);
      feeding = 0;
    end
  join

  // The writers' last values
  set_active(16'h0010);
  load_words(4, reader_line, 16'hFFFF);
  add(4, make_op(OP_RELEASE));
  add(4, make_op(OP_END));
  run_programs();

  for (int a = 0; a < READER_WRITERS; a++) stores = {stores, $sformatf(" %0d", fed[a])};
  begin
    string spread = "";
    for (int rounds = 0; rounds <= limit; rounds++)
    if (bbl_ref_pkg::progress_retired_after[12].exists(rounds))
      spread = {
        spread, $sformatf(" %0d after %0d,", bbl_ref_pkg::progress_retired_after[12][rounds], rounds)
      };
    note($sformatf(
         "retry limit %0d: accelerator 12 read %0d times with ReqV, %0d nacked rounds, longest %0d, %0d escalations; reads done:%s writers stored%s times",
         limit,
         bbl_ref_pkg::progress_requests[12],
         bbl_ref_pkg::progress_nacked_rounds[12],
         bbl_ref_pkg::progress_longest[12],
         bbl_ref_pkg::progress_escalations[12],
         spread,
         stores
         ));
  end
  check(bbl_ref_pkg::progress_longest[12] <= limit, "a read saw more nacked rounds than its limit");
  require_event($sformatf("nacked rounds at retry limit %0d", limit),
                bbl_ref_pkg::progress_nacked_rounds[12]);
  require_event($sformatf("escalations at retry limit %0d", limit),
                bbl_ref_pkg::progress_escalations[12]);
endtask

// A reader keeps its progress bound while the CPUs fight over other words of its line
task automatic test_reader_progress();
  acc_config[0] = acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT);
  configure_accs();
  set_plane(PLANE_RSP, READER_RSP_DELAY, 0, 0);
  g_acc[12].u_drv.max_inflight = 1;

  // Keep the line moving from writer to writer. A write-back would leave it at
  // home, where a ReqV is never nacked.
  g_cpu[0].u_l2.evict_pct = 0;
  g_cpu[1].u_l2.evict_pct = 0;
  g_cpu[2].u_l2.evict_pct = 0;
  g_cpu[3].u_l2.evict_pct = 0;

  reader_part(0, 2);
  reader_part(1, int'(`BBL_ACC_RETRY_RESET));
  knob_retry_limit = int'(`BBL_ACC_RETRY_RESET);
endtask

// Run the given agents' programs as one phase
task automatic run_stage(int mask);
  set_active(mask);
  add_phase_end(0);
  for (int a = 0; a < AGENTS; a++) if (mask[a]) add(a, make_op(OP_END));
  run_programs();
endtask

// Read back every used word with every agent
task automatic run_final_reads();
  set_active(16'hFFFF);
  add_final_reads();
  run_programs();
endtask

function automatic int axi_pending(int slice);
  case (slice)
    0: return g_mem[0].u_mem.pending();
    1: return g_mem[1].u_mem.pending();
    2: return g_mem[2].u_mem.pending();
    default: return g_mem[3].u_mem.pending();
  endcase
endfunction

// Wait for a line write to reach memory at a slice, then for its writes to settle
task automatic wait_memory_write(int slice, longint earlier);
  int waited = 0;
  int quiet = 0;
  longint seen = axi_writes(slice);
  while ((axi_writes(slice) == earlier || quiet < 100) && waited < 4000) begin
    @(posedge clk);
    waited++;
    quiet = (axi_writes(slice) == seen && axi_pending(slice) == 0) ? quiet + 1 : 0;
    seen = axi_writes(slice);
  end
  check(axi_writes(slice) != earlier, $sformatf("no line was written to memory at slice %0d", slice
        ));
endtask

function automatic void check_memory(laddr_t line, string what);
  line_t data = ddr_read(line);
  int wrong = 0;
  for (int w = 0; w < 16; w++) begin
    logic [31:0] expected = bbl_ref_pkg::committed_value({line, 4'(w)});
    if (data[w*32+:32] !== expected) begin
      wrong++;
      fail($sformatf(
           "%s: memory holds %h for word %0d of line %h, expected %h",
           what,
           data[w*32+:32],
           w,
           line,
           expected
           ));
    end
  end
  if (wrong == 0) pass();
endfunction

function automatic int owned_words(laddr_t line);
  int count = 0;
  for (int w = 0; w < 16; w++) if (bbl_ref_pkg::owner_of({line, 4'(w)}) >= 0) count++;
  return count;
endfunction

// Cycles from one agent's last request at a slice to another's
function automatic int request_gap(int slice, int first, int second);
  return int'(u_noc.u_req.last_delivered[slice][second] - u_noc.u_req.last_delivered[slice][first]);
endfunction

function automatic string cpu0_state(laddr_t line);
  if (!g_cpu[0].u_l2.state.exists(line)) return "ST_I";
  return g_cpu[0].u_l2.state[line].name();
endfunction

task automatic wait_cpu0_idle();
  int waited = 0;
  while ((prog[0].size() != 0 || g_cpu[0].u_l2.count_held() != 0 || bbl_ref_pkg::outstanding(
          0
      ) != 0) && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  check(prog[0].size() == 0 && bbl_ref_pkg::outstanding(0) == 0,
        "CPU0 did not finish its write-back");
endtask

task automatic wait_queued(bit forward, int out, int source, logic [4:0] mtype);
  int waited = 0;
  while (!(forward ? u_noc.u_fwd.pair_holds(
          out, source, mtype
      ) : u_noc.u_req.pair_holds(
          out, source, mtype
      )) && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  check(waited < 2000, $sformatf("no %s was queued from port %0d to port %0d", type_name(mtype),
                                 source, out));
endtask

// Eviction of a line whose words belong to three accelerators, and in the last round four
task automatic test_eviction_three_owners();
  for (int i = 0; i < 4; i++) acc_config[i] = acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O);
  configure_accs();
  set_ways(16'hFFFF, 16'h0001, 16'h0001);
  note("eviction_three_owners: compute units and accelerators fill way 0 only");
  for (int round = 0; round < 4; round++) begin
    int slice = round;
    laddr_t line = make_line(slice, 9 + round, 3000 + round);
    laddr_t other = make_line(slice, 9 + round, 3100 + round);
    int owners[$];
    int count;
    mask_t rest = '0;
    int stage_mask = 0;
    int recalls[$];
    int distinct[int];
    longint writes;

    case (round)
      0: owners = '{12, 13, 14};
      1: owners = '{13, 14, 15};
      2: owners = '{12, 14, 15};
      default: owners = '{12, 13, 14, 15};
    endcase
    count = owners.size();

    // Home words written by CU5 except in round 2, where the line stays clean
    for (int w = 0; w < 16; w++) if (w % (count + 1) == count) rest[w] = 1'b1;
    if (round != 2) begin
      store_words(5, line, rest);
      run_stage(16'h0020);
    end

    // Each owner takes its words with ReqO
    foreach (owners[k]) begin
      mask_t words = '0;
      for (int w = 0; w < 16; w++) if (w % (count + 1) == k) words[w] = 1'b1;
      store_words(owners[k], line, words);
      stage_mask |= 1 << owners[k];
    end
    run_stage(stage_mask);
    for (int w = 0; w < 16; w++) begin
      int holder = bbl_ref_pkg::owner_of({line, 4'(w)});
      if (holder >= 0) distinct[holder] = 1;
    end
    note($sformatf(
         "round %0d: line %h has %0d owners on %0d words before the eviction",
         round,
         line,
         distinct.num(),
         owned_words(
             line
         )
         ));
    check(distinct.num() == count, $sformatf(
          "line %h has %0d owners before the eviction, expected %0d", line, distinct.num(), count));
    foreach (owners[k]) recalls.push_back(bbl_ref_pkg::got_count[owners[k]][`BBL_FWD_RVK_O]);
    writes = axi_writes(slice);

    // A compute-unit miss in the same set takes the only permitted way
    load_words(4, other, 16'h0001);
    run_stage(16'h0010);
    wait_memory_write(slice, writes);
    foreach (owners[k])
    check(bbl_ref_pkg::got_count[owners[k]][`BBL_FWD_RVK_O] == recalls[k] + 1, $sformatf(
          "owner %0d got %0d FwdRvkO for the eviction, expected 1",
          owners[k],
          bbl_ref_pkg::got_count[owners[k]][`BBL_FWD_RVK_O] - recalls[k]
          ));
    check(owned_words(line) == 0, $sformatf("line %h keeps owned words after its eviction", line));
    check_memory(line, $sformatf("round %0d eviction", round));

    // Every agent reads every word afterwards
    for (int a = 0; a < AGENTS; a++) load_words(a, line, 16'hFFFF);
    run_stage(16'hFFFF);
  end
  run_final_reads();
endtask

// model_victim_during_hit: a miss picks as victim a line that an older hit is updating
task automatic test_model_victim_during_hit();
  int adjacent[2] = '{0, 0};
  for (int i = 0; i < 4; i++) acc_config[i] = acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O);
  configure_accs();
  quiet_noc();
  set_ways(16'hFFFF, 16'h0001, 16'h0001);
  for (int round = 0; round < 22; round++) begin
    int form = (round < 10) ? 0 : 1;
    int offset = (round < 10) ? round - 2 : round + 6;
    int slice = round % 4;
    int first = (form == 0) ? 12 : 4;
    laddr_t line_a = make_line(slice, 14 + round / 4, 7000 + round);
    laddr_t line_b = make_line(slice, 14 + round / 4, 7100 + round);
    laddr_t evicted;
    longint writes;
    int gap;

    // ACC13 owns every word of A, in way 0
    store_words(13, line_a, 16'hFFFF);
    run_stage(16'h2000);

    // A hit on A, then a miss on B that takes way 0
    writes = axi_writes(slice);
    if (form == 0) begin
      if (offset < 0) add_idle(12, -offset);
      store_words(12, line_a, 16'hFFFF);
      if (offset > 0) add_idle(13, offset);
    end else begin
      add_idle(4, offset);
      store_words(4, line_a, 16'h0001);
    end
    store_words(13, line_b, 16'hFFFF);
    run_stage((form == 0) ? 16'h3000 : 16'h2010);
    gap = request_gap(slice, first, 13);
    if (gap == 1 || gap == -1) adjacent[form]++;

    // The line whose request came first was evicted and written to memory
    evicted = (gap > 0) ? line_a : line_b;
    wait_memory_write(slice, writes);
    check(owned_words(evicted) == 0, $sformatf("evicted line %h keeps owned words", evicted));
    check_memory(evicted, $sformatf("round %0d", round));
    note($sformatf(
           "round %0d: %s on A and ReqO on B %0d cycles apart, line %h evicted",
           round,
           (form == 0) ? "ReqO" : "ReqWT",
           gap,
           evicted
           ));
  end
  note($sformatf(
       "lookups one cycle apart: %0d rounds with ReqO A, %0d rounds with ReqWT A",
       adjacent[0],
       adjacent[1]
       ));
  require_event("ReqO on A and ReqO on B one cycle apart", adjacent[0]);
  require_event("ReqWT on A and ReqO on B one cycle apart", adjacent[1]);
  run_final_reads();
endtask

// model_victim_exempt_sharer: the eviction of a line invalidates the requester of the miss too
task automatic test_model_victim_exempt_sharer();
  int behind = 0;
  acc_config[0] = acc_cfg(1, `BBL_ACFG_RTYPE_ODATA, 1, `BBL_ACFG_WTYPE_O);
  configure_accs();
  quiet_noc();
  g_cpu[0].u_l2.evict_pct = 0;
  set_ways(16'h0001, 16'hFFFF, 16'hFFFF);
  for (int round = 0; round < 4; round++) begin
    laddr_t line_x = make_line(round, 30, 7200 + round);
    laddr_t line_y = make_line(round, 30, 7300 + round);
    int invalidations;
    int gap;

    // CPU0 holds X Shared in way 0
    load_words(0, line_x, 16'h0001);
    run_stage(16'h0001);
    check(cpu0_state(line_x) == "ST_S", $sformatf(
          "CPU0 holds line %h in %s, expected ST_S", line_x, cpu0_state(line_x)));
    invalidations = bbl_ref_pkg::got_count[0][`BBL_FWD_INV];

    // CPU0 misses on Y, which evicts X; ACC12 asks for word 0 of X behind the miss
    load_words(0, line_y, 16'h0001);
    add_idle(12, 2 + 2 * round);
    load_words(12, line_x, 16'h0001);
    store_words(12, line_x, 16'h0001);
    run_stage(16'h1001);
    gap = request_gap(round, 0, 12);
    if (gap > 0 && gap < knob_axi_lat_min) behind++;
    note($sformatf(
         "round %0d: ReqOdata X %0d cycles after ReqS Y; CPU0 got %0d FwdInv, holds X in %s",
         round,
         gap,
         bbl_ref_pkg::got_count[0][`BBL_FWD_INV] - invalidations,
         cpu0_state(
             line_x
         )
         ));
    check(bbl_ref_pkg::got_count[0][`BBL_FWD_INV] > invalidations, $sformatf(
          "the eviction of line %h sent no FwdInv to CPU0, the requester of the miss", line_x));
    check(cpu0_state(line_x) != "ST_S", $sformatf(
          "CPU0 still holds evicted line %h Shared", line_x));

    // CPU0 must now read ACC12's value
    load_words(0, line_x, 16'h0001);
    run_stage(16'h0001);
  end
  require_event("ReqOdata waiting behind the miss", behind);
  run_final_reads();
endtask

// model_set_waiter_sleeps: a miss that finds its only way held waits on the set and is woken
task automatic test_model_set_waiter_sleeps();
  int waiters = 0;
  for (int i = 0; i < 4; i++) acc_config[i] = acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O);
  configure_accs();
  quiet_noc();
  knob_axi_lat_min = 40;
  knob_axi_lat_max = 40;
  set_ways(16'hFFFF, 16'hFFFF, 16'h0001);
  for (int round = 0; round < 6; round++) begin
    int slice = round % 4;
    laddr_t line_a = make_line(slice, 40 + round / 4, 7400 + round);
    laddr_t line_b = make_line(slice, 40 + round / 4, 7500 + round);
    int recalls = bbl_ref_pkg::got_count[12][`BBL_FWD_RVK_O];
    int gap;
    store_words(12, line_a, 16'hFFFF);
    add_idle(13, 2 + 2 * round);
    store_words(13, line_b, 16'hFFFF);
    run_stage(16'h3000);
    gap = request_gap(slice, 12, 13);
    note($sformatf(
         "round %0d: ReqO B %0d cycles after ReqO A; ACC12 got %0d FwdRvkO",
         round,
         gap,
         bbl_ref_pkg::got_count[12][`BBL_FWD_RVK_O] - recalls
         ));
    if (gap > 0 && gap < 40) begin
      waiters++;
      check(bbl_ref_pkg::got_count[12][`BBL_FWD_RVK_O] == recalls + 1, $sformatf(
            "ReqO B did not evict line %h from ACC12 after waiting on the set", line_a));
    end
  end
  require_event("ReqO B arriving while the fill of A is outstanding", waiters);
  run_final_reads();
endtask

// model_victim_waiter_sleeps: a request behind the victim of a miss is woken when the miss retires
task automatic test_model_victim_waiter_sleeps();
  int waiters = 0;
  acc_config[0] = acc_cfg(1, `BBL_ACFG_RTYPE_ODATA, 1, `BBL_ACFG_WTYPE_O);
  acc_config[1] = acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O);
  configure_accs();
  quiet_noc();
  knob_axi_lat_min = 40;
  knob_axi_lat_max = 40;
  set_ways(16'hFFFF, 16'h0001, 16'h0001);
  for (int round = 0; round < 6; round++) begin
    int slice = round % 4;
    laddr_t line_a = make_line(slice, 50 + round / 4, 7600 + round);
    laddr_t line_c = make_line(slice, 50 + round / 4, 7700 + round);
    int recalls;
    int gap;

    // A Valid and dirty in way 0
    store_words(5, line_a, 16'h0008);
    run_stage(16'h0020);

    // ACC13 misses on C with A as victim, ACC12 asks for A behind it
    recalls = bbl_ref_pkg::got_count[13][`BBL_FWD_RVK_O];
    store_words(13, line_c, 16'hFFFF);
    add_idle(12, 22 + 3 * round);
    load_words(12, line_a, 16'h0008);
    store_words(12, line_a, 16'h0008);
    run_stage(16'h3000);
    gap = request_gap(slice, 13, 12);
    note($sformatf(
         "round %0d: ReqOdata A %0d cycles after ReqO C; ACC13 got %0d FwdRvkO",
         round,
         gap,
         bbl_ref_pkg::got_count[13][`BBL_FWD_RVK_O] - recalls
         ));
    if (gap > 0 && gap < 40) begin
      waiters++;
      check(bbl_ref_pkg::got_count[13][`BBL_FWD_RVK_O] == recalls + 1, $sformatf(
            "ReqOdata A did not evict line %h from ACC13 after its wakeup", line_c));
    end
  end
  require_event("ReqOdata A waiting on the victim of the miss", waiters);
  run_final_reads();
endtask

// model_set_waiter_behind_line_waiter: a set waiter is woken with a line waiter
task automatic test_model_set_waiter_behind_line_waiter();
  int ordered = 0;
  int line_first = 0;
  for (int i = 0; i < 4; i++) acc_config[i] = acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O);
  configure_accs();
  quiet_noc();
  knob_axi_lat_min = 40;
  knob_axi_lat_max = 40;
  set_ways(16'hFFFF, 16'hFFFF, 16'h0001);
  for (int round = 0; round < 6; round++) begin
    int slice = round % 4;
    laddr_t line_a = make_line(slice, 56 + round / 4, 7800 + round);
    laddr_t line_b = make_line(slice, 56 + round / 4, 7850 + round);
    int recalls[3];
    int gap_b;
    int gap_a;
    for (int k = 0; k < 3; k++) recalls[k] = bbl_ref_pkg::got_count[12+k][`BBL_FWD_RVK_O];
    store_words(12, line_a, 16'h0001);
    add_idle(13, 3 + round);
    store_words(13, line_b, 16'h0001);
    add_idle(14, 8 + 2 * round);
    store_words(14, line_a, 16'h0002);
    run_stage(16'h7000);
    for (int k = 0; k < 3; k++)
    recalls[k] = bbl_ref_pkg::got_count[12+k][`BBL_FWD_RVK_O] - recalls[k];
    gap_b = request_gap(slice, 12, 13);
    gap_a = request_gap(slice, 13, 14);
    note($sformatf(
         "round %0d: ReqO B %0d cycles after ReqO A word 0, ReqO A word 1 %0d cycles later; FwdRvkO to ACC12 %0d, ACC13 %0d, ACC14 %0d",
         round,
         gap_b,
         gap_a,
         recalls[0],
         recalls[1],
         recalls[2]
         ));

    // Either waiter may replay first: ReqO B then recalls A from ACC12 and ACC14, or
    // from ACC12 alone, and ReqO A word 1 later recalls B from ACC13
    if (gap_b > 0 && gap_a > 0 && gap_a + gap_b < 40) begin
      ordered++;
      if (recalls[2] == 1) line_first++;
      check(recalls[0] == 1 && (recalls[2] == 1 && recalls[1] == 0 ||
                                recalls[2] == 0 && recalls[1] == 1), $sformatf(
            "round %0d: the waiters on line %h and its set did not complete as expected", round,
            line_a));
    end
  end
  note($sformatf(
       "%0d rounds with both waiters queued behind the fill, the line waiter replayed first in %0d",
       ordered,
       line_first
       ));
  require_event("a set waiter queued behind a line waiter", ordered);
  run_final_reads();
endtask

// model_inv_during_upgrade: FwdInv reaching the translation unit during an upgrade
task automatic test_model_inv_during_upgrade();
  quiet_noc();
  g_cpu[0].u_l2.evict_pct = 0;
  set_ways(16'h0001, 16'h0001, 16'hFFFF);
  for (int round = 0; round < 4; round++) begin
    int home = round;
    laddr_t line_x = make_line(round, 24, 8100 + round);
    laddr_t line_y = make_line(round, 24, 8200 + round);
    int l2_invalidations;
    int acks;
    longint delivered;

    // CPU0 holds X Shared in way 0
    load_words(0, line_x, 16'h0001);
    run_stage(16'h0001);

    // CU4 misses on Y and evicts X, the FwdInv to CPU0 is held until its upgrade reaches the home
    u_noc.u_fwd.hold_pair[0][home] = 1;
    l2_invalidations = g_cpu[0].u_l2.forwards_seen[2];
    acks = bbl_ref_pkg::sent_count[0][`BBL_RSP_INV_ACK];
    delivered = u_noc.u_req.last_delivered[home][0];
    load_words(4, line_y, 16'h0001);
    add_idle(0, 10);
    store_words(0, line_x, 16'h0004);
    fork
      run_stage(16'h0011);
      begin
        int waited = 0;
        while (u_noc.u_req.last_delivered[home][0] == delivered && waited < 3000) begin
          @(posedge clk);
          waited++;
        end
        check(waited < 3000, "the upgrade of CPU0 never reached the home");
        repeat (10) @(posedge clk);
        u_noc.u_fwd.hold_pair[0][home] = 0;
      end
    join
    note($sformatf(
         "round %0d: CPU0 acknowledged %0d FwdInv, its L2 saw %0d, holds X in %s",
         round,
         bbl_ref_pkg::sent_count[0][`BBL_RSP_INV_ACK] - acks,
         g_cpu[0].u_l2.forwards_seen[2] - l2_invalidations,
         cpu0_state(
             line_x
         )
         ));
    check(bbl_ref_pkg::sent_count[0][`BBL_RSP_INV_ACK] == acks + 1,
          "CPU0 did not acknowledge the FwdInv during its upgrade");
    check(g_cpu[0].u_l2.forwards_seen[2] == l2_invalidations + 1,
          "the FwdInv during the upgrade did not reach the L2");
    check(cpu0_state(line_x) == "ST_M", $sformatf(
          "CPU0 holds line %h in %s after its upgrade", line_x, cpu0_state(line_x)));
  end
  run_final_reads();
endtask

// model_inv_in_writeback_window: FwdInv reaching the translation unit in its write-back window
task automatic test_model_inv_in_writeback_window();
  quiet_noc();
  g_cpu[0].u_l2.evict_pct = 0;
  set_ways(16'h0001, 16'h0001, 16'hFFFF);
  for (int round = 0; round < 4; round++) begin
    int home = round;
    laddr_t line_x = make_line(round, 26, 8300 + round);
    laddr_t line_y = make_line(round, 26, 8400 + round);
    int l2_invalidations;
    int acks;
    longint writes;

    // CPU0 holds X in M and writes it back; the ReqWB is held in the request link
    store_words(0, line_x, 16'h0001);
    run_stage(16'h0001);
    u_noc.u_req.hold_pair[home][0] = 1;
    add(0, make_op(OP_FLUSH));
    wait_queued(0, home, 0, `BBL_REQ_WB);

    // CU4 reads X with ReqS, answered from the write-back copy, so CPU0 stays a sharer
    load_words(4, line_x, 16'h0001, VAR_SHARED);
    run_stage(16'h0010);

    // CU5 misses on Y and evicts X while the ReqWB is still held
    l2_invalidations = g_cpu[0].u_l2.forwards_seen[2];
    acks = bbl_ref_pkg::sent_count[0][`BBL_RSP_INV_ACK];
    writes = axi_writes(round);
    load_words(5, line_y, 16'h0001);
    run_stage(16'h0020);
    wait_memory_write(round, writes);
    note($sformatf(
         "round %0d: CPU0 in its write-back window acknowledged %0d FwdInv, its L2 saw %0d, ReqWB still held %0d",
         round,
         bbl_ref_pkg::sent_count[0][`BBL_RSP_INV_ACK] - acks,
         g_cpu[0].u_l2.forwards_seen[2] - l2_invalidations,
         u_noc.u_req.pair_holds(
             home, 0, `BBL_REQ_WB
         )
         ));
    check(bbl_ref_pkg::sent_count[0][`BBL_RSP_INV_ACK] == acks + 1,
          "CPU0 did not acknowledge the FwdInv in its write-back window");
    check(g_cpu[0].u_l2.forwards_seen[2] == l2_invalidations,
          "a FwdInv in the write-back window reached the L2");
    check(u_noc.u_req.pair_holds(home, 0, `BBL_REQ_WB), "the ReqWB left before the FwdInv");
    check_memory(line_x, $sformatf("round %0d eviction", round));

    // The window ends with FwdWBAck, and the late ReqWB changes nothing
    u_noc.u_req.hold_pair[home][0] = 0;
    wait_cpu0_idle();
    repeat (40) @(posedge clk);
    check_memory(line_x, $sformatf("round %0d after the ReqWB", round));
  end
  run_final_reads();
endtask

// model_amo_on_owned_word: a home atomic on a word owned elsewhere works on the owner's value
task automatic test_model_amo_on_owned_word();
  knob_home_atomics = 1;
  quiet_noc();
  set_plane(PLANE_RSP, 30, 0, 0);
  for (int round = 0; round < 4; round++) begin
    laddr_t line_x = make_line(round, 36, 8600 + round);
    int recalls = bbl_ref_pkg::got_count[12][`BBL_FWD_RVK_O];
    bbl_ref_pkg::mark_counter(byte_addr(line_x, 0));
    note_used(line_x);
    add(12, make_op(OP_COUNT, byte_addr(line_x, 0)));
    add_idle(4, 2 + 2 * round);
    add(4, make_op(OP_COUNT, byte_addr(line_x, 0)));
    run_stage(16'h1010);
    note($sformatf(
         "round %0d: ACC12 got %0d FwdRvkO for the word of the home atomic",
         round,
         bbl_ref_pkg::got_count[12][`BBL_FWD_RVK_O] - recalls
         ));
  end
  require_event("FwdRvkO to the owner before a home atomic", bbl_ref_pkg::got_count[12][`BBL_FWD_RVK_O]
                );
  run_final_reads();
endtask
