// Back-to-back operations on one line

localparam int PIPE_BOUND = 600;
localparam int PIPE_GAPS = 4;
localparam int PIPE_PAIRS = 7;
localparam int PIPE_TARGETS = 3;
localparam int TARGET_WORD = 0;
localparam int TARGET_LINE = 1;
localparam int TARGET_SET = 2;
localparam int STATE_ABSENT = 0;
localparam int STATE_VALID = 1;
localparam int STATE_THROUGH = 2;
localparam int STATE_OWNED = 3;
localparam int WORD_INVALID = 0;
localparam int WORD_VALID = 1;
localparam int WORD_OWNED = 2;
localparam int KIND_V = 0;
localparam int KIND_ODATA = 1;
localparam int KIND_O = 2;
localparam int KIND_WT = 3;
localparam int KIND_COUNT = 4;
localparam logic [31:0] OWNING_READS = 32'h0000_0005;
localparam logic [31:0] WRITE_THROUGH = 32'h0000_0100;
localparam int FILL_FIRST = -4;
localparam int FILL_LAST = 8;
localparam int FORWARD_FIRST = -5;
localparam int FORWARD_LAST = 5;
localparam int FORWARD_ACCESSES = 5;
localparam int FLUSH_FIRST = -4;
localparam int FLUSH_LAST = 6;
localparam int EVICT_FIRST = -3;
localparam int EVICT_LAST = 7;

// ---------------------------------------------------------------------
// Port probes for the offset between two events

longint probe_line = -1;
longint probe_dp_line = -1;
int     probe_fwd_type = -1;
longint probe_rsp_at = -1;
longint probe_fwd_at = -1;
longint probe_dp_at = -1;
longint probe_apb_at = -1;
int     offsets_seen[int];

