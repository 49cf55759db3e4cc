// Held-way limit of a cache set

localparam logic [31:0] HELD_CONFIG = 32'h0000_0901;
localparam int HELD_BOUND = 2000;
localparam int HELD_QUIET = 32;
localparam int HELD_SETTLE = 400;
localparam int MISS_AMO_FIRST = 0;
localparam int MISS_LOADS_FIRST = 1;
localparam int MISS_WRITE_OUT_FIRST = 2;
localparam int MISS_LOADS_BEFORE_WRITE_OUT = 3;

// L0 to L3 take the four ways of set 23, and L4 is the line of the unpinned miss
longint set_line[5];

typedef struct {
  int     type_code;
  int     dst;
  word_t  value;
  longint at;
} word_answer_t;

longint       watched_key = -1;
word_answer_t watched          [$];

// Record every answer of the cache that carries the watched word. Sample at
// the falling edge, so that a flit is recorded before the home model takes it.
always @(negedge clk) begin
  if (!rst && m_rsp_valid && watched_key >= 0) begin
    int word = int'(watched_key % 16);
    if (longint'(m_rsp_flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB]) == watched_key / 16 &&
        m_rsp_flit[`BBL_HDR_MASK_LSB+word] && m_rsp_flit[`BBL_HDR_HALF_BIT] == (word >= 8)) begin
      word_answer_t entry;
      entry.type_code = field(m_rsp_flit, `BBL_HDR_TYPE_LSB, `BBL_HDR_TYPE_MSB);
      entry.dst = field(m_rsp_flit, `BBL_HDR_DST_LSB, `BBL_HDR_DST_MSB);
      entry.value = m_rsp_flit[`BBL_FLIT_DATA_LSB+32*(word%8)+:32];
      entry.at = cycle;
      watched.push_back(entry);
    end
  end
end

function automatic void name_held_lines();
  set_line[0] = 34'h0_6817;
  set_line[1] = 34'h0_7017;
  set_line[2] = 34'h0_7817;
  set_line[3] = 34'h0_8017;
  set_line[4] = 34'h0_8817;
endfunction

// Lines of sets 1 to 8 that fill the write-coalescing buffer
function automatic longint buffer_line(int index);
  return 34'h0_9000 + 64 * index + index + 1;
endfunction

function automatic string message_name(int type_code);
  case (type_code)
    `BBL_FWD_RVK_O: return "FwdRvkO";
    `BBL_FWD_REQ_S: return "FwdReqS";
    `BBL_FWD_REQ_ODATA: return "FwdReqOdata";
    `BBL_RSP_RVK_O: return "RspRvkO";
    `BBL_RSP_S: return "RspS";
    `BBL_RSP_ODATA: return "RspOdata";
    default: return $sformatf("type %0h", type_code);
  endcase
endfunction

// First entry of the request log that a case looks at
int log_first = 0;

// Requests of one type and line in the log from log_first on, so that checks
// made in every cycle do not scan the log of earlier cases
function automatic int recent_requests(int type_code, longint line);
  int count = 0;
  for (int index = log_first; index < request_log.size(); index++) begin
    if (request_log[index].type_code == type_code && request_log[index].line == line) count++;
  end
  return count;
endfunction

// Lines of L0 to L3 that sent ReqV since log_first
function automatic int set_misses();
  int count = 0;
  for (int index = 0; index < 4; index++) begin
    if (recent_requests(`BBL_REQ_V, set_line[index]) > 0) count++;
  end
  return count;
endfunction

// Misses of L0 to L3 whose answers the home still holds
function automatic int held_misses();
  int count = 0;
  for (int index = 0; index < 4; index++) begin
    if (line_held(set_line[index])) count++;
  end
  return count;
endfunction

function automatic int answers_since(longint since);
  int count = 0;
  foreach (answer_log[index]) begin
    if (answer_log[index].at >= since) count++;
  end
  return count;
endfunction

function automatic longint quiet_cycles();
  if (requests.size() > 0) return 0;
  if (request_log.size() == 0) return cycle;
  return cycle - request_log[$].at;
