// Owner forwards met by a PutM at the L2 port

localparam int PORT_LINE = 0;
localparam int PORT_READERS = 10;
localparam int PORT_STORE_WORD = 6;

// Offset that holds the grants until the forward has been answered
localparam int GRANT_AFTER_ANSWER = 1000;

// Sweep case and its grant offsets, in cycles from the L2 answer
localparam int PORT_SWEEP = 5;
localparam int PORT_SWEEP_FIRST = -24;
localparam int PORT_SWEEP_LAST = 12;

// Where the PutM was when the L2 answer was taken
localparam int PLACE_PORT = 0;
localparam int PLACE_SAME_CYCLE = 1;
localparam int PLACE_INSIDE = 2;
localparam int PLACE_WRITEBACK_SENT = 3;
localparam int PLACES = 4;

typedef struct {
  longint                      at;
  logic [`BBL_HALF_FLIT_W-1:0] flit;
} stamped_flit_t;

typedef struct {
  int          kind;
  int          dst;
  logic [15:0] mask;
  bit          found;
} wanted_answer_t;

stamped_flit_t                        port_flits      [$];
logic          [`BBL_HALF_FLIT_W-1:0] port_forward;
int                                   port_forwards;
longint                               port_putm_shown;
longint                               port_answer_at;
longint                               port_grant_at;
bit                                   port_watch;

function automatic bit port_flit(logic [`BBL_HALF_FLIT_W-1:0] flit);
  return line_addr(PORT_LINE) == flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB];
endfunction

// Record the forwards and answers of the line, the first cycle of its PutM,
// the L2 answer and the first grant
always @(posedge clk) begin
  if (port_watch && !dut_rst) begin
    if (m_rsp_valid && port_flit(m_rsp_flit))
      port_flits.push_back('{at: cycle, flit: m_rsp_flit});
    if (s_fwd_valid && port_flit(
            s_fwd_flit
        ) && s_fwd_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] != `BBL_FWD_WB_ACK) begin
      port_forward = s_fwd_flit;
      port_forwards++;
    end
    if (port_putm_shown < 0 && s_l2req_valid && s_l2req_type == 2'(L2_PUTM) &&
        s_l2req_addr == line_addr(
            PORT_LINE
        ))
      port_putm_shown = cycle;
    if (port_answer_at < 0 && s_l2ans_valid && s_l2ans_ready) port_answer_at = cycle;
    if (port_grant_at < 0 && s_rsp_valid) port_grant_at = cycle;
  end
end

function automatic string forward_name(int command, bit with_data);
  return (command == CMD_ACC_READ) ? "FwdReqV" : command_name(command, with_data);
endfunction

function automatic string message_name(int kind);
  case (kind)
    `BBL_RSP_V: return "RspV";
    `BBL_RSP_S: return "RspS";
    `BBL_RSP_O: return "RspO";
    `BBL_RSP_ODATA: return "RspOdata";
    `BBL_RSP_NACK: return "RspNack";
    `BBL_RSP_RVK_O: return "RspRvkO";
    default: return $sformatf("type %h", kind);
  endcase
endfunction

function automatic string port_place_name(int place);
  case (place)
    PLACE_PORT: return "at the port";
    PLACE_SAME_CYCLE: return "taken in the cycle of the answer";
    PLACE_INSIDE: return "inside the unit, no ReqWB yet";
    default: return "in its entry, ReqWB sent";
  endcase
endfunction

function automatic bit carries_data(int kind);
  return kind == `BBL_RSP_S || kind == `BBL_RSP_ODATA || kind == `BBL_RSP_V ||
      kind == `BBL_RSP_RVK_O;
endfunction

function automatic void expect_field(string where, string field, longint seen, longint wanted);
  if (seen != wanted) fail($sformatf("%s: %s is %0h, expected %0h", where, field, seen, wanted));
endfunction

// List the answers that the owner table gives for the recorded forward, from
// a unit that owns the whole line
function automatic void port_wanted(string label, ref wanted_answer_t wanted[$]);
  int kind = int'(port_forward[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB]);
  int peer = int'(port_forward[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB]);
  int home = int'(home_node(PORT_LINE));
  logic [15:0] mask = port_forward[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB];
  wanted.delete();
  case (kind)
    `BBL_FWD_REQ_S: begin
      wanted.push_back('{kind: `BBL_RSP_S, dst: peer, mask: mask, found: 0});
      wanted.push_back('{kind: `BBL_RSP_RVK_O, dst: home, mask: FULL, found: 0});
    end
    `BBL_FWD_RVK_O: wanted.push_back('{kind: `BBL_RSP_RVK_O, dst: home, mask: FULL, found: 0});
    `BBL_FWD_REQ_O, `BBL_FWD_REQ_ODATA: begin
      wanted.push_back('{kind: (kind == `BBL_FWD_REQ_O) ? `BBL_RSP_O : `BBL_RSP_ODATA, dst: peer,
                       mask: mask, found: 0});
      if (mask != FULL)
        wanted.push_back('{kind: `BBL_RSP_RVK_O, dst: home, mask: ~mask, found: 0});
    end
    `BBL_FWD_REQ_V: wanted.push_back('{kind: `BBL_RSP_V, dst: peer, mask: mask, found: 0});
    default: fail($sformatf("%s: stimulus, forward type %h", label, kind));
  endcase
