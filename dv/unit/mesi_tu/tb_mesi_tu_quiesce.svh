// Quiesce released without a reset

// Wait until both models are quiet
task automatic settle(string label);
  int left = 2000;
  int calm = 0;
  while (calm < 10 && !waited_out(left, {label, ": the unit did not go idle"})) begin
    tick();
    if (u_l2.quiet() && u_home.quiet()) calm++;
    else calm = 0;
  end
endtask

// Pick the next L2 operation from the line state: load, upgrade or write back
function automatic int next_action(int line);
  if (u_l2.is_invalid(line)) return ACT_LOAD;
  if (u_l2.is_shared(line)) return ACT_STORE;
  return ACT_EVICT;
endfunction

function automatic int request_of(int action);
  case (action)
    ACT_LOAD: return `BBL_REQ_S;
    ACT_STORE: return `BBL_REQ_ODATA;
    default: return `BBL_REQ_WB;
  endcase
endfunction

// Drop quiesce_req on the idle unit hold cycles after quiesce_ack, with an L2
// request presented from before the fall (offset -1) or from offset cycles
// after it
task automatic quiesce_release(int line, int hold, int offset);
  string label = $sformatf("quiesce_release line %0d, hold %0d, request at %0d", line, hold,
                           offset);
  int action = next_action(line);
  int kind = request_of(action);
  int sent;
  int taken;
  int left;
  longint fall;
  if (abort) return;
  settle(label);
  sent  = u_home.requests_of[line][kind];
  taken = u_l2.requests_sent;

  // Quiesce the idle unit
  quiesce_req <= 1'b1;
  left = 100;
  while (!quiesce_ack && !waited_out(left, {label, ": no quiesce_ack from the idle unit"})) tick();
  if (abort) return;
  if (offset < 0) u_l2.post(action, line);

  // Drop quiesce_req without a reset
  repeat (hold) tick();
  expect_true(u_l2.requests_sent == taken, {label, ": an L2 request was taken during quiesce"});
  quiesce_req <= 1'b0;
  fall = cycle;
  if (offset >= 0) begin
    repeat (offset) tick();
    u_l2.post(action, line);
  end

  // Expect the request taken and completed
  left = 40;
  while (u_l2.requests_sent == taken &&
         !waited_out(left, {label, ": no L2 request taken after quiesce_req fell"})) tick();
  left = 400;
  while ((u_l2.actions.size() != 0 || !u_l2.stable(line)) &&
         !waited_out(left, {label, ": the request did not complete"})) tick();
  if (abort) return;
  case (action)
    ACT_LOAD: expect_true(u_l2.is_shared(line), {label, ": the load did not install the line"});
    ACT_STORE: expect_true(u_l2.is_modified(line), {label, ": the upgrade did not complete"});
    default: expect_true(u_l2.is_invalid(line), {label, ": the write-back did not complete"});
  endcase
  expect_true(u_home.requests_of[line][kind] == sent + 1,
              {label, ": the home did not see exactly one request"});
  $display("[%0d] %s: request taken %0d cycles after the fall, quiesce_ack fell %0d after it",
           cycle, label, u_l2.request_cycle[line] - fall, ack_fall_cycle - fall);
endtask

task automatic case_quiesce_release_idle();
  int holds[5] = '{0, 1, 2, 3, 8};
  int index = 0;
  foreach (holds[hold]) begin
    for (int offset = -1; offset <= 2; offset++) begin
      quiesce_release(index % TRAFFIC_LINES, holds[hold], offset);
      index++;
    end
  end
endtask

task automatic case_quiesce_release_busy();
  int taken;
  int left;
  int done;

  // Drop quiesce_req while a GetM waits for its data
  u_home.auto_service = 0;
  u_l2.post(ACT_STORE, 0);
  wait_requests(1);
  u_home.rsp_delay = 60;
  home_do(CMD_SERVE, 0, 0, 0, 0);
  u_home.rsp_delay = -1;
  u_home.auto_service = 1;

  // Present the load a cycle after the rise, because s_l2req_ready is
  // registered and may take a request in the first cycle of quiesce_req
  quiesce_req <= 1'b1;
  tick();
  taken = u_l2.requests_sent;
  u_l2.post(ACT_LOAD, 1);
  repeat (12) begin
    tick();
    expect_true(!quiesce_ack, "quiesce_ack with a GetM outstanding");
  end
  expect_true(u_l2.requests_sent == taken, "an L2 request was taken during quiesce");
  expect_true(u_l2.fill_cycle[0] < 0, "stimulus: the fill came during quiesce");
  quiesce_req <= 1'b0;
  left = 400;
  while (!(u_l2.is_modified(0) && u_l2.is_shared(1)) &&
         !waited_out(left, "the GetM and the load did not complete after quiesce_req fell")) tick();
  $display("[%0d] quiesce_release_busy: released with a GetM outstanding", cycle);

  // Drop quiesce_req while a write-back waits for its FwdWBAck
  u_home.auto_service = 0;
  u_l2.post(ACT_EVICT, 0);
  wait_requests(1);
  quiesce_req <= 1'b1;
  repeat (12) begin
    tick();
    expect_true(!quiesce_ack, "quiesce_ack with a write-back open");
  end
  quiesce_req <= 1'b0;
  u_l2.post(ACT_STORE, 1);
  home_do(CMD_SERVE, 0, 0, 0, 0);
  u_home.auto_service = 1;
  left = 400;
  while (!(u_l2.is_invalid(0) && u_l2.is_modified(1)) &&
         !waited_out(left, "the write-back and the upgrade did not complete")) tick();
  $display("[%0d] quiesce_release_busy: released with a write-back open", cycle);

  // Hold a recall in the NoC while quiesced, then drop quiesce_req
  settle("quiesce_release_busy");
  quiesce_req <= 1'b1;
  left = 100;
  while (!quiesce_ack && !waited_out(left, "no quiesce_ack from the idle unit")) tick();
  if (abort) return;
  done = u_home.commands_done;
  u_home.post(CMD_RECALL, 0, 1, FULL, 0);
  u_l2.post(ACT_LOAD, 2);
  repeat (20) tick();
  expect_true(u_home.commands_done == done && u_home.home_inbox.size() == 0,
              "the recall was answered during quiesce");
  expect_true(u_l2.forwards_seen[1] == 0, "a forward reached the L2 during quiesce");
  quiesce_req <= 1'b0;
  left = 400;
  while ((u_home.commands_done == done || !u_l2.is_shared(2)) &&
         !waited_out(left, "the recall and the load did not complete after quiesce_req fell")) tick();
  expect_true(u_l2.forwards_seen[1] == 1, "the held recall did not reach the L2");
  expect_true(u_home.owned_by(1, HOME) == FULL, "the recall did not return line 1");
  $display("[%0d] quiesce_release_busy: released with a recall held in the NoC", cycle);
endtask
