// Directed cases for rare home bins

// Leave a clean line in one way of a class's mask
task automatic read_into_way(int cls, int agent, laddr_t line, int way);
  set_class_ways(cls, 16'(1 << way));
  load_words(agent, line, 16'h0001, VAR_WORD);
  run_round();
  set_class_ways(cls, 16'hFFFF);
endtask

// Compute-unit atomics that miss into a way holding a Valid line
task automatic test_amo_miss_valid_victim();
  int evicted = 0;
  quiet_noc();
  hold_l2_lines();

  for (int round = 0; round < 4; round++) begin
    int s = round;
    int way = 2 + 3 * round;
    bit dirty = round % 2 == 1;
    bit wide = round >= 2;
    int word = wide ? 4 : 5;
    laddr_t victim = make_line(s, 12 + round, 6400);
    laddr_t target = make_line(s, 12 + round, 6401);
    int requests;
    int answers;
    longint hits;
    longint misses;
    longint hits_after;
    longint misses_after;
    longint reads_before;
    longint writes_before;
    longint forwards[3];

    // Leave the victim Valid in the chosen way, read clean or written dirty
    if (dirty) place_line(4, victim, way);
    else read_into_way(1, 4, victim, way);
    check(owned_words(victim) == 0, $sformatf("round %0d: the victim line has owned words", round));

    // Send the atomic under the same one-way mask, so that it must evict the victim
    set_class_ways(1, 16'(1 << way));
    read_hits(s, 1, hits, misses);
    read_forwards(s, forwards);
    reads_before = axi_reads(s);
    writes_before = axi_writes(s);
    requests = seen_at(s, `BBL_REQ_WTDATA);
    answers = rsp_wtdata_count[s];
    note_used(target);
    add_amo(5, byte_addr(target, word), 4'((2 * round + 1) % 9), 64'(rng_next(prog_rng)), wide);
    run_round();
    set_class_ways(1, 16'hFFFF);
    read_hits(s, 1, hits_after, misses_after);
    note($sformatf(
         "round %0d: %0d-bit atomic into way %0d over a %s Valid line: ReqWTdata %0d, RspWTdata %0d, CU MISSES +%0d HITS +%0d, memory reads +%0d writes +%0d",
         round, wide ? 64 : 32, way, dirty ? "dirty" : "clean",
         seen_at(s, `BBL_REQ_WTDATA) - requests, rsp_wtdata_count[s] - answers,
         misses_after - misses, hits_after - hits, axi_reads(s) - reads_before,
         axi_writes(s) - writes_before));
    check(seen_at(s, `BBL_REQ_WTDATA) - requests == 1, $sformatf(
          "round %0d: %0d ReqWTdata reached slice %0d, expected 1", round,
          seen_at(s, `BBL_REQ_WTDATA) - requests, s));
    check(rsp_wtdata_count[s] - answers == 1, $sformatf(
          "round %0d: slice %0d sent %0d RspWTdata for one atomic", round, s,
          rsp_wtdata_count[s] - answers));
    check(misses_after - misses == 1 && hits_after == hits, $sformatf(
          "round %0d: the atomic moved CU MISSES by %0d and HITS by %0d, expected one miss", round,
          misses_after - misses, hits_after - hits));
    check(axi_reads(s) - reads_before == 1, $sformatf(
          "round %0d: %0d memory reads for the fill of one line", round,
          axi_reads(s) - reads_before));
    check(axi_writes(s) - writes_before == (dirty ? 1 : 0), $sformatf(
          "round %0d: %0d memory writes for a %s victim", round, axi_writes(s) - writes_before,
          dirty ? "dirty" : "clean"));

    // Expect no forward, because a Valid victim has no sharer and no owner
    check_forwards($sformatf("round %0d, the atomic's eviction", round), s, forwards, 0, 0, 0);

    // Read the victim back, which must miss, then the atomic's words
    check_memory(victim, $sformatf("round %0d, after the eviction", round));
    read_hits(s, 1, hits, misses);
    load_words(6, victim, 16'h0001, VAR_WORD);
    run_round();
    read_hits(s, 1, hits_after, misses_after);
    check(misses_after - misses == 1 && hits_after == hits, $sformatf(
          "round %0d: a read of the victim moved CU MISSES by %0d and HITS by %0d, expected one miss",
          round, misses_after - misses, hits_after - hits));
    if (misses_after - misses == 1) evicted++;
    load_words(7, target, wide ? 16'h0030 : 16'h0020, VAR_WORD);
    load_words(1, target, 16'hFFFF);
    run_round();
  end
  require_event("atomics that evicted a Valid line", evicted);
  check(evicted == 4, $sformatf("%0d of 4 atomics evicted their Valid victim", evicted));
  check_all_exact_counters("after the atomics into Valid victims");
endtask

// CPU misses that find every CPU way of their set held by older misses
task automatic test_set_wait_cpu();
  int s = 0;
  int waited = 0;
  quiet_noc();
  hold_l2_lines();
  set_memory_latency(240);

  // Hold the one CPU way in round 0 and both in round 1, and leave a way free for each miss
  // in round 2
  for (int round = 0; round < 3; round++) begin
    bit waits = round != 2;
    logic [15:0] ways = (round == 0) ? 16'h0020 : 16'h0060;
    int holders[$];
    int waiter = 1;
    longint first_answer;
    longint gap;
    longint retries;
    longint retries_after;

    if (round == 1) holders = '{0, 2};
    else holders = '{0};

    // Start the holders' misses, then the waiter's once they have taken the ways
    set_class_ways(0, ways);
    read_counter(s, 0, `BBL_CNT_RETRIES, retries);
    rsp_s_cycle = '{0, 0, 0, 0};
    foreach (holders[i])
      load_words(holders[i], make_line(s, 20 + round, 6700 + holders[i]), 16'h0001);
    if (waits) add_idle(waiter, 60);
    load_words(waiter, make_line(s, 20 + round, 6700 + waiter), 16'h0001);
    run_round();
    set_class_ways(0, 16'hFFFF);
    read_counter(s, 0, `BBL_CNT_RETRIES, retries_after);

    // Expect the waiter's answer after the first holder's, since a waiter is replayed only when
    // a holder retires
    first_answer = rsp_s_cycle[holders[0]];
    foreach (holders[i])
      if (rsp_s_cycle[holders[i]] < first_answer) first_answer = rsp_s_cycle[holders[i]];
    gap = rsp_s_cycle[waiter] - first_answer;
    note($sformatf(
         "round %0d: CPU ways %h, %0d older miss(es) in the set; RspS to CPU%0d %0d cycles after the first one's, CPU RETRIES +%0d",
         round, ways, holders.size(), waiter, gap, retries_after - retries));
    foreach (holders[i])
      check(rsp_s_cycle[holders[i]] != 0, $sformatf("round %0d: CPU%0d got no RspS", round,
                                                    holders[i]));
    check(rsp_s_cycle[waiter] != 0, $sformatf("round %0d: CPU%0d got no RspS", round, waiter));
    if (waits) begin
      check(gap > 0, $sformatf(
            "round %0d: CPU%0d was answered %0d cycles before the first holder, though no CPU way was free",
            round, waiter, -gap));
      check(retries_after - retries >= 1, $sformatf(
            "round %0d: CPU RETRIES moved by %0d for a miss that waited for a way", round,
            retries_after - retries));
      if (retries_after > retries) waited++;
    end else begin
      check(retries_after == retries, $sformatf(
            "round %0d: CPU RETRIES moved by %0d with a free way for every miss", round,
            retries_after - retries));
    end
  end
  require_event("CPU misses that waited for a way of their set", waited);
  set_memory_latency(20);

  // Read every line back from the compute units
  for (int round = 0; round < 3; round++)
    for (int a = 0; a < ((round == 1) ? 3 : 2); a++)
      load_words(4 + a, make_line(s, 20 + round, 6700 + a), 16'h0001, VAR_WORD);
  run_round();
  check_all_exact_counters("after the CPU set waits");
endtask

// Directory and tag errors in lines of which no word is owned
task automatic test_error_unowned_lines();
  int s = 3;
  int check_bit = dir_entry_bits() + 2;
  int tag_bit = 2;
  int flipped_way = 9;
  int looked_way = 3;
  quiet_noc();
  hold_l2_lines();

  // Flip a check bit of the entry, so that the entry read keeps its owned words clear
  for (int round = 0; round < 2; round++) begin
    bit double = round == 1;
    int way = 4 + round;
    laddr_t line = make_line(s, 50 + round, 6500);
    longint count_before;
    longint count_after;
    string kind = double ? "uncorrectable directory entry of a Shared line" :
        "corrected directory entry of a Shared line";

    // Read the line into a known way, then share it with CU5, whose ReqS writes the flipped entry
    read_into_way(1, 4, line, way);
    arm_injection(s, `BBL_ARRAY_DIR, double, check_bit, 0);
    add_load(5, byte_addr(line, 1), VAR_SHARED);
    run_round();
    check_injection_used($sformatf("directory entry of line %h", line));
    check(owned_words(line) == 0, $sformatf("line %h has owned words", line));

    // Read the line again, which finds the flipped entry
    read_count(s, double ? `BBL_SREG_UE_COUNT : `BBL_SREG_CE_COUNT, count_before);
    if (double) for (int w = 0; w < 16; w++) bbl_ref_pkg::expect_poison[{line, 4'(w)}] = 1;
    load_words(6, line, 16'h0004, VAR_WORD);
    run_round();
    read_count(s, double ? `BBL_SREG_UE_COUNT : `BBL_SREG_CE_COUNT, count_after);
    note($sformatf("%s flip of directory check bit %0d: %s moved by %0d",
                   double ? "double" : "single", check_bit - dir_entry_bits(),
                   double ? "UE_COUNT" : "CE_COUNT", count_after - count_before));
    if (double)
      check(count_after >= count_before + 1, $sformatf(
            "UE_COUNT moved by %0d for an uncorrectable directory entry",
            count_after - count_before));
    else
      check(count_after == count_before + 1, $sformatf(
            "CE_COUNT moved by %0d for one corrected directory entry", count_after - count_before));
    check_err_log(kind, s, `BBL_ARRAY_DIR, double ? -1 : 0, double, line, -1, way,
                  dir_syndrome(check_bit, double), err_entry);
    clear_errors(s);

    // Drop the fatal line, after which it reads clean from memory
    if (double) begin
      walk_start(`BBL_MAINT_INVALIDATE, s, line, line);
      walk_wait(s, 4000);
      for (int w = 0; w < 16; w++) bbl_ref_pkg::expect_poison.delete({line, 4'(w)});
      load_words(7, line, 16'h0006, VAR_WORD);
      run_round();
      clear_errors(s);
    end
  end

  // Flip the tag of way 9 in a set of clean lines, and find it through a hit in way 3
  for (int round = 0; round < 2; round++) begin
    bit double = round == 1;
    int set_index = 52 + round;
    laddr_t flipped = make_line(s, set_index, 6600);
    laddr_t looked = make_line(s, set_index, 6601);
    laddr_t others[14];
    longint count_before;
    longint count_after;
    string kind = double ? "uncorrectable tag beside a hit" : "corrected tag beside a hit";

    // Fill the fourteen other ways, then way 3 with the line to look up
    set_class_ways(1, ~16'((1 << flipped_way) | (1 << looked_way)));
    for (int k = 0; k < 14; k++) begin
      others[k] = make_line(s, set_index, 6610 + k);
      load_words(4 + k % 8, others[k], 16'h0001, VAR_WORD);
    end
    run_round();
    set_class_ways(1, 16'hFFFF);
    read_into_way(1, 4, looked, looked_way);

    // Fill way 9, whose tag write takes the flip
    set_class_ways(1, 16'(1 << flipped_way));
    arm_injection(s, `BBL_ARRAY_TAG, double, tag_bit, flipped_way);
    load_words(5, flipped, 16'h0001, VAR_WORD);
    run_round();
    set_class_ways(1, 16'hFFFF);
    check_injection_used($sformatf("tag of way %0d", flipped_way));
    foreach (others[k])
      check(owned_words(others[k]) == 0, $sformatf("line %h of the set has owned words",
                                                   others[k]));

    // Read the line in way 3, whose lookup also reads the flipped tag of way 9
    read_count(s, double ? `BBL_SREG_UE_COUNT : `BBL_SREG_CE_COUNT, count_before);
    load_words(6, looked, 16'h0002, VAR_WORD);
    run_round();
    read_count(s, double ? `BBL_SREG_UE_COUNT : `BBL_SREG_CE_COUNT, count_after);
    note($sformatf("%s flip of the tag of way %0d, hit in way %0d: %s moved by %0d",
                   double ? "double" : "single", flipped_way, looked_way,
                   double ? "UE_COUNT" : "CE_COUNT", count_after - count_before));
    check(count_after >= count_before + 1, $sformatf(
          "%s moved by %0d for a tag error", double ? "UE_COUNT" : "CE_COUNT",
          count_after - count_before));
    check_err_log(kind, s, `BBL_ARRAY_TAG, double ? -1 : 0, double, looked, -1, flipped_way,
                  flip_syndrome(tag_bit, double), err_entry);
    clear_errors(s);

    // Read every line of the set back
    foreach (others[k]) load_words(4 + (k + 1) % 8, others[k], 16'h0001, VAR_WORD);
    load_words(7, looked, 16'h0001, VAR_WORD);
    load_words(8, flipped, 16'h0001, VAR_WORD);
    run_round();
    clear_errors(s);
  end
  check_all_exact_counters("after the errors in unowned lines");
endtask
