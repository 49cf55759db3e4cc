// Write-back refused with RspErr

// The NoC delivers the write-back to a slice that does not home the line. The
// RspErr ends the write-back window as FwdWBAck would, so the L2 gets its
// PutAck and the unit sends nothing more for the line.
task automatic case_writeback_error();
  int line = 3;
  int written_back;
  int seen;
  l2_do(ACT_STORE, line);
  expect_true(u_l2.is_modified(line), "the store did not complete");
  seen = u_l2.forwards_seen[line];
  u_home.answer_wb_error = 1;
  l2_do(ACT_EVICT, line);
  repeat (200) tick();
  written_back = u_home.requests_of[line][`BBL_REQ_WB];
  $display("[%0d] writeback_error: %0d ReqWB, %0d RspErr, L2 line released %0d", cycle,
           written_back, !u_home.answer_wb_error, u_l2.is_invalid(line));
  expect_true(!u_home.answer_wb_error, "no write-back reached the home");
  expect_true(written_back == 1, "the refused write-back was sent again");
  expect_true(u_l2.is_invalid(line), "the L2 did not get its PutAck after the RspErr");
  expect_true(u_l2.forwards_seen[line] == seen, "the L2 saw a forward for its write-back");

  // The unit then quiesces, because the RspErr closed the window
  quiesce_req <= 1'b1;
  repeat (100) begin
    if (quiesce_ack) break;
    tick();
  end
  expect_true(quiesce_ack, "no quiesce_ack after the refused write-back");
  dut_rst <= 1'b1;
  quiesce_req <= 1'b0;
  repeat (4) tick();
  dut_rst <= 1'b0;
  repeat (4) tick();

  // The words were lost with the write-back; the home model takes them back
  for (int word = 0; word < WORDS; word++) u_home.owner[line][word] = HOME;
  held_lose(line, FULL);
  l2_do(ACT_LOAD, 1);
  expect_true(u_l2.is_shared(1), "a load after the reset did not complete");
endtask