always @(posedge clk) begin
  if (!rst) begin
    if (s_rsp_valid && probe_rsp_at < 0 &&
        longint'(s_rsp_flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB]) == probe_line) begin
      probe_rsp_at = cycle;
    end
    if (s_fwd_valid && probe_fwd_at < 0 &&
        longint'(s_fwd_flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB]) == probe_line &&
        field(s_fwd_flit, `BBL_HDR_TYPE_LSB, `BBL_HDR_TYPE_MSB) == probe_fwd_type) begin
      probe_fwd_at = cycle;
    end
    if (s_dp_valid && s_dp_ready && probe_dp_at < 0 && probe_dp_line >= 0 &&
        longint'(s_dp_addr >> 6) == probe_dp_line) begin
      probe_dp_at = cycle;
    end
    if (apb_psel && apb_penable && apb_pready && apb_pwrite && probe_apb_at < 0 &&
        apb_paddr == `BBL_ACC_REG_CTRL) begin
      probe_apb_at = cycle;
    end
  end
end

function automatic void arm_probes(longint line, longint dp_line, int fwd_type);
  probe_line = line;
  probe_dp_line = dp_line;
  probe_fwd_type = fwd_type;
  probe_rsp_at = -1;
  probe_fwd_at = -1;
  probe_dp_at = -1;
  probe_apb_at = -1;
endfunction

// Count the port offset of one run, when both events were seen
function automatic void note_offset(longint from_at, string what);
  if (from_at < 0 || probe_dp_at < 0) begin
    error($sformatf("%s: probe missed an event (%0d, %0d)", what, from_at, probe_dp_at));
    return;
  end
  if (offsets_seen.exists(int'(probe_dp_at - from_at))) offsets_seen[int'(probe_dp_at - from_at)]++;
  else offsets_seen[int'(probe_dp_at - from_at)] = 1;
endfunction

function automatic void show_offsets(string what);
  string text = "";
  foreach (offsets_seen[offset]) text = {text, $sformatf(" %0d", offset)};
  $display("  %s, access offsets seen at the ports:%s", what, text);
  offsets_seen.delete();
endfunction

// ---------------------------------------------------------------------
// Lines and operations

// Two lines of one set for each run, 128 runs before a set holds five
function automatic longint pipe_line(int run, int which);
  return 34'h0_C000 + 64 * (2 * (run / 64) + which) + (run % 64);
endfunction

// Five lines of set s, filled in way order by the eviction cases
function automatic longint evict_line(int set, int which);
  return 34'h0_E000 + 64 * which + set;
endfunction

function automatic string op_name(int op);
  case (op)
    DP_LOAD:  return "load";
    DP_STORE: return "store";
    default:  return "AMO";
  endcase
endfunction

function automatic string state_name(int state);
  case (state)
    STATE_ABSENT:  return "absent line";
    STATE_VALID:   return "valid line";
    STATE_THROUGH: return "valid line, write-through";
    default:       return "owned line";
  endcase
endfunction

task automatic pipe_issue(int op, longint line, int word, int gap);
  case (op)
    DP_LOAD:  load(line, word);
    DP_STORE: store(line, word);
    default:  amo(line, word, `BBL_AMO_ADD, fresh_value(), 1'b0, 1'b0);
  endcase
  dp_program[$].gap = gap;
endtask

task automatic pipe_release();
  fence(2'b10, 2'b00);
endtask

// ---------------------------------------------------------------------
// Requests the interface rules call for, word by word

int          spec_word   [2] [16];
logic [15:0] spec_buffer [2];
logic [15:0] spec_need   [2] [KIND_COUNT];
logic [15:0] spec_may    [2] [KIND_COUNT];
int          spec_writes [2];
bit          spec_through = 1'b0;
bit          spec_owning = 1'b0;

function automatic void spec_reset(int state);
  int word_state = (state == STATE_ABSENT) ? WORD_INVALID :
      (state == STATE_OWNED) ? WORD_OWNED : WORD_VALID;
  spec_through = (state == STATE_THROUGH);
  spec_owning = (state == STATE_OWNED);
  for (int slot = 0; slot < 2; slot++) begin
    for (int word = 0; word < 16; word++) spec_word[slot][word] = word_state;
    for (int kind = 0; kind < KIND_COUNT; kind++) begin
      spec_need[slot][kind] = '0;
      spec_may[slot][kind]  = '0;
    end
    spec_buffer[slot] = '0;
    spec_writes[slot] = 0;
  end
endfunction

function automatic logic [15:0] spec_owned(int slot);
  logic [15:0] mask = '0;
  for (int word = 0; word < 16; word++) mask[word] = (spec_word[slot][word] == WORD_OWNED);
  return mask;
endfunction

// A read miss asks for every word that is not owned. Words waiting in the
// buffer may be left out, and a load of one may be served without a miss.
function automatic void spec_load(int slot, int word);
  logic [15:0] missing = ~spec_owned(slot);
  int kind = spec_owning ? KIND_ODATA : KIND_V;
  if (spec_word[slot][word] != WORD_INVALID) return;
  if (spec_buffer[slot][word]) begin
    spec_may[slot][kind] |= missing;
    return;
  end
  spec_need[slot][kind] |= missing & ~spec_buffer[slot];
  spec_may[slot][kind] |= missing & spec_buffer[slot];
  for (int other = 0; other < 16; other++) begin
    if (missing[other]) spec_word[slot][other] = spec_owning ? WORD_OWNED : WORD_VALID;
  end
endfunction

function automatic void spec_op(int op, int slot, int word);
  case (op)
    DP_LOAD: spec_load(slot, word);
    DP_STORE: if (spec_word[slot][word] != WORD_OWNED) spec_buffer[slot][word] = 1'b1;
    default: begin
      if (spec_word[slot][word] != WORD_OWNED) begin
        spec_need[slot][KIND_ODATA][word] = 1'b1;
        spec_word[slot][word] = WORD_OWNED;
      end
    end
  endcase
endfunction

// A release writes each open line out once
function automatic void spec_release();
  for (int slot = 0; slot < 2; slot++) begin
    if (spec_buffer[slot] == 0) continue;
    spec_writes[slot]++;
    if (spec_through) begin
      spec_need[slot][KIND_WT] |= spec_buffer[slot];
    end else begin
      spec_need[slot][KIND_O] |= spec_buffer[slot];
      for (int word = 0; word < 16; word++) begin
        if (spec_buffer[slot][word]) spec_word[slot][word] = WORD_OWNED;
      end
    end
    spec_buffer[slot] = '0;
  end
endfunction

function automatic int request_kind(int type_code);
  case (type_code)
    `BBL_REQ_V:     return KIND_V;
    `BBL_REQ_ODATA: return KIND_ODATA;
    `BBL_REQ_O:     return KIND_O;
    `BBL_REQ_WT:    return KIND_WT;
    default:        return -1;
  endcase
endfunction

function automatic string kind_name(int kind);
  case (kind)
    KIND_V:     return "ReqV";
    KIND_ODATA: return "ReqOdata";
    KIND_O:     return "ReqO";
    default:    return "ReqWT";
  endcase
endfunction

// Compare the requests of one line from a log index on with the rules
function automatic void check_spec_requests(string what, longint line, int slot, int first);
  logic [15:0] seen[KIND_COUNT];
  int writes = 0;
  for (int kind = 0; kind < KIND_COUNT; kind++) seen[kind] = '0;
  for (int index = first; index < request_log.size(); index++) begin
    int kind;
    if (request_log[index].line != line) continue;
    kind = request_kind(request_log[index].type_code);
    if (kind < 0) begin
      error($sformatf("%s: request type %0h for line %0h", what, request_log[index].type_code, line));
      continue;
    end
    if ((seen[kind] & request_log[index].mask) != 0) begin
      error($sformatf("%s: %s asks for words %h of line %0h again", what, kind_name(kind),
                      seen[kind] & request_log[index].mask, line));
    end
    seen[kind] |= request_log[index].mask;
    if (kind == KIND_O || kind == KIND_WT) writes++;
  end
  for (int kind = 0; kind < KIND_COUNT; kind++) begin
    if ((spec_need[slot][kind] & ~seen[kind]) != 0 ||
        (seen[kind] & ~(spec_need[slot][kind] | spec_may[slot][kind])) != 0) begin
      error($sformatf("%s: %s of line %0h asked for %h, expected %h (or up to %h)", what,
                      kind_name(kind), line, seen[kind], spec_need[slot][kind],
                      spec_need[slot][kind] | spec_may[slot][kind]));
    end
  end
  if (writes != spec_writes[slot]) begin
    error($sformatf("%s: line %0h written out %0d times, expected %0d", what, line, writes,
                    spec_writes[slot]));
  end
endfunction

// After a release, a word the cache does not own must hold its last write
// wherever it now lives
function automatic void check_final(longint key, string what);
  word_t want = acc_latest(key);
  word_t have;
  if (owner[key] == AGENT || owner[key] == OWNER_RECALL) return;
  have = (owner[key] == OWNER_HOME) ? home_val[key] : xval[key];
  if (have != want) begin
    error($sformatf("%s: word %0h holds %08h at owner %0d, last write %08h", what, key, have,
                    owner[key], want));
  end
endfunction

// A ReqWB leaves after the install that completes the access, so wait for
// the request link to go quiet before the requests are counted
task automatic settle_requests();
  longint quiet = cycle;
  int     count = request_log.size();
  while (cycle - quiet < 24) begin
    @(posedge clk);
    if (request_log.size() != count || requests.size() > 0 || m_req_valid) begin
      count = request_log.size();
      quiet = cycle;
    end
  end
endtask

task automatic read_back(longint line, int word, string what);
  load(line, word);
  drain({what, ", read back"}, PIPE_BOUND);
  check_final(word_key(line, word), what);
endtask

// Bring both lines of every run into a state, a few misses at a time
task automatic prepare_lines(int state, int runs);
  if (state == STATE_ABSENT) return;
  for (int run = 0; run < runs; run++) begin
    load(pipe_line(run, 0), 0);
    load(pipe_line(run, 1), 0);
    if (run % 8 == 7) drain("line setup", PIPE_BOUND);
  end
  drain("line setup", PIPE_BOUND);
  if (state == STATE_OWNED) begin
    for (int run = 0; run < runs; run++) begin
      if (acc_owned_mask(pipe_line(run, 0)) != 16'hFFFF ||
          acc_owned_mask(pipe_line(run, 1)) != 16'hFFFF) begin
        error($sformatf("owning reads of run %0d did not own both lines", run));
      end
    end
  end
endtask

// ---------------------------------------------------------------------
// Pairs of operations 0 to 3 idle cycles apart

int pair_first[PIPE_PAIRS] = '{DP_STORE, DP_STORE, DP_LOAD, DP_AMO, DP_LOAD, DP_AMO, DP_LOAD};
int pair_second[PIPE_PAIRS] = '{DP_LOAD, DP_STORE, DP_STORE, DP_LOAD, DP_AMO, DP_AMO, DP_LOAD};

task automatic pair_run(int run, int pair, int target, int gap, string what);
  longint line = pipe_line(run, 0);
  longint other = pipe_line(run, 1);
  int     op_a = pair_first[pair];
  int     op_b = pair_second[pair];
  int     slot_b = (target == TARGET_SET) ? 1 : 0;
  longint line_b = (target == TARGET_SET) ? other : line;
  int     word_b = (target == TARGET_LINE) ? 8 : 6;
  int     first = request_log.size();
  bit     writes = (op_a != DP_LOAD || op_b != DP_LOAD);

  // Issue the pair, then release any buffered store
  pipe_issue(op_a, line, 6, 0);
  spec_op(op_a, 0, 6);
  pipe_issue(op_b, line_b, word_b, gap);
  spec_op(op_b, slot_b, word_b);
  if (op_a == DP_STORE || op_b == DP_STORE) begin
    pipe_release();
    spec_release();
  end
  drain(what, PIPE_BOUND);
  check_spec_requests(what, line, 0, first);
  check_spec_requests(what, other, 1, first);

  // Read the written words back
  if (writes) begin
    read_back(line, 6, what);
    if (line_b != line || word_b != 6) read_back(line_b, word_b, what);
  end
endtask

task automatic test_pipeline_pairs(int state);
  logic [31:0] config_word = (state == STATE_OWNED) ? OWNING_READS :
      (state == STATE_THROUGH) ? WRITE_THROUGH : 32'h0;
  int runs = PIPE_PAIRS * PIPE_TARGETS * PIPE_GAPS;
  int run = 0;
  $display("case: back-to-back pairs, %s", state_name(state));
  fresh_start(config_word);
  latency_max = 1;
  prepare_lines(state, runs);
  for (int pair = 0; pair < PIPE_PAIRS; pair++) begin
    int    start_errors = errors;
    string name = $sformatf("%s then %s 0 to 3 cycles apart, %s", op_name(pair_first[pair]),
                            op_name(pair_second[pair]), state_name(state));
    for (int target = 0; target < PIPE_TARGETS; target++) begin
      for (int gap = 0; gap < PIPE_GAPS; gap++) begin
        string what = $sformatf("%s then %s, target %0d, gap %0d", op_name(pair_first[pair]),
                                op_name(pair_second[pair]), target, gap);
        spec_reset(state);
        pair_run(run, pair, target, gap, what);
        run++;
      end
    end
    report(name, start_errors);
  end
endtask

// ---------------------------------------------------------------------
// Accesses around the install of a miss

localparam int FILL_ACCESSES = 5;

function automatic string fill_access_name(int access);
  case (access)
    0: return "load of the missed word";
    1: return "load of another word";
    2: return "store and load of the missed word";
    3: return "AMO on the missed word";
    default: return "load of another line of the set";
  endcase
endfunction

task automatic fill_access(int access, longint line, longint other);
  case (access)
    0: begin
      pipe_issue(DP_LOAD, line, 6, 0);
      spec_op(DP_LOAD, 0, 6);
    end
    1: begin
      pipe_issue(DP_LOAD, line, 8, 0);
      spec_op(DP_LOAD, 0, 8);
    end
    2: begin
      pipe_issue(DP_STORE, line, 6, 0);
      spec_op(DP_STORE, 0, 6);
      pipe_issue(DP_LOAD, line, 6, 0);
      spec_op(DP_LOAD, 0, 6);
      pipe_release();
      spec_release();
    end
    3: begin
      pipe_issue(DP_AMO, line, 6, 0);
      spec_op(DP_AMO, 0, 6);
    end
    default: begin
      pipe_issue(DP_LOAD, other, 6, 0);
      spec_op(DP_LOAD, 1, 6);
    end
  endcase
endtask

// The grant of a load or AMO miss is held, then let go at a swept distance
// from the access that follows it
task automatic test_pipeline_fill(int miss_op);
  int run = 0;
  $display("case: accesses around the install of a %s miss", op_name(miss_op));
  fresh_start(32'h0);
  latency_max = 1;
  for (int access = 0; access < FILL_ACCESSES; access++) begin
    int    start_errors = errors;
    string name = $sformatf("%s around the install of a %s miss", fill_access_name(access),
                            op_name(miss_op));
    for (int delay = FILL_FIRST; delay <= FILL_LAST; delay++) begin
      longint line = pipe_line(run, 0);
      longint other = pipe_line(run, 1);
      int     first = request_log.size();
      longint start = cycle;
      string  what = $sformatf("%s, delay %0d", name, delay);
      run++;
      spec_reset(STATE_ABSENT);

      // Start the miss and wait for its grant to be held
      hold_grant_line[line] = 1'b1;
      pipe_issue(miss_op, line, 6, 0);
      spec_op(miss_op, 0, 6);
      while (!line_held(line) && cycle - start < PIPE_BOUND) @(posedge clk);
      if (!line_held(line)) begin
        error($sformatf("%s: no request for the miss", what));
        release_line(line);
        drain(what, PIPE_BOUND);
        continue;
      end

      // Let the grant go and issue the access in the swept order
      arm_probes(line, (access == 4) ? other : line, -1);
      if (delay < 0) begin
        fill_access(access, line, other);
        wait_cycles(-delay);
        release_line(line);
      end else begin
        release_line(line);
        wait_cycles(delay);
        fill_access(access, line, other);
      end
      drain(what, PIPE_BOUND);
      note_offset(probe_rsp_at, what);
      check_spec_requests(what, line, 0, first);
      check_spec_requests(what, other, 1, first);
      if (access == 2 || access == 3) read_back(line, 6, what);
    end
    show_offsets(name);
    report(name, start_errors);
  end
endtask

// ---------------------------------------------------------------------
// Home forwards meeting an access to the same line

function automatic string forward_name(int kind);
  case (kind)
    `BBL_FWD_INV:       return "FwdInv";
    `BBL_FWD_REQ_V:     return "FwdReqV";
    `BBL_FWD_REQ_S:     return "FwdReqS";
    `BBL_FWD_REQ_O:     return "FwdReqO";
    `BBL_FWD_REQ_ODATA: return "FwdReqOdata";
    `BBL_FWD_RVK_O:     return "FwdRvkO";
    `BBL_FWD_WTFWD:     return "FwdWTfwd";
    default:            return "FwdWBAck";
  endcase
endfunction

// The word a forward asks for: FwdReqO and FwdWTfwd take odd words, which
// only other agents write in the word model
function automatic int forward_word(int kind);
  return (kind == `BBL_FWD_REQ_O || kind == `BBL_FWD_WTFWD) ? 7 : 6;
endfunction

function automatic int forward_requester(int kind);
  case (kind)
    `BBL_FWD_REQ_S:     return 1;
    `BBL_FWD_REQ_V:     return 5;
    `BBL_FWD_WTFWD:     return 4;
    `BBL_FWD_REQ_O, `BBL_FWD_REQ_ODATA: return 13;
    default:            return AGENT;
  endcase
endfunction

// Forwards that leave the cache without its ownership of the word
function automatic bit forward_takes(int kind);
  return kind == `BBL_FWD_REQ_S || kind == `BBL_FWD_REQ_O || kind == `BBL_FWD_REQ_ODATA ||
      kind == `BBL_FWD_RVK_O;
endfunction

function automatic string forward_access_name(int access, int word);
  case (access)
    0: return $sformatf("load of word %0d", word);
    1: return "load of word 8";
    2: return "store to word 6";
    3: return "AMO on word 6";
    default: return "store to word 8";
  endcase
endfunction

task automatic forward_access(int access, longint line, int word);
  case (access)
    0: pipe_issue(DP_LOAD, line, word, 0);
    1: pipe_issue(DP_LOAD, line, 8, 0);
    2: pipe_issue(DP_STORE, line, 6, 0);
    3: pipe_issue(DP_AMO, line, 6, 0);
    default: pipe_issue(DP_STORE, line, 8, 0);
  endcase
endtask

// Check the requests of one forward run: a word given away is asked for
// again only by the access that needs it, and only when that access came
// after the forward
task automatic check_forward_requests(string what, int kind, int access, longint line, int first,
                                      bit carried_old);
  int word = forward_word(kind);
  int want_type = -1;
  logic [15:0] want_mask = '0;
  int found = 0;
  if (forward_takes(kind)) begin
    if (access == 0 && (kind == `BBL_FWD_REQ_O || kind == `BBL_FWD_REQ_ODATA)) begin
      want_type = `BBL_REQ_ODATA;
      want_mask = 16'(1) << word;
    end
    if (access == 2 && word == 6) begin
      want_type = `BBL_REQ_O;
      want_mask = 16'h0040;
    end
    if (access == 3 && word == 6) begin
      want_type = `BBL_REQ_ODATA;
      want_mask = 16'h0040;
    end
  end
  for (int index = first; index < request_log.size(); index++) begin
    if (request_log[index].line != line) continue;
    if (request_log[index].type_code == want_type && request_log[index].mask == want_mask) begin
      found++;
    end else begin
      error($sformatf("%s: request type %0h mask %h", what, request_log[index].type_code,
                      request_log[index].mask));
    end
  end

  // A write after the forward must ask for the word once, and not before it
  if ((access == 2 || access == 3) && want_type >= 0) begin
    if (found != (carried_old ? 1 : 0)) begin
      error($sformatf("%s: %0d requests for word 6, answer carried the %s value", what, found,
                      carried_old ? "old" : "new"));
    end
  end else if (found > 1) begin
    error($sformatf("%s: %0d owning reads of the word", what, found));
  end
endtask

// Owned lines take one forward each, with an access swept around it
task automatic test_pipeline_forward(int kind);
  word_t values[16];
  int    word = forward_word(kind);
  int    requester = forward_requester(kind);
  int    runs = FORWARD_ACCESSES * (FORWARD_LAST - FORWARD_FIRST + 1);
  int    run = 0;
  for (int index = 0; index < 16; index++) values[index] = 0;
  $display("case: %s meeting an access", forward_name(kind));
  fresh_start(OWNING_READS);
  latency_max = 1;

  // Own every line of the sweep by owning reads
  for (int index = 0; index < runs; index++) begin
    load(pipe_line(index, 0), 1);
    if (index % 8 == 7) drain("owning reads", PIPE_BOUND);
  end
  drain("owning reads", PIPE_BOUND);

  for (int access = 0; access < FORWARD_ACCESSES; access++) begin
    int    start_errors = errors;
    string name = $sformatf("%s meeting a %s", forward_name(kind),
                            forward_access_name(access, word));
    for (int delay = FORWARD_FIRST; delay <= FORWARD_LAST; delay++) begin
      longint      line = pipe_line(run, 0);
      longint      key = word_key(line, 6);
      int          first = request_log.size();
      int          answers_first = answer_log.size();
      logic [15:0] mask = (kind == `BBL_FWD_INV) ? 16'hFFFF : (16'(1) << word);
      word_t       old_value;
      word_t       new_value;
      bit          carried_old = 1'b0;
      string       what = $sformatf("%s, delay %0d", name, delay);
      run++;
      if (acc_owned_mask(line) != 16'hFFFF) error($sformatf("%s: line not owned", what));
      old_value = acc_latest(key);
      watched_key = key;
      watched.delete();
      if (kind == `BBL_FWD_WTFWD) values[word] = fresh_value();

      // Send the forward and issue the access in the swept order
      arm_probes(line, line, kind);
      if (delay < 0) begin
        forward_access(access, line, word);
        wait_cycles(-delay);
        void'(forward(kind, line, mask, requester, values));
      end else begin
        void'(forward(kind, line, mask, requester, values));
        wait_cycles(delay);
        forward_access(access, line, word);
      end
      if (kind == `BBL_FWD_WTFWD) begin
        ext_write(word_key(line, word), values[word]);
        set_home(word_key(line, word), values[word]);
      end
      if (access == 2 || access == 4) pipe_release();
      wait_records(what, PIPE_BOUND);
      drain(what, PIPE_BOUND);
      note_offset(probe_fwd_at, what);
      new_value = acc_latest(key);

      // Every word was owned when the forward came, so none is refused
      for (int index = answers_first; index < answer_log.size(); index++) begin
        if (answer_log[index].type_code == `BBL_RSP_NACK) begin
          error($sformatf("%s: owned words %h refused", what, answer_log[index].mask));
        end
      end

      // Answers that carry word 6 hold its value before or after the access
      for (int index = watched.size() - 1; index >= 0; index--) begin
        if (!data_type(watched[index].type_code)) watched.delete(index);
      end
      foreach (watched[index]) begin
        if (watched[index].value != old_value && watched[index].value != new_value) begin
          error($sformatf("%s: answer %0h carries word 6 = %08h, expected %08h or %08h", what,
                          watched[index].type_code, watched[index].value, old_value, new_value));
        end
        if (index > 0 && watched[index].value != watched[0].value) begin
          error($sformatf("%s: two answers carry different values of word 6", what));
        end
        if (watched[index].value == old_value && old_value != new_value) carried_old = 1'b1;
      end
      watched_key = -1;
      check_forward_requests(what, kind, access, line, first, carried_old);

      // Read the words back and find the last writes where they live
      read_back(line, 6, what);
      read_back(line, 8, what);
      if (word != 6) read_back(line, word, what);
    end
    show_offsets(name);
    report(name, start_errors);
  end
endtask

// ---------------------------------------------------------------------
// CTRL.FLUSH meeting an access

function automatic string flush_access_name(int access);
  case (access)
    0: return "load";
    1: return "store";
    default: return "AMO";
  endcase
endfunction

task automatic flush_access(int access, longint line);
  case (access)
    0: pipe_issue(DP_LOAD, line, 6, 0);
    1: pipe_issue(DP_STORE, line, 6, 0);
    default: pipe_issue(DP_AMO, line, 6, 0);
  endcase
endtask

task automatic wait_flush(string what);
  logic [31:0] value = 32'h0000_0100;
  logic        slverr;
  longint      start = cycle;
  while (value[8] && cycle - start < PIPE_BOUND * 2) apb_read(`BBL_ACC_REG_CTRL, value, slverr);
  if (value[8]) error($sformatf("%s: FLUSH still running after %0d cycles", what, PIPE_BOUND * 2));
endtask

// A line owned by an owning read is flushed while a load, store or AMO on
// word 6 arrives at a swept distance from the CTRL write
task automatic test_pipeline_flush();
  int run = 0;
  $display("case: CTRL.FLUSH meeting an access");
  fresh_start(OWNING_READS);
  latency_max = 1;
  for (int access = 0; access < 3; access++) begin
    int    start_errors = errors;
    string name = $sformatf("%s meeting CTRL.FLUSH of its owned line", flush_access_name(access));
    for (int delay = FLUSH_FIRST; delay <= FLUSH_LAST; delay++) begin
      longint line = pipe_line(run, 0);
      longint key = word_key(line, 6);
      int     first;
      int     write_backs = 0;
      int     refetches = 0;
      word_t  old_value;
      word_t  new_value;
      word_t  written;
      string  what = $sformatf("%s, delay %0d", name, delay);
      run++;
      load(line, 1);
      drain(what, PIPE_BOUND);
      if (acc_owned_mask(line) != 16'hFFFF) error($sformatf("%s: line not owned", what));
      first = request_log.size();
      old_value = acc_latest(key);

      // Start the flush and the access in the swept order
      arm_probes(line, line, -1);
      if (delay < 0) begin
        flush_access(access, line);
        wait_cycles(-delay);
        apb_write(`BBL_ACC_REG_CTRL, 32'h0000_0108);
      end else begin
        fork
          apb_write(`BBL_ACC_REG_CTRL, 32'h0000_0108);
          begin
            wait_cycles(delay);
            flush_access(access, line);
          end
        join
      end
      wait_flush(what);
      drain(what, PIPE_BOUND);
      note_offset(probe_apb_at, what);
      new_value = acc_latest(key);
      written = home_val[key];
      pipe_release();
      drain(what, PIPE_BOUND);

      // One ReqWB of the whole line, carrying word 6 before or after the access
      for (int index = first; index < request_log.size(); index++) begin
        logged_t entry = request_log[index];
        if (entry.line != line) continue;
        if (entry.type_code == `BBL_REQ_WB) begin
          write_backs++;
          if (entry.mask != 16'hFFFF) error($sformatf("%s: ReqWB mask %h", what, entry.mask));
        end else if (entry.mask == 16'h0040 &&
                     ((access == 1 && entry.type_code == `BBL_REQ_O) ||
                      (access == 2 && entry.type_code == `BBL_REQ_ODATA))) begin
          refetches++;
        end else begin
          error($sformatf("%s: request type %0h mask %h", what, entry.type_code, entry.mask));
        end
      end
      if (write_backs != 1) error($sformatf("%s: %0d ReqWB, expected 1", what, write_backs));
      if (written != old_value && written != new_value) begin
        error($sformatf("%s: ReqWB wrote word 6 = %08h, expected %08h or %08h", what, written,
                        old_value, new_value));
      end
      if (refetches != ((written == old_value && old_value != new_value) ? 1 : 0)) begin
        error($sformatf("%s: %0d ownership requests after a ReqWB of the %s value", what,
                        refetches, (written == new_value) ? "new" : "old"));
      end
      read_back(line, 6, what);
    end
    show_offsets(name);
    report(name, start_errors);
  end
endtask

// ---------------------------------------------------------------------
// Eviction of an owned line meeting an access to it

function automatic string evict_access_name(int access);
  case (access)
    0: return "load";
    1: return "store";
    default: return "AMO";
  endcase
endfunction

// L0 to L3 of set s are owned, L4 fills and evicts one of them. With
// hold_ack the FwdWBAck of L0 is let go at a swept distance from an access
// to L0, otherwise the grant of L4 is.
task automatic test_pipeline_eviction(int access, bit hold_ack);
  int    start_errors = errors;
  string around = "the fill that evicts it";
  string name;
  int    sets = EVICT_LAST - EVICT_FIRST + 1;
  if (hold_ack) around = "its FwdWBAck";
  name = $sformatf("%s of an evicted line around %s", evict_access_name(access), around);
  $display("case: %s", name);
  fresh_start(OWNING_READS);
  latency_max = 1;

  // Fill ways 0 to 3 of each set in order
  for (int which = 0; which < 4; which++) begin
    for (int set = 0; set < sets; set++) load(evict_line(set, which), 1);
    drain("fill of the sets", PIPE_BOUND);
  end

  for (int set = 0; set < sets; set++) begin
    int          delay = EVICT_FIRST + set;
    longint      victim = evict_line(set, 0);
    longint      filler = evict_line(set, 4);
    longint      key = word_key(victim, 6);
    int          first = request_log.size();
    int          write_backs = 0;
    int          refetches = 0;
    int          victim_at = -1;
    longint      start = cycle;
    logic [15:0] refetch_mask = (access == 0) ? 16'hFFFF : 16'h0040;
    int          refetch_type = (access == 0) ? `BBL_REQ_ODATA :
        (access == 1) ? `BBL_REQ_O : `BBL_REQ_ODATA;
    string       evicted = "";
    string       what = $sformatf("%s, delay %0d", name, delay);

    // Start the fill of L4, holding its grant or the FwdWBAck
    if (hold_ack) wback_hold = 1'b1;
    else hold_grant_line[filler] = 1'b1;
    load(filler, 1);
    if (hold_ack) begin
      while (wback_held.size() == 0 && cycle - start < PIPE_BOUND) @(posedge clk);
      if (wback_held.size() == 0) error($sformatf("%s: no write-back to hold", what));
      if (count_requests(`BBL_REQ_WB, victim, start) != 1) begin
        error($sformatf("%s: the fill did not evict L0, the line the pseudo-LRU names", what));
      end
    end else begin
      while (!line_held(filler) && cycle - start < PIPE_BOUND) @(posedge clk);
      if (!line_held(filler)) error($sformatf("%s: no request for L4", what));
    end

    // Let it go and access L0 in the swept order
    arm_probes(hold_ack ? victim : filler, victim, `BBL_FWD_WB_ACK);
    if (delay < 0) begin
      flush_access(access, victim);
      wait_cycles(-delay);
      if (hold_ack) release_all_acks();
      else release_line(filler);
    end else begin
      if (hold_ack) release_all_acks();
      else release_line(filler);
      wait_cycles(delay);
      flush_access(access, victim);
    end
    wback_hold = 1'b0;
    if (access == 1) pipe_release();
    drain(what, PIPE_BOUND);
    settle_requests();
    note_offset(hold_ack ? probe_fwd_at : probe_rsp_at, what);

    // L0 is written back before it is asked for again, and each refill
    // of the full set evicts one more line
    for (int index = first; index < request_log.size(); index++) begin
      logged_t entry = request_log[index];
      if (entry.type_code == `BBL_REQ_WB) begin
        write_backs++;
        if (entry.mask != 16'hFFFF) error($sformatf("%s: ReqWB mask %h", what, entry.mask));
        evicted = {evicted, $sformatf(" %0h", entry.line)};
        if (entry.line == victim) victim_at = index;
      end else if (entry.line == victim && entry.type_code == refetch_type &&
                   entry.mask == refetch_mask) begin
        refetches++;
        if (victim_at < 0) error($sformatf("%s: L0 asked for before its ReqWB", what));
      end else if (!(entry.line == filler && entry.type_code == `BBL_REQ_ODATA &&
                     entry.mask == 16'hFFFF)) begin
        error($sformatf("%s: request type %0h line %0h mask %h", what, entry.type_code,
                        entry.line, entry.mask));
      end
    end
    if (refetches > 1) error($sformatf("%s: L0 asked for %0d times", what, refetches));
    if (refetches > 0 && victim_at < 0) error($sformatf("%s: L0 refetched unevicted", what));
    if (write_backs != 1 + refetches) begin
      error($sformatf("%s: %0d ReqWB for %0d fills of a full set", what, write_backs,
                      1 + refetches));
    end
    $display("  delay %0d: written back%s, L0 asked for again %0d times", delay, evicted,
             refetches);
    read_back(victim, 6, what);
  end
  show_offsets(name);
  report(name, start_errors);
endtask

// ---------------------------------------------------------------------
// Every sweep

task automatic test_pipeline();
  for (int state = STATE_ABSENT; state <= STATE_OWNED; state++) test_pipeline_pairs(state);
  test_pipeline_fill(DP_LOAD);
  test_pipeline_fill(DP_AMO);
  test_pipeline_forward(`BBL_FWD_INV);
  test_pipeline_forward(`BBL_FWD_REQ_V);
  test_pipeline_forward(`BBL_FWD_REQ_S);
  test_pipeline_forward(`BBL_FWD_REQ_O);
  test_pipeline_forward(`BBL_FWD_REQ_ODATA);
  test_pipeline_forward(`BBL_FWD_RVK_O);
  test_pipeline_forward(`BBL_FWD_WTFWD);
  test_pipeline_flush();
  for (int access = 0; access < 3; access++) begin
    test_pipeline_eviction(access, 1'b0);
    test_pipeline_eviction(access, 1'b1);
  end
endtask