endfunction

// Check every flit that the unit sent for the line against the answers of
// the owner table, with the PutM data and poison in every masked word
function automatic void check_port_flits(string label, line_t data, logic [15:0] poison);
  wanted_answer_t wanted[$];
  int index = 0;
  port_wanted(label, wanted);
  while (index < port_flits.size()) begin
    logic [`BBL_HALF_FLIT_W-1:0] head = port_flits[index].flit;
    int kind = int'(head[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB]);
    int dst = int'(head[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB]);
    int match = -1;
    int flits;
    bit with_data = carries_data(kind);
    logic [15:0] mask;
    for (int answer = 0; answer < wanted.size(); answer++) begin
      if (match < 0 && !wanted[answer].found && wanted[answer].kind == kind &&
          wanted[answer].dst == dst)
        match = answer;
    end
    if (match < 0) begin
      fail($sformatf("%s: unexpected flit %s", label, flit_text(head)));
      index++;
      continue;
    end
    wanted[match].found = 1;
    mask = wanted[match].mask;
    flits = (with_data && mask[7:0] != 0 && mask[15:8] != 0) ? 2 : 1;
    for (int part = 0; part < flits; part++) begin
      logic [`BBL_HALF_FLIT_W-1:0] flit;
      logic [7:0] flit_poison;
      logic [7:0] slots;
      logic [7:0] wrong;
      int first;
      logic [31:0] seen_value;
      logic [31:0] first_value;
      bit half = with_data && (flits == 2 ? part[0] : (mask[7:0] == 0));
      string where = $sformatf("%s: %s flit %0d", label, message_name(kind), part);
      if (index + part >= port_flits.size()) begin
        fail({where, " missing"});
        break;
      end
      flit = port_flits[index+part].flit;
      flit_poison = flit[`BBL_FLIT_POISON_MSB:`BBL_FLIT_POISON_LSB];
      $display("[%0d] %s: %s, poison %h", port_flits[index+part].at, label, flit_text(flit),
               flit_poison);

      // Check the header
      expect_field(where, "type", flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB], kind);
      expect_field(where, "src", flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB], DUT_AGENT);
      expect_field(where, "dst", flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB], wanted[match].dst);
      expect_field(where, "addr", flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB], line_addr(PORT_LINE));
      expect_field(where, "mask", flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB], mask);
      expect_field(where, "txn", flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB],
                   port_forward[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB]);
      if (wanted[match].dst >= 16) begin
        expect_field(where, "htxn", flit[`BBL_HDR_HTXN_MSB:`BBL_HDR_HTXN_LSB],
                     port_forward[`BBL_HDR_HTXN_MSB:`BBL_HDR_HTXN_LSB]);
      end
      expect_field(where, "half", flit[`BBL_HDR_HALF_BIT], half);

      // Check the payload
      if (!with_data) begin
        expect_field(where, "payload", |flit[`BBL_HALF_FLIT_W-1:`BBL_HDR_W], 0);
        continue;
      end
      slots = mask[8*half+:8];
      expect_field(where, "poison under the mask", flit_poison & slots, poison[8*half+:8] & slots);
      wrong = '0;
      first = -1;
      for (int slot = 0; slot < 8; slot++) begin
        int word = 8 * int'(half) + slot;
        logic [31:0] value = flit[`BBL_FLIT_DATA_LSB+32*slot+:32];
        logic [31:0] wanted_value = word_of(data, word);
        if (slots[slot] && !poison[word] && value !== wanted_value) begin
          if (wrong == 0) begin
            seen_value = value;
            first_value = wanted_value;
            first = word;
          end
          wrong[slot] = 1'b1;
        end
      end
      if (wrong != 0) begin
        fail($sformatf(
             "%s: data of words %h of the half differ, word %0d is %h, expected %h",
             where,
             wrong,
             first,
             seen_value,
             first_value
             ));
      end
    end
    index += flits;
  end
  foreach (wanted[answer]) begin
    string kind_name = message_name(wanted[answer].kind);
    if (!wanted[answer].found) begin
      fail($sformatf(
           "%s: no %s to node %0d with mask %h",
           label,
           kind_name,
           wanted[answer].dst,
           wanted[answer].mask
           ));
    end
  end
endfunction

function automatic bit port_answered();
  return !u_home.busy && u_home.commands.size() == 0 && u_home.expects.size() == 0;
endfunction

// Take line A in M, keep eight GetS of other lines waiting for their grants
// with two more in the request stage, and present PutM A. The home then sends
// the forward, which the L2 answers without data. The grants reach the unit
// offset cycles after the L2 answer is taken, or with GRANT_AFTER_ANSWER once
// the forward has been answered. The answer must carry the PutM words, and
// the ReqWB must follow with the same words.
task automatic port_run(int command, logic [15:0] mask, bit with_data, logic [15:0] lost,
                        int offset, output int place);
  string label = $sformatf("%s mask %h", forward_name(command, with_data), mask);
  int line = PORT_LINE;
  int errors_before;
  int left;
  int sent;
  int answer_step;
  int grant_step;
  bit granted;
  line_t data;
  logic [15:0] poison;
  logic [15:0] peer_words;
  longint taken_at;
  longint writeback_at;
  string taken_in;
  logic [15:0] home_words;
  logic [15:0] peer_owned;
  if (lost != 0) label = $sformatf("%s lost %h", label, lost);
  if (offset != GRANT_AFTER_ANSWER) label = $sformatf("%s, grants at %0d", label, offset);
  place = -1;
  errors_before = errors;
  $display("[%0d] %s: start", cycle, label);

  // Take line A in M with a store to word 6
  if (lost != 0) poison_set(line, lost);
  u_l2.store_word = PORT_STORE_WORD;
  l2_do(ACT_STORE, line);
  u_l2.store_word = -1;
  expect_true(u_l2.is_modified(line), {label, ": stimulus, the store did not complete"});

  // Hold the grants of ten GetS
  u_home.auto_service = 0;
  sent = u_l2.requests_sent;
  for (int reader = 1; reader <= PORT_READERS; reader++) u_l2.post(ACT_LOAD, reader);
  left = 300;
  while (u_l2.requests_sent < sent + PORT_READERS && !waited_out(
      left, {label, ": the GetS were not all taken"}
  ))
    tick();
  repeat (20) tick();
  if (abort) return;
  expect_true(u_home.requests.size() == TU_ENTRIES && !s_l2req_ready, $sformatf(
              "%s: stimulus, %0d ReqS left with s_l2req_ready %b",
              label,
              u_home.requests.size(),
              s_l2req_ready
              ));

  // Present PutM A with its data D
  data   = u_l2.data[line];
  poison = u_l2.marks[line];
  port_flits.delete();
  port_forwards            = 0;
  port_putm_shown          = -1;
  port_answer_at           = -1;
  port_grant_at            = -1;
  port_watch               = 1;
  u_l2.request_cycle[line] = -1;
  u_l2.post(ACT_EVICT, line);
  left = 20;
  while (port_putm_shown < 0 && !waited_out(left, {label, ": the PutM was not presented"})) tick();
  repeat (4) tick();

  // Send the forward and hold the L2 answer without data
  u_l2.putm_keeps_data = 0;
  u_l2.answer_delay    = 0;
  u_l2.hold_answers    = 1;
  u_home.fwd_delay     = 0;
  u_home.post(command, ACC_A, line, mask, with_data);
  left = 200;
  while (!(u_l2.forwards_seen[line] != 0 && u_l2.answers.size() != 0) && !waited_out(
      left, {label, ": the forward did not reach the L2"}
  ))
    tick();
  u_home.fwd_delay = -1;
  repeat (4) tick();
  if (abort) return;
  expect_true(u_l2.request_cycle[line] < 0 && !s_l2req_ready && s_l2req_valid, {
              label, ": stimulus, the PutM did not wait at the port for the forward"});

  // Release the L2 answer and the grants offset cycles apart. Both act at a
  // falling edge and reach the unit two rising edges later.
  granted = 0;
  answer_step = (offset < 0) ? -offset : 0;
  grant_step = (offset == GRANT_AFTER_ANSWER) ? -1 : answer_step + offset;
  for (int step = 0; step <= answer_step || step <= grant_step; step++) begin
    @(negedge clk);
    if (step == answer_step) u_l2.hold_answers = 0;
    if (step == grant_step) begin
      u_home.grant_count = TU_ENTRIES;
      granted = 1;
    end
  end

  // Expect the answer while the PutM still waits at the port
  if (!granted) begin
    left = 200;
    while (!port_answered() && left > 0 && !abort) begin
      tick();
      left--;
    end
    expect_true(port_answered(), {label, ": the forward was not answered with the PutM at the port"
                });
    @(negedge clk);
    u_home.grant_count = TU_ENTRIES;
  end

  // Serve the other requests and the ReqWB once the forward is answered
  left = 600;
  while (!port_answered() && !waited_out(left, {label, ": the forward was not answered"})) tick();
  u_home.auto_service = 1;
  left = 1500;
  while (!(u_l2.quiet() && u_home.quiet()) && !waited_out(
      left, {label, ": the requests did not complete"}
  ))
    tick();
  repeat (20) tick();
  port_watch = 0;
  if (abort) return;

  // Find where the PutM was from the ports
  taken_at = u_l2.request_cycle[line];
  writeback_at = u_home.last_writeback[line].at;
  if (taken_at > port_answer_at) place = PLACE_PORT;
  else if (taken_at == port_answer_at) place = PLACE_SAME_CYCLE;
  else if (writeback_at >= port_answer_at) place = PLACE_INSIDE;
  else place = PLACE_WRITEBACK_SENT;

  // Check that the stimulus reached the case
  expect_true(port_forwards == 1, $sformatf("%s: stimulus, %0d forwards", label, port_forwards));
  taken_in = u_l2.state_name(u_l2.forward_state[line]);
  expect_true(u_l2.dataless_answers[line] == 1 && taken_in == "ST_MI", {
              label, ": stimulus, the L2 did not answer without data in ", taken_in});
  if (offset == GRANT_AFTER_ANSWER) begin
    expect_true(place == PLACE_PORT, {label, ": stimulus, the PutM left the port before the answer"
                });
  end else begin
    expect_true(port_grant_at - port_answer_at == offset, $sformatf(
                "%s: stimulus, the grants came %0d cycles from the answer",
                label,
                port_grant_at - port_answer_at
                ));
  end

  // Check the answer, the write-back and the words at the home and the peer
  check_port_flits(label, data, poison);
  expect_true(u_home.requests_of[line][`BBL_REQ_WB] == 1, {label, ": wrong number of ReqWB"});
  expect_true(
      u_home.last_writeback[line].data == data && u_home.last_writeback[line].poison == poison, {
      label, ": the ReqWB did not carry the PutM data"});
  peer_words = (command == CMD_ACC_OWN) ? mask : 16'h0000;
  home_words = u_home.owned_by(line, HOME);
  peer_owned = u_home.owned_by(line, ACC_A);
  expect_true(home_words == ~peer_words && peer_owned == peer_words, $sformatf(
              "%s: owners home %h accelerator %h", label, home_words, peer_owned));
  expect_true(u_l2.is_invalid(line), {label, ": the L2 kept line A"});
  for (int reader = 1; reader <= PORT_READERS; reader++) begin
    expect_true(u_l2.is_shared(reader), $sformatf("%s: line %0d not shared", label, reader));
  end
  expect_true(u_home.home_inbox.size() == 0, {label, ": an unexpected message reached the home"});
  $display(
      "[%0d] %s: answer taken at %0d, grants at %0d, PutM shown at %0d and taken at %0d, ReqWB at %0d, PutM %s, %0d errors",
      cycle, label, port_answer_at, port_grant_at - port_answer_at,
      port_putm_shown - port_answer_at, taken_at - port_answer_at, writeback_at - port_answer_at,
      port_place_name(place), errors - errors_before);
endtask

typedef struct {
  int          command;
  logic [15:0] mask;
  bit          with_data;
  logic [15:0] lost;
} port_forward_t;

int port_reached[PLACES];
int port_errors_before;

// List the forwards of one case. The last case is the sweep.
function automatic void port_plan(int which, output port_forward_t runs[$]);
  case (which)
    0: runs = '{'{CMD_CPU_READ, FULL, 0, 16'h0000}, '{CMD_CPU_READ, FULL, 0, 16'h8012}};
    1: runs = '{'{CMD_RECALL, FULL, 0, 16'h0000}, '{CMD_RECALL, 16'h0F0F, 0, 16'h0000}};
    2: runs = '{'{CMD_ACC_OWN, FULL, 1, 16'h0000}, '{CMD_ACC_OWN, 16'h0FF0, 1, 16'h0000}};
    3: runs = '{'{CMD_ACC_OWN, FULL, 0, 16'h0000}, '{CMD_ACC_OWN, 16'h00FF, 0, 16'h0000}};
    4: runs = '{'{CMD_ACC_READ, FULL, 0, 16'h0000}, '{CMD_ACC_READ, 16'h0FF0, 0, 16'h0000}};
    default:
    runs = '{
        '{CMD_CPU_READ, FULL, 0, 16'h0000},
        '{CMD_RECALL, 16'h0F0F, 0, 16'h0000},
        '{CMD_ACC_OWN, 16'h0FF0, 1, 16'h0000},
        '{CMD_ACC_OWN, 16'h00FF, 0, 16'h0000},
        '{CMD_ACC_READ, 16'h0FF0, 0, 16'h0000}
    };
  endcase
endfunction

function automatic int port_offsets(int which);
  return (which == PORT_SWEEP) ? PORT_SWEEP_LAST - PORT_SWEEP_FIRST + 1 : 1;
endfunction

function automatic int port_runs(int which);
  port_forward_t runs[$];
  port_plan(which, runs);
  return runs.size() * port_offsets(which);
endfunction

// Run one forward of a case against a PutM held at the port. The sweep moves
// the grants cycle by cycle against the L2 answer for every forward, so that
// the PutM is at the port, taken in the same cycle, inside the unit or
// written back when the answer arrives.
task automatic port_case_run(int which, int run);
  port_forward_t runs[$];
  port_forward_t forward;
  int count = port_offsets(which);
  int offset = (which == PORT_SWEEP) ? PORT_SWEEP_FIRST + run % count : GRANT_AFTER_ANSWER;
  int place;
  string name;
  port_plan(which, runs);
  forward = runs[run/count];
  if (run % count == 0) begin
    foreach (port_reached[index]) port_reached[index] = 0;
    port_errors_before = errors;
  end
  port_run(forward.command, forward.mask, forward.with_data, forward.lost, offset, place);
  port_watch = 0;
  if (place >= 0) port_reached[place]++;

  // Report the places the sweep reached, and require each of them
  if (which != PORT_SWEEP || run % count != count - 1) return;
  name = $sformatf("%s mask %h", forward_name(forward.command, forward.with_data), forward.mask);
  $display(
      "[%0d] putm_port_sweep %s: grants at %0d to %0d, PutM at the port %0d, same cycle %0d, inside %0d, written back %0d, %0d errors",
      cycle, name, PORT_SWEEP_FIRST, PORT_SWEEP_LAST, port_reached[PLACE_PORT],
      port_reached[PLACE_SAME_CYCLE], port_reached[PLACE_INSIDE],
      port_reached[PLACE_WRITEBACK_SENT], errors - port_errors_before);
  for (int index = 0; index < PLACES; index++) begin
    expect_true(port_reached[index] != 0, {
                "putm_port_sweep ", name, ": stimulus, the PutM was never ", port_place_name(index)
                });
  end
endtask