endfunction

// Value of a word in the held response of a line
function automatic word_t held_value(longint line, int word);
  foreach (held_grants[index]) begin
    flit_t flit = held_grants[index].flit;
    if (longint'(flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB]) == line &&
        flit[`BBL_HDR_MASK_LSB+word] && flit[`BBL_HDR_HALF_BIT] == (word >= 8)) begin
      return flit[`BBL_FLIT_DATA_LSB+32*(word%8)+:32];
    end
  end
  return 0;
endfunction

// Give up a case whose cache stopped answering
function automatic void abandon_case();
  dp_program.delete();
  expected.delete();
  for (int id = 0; id < RECORDS; id++) records[id].active = 1'b0;
  watched_key = -1;
endfunction

task automatic fill_set_23(longint since);
  for (int index = 0; index < 4; index++) begin
    load(set_line[index], 5);
    drain("fill of set 23", HELD_BOUND);
  end
  for (int index = 0; index < 4; index++) begin
    int          sent = count_requests(`BBL_REQ_V, set_line[index], since);
    logic [15:0] mask = request_mask(`BBL_REQ_V, set_line[index], since);
    if (sent != 1 || mask != 16'hFFFF) begin
      error($sformatf("fill of line %0h sent %0d ReqV, mask %h", set_line[index], sent, mask));
    end
  end

  // Acquire, so that every word of the four lines is stale in its way
  fence(2'b11, 2'b11);
  drain("acquire", HELD_BOUND);
  if (count_requests(-1, -1, since) != 4) error("acquire sent a request");
endtask

task automatic load_set_23();
  for (int index = 0; index < 4; index++) load(set_line[index], 5);
endtask

// Check every request of the set and of the buffer since the pinning loads
task automatic check_held_requests(longint since, int own_type, bit buffer_lines);
  int set_count[4];
  int own_count = 0;
  int next_entry = 1;
  for (int index = 0; index < 4; index++) set_count[index] = 0;
  foreach (request_log[index]) begin
    logged_t entry = request_log[index];
    bit known = 1'b0;
    longint next_line = buffer_line(next_entry);
    if (entry.at < since) continue;
    for (int slot = 0; slot < 4; slot++) begin
      if (entry.type_code == `BBL_REQ_V && entry.line == set_line[slot]) begin
        known = 1'b1;
        set_count[slot]++;
        if (entry.mask != 16'hFFFF)
          error($sformatf("ReqV of line %0h mask %h", entry.line, entry.mask));
      end
    end
    if (entry.type_code == own_type && entry.line == set_line[4]) begin
      known = 1'b1;
      own_count++;
      if (entry.mask != 16'h4000) error($sformatf("ownership request of L4 mask %h", entry.mask));
    end

    // Further tries of the waiting store write out entries 1 to 7 in turn
    if (buffer_lines && next_entry < 8 && entry.type_code == `BBL_REQ_O && entry.line == next_line)
    begin
      known = 1'b1;
      next_entry++;
      if (entry.mask != 16'h0001)
        error($sformatf("ReqO of line %0h mask %h", entry.line, entry.mask));
    end
    if (!known) begin
      error($sformatf(
            "unexpected request type %0h line %0h mask %h", entry.type_code, entry.line, entry.mask
            ));
    end
  end
  for (int slot = 0; slot < 4; slot++) begin
    if (set_count[slot] != 1) begin
      error($sformatf("line %0h sent %0d ReqV, expected 1", set_line[slot], set_count[slot]));
    end
  end
  if (own_count != 1) error($sformatf("L4 sent %0d ownership requests, expected 1", own_count));
  if (buffer_lines) begin
    $display("  entries after L4 written out by the waiting store: %0d", next_entry - 1);
  end
endtask

// Check the answers that carry word 14 of L4
task automatic check_forward_answers(int kind, int requester, word_t want, longint since);
  int types [$];
  int dsts  [$];
  int found;
  case (kind)
    `BBL_FWD_RVK_O: begin
      types.push_back(`BBL_RSP_RVK_O);
      dsts.push_back(home_node(set_line[4]));
    end
    `BBL_FWD_REQ_ODATA: begin
      types.push_back(`BBL_RSP_ODATA);
      dsts.push_back(requester);
    end
    default: begin
      types.push_back(`BBL_RSP_S);
      dsts.push_back(requester);
      types.push_back(`BBL_RSP_RVK_O);
      dsts.push_back(home_node(set_line[4]));
    end
  endcase
  if (answers_since(since) != types.size()) begin
    error($sformatf(
          "%0d answer flits from the cache, expected %0d", answers_since(since), types.size()));
  end
  if (watched.size() != types.size()) begin
    error($sformatf("%0d answers carry word 14, expected %0d", watched.size(), types.size()));
  end
  foreach (types[expect_index]) begin
    string answer_name = message_name(types[expect_index]);
    int    dst = dsts[expect_index];
    found = 0;
    foreach (watched[index]) begin
      if (watched[index].type_code == types[expect_index] && watched[index].dst == dst) begin
        found++;
        $display("  %s to node %0d carries word 14 = %08h", answer_name, dst, watched[index].value);
        if (watched[index].value != want) begin
          error($sformatf(
                "%s carries word 14 = %08h, expected %08h", answer_name, watched[index].value, want
                ));
        end
      end
    end
    if (found != 1) error($sformatf("%0d %s to node %0d, expected 1", found, answer_name, dst));
  end
endtask

// An owner forward deferred on a miss that holds no way, while the loads of
// L0 to L3 hold the other ways and the home answers them only after the forward
task automatic test_held_ways(int kind, int order, bit forward_first);
  int     start_errors = errors;
  word_t  none                           [16];
  bit     write_out;
  bit     loads_first;
  int     own_type;
  int     requester;
  longint key;
  longint start;
  longint pin_since;
  longint phase;
  longint forward_at;
  longint since;
  word_t  grant_value = 0;
  word_t  want;
  int     id;
  int     misses;
  int     held;
  bit     own_seen = 1'b0;
  bit     released = 1'b0;
  string  name;
  string  kind_name = message_name(kind);
  string  miss_name = "an atomic on L4";
  string  order_name = "before";
  string  own_name = "ReqOdata";
  for (int word = 0; word < 16; word++) none[word] = 0;
  write_out = (order == MISS_WRITE_OUT_FIRST || order == MISS_LOADS_BEFORE_WRITE_OUT);
  loads_first = (order == MISS_LOADS_FIRST || order == MISS_LOADS_BEFORE_WRITE_OUT);
  own_type = write_out ? `BBL_REQ_O : `BBL_REQ_ODATA;
  requester = AGENT;
  if (kind == `BBL_FWD_REQ_S) requester = 1;
  if (kind == `BBL_FWD_REQ_ODATA) requester = 13;
  if (write_out) begin
    miss_name = "a write-out of L4";
    own_name  = "ReqO";
  end
  if (loads_first) order_name = "after";
  name = $sformatf("%s deferred on %s %s the loads", kind_name, miss_name, order_name);
  if (forward_first) name = {name, ", forward before the grant"};
  $display("case: %s", name);
  name_held_lines();
  key = word_key(set_line[4], 14);
  fresh_start(HELD_CONFIG);
  watched.delete();
  start = cycle;

  // Fill ways 0 to 3, then leave the lines stale
  fill_set_23(start);

  // Fill the buffer with the store to L4 word 14 in entry 0 and seven more lines
  if (write_out) begin
    since = cycle;
    store(set_line[4], 14);
    for (int index = 1; index < 8; index++) store(buffer_line(index), 0);
    drain("buffered stores", HELD_BOUND);
    if (count_requests(-1, -1, since) != 0) error("stores left the buffer before a write-out");
  end

  // Hold every answer of the five lines, then start the misses
  for (int index = 0; index < 5; index++) hold_grant_line[set_line[index]] = 1'b1;
  watched_key = key;
  pin_since   = cycle;
  log_first   = request_log.size();
  case (order)
    MISS_AMO_FIRST: begin
      amo(set_line[4], 14, `BBL_AMO_ADD, 32'd1, 1'b0, 1'b0);
      load_set_23();
    end
    MISS_LOADS_FIRST: begin
      load_set_23();
      amo(set_line[4], 14, `BBL_AMO_ADD, 32'd1, 1'b0, 1'b0);
    end
    MISS_WRITE_OUT_FIRST: begin
      store(buffer_line(8), 0);
      load_set_23();
    end
    default: begin
      load_set_23();
      store(buffer_line(8), 0);
    end
  endcase

  // Wait until the misses that may start have started. Three ways are held at
  // most, so a fourth miss of set 23 sends nothing while three answers are held.
  phase = cycle;
  while (cycle - phase < HELD_SETTLE) begin
    @(posedge clk);
    misses = set_misses();
    held   = held_misses();
    if (!own_seen && recent_requests(own_type, set_line[4]) > 0) begin
      own_seen = 1'b1;
      $display("  %s of L4 sent %0d cycles after the misses were queued, %0d ReqV of set 23 held",
               own_name, cycle - pin_since, held);
      if (held >= 3)
        error($sformatf("L4 started a miss while %0d misses of set 23 held ways", held));
    end
    if (loads_first && own_seen) break;

    // The unpinned miss went first, so three loads hold ways and the fourth waits
    if (!loads_first && own_seen && misses >= 3 && quiet_cycles() >= HELD_QUIET) break;

    // The loads went first, so the fourth load and the miss of L4 wait for an install
    if (loads_first && !released && misses >= 3 && quiet_cycles() >= 100) begin
      $display("  %0d ReqV of set 23 held and no other request after %0d cycles, answering them",
               misses, cycle - pin_since);
      if (misses != 3) error($sformatf("%0d misses of set 23 sent with answers held", misses));
      for (int index = 0; index < 4; index++) release_line(set_line[index], 1'b1);
      released = 1'b1;
      phase = cycle;
    end
  end
  misses = set_misses();
  $display("  misses started: %0d ReqV of set 23, %0d %s of L4", misses, count_requests(
           own_type, set_line[4], pin_since), own_name);
  if (!own_seen) begin
    error($sformatf("no %s of L4 within %0d cycles", own_name, HELD_SETTLE));
    abandon_case();
    report(name, start_errors);
    return;
  end
  if (!loads_first && misses != 3) begin
    error($sformatf("%0d misses of set 23 sent with answers held, expected 3", misses));
  end

  // Send the grant and the forward, in the order the case asks for
  if (!write_out) begin
    grant_value = held_value(set_line[4], 14);
    if (grant_value != acc_hist[key][0]) error("RspOdata does not carry the home value");
  end
  since = cycle;
  if (forward_first) begin
    id = forward(kind, set_line[4], 16'h4000, requester, none);
    forward_at = cycle;
    wait_cycles(40);
    if (answers_since(since) != 0) error("forward answered before its grant");
    release_line(set_line[4]);
  end else begin
    release_line(set_line[4]);
    wait_cycles(8);
    id = forward(kind, set_line[4], 16'h4000, requester, none);
    forward_at = cycle;
  end

  // The forward must be answered while the home still holds every ReqV answer
  while (records[id].active && cycle - forward_at < HELD_BOUND) @(posedge clk);
  held = held_misses();
  if (records[id].active) begin
    dump_state();
    error($sformatf(
          "%s of L4 word 14 not answered within %0d cycles, %0d ReqV answers held",
          kind_name,
          HELD_BOUND,
          held
          ));
    abandon_case();
    report(name, start_errors);
    return;
  end
  $display("  %s answered %0d cycles after it was sent, %0d ReqV answers held", kind_name,
           cycle - forward_at, held);

  // Answer every held ReqV, and later ones as they come
  for (int index = 0; index < 4; index++) release_line(set_line[index]);
  drain(name, HELD_BOUND);
  $display("  every request completed %0d cycles after the forward", cycle - forward_at);

  // Follow word 14, which holds the atomic result or the stored value
  want = write_out ? acc_latest(key) : grant_value + 32'd1;
  if (acc_latest(key) != want) error("model value of word 14 differs from the expected one");
  check_forward_answers(kind, requester, want, start);
  check_held_requests(pin_since, own_type, write_out);
  watched_key = -1;

  // Read word 14 back, which stays valid after FwdRvkO and FwdReqS
  since = cycle;
  load(set_line[4], 14);
  drain("word 14 read back", HELD_BOUND);
  if (kind != `BBL_FWD_REQ_ODATA && count_requests(-1, set_line[4], since) != 0) begin
    error("word 14 not kept valid after the forward");
  end
  report(name, start_errors);
endtask

// A fourth miss of a set with three held ways waits for an install, and a
// miss of another set does not
task automatic test_held_way_limit();
  int     start_errors = errors;
  longint other = 34'h0_6818;
  longint start;
  longint pin_since;
  longint released_at;
  longint fourth = -1;
  int     misses = 0;
  int     other_sent = 0;
  int     sent;
  string  name = "fourth miss of a set with three held ways waits for an install";
  $display("case: %s", name);
  name_held_lines();
  fresh_start(HELD_CONFIG);
  start = cycle;
  fill_set_23(start);

  // Three loads hold ways, a load of set 24 follows, then a fourth load of set 23
  for (int index = 0; index < 4; index++) hold_grant_line[set_line[index]] = 1'b1;
  pin_since = cycle;
  log_first = request_log.size();
  for (int index = 0; index < 3; index++) load(set_line[index], 5);
  load(other, 5);
  load(set_line[3], 5);
  while ((misses < 3 || other_sent == 0) && cycle - pin_since < HELD_SETTLE) begin
    @(posedge clk);
    misses = set_misses();
    other_sent = recent_requests(`BBL_REQ_V, other);
  end

  // Let the miss of set 24 install, then look for a fourth request of set 23
  wait_cycles(HELD_SETTLE / 2);
  misses = set_misses();
  other_sent = count_requests(`BBL_REQ_V, other, pin_since);
  $display("  after %0d cycles: %0d ReqV of set 23, %0d ReqV of set 24", cycle - pin_since, misses,
           other_sent);
  if (other_sent != 1) error("miss of set 24 did not go ahead");
  if (misses != 3)
    error($sformatf("%0d misses of set 23 sent with answers held, expected 3", misses));
  for (int index = 0; index < 4; index++) begin
    if (count_requests(`BBL_REQ_V, set_line[index], pin_since) == 0) fourth = set_line[index];
  end

  // Answer one held miss, after which the fourth must be sent
  for (int index = 0; index < 4; index++) begin
    if (line_held(set_line[index])) begin
      $display("  answering the ReqV of line %0h", set_line[index]);
      release_line(set_line[index]);
      break;
    end
  end
  released_at = cycle;
  if (fourth >= 0) begin
    sent = 0;
    while (sent == 0 && cycle - released_at < HELD_BOUND) begin
      @(posedge clk);
      sent = recent_requests(`BBL_REQ_V, fourth);
    end
    if (sent == 0)
      error($sformatf("fourth miss not sent within %0d cycles of an answer", HELD_BOUND));
    else begin
      $display("  fourth miss (line %0h) sent %0d cycles after the answer", fourth,
               cycle - released_at);
      if (request_mask(`BBL_REQ_V, fourth, pin_since) != 16'hFFFF) begin
        error("fourth miss did not ask for every word");
      end
    end
  end

  // Answer the rest and check the completions and requests
  for (int index = 0; index < 4; index++) release_line(set_line[index]);
  drain(name, HELD_BOUND);
  for (int index = 0; index < 4; index++) begin
    sent = count_requests(`BBL_REQ_V, set_line[index], pin_since);
    if (sent != 1) error($sformatf("line %0h sent %0d ReqV, expected 1", set_line[index], sent));
  end
  sent = count_requests(-1, -1, pin_since);
  if (sent != 5) error($sformatf("%0d requests for five misses", sent));
  report(name, start_errors);
endtask
