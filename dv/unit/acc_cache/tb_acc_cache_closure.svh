// Full queues, write-back copies, retry limits and register strobes

// ---------------------------------------------------------------------
// Internal events counted as evidence

int forward_retried[32];
int install_rejects = 0;
int resend_refused = 0;

always @(posedge clk) begin
  if (!rst) begin
    // Forward taken into P1 while the cache holds no response credit
    if (dut.fwd.result_valid && !dut.fwd.result_accept && !dut.fwd.result_defer &&
          rsp_owed >= `BBL_RSP_CREDITS) begin
      forward_retried[dut.fwd.cur_type]++;
    end

    if (dut.mshr.install_reject) install_rejects++;

    // Re-send of refused write-through words while the request link is full
    if (dut.mshr.resend_result && !dut.mshr.resend_accept &&
          req_owed >= `BBL_REQ_POOL_CREDITS) begin
      resend_refused++;
    end
  end
end

function automatic void clear_evidence();
  foreach (forward_retried[kind]) forward_retried[kind] = 0;
  install_rejects = 0;
  resend_refused  = 0;
endfunction

// Return one held response credit
task automatic return_response_credit();
  @(negedge clk);
  rsp_credit_hold = 1'b0;
  @(negedge clk);
  rsp_credit_hold = 1'b1;
endtask

// Let the held FwdWBAck of every line but one go
function automatic void release_acks_except(longint keep_line);
  for (int index = wback_held.size() - 1; index >= 0; index--) begin
    longint line = longint'(wback_held[index].flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB]);
    if (line != keep_line) begin
      int src = field(wback_held[index].flit, `BBL_HDR_SRC_LSB, `BBL_HDR_SRC_MSB);
      fwd_q[src].push_back(wback_held[index]);
      wback_held.delete(index);
    end
  end
endfunction

function automatic void release_all_acks();
  release_acks_except(-1);
endfunction

// ---------------------------------------------------------------------
// Forwards against a full response queue

