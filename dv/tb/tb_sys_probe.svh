// Resets in mid-traffic and walks over owned and held lines

// Results of accesses forked across a release
longint probe_span_done;
logic [31:0] probe_span_value;
longint probe_write_done;
longint probe_write_cycles;

// Ports of the LLC and of accelerator cache 13 in reset
always @(posedge clk) begin
  if (llc_rst && llc_rst_seen && !noc_rst) begin
    if (slice_req_rx_ready != 0 || slice_rsp_rx_ready != 0 || slice_fwd_tx_ready != 0 ||
        slice_rspi_tx_ready != 0)
      fail("bbl_llc raises a link level during reset");
    if (slice_fwd_valid != 0 || slice_rspi_valid != 0)
      fail("bbl_llc sends a flit during reset");
    if (axi_arvalid != 0 || axi_awvalid != 0 || axi_wvalid != 0)
      fail("bbl_llc starts an AXI transfer during reset");
    if (apb_psel && apb_penable && apb_pready)
      fail("bbl_llc completes an APB access during reset");
  end
  if (acc_rst[1] && acc_rst_seen[1]) begin
    if (agent_req_valid[13] || agent_rspi_valid[13] || agent_fwdi_valid[13] ||
        agent_req_tx_ready[13] || agent_rspi_tx_ready[13] || agent_fwd_rx_ready[13] ||
        agent_rsp_rx_ready[13])
      fail("bbl_acc_cache 13 drives a link during reset");
    if (g_acc[13].dp_ready || g_acc[13].done_valid)
      fail("bbl_acc_cache 13 drives its datapath port during reset");
    if (g_acc[13].psel && g_acc[13].penable && g_acc[13].pready)
      fail("bbl_acc_cache 13 completes an APB access during reset");
  end
end

// Time one register access from the call, as the first-cycle accesses are timed
task automatic timed_llc_access(bit write, logic [11:0] addr, logic [31:0] data,
                                output logic [31:0] rdata, output longint cycles);
  bit slverr;
  longint start = cycle;
  u_llc_apb.transfer(write, addr, data, write ? 4'hF : 4'h0, rdata, slverr);
  cycles = cycle - start;
  check(!slverr, $sformatf("APB access to %h answered with pslverr", addr));
endtask

task automatic timed_acc13_access(bit write, logic [3:0] addr, logic [31:0] data,
                                  output logic [31:0] rdata, output longint cycles);
  bit slverr;
  longint start = cycle;
  g_acc[13].u_apb.transfer(write, addr, data, write ? 4'hF : 4'h0, rdata, slverr);
  cycles = cycle - start;
  check(!slverr, $sformatf("acc13 APB access to %h answered with pslverr", addr));
endtask

