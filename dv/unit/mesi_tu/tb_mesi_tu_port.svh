// An owner forward answered without data while its PutM waits at the L2 port

// Where the PutM of the searched line is in the cycle of a copy search
localparam int AT_NONE = 0;
localparam int AT_PORT_HELD = 1;
localparam int AT_PORT_TO_HEAD = 2;
localparam int AT_PORT_TO_SPARE = 3;
localparam int AT_SPARE = 4;
localparam int AT_SPARE_MOVING = 5;
localparam int AT_HEAD = 6;
localparam int AT_HEAD_LEAVING = 7;
localparam int AT_ENTRY = 8;
localparam int AT_PLACES = 9;

int port_places[AT_PLACES];

function automatic string place_name(int place);
  case (place)
    AT_PORT_HELD: return "port, held";
    AT_PORT_TO_HEAD: return "port, taken to the head";
    AT_PORT_TO_SPARE: return "port, taken to the spare entry";
    AT_SPARE: return "spare";
    AT_SPARE_MOVING: return "spare, moving to the head";
    AT_HEAD: return "head";
    AT_HEAD_LEAVING: return "head, allocated";
    AT_ENTRY: return "entry";
    default: return "nowhere";
  endcase
endfunction

// Classify each search from the ports and the stage, which every version of
// the unit has
function automatic int putm_place(logic [`BBL_LINE_ADDR_W-1:0] addr);
  bit head_free = !dut.u_mshr.req_valid || dut.u_mshr.req_fire;
  if (s_l2req_valid && s_l2req_type == 2'(L2_PUTM) && s_l2req_addr == addr) begin
    return !s_l2req_ready ? AT_PORT_HELD : head_free ? AT_PORT_TO_HEAD : AT_PORT_TO_SPARE;
  end
  if (dut.u_mshr.spare_valid && dut.u_mshr.spare_type == 2'(L2_PUTM) &&
      dut.u_mshr.spare_addr == addr) begin
    return dut.u_mshr.req_fire ? AT_SPARE_MOVING : AT_SPARE;
  end
  if (dut.u_mshr.req_valid && dut.u_mshr.req_type == 2'(L2_PUTM) &&
      dut.u_mshr.req_addr == addr) begin
    return dut.u_mshr.alloc_fire ? AT_HEAD_LEAVING : AT_HEAD;
  end
  for (int entry = 0; entry < TU_ENTRIES; entry++) begin
    if (dut.state_flat[entry*3+:3] != 0 &&
        dut.addr_flat[entry*`BBL_LINE_ADDR_W+:`BBL_LINE_ADDR_W] == addr) begin
      return AT_ENTRY;
    end
  end
  return AT_NONE;
endfunction

always @(posedge clk) begin
  if (!dut_rst && dut.u_fwd.look_reg) port_places[putm_place(dut.u_fwd.ans_addr)]++;
end

// Ways of holding the PutM at the port and of letting it go
localparam int HOLD_RESPONSES = 0;
localparam int HOLD_HEAD_CREDIT = 1;
localparam int HOLD_PORT_CREDIT = 2;

function automatic string hold_name(int hold);
  case (hold)
    HOLD_RESPONSES: return "responses";
    HOLD_HEAD_CREDIT: return "credits, PutM at the head";
    default: return "credits, PutM at the port";
  endcase
endfunction

// Take line 0 in M and lines 1 to 4 in S, send an owner forward for line 0
// and hold it at the L2, then make the PutM of line 0 wait at the port with
// the ready low. Let the L2 answer the forward without data, and let the
// PutM go `delay` cycles after the forward, so that it meets the copy search
// at the port, in the stage or in its entry. The answer must carry the PutM
// words unpoisoned, and the ReqWB that follows must not undo it.
//
// HOLD_RESPONSES holds the L2 responses and evicts lines 1 to 4 before line
// 0: the PutAck of line 1 waits in the answer register, PutS 2 waits for it,
// PutS 3 and PutS 4 fill the request stage. The responses are released
// `delay` cycles after the forward (before it when negative).
//
// The credit holds first spend the unit's request credits on loads of line 5.
// HOLD_HEAD_CREDIT then fills the stage as above but releases the responses
// before the forward, so that the PutM waits at the head for a credit.
// HOLD_PORT_CREDIT fills the stage with a GetS of line 5, which waits for a
// credit, and the PutS of line 1. The credits come back `delay` cycles after
// the forward. The L2 answers at once in both, so that each delay meets the
// search in the same cycle whatever the seed.
task automatic port_order(int command, logic [15:0] mask, bit with_data, int delay,
                          int hold = HOLD_RESPONSES);
  string label = $sformatf("%s mask %h, PutM at the port, %s %0d", (command == CMD_ACC_READ) ?
                           "FwdReqV" : command_name(command, with_data), mask, hold_name(hold),
                           delay);
  int line = 0;
  int errors_before = errors;
  int reads_before;
  int dataless_before;
  int writebacks_before;
  int forwards_before;
  int left;
  bit owner = (command != CMD_ACC_READ);
  logic [15:0] peer_words;
  logic [15:0] home_words;
  if (abort) return;

  l2_do(ACT_STORE, line);
  for (int other = 1; other <= 4; other++) l2_do(ACT_LOAD, other);
  u_l2.answer_delay = (hold == HOLD_RESPONSES) ? 3 : 0;
  if (hold != HOLD_RESPONSES) begin
    u_home.credit_percent = 0;
    while (dut.req_credits != 0 && !abort) begin
      l2_do(ACT_LOAD, 5);
      l2_do(ACT_EVICT, 5);
    end
  end
  if (abort) return;

  // Send the forward and hold it at the L2
  u_l2.hold_forwards   = 1;
  u_l2.putm_keeps_data = 0;
  reads_before         = u_home.reads_seen;
  dataless_before      = u_l2.dataless_answers[line];
  writebacks_before    = u_home.requests_of[line][`BBL_REQ_WB];
  forwards_before      = u_l2.forwards_seen[line];
  u_l2.request_cycle[line] = -1;
  u_home.post(command, ACC_A, line, mask, with_data);
  left = 200;
  while (!(dut.u_fwd.stage_valid_reg && dut.u_fwd.stage_claim_reg) &&
         !waited_out(left, {label, ": the forward did not reach the dispatch stage"})) tick();

  // Fill the request stage and present the PutM
  if (hold == HOLD_PORT_CREDIT) begin
    u_l2.post(ACT_LOAD, 5);
    u_l2.post(ACT_EVICT, 1);
  end else begin
    u_l2.hold_responses = 1;
    for (int other = 1; other <= 4; other++) u_l2.post(ACT_EVICT, other);
  end
  u_l2.post(ACT_EVICT, line);
  left = 200;
  while (!(s_l2req_valid && s_l2req_type == 2'(L2_PUTM) && s_l2req_addr == line_addr(line)) &&
         !waited_out(left, {label, ": the PutM was not presented"})) tick();
  repeat (6) tick();
  expect_true(s_l2req_valid && !s_l2req_ready && s_l2req_type == 2'(L2_PUTM) &&
              s_l2req_addr == line_addr(line) && u_l2.request_cycle[line] < 0,
              {label, ": stimulus, the PutM does not wait at the port"});
  expect_true(u_l2.forwards_seen[line] == forwards_before,
              {label, ": stimulus, the forward reached the L2 too early"});

  // Let the L2 answer the forward, and let the PutM go around it
  case (hold)
    HOLD_HEAD_CREDIT: begin
      u_l2.hold_responses = 0;
      repeat (12) tick();
      expect_true(dut.u_mshr.req_valid && dut.u_mshr.req_type == 2'(L2_PUTM),
                  {label, ": stimulus, the PutM does not wait at the head for a credit"});
      u_l2.hold_forwards = 0;
      repeat (delay) tick();
      u_home.credit_percent = 100;
    end
    HOLD_PORT_CREDIT: begin
      u_l2.hold_forwards = 0;
      repeat (delay) tick();
      u_home.credit_percent = 100;
    end
    default: begin
      if (delay < 0) begin
        u_l2.hold_responses = 0;
        repeat (-delay) tick();
        u_l2.hold_forwards = 0;
      end else begin
        u_l2.hold_forwards = 0;
        repeat (delay) tick();
        u_l2.hold_responses = 0;
      end
    end
  endcase
  left = 600;
  while (!(u_l2.quiet() && u_home.quiet()) && !waited_out(left, {label, ": no settle"})) tick();
  if (abort) return;
  repeat (20) tick();

  // Check the answer and the words at the home and at the peer
  peer_words = (command == CMD_ACC_OWN) ? mask : 16'h0000;
  home_words = owner ? ~peer_words : 16'h0000;
  expect_true(u_l2.dataless_answers[line] == dataless_before + 1 &&
              u_l2.state_name(u_l2.forward_state[line]) == "ST_MI",
              {label, ": stimulus, the L2 did not answer in MI without data"});
  expect_true(u_l2.is_invalid(line), {label, ": the L2 kept the line"});
  expect_true(u_home.requests_of[line][`BBL_REQ_WB] == writebacks_before + 1,
              {label, ": wrong number of ReqWB"});
  expect_true(u_home.home_inbox.size() == 0, {label, ": an unexpected message reached the home"});
  if (!owner) begin
    expect_true(u_home.reads_seen == reads_before + 1, {label, ": the read was nacked"});
  end
  expect_true(u_home.owned_by(line, HOME) == (owner ? home_words : FULL) &&
              u_home.owned_by(line, ACC_A) == peer_words,
              $sformatf("%s: owners home %h accelerator %h", label, u_home.owned_by(line, HOME),
                        u_home.owned_by(line, ACC_A)));
  check_held(line);
  if (errors != errors_before) begin
    $display("[%0d] %s: PutM taken at %0d, forward taken at %0d, %0d errors", cycle, label,
             u_l2.request_cycle[line], u_l2.forward_cycle[line], errors - errors_before);
  end
  u_l2.putm_keeps_data = 1;
  u_l2.answer_delay    = 3;
endtask

// Sweep the release of the responses over the search for each owner
// forward, and check that the sweep reached the port in both of its cycles
// and the places behind it
task automatic case_writeback_at_port();
  for (int place = 0; place < AT_PLACES; place++) port_places[place] = 0;
  for (int delay = -6; delay <= 22; delay++) begin
    port_order(CMD_RECALL, FULL, 0, delay);
    port_order(CMD_CPU_READ, FULL, 0, delay);
    port_order(CMD_ACC_OWN, 16'hF00F, 1, delay);
    port_order(CMD_ACC_READ, FULL, 0, delay);
  end
  for (int delay = 0; delay <= 12; delay++) begin
    port_order(CMD_RECALL, FULL, 0, delay, HOLD_HEAD_CREDIT);
    port_order(CMD_ACC_OWN, 16'hFF00, 1, delay, HOLD_HEAD_CREDIT);
    port_order(CMD_RECALL, FULL, 0, delay, HOLD_PORT_CREDIT);
    port_order(CMD_CPU_READ, FULL, 0, delay, HOLD_PORT_CREDIT);
    port_order(CMD_ACC_OWN, 16'hF0F0, 1, delay, HOLD_PORT_CREDIT);
    port_order(CMD_ACC_READ, FULL, 0, delay, HOLD_PORT_CREDIT);
  end
  port_order(CMD_ACC_OWN, 16'h00FF, 0, 22);
  port_order(CMD_RECALL, 16'h0FF0, 0, 22);
  for (int place = 0; place < AT_PLACES; place++) begin
    $display("[%0d] writeback_at_port: %0d searches found the PutM at %s", cycle,
             port_places[place], place_name(place));
  end
  for (int place = AT_PORT_HELD; place <= AT_ENTRY; place++) begin
    expect_true(port_places[place] != 0,
                {"writeback_at_port: stimulus, no search found the PutM at ", place_name(place)});
  end
endtask
