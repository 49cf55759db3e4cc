// Transaction-level reference model

`include "bbl_defs.vh"

package bbl_ref_pkg;

  import bbl_tb_pkg::*;

  // Word value history
  typedef struct {
    logic [31:0] committed;
    bit          written;
    int          writer;
    logic [31:0] pending;
    bit          counter;
    int          counter_adds;
    string       history;
  } word_t;

  word_t words[waddr_t];
  bit touched[waddr_t];
  logic [31:0] counter_olds[waddr_t][$];
  int phase = 0;

  // Ownership as seen at the agents' ports
  int owner[waddr_t];

  // Outstanding requests, keyed by agent and txn
  typedef struct {
    int         agent;
    logic [4:0] mtype;
    laddr_t     addr;
    mask_t      mask;
    mask_t      covered;
    longint     start;
    bit         reported;
  } track_t;

  track_t tracks[int];
  int retired_count = 0;
  longint retire_max_latency = 0;

  // Latency at the slice ports
  bit lat_enable = 0;
  longint lat_start[int];
  int lat_samples[$];
  longint slice_req_count[SLICES];
  longint slice_rsp_flits[SLICES];
  longint class_req_count[SLICES][3];

  // Coverage of message types and races
  int sent_count[AGENTS][32];
  int got_count[AGENTS][32];
  int wb_race_count = 0;
  int nack_count = 0;

  // Per-class counters of each slice as the model counts them
  longint class_events[SLICES][3][`BBL_CNT_EVENTS];
  bit poison_held[2*SLICES];

  // Every value stored while the log is on, with its phase
  typedef struct {
    int          phase;
    logic [31:0] value;
  } stored_t;

  bit store_log_on = 0;
  stored_t store_log[waddr_t][$];

  // Last value released to the home for each word while the log is on: write-throughs
  // acknowledged by the home, write-backs acknowledged with FwdWBAck and revoked words
  logic [31:0] released[waddr_t];
  line_t write_data[int];
  mask_t write_back_owned[int];

  function automatic void release_words(laddr_t line, mask_t words, line_t data);
    for (int w = 0; w < 16; w++) if (words[w]) released[{line, 4'(w)}] = data[w*32+:32];
  endfunction

  function automatic int track_key(int agent, logic [4:0] txn);
    return agent * 32 + int'(txn);
  endfunction

  // Word state
  function automatic void touch(waddr_t waddr);
    if (!words.exists(waddr)) begin
      word_t fresh;
      fresh.committed = init_word(waddr[37:4], int'(waddr[3:0]));
      fresh.written = 0;
      fresh.writer = -1;
      fresh.pending = '0;
      fresh.counter = 0;
      fresh.counter_adds = 0;
      fresh.history = $sformatf("init %h", fresh.committed);
      words[waddr] = fresh;
    end
    touched[waddr] = 1;
  endfunction

  function automatic string word_text(waddr_t waddr);
    touch(waddr);
    return $sformatf(
        "word %h (line %h word %0d) history: %s",
        {
          waddr, 2'b00
        },
        waddr[37:4],
        waddr[3:0],
        words[waddr].history
    );
  endfunction

  function automatic void add_history(waddr_t waddr, string text);
    string entries = words[waddr].history;
    if (entries.len() > 240)
      entries = {"... ", entries.substr(entries.len() - 200, entries.len() - 1)};
    words[waddr].history = {entries, "; ", text};
  endfunction

  function automatic void mark_counter(logic [39:0] addr);
    waddr_t waddr = waddr_of(addr);
    touch(waddr);
    words[waddr].counter = 1;
  endfunction

  // Value a load by this agent must return, in program order
  function automatic logic [31:0] expect_load(int agent, logic [39:0] addr);
    waddr_t waddr = waddr_of(addr);
    touch(waddr);
    if (words[waddr].counter && words[waddr].counter_adds != 0)
      fail($sformatf("program: agent %0d loads counter %h while it is counted", agent, addr));
    if (words[waddr].written && words[waddr].writer != agent)
      fail($sformatf(
           "program: agent %0d reads %h written by agent %0d in phase %0d",
           agent,
           addr,
           words[waddr].writer,
           phase
           ));
    if (words[waddr].written) return words[waddr].pending;
    return words[waddr].committed;
  endfunction

  function automatic void note_store(int agent, logic [39:0] addr, logic [31:0] value);
    waddr_t waddr = waddr_of(addr);
    touch(waddr);
    if (words[waddr].written && words[waddr].writer != agent)
      fail($sformatf(
           "program: agents %0d and %0d both write %h in phase %0d",
           agent,
           words[waddr].writer,
           addr,
           phase
           ));
    expect_poison.delete(waddr);
    if (store_log_on) store_log[waddr].push_back(stored_t'{phase, value});
    words[waddr].written = 1;
    words[waddr].writer  = agent;
    words[waddr].pending = value;
    add_history(waddr, $sformatf("p%0d a%0d %h", phase, agent, value));
  endfunction

  // Atomic on a word this agent alone writes; returns the expected old value
  function automatic logic [63:0] note_amo(int agent, logic [39:0] addr, logic [3:0] code,
                                           logic [63:0] operand, bit wide);
    logic [63:0] old_value;
    logic [63:0] new_value;
    old_value[31:0] = expect_load(agent, addr);
    old_value[63:32] = wide ? expect_load(agent, addr + 4) : 32'b0;
    if (amo_old_poisoned(addr, wide)) return old_value;
    new_value = amo_apply(code, old_value, operand, wide);
    note_store(agent, addr, new_value[31:0]);
    if (wide) note_store(agent, addr + 4, new_value[63:32]);
    return old_value;
  endfunction

  // Counter words take AMOADD 1 from any agent during a phase
  function automatic void note_count_issue(int agent, logic [39:0] addr);
    waddr_t waddr = waddr_of(addr);
    touch(waddr);
    if (!words[waddr].counter) fail($sformatf("program: %h is not a counter", addr));
    words[waddr].counter_adds++;
  endfunction

  function automatic void note_count_result(int agent, logic [39:0] addr, logic [31:0] old_value);
    counter_olds[waddr_of(addr)].push_back(old_value);
  endfunction

  // Words that must read back poisoned
  bit expect_poison[waddr_t];

  // Check that a load returned the predicted value
  function automatic void check_load(int agent, logic [39:0] addr, logic [31:0] expected,
                                     logic [31:0] seen, bit poisoned, string how);
    if (expect_poison.exists(waddr_of(addr))) begin
      if (poisoned) pass();
      else
        fail($sformatf(
             "agent %0d %s %h returned %h without poison; %s",
             agent,
             how,
             addr,
             seen,
             word_text(
                 waddr_of(addr)
             )
             ));
    end else if (poisoned) begin
      fail($sformatf(
           "agent %0d %s %h returned poison; expected %h; %s",
           agent,
           how,
           addr,
           expected,
           word_text(
               waddr_of(addr)
           )
           ));
    end else if (seen !== expected) begin
      fail($sformatf(
           "agent %0d %s %h returned %h, expected %h; %s",
           agent,
           how,
           addr,
           seen,
           expected,
           word_text(
               waddr_of(addr)
           )
           ));
    end else begin
      pass();
    end
  endfunction

  // Barrier: the released values become the committed ones
  function automatic void commit_phase();
    settle_atomics();
    foreach (words[waddr]) begin
      if (words[waddr].counter && words[waddr].counter_adds != 0) begin
        logic [31:0] olds[$];
        logic [31:0] base = words[waddr].committed;
        int adds = words[waddr].counter_adds;
        bit ok = 1;
        olds = counter_olds[waddr];
        olds.sort();
        if (olds.size() != adds) ok = 0;
        for (int i = 0; ok && i < olds.size(); i++) if (olds[i] - base != 32'(i)) ok = 0;
        if (!ok) begin
          string seen = "";
          foreach (olds[i]) seen = {seen, $sformatf(" %h", olds[i])};
          fail(
              $sformatf(
              "counter %h: %0d adds from %h returned old values%s", {waddr, 2'b00}, adds, base, seen
              ));
        end else begin
          pass();
        end
        words[waddr].committed = base + 32'(adds);
        add_history(waddr, $sformatf("p%0d count +%0d", phase, adds));
        words[waddr].counter_adds = 0;
        counter_olds[waddr].delete();
      end
      if (words[waddr].written) begin
        words[waddr].committed = words[waddr].pending;
        words[waddr].written   = 0;
      end
    end
    phase++;
  endfunction

  // After a reset of the LLC the model restarts from the memory contents
  function automatic void rebase_from_memory();
    foreach (words[waddr]) begin
      line_t data = ddr_read(waddr[37:4]);
      words[waddr].committed = data[waddr[3:0]*32+:32];
      words[waddr].written = 0;
      words[waddr].counter_adds = 0;
      add_history(waddr, $sformatf("reset, memory %h", words[waddr].committed));
    end
    counter_olds.delete();
    tracks.delete();
    owner.delete();
    lat_start.delete();
    for (int a = 0; a < AGENTS; a++) progress_forget(a);
  endfunction

  function automatic logic [31:0] committed_value(waddr_t waddr);
    touch(waddr);
    return words[waddr].committed;
  endfunction

  // Request tracking at the agent ports
  function automatic void track_open(int agent, logic [`BBL_HDR_W-1:0] bits);
    hdr_t hdr = unpack_hdr(bits);
    int key = track_key(agent, hdr.txn);
    track_t entry;
    if (tracks.exists(key)) begin
      fail($sformatf(
           "agent %0d reuses txn %0d while %s line %h is outstanding: %s",
           agent,
           hdr.txn,
           type_name(
               tracks[key].mtype
           ),
           tracks[key].addr,
           hdr_text(
               hdr
           )
           ));
      return;
    end
    entry.agent = agent;
    entry.mtype = hdr.mtype;
    entry.addr = hdr.addr;
    entry.mask = hdr.mask;
    entry.covered = '0;
    entry.start = cycle;
    entry.reported = 0;
    tracks[key] = entry;
    progress_open(key, hdr);
  endfunction

  int cpu_latency[$];

  function automatic void track_retire(int key);
    longint latency = cycle - tracks[key].start;
    progress_retire(key);
    if (tracks[key].agent < FIRST_CU && tracks[key].mtype != `BBL_REQ_WB)
      cpu_latency.push_back(int'(latency));
    if (latency > retire_max_latency) retire_max_latency = latency;
    retired_count++;
    tracks.delete(key);
  endfunction

  function automatic void track_answer(int agent, hdr_t hdr, mask_t words_seen);
    int key = track_key(agent, hdr.txn);
    if (!tracks.exists(key)) begin
      fail($sformatf("agent %0d gets %s with no request outstanding", agent, hdr_text(hdr)));
      return;
    end
    if (tracks[key].addr != hdr.addr) begin
      fail($sformatf("agent %0d gets %s for txn of line %h", agent, hdr_text(hdr), tracks[key].addr
           ));
      return;
    end
    if (hdr.mtype == `BBL_FWD_WB_ACK || hdr.mtype == `BBL_RSP_ERR) begin
      track_retire(key);
      return;
    end
    if ((words_seen & ~tracks[key].mask) != 0)
      fail($sformatf(
           "agent %0d gets %s with words outside its %s mask %h",
           agent,
           hdr_text(
               hdr
           ),
           type_name(
               tracks[key].mtype
           ),
           tracks[key].mask
           ));
    if ((words_seen & tracks[key].covered) != 0)
      fail($sformatf(
           "agent %0d gets words %h twice for %s line %h: %s",
           agent,
           words_seen & tracks[key].covered,
           type_name(
               tracks[key].mtype
           ),
           tracks[key].addr,
           hdr_text(
               hdr
           )
           ));
    if (hdr.mtype == `BBL_RSP_NACK) progress_nack(key, words_seen);
    tracks[key].covered |= words_seen;
    if ((tracks[key].covered & tracks[key].mask) == tracks[key].mask) track_retire(key);
  endfunction

  function automatic void watchdog();
    foreach (tracks[key]) begin
      if (!tracks[key].reported && cycle - tracks[key].start > knob_req_bound) begin
        tracks[key].reported = 1;
        fail($sformatf(
             "agent %0d %s line %h mask %h txn %0d not retired after %0d cycles (words in %h)",
             tracks[key].agent,
             type_name(
                 tracks[key].mtype
             ),
             tracks[key].addr,
             tracks[key].mask,
             key % 32,
             knob_req_bound,
             tracks[key].covered
             ));
      end
    end
  endfunction

  function automatic int outstanding(int agent);
    int count = 0;
    foreach (tracks[key]) if (tracks[key].agent == agent) count++;
    return count;
  endfunction

  // Ownership: gained when a grant reaches the agent, lost when the agent gives it away
  function automatic void own_gain(int agent, hdr_t hdr);
    mask_t gained = flit_words(hdr);
    if (!build_acc && (agent >= FIRST_CU || hdr.mask != 16'hFFFF))
      fail($sformatf("agent %0d gains words %h with ACC_EN 0, where only CPUs own whole lines: %s",
                     agent, hdr.mask, hdr_text(hdr)));
    for (int w = 0; w < 16; w++) begin
      if (!gained[w]) continue;
      begin
        waddr_t waddr = {hdr.addr, 4'(w)};
        if (owner.exists(waddr) && owner[waddr] != agent)
          fail($sformatf(
               "word %0d of line %h owned by agents %0d and %0d after %s",
               w,
               hdr.addr,
               owner[waddr],
               agent,
               hdr_text(
                   hdr
               )
               ));
        owner[waddr] = agent;
      end
    end
  endfunction

  function automatic void own_lose(int agent, hdr_t hdr, mask_t lost);
    for (int w = 0; w < 16; w++) begin
      if (!lost[w]) continue;
      begin
        waddr_t waddr = {hdr.addr, 4'(w)};
        if (owner.exists(waddr) && owner[waddr] == agent) owner.delete(waddr);
      end
    end
  endfunction

  function automatic int owner_of(waddr_t waddr);
    return owner.exists(waddr) ? owner[waddr] : -1;
  endfunction

  // NoC hooks: a flit accepted from a sender
  function automatic void on_inject(int plane, int port, logic [`BBL_REQ_FLIT_W-1:0] flit);
    hdr_t hdr = unpack_hdr(flit[`BBL_HDR_W-1:0]);
    int   agent = -1;
    if (plane == PLANE_REQ) agent = port;
    if (plane == PLANE_FWD && port >= SLICES) agent = port - SLICES;
    if (plane == PLANE_RSP && port >= 2 * SLICES) agent = port - 2 * SLICES;
    if (verbose) note($sformatf("inject p%0d port %0d %s", plane, port, hdr_text(hdr)));

    if (agent >= 0 && (hdr.half == 0 || hdr.mask[7:0] == 0)) sent_count[agent][hdr.mtype]++;

    // Keep the data of writes until the home acknowledges them
    if (plane == PLANE_REQ && store_log_on) begin
      int key = track_key(agent, hdr.txn);
      write_data[key] = flit[`BBL_REQ_DATA_LSB+:512];
      write_back_owned[key] = '0;
      for (int w = 0; w < 16; w++)
        if (hdr.mask[w] && owner_of({hdr.addr, 4'(w)}) == agent) write_back_owned[key][w] = 1'b1;
    end
    if (store_log_on && plane == PLANE_RSP && port < 2 * SLICES && hdr.mtype == `BBL_RSP_WT &&
        write_data.exists(track_key(int'(hdr.dst), hdr.txn)))
      release_words(hdr.addr, hdr.mask, write_data[track_key(int'(hdr.dst), hdr.txn)]);
    if (store_log_on && plane == PLANE_FWD && port < SLICES && hdr.mtype == `BBL_FWD_WB_ACK &&
        write_data.exists(track_key(int'(hdr.dst), hdr.txn)))
      release_words(hdr.addr, hdr.mask & write_back_owned[track_key(int'(hdr.dst), hdr.txn)],
                    write_data[track_key(int'(hdr.dst), hdr.txn)]);
    if (store_log_on && plane == PLANE_RSP && agent >= 0 && hdr.dst >= AGENTS &&
        hdr.mtype == `BBL_RSP_RVK_O) begin
      line_t data = '0;
      data[hdr.half*256+:256] = flit[`BBL_FLIT_DATA_LSB+:256];
      release_words(hdr.addr, flit_words(hdr), data);
    end

    // Requests and predicted forwards open a track
    if (plane == PLANE_REQ) begin
      track_open(agent, flit[`BBL_HDR_W-1:0]);
      if (hdr.mtype == `BBL_REQ_WB) own_lose(agent, hdr, hdr.mask);
    end
    if (plane == PLANE_FWD && agent >= 0 && (hdr.half == 0 || hdr.mask[7:0] == 0))
      track_open(agent, flit[`BBL_HDR_W-1:0]);

    if (plane == PLANE_FWD && agent >= 0) check_predicted_forward(agent, hdr);
    if (plane == PLANE_FWD && port < SLICES && hdr.mtype == `BBL_FWD_WTFWD && !build_pred)
      fail($sformatf("slice %0d sends FwdWTfwd with PRED_EN 0: %s", port, hdr_text(hdr)));
    if (plane == PLANE_RSP && agent >= 0 && hdr.mtype == `BBL_RSP_WT) check_forward_write(agent, hdr);

    // Owners give words away
    if (plane == PLANE_RSP && agent >= 0) begin
      case (hdr.mtype)
        `BBL_RSP_RVK_O, `BBL_RSP_O, `BBL_RSP_ODATA, `BBL_RSP_S:
        own_lose(agent, hdr, flit_words(hdr));
        default: ;
      endcase
    end

    // Forward messages of the home, by the class of the original requester
    if (plane == PLANE_FWD && port < SLICES && (hdr.half == 0 || hdr.mask[7:0] == 0)) begin
      count_event(port, map_class(int'(hdr.req)), `BBL_CNT_FORWARDS);
      home_message(track_key(int'(hdr.req), hdr.txn), hdr, 0);
    end

    // RspErr and response messages carrying a poisoned word, by the class of the receiver
    if (plane == PLANE_RSP && port < 2 * SLICES && hdr.dst < AGENTS) begin
      int cls = map_class(int'(hdr.dst));
      bit poisoned = flit[`BBL_FLIT_POISON_MSB:`BBL_FLIT_POISON_LSB] != 0;
      if (hdr.half == 0 || hdr.mask[7:0] == 0) home_message(track_key(int'(hdr.dst), hdr.txn), hdr, 1);
      if (hdr.mtype == `BBL_RSP_ERR) begin
        count_event(port / 2, cls, `BBL_CNT_ERRORS);
      end else if (has_data(hdr.mtype) && msg_flits(hdr) == 2 && hdr.half == 0) begin
        poison_held[port] = poisoned;
      end else if (has_data(hdr.mtype)) begin
        if (poisoned || poison_held[port]) count_event(port / 2, cls, `BBL_CNT_ERRORS);
        poison_held[port] = 0;
      end
    end

    // Acks and revoked data that the home waits for
    if (plane == PLANE_RSP && agent >= 0 && hdr.dst >= AGENTS &&
        (hdr.mtype == `BBL_RSP_INV_ACK || hdr.mtype == `BBL_RSP_RVK_O) &&
        (hdr.half == 0 || hdr.mask[7:0] == 0))
      home_answer(agent, hdr);

    // Latency at the slice response port
    if (plane == PLANE_RSP && agent < 0) begin
      int key = track_key(int'(hdr.req), hdr.txn);
      slice_rsp_flits[port/2]++;
      if (lat_start.exists(key) && (hdr.half == 1 || msg_flits(hdr) == 1)) begin
        lat_samples.push_back(int'(cycle - lat_start[key]));
        lat_start.delete(key);
      end
    end
  endfunction

  // NoC hooks: a flit handed to a receiver
  function automatic void on_deliver(int plane, int port, logic [`BBL_REQ_FLIT_W-1:0] flit);
    hdr_t hdr = unpack_hdr(flit[`BBL_HDR_W-1:0]);
    if (verbose) note($sformatf("deliver p%0d port %0d %s", plane, port, hdr_text(hdr)));
    if (plane == PLANE_REQ) begin
      slice_req_count[port]++;
      home_request(port, hdr);
      class_req_count[port][class_of(int'(hdr.src))]++;
      if (lat_enable) lat_start[track_key(int'(hdr.src), hdr.txn)] = cycle;
    end
    if (plane != PLANE_REQ && port < AGENTS && (hdr.half == 0 || hdr.mask[7:0] == 0))
      got_count[port][hdr.mtype]++;
    if (hdr.mtype == `BBL_RSP_NACK) nack_count++;

    // A forward that meets a write-back of the same line
    if (plane == PLANE_FWD && hdr.mtype != `BBL_FWD_WB_ACK && hdr.mtype != `BBL_FWD_INV) begin
      foreach (tracks[key])
      if (tracks[key].agent == port && tracks[key].mtype == `BBL_REQ_WB &&
            tracks[key].addr == hdr.addr && (tracks[key].mask & hdr.mask) != 0)
        wb_race_count++;
    end
    if (plane == PLANE_FWD && hdr.mtype == `BBL_FWD_WB_ACK) track_answer(port, hdr, hdr.mask);
    if (plane == PLANE_RSP && port < AGENTS) begin
      case (hdr.mtype)
        `BBL_RSP_V, `BBL_RSP_S, `BBL_RSP_O, `BBL_RSP_ODATA, `BBL_RSP_NACK, `BBL_RSP_WT,
        `BBL_RSP_WTDATA, `BBL_RSP_ERR:
        track_answer(port, hdr, flit_words(hdr));
        default: fail($sformatf("agent %0d gets unexpected %s", port, hdr_text(hdr)));
      endcase
      if (hdr.mtype == `BBL_RSP_O || hdr.mtype == `BBL_RSP_ODATA) own_gain(port, hdr);
    end
  endfunction

  // Per-class counters of the slices, counted from what the ports show

  // Register state the counters depend on, taken from APB writes
  logic [31:0] reg_class_map = `BBL_CLASS_MAP_RESET;
  logic [15:0] reg_ways[3] = '{16'hFFFF, 16'hFFFF, 16'hFFFF};
  bit counters_frozen = 0;
  int set_bits = 6;

  // Lookups whose hit or miss the model cannot tell, and requests it could not settle
  longint undecided[SLICES][3];
  int unsettled_count = 0;

  // Line presence at the home: absent unless listed
  localparam byte LINE_FILLING = 1;
  localparam byte LINE_PRESENT = 2;
  byte home_line[laddr_t];
  int fill_record[laddr_t];
  int set_fills[int];
  bit set_uncertain[int];
  bit slice_uncertain[SLICES];

  // One legal request at its home, from its first pass to its last message
  typedef struct {
    int         agent;
    int         cls;
    logic [4:0] mtype;
    laddr_t     addr;
    longint     delivered;
    bit         frozen;
    bit         holder;
    longint     first_home;
    longint     last_home;
    int         answers_due;
    longint     last_answer;
  } home_req_t;

  home_req_t home_reqs[int];
  int line_reqs[laddr_t][$];
  int open_req[int];
  int answer_wait[longint][$];
  int next_req_id = 0;

  function automatic int map_class(int agent);
    logic [1:0] code = reg_class_map[2*agent+:2];
    return code == `BBL_CLASS_ACC || code == 2'd3 ? 2 : int'(code);
  endfunction

  function automatic int set_key(laddr_t line);
    return int'(line & laddr_t'((1 << (set_bits + `BBL_SLICE_W)) - 1));
  endfunction

  function automatic longint answer_key(int agent, laddr_t line);
    return (longint'(line) << 4) | longint'(agent);
  endfunction

  function automatic void count_event(int s, int cls, int index);
    if (counters_frozen) return;
    if (class_events[s][cls][index] < 64'hFFFF_FFFF) class_events[s][cls][index]++;
  endfunction

  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] data,
                                              logic [3:0] strb);
    logic [31:0] value = old_value;
    for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
    return value;
  endfunction

  // Error code the slice answers, or zero for a legal request, from the header, the class map
  // and the build
  function automatic logic [3:0] request_error(int s, hdr_t hdr);
    int cls = map_class(int'(hdr.src));
    bit owner_request = hdr.mtype == `BBL_REQ_ODATA || hdr.mtype == `BBL_REQ_WB;
    bit line_request = hdr.mtype == `BBL_REQ_S || (owner_request && (cls == 0 || !build_acc));
    bit allowed;
    if (!is_request(hdr.mtype)) return `BBL_ERR_TYPE;
    if (hdr.mtype == `BBL_REQ_WTDATA && !build_amo) return `BBL_ERR_TYPE;
    if (hdr.mtype == `BBL_REQ_O && !build_acc) return `BBL_ERR_TYPE;
    if (hdr.mask == 0) return `BBL_ERR_MASK;
    if (line_request && hdr.mask != 16'hFFFF) return `BBL_ERR_MASK;

    // With ACC_EN 0 the ACC class takes the compute units' set
    if (cls == 2 && !build_acc) cls = 1;
    case (hdr.mtype)
      `BBL_REQ_V: allowed = cls != 0;
      `BBL_REQ_S: allowed = cls != 2;
      `BBL_REQ_WT, `BBL_REQ_WTFWD: allowed = cls != 0;
      `BBL_REQ_WTDATA: allowed = cls == 1;
      `BBL_REQ_O: allowed = cls == 2;
      default: allowed = cls != 1;
    endcase
    if (!allowed) return `BBL_ERR_CLASS;
    if (home_of(hdr.addr) != s) return `BBL_ERR_HOME;
    if (hdr.mtype == `BBL_REQ_WTDATA) begin
      bit pair = 0;
      for (int k = 0; k < 8; k++) if (hdr.mask == mask_t'(3 << (2 * k))) pair = 1;
      if (popcount16(hdr.mask) != 1 && !pair) return `BBL_ERR_AMO;
      if (hdr.amo > 4'd8) return `BBL_ERR_AMO;
    end
    return 4'h0;
  endfunction

  function automatic bit request_legal(int s, hdr_t hdr);
    return request_error(s, hdr) == 0;
  endfunction

  // A request reaches its home slice
  function automatic void home_request(int s, hdr_t hdr);
    int key = track_key(int'(hdr.src), hdr.txn);
    laddr_t line = hdr.addr;
    int set_id = set_key(line);
    bit uncertain = slice_uncertain[s] || set_uncertain.exists(set_id);
    home_req_t entry;
    int id;
    if (!request_legal(s, hdr)) begin
      open_req.delete(key);
      return;
    end
    void'(settle_line(line, 0));
    entry.agent = int'(hdr.src);
    entry.cls = map_class(entry.agent);
    entry.mtype = hdr.mtype;
    entry.addr = line;
    entry.delivered = cycle;
    entry.frozen = counters_frozen;
    entry.holder = hdr.mtype == `BBL_REQ_WTDATA;
    entry.first_home = -1;
    entry.last_home = -1;
    entry.answers_due = 0;
    entry.last_answer = -1;
    count_event(s, entry.cls, `BBL_CNT_LOOKUPS);

    // Hit or miss by the line's presence at its first pass
    if (home_line.exists(line) && home_line[line] == LINE_PRESENT) begin
      if (uncertain) undecided[s][entry.cls]++;
      else count_event(s, entry.cls, `BBL_CNT_HITS);
    end else begin
      count_event(s, entry.cls, `BBL_CNT_MISSES);
      if (!home_line.exists(line) && hdr.mtype != `BBL_REQ_WB) begin
        entry.holder = 1;
        home_line[line] = LINE_FILLING;
        fill_record[line] = next_req_id;
        if (!set_fills.exists(set_id)) set_fills[set_id] = 0;
        if (set_fills[set_id] >= 16 || reg_ways[entry.cls] != 16'hFFFF && reg_ways[entry.cls] != 0)
          set_uncertain[set_id] = 1;
        set_fills[set_id]++;
      end
    end

    id = next_req_id++;
    home_reqs[id] = entry;
    line_reqs[line].push_back(id);
    open_req[key] = id;
  endfunction

  // The home sends a forward or response that belongs to a request
  function automatic void home_message(int key, hdr_t hdr, bit response);
    int id;
    if (!open_req.exists(key)) return;
    id = open_req[key];
    if (!home_reqs.exists(id)) return;
    if (home_reqs[id].first_home < 0) home_reqs[id].first_home = cycle;
    home_reqs[id].last_home = cycle;
    if (response && fill_record.exists(home_reqs[id].addr) &&
        fill_record[home_reqs[id].addr] == id) begin
      home_line[home_reqs[id].addr] = LINE_PRESENT;
      fill_record.delete(home_reqs[id].addr);
    end
    if (response) return;

    // Forwards whose answers the home waits for
    case (hdr.mtype)
      `BBL_FWD_INV, `BBL_FWD_RVK_O, `BBL_FWD_REQ_S: begin
        home_reqs[id].holder = 1;
        home_reqs[id].answers_due++;
        answer_wait[answer_key(int'(hdr.dst), hdr.addr)].push_back(id);
      end
      `BBL_FWD_REQ_O, `BBL_FWD_REQ_ODATA: begin
        bit keeps_other = 0;
        for (int w = 0; w < 16; w++)
          if (!hdr.mask[w] && owner_of({hdr.addr, 4'(w)}) == int'(hdr.dst)) keeps_other = 1;
        if (int'(hdr.dst) < AGENTS && map_class(int'(hdr.dst)) == 0 && keeps_other) begin
          home_reqs[id].holder = 1;
          home_reqs[id].answers_due++;
          answer_wait[answer_key(int'(hdr.dst), hdr.addr)].push_back(id);
        end
      end
      default: ;
    endcase
  endfunction

  // An agent answers the home
  function automatic void home_answer(int agent, hdr_t hdr);
    longint key = answer_key(agent, hdr.addr);
    int id;
    if (!answer_wait.exists(key) || answer_wait[key].size() == 0) return;
    id = answer_wait[key].pop_front();
    if (answer_wait[key].size() == 0) answer_wait.delete(key);
    if (!home_reqs.exists(id)) return;
    home_reqs[id].answers_due--;
    home_reqs[id].last_answer = cycle;
  endfunction

  function automatic bit home_req_done(int id);
    laddr_t line = home_reqs[id].addr;
    if (fill_record.exists(line) && fill_record[line] == id) return 0;
    return home_reqs[id].first_home >= 0 && home_reqs[id].answers_due <= 0;
  endfunction

  function automatic longint hold_end(int id);
    return home_reqs[id].last_answer > home_reqs[id].last_home ? home_reqs[id].last_answer :
        home_reqs[id].last_home;
  endfunction

  // Once every request on a line is done, a request waited if an earlier one held the line or
  // still waited when it arrived; each waiter is replayed once
  function automatic bit settle_line(laddr_t line, bit report);
    int ids[$];
    longint blocked_until = -1;
    if (!line_reqs.exists(line)) return 1;
    ids = line_reqs[line];

    // Look from the newest request, which is the one most often still open
    for (int i = ids.size() - 1; i >= 0; i--) if (!home_req_done(ids[i])) begin
      if (report)
        note($sformatf(
             "model: agent %0d %s line %h from cycle %0d is not done (%0d answers due)",
             home_reqs[ids[i]].agent,
             type_name(
                 home_reqs[ids[i]].mtype
             ),
             line,
             home_reqs[ids[i]].delivered,
             home_reqs[ids[i]].answers_due
             ));
      return 0;
    end
    foreach (ids[i]) begin
      home_req_t entry = home_reqs[ids[i]];
      bit waits = entry.delivered < blocked_until;
      if (entry.holder && hold_end(ids[i]) > blocked_until) blocked_until = hold_end(ids[i]);
      if (waits && entry.first_home > blocked_until) blocked_until = entry.first_home;
      if (waits && !entry.frozen && class_events[home_of(line)][entry.cls][`BBL_CNT_RETRIES] <
          64'hFFFF_FFFF)
        class_events[home_of(line)][entry.cls][`BBL_CNT_RETRIES]++;
    end
    foreach (ids[i]) home_reqs.delete(ids[i]);
    line_reqs.delete(line);
    return 1;
  endfunction

  // Settle every line; returns the requests left open
  function automatic int settle_counts(bit report = 1);
    laddr_t lines[$];
    int left = 0;
    foreach (line_reqs[line]) lines.push_back(line);
    foreach (lines[i]) if (!settle_line(lines[i], report)) left += line_reqs[lines[i]].size();
    unsettled_count = left;
    return left;
  endfunction

  // Register writes that change what is counted or where lines are
  function automatic void on_apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] value;
    case (addr)
      `BBL_REG_CLASS_MAP: reg_class_map = merge_bytes(reg_class_map, data, strb);
      `BBL_REG_WAYS_CPU: reg_ways[0] = merge_bytes({16'b0, reg_ways[0]}, data, strb) & 32'hFFFF;
      `BBL_REG_WAYS_CU: reg_ways[1] = merge_bytes({16'b0, reg_ways[1]}, data, strb) & 32'hFFFF;
      `BBL_REG_WAYS_ACC: reg_ways[2] = merge_bytes({16'b0, reg_ways[2]}, data, strb) & 32'hFFFF;
      `BBL_REG_CNT_CTRL: begin
        value = merge_bytes({31'b0, counters_frozen}, data, strb);
        if (value[`BBL_CNT_CLEAR_BIT]) begin
          void'(settle_counts(0));
          foreach (class_events[s, c, k]) class_events[s][c][k] = 0;
        end
        counters_frozen = value[`BBL_CNT_FREEZE_BIT];
      end

      // A tag or directory error can retire a way or mark a line fatal
      `BBL_REG_ERR_INJECT: begin
        value = merge_bytes(32'b0, data, strb);
        if (value[`BBL_INJ_ARMED_BIT] && (value[`BBL_INJ_ARRAY_MSB:`BBL_INJ_ARRAY_LSB] ==
                                          `BBL_ARRAY_TAG || value[`BBL_INJ_ARRAY_MSB:
                                          `BBL_INJ_ARRAY_LSB] == `BBL_ARRAY_DIR))
          slice_uncertain[value[`BBL_INJ_SLICE_MSB:`BBL_INJ_SLICE_LSB]] = 1;
      end
      `BBL_REG_MAINT_CMD: begin
        value = merge_bytes(32'b0, data, strb);
        if (value[1:0] == `BBL_MAINT_INVALIDATE)
          for (int s = 0; s < SLICES; s++)
            if (value[`BBL_MAINT_SLICES_LSB+s]) slice_uncertain[s] = 1;
      end
      default: ;
    endcase
  endfunction

  // Everything the counters depend on starts again with a reset of the LLC
  function automatic void home_reset();
    foreach (class_events[s, c, k]) class_events[s][c][k] = 0;
    foreach (undecided[s, c]) undecided[s][c] = 0;
    reg_class_map = `BBL_CLASS_MAP_RESET;
    reg_ways = '{16'hFFFF, 16'hFFFF, 16'hFFFF};
    counters_frozen = 0;
    home_line.delete();
    fill_record.delete();
    set_fills.delete();
    set_uncertain.delete();
    foreach (slice_uncertain[s]) slice_uncertain[s] = 0;
    home_reqs.delete();
    line_reqs.delete();
    open_req.delete();
    answer_wait.delete();
    for (int p = 0; p < 2 * SLICES; p++) poison_held[p] = 0;
  endfunction

  // Progress bound of reads and owner-predicted writes

  // A request that gets RspNack is retried for the refused words, and the retry
  // continues the same request. A chain holds the refused words between rounds.
  typedef struct {
    int     agent;
    laddr_t addr;
    mask_t  words;
    int     rounds;
    bit     write;
    longint since;
    int     source;
  } chain_t;

  localparam int PROGRESS_NONE = 0;
  localparam int PROGRESS_READ = 1;
  localparam int PROGRESS_WRITE = 2;
  localparam int PROGRESS_READ_ESCALATION = 3;
  localparam int PROGRESS_WRITE_ESCALATION = 4;

  chain_t progress_chains[$];
  int     progress_rounds[int];
  bit     progress_escalated[int];
  bit     progress_is_write[int];
  mask_t  progress_refused[int];
  int     progress_link[int];
  int     retry_limit_reg[AGENTS] = '{default: int'(`BBL_ACC_RETRY_RESET)};

  // Counts per agent since the last clear
  int     progress_requests[AGENTS];
  int     progress_nacked_rounds[AGENTS];
  int     progress_escalations[AGENTS];
  int     progress_longest[AGENTS];
  int     progress_retired_after[AGENTS][int];

  function automatic int progress_kind(logic [4:0] mtype);
    case (mtype)
      `BBL_REQ_V, `BBL_FWD_REQ_V: return PROGRESS_READ;
      `BBL_REQ_WTFWD, `BBL_FWD_WTFWD: return PROGRESS_WRITE;
      `BBL_REQ_S, `BBL_REQ_ODATA: return PROGRESS_READ_ESCALATION;
      `BBL_REQ_WT: return PROGRESS_WRITE_ESCALATION;
      default: return PROGRESS_NONE;
    endcase
  endfunction

  // Write-through agents take the testbench knob, accelerator caches their CTRL register
  function automatic int progress_limit(int agent);
    if (!cache_agent(agent)) return knob_retry_limit;
    return retry_limit_reg[agent];
  endfunction

  function automatic void set_retry_limit(int agent, int limit);
    retry_limit_reg[agent] = limit;
  endfunction

  // A write-through agent names the refused round that each of its retries continues
  function automatic void progress_retry(int agent, int refused_txn, int retry_txn);
    progress_link[track_key(agent, 5'(retry_txn))] = track_key(agent, 5'(refused_txn));
  endfunction

  function automatic void progress_forget(int agent);
    for (int i = progress_chains.size() - 1; i >= 0; i--)
    if (progress_chains[i].agent == agent) progress_chains.delete(i);
    for (int t = 0; t < 32; t++) progress_link.delete(track_key(agent, 5'(t)));
    retry_limit_reg[agent] = int'(`BBL_ACC_RETRY_RESET);
  endfunction

  function automatic void progress_clear();
    for (int a = 0; a < AGENTS; a++) begin
      progress_requests[a] = 0;
      progress_nacked_rounds[a] = 0;
      progress_escalations[a] = 0;
      progress_longest[a] = 0;
      progress_retired_after[a].delete();
    end
  endfunction

  // Last cycle each word was written through by each agent
  longint progress_word_write[logic [`BBL_AGENT_W+`BBL_LINE_ADDR_W+3:0]];

  function automatic bit progress_write_through(logic [4:0] mtype);
    return mtype == `BBL_REQ_WT || mtype == `BBL_REQ_WTFWD || mtype == `BBL_FWD_WTFWD;
  endfunction

  // A younger write of a refused word replaces it, so the agent need not retry that word
  function automatic void progress_open(int key, hdr_t hdr);
    int agent = key / 32;
    progress_open_chain(key, hdr);
    if (!progress_write_through(hdr.mtype)) return;
    for (int w = 0; w < `BBL_MASK_W; w++)
    if (hdr.mask[w]) progress_word_write[{`BBL_AGENT_W'(agent), hdr.addr, 4'(w)}] = cycle;
    for (int i = progress_chains.size() - 1; i >= 0; i--) begin
      if (progress_chains[i].agent != agent || progress_chains[i].addr != hdr.addr ||
          !progress_chains[i].write)
        continue;
      progress_chains[i].words &= ~hdr.mask;
      if (progress_chains[i].words == 0) progress_chains.delete(i);
    end
  endfunction

  // A new request either starts a chain of rounds or continues a refused one
  function automatic void progress_open_chain(int key, hdr_t hdr);
    int agent = key / 32;
    int kind = progress_kind(hdr.mtype);
    bit write = (kind == PROGRESS_WRITE || kind == PROGRESS_WRITE_ESCALATION);
    bit retry = (kind == PROGRESS_READ || kind == PROGRESS_WRITE);
    int match = -1;
    int rounds;
    int limit = progress_limit(agent);
    int source = progress_link.exists(key) ? progress_link[key] : -1;
    progress_link.delete(key);
    if (kind == PROGRESS_NONE) return;

    // A retry names exactly the refused words, an escalation covers them.
    // Write-through agents can have two reads of one word outstanding, so their
    // requests continue only the round named in progress_retry.
    foreach (progress_chains[i]) begin
      if (progress_chains[i].agent != agent || progress_chains[i].addr != hdr.addr ||
          progress_chains[i].write != write)
        continue;
      if (!cache_agent(agent) && progress_chains[i].source != source) continue;
      if (retry ? (hdr.mask == progress_chains[i].words) :
          ((hdr.mask & progress_chains[i].words) == progress_chains[i].words)) begin
        match = i;
        break;
      end
    end

    if (match < 0) begin
      if (!retry) return;
      progress_rounds[key] = 0;
      progress_escalated[key] = 0;
      progress_is_write[key] = write;
      progress_refused[key] = '0;
      progress_requests[agent]++;
      return;
    end

    rounds = progress_chains[match].rounds;
    progress_chains.delete(match);
    if (retry && rounds >= limit)
      fail($sformatf(
           "agent %0d sends %s for line %h mask %h after %0d nacked rounds; retry limit %0d calls for the escalation",
           agent,
           type_name(
               hdr.mtype
           ),
           hdr.addr,
           hdr.mask,
           rounds,
           limit
           ));
    if (!retry) begin
      progress_escalations[agent]++;
      if (rounds != limit)
        fail($sformatf(
             "agent %0d escalates line %h mask %h with %s after %0d nacked rounds, retry limit %0d",
             agent,
             hdr.addr,
             hdr.mask,
             type_name(
                 hdr.mtype
             ),
             rounds,
             limit
             ));
      else pass();
    end
    progress_rounds[key] = rounds;
    progress_escalated[key] = !retry;
    progress_is_write[key] = write;
    progress_refused[key] = '0;
  endfunction

  function automatic void progress_nack(int key, mask_t words);
    int agent = key / 32;
    if (!progress_rounds.exists(key)) begin
      fail($sformatf(
           "agent %0d gets RspNack for %s line %h, which is never nacked",
           agent,
           type_name(
               tracks[key].mtype
           ),
           tracks[key].addr
           ));
      return;
    end
    if (progress_escalated[key])
      fail($sformatf(
           "agent %0d gets RspNack for its escalation %s of line %h",
           agent,
           type_name(
               tracks[key].mtype
           ),
           tracks[key].addr
           ));
    progress_refused[key] |= words;
  endfunction

  // A round ends when every word of the request is answered
  function automatic void progress_retire(int key);
    int agent = key / 32;
    int rounds;
    if (!progress_rounds.exists(key)) return;
    rounds = progress_rounds[key];
    if (progress_is_write[key])
      for (int w = 0; w < `BBL_MASK_W; w++) begin
        logic [`BBL_AGENT_W+`BBL_LINE_ADDR_W+3:0] word_key = {
          `BBL_AGENT_W'(agent), tracks[key].addr, 4'(w)
        };
        if (progress_word_write.exists(word_key) && progress_word_write[word_key] > tracks[key].start)
          progress_refused[key][w] = 1'b0;
      end
    if (progress_refused[key] != 0) begin
      chain_t chain;
      rounds++;
      progress_nacked_rounds[agent]++;
      if (rounds > progress_longest[agent]) progress_longest[agent] = rounds;
      chain.agent = agent;
      chain.addr = tracks[key].addr;
      chain.words = progress_refused[key];
      chain.rounds = rounds;
      chain.write = progress_is_write[key];
      chain.since = cycle;
      chain.source = key;
      progress_chains.push_back(chain);
    end else begin
      progress_retired_after[agent][rounds] = progress_retired_after[agent].exists(
          rounds) ? progress_retired_after[agent][rounds] + 1 : 1;
    end
    progress_rounds.delete(key);
    progress_escalated.delete(key);
    progress_is_write.delete(key);
    progress_refused.delete(key);
  endfunction

  // End of test: every refused word was retried, and the counts
  function automatic void progress_report();
    int requests = 0;
    int nacked = 0;
    int escalations = 0;
    int longest = 0;
    foreach (progress_chains[i])
      fail($sformatf(
           "agent %0d never retried words %h of line %h refused in round %0d at cycle %0d",
           progress_chains[i].agent,
           progress_chains[i].words,
           progress_chains[i].addr,
           progress_chains[i].rounds,
           progress_chains[i].since
           ));
    for (int a = 0; a < AGENTS; a++) begin
      requests += progress_requests[a];
      nacked += progress_nacked_rounds[a];
      escalations += progress_escalations[a];
      if (progress_longest[a] > longest) longest = progress_longest[a];
    end
    note($sformatf(
         "progress bound: %0d reads and predicted writes, %0d nacked rounds, longest chain %0d rounds, %0d escalations",
         requests,
         nacked,
         longest,
         escalations
         ));
  endfunction

  // Words that a poisoned old value leaves untouched
  function automatic bit amo_old_poisoned(logic [39:0] addr, bit wide);
    waddr_t waddr = waddr_of(addr);
    return expect_poison.exists(waddr) || (wide && expect_poison.exists(waddr + 1));
  endfunction

  // Old value of a single-writer atomic, word by word
  function automatic void check_amo_old(int agent, logic [39:0] addr, bit wide, logic [63:0] expected,
                                        logic [63:0] seen, logic [1:0] poison);
    for (int k = 0; k < (wide ? 2 : 1); k++) begin
      waddr_t waddr = waddr_of(addr) + k;
      logic [31:0] want = expected[32*k+:32];
      logic [31:0] got = seen[32*k+:32];
      if (expect_poison.exists(waddr)) begin
        if (poison[k]) pass();
        else
          fail($sformatf(
               "agent %0d atomic old value of %h is %h without poison; %s",
               agent,
               {waddr, 2'b00},
               got,
               word_text(
                   waddr
               )
               ));
      end else if (poison[k]) begin
        fail($sformatf(
             "agent %0d atomic old value of %h is poisoned, expected %h; %s",
             agent,
             {waddr, 2'b00},
             want,
             word_text(
                 waddr
             )
             ));
      end else if (got !== want) begin
        fail($sformatf(
             "agent %0d atomic old value of %h is %h, expected %h; %s",
             agent,
             {waddr, 2'b00},
             got,
             want,
             word_text(
                 waddr
             )
             ));
      end else begin
        pass();
      end
    end
  endfunction

  // Shared atomic words: any agent applies any atomic during a phase
  typedef struct {
    int          agent;
    logic [3:0]  code;
    logic [63:0] operand;
    bit          done;
    logic [63:0] old_value;
  } atomic_t;

  bit atomic_wide[waddr_t];
  atomic_t atomic_ops[waddr_t][$];
  int atomic_search_limit = 200000;
  int atomic_settled = 0;

  function automatic void mark_atomic(logic [39:0] addr, bit wide);
    waddr_t waddr = waddr_of(addr);
    touch(waddr);
    if (wide) touch(waddr + 1);
    atomic_wide[waddr] = wide;
  endfunction

  function automatic string atomic_text(waddr_t unit);
    string text = "";
    foreach (atomic_ops[unit][i])
    text = {
      text,
      $sformatf(
          " [a%0d op%0d %h old %h]",
          atomic_ops[unit][i].agent,
          atomic_ops[unit][i].code,
          atomic_ops[unit][i].operand,
          atomic_ops[unit][i].old_value
      )
    };
    return text;
  endfunction

  // Issue returns the index that the result must quote
  function automatic int note_atomic_issue(int agent, logic [39:0] addr, logic [3:0] code,
                                           logic [63:0] operand, bit wide);
    waddr_t unit = waddr_of(addr);
    atomic_t entry;
    if (!atomic_wide.exists(unit) || atomic_wide[unit] != wide) begin
      fail($sformatf("program: %h is not a shared atomic unit of width %0d", addr, wide ? 64 : 32));
      return -1;
    end
    entry.agent = agent;
    entry.code = code;
    entry.operand = wide ? operand : {32'b0, operand[31:0]};
    entry.done = 0;
    entry.old_value = '0;
    atomic_ops[unit].push_back(entry);
    return atomic_ops[unit].size() - 1;
  endfunction

  function automatic void note_atomic_result(int agent, logic [39:0] addr, int index,
                                             logic [63:0] old_value, bit poisoned);
    waddr_t unit = waddr_of(addr);
    if (index < 0 || index >= atomic_ops[unit].size() || atomic_ops[unit][index].agent != agent ||
        atomic_ops[unit][index].done) begin
      fail($sformatf("agent %0d: result of an unknown atomic %0d on %h", agent, index, addr));
      return;
    end
    if (poisoned) fail($sformatf("agent %0d: atomic on %h returned poison", agent, addr));
    atomic_ops[unit][index].done = 1;
    atomic_ops[unit][index].old_value = atomic_wide[unit] ? old_value : {32'b0, old_value[31:0]};
  endfunction

  // Find an order in which every returned old value is the value left by the one before.
  // Identical operations with identical old values are interchangeable, so only the first is tried.
  function automatic int atomic_order(waddr_t unit, logic [63:0] base, output logic [63:0] final_value);
    int count = atomic_ops[unit].size();
    bit wide = atomic_wide[unit];
    bit used[] = new[count];
    int choice[] = new[count + 1];
    int next_try[] = new[count + 1];
    logic [63:0] value[] = new[count + 1];
    int depth = 0;
    int steps = 0;
    value[0] = base;
    next_try[0] = 0;
    final_value = base;
    while (depth >= 0) begin
      int found = -1;
      if (depth == count) begin
        final_value = value[count];
        return 1;
      end
      if (++steps > atomic_search_limit) return -1;
      for (int i = next_try[depth]; i < count && found < 0; i++) begin
        bit twin = 0;
        if (used[i] || atomic_ops[unit][i].old_value !== value[depth]) continue;
        for (int j = 0; j < i; j++)
        if (!used[j] && atomic_ops[unit][j].code == atomic_ops[unit][i].code &&
            atomic_ops[unit][j].operand == atomic_ops[unit][i].operand &&
            atomic_ops[unit][j].old_value == atomic_ops[unit][i].old_value)
          twin = 1;
        if (!twin) found = i;
      end
      if (found < 0) begin
        depth--;
        if (depth >= 0) begin
          used[choice[depth]] = 0;
          next_try[depth] = choice[depth] + 1;
        end
        continue;
      end
      choice[depth] = found;
      used[found] = 1;
      value[depth+1] = amo_apply(atomic_ops[unit][found].code, value[depth],
                                 atomic_ops[unit][found].operand, wide);
      next_try[depth+1] = 0;
      depth++;
    end
    return 0;
  endfunction

  function automatic void settle_atomics();
    foreach (atomic_ops[unit]) begin
      logic [63:0] base;
      logic [63:0] final_value;
      bit wide = atomic_wide[unit];
      bit complete = 1;
      int found;
      if (atomic_ops[unit].size() == 0) continue;
      foreach (atomic_ops[unit][i]) if (!atomic_ops[unit][i].done) complete = 0;
      base = {wide ? words[unit+1].committed : 32'b0, words[unit].committed};
      if (!complete) begin
        fail($sformatf(
             "atomics on %h still open at the barrier:%s", {unit, 2'b00}, atomic_text(unit)));
        atomic_ops[unit].delete();
        continue;
      end
      found = atomic_order(unit, base, final_value);
      if (found == 1) begin
        pass();
        atomic_settled += atomic_ops[unit].size();
        words[unit].committed = final_value[31:0];
        add_history(unit, $sformatf("p%0d %0d atomics to %h", phase, atomic_ops[unit].size(),
                                    final_value[31:0]));
        if (wide) begin
          words[unit+1].committed = final_value[63:32];
          add_history(unit + 1, $sformatf("p%0d %0d atomics to %h", phase,
                                          atomic_ops[unit].size(), final_value[63:32]));
        end
      end else begin
        fail($sformatf(
             "atomics on %h from %h: %s:%s",
             {
               unit, 2'b00
             },
             base,
             found < 0 ? "no order decided within the search limit" :
                 "no order explains the old values (an update was lost or applied twice)",
             atomic_text(
                 unit
             )
             ));
      end
      atomic_ops[unit].delete();
    end
  endfunction

  // A forwarded write-through may only be applied by the owner of its words
  function automatic void check_forward_write(int agent, hdr_t hdr);
    for (int w = 0; w < 16; w++) begin
      waddr_t waddr = {hdr.addr, 4'(w)};
      if (!hdr.mask[w]) continue;
      if (owner_of(waddr) != agent)
        fail($sformatf(
             "agent %0d applies a forwarded write to word %0d, owned by %0d: %s",
             agent,
             w,
             owner_of(
                 waddr
             ),
             hdr_text(
                 hdr
             )
             ));
    end
  endfunction

  // Owner prediction goes from an accelerator only to another accelerator of the reset class map
  function automatic void check_predicted_forward(int agent, hdr_t hdr);
    int target = int'(hdr.dst);
    logic [31:0] reset_map = `BBL_CLASS_MAP_RESET;
    bit ok = build_pred && (hdr.mtype == `BBL_FWD_REQ_V || hdr.mtype == `BBL_FWD_WTFWD) &&
        target < AGENTS &&
        target != agent && reset_map[2*agent+:2] == `BBL_CLASS_ACC &&
        reset_map[2*target+:2] == `BBL_CLASS_ACC && int'(hdr.req) == agent && hdr.htxn == 0;
    if (ok) pass();
    else fail($sformatf("agent %0d sends a predicted forward that breaks the rules: %s", agent,
                        hdr_text(hdr)));
  endfunction

endpackage