// Wait until the programs hold open requests, so that the reset lands in traffic
task automatic wait_for_traffic(int needed);
  int waited = 0;
  while (bbl_ref_pkg::tracks.size() < needed && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  note($sformatf("%0d requests open, %0d AXI transfers open, %0d flits in the NoC",
                 bbl_ref_pkg::tracks.size(), axi_pending_all(), u_noc.pending()));
  check(bbl_ref_pkg::tracks.size() >= needed, $sformatf(
        "only %0d requests open when the reset starts", bbl_ref_pkg::tracks.size()));
endtask

task automatic check_llc_after_reset(int round);
  logic [31:0] value;
  check_reg(`BBL_REG_ID, `BBL_ID_VALUE, "ID after the reset");
  check_reg(`BBL_REG_MAINT_STATUS, 32'h0, "MAINT_STATUS after a reset during a walk");
  check_reg(`BBL_REG_ERR_INJECT, 32'h0, "ERR_INJECT after a reset with an injection armed");
  check_reg(`BBL_REG_CNT_CTRL, 32'h0, "CNT_CTRL after the reset");
  check_reg(`BBL_REG_WAYS_CU, `BBL_WAYS_RESET, "WAYS_CU after the reset");
  check_reg(`BBL_REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after the reset");
  if (round == 0) check_reg(`BBL_REG_QUOTAS, `BBL_QUOTAS_RESET, "QUOTAS after the reset");
  for (int s = 0; s < SLICES; s++) begin
    check_reg(slice_reg(s, `BBL_SREG_STATUS), 32'h0, $sformatf("slice %0d STATUS after the reset", s));
    check_reg(slice_reg(s, `BBL_SREG_IRQ_CAUSE), 32'h0, $sformatf(
              "slice %0d IRQ_CAUSE after the reset", s));
    for (int c = 0; c < 3; c++) begin
      u_llc_apb.read(counter_reg(s, c, `BBL_CNT_LOOKUPS), value);
      check(value == 0, $sformatf("slice %0d class %0d LOOKUPS reads %0d after the reset", s, c,
                                  value));
    end
  end
endtask

// Stop every program and forget what was in flight, as reset_llc does
function automatic void drop_programs();
  for (int a = 0; a < AGENTS; a++) begin
    prog[a].delete();
    agent_done[a] = 1;
    at_point[a]   = 0;
  end
  barrier_arrived = 0;
endfunction

// One reset of the LLC with every agent, the NoC up at its start and end
task automatic llc_reset_in_traffic(int round);
  logic [31:0] value;
  longint zero_wait;
  longint release_cycle;
  logic [31:0] quotas = 32'h0008_0A06;

  // Measure an unloaded access for the first-cycle comparison
  timed_llc_access(0, `BBL_REG_ID, '0, value, zero_wait);
  note($sformatf("reset %0d: an APB access takes %0d cycles from the call", round, zero_wait));

  // Leave state behind that the reset must clear
  u_llc_apb.write(`BBL_REG_WEIGHTS, 32'h0002_0602);
  u_llc_apb.write(`BBL_REG_WAYS_CU, 32'h0000_0FF0);
  u_llc_apb.write(`BBL_REG_ERR_INJECT, 32'h0000_002C);
  if (round == 1) u_llc_apb.write(`BBL_REG_CNT_CTRL, 32'h1);
  walk_start(`BBL_MAINT_FLUSH, 2, make_line(2, 0, 0), make_line(2, SETS - 1, pool_tags));
  u_llc_apb.read(`BBL_REG_MAINT_STATUS, value);
  note($sformatf("reset %0d: MAINT_STATUS %h just before the reset", round, value));
  wait_for_traffic(6);

  // Assert every reset but the NoC, whose links stay up
  note($sformatf("reset %0d: LLC and every agent into reset with the NoC up", round));
  llc_rst <= 1'b1;
  tu_rst  <= '1;
  acc_rst <= '1;
  cu_rst  <= '1;
  repeat (4) @(posedge clk);

  // Offer a read that the LLC must not complete while in reset
  probe_span_done = -1;
  if (round == 0)
    fork
      begin
        bit slverr;
        u_llc_apb.transfer(0, `BBL_REG_WEIGHTS, '0, 4'h0, probe_span_value, slverr);
        probe_span_done = cycle;
      end
    join_none
  repeat (12) @(posedge clk);

  // Empty the NoC, then let it come up again while the LLC stays in reset
  noc_rst <= 1'b1;
  repeat (8) @(posedge clk);
  drop_programs();
  bbl_ref_pkg::rebase_from_memory();
  noc_rst <= 1'b0;
  repeat (16) @(posedge clk);
  check(round != 0 || probe_span_done < 0, "an APB read completed while the LLC was in reset");

  // Release the resets, in the second round with a write whose setup phase is the first cycle out
  // of reset
  probe_write_done = -1;
  if (round == 1) begin
    fork
      begin
        logic [31:0] unused;
        timed_llc_access(1, `BBL_REG_QUOTAS, quotas, unused, probe_write_cycles);
        probe_write_done = cycle;
      end
    join_none
  end
  @(posedge clk);
  llc_rst <= 1'b0;
  tu_rst  <= '0;
  acc_rst <= '0;
  cu_rst  <= '0;
  release_cycle = cycle;
  note($sformatf("reset %0d: released at cycle %0d", round, release_cycle));

  if (round == 0) begin
    wait (probe_span_done >= 0);
    note($sformatf("reset %0d: the read held over the reset completed %0d cycles after the release, WEIGHTS %h",
                   round, probe_span_done - release_cycle, probe_span_value));
    check(probe_span_value == `BBL_WEIGHTS_RESET, $sformatf(
          "the read held over the reset returns WEIGHTS %h, expected the reset value %h",
          probe_span_value, `BBL_WEIGHTS_RESET));
    check(probe_span_done - release_cycle <= 3, $sformatf(
          "the read held over the reset completed %0d cycles after the release",
          probe_span_done - release_cycle));
  end else begin
    wait (probe_write_done >= 0);
    u_llc_apb.read(`BBL_REG_QUOTAS, value);
    note($sformatf("reset %0d: write in the first cycle took %0d cycles, QUOTAS reads %h", round,
                   probe_write_cycles, value));
    check(probe_write_cycles == zero_wait, $sformatf(
          "an APB write started in the first cycle after reset took %0d cycles, %0d otherwise",
          probe_write_cycles, zero_wait));
    check(value == quotas, $sformatf(
          "QUOTAS written in the first cycle after reset reads %h, expected %h", value, quotas));
  end
  check_llc_after_reset(round);
endtask

// Reset of the LLC with every agent, twice, in traffic
task automatic test_reset_llc_traffic();
  acc_config = '{
      acc_cfg(1, `BBL_ACFG_RTYPE_ODATA, 1, `BBL_ACFG_WTYPE_O),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 0, `BBL_ACFG_WTYPE_WT),
      acc_cfg(1, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O)
  };
  // Compute-unit models keep their open transactions over a reset, so only the CPU clusters and
  // accelerators run in the rounds that a reset cuts short
  for (int round = 0; round < 2; round++) begin
    set_active(16'hF00F);
    configure_accs();
    used_lines.delete();
    used_line_set.delete();
    phases = 4;
    gen_drf();
    fork
      run_programs();
      begin
        int start_phase = barrier_phase;
        wait (barrier_phase >= start_phase + 1 + round);
        repeat (50 + rng_below(prog_rng, 200)) @(posedge clk);
        llc_reset_in_traffic(round);
      end
    join
    repeat (8) @(posedge clk);
  end

  // A program from the memory contents on every agent, then a walk from a clean reset
  set_active(agent_mask);
  configure_accs();
  used_lines.delete();
  used_line_set.delete();
  phases = 3;
  gen_drf();
  run_programs();
  wait_quiet();
  walk_start(`BBL_MAINT_FLUSH, 2, make_line(2, 0, 0), make_line(2, SETS - 1, pool_tags));
  walk_wait(2, 40000);
  for (int s = 0; s < SLICES; s++) check_exact_counters(s, "after the last reset");
endtask

// One reset of accelerator cache 13 alone, at its stop point, while the others run
task automatic acc13_reset(int round);
  logic [31:0] value;
  longint release_cycle;
  longint zero_wait;
  int waited = 0;
  logic [31:0] ctrl = 32'h0000_0005;

  wait (at_point[13]);
  note($sformatf("reset %0d: acc13 at its stop point", round));
  timed_acc13_access(0, `BBL_ACC_REG_CONFIG, '0, value, zero_wait);
  check(value != 0, "acc13 CONFIG reads zero before its reset, so the reset value is not tested");
  acc_write(1, `BBL_ACC_REG_CTRL, 32'h0000_0003);

  // Quiesce as the specification asks before a reset of the cache alone
  flush_acc(1);
  g_acc[13].u_drv.quiesce = 1;
  while (!g_acc[13].quiesce_ack && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  check(g_acc[13].quiesce_ack, "acc13 never raises quiesce_ack");
  set_agent_reset(13, 1);
  repeat (4) @(posedge clk);

  // Offer a read that the cache must not complete while in reset
  probe_span_done = -1;
  if (round == 0)
    fork
      begin
        bit slverr;
        g_acc[13].u_apb.transfer(0, `BBL_ACC_REG_CTRL, '0, 4'h0, probe_span_value, slverr);
        probe_span_done = cycle;
      end
    join_none
  repeat (10) @(posedge clk);
  check(round != 0 || probe_span_done < 0, "an APB read completed while acc13 was in reset");

  // Let the datapath present its next request across the release
  at_point[13] = 0;
  g_acc[13].u_drv.quiesce = 0;
  repeat (2) @(posedge clk);
  probe_write_done = -1;
  if (round == 1)
    fork
      begin
        logic [31:0] unused;
        timed_acc13_access(1, `BBL_ACC_REG_CTRL, ctrl, unused, probe_write_cycles);
        bbl_ref_pkg::set_retry_limit(13, int'(ctrl[7:0]));
        probe_write_done = cycle;
      end
    join_none
  @(posedge clk);
  set_agent_reset(13, 0);
  release_cycle = cycle;
  @(posedge clk);
  note($sformatf("reset %0d: acc13 released, datapath valid %0d in the first cycle", round,
                 g_acc[13].dp_valid));

  if (round == 0) begin
    wait (probe_span_done >= 0);
    note($sformatf("reset %0d: the read held over the reset completed %0d cycles after the release, CTRL %h",
                   round, probe_span_done - release_cycle, probe_span_value));
    check(probe_span_value == 32'(`BBL_ACC_RETRY_RESET), $sformatf(
          "the read held over the reset returns CTRL %h, expected the reset value %h",
          probe_span_value, 32'(`BBL_ACC_RETRY_RESET)));
  end else begin
    wait (probe_write_done >= 0);
    acc_read(1, `BBL_ACC_REG_CTRL, value);

    // The cache's APB timing is not specified, so its first-cycle access is only reported
    note($sformatf("reset %0d: write in the first cycle took %0d cycles (%0d otherwise), CTRL reads %h",
                   round, probe_write_cycles, zero_wait, value));
    check(value == ctrl, $sformatf(
          "CTRL written in the first cycle after reset reads %h, expected %h", value, ctrl));
  end
  acc_read(1, `BBL_ACC_REG_CONFIG, value);
  check(value == 0, $sformatf("acc13 CONFIG reads %h after its reset", value));
endtask

// Reset of accelerator cache 13 alone in traffic, with register and datapath accesses at the release
task automatic test_reset_acc_alone();
  acc_config = '{
      acc_cfg(1, `BBL_ACFG_RTYPE_ODATA, 1, `BBL_ACFG_WTYPE_O),
      acc_cfg(1, `BBL_ACFG_RTYPE_ODATA, 1, `BBL_ACFG_WTYPE_WT),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 0, `BBL_ACFG_WTYPE_WT)
  };
  configure_accs();
  phases = 8;
  gen_drf();
  insert_point(13, 2, 0);
  insert_point(13, 5, 0);
  fork
    run_programs();
    begin
      acc13_reset(0);

      // Give the cache a word-owning CONFIG again, since it left reset with zero
      acc_write(1, `BBL_ACC_REG_CONFIG, acc_config[0]);
      acc13_reset(1);
    end
  join
endtask

// Walks over lines whose words accelerators own, and over a line a write-through holds
function automatic void expect_owners(string when, laddr_t line, int owners[16]);
  for (int w = 0; w < 16; w++)
    check(bbl_ref_pkg::owner_of({line, 4'(w)}) == owners[w], $sformatf(
          "%s: word %0d of line %h is owned by %0d, the stimulus expects %0d", when, w, line,
          bbl_ref_pkg::owner_of({line, 4'(w)}), owners[w]));
endfunction

task automatic read_forwards(int s, output longint counts[3]);
  logic [31:0] value;
  for (int c = 0; c < 3; c++) begin
    u_llc_apb.read(counter_reg(s, c, `BBL_CNT_FORWARDS), value);
    counts[c] = longint'(value);
  end
endtask

task automatic check_forwards(string when, int s, longint earlier[3], int cpu, int cu, int acc);
  longint after[3];
  int expected[3] = '{cpu, cu, acc};
  string names[3] = '{"CPU", "CU", "ACC"};
  read_forwards(s, after);
  for (int c = 0; c < 3; c++) begin
    note($sformatf("%s: slice %0d %s FORWARDS moved by %0d", when, s, names[c], after[c] - earlier[c]));
    check(after[c] - earlier[c] == longint'(expected[c]), $sformatf(
          "%s: slice %0d %s FORWARDS moved by %0d, expected %0d", when, s, names[c],
          after[c] - earlier[c], expected[c]));
  end
endtask

task automatic read_hits(int s, int cls, output longint hits, output longint misses);
  logic [31:0] value;
  u_llc_apb.read(counter_reg(s, cls, `BBL_CNT_HITS), value);
  hits = longint'(value);
  u_llc_apb.read(counter_reg(s, cls, `BBL_CNT_MISSES), value);
  misses = longint'(value);
endtask

// Walk the range, then check DONE, BUSY and the MAINT_DONE cause
task automatic walk_to_done(logic [1:0] op, int s, laddr_t first, laddr_t last);
  bit busy;
  bit done;
  logic [31:0] cause;
  longint start = cycle;
  walk_start(op, s, first, last);
  do begin
    repeat (16) @(posedge clk);
    walk_status(s, busy, done);
  end while (!done && cycle - start < 20000);
  u_llc_apb.read(slice_reg(s, `BBL_SREG_IRQ_CAUSE), cause);
  note($sformatf("walk of slice %0d: DONE after %0d cycles, IRQ_CAUSE %h", s, cycle - start, cause));
  check(done && !busy, $sformatf("walk of slice %0d: BUSY %0d DONE %0d after %0d cycles", s, busy,
                                 done, cycle - start));
  check(cause[`BBL_IRQ_MAINT_DONE], "MAINT_DONE is not set when the walk is DONE");
  u_llc_apb.write(slice_reg(s, `BBL_SREG_IRQ_CAUSE), 32'(1 << `BBL_IRQ_MAINT_DONE));
  wait_quiet();
endtask

task automatic test_walk_owned_words();
  int s = 2;
  laddr_t owned_line = make_line(s, 12, 5100);
  laddr_t shared_line = make_line(s, 13, 5100);
  int owners[16];
  longint forwards[3];
  longint writes_before;
  longint reads_before;
  longint hits;
  longint misses;
  longint hits_after;
  longint misses_after;
  quiet_noc();
  hold_l2_lines();

  // Accelerators write with ReqO, so every store leaves its words owned
  acc_config = '{default: acc_cfg(0, `BBL_ACFG_RTYPE_V, 0, `BBL_ACFG_WTYPE_WT)};
  configure_accs();

  // Flush a line with a quarter owned by each of three accelerators and one word written through
  store_words(12, owned_line, 16'h000F);
  store_words(13, owned_line, 16'h00F0);
  store_words(14, owned_line, 16'h0F00);
  store_words(4, owned_line, 16'h1000);
  load_words(1, shared_line, 16'h0001);
  load_words(5, shared_line, 16'h0002, VAR_SHARED);
  run_round();
  owners = '{default: -1};
  for (int w = 0; w < 12; w++) owners[w] = 12 + w / 4;
  expect_owners("before the FLUSH", owned_line, owners);
  read_forwards(s, forwards);
  writes_before = axi_writes(s);
  walk_to_done(`BBL_MAINT_FLUSH, s, owned_line, shared_line);

  // Count three FwdRvkO and two FwdInv for the CPU class, because walk forwards carry requester 0
  check_forwards("FLUSH", s, forwards, 5, 0, 0);
  check_memory(owned_line, "after the FLUSH");
  check_memory(shared_line, "after the FLUSH");
  owners = '{default: -1};
  expect_owners("after the FLUSH", owned_line, owners);
  note($sformatf("FLUSH: %0d line writes to memory", axi_writes(s) - writes_before));
  check(axi_writes(s) - writes_before == 1, $sformatf(
        "FLUSH of one owned and one clean shared line wrote %0d lines, expected 1",
        axi_writes(s) - writes_before));

  // Read the flushed line, which stays in the LLC and hits
  read_hits(s, 1, hits, misses);
  reads_before = axi_reads(s);
  load_words(6, owned_line, 16'h0001);
  run_round();
  read_hits(s, 1, hits_after, misses_after);
  check(hits_after == hits + 1 && misses_after == misses, $sformatf(
        "a read after the FLUSH moved HITS by %0d and MISSES by %0d, expected a hit",
        hits_after - hits, misses_after - misses));
  check(axi_reads(s) == reads_before, "a read after the FLUSH went to memory");

  // Invalidate with two owners and one CPU sharer of the other line
  store_words(12, owned_line, 16'h0003);
  store_words(15, owned_line, 16'hC000);
  load_words(1, shared_line, 16'h0001);
  run_round();
  owners = '{default: -1};
  owners[0] = 12;
  owners[1] = 12;
  owners[14] = 15;
  owners[15] = 15;
  expect_owners("before the INVALIDATE", owned_line, owners);
  read_forwards(s, forwards);
  writes_before = axi_writes(s);
  walk_to_done(`BBL_MAINT_INVALIDATE, s, owned_line, shared_line);
  check_forwards("INVALIDATE", s, forwards, 3, 0, 0);
  check_memory(owned_line, "after the INVALIDATE");
  check_memory(shared_line, "after the INVALIDATE");
  owners = '{default: -1};
  expect_owners("after the INVALIDATE", owned_line, owners);
  check(axi_writes(s) - writes_before == 1, $sformatf(
        "INVALIDATE of one owned and one clean shared line wrote %0d lines, expected 1",
        axi_writes(s) - writes_before));

  // Read both dropped lines, which miss and fill from memory
  read_hits(s, 1, hits, misses);
  reads_before = axi_reads(s);
  load_words(7, owned_line, 16'h0001);
  load_words(8, shared_line, 16'h0001);
  run_round();
  read_hits(s, 1, hits_after, misses_after);
  check(hits_after == hits && misses_after == misses + 2, $sformatf(
        "reads after the INVALIDATE moved HITS by %0d and MISSES by %0d, expected two misses",
        hits_after - hits, misses_after - misses));
  check(axi_reads(s) - reads_before == 2, $sformatf(
        "reads after the INVALIDATE made %0d memory reads, expected 2", axi_reads(s) - reads_before));

  // Flush the line while a write-through waits for a revoked word
  store_words(12, owned_line, 16'h000F);
  store_words(13, owned_line, 16'h00F0);
  run_round();
  read_forwards(s, forwards);
  writes_before = axi_writes(s);
  hold_answers(12, s, 1);
  store_words(9, owned_line, 16'h0001);
  fork
    run_round();
    begin
      bit busy;
      bit done;
      int revokes = bbl_ref_pkg::got_count[12][`BBL_FWD_RVK_O];
      int waited = 0;
      while (bbl_ref_pkg::got_count[12][`BBL_FWD_RVK_O] == revokes && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      check(waited < 2000, "acc12 got no FwdRvkO for the write-through to its word");
      repeat (20) @(posedge clk);
      walk_start(`BBL_MAINT_FLUSH, s, owned_line, shared_line);
      repeat (400) @(posedge clk);
      walk_status(s, busy, done);
      note($sformatf("400 cycles into the walk with the revoke held: BUSY %0d DONE %0d", busy, done));
      check(busy && !done, "the walk ended while a write-through held the line");
      check(open_track(9, owned_line, 16'h0001, `BBL_REQ_WT),
            "the write-through ended while its revoke was held");
      hold_answers(12, s, 0);
      walk_wait(s, 20000);
    end
  join

  // Check that the walk wrote the line after the write, with the other owned words recalled
  check_memory(owned_line, "after the FLUSH that waited");
  owners = '{default: -1};
  expect_owners("after the FLUSH that waited", owned_line, owners);
  check_forwards("write-through and FLUSH", s, forwards, 2, 1, 0);
  check(axi_writes(s) - writes_before == 1, $sformatf(
        "the FLUSH that waited wrote %0d lines, expected 1", axi_writes(s) - writes_before));
  add_final_reads();
  run_programs();
endtask

// Walk ranges with edges inside a line and above 4 GiB, and commands that meet a busy walk
task automatic maint_command(logic [1:0] op, logic [3:0] slices);
  u_llc_apb.write(`BBL_REG_MAINT_CMD, {24'b0, slices, 2'b0, op});
  note($sformatf("MAINT_CMD OP %0d SLICES %b", op, slices));
endtask

task automatic read_maint_status(output logic [3:0] busy, output logic [3:0] done);
  logic [31:0] value;
  u_llc_apb.read(`BBL_REG_MAINT_STATUS, value);
  busy = value[3:0];
  done = value[7:4];
endtask

task automatic maint_range(logic [39:0] base, logic [39:0] final_byte);
  u_llc_apb.write(`BBL_REG_MAINT_BASE_L, base[31:0]);
  u_llc_apb.write(`BBL_REG_MAINT_BASE_H, {24'b0, base[39:32]});
  u_llc_apb.write(`BBL_REG_MAINT_LAST_L, final_byte[31:0]);
  u_llc_apb.write(`BBL_REG_MAINT_LAST_H, {24'b0, final_byte[39:32]});
  note($sformatf("MAINT range %h to %h", base, final_byte));
endtask

task automatic wait_walks(logic [3:0] slices);
  logic [3:0] busy;
  logic [3:0] done;
  int waited = 0;
  do begin
    repeat (16) @(posedge clk);
    read_maint_status(busy, done);
    waited += 20;
  end while ((done & slices) != slices && waited < 20000);
  check((done & slices) == slices && (busy & slices) == 0, $sformatf(
        "walks of slices %b: BUSY %b DONE %b after %0d cycles", slices, busy, done, waited));
  for (int s = 0; s < SLICES; s++)
    if (slices[s]) u_llc_apb.write(slice_reg(s, `BBL_SREG_IRQ_CAUSE), 32'(1 << `BBL_IRQ_MAINT_DONE));
  wait_quiet();
endtask

// Walk four neighbouring lines of one slice with a range that takes the middle two by one byte each
task automatic walk_range_edges(int s, laddr_t lines[4], logic [39:0] base, logic [39:0] final_byte);
  line_t memory[4];
  longint writes_before;
  longint reads_before;
  longint hits;
  longint misses;
  longint hits_after;
  longint misses_after;
  foreach (lines[k]) store_words(4 + k, lines[k], 16'h0001);
  run_round();
  foreach (lines[k]) memory[k] = ddr_read(lines[k]);
  writes_before = axi_writes(s);
  maint_range(base, final_byte);
  maint_command(`BBL_MAINT_FLUSH, 4'(1 << s));
  wait_walks(4'(1 << s));
  check(axi_writes(s) - writes_before == 2, $sformatf(
        "FLUSH of two dirty lines wrote %0d lines to memory", axi_writes(s) - writes_before));
  check_memory(lines[1], "first line in the range after the FLUSH");
  check_memory(lines[2], "last line in the range after the FLUSH");
  for (int k = 0; k < 4; k += 3)
    check(ddr_read(lines[k]) == memory[k], $sformatf(
          "FLUSH wrote line %h, which lies outside its range", lines[k]));

  // Invalidate the same range, after which the two lines inside miss and the two outside hit
  writes_before = axi_writes(s);
  maint_command(`BBL_MAINT_INVALIDATE, 4'(1 << s));
  wait_walks(4'(1 << s));
  check(axi_writes(s) == writes_before, $sformatf(
        "INVALIDATE of lines that FLUSH left clean wrote %0d lines", axi_writes(s) - writes_before));
  read_hits(s, 1, hits, misses);
  reads_before = axi_reads(s);
  foreach (lines[k]) load_words(8 + k, lines[k], 16'h0001);
  run_round();
  read_hits(s, 1, hits_after, misses_after);
  check(hits_after - hits == 2 && misses_after - misses == 2, $sformatf(
        "reads after the INVALIDATE: HITS moved by %0d and MISSES by %0d, expected 2 and 2",
        hits_after - hits, misses_after - misses));
  check(axi_reads(s) - reads_before == 2, $sformatf(
        "reads after the INVALIDATE made %0d memory reads, expected 2", axi_reads(s) - reads_before));
  for (int k = 0; k < 4; k += 3)
    check(ddr_read(lines[k]) == memory[k], $sformatf(
          "INVALIDATE wrote line %h, which lies outside its range", lines[k]));
endtask

task automatic test_walk_commands();
  laddr_t held_line = make_line(1, 20, 5200);
  laddr_t dirty_line = make_line(1, 21, 5200);
  laddr_t other_line = make_line(3, 21, 5200);
  logic [39:0] base = byte_addr(held_line, 0);
  logic [39:0] final_byte = byte_addr(other_line, 15);
  longint hits[4];
  longint misses[4];
  longint hits_after;
  longint misses_after;
  longint reads_before[4];
  laddr_t edge_lines[4];
  quiet_noc();
  hold_l2_lines();

  // Walk slice 1 above 4 GiB from the last byte of one line to the first byte of the next
  for (int k = 0; k < 4; k++) edge_lines[k] = make_line(1, 29 + k, 300000);
  walk_range_edges(1, edge_lines, byte_addr(edge_lines[1], 15) | 40'h3, byte_addr(edge_lines[2], 0));

  // Walk slice 3 across 4 GiB, from the last line below it to the first line above it
  edge_lines = '{laddr_t'(34'h3FF_FFFB), laddr_t'(34'h3FF_FFFF), laddr_t'(34'h400_0003),
                 laddr_t'(34'h400_0007)};
  walk_range_edges(3, edge_lines, byte_addr(edge_lines[1], 0), byte_addr(edge_lines[2], 15) | 40'h3);

  // Share one line and dirty one line in each of slices 1 and 3
  load_words(1, held_line, 16'h0001);
  store_words(5, dirty_line, 16'h0003);
  store_words(6, other_line, 16'h0003);
  run_round();

  // Hold the invalidation ack of a write so that the slice 1 FLUSH stays busy
  hold_answers(1, 1, 1);
  store_words(4, held_line, 16'h0001);
  fork
    run_round();
    begin
      logic [3:0] busy;
      logic [3:0] done;
      logic [3:0] busy_again;
      logic [3:0] done_again;
      int invalidations = bbl_ref_pkg::got_count[1][`BBL_FWD_INV];
      int waited = 0;
      while (bbl_ref_pkg::got_count[1][`BBL_FWD_INV] == invalidations && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      check(waited < 2000, "CPU1 got no FwdInv for the write to its Shared line");
      maint_range(base, final_byte);
      maint_command(`BBL_MAINT_FLUSH, 4'b0010);
      repeat (100) @(posedge clk);
      read_maint_status(busy, done);
      note($sformatf("FLUSH of slice 1 with the ack held: BUSY %b DONE %b", busy, done));
      check(busy == 4'b0010 && done == 4'b1000, $sformatf(
            "FLUSH of slice 1 with the ack held: BUSY %b DONE %b, expected 0010 and 1000", busy, done));

      // Send INVALIDATE to slices 1 and 3, which busy slice 1 must ignore
      maint_command(`BBL_MAINT_INVALIDATE, 4'b1010);
      read_maint_status(busy, done);
      note($sformatf("just after the INVALIDATE to slices 1 and 3: BUSY %b DONE %b", busy, done));
      check(busy == 4'b1010 && done == 4'b0000, $sformatf(
            "just after the INVALIDATE to slices 1 and 3: BUSY %b DONE %b, expected 1010 and 0000",
            busy, done));
      waited = 0;
      do begin
        repeat (16) @(posedge clk);
        read_maint_status(busy, done);
        waited += 20;
      end while (!done[3] && waited < 20000);
      note($sformatf("after the INVALIDATE to slices 1 and 3: BUSY %b DONE %b", busy, done));
      check(busy == 4'b0010 && done == 4'b1000, $sformatf(
            "after the INVALIDATE to slices 1 and 3: BUSY %b DONE %b, expected 0010 and 1000", busy,
            done));

      // Check that OP 3 starts nothing
      maint_command(2'd3, 4'b1111);
      repeat (20) @(posedge clk);
      read_maint_status(busy_again, done_again);
      check(busy_again == busy && done_again == done, $sformatf(
            "MAINT_CMD with OP 3 moved MAINT_STATUS from BUSY %b DONE %b to BUSY %b DONE %b", busy,
            done, busy_again, done_again));

      // Release the ack and check that slice 1 runs nothing after its FLUSH
      hold_answers(1, 1, 0);
      waited = 0;
      do begin
        repeat (16) @(posedge clk);
        read_maint_status(busy, done);
        waited += 20;
      end while (!done[1] && waited < 20000);
      repeat (200) @(posedge clk);
      read_maint_status(busy, done);
      note($sformatf("after the release: BUSY %b DONE %b", busy, done));
      check(busy == 4'b0000 && done == 4'b1010, $sformatf(
            "after the release: BUSY %b DONE %b, expected 0000 and 1010", busy, done));
    end
  join
  for (int s = 1; s < 4; s += 2) begin
    logic [31:0] cause;
    u_llc_apb.read(slice_reg(s, `BBL_SREG_IRQ_CAUSE), cause);
    check(cause[`BBL_IRQ_MAINT_DONE], $sformatf("slice %0d MAINT_DONE not set after its walk", s));
    u_llc_apb.write(slice_reg(s, `BBL_SREG_IRQ_CAUSE), 32'(1 << `BBL_IRQ_MAINT_DONE));
  end

  // Check that both walks wrote their dirty lines, the FLUSH after the write it waited for
  check_memory(held_line, "after the FLUSH that waited");
  check_memory(dirty_line, "after the FLUSH of slice 1");
  check_memory(other_line, "after the INVALIDATE of slice 3");

  // Check that slice 1 kept its lines and slice 3 dropped its own
  for (int s = 1; s < 4; s += 2) begin
    read_hits(s, 1, hits[s], misses[s]);
    reads_before[s] = axi_reads(s);
  end
  load_words(7, dirty_line, 16'h0001);
  load_words(8, held_line, 16'h0001);
  load_words(9, other_line, 16'h0001);
  run_round();
  read_hits(1, 1, hits_after, misses_after);
  check(hits_after == hits[1] + 2 && misses_after == misses[1], $sformatf(
        "slice 1 after its FLUSH: HITS moved by %0d and MISSES by %0d, expected two hits",
        hits_after - hits[1], misses_after - misses[1]));
  check(axi_reads(1) == reads_before[1], "slice 1 read memory for lines its FLUSH kept");
  read_hits(3, 1, hits_after, misses_after);
  check(hits_after == hits[3] && misses_after == misses[3] + 1, $sformatf(
        "slice 3 after its INVALIDATE: HITS moved by %0d and MISSES by %0d, expected one miss",
        hits_after - hits[3], misses_after - misses[3]));
  check(axi_reads(3) - reads_before[3] == 1, $sformatf(
        "slice 3 made %0d memory reads for the line its INVALIDATE dropped, expected 1",
        axi_reads(3) - reads_before[3]));
  add_final_reads();
  run_programs();
endtask
