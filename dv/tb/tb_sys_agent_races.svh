// Agent-side races through the home

// Events of acc12 on the lines of the held-way case
laddr_t held_line[5];
bit held_watch = 0;
longint held_presented[4];
longint held_reqv_sent[4];
longint held_odata_sent;
mask_t held_odata_mask;
longint held_odata_back;
longint held_revoke_in;
mask_t held_revoke_mask;
longint held_revoke_out;
logic [31:0] held_revoke_word;
bit held_revoke_poison;

// Record the first time each event is seen
always @(posedge clk) begin
  if (held_watch) begin
    if (g_acc[12].dp_valid && g_acc[12].dp_op == 3'd0)
      for (int k = 0; k < 4; k++)
      if (line_of(g_acc[12].dp_addr) == held_line[k] && held_presented[k] == 0)
        held_presented[k] = cycle;
    if (agent_req_valid[12]) begin
      automatic hdr_t hdr = unpack_hdr(agent_req_flit[12*REQ_W+:`BBL_HDR_W]);
      if (hdr.mtype == `BBL_REQ_ODATA && hdr.addr == held_line[4] && held_odata_sent == 0) begin
        held_odata_sent = cycle;
        held_odata_mask = hdr.mask;
      end
      for (int k = 0; k < 4; k++)
      if (hdr.mtype == `BBL_REQ_V && hdr.addr == held_line[k] && held_reqv_sent[k] == 0)
        held_reqv_sent[k] = cycle;
    end
    if (agent_rsp_valid[12]) begin
      automatic hdr_t hdr = unpack_hdr(agent_rsp_flit[12*HALF_W+:`BBL_HDR_W]);
      if (hdr.mtype == `BBL_RSP_ODATA && hdr.addr == held_line[4] && held_odata_back == 0)
        held_odata_back = cycle;
    end
    if (agent_fwd_valid[12]) begin
      automatic hdr_t hdr = unpack_hdr(agent_fwd_flit[12*HALF_W+:`BBL_HDR_W]);
      if (hdr.mtype == `BBL_FWD_RVK_O && hdr.addr == held_line[4] && held_revoke_in == 0) begin
        held_revoke_in   = cycle;
        held_revoke_mask = hdr.mask;
      end
    end
    if (agent_rspi_valid[12]) begin
      automatic hdr_t hdr = unpack_hdr(agent_rspi_flit[12*HALF_W+:`BBL_HDR_W]);
      if (hdr.mtype == `BBL_RSP_RVK_O && hdr.addr == held_line[4] && hdr.half == 1 &&
          hdr.mask[14] && held_revoke_out == 0) begin
        held_revoke_out = cycle;
        held_revoke_word = agent_rspi_flit[12*HALF_W+`BBL_FLIT_DATA_LSB+32*6+:32];
        held_revoke_poison = agent_rspi_flit[12*HALF_W+`BBL_FLIT_POISON_LSB+6];
      end
    end
  end
end

function automatic void clear_held_events();
  held_presented = '{0, 0, 0, 0};
  held_reqv_sent = '{0, 0, 0, 0};
  held_odata_sent = 0;
  held_odata_mask = '0;
  held_odata_back = 0;
  held_revoke_in = 0;
  held_revoke_mask = '0;
  held_revoke_out = 0;
  held_revoke_word = '0;
  held_revoke_poison = 0;
endfunction

function automatic void report_held_events();
  string presented = "";
  string sent = "";
  for (int k = 0; k < 4; k++) begin
    presented = {presented, $sformatf(" %0d", held_presented[k])};
    sent = {sent, $sformatf(" %0d", held_reqv_sent[k])};
  end
  note($sformatf(
       "acc12 ReqOdata L4 mask %h sent at cycle %0d, RspOdata L4 back at %0d",
       held_odata_mask,
       held_odata_sent,
       held_odata_back
       ));
  note($sformatf(
       "acc12 loads of L0 to L3 presented at cycles%s, their ReqV sent at%s", presented, sent));
  note($sformatf(
       "FwdRvkO L4 mask %h reached acc12 at cycle %0d, RspRvkO word 14 %h poison %0d left at %0d",
       held_revoke_mask,
       held_revoke_in,
       held_revoke_word,
       held_revoke_poison,
       held_revoke_out
       ));
endfunction

// Accelerator cache fill that finds every way of its set held by load misses
task automatic test_acc_held_ways();
  int load_word = 5;
  int amo_word = 14;
  logic [31:0] old_value;
  logic [31:0] new_value;
  longint start;
  int early = 0;
  bit round_done = 0;
  op_t fence;
  quiet_noc();
  hold_l2_lines();
  if (ACC_EN == 0) begin
    fail("acc_held_ways needs the accelerator caches of ACC_EN 1");
    return;
  end

  // Check that the five lines share one cache set, one slice and one LLC set
  held_line = '{34'h6817, 34'h7017, 34'h7817, 34'h8017, 34'h8817};
  for (int k = 1; k < 5; k++) begin
    check(held_line[k][5:0] == held_line[0][5:0], $sformatf(
          "L%0d %h is not in the cache set of L0", k, held_line[k]));
    check(home_of(held_line[k]) == home_of(held_line[0]) && set_of(held_line[k]) == set_of(
          held_line[0]), $sformatf("L%0d %h is not in the LLC set of L0", k, held_line[k]));
  end
  note($sformatf(
       "lines %h %h %h %h %h: cache set %0d, slice %0d, LLC set %0d of %0d",
       held_line[0],
       held_line[1],
       held_line[2],
       held_line[3],
       held_line[4],
       held_line[0][5:0],
       home_of(
           held_line[0]
       ),
       set_of(
           held_line[0]
       ),
       SETS
       ));

  // Give the ACC class one LLC way, and read with ReqV and write with ReqO
  set_class_ways(2, 16'h0001);
  acc_write(0, `BBL_ACC_REG_CONFIG, acc_cfg(1, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O));

  // Fill ways 0 to 3 of the cache set one miss at a time
  g_acc[12].u_drv.max_inflight = 1;
  for (int k = 0; k < 4; k++) load_words(12, held_line[k], 16'(1 << load_word));
  run_round();
  note("acc12 read L0 to L3 one after another and has passed an acquire");

  // Send an acquire, the atomic and four loads of the stale lines back to back
  g_acc[12].u_drv.max_inflight = 8;
  old_value = bbl_ref_pkg::committed_value({held_line[4], 4'(amo_word)});
  new_value = old_value + 32'd1;
  note_used(held_line[4]);
  fence = make_op(OP_RELEASE);
  fence.variant = VAR_FENCE_BOTH;
  add(12, fence);
  add_amo(12, byte_addr(held_line[4], amo_word), `BBL_AMO_ADD, 64'd1);
  for (int k = 0; k < 4; k++) add_load(12, byte_addr(held_line[k], load_word));
  clear_held_events();
  held_watch = 1;

  // Shorten the request bound and the run limit, so that a hang ends the run within
  // 2500 cycles rather than at the limit of the long tests
  knob_req_bound = 1500;
  start = cycle;
  max_cycles = cycle + 2500;
  note($sformatf(
       "acc12: FENCE RW,RW, AMO ADD 1 on L4 word %0d (old %h), loads of L0 to L3",
       amo_word,
       old_value
       ));
  fork
    begin
      run_round();
      round_done = 1;
    end
    begin
      wait (round_done || cycle > start + knob_req_bound + 200);
      report_held_events();
    end
  join
  held_watch = 0;
  knob_req_bound = 20000;
  max_cycles = cycle + 3000;

  // Check that the loads met the atomic's fill and that the revoke carried the result
  for (int k = 0; k < 4; k++) begin
    check(held_presented[k] != 0 && held_presented[k] < held_odata_back, $sformatf(
          "the load of L%0d was presented at cycle %0d, not before RspOdata L4 at %0d",
          k,
          held_presented[k],
          held_odata_back
          ));
    if (held_reqv_sent[k] != 0 && held_reqv_sent[k] < held_odata_back) early++;
  end
  check(early >= 3, $sformatf(
        "%0d ReqV of L0 to L3 left acc12 before RspOdata L4, expected 3 or 4", early));
  check(held_revoke_in != 0 && held_revoke_mask[amo_word], $sformatf(
        "no FwdRvkO for word %0d of L4 reached acc12 (mask %h)", amo_word, held_revoke_mask));
  check(held_revoke_out != 0, "acc12 never answered FwdRvkO L4 with word 14");
  check(held_revoke_word == new_value && !held_revoke_poison, $sformatf(
        "RspRvkO L4 carries word 14 %h with poison %0d, expected %h unpoisoned",
        held_revoke_word,
        held_revoke_poison,
        new_value
        ));

  // Read the atomic's word from a compute unit and from another accelerator
  add_load(4, byte_addr(held_line[4], amo_word), VAR_WORD);
  add_load(13, byte_addr(held_line[4], amo_word));
  run_round();
  set_class_ways(2, 16'hFFFF);
  note($sformatf("L4 word %0d read back by CU4 and acc13, expected %h", amo_word, new_value));
endtask

// State of the L2 ports of CPU0 in the PutM case
function automatic bit putm_waits(laddr_t line);
  return g_cpu[0].l2req_valid && !g_cpu[0].l2req_ready && g_cpu[0].l2req_type == 2'd3 &&
      g_cpu[0].l2req_addr == line;
endfunction

// Let CPU1 read the line once the PutM stands at the port, and watch the L2's answer
task automatic watch_putm_at_port(laddr_t line);
  longint start = cycle;
  longint since = 0;
  int waited = 0;
  int taken = 0;
  bit answered = 0;
  bit answer_data = 0;
  bit putm_at_answer = 0;

  // Count the GetS that the unit takes until the PutM stands at the port
  while (waited < 4 && cycle - start < 2000) begin
    @(posedge clk);
    if (g_cpu[0].l2req_valid && g_cpu[0].l2req_ready && g_cpu[0].l2req_type == 2'd0) taken++;
    if (at_point[1] && putm_waits(line)) begin
      if (waited == 0) since = cycle;
      waited++;
    end else waited = 0;
  end
  check(waited >= 4, $sformatf(
        "PutM of line %h never waited at the port of CPU0 with ready low", line));
  note($sformatf(
       "PutM of line %h waits at the port of CPU0 with s_l2req_ready low since cycle %0d, behind %0d GetS taken by the unit; CPU1 reads the line",
       line,
       since,
       taken
       ));
  at_point[1] = 0;

  // Wait for the forward and its answer at the L2 of CPU0
  while (!answered && cycle - start < 4000) begin
    @(posedge clk);
    if (g_cpu[0].l2fwd_valid && g_cpu[0].l2fwd_ready && g_cpu[0].l2fwd_addr == line)
      note($sformatf(
           "forward type %0d for line %h taken by the L2 of CPU0", g_cpu[0].l2fwd_type, line));
    if (g_cpu[0].l2ans_valid && g_cpu[0].l2ans_ready) begin
      answered = 1;
      answer_data = g_cpu[0].l2ans_has_data;
      putm_at_answer = putm_waits(line);
      note($sformatf(
           "L2 of CPU0 answered %s data; PutM of line %h at the port: valid %0d ready %0d type %0d; CPU0 has %0d requests open at the home",
           answer_data ? "with" : "without",
           line,
           g_cpu[0].l2req_valid,
           g_cpu[0].l2req_ready,
           g_cpu[0].l2req_type,
           bbl_ref_pkg::outstanding(
               0
           )
           ));
    end
  end
  check(answered, "the L2 of CPU0 gave no forward answer");
  check(!answer_data, "the L2 of CPU0 answered the forward with data");
  check(putm_at_answer, $sformatf("PutM of line %h was not waiting at the port at the answer", line
        ));
endtask

// Forward answered without data while the L2's PutM waits at the port
task automatic test_putm_at_port();
  laddr_t line = make_line(2, 9, 7100);
  laddr_t others[10];
  quiet_noc();
  hold_l2_lines();

  // Take the line in M at CPU0 and write word 6
  note_used(line);
  add_store(0, byte_addr(line, 6), 32'(rng_next(prog_rng)));
  run_round();
  note($sformatf("CPU0 holds line %h in M with word 6 written", line));

  // Fill the unit with ten GetS that wait for memory, then present the PutM
  set_memory_latency(600);
  g_cpu[0].u_l2.mshr_limit = 16;
  g_cpu[0].u_l2.bare_in_mi = 1;
  for (int k = 0; k < 10; k++) begin
    others[k] = make_line(k % 4, 20 + k, 7110 + k);
    note_used(others[k]);
    add_load(0, byte_addr(others[k], 0));
  end
  add(0, make_op(OP_FLUSH));
  add(1, make_op(OP_POINT));
  add_load(1, byte_addr(line, 6));
  fork
    run_round();
    watch_putm_at_port(line);
  join
  note($sformatf("L2 of CPU0 answered %0d forward(s) without data in MI", g_cpu[0].u_l2.bare_answers
       ));
  g_cpu[0].u_l2.bare_in_mi = 0;
  g_cpu[0].u_l2.mshr_limit = 8;
  set_memory_latency(20);

  // Read every word of the line from a compute unit and word 6 from CPU2
  load_words(5, line, 16'hFFFF, VAR_WORD);
  add_load(2, byte_addr(line, 6));
  run_round();
  note($sformatf("line %h read back by CU5 and CPU2", line));
endtask
