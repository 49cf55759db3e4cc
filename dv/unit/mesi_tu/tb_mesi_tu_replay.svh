// Deferred owner forwards around a write-back

// Orders of the replayed forward and the PutM that follows the fill
localparam int ORDER_FORWARD_FIRST = 0;
localparam int ORDER_PUTM_DATA = 1;
localparam int ORDER_PUTM_DATALESS = 2;
localparam int ORDER_PUTM_RACE = 3;

function automatic string order_name(int order);
  case (order)
    ORDER_FORWARD_FIRST: return "replay before PutM";
    ORDER_PUTM_DATA: return "PutM first, answer with data";
    ORDER_PUTM_DATALESS: return "PutM first, answer without data";
    default: return "PutM at once, answer without data";
  endcase
endfunction

function automatic string command_name(int command, bit with_data);
  case (command)
    CMD_RECALL: return "FwdRvkO";
    CMD_CPU_READ: return "FwdReqS";
    default: return with_data ? "FwdReqOdata" : "FwdReqO";
  endcase
endfunction

// Defer an owner forward behind a GetM, then let the L2 take the fill and
// either answer the replay or write the line back first. The forward must be
// answered with the stored value in every order.
task automatic replay_order(int line, int command, logic [15:0] mask, bit with_data, int order);
  string label = $sformatf("%s mask %h line %0d, %s", command_name(command, with_data), mask,
                           line, order_name(order));
  bit putm = (order != ORDER_FORWARD_FIRST);
  bit hold = (order == ORDER_PUTM_DATA || order == ORDER_PUTM_DATALESS);
  bit peer = (command != CMD_RECALL);
  int errors_before = errors;
  int left;
  line_t written;
  string taken_in;
  logic [15:0] home_words;
  logic [15:0] peer_words;
  if (abort) return;
  $display("[%0d] %s: start", cycle, label);

  // Send the GetM and hold back its RspOdata
  u_home.auto_service  = 0;
  u_l2.putm_keeps_data = (order != ORDER_PUTM_DATALESS && order != ORDER_PUTM_RACE);
  u_l2.hold_forwards   = hold;
  u_l2.follow_at_once(ACT_EVICT, line, !putm);
  u_l2.post(ACT_STORE, line);
  left = 500;
  while (u_home.requests.size() == 0 && !waited_out(left, {label, ": no ReqOdata"})) tick();
  if (abort) return;
  u_home.rsp_delay = 80;
  home_do(CMD_SERVE, 0, 0, 0, 0);
  u_home.rsp_delay = -1;

  // Send the owner forward ahead of the RspOdata
  u_home.fwd_delay = 0;
  u_home.post(command, ACC_A, line, mask, with_data);
  left = 100;
  while (u_home.commands.size() != 0 && !waited_out(left, {label, ": forward not sent"})) tick();
  u_home.fwd_delay = -1;
  repeat (20) tick();
  expect_true(u_l2.fill_cycle[line] < 0, {label, ": stimulus, the fill came before the forward"});
  expect_true(u_home.home_inbox.size() == 0 && u_home.expects.size() == int'(peer),
              {label, ": the forward was answered before the fill"});

  // Hold the replay until the write-back has left the unit
  left = 400;
  while (u_l2.fill_cycle[line] < 0 && !waited_out(left, {label, ": no fill"})) tick();
  if (hold) begin
    left = 400;
    while (u_home.requests_of[line][`BBL_REQ_WB] == 0 &&
           !waited_out(left, {label, ": no ReqWB"})) tick();
    expect_true(u_l2.forwards_seen[line] == 0,
                {label, ": stimulus, the replay reached the L2 before its PutM was taken"});
    repeat (6) tick();
    u_l2.hold_forwards = 0;
  end

  // Collect every answer to the forward, then serve the write-back
  left = 800;
  while ((u_home.busy || u_home.commands.size() != 0 || u_home.expects.size() != 0) &&
         !waited_out(left, {label, ": the forward was not answered"})) tick();
  if (putm) begin
    left = 400;
    while (u_home.requests.size() == 0 && !waited_out(left, {label, ": no ReqWB"})) tick();
    if (!abort) home_do(CMD_SERVE, 0, 0, 0, 0);
  end
  u_home.auto_service = 1;
  left = 400;
  while (!u_l2.stable(line) && !waited_out(left, {label, ": the L2 line did not settle"})) tick();
  if (abort) return;
  repeat (20) tick();

  // Check that the stimulus reached the order
  expect_true(u_l2.forwards_seen[line] == 1, {label, ": the replay did not reach the L2"});
  taken_in = u_l2.state_name(u_l2.forward_state[line]);
  expect_true(taken_in == (putm ? "ST_MI" : "ST_M"),
              {label, ": stimulus, the L2 took the replay in ", taken_in});
  if (order == ORDER_PUTM_DATALESS || order == ORDER_PUTM_RACE) begin
    expect_true(u_l2.dataless_answers[line] == 1,
                {label, ": stimulus, the L2 did not answer without data"});
  end

  // Check the write-back and the words at the home and at the peer
  written = truth_line(line);
  peer_words = (command == CMD_ACC_OWN) ? mask : 16'h0000;
  home_words = ~peer_words;
  expect_true(u_l2.is_invalid(line), {label, ": the L2 kept the line"});
  expect_true(u_home.home_inbox.size() == 0, {label, ": an unexpected message reached the home"});
  expect_true(u_home.requests_of[line][`BBL_REQ_WB] == int'(putm),
              {label, ": wrong number of ReqWB"});
  if (putm) begin
    expect_true(u_home.last_writeback[line].data == written &&
                u_home.last_writeback[line].poison == '0,
                {label, ": the ReqWB did not carry the stored line"});
  end
  expect_true(u_home.owned_by(line, HOME) == home_words &&
              u_home.owned_by(line, ACC_A) == peer_words,
              $sformatf("%s: owners home %h accelerator %h", label, u_home.owned_by(line, HOME),
                        u_home.owned_by(line, ACC_A)));
  check_held(line);
  $display("[%0d] %s: PutM taken at %0d, replay taken at %0d in %s, %0d errors", cycle, label,
           putm ? u_l2.request_cycle[line] : -1, u_l2.forward_cycle[line], taken_in,
           errors - errors_before);
  u_l2.putm_keeps_data = 1;