task automatic test_full_response_queue();
  int     start_errors = errors;
  word_t  none                           [16];
  word_t  values                         [16];
  longint owned_line = 34'h0_4101;
  longint pending_line = 34'h0_4202;
  longint absent_base = 34'h0_4400;
  int     home = home_node(pending_line);
  longint since;
  int     waited = 0;
  int     answers = 0;
  for (int word = 0; word < 16; word++) begin
    none[word]   = 0;
    values[word] = 0;
  end
  fresh_start(32'h0000_0005);
  clear_evidence();

  // Own the whole line by an owning read
  load(owned_line, 1);
  drain("owning read");
  if (acc_owned_mask(owned_line) != 16'hFFFF) error("owning read did not own the line");

  // Defer two owner forwards behind a held grant
  hold_rsp[home] = 1'b1;
  store(pending_line, 0);
  store(pending_line, 2);
  fence(2'b10, 2'b00);
  wait_cycles(40);
  since = cycle;
  void'(forward(`BBL_FWD_RVK_O, pending_line, 16'h0001, AGENT, none));
  void'(forward(`BBL_FWD_REQ_ODATA, pending_line, 16'h0004, 7, none));
  wait_cycles(40);
  if (count_answers(`BBL_RSP_RVK_O, since) + count_answers(`BBL_RSP_ODATA, since) != 0) begin
    error("owner forward answered before the grant");
  end

  // Hold the response credits and queue invalidations and forwarded writes
  rsp_credit_hold = 1'b1;
  since = cycle;
  for (int index = 0; index < 8; index++) begin
    void'(forward(`BBL_FWD_INV, absent_base + index, 16'h00FF, AGENT, none));
  end
  values[3] = fresh_value();
  void'(forward(`BBL_FWD_WTFWD, owned_line, 16'h0008, 4, values));
  void'(forward(`BBL_FWD_INV, absent_base + 8, 16'hFF00, AGENT, none));
  void'(forward(`BBL_FWD_WTFWD, absent_base + 9, 16'h0001, 5, values));
  for (int index = 10; index < 13; index++) begin
    void'(forward(`BBL_FWD_INV, absent_base + index, 16'h0F0F, AGENT, none));
  end
  wait_cycles(120);
  $display("  response credits held: %0d flits sent, %0d answers logged", rsp_owed,
           answer_log.size());

  // Wake the deferred forwards while the queue is still full
  hold_rsp[home] = 1'b0;
  wait_cycles(120);

  // Return one credit at a time, so that each head forward finds the queue full
  while (active_records() > 0 && waited < 400) begin
    return_response_credit();
    wait_cycles(24);
    waited++;
  end
  rsp_credit_hold = 1'b0;
  wait_records("forwards behind the full response queue");
  drain("release behind the deferred forwards");
  answers = count_answers(`BBL_RSP_INV_ACK, since);
  $display(
      "  answers after the hold: %0d RspInvAck, %0d RspWT, %0d RspNack, %0d RspRvkO, %0d RspOdata",
      answers, count_answers(`BBL_RSP_WT, since), count_answers(`BBL_RSP_NACK, since),
      count_answers(`BBL_RSP_RVK_O, since), count_answers(`BBL_RSP_ODATA, since));
  if (answers != 12) error($sformatf("%0d RspInvAck for 12 FwdInv", answers));
  if (count_answers(`BBL_RSP_WT, since) != 1 || count_answers(`BBL_RSP_NACK, since) != 1) begin
    error("forwarded writes not answered once each");
  end
  if (count_answers(`BBL_RSP_RVK_O, since) != 1 || count_answers(`BBL_RSP_ODATA, since) != 1) begin
    error("deferred owner forwards not answered once each");
  end

  // Evidence of each full-queue case
  $display("  FwdInv taken with the response queue full: %0d", forward_retried[`BBL_FWD_INV]);
  $display("  FwdWTfwd taken with the response queue full: %0d", forward_retried[`BBL_FWD_WTFWD]);
  $display("  woken FwdRvkO and FwdReqOdata taken with the response queue full: %0d",
           forward_retried[`BBL_FWD_RVK_O] + forward_retried[`BBL_FWD_REQ_ODATA]);
  if (forward_retried[`BBL_FWD_INV] == 0) error("no FwdInv met a full response queue");
  if (forward_retried[`BBL_FWD_WTFWD] == 0) error("no FwdWTfwd met a full response queue");
  if (forward_retried[`BBL_FWD_RVK_O] + forward_retried[`BBL_FWD_REQ_ODATA] == 0) begin
    error("no woken forward met a full response queue");
  end

  // The forwarded write landed in the owned word, the others moved as asked
  ext_write(word_key(owned_line, 3), values[3]);
  set_home(word_key(owned_line, 3), values[3]);
  fence(2'b01, 2'b11);
  load(owned_line, 3);
  load(pending_line, 0);
  load(pending_line, 2);
  drain("loads after the full queue");
  report("forwards taken while the response queue is full", start_errors);
endtask

// ---------------------------------------------------------------------
// Install into a set with no usable way

task automatic test_install_without_victim();
  int     start_errors = errors;
  longint fill_lines            [9];
  longint pinned_set            [5];
  longint since;
  for (int index = 0; index < 9; index++) fill_lines[index] = 34'h0_5000 + 64 * index + 21;
  for (int index = 0; index < 5; index++) pinned_set[index] = 34'h0_5C00 + 64 * index + 23;
  fresh_start(32'h0);
  clear_evidence();

  // Own eight lines of one set; the last four evict owned lines whose acks wait
  wback_hold = 1'b1;
  for (int index = 0; index < 8; index++) begin
    store(fill_lines[index], 0);
    fence(2'b10, 2'b10);
  end
  drain("owned lines");
  wait_cycles(60);
  $display("  write-backs waiting for FwdWBAck: %0d", wback_held.size());
  if (wback_held.size() != 4)
    error($sformatf("%0d write-backs held, expected 4", wback_held.size()));

  // A read fill then finds every way owned and no free copy
  since = cycle;
  load(fill_lines[8], 1);
  drain("read fill into a set of owned ways");
  wait_cycles(60);
  $display("  read fill with every way owned and the copies full: %0d ReqV, %0d ReqWB",
           count_requests(`BBL_REQ_V, fill_lines[8], since), count_requests(`BBL_REQ_WB, -1, since
           ));
  if (count_requests(`BBL_REQ_V, fill_lines[8], since) != 1) error("read miss not sent once");
  if (count_requests(`BBL_REQ_WB, -1, since) != 0) error("write-back sent with no free copy");

  wback_hold = 1'b0;
  release_all_acks();
  wait_cycles(60);

  // An ownership miss is allocated while its set has valid ways, and its
  // grant is held at the owner. Three atomics then upgrade resident lines
  // with their answers held, so three ways are pinned, and a load of a
  // missing word of the fourth line must wait instead of pinning the last way.
  store(pinned_set[4], 0);
  fence(2'b10, 2'b10);
  for (int index = 1; index < 4; index++) load(pinned_set[index], 1);
  drain("resident lines");
  give_to(pinned_set[0], 16'h0001, 5);
  for (int index = 1; index < 4; index++) give_to(pinned_set[index], 16'h0001, 6);
  hold_rsp[5] = 1'b1;
  hold_rsp[6] = 1'b1;
  amo(pinned_set[0], 0, `BBL_AMO_ADD, 32'd3, 1'b0, 1'b0);
  wait_cycles(40);
  since = cycle;
  for (int index = 1; index < 4; index++)
    amo(pinned_set[index], 0, `BBL_AMO_ADD, 32'd4, 1'b0, 1'b0);
  wait_cycles(60);
  hold_rsp[home_node(pinned_set[4])] = 1'b1;
  load(pinned_set[4], 1);
  wait_cycles(100);
  $display("  upgrades held: %0d ReqOdata, %0d requests for the fourth line", count_requests(
           `BBL_REQ_ODATA, -1, since), count_requests(-1, pinned_set[4], since));
  if (count_requests(`BBL_REQ_ODATA, -1, since) != 3) error("upgrades not sent once each");
  if (count_requests(-1, pinned_set[4], since) != 0)
    error("fourth line read with three ways held");

  // The first grant takes the fourth way and writes back its owned word
  hold_rsp[5] = 1'b0;
  wait_cycles(300);
  $display("  installs rejected with one way free: %0d, ReqWB of the fourth line: %0d",
           install_rejects, count_requests(`BBL_REQ_WB, pinned_set[4], since));
  if (install_rejects != 0) error("install rejected while a way was free");
  if (count_requests(`BBL_REQ_WB, pinned_set[4], since) != 1)
    error("owned victim not written back");
  if (count_requests(`BBL_REQ_V, pinned_set[4], since) != 0)
    error("fourth line read with three ways held");
  hold_rsp[6] = 1'b0;
  hold_rsp[home_node(pinned_set[4])] = 1'b0;
  drain("atomics after the upgrades");
  wait_cycles(60);
  if (count_requests(`BBL_REQ_V, pinned_set[4], since) != 1)
    error("fourth line not read after the upgrades");

  // Every word reads back its last value
  for (int index = 0; index < 9; index++) load(fill_lines[index], 0);
  for (int index = 0; index < 5; index++) load(pinned_set[index], 0);
  drain("reload");
  report("installs into a set with no usable way", start_errors);
endtask

// ---------------------------------------------------------------------
// Re-send of refused write-through words against a full request link

task automatic test_resend_request_link_full();
  int     start_errors = errors;
  longint base = 34'h0_6000;
  longint line_w = 34'h0_6201;
  longint key = word_key(line_w, 0);
  longint since;
  int     waited = 0;
  // Only ReqWTfwd and FwdWTfwd are refused, and neither exists without prediction
  if (PRED_EN == 0) begin
    $display("  no write-through can be refused with PRED_EN 0, so the re-send case is not run");
    return;
  end
  fresh_start(32'h0000_0500);
  clear_evidence();
  latency_max = 1;

  // ACC14 owns word 0 of the first buffered line and refuses it once
  give_to(line_w, 16'h0001, 14);
  refuse_once[key] = 1'b1;
  hold_rsp[14] = 1'b1;
  store(line_w, 0);
  for (int index = 1; index < 8; index++) store(base + 64 * index, 0);
  drain("fill the buffer");

  // A ninth line writes out the first, whose refusal is held at ACC14
  req_credit_hold = 1'b1;
  since = cycle;
  store(base + 64 * 8, 0);
  while (count_requests(
      `BBL_REQ_WTFWD, line_w, since
  ) == 0 && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(40);

  // Read misses take the remaining credits and fill the request queue
  for (int index = 0; index < 20; index++) load(base + 64 * (9 + index) + index, 1);
  waited = 0;
  while (req_owed < `BBL_REQ_POOL_CREDITS && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(60);
  $display("  request link full: %0d flits without credit", req_owed);
  if (req_owed < `BBL_REQ_POOL_CREDITS) error("request link never filled");
  if (count_requests(`BBL_REQ_WTFWD, line_w, since) != 1) error("first line not written out");

  // The refusal arrives and the re-send finds no place
  hold_rsp[14] = 1'b0;
  wait_cycles(120);
  $display("  re-sends refused while the request link was full: %0d", resend_refused);
  if (resend_refused == 0) error("no re-send met a full request link");
  req_credit_hold = 1'b0;
  drain("traffic behind the re-send");
  fence(2'b10, 2'b00);
  drain("release");
  $display("  ReqWTfwd of the refused line: %0d", count_requests(`BBL_REQ_WTFWD, line_w, since));
  if (count_requests(`BBL_REQ_WTFWD, line_w, since) != 2) error("refused word not re-sent once");
  if (xval[key] != acc_latest(key)) error("re-sent word did not reach its owner");
  report("write-through re-send while the request link is full", start_errors);
endtask

// ---------------------------------------------------------------------
// Second write-back of a line whose first copy still waits

task automatic test_second_write_back();
  int     start_errors = errors;
  word_t  none                  [16];
  longint set_lines             [ 6];
  longint line_a;
  longint since;
  longint key;
  longint start;
  for (int word = 0; word < 16; word++) none[word] = 0;
  for (int index = 0; index < 6; index++) set_lines[index] = 34'h0_7000 + 64 * index + 9;
  line_a = set_lines[0];
  key = word_key(line_a, 2);
  fresh_start(32'h0);
  start = cycle;
  wback_hold = 1'b1;

  // Ways 0 to 3 fill in order, and the fifth line evicts way 0
  for (int index = 0; index < 5; index++) begin
    store(set_lines[index], 2);
    fence(2'b10, 2'b10);
    drain("own a line");
  end
  wait_cycles(60);
  if (wback_held.size() != 1 || count_requests(`BBL_REQ_WB, line_a, start) != 1) begin
    error("first write-back is not of line A");
  end

  // Own line A again while its first copy waits; its install evicts way 2
  since = cycle;
  store(line_a, 2);
  fence(2'b10, 2'b10);
  drain("own line A again");
  wait_cycles(60);
  release_acks_except(line_a);

  // Use ways 3 and 0, so that the tree names way 2 (line A)
  load(set_lines[3], 2);
  drain("use way 3");
  load(set_lines[4], 2);
  drain("use way 0");

  // The next owned line writes line A back a second time
  wb_request_hold = 1'b1;
  store(set_lines[5], 2);
  fence(2'b10, 2'b10);
  drain("own the sixth line");
  wait_cycles(60);
  $display("  write-backs of line A: %0d, first still waiting: %0d", count_requests(
           `BBL_REQ_WB, line_a, start) + (requests.size() > 0 ? 1 : 0), wback_held.size());
  if (requests.size() != 1 ||
        int'(requests[0].flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB]) != `BBL_REQ_WB ||
        longint'(requests[0].flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB]) != line_a) begin
    error("second write-back is not of line A");
  end

  // The home still names the cache, so an owner forward takes the newest copy
  void'(forward(`BBL_FWD_REQ_ODATA, line_a, 16'h0004, 3, none));
  wait_records("owner forward answered from the newest copy");
  if (xval[key] != acc_latest(key)) begin
    error($sformatf("copy answered %08h, latest write %08h", xval[key], acc_latest(key)));
  end

  // Both write-backs end
  wb_request_hold = 1'b0;
  wait_cycles(60);
  wback_hold = 1'b0;
  release_all_acks();
  wait_cycles(60);
  since = cycle;
  load(line_a, 2);
  drain("reload line A");
  if (count_requests(`BBL_REQ_V, line_a, since) != 1) error("line A still cached");
  report("second write-back of a line while its first copy waits", start_errors);
endtask

// ---------------------------------------------------------------------
// Nack count at the top of the retry limit

task automatic test_nack_count_limit();
  int     start_errors = errors;
  longint line = 34'h0_7400;
  longint key = word_key(line, 3);
  longint since;
  int     reads;
  int     waited = 0;
  fresh_start(32'h0);
  apb_write(`BBL_ACC_REG_CTRL, 32'd255);
  latency_max = 1;

  // An owner that nacks every round, with the highest limit
  touch(key);
  owner[key] = 2;
  xval[key] = home_val[key];
  nack_all = 1'b1;
  since = cycle;
  load(line, 3);
  drain("read at retry limit 255");
  reads = count_requests(`BBL_REQ_V, line, since);
  $display("  nacked rounds before ReqOdata: %0d", reads);
  if (reads != 255) error($sformatf("%0d ReqV before escalation, expected 255", reads));
  if (count_requests(`BBL_REQ_ODATA, line, since) != 1) error("no ReqOdata after 255 rounds");

  // A limit lowered below the rounds already nacked escalates at the next round
  line = 34'h0_7500;
  key  = word_key(line, 5);
  touch(key);
  owner[key] = 3;
  xval[key] = home_val[key];
  since = cycle;
  load(line, 5);
  while (count_requests(
      `BBL_REQ_V, line, since
  ) < 20 && waited < WAIT_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  apb_write(`BBL_ACC_REG_CTRL, 32'd8);
  reads  = count_requests(`BBL_REQ_V, line, since);
  waited = 0;
  while (count_requests(
      `BBL_REQ_ODATA, line, since
  ) == 0 && count_requests(
      `BBL_REQ_V, line, since
  ) < 300 && waited < WAIT_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  $display("  ReqV when the limit fell to 8: %0d, ReqV in all: %0d, ReqOdata: %0d", reads,
           count_requests(`BBL_REQ_V, line, since), count_requests(`BBL_REQ_ODATA, line, since));
  if (count_requests(
          `BBL_REQ_ODATA, line, since
      ) != 1 || count_requests(
          `BBL_REQ_V, line, since
      ) > reads + 2) begin
    error("read not escalated after the limit fell below its nacked rounds");
  end
  nack_all = 1'b0;
  drain("read after the limit fell");

  // Limit 0 escalates at the first re-send
  apb_write(`BBL_ACC_REG_CTRL, 32'd0);
  line = 34'h0_7600;
  key  = word_key(line, 7);
  touch(key);
  owner[key] = 3;
  xval[key] = home_val[key];
  nack_all = 1'b1;
  since = cycle;
  load(line, 7);
  waited = 0;
  while (count_requests(
      `BBL_REQ_ODATA, line, since
  ) == 0 && count_requests(
      `BBL_REQ_V, line, since
  ) < 300 && waited < WAIT_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  $display("  limit 0: ReqV %0d, ReqOdata %0d", count_requests(`BBL_REQ_V, line, since),
           count_requests(`BBL_REQ_ODATA, line, since));
  if (count_requests(
          `BBL_REQ_ODATA, line, since
      ) != 1 || count_requests(
          `BBL_REQ_V, line, since
      ) > 1) begin
    error("read at limit 0 not escalated at its first re-send");
  end
  nack_all = 1'b0;
  drain("read at limit 0");
  report("nack count at the retry limit", start_errors);
endtask

// ---------------------------------------------------------------------
// Byte strobes and unmapped offsets

task automatic check_register(logic [3:0] address, logic [31:0] expect_value, string what);
  logic [31:0] value;
  logic        slverr;
  apb_read(address, value, slverr);
  if (slverr || value != expect_value) begin
    error($sformatf("%s: reads %08h (pslverr %0b), expected %08h", what, value, slverr, expect_value
          ));
  end
endtask

task automatic strobe_write(logic [3:0] address, logic [31:0] data, logic [3:0] strobe);
  apb_pstrb <= strobe;
  apb_write(address, data);
  apb_pstrb <= 4'hF;
endtask

task automatic test_partial_register_writes();
  int          start_errors = errors;
  logic [31:0] stored = (PRED_EN != 0) ? 32'h0000_FFFF : 32'h0000_0D0D;
  logic [31:0] value;
  logic        slverr;
  int          unmapped = 0;
  fresh_start(32'h0);

  // CONFIG takes only the bytes whose strobe is set
  strobe_write(`BBL_ACC_REG_CONFIG, 32'hFFFF_FFFF, 4'b0001);
  check_register(`BBL_ACC_REG_CONFIG, 32'h0000_00FF & stored, "CONFIG after byte 0 alone");
  strobe_write(`BBL_ACC_REG_CONFIG, 32'h0000_A5C3, 4'b0010);
  check_register(`BBL_ACC_REG_CONFIG, 32'h0000_A5FF & stored, "CONFIG after byte 1 alone");
  strobe_write(`BBL_ACC_REG_CONFIG, 32'h0000_0000, 4'b1100);
  check_register(`BBL_ACC_REG_CONFIG, 32'h0000_A5FF & stored, "CONFIG after bytes 2 and 3");
  strobe_write(`BBL_ACC_REG_CONFIG, 32'h0000_1234, 4'b1101);
  check_register(`BBL_ACC_REG_CONFIG, 32'h0000_A534 & stored, "CONFIG with byte 1 clear");
  strobe_write(`BBL_ACC_REG_CONFIG, 32'h0000_5678, 4'b1110);
  check_register(`BBL_ACC_REG_CONFIG, 32'h0000_5634 & stored, "CONFIG with byte 0 clear");

  // A write of CTRL byte 0 alone starts no flush
  strobe_write(`BBL_ACC_REG_CTRL, 32'h0000_0310, 4'b0001);
  check_register(`BBL_ACC_REG_CTRL, 32'h0000_0010, "CTRL after byte 0 alone");
  apb_write(`BBL_ACC_REG_CTRL, 32'(`BBL_ACC_RETRY_RESET));

  // Offsets that name no register read as zero with pslverr and change nothing
  for (int offset = 0; offset < 16; offset++) begin
    if (offset % 4 == 0) continue;
    apb_read(4'(offset), value, slverr);
    if (!slverr || value != 0) begin
      error($sformatf("offset %0h reads %08h with pslverr %0b", offset, value, slverr));
    end
    apb_write(4'(offset), 32'hFFFF_FFFF);
    unmapped++;
  end
  $display("  unmapped offsets read and written: %0d", unmapped);
  check_register(`BBL_ACC_REG_CONFIG, 32'h0000_5634 & stored, "CONFIG after unmapped writes");
  check_register(`BBL_ACC_REG_CTRL, 32'(`BBL_ACC_RETRY_RESET), "CTRL after unmapped writes");
  apb_write(`BBL_ACC_REG_CONFIG, 32'h0);
  load(lines[0], 1);
  drain("load after the register writes");
  report("register byte strobes and unmapped offsets", start_errors);
endtask

// ---------------------------------------------------------------------
// Deferred forward behind requests that wait for the same install

task automatic test_deferred_behind_waiting();
  int     start_errors = errors;
  word_t  none                    [16];
  longint line = 34'h0_7802;
  int     home = home_node(line);
  longint key = word_key(line, 4);
  longint since;
  word_t  first_result;
  for (int word = 0; word < 16; word++) none[word] = 0;
  fresh_start(32'h0);

  // An atomic's grant is held while a second atomic and a store to the word
  // wait for its install, and a revoke of the word is deferred
  hold_rsp[home] = 1'b1;
  amo(line, 4, `BBL_AMO_ADD, 32'd5, 1'b0, 1'b0);
  amo(line, 4, `BBL_AMO_ADD, 32'd7, 1'b0, 1'b0);
  store(line, 4);
  amo(line, 4, `BBL_AMO_XOR, 32'h0000_0F0F, 1'b0, 1'b0);
  wait_cycles(40);
  first_result = acc_hist[key][1];
  since = cycle;
  void'(forward(`BBL_FWD_RVK_O, line, 16'h0010, AGENT, none));
  wait_cycles(40);
  if (count_answers(`BBL_RSP_RVK_O, since) != 0) error("owner forward answered before the data");

  // The revoke carries at least the first atomic's result
  hold_rsp[home] = 1'b0;
  drain("requests behind the install");
  wait_records("deferred revoke");
  $display("  deferred revoke answered with %08h, writes %p", home_val[key], acc_hist[key]);
  if (acc_index[value_key(key, home_val[key])] < 1) begin
    error($sformatf(
          "revoke answered %08h, older than the first atomic's %08h", home_val[key], first_result));
  end

  // Every write lands in order, wherever the word is owned at the end
  load(line, 4);
  fence(2'b10, 2'b10);
  drain("load after the revoke");
  report("deferred forward behind requests waiting for the install", start_errors);
endtask

// ---------------------------------------------------------------------
// Installs into a set whose ways are held by misses of lines that left them

localparam logic [31:0] OWNING_CONFIG = 32'h0000_0905;
localparam int INSTALL_BOUND = 1500;
localparam int SWEEP_WAIT = 400;
localparam int HELD_WAYS = 3;

longint pinned_lines[4];
longint other_lines[4];

// Name four lines of one set to pin and four unrelated lines of the same set
function automatic void name_set_lines(longint base);
  for (int index = 0; index < 4; index++) begin
    pinned_lines[index] = base + 64 * index;
    other_lines[index]  = base + 64 * (4 + index);
  end
endfunction

function automatic logic [15:0] request_mask(int type_code, longint line, longint since);
  logic [15:0] mask = '0;
  foreach (request_log[index]) begin
    if (request_log[index].at >= since && request_log[index].type_code == type_code &&
        request_log[index].line == line) begin
      mask = request_log[index].mask;
    end
  end
  return mask;
endfunction

// Owner forwards for the pending word alternate between a revoke and a transfer
function automatic int deferred_kind(int index);
  return (index % 2 == 0) ? `BBL_FWD_RVK_O : `BBL_FWD_REQ_ODATA;
endfunction

// Wait for a number of requests of one type and for the home to serve them
task automatic wait_requests(int type_code, longint since, int count, string what);
  int waited = 0;
  while ((count_requests(type_code, -1, since) < count || requests.size() > 0) &&
         waited < INSTALL_BOUND) begin
    @(posedge clk);
    waited++;
  end
  if (count_requests(type_code, -1, since) != count) begin
    error($sformatf("%s: %0d requests of type %0h, expected %0d", what, count_requests(
          type_code, -1, since), type_code, count));
  end
  wait_cycles(20);
endtask

// Write back every owned word and wait for CTRL.FLUSH to read 0
task automatic flush_within(string what);
  logic   [31:0] value;
  logic          slverr;
  longint        start;
  apb_write(`BBL_ACC_REG_CTRL, 32'h0000_0108);
  start = cycle;
  value = 32'h0000_0100;
  while (value[8] && cycle - start < INSTALL_BOUND) apb_read(`BBL_ACC_REG_CTRL, value, slverr);
  if (value[8]) error($sformatf("%s: FLUSH still running after %0d cycles", what, INSTALL_BOUND));
endtask

// Release the held grants and wait a bounded time for every completion
task automatic finish_installs(string what, int home, output bit done);
  longint start = cycle;
  int     rejects = install_rejects;
  hold_rsp[home] = 1'b0;
  release_grants();
  while ((dp_program.size() > 0 || expected.size() > 0) && cycle - start < INSTALL_BOUND) begin
    @(posedge clk);
  end
  done = (dp_program.size() == 0 && expected.size() == 0);
  $display("  %s: %0s after %0d cycles, %0d installs rejected", what,
           done ? "every request completed" : "requests still waiting", cycle - start,
           install_rejects - rejects);
  if (!done) begin
    dump_state();
    error($sformatf("%s: %0d requests not completed within %0d cycles", what,
                    expected.size() + dp_program.size(), INSTALL_BOUND));
    dp_program.delete();
    expected.delete();
  end
endtask

// Check word 14 of a pinned line as the home model sees it after its atomic
function automatic void check_word_14(longint line, bit forwarded, int kind, string what);
  longint key = word_key(line, 14);
  if (!forwarded) begin
    if (owner[key] != OWNER_HOME || home_val[key] != acc_latest(key)) begin
      error($sformatf("%s: line %0h word 14 owner %0d home %08h, expected the home with %08h",
                      what, line, owner[key], home_val[key], acc_latest(key)));
    end
  end else if (kind == `BBL_FWD_RVK_O) begin
    if (owner[key] != OWNER_HOME || home_val[key] != acc_latest(key)) begin
      error($sformatf("%s: revoke of line %0h word 14 left %08h at the home, atomic wrote %08h",
                      what, line, home_val[key], acc_latest(key)));
    end
  end else if ((owner[key] != 13 && owner[key] != OWNER_HOME) || xval[key] != acc_latest(key)) begin
    // Agent 13 hands the word back to the home after a while
    error($sformatf("%s: line %0h word 14 reached agent 13 as %08h, atomic wrote %08h", what, line,
                    xval[key], acc_latest(key)));
  end
endfunction

// Atomics whose lines are given away while their misses hold the ways
task automatic test_pinned_lines_given_away(int pinned, bit defer_word);
  int     start_errors = errors;
  word_t  none                     [16];
  int     home;
  int     held;
  longint since;
  longint misses_since;
  bit     done;
  string  name;
  for (int word = 0; word < 16; word++) none[word] = 0;
  held = (pinned < HELD_WAYS) ? pinned : HELD_WAYS;
  name = $sformatf("atomics after the lines of %0d pinned ways are given away", pinned);
  if (defer_word) name = {name, ", word 14 forwarded"};
  name_set_lines(34'h0_6021);
  home = home_node(pinned_lines[0]);
  fresh_start(OWNING_CONFIG);
  clear_evidence();

  // Own word 1 of each pinned line by a buffered store
  since = cycle;
  for (int index = 0; index < pinned; index++) begin
    store(pinned_lines[index], 1);
    fence(2'b10, 2'b10);
  end
  drain("stores to word 1", INSTALL_BOUND);
  for (int index = 0; index < pinned; index++) begin
    if (request_mask(`BBL_REQ_O, pinned_lines[index], since) != 16'h0002 ||
        acc_owned_mask(pinned_lines[index]) != 16'h0002) begin
      error($sformatf("line %0h: word 1 not owned by ReqO", pinned_lines[index]));
    end
  end

  // Fill the other ways with valid lines
  if (pinned < 4) begin
    apb_write(`BBL_ACC_REG_CONFIG, 32'h0);
    for (int index = 0; index < 4 - pinned; index++) load(other_lines[index], 14);
    drain("valid lines in the other ways", INSTALL_BOUND);
    apb_write(`BBL_ACC_REG_CONFIG, OWNING_CONFIG);
  end

  // Hold the grants of one atomic per line, each a miss on a resident line.
  // Three misses hold their ways, and a fourth waits for one of them to install.
  hold_rsp[home] = 1'b1;
  misses_since = cycle;
  for (int index = 0; index < pinned; index++) begin
    amo(pinned_lines[index], 14, `BBL_AMO_ADD, 32'd1, 1'b0, 1'b0);
  end
  wait_requests(`BBL_REQ_ODATA, misses_since, held, "atomics on word 14");
  for (int index = 0; index < held; index++) begin
    if (request_mask(`BBL_REQ_ODATA, pinned_lines[index], misses_since) != 16'h4000) begin
      error($sformatf("line %0h: atomic did not ask for word 14 alone", pinned_lines[index]));
    end
  end
  for (int index = held; index < pinned; index++) begin
    if (count_requests(-1, pinned_lines[index], misses_since) != 0) begin
      error($sformatf("line %0h: atomic missed with three ways held", pinned_lines[index]));
    end
  end

  // Give word 1 away, which is not pending and must be answered at once
  since = cycle;
  for (int index = 0; index < pinned; index++) begin
    void'(forward(`BBL_FWD_REQ_O, pinned_lines[index], 16'h0002, 13, none));
  end
  wait_records("FwdReqO of word 1", INSTALL_BOUND);
  if (count_answers(`BBL_RSP_O, since) != pinned) begin
    error($sformatf("%0d RspO for %0d FwdReqO of word 1", count_answers(`BBL_RSP_O, since), pinned
          ));
  end

  // Ask for the pending word too, so that the forward waits for the install
  if (defer_word) begin
    since = cycle;
    for (int index = 0; index < held; index++) begin
      void'(forward(deferred_kind(index), pinned_lines[index], 16'h4000, 13, none));
    end
    wait_cycles(60);
    if (count_answers(`BBL_RSP_RVK_O, since) + count_answers(`BBL_RSP_ODATA, since) != 0) begin
      error("owner forward of word 14 answered before its grant");
    end
  end

  finish_installs(name, home, done);
  if (defer_word) wait_records("deferred forwards of word 14", INSTALL_BOUND);
  if (!done) begin
    report(name, start_errors);
    return;
  end

  // Follow word 14 to its owner, then read every line back
  for (int index = held; index < pinned; index++) begin
    if (request_mask(`BBL_REQ_ODATA, pinned_lines[index], misses_since) != 16'h4000) begin
      error($sformatf("line %0h: waiting atomic did not ask for word 14", pinned_lines[index]));
    end
  end
  if (defer_word) begin
    for (int index = 0; index < held; index++) begin
      check_word_14(pinned_lines[index], 1'b1, deferred_kind(index), name);
    end
    for (int index = held; index < pinned; index++) begin
      if (acc_owned_mask(pinned_lines[index]) != 16'h4000) begin
        error($sformatf("line %0h: home sees words %h owned after the atomic, expected 4000",
                        pinned_lines[index], acc_owned_mask(pinned_lines[index])));
      end
    end
  end else begin
    for (int index = 0; index < pinned; index++) begin
      if (acc_owned_mask(pinned_lines[index]) != 16'h4000) begin
        error($sformatf("line %0h: home sees words %h owned after the atomic, expected 4000",
                        pinned_lines[index], acc_owned_mask(pinned_lines[index])));
      end
    end
    since = cycle;
    flush_within(name);
    if (count_requests(`BBL_REQ_WB, -1, since) != pinned) begin
      error($sformatf("FLUSH sent %0d ReqWB for %0d owned words", count_requests(
            `BBL_REQ_WB, -1, since), pinned));
    end
    for (int index = 0; index < pinned; index++) check_word_14(pinned_lines[index], 1'b0, 0, name);
  end
  since = cycle;
  for (int index = 0; index < pinned; index++) load(pinned_lines[index], 14);
  for (int index = 0; index < 4 - pinned; index++) load(other_lines[index], 14);
  drain("word 14 read back", INSTALL_BOUND);
  if (!defer_word) begin
    for (int index = 0; index < pinned; index++) begin
      if (count_requests(-1, pinned_lines[index], since) != 0) begin
        error($sformatf("line %0h: written-back word 14 not kept valid", pinned_lines[index]));
      end
    end
  end
  report(name, start_errors);
endtask

// Atomics on lines that the epoch sweep clears while their misses hold the ways
task automatic test_pinned_lines_swept(int acquires, int pinned, bit defer_word);
  int            start_errors = errors;
  word_t         none                     [16];
  int            home;
  int            held;
  longint        since;
  longint        misses_since;
  longint        sweep_start;
  logic   [31:0] status;
  bit            done;
  string         name;
  for (int word = 0; word < 16; word++) none[word] = 0;
  held = (pinned < HELD_WAYS) ? pinned : HELD_WAYS;
  name = $sformatf("atomics on %0d pinned lines cleared by the sweep after %0d acquires", pinned,
                   acquires);
  if (defer_word) name = {name, ", word 14 forwarded"};

  // Use set 63, which the sweep visits last
  name_set_lines(34'h0_607F);
  home = home_node(pinned_lines[0]);
  fresh_start(OWNING_CONFIG);
  clear_evidence();

  // Run the earlier acquires
  for (int index = 0; index < acquires; index++) fence(2'b11, 2'b11);
  drain("earlier acquires", INSTALL_BOUND);

  // Own each line by a read, then write it back so that it stays as valid words
  since = cycle;
  for (int index = 0; index < pinned; index++) load(pinned_lines[index], 7);
  drain("owning reads", INSTALL_BOUND);
  for (int index = 0; index < pinned; index++) begin
    if (request_mask(`BBL_REQ_ODATA, pinned_lines[index], since) != 16'hFFFF) begin
      error($sformatf("line %0h: read did not ask for the whole line", pinned_lines[index]));
    end
  end
  since = cycle;
  flush_within("write-back of the read lines");
  if (count_requests(`BBL_REQ_WB, -1, since) != pinned) begin
    error($sformatf("FLUSH sent %0d ReqWB for %0d owned lines", count_requests(
          `BBL_REQ_WB, -1, since), pinned));
  end

  // Start the sweep and miss on every line while it still hits, with the grants
  // held. The misses of three lines hold their ways, and a fourth waits.
  for (int index = 0; index < pinned; index++) hold_grant_line[pinned_lines[index]] = 1'b1;
  sweep_start = cycle;
  fence(2'b11, 2'b11);
  misses_since = cycle;
  load(pinned_lines[0], 7);
  for (int index = 1; index < pinned; index++) begin
    amo(pinned_lines[index], 14, `BBL_AMO_ADD, 32'd1, 1'b0, 1'b0);
  end
  if (pinned == 4) amo(pinned_lines[0], 14, `BBL_AMO_ADD, 32'd1, 1'b0, 1'b0);
  wait_requests(`BBL_REQ_ODATA, misses_since, held, "misses after the acquire");
  for (int index = held; index < pinned; index++) begin
    if (count_requests(-1, pinned_lines[index], misses_since) != 0) begin
      error($sformatf("line %0h: atomic missed with three ways held", pinned_lines[index]));
    end
  end
  read_status(status);
  $display("  misses sent %0d cycles after the acquire, sweep %0s", cycle - sweep_start,
           status[1] ? "running" : "over");
  if (!status[1]) error("sweep over before the misses were sent");

  // Read unrelated lines into the free ways, valid in the new epoch. They are
  // queued ahead of the atomic on L0, which would hold them back until its
  // install. With three ways held, the read waits for an install instead.
  if (pinned < 4) begin
    since = cycle;
    apb_write(`BBL_ACC_REG_CONFIG, 32'h0);
    for (int index = 0; index < 4 - pinned; index++) load(other_lines[index], 14);
    if (pinned < HELD_WAYS) begin
      wait_requests(`BBL_REQ_V, since, 4 - pinned, "reads of the other ways");
    end else begin
      wait_cycles(60);
      if (count_requests(-1, other_lines[0], since) != 0) error("read sent with three ways held");
    end
    apb_write(`BBL_ACC_REG_CONFIG, OWNING_CONFIG);
    amo(pinned_lines[0], 14, `BBL_AMO_ADD, 32'd1, 1'b0, 1'b0);
  end

  // Ask for each pending word 14, so that the forward waits for the install
  if (defer_word) begin
    since = cycle;
    for (int index = 1; index < held; index++) begin
      void'(forward(deferred_kind(index), pinned_lines[index], 16'h4000, 13, none));
    end
  end

  // Let the grants go once the sweep is over. A sweep that waits for the
  // pending misses is not an error, so the grants also go after a while.
  while (status[1] && cycle - sweep_start < SWEEP_WAIT) read_status(status);
  $display("  grants sent %0d cycles after the acquire, sweep %0s", cycle - sweep_start,
           status[1] ? "still running" : "over");
  if (defer_word &&
      count_answers(`BBL_RSP_RVK_O, since) + count_answers(`BBL_RSP_ODATA, since) != 0) begin
    error("owner forward of word 14 answered before its grant");
  end
  finish_installs(name, home, done);
  if (defer_word) wait_records("deferred forwards of word 14", INSTALL_BOUND);
  if (request_mask(`BBL_REQ_ODATA, pinned_lines[0], misses_since) != 16'hFFFF) begin
    error("load after the acquire did not ask for the whole line");
  end
  for (int index = 1; index < pinned; index++) begin
    if (request_mask(`BBL_REQ_ODATA, pinned_lines[index], misses_since) != 16'h4000) begin
      error($sformatf("line %0h: atomic did not ask for word 14 alone", pinned_lines[index]));
    end
  end
  if (!done) begin
    report(name, start_errors);
    return;
  end

  // Follow word 14 to its owner, then read every line back
  if (defer_word) begin
    for (int index = 1; index < held; index++) begin
      check_word_14(pinned_lines[index], 1'b1, deferred_kind(index), name);
    end
  end
  if (acc_owned_mask(pinned_lines[0]) != 16'hFFFF) begin
    error($sformatf("line %0h: home sees words %h owned after the load, expected ffff",
                    pinned_lines[0], acc_owned_mask(pinned_lines[0])));
  end
  for (int index = 1; index < pinned; index++) begin
    logic [15:0] want = (defer_word && index < held) ? 16'h0000 : 16'h4000;
    if (acc_owned_mask(pinned_lines[index]) != want) begin
      error($sformatf("line %0h: home sees words %h owned after the atomic, expected %h",
                      pinned_lines[index], acc_owned_mask(pinned_lines[index]), want));
    end
  end
  flush_within(name);
  check_word_14(pinned_lines[0], 1'b0, 0, name);
  for (int index = 1; index < pinned; index++) begin
    if (!defer_word || index >= held || deferred_kind(index) == `BBL_FWD_RVK_O) begin
      check_word_14(pinned_lines[index], 1'b0, 0, name);
    end
  end
  for (int index = 0; index < pinned; index++) load(pinned_lines[index], 14);
  for (int index = 0; index < 4 - pinned; index++) load(other_lines[index], 14);
  drain("word 14 read back", INSTALL_BOUND);
  report(name, start_errors);
endtask