endtask

task automatic replay_orders(int command, logic [15:0] mask, bit with_data);
  for (int order = ORDER_FORWARD_FIRST; order <= ORDER_PUTM_RACE; order++) begin
    replay_order(order, command, mask, with_data, order);
  end
endtask

task automatic case_replay_fwd_rvko();
  replay_orders(CMD_RECALL, FULL, 0);
  replay_order(4, CMD_RECALL, 16'h0F0F, 0, ORDER_PUTM_DATALESS);
  replay_order(5, CMD_RECALL, 16'h0F0F, 0, ORDER_PUTM_RACE);
endtask

task automatic case_replay_fwd_reqs();
  replay_orders(CMD_CPU_READ, FULL, 0);
endtask

task automatic case_replay_fwd_reqodata();
  replay_orders(CMD_ACC_OWN, FULL, 1);
  replay_order(4, CMD_ACC_OWN, 16'hF00F, 1, ORDER_PUTM_DATALESS);
  replay_order(5, CMD_ACC_OWN, 16'hF00F, 1, ORDER_PUTM_RACE);
endtask

task automatic case_replay_fwd_reqo();
  replay_orders(CMD_ACC_OWN, 16'h00FF, 0);
  replay_order(4, CMD_ACC_OWN, FULL, 0, ORDER_PUTM_DATALESS);
  replay_order(5, CMD_ACC_OWN, FULL, 0, ORDER_PUTM_RACE);
endtask

// Hold a PutM in the spare entry of the request stage, behind a PutS that
// cannot leave while the L2 holds its responses, and let the L2 answer an
// owner forward for the line without data. The answer must carry the PutM
// words, and the ReqWB that follows must not undo it.
task automatic stage_order(int command, logic [15:0] mask, bit with_data);
  string label = $sformatf("%s mask %h, PutM behind a held PutS",
                           (command == CMD_ACC_READ) ? "FwdReqV" :
                           command_name(command, with_data), mask);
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
  $display("[%0d] %s: start", cycle, label);

  // Take the line in M and three more lines in S
  l2_do(ACT_STORE, line);
  for (int other = 1; other <= 3; other++) l2_do(ACT_LOAD, other);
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

  // Queue PutS B, PutS C, PutS D and PutM A while the L2 holds its responses.
  // The PutAck of B stays in the answer register, C waits for it, and D
  // waits at the head of the request stage with the PutM behind it.
  u_l2.hold_responses = 1;
  for (int other = 1; other <= 3; other++) u_l2.post(ACT_EVICT, other);
  u_l2.post(ACT_EVICT, line);
  left = 200;
  while (u_l2.request_cycle[line] < 0 && !waited_out(left, {label, ": the PutM was not taken"}))
    tick();
  repeat (10) tick();
  expect_true(dut.u_mshr.u_req_stage.spare_valid_reg &&
              dut.u_mshr.u_req_stage.spare_reg[`BBL_LINE_W+`BBL_MASK_W+`BBL_LINE_ADDR_W+:2] ==
              2'(L2_PUTM) && dut.u_mshr.u_req_stage.head_reg[`BBL_LINE_W+`BBL_MASK_W+
              `BBL_LINE_ADDR_W+:2] == 2'(L2_PUTS),
              {label, ": stimulus, the PutM is not behind a PutS in the request stage"});
  expect_true(u_l2.forwards_seen[line] == forwards_before &&
              u_home.requests_of[line][`BBL_REQ_WB] == writebacks_before,
              {label, ": stimulus, the forward or the ReqWB went too early"});

  // Let the L2 answer the forward while the PutM stays behind the PutS
  u_l2.hold_forwards = 0;
  left = 400;
  while ((u_home.busy || u_home.commands.size() != 0 || u_home.expects.size() != 0) &&
         !waited_out(left, {label, ": the forward was not answered"})) tick();
  expect_true(u_home.requests_of[line][`BBL_REQ_WB] == writebacks_before,
              {label, ": stimulus, the PutM left the request stage before the answer"});

  // Release the responses and let the write-back finish
  u_l2.hold_responses = 0;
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
  $display("[%0d] %s: PutM taken at %0d, forward taken at %0d, %0d errors", cycle, label,
           u_l2.request_cycle[line], u_l2.forward_cycle[line], errors - errors_before);
  u_l2.putm_keeps_data = 1;
endtask

task automatic case_writeback_in_stage();
  stage_order(CMD_RECALL, FULL, 0);
  stage_order(CMD_CPU_READ, FULL, 0);
  stage_order(CMD_ACC_OWN, FULL, 1);
  stage_order(CMD_ACC_OWN, 16'hF00F, 1);
  stage_order(CMD_ACC_OWN, 16'h00FF, 0);
  stage_order(CMD_ACC_READ, FULL, 0);
endtask
