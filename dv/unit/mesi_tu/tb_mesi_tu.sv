// Translation unit testbench

`include "bbl_defs.vh"

module tb_mesi_tu;
  import tb_mesi_tu_pkg::*;

  localparam int CASE_LIMIT = 200000;
  localparam int RANDOM_CYCLES = 40000;
  localparam int RANDOM_RUNS = 6;
  localparam longint TOTAL_LIMIT = 2000000;
  localparam int TU_ENTRIES = 8;
  localparam int CASES = 26 + RANDOM_RUNS;

  logic                               clk = 1'b0;
  logic                               tb_rst;
  logic                               dut_rst;
  logic                               quiesce_req;
  logic                               quiesce_ack;

  // Links
  logic                               m_req_valid;
  logic        [ `BBL_REQ_FLIT_W-1:0] m_req_flit;
  logic                               m_req_tx_ready;
  logic                               m_req_credit;
  logic                               m_req_rx_ready;
  logic                               s_fwd_valid;
  logic        [`BBL_HALF_FLIT_W-1:0] s_fwd_flit;
  logic                               s_fwd_tx_ready;
  logic                               s_fwd_credit;
  logic                               s_fwd_rx_ready;
  logic                               s_rsp_valid;
  logic        [`BBL_HALF_FLIT_W-1:0] s_rsp_flit;
  logic                               s_rsp_tx_ready;
  logic                               s_rsp_credit;
  logic                               s_rsp_rx_ready;
  logic                               m_rsp_valid;
  logic        [`BBL_HALF_FLIT_W-1:0] m_rsp_flit;
  logic                               m_rsp_tx_ready;
  logic                               m_rsp_credit;
  logic                               m_rsp_rx_ready;

  // L2 channels
  logic                               s_l2req_valid;
  logic                               s_l2req_ready;
  logic        [                 1:0] s_l2req_type;
  logic        [`BBL_LINE_ADDR_W-1:0] s_l2req_addr;
  logic        [     `BBL_LINE_W-1:0] s_l2req_data;
  logic        [     `BBL_MASK_W-1:0] s_l2req_poison;
  logic                               m_l2rsp_valid;
  logic                               m_l2rsp_ready;
  logic        [                 1:0] m_l2rsp_type;
  logic        [`BBL_LINE_ADDR_W-1:0] m_l2rsp_addr;
  logic        [     `BBL_LINE_W-1:0] m_l2rsp_data;
  logic        [     `BBL_MASK_W-1:0] m_l2rsp_poison;
  logic                               m_l2rsp_inv;
  logic                               m_l2fwd_valid;
  logic                               m_l2fwd_ready;
  logic        [                 1:0] m_l2fwd_type;
  logic        [`BBL_LINE_ADDR_W-1:0] m_l2fwd_addr;
  logic                               s_l2ans_valid;
  logic                               s_l2ans_ready;
  logic        [     `BBL_LINE_W-1:0] s_l2ans_data;
  logic        [     `BBL_MASK_W-1:0] s_l2ans_poison;
  logic                               s_l2ans_has_data;
  logic                               s_l2ans_dirty;

  int                                 passed;
  int                                 failed;
  int unsigned                        base_seed;
  int                                 only_case;
  longint                             case_start;
  bit                                 in_case;

  always #1 clk = ~clk;

  // Count cycles away from the sampling edge
  always @(negedge clk) cycle++;

  bbl_mesi_tu dut (
      .clk             (clk),
      .rst             (dut_rst),
      .agent_id        (4'(DUT_AGENT)),
      .m_req_valid     (m_req_valid),
      .m_req_flit      (m_req_flit),
      .m_req_tx_ready  (m_req_tx_ready),
      .m_req_credit    (m_req_credit),
      .m_req_rx_ready  (m_req_rx_ready),
      .s_fwd_valid     (s_fwd_valid),
      .s_fwd_flit      (s_fwd_flit),
      .s_fwd_tx_ready  (s_fwd_tx_ready),
      .s_fwd_credit    (s_fwd_credit),
      .s_fwd_rx_ready  (s_fwd_rx_ready),
      .s_rsp_valid     (s_rsp_valid),
      .s_rsp_flit      (s_rsp_flit),
      .s_rsp_tx_ready  (s_rsp_tx_ready),
      .s_rsp_credit    (s_rsp_credit),
      .s_rsp_rx_ready  (s_rsp_rx_ready),
      .m_rsp_valid     (m_rsp_valid),
      .m_rsp_flit      (m_rsp_flit),
      .m_rsp_tx_ready  (m_rsp_tx_ready),
      .m_rsp_credit    (m_rsp_credit),
      .m_rsp_rx_ready  (m_rsp_rx_ready),
      .s_l2req_valid   (s_l2req_valid),
      .s_l2req_ready   (s_l2req_ready),
      .s_l2req_type    (s_l2req_type),
      .s_l2req_addr    (s_l2req_addr),
      .s_l2req_data    (s_l2req_data),
      .s_l2req_poison  (s_l2req_poison),
      .m_l2rsp_valid   (m_l2rsp_valid),
      .m_l2rsp_ready   (m_l2rsp_ready),
      .m_l2rsp_type    (m_l2rsp_type),
      .m_l2rsp_addr    (m_l2rsp_addr),
      .m_l2rsp_data    (m_l2rsp_data),
      .m_l2rsp_poison  (m_l2rsp_poison),
      .m_l2rsp_inv     (m_l2rsp_inv),
      .m_l2fwd_valid   (m_l2fwd_valid),
      .m_l2fwd_ready   (m_l2fwd_ready),
      .m_l2fwd_type    (m_l2fwd_type),
      .m_l2fwd_addr    (m_l2fwd_addr),
      .s_l2ans_valid   (s_l2ans_valid),
      .s_l2ans_ready   (s_l2ans_ready),
      .s_l2ans_data    (s_l2ans_data),
      .s_l2ans_poison  (s_l2ans_poison),
      .s_l2ans_has_data(s_l2ans_has_data),
      .s_l2ans_dirty   (s_l2ans_dirty),
      .quiesce_req     (quiesce_req),
      .quiesce_ack     (quiesce_ack)
  );

  tb_mesi_l2 u_l2 (
      .clk             (clk),
      .rst             (tb_rst),
      .s_l2req_valid   (s_l2req_valid),
      .s_l2req_ready   (s_l2req_ready),
      .s_l2req_type    (s_l2req_type),
      .s_l2req_addr    (s_l2req_addr),
      .s_l2req_data    (s_l2req_data),
      .s_l2req_poison  (s_l2req_poison),
      .m_l2rsp_valid   (m_l2rsp_valid),
      .m_l2rsp_ready   (m_l2rsp_ready),
      .m_l2rsp_type    (m_l2rsp_type),
      .m_l2rsp_addr    (m_l2rsp_addr),
      .m_l2rsp_data    (m_l2rsp_data),
      .m_l2rsp_poison  (m_l2rsp_poison),
      .m_l2rsp_inv     (m_l2rsp_inv),
      .m_l2fwd_valid   (m_l2fwd_valid),
      .m_l2fwd_ready   (m_l2fwd_ready),
      .m_l2fwd_type    (m_l2fwd_type),
      .m_l2fwd_addr    (m_l2fwd_addr),
      .s_l2ans_valid   (s_l2ans_valid),
      .s_l2ans_ready   (s_l2ans_ready),
      .s_l2ans_data    (s_l2ans_data),
      .s_l2ans_poison  (s_l2ans_poison),
      .s_l2ans_has_data(s_l2ans_has_data),
      .s_l2ans_dirty   (s_l2ans_dirty)
  );

  tb_mesi_home u_home (
      .clk           (clk),
      .rst           (tb_rst),
      .m_req_valid   (m_req_valid),
      .m_req_flit    (m_req_flit),
      .m_req_tx_ready(m_req_tx_ready),
      .m_req_credit  (m_req_credit),
      .m_req_rx_ready(m_req_rx_ready),
      .s_fwd_valid   (s_fwd_valid),
      .s_fwd_flit    (s_fwd_flit),
      .s_fwd_tx_ready(s_fwd_tx_ready),
      .s_fwd_credit  (s_fwd_credit),
      .s_fwd_rx_ready(s_fwd_rx_ready),
      .s_rsp_valid   (s_rsp_valid),
      .s_rsp_flit    (s_rsp_flit),
      .s_rsp_tx_ready(s_rsp_tx_ready),
      .s_rsp_credit  (s_rsp_credit),
      .s_rsp_rx_ready(s_rsp_rx_ready),
      .m_rsp_valid   (m_rsp_valid),
      .m_rsp_flit    (m_rsp_flit),
      .m_rsp_tx_ready(m_rsp_tx_ready),
      .m_rsp_credit  (m_rsp_credit),
      .m_rsp_rx_ready(m_rsp_rx_ready)
  );

  // Trace every transfer with +verbose
  bit verbose;

  function automatic string flit_text(logic [`BBL_HALF_FLIT_W-1:0] flit);
    return $sformatf(
        "type %h src %0d dst %0d line %0d mask %h req %0d txn %0d htxn %0d half %0d",
        flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB],
        flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB],
        flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB],
        line_index(
            flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB]
        ),
        flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB],
        flit[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB],
        flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB],
        flit[`BBL_HDR_HTXN_MSB:`BBL_HDR_HTXN_LSB],
        flit[`BBL_HDR_HALF_BIT]
    );
  endfunction

  always @(posedge clk) begin
    if (verbose) begin
      if (s_l2req_valid && s_l2req_ready) begin
        $display("[%0d] l2 req %0d line %0d", cycle, s_l2req_type, line_index(s_l2req_addr));
      end
      if (m_req_valid) $display("[%0d] req   %s", cycle, flit_text(m_req_flit[`BBL_HDR_W-1:0]));
      if (s_fwd_valid) $display("[%0d] fwd   %s", cycle, flit_text(s_fwd_flit));
      if (s_rsp_valid) $display("[%0d] rsp   %s", cycle, flit_text(s_rsp_flit));
      if (m_rsp_valid) $display("[%0d] out   %s", cycle, flit_text(m_rsp_flit));
      if (m_l2rsp_valid && m_l2rsp_ready) begin
        $display("[%0d] l2 rsp %0d line %0d inv %0d poison %h", cycle, m_l2rsp_type, line_index(
                 m_l2rsp_addr), m_l2rsp_inv, m_l2rsp_poison);
      end
      if (m_l2fwd_valid && m_l2fwd_ready) begin
        $display("[%0d] l2 fwd %0d line %0d", cycle, m_l2fwd_type, line_index(m_l2fwd_addr));
      end
      if (s_l2ans_valid && s_l2ans_ready) begin
        $display("[%0d] l2 ans has_data %0d", cycle, s_l2ans_has_data);
      end
    end
  end

  // Trace each entry's state and line with +verbose
  logic [TU_ENTRIES*3-1:0] states_traced;

  always @(posedge clk) begin
    if (verbose && !dut_rst && dut.state_flat !== states_traced) begin
      automatic string text = "";
      for (int entry = 0; entry < TU_ENTRIES; entry++) begin
        if (dut.state_flat[entry*3+:3] != 0) begin
          text = {
            text,
            $sformatf(" %0d:%0d/line %0d", entry, dut.state_flat[entry*3+:3], line_index(
                      dut.addr_flat[entry*`BBL_LINE_ADDR_W+:`BBL_LINE_ADDR_W]))
          };
        end
      end
      $display("[%0d] entries%s", cycle, text);
    end
    if (verbose) states_traced <= dut.state_flat;
  end

  // Count the corner cases a run reached
  int deferrals;
  int use_once_marks;
  int copy_answers;
  int upgrade_passes;
  int stalls;

  always @(posedge clk) begin
    if (!dut_rst) begin
      deferrals += int'(dut.act_defer);
      use_once_marks += int'(dut.act_set_inv);
      copy_answers += int'(dut.copy_rd_en);
      stalls += int'(dut.u_fwd.cand_valid && dut.u_fwd.dec_stall);
    end
  end

  // Fail a hung case
  always @(posedge clk) begin
    if (in_case && !abort && (cycle - case_start > CASE_LIMIT)) begin
      fail("watchdog: the case made no progress");
      abort = 1;
    end
    if (cycle > TOTAL_LIMIT) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_mesi_tu: watchdog, the run made no progress");
    end
  end

  // Check the quiesce handshake in every cycle out of reset. The ready rule
  // looks one cycle back because s_l2req_ready is registered.
  logic   quiesce_seen;
  longint ack_fall_cycle;

  always @(posedge clk) begin
    if (dut_rst) begin
      quiesce_seen <= 1'b0;
    end else begin
      if (quiesce_ack && s_l2req_ready && s_l2req_valid) begin
        fail("L2 request taken while quiesce_ack is high");
      end else if (quiesce_ack && s_l2req_ready) begin
        fail("quiesce_ack and s_l2req_ready both high");
      end
      if (quiesce_seen && s_l2req_ready) begin
        fail("s_l2req_ready high in the cycle after quiesce_req was high");
      end
      if (quiesce_ack && s_fwd_rx_ready) fail("quiesce_ack with the forward rx_ready high");
      quiesce_seen <= quiesce_req;
    end
  end

  always @(negedge quiesce_ack) ack_fall_cycle = cycle;

  task automatic tick();
    @(posedge clk);
  endtask

  // Count down a bounded wait, and give up the case when it runs out
  function automatic bit waited_out(ref int left, input string text);
    if (abort) return 1;
    if (left-- > 0) return 0;
    fail({"timed out: ", text});
    abort = 1;
    return 1;
  endfunction

  task automatic wait_requests(int count);
    while (u_home.requests.size() < count && !abort) tick();
  endtask

  task automatic wait_expects();
    while (u_home.expects.size() != 0 && !abort) tick();
  endtask

  task automatic reset_all();
    tb_rst      <= 1'b1;
    dut_rst     <= 1'b1;
    quiesce_req <= 1'b0;
    repeat (4) tick();
    abort = 0;
    value_reset();
    u_l2.clear();
    u_home.clear();
    u_l2.random_ops       = 0;
    u_l2.allow_evict      = 1;
    u_l2.op_percent       = 10;
    u_l2.ready_percent    = 100;
    u_l2.answer_delay     = 3;
    u_l2.hold_answers     = 0;
    u_l2.hold_forwards    = 0;
    u_l2.hold_responses   = 0;
    u_l2.putm_keeps_data  = 1;
    u_home.auto_service   = 1;
    u_home.random_ops     = 0;
    u_home.op_percent     = 4;
    u_home.delay_max      = 12;
    u_home.credit_percent = 100;
    u_home.fwd_delay      = -1;
    u_home.rsp_delay      = -1;
    u_home.answer_error   = 0;
    u_home.answer_wb_error = 0;
    tb_rst  <= 1'b0;
    dut_rst <= 1'b0;
    repeat (4) tick();
  endtask

  // Compare the words kept outside the unit with the value model
  function automatic void check_held(int line);
    logic [15:0] outside = ~u_home.owned_by(line, DUT_AGENT) & held_known[line];
    logic [15:0] wrong = '0;
    int first = -1;
    for (int word = 0; word < WORDS; word++) begin
      if (outside[word] && (held_poison[line][word] !== poison_truth[line][word] ||
                            (!poison_truth[line][word] && held[line][word] !== truth[line][word]))) begin
        wrong[word] = 1'b1;
        if (first < 0) first = word;
      end
    end
    if (wrong != 0) begin
      fail($sformatf(
           "line %0d words %h kept wrong outside the unit: word %0d is %h poison %b, model %h poison %b",
           line, wrong, first, held[line][first], held_poison[line][first], truth[line][first],
           poison_truth[line][first]));
    end
  endfunction

  // Compare the L2 and the home with the value model
  task automatic check_coherence();
    for (int line = 0; line < LINES; line++) begin
      logic [15:0] dut_words = u_home.owned_by(line, DUT_AGENT);
      if (u_l2.is_modified(line)) begin
        u_l2.check_owned(line, "final");
        if (dut_words != FULL)
          fail($sformatf("L2 holds line %0d in M, home owners %h", line, dut_words));
      end else begin
        if (dut_words != 0) fail($sformatf("home thinks the unit owns line %0d", line));
      end
      if (u_l2.is_shared(line)) begin
        u_l2.check_owned(line, "final shared");
        if (!u_home.dut_sharer[line]) fail($sformatf("L2 shares line %0d unknown to home", line));
      end
      check_held(line);
    end
  endtask

  task automatic drain();
    int calm = 0;
    u_l2.random_ops   = 0;
    u_home.random_ops = 0;
    while (calm < 40 && !abort) begin
      tick();
      if (u_l2.quiet() && u_home.quiet()) calm++;
      else calm = 0;
    end
    if (!abort) check_coherence();
  endtask

  // Run a home operation and wait for it
  task automatic home_do(int kind, int agent, int line, logic [15:0] mask, bit flag);
    int target = u_home.commands_done + u_home.commands.size() + 1;
    u_home.post(kind, agent, line, mask, flag);
    while (u_home.commands_done < target && !abort) tick();
  endtask

  // Run a processor operation and wait until the line is stable
  task automatic l2_do(int kind, int line);
    u_l2.post(kind, line);
    tick();
    while ((u_l2.actions.size() != 0 || !u_l2.stable(line)) && !abort) tick();
  endtask

  task automatic expect_true(bit condition, string text);
    if (!condition) fail(text);
  endtask

  // Directed cases
  task automatic case_inv_in_is();
    u_home.auto_service = 0;
    u_l2.post(ACT_LOAD, 0);
    wait_requests(1);
    u_home.rsp_delay = 80;
    home_do(CMD_SERVE, 0, 0, 0, 0);
    u_home.rsp_delay = -1;
    u_home.fwd_delay = 0;
    home_do(CMD_CU_WRITE, 0, 0, 16'h0003, 0);
    u_home.fwd_delay = -1;
    expect_true(u_home.acks_seen == 1, "no RspInvAck for the FwdInv");
    expect_true(u_l2.fill_cycle[0] < 0, "the RspInvAck waited for the fill");
    u_l2.wait_stable(0);
    expect_true(u_l2.inv_fills[0] == 1, "the fill was not marked use-once");
    expect_true(u_l2.is_invalid(0), "the L2 kept the invalidated line");
    u_home.auto_service = 1;
    l2_do(ACT_LOAD, 0);
    expect_true(u_l2.is_shared(0), "the reload did not install the line");
  endtask

  task automatic case_inv_upgrade();
    l2_do(ACT_LOAD, 1);
    expect_true(u_l2.is_shared(1), "the load did not install the line");
    u_home.auto_service = 0;
    u_l2.post(ACT_STORE, 1);
    wait_requests(1);
    u_home.fwd_delay = 0;
    home_do(CMD_CU_WRITE, 0, 1, 16'h00F0, 0);
    u_home.fwd_delay = -1;
    expect_true(u_l2.upgrade_invs[1] == 1, "FwdInv did not reach the upgrading L2");
    home_do(CMD_SERVE, 0, 0, 0, 0);
    u_l2.wait_stable(1);
    expect_true(u_l2.is_modified(1), "the upgrade did not complete");
    u_home.auto_service = 1;
  endtask

  task automatic case_deferred_owner();
    u_home.auto_service = 0;
    u_l2.post(ACT_STORE, 2);
    wait_requests(1);
    u_home.rsp_delay = 80;
    home_do(CMD_SERVE, 0, 0, 0, 0);
    u_home.rsp_delay = -1;
    u_home.fwd_delay = 0;
    home_do(CMD_ACC_OWN, ACC_A, 2, FULL, 0);
    u_home.fwd_delay = -1;
    repeat (20) tick();
    expect_true(u_home.expects.size() == 1, "the deferred FwdReqO was answered early");
    expect_true(u_l2.fill_cycle[2] < 0, "the fill came before the forward");
    wait_expects();
    u_l2.wait_stable(2);
    expect_true(u_l2.fill_cycle[2] >= 0 && u_l2.getm_cycle[2] > u_l2.fill_cycle[2],
                "the deferred forward did not follow the fill");
    expect_true(u_l2.is_invalid(2), "the L2 kept the line after FwdGetM");
    u_home.auto_service = 1;
  endtask

  task automatic case_read_pending_owner();
    u_home.auto_service = 0;
    u_l2.post(ACT_STORE, 3);
    wait_requests(1);
    u_home.rsp_delay = 80;
    home_do(CMD_SERVE, 0, 0, 0, 0);
    u_home.rsp_delay = -1;
    u_home.fwd_delay = 0;
    home_do(CMD_ACC_READ, ACC_A, 3, 16'h0FF0, 1);
    u_home.fwd_delay = -1;
    wait_expects();
    expect_true(u_home.nacks_seen == 1, "FwdReqV was not nacked");
    expect_true(u_l2.fill_cycle[3] < 0, "the nack waited for the fill");
    u_l2.wait_stable(3);
    expect_true(u_l2.is_modified(3), "the store did not complete");
    u_home.auto_service = 1;
  endtask

  task automatic case_partial_owner();
    l2_do(ACT_STORE, 4);
    expect_true(u_l2.is_modified(4), "the store did not complete");
    home_do(CMD_ACC_OWN, ACC_A, 4, 16'h0F0F, 0);
    wait_expects();
    expect_true(u_l2.is_invalid(4), "the L2 kept a partly taken line");
    expect_true(u_home.owned_by(4, ACC_A) == 16'h0F0F, "accelerator words wrong");
    expect_true(u_home.owned_by(4, HOME) == 16'hF0F0, "returned words wrong");
    l2_do(ACT_STORE, 5);
    home_do(CMD_ACC_OWN, ACC_B, 5, 16'h00F0, 1);
    wait_expects();
    expect_true(u_l2.is_invalid(5), "the L2 kept a partly taken line");
  endtask

  task automatic case_reqs_keeps_shared();
    int sent;
    l2_do(ACT_STORE, 0);
    home_do(CMD_CPU_READ, 0, 0, 0, 0);
    wait_expects();
    expect_true(u_l2.is_shared(0), "the L2 did not keep S after FwdReqS");
    expect_true(u_home.dut_sharer[0], "the home lost the unit as sharer");
    sent = u_l2.requests_sent;
    l2_do(ACT_LOAD, 0);
    expect_true(u_l2.requests_sent == sent, "the load missed after FwdReqS");
  endtask

  task automatic case_writeback_window();
    int seen;
    l2_do(ACT_STORE, 1);
    expect_true(u_l2.is_modified(1), "the store did not complete");
    u_home.auto_service = 0;
    seen = u_l2.forwards_seen[1];
    u_l2.post(ACT_EVICT, 1);
    wait_requests(1);
    home_do(CMD_ACC_READ, ACC_A, 1, 16'h00FF, 0);
    wait_expects();
    expect_true(u_home.reads_seen == 1, "the home's FwdReqV was not answered from the copy");
    home_do(CMD_PRED_READ, ACC_B, 1, 16'hF0F0, 0);
    wait_expects();
    expect_true(u_home.nacks_seen == 1, "a predicted FwdReqV was answered from the copy");
    home_do(CMD_PRED_WRITE, ACC_B, 1, 16'hFF00, 0);
    wait_expects();
    expect_true(u_home.nacks_seen == 2, "FwdWTfwd was not nacked");
    home_do(CMD_RECALL, 0, 1, 16'h000F, 0);
    expect_true(u_l2.forwards_seen[1] == seen, "the L2 saw a forward during its write-back");
    expect_true(!u_l2.stable(1), "PutAck came before FwdWBAck");
    home_do(CMD_SERVE, 0, 0, 0, 0);
    u_l2.wait_stable(1);
    expect_true(u_l2.is_invalid(1), "the write-back did not complete");
    expect_true(u_l2.forwards_seen[1] == seen, "the L2 saw a forward during its write-back");
    u_home.auto_service = 1;
  endtask

  task automatic case_three_sources();
    int messages;
    int flits;
    home_do(CMD_ACC_OWN, ACC_A, 2, 16'h000F, 1);
    home_do(CMD_ACC_OWN, ACC_B, 2, 16'h0F00, 1);
    for (int word = 0; word < WORDS; word++) begin
      if (word < 4 || (word >= 8 && word < 12)) outside_write(2, word, rnd());
    end
    u_home.auto_service = 0;
    u_l2.post(ACT_LOAD, 2);
    wait_requests(1);
    messages = u_home.dut_messages[2];
    flits = u_home.dut_flits[2];
    u_home.source_delay[ACC_A] = 10;
    u_home.source_delay[ACC_B] = 40;
    u_home.source_delay[home_node(2)] = 25;
    home_do(CMD_SERVE, 0, 0, 0, 0);
    u_l2.wait_stable(2);
    u_home.source_delay[ACC_A] = -1;
    u_home.source_delay[ACC_B] = -1;
    u_home.source_delay[home_node(2)] = -1;
    expect_true(u_l2.is_shared(2), "the coalesced fill was not installed");
    expect_true(u_home.dut_messages[2] - messages == 3, "the fill did not come from three sources");
    expect_true(u_home.dut_flits[2] - flits == 4, "the three messages were not four flits");
    u_home.auto_service = 1;
  endtask

  task automatic case_quiesce_reset();
    longint release_cycle;
    int accepted;
    u_l2.random_ops   = 1;
    u_l2.op_percent   = 15;
    u_home.random_ops = 1;
    repeat (3000) tick();
    u_l2.random_ops = 0;
    while (!u_l2.quiet() && !abort) tick();
    for (int line = 0; line < LINES; line++) u_l2.post(ACT_EVICT, line);
    tick();
    while (!u_l2.quiet() && !abort) tick();
    $display("[%0d] quiesce_reset: L2 flushed, asking for quiesce", cycle);
    quiesce_req <= 1'b1;
    while (!quiesce_ack && !abort) tick();
    expect_true(!s_fwd_rx_ready, "quiesce_ack with the forward link open");
    // A home operation may be waiting on a forward that the NoC now holds, so
    // the posted operations queue behind it and run after the reset.
    u_home.random_ops = 0;
    u_home.dut_sharer[0] = 1;
    u_home.post(CMD_PRED_READ, ACC_A, 3, 16'h00FF, 0);
    u_home.post(CMD_PRED_WRITE, ACC_B, 4, FULL, 0);
    u_home.post(CMD_CU_WRITE, 0, 0, 16'h0001, 0);
    repeat (10) tick();
    $display("[%0d] quiesce_reset: resetting the unit alone", cycle);
    dut_rst     <= 1'b1;
    quiesce_req <= 1'b0;
    tick();
    accepted = u_l2.requests_sent;
    u_l2.post(ACT_LOAD, 4);
    repeat (8) begin
      tick();
      expect_true(!s_l2req_ready, "L2 request port ready in reset");
    end
    dut_rst <= 1'b0;
    tick();
    release_cycle = cycle;
    while (u_l2.requests_sent == accepted && !abort) tick();
    expect_true(u_l2.last_accept <= release_cycle + 1,
                "the request after reset was not taken in the first cycle");
    u_l2.wait_stable(4);
    wait_expects();
    while (u_home.busy && !abort) tick();
    expect_true(u_home.acks_seen >= 1, "the held FwdInv was not acknowledged");
  endtask

  task automatic case_error_poison();
    u_home.answer_error = 1;
    l2_do(ACT_LOAD, 3);
    u_home.answer_error = 0;
    expect_true(u_l2.last_poison[3] == FULL, "RspErr did not poison every word");
    expect_true(u_l2.is_invalid(3), "the L2 kept a poisoned line");
    l2_do(ACT_LOAD, 3);
    expect_true(u_l2.is_shared(3), "the reload failed");
  endtask

  task automatic case_wtfwd_nack();
    l2_do(ACT_STORE, 5);
    home_do(CMD_PRED_WRITE, ACC_B, 5, 16'hFF00, 0);
    home_do(CMD_PRED_WRITE, ACC_A, 5, 16'h0FF0, 0);
    wait_expects();
    expect_true(u_home.nacks_seen == 2, "FwdWTfwd was not nacked");
    expect_true(u_l2.is_modified(5), "FwdWTfwd disturbed the L2");
  endtask

  // Words poisoned at home reach the L2 marked and come back marked in every
  // message that returns L2 data
  task automatic case_poison_return();
    int seen_before[32];
    seen_before = u_home.poison_seen;

    // Fill in M with lost words, then a FwdReqS: RspS and RspRvkO
    // Poison three words inside the FwdReqO mask below, because each of the
    // two stores to the line overwrites one random word and clears its mark.
    poison_set(0, 16'h0B10);
    l2_do(ACT_STORE, 0);
    expect_true(u_l2.is_modified(0), "the poisoned fill was not installed");
    expect_true(u_l2.marks[0] == poison_truth[0], "the L2 did not keep the poison marks");
    home_do(CMD_CPU_READ, 0, 0, 0, 0);
    wait_expects();

    // Upgrade again and give part of the line away with data: RspOdata and RspRvkO
    l2_do(ACT_STORE, 0);
    home_do(CMD_ACC_OWN, ACC_A, 0, 16'h0F0F, 1);
    wait_expects();

    // The L2 answers a home FwdReqV, then a recall takes the rest: RspV and RspRvkO
    poison_set(2, 16'h8001);
    l2_do(ACT_STORE, 2);
    home_do(CMD_ACC_READ, ACC_B, 2, 16'hF00F, 0);
    wait_expects();
    home_do(CMD_RECALL, 0, 2, FULL, 0);

    // PutM carries the marks, and the write-back copy answers a FwdReqV
    poison_set(1, 16'h0003);
    l2_do(ACT_STORE, 1);
    u_home.auto_service = 0;
    u_l2.post(ACT_EVICT, 1);
    wait_requests(1);
    home_do(CMD_ACC_READ, ACC_A, 1, 16'h00FF, 0);
    wait_expects();
    home_do(CMD_SERVE, 0, 0, 0, 0);
    u_l2.wait_stable(1);
    u_home.auto_service = 1;

    $display(
        "[%0d] poison_return: poisoned words seen in RspS %0d, RspOdata %0d, RspV %0d, RspRvkO %0d, ReqWB %0d",
        cycle, u_home.poison_seen[`BBL_RSP_S] - seen_before[`BBL_RSP_S],
        u_home.poison_seen[`BBL_RSP_ODATA] - seen_before[`BBL_RSP_ODATA],
        u_home.poison_seen[`BBL_RSP_V] - seen_before[`BBL_RSP_V],
        u_home.poison_seen[`BBL_RSP_RVK_O] - seen_before[`BBL_RSP_RVK_O],
        u_home.poison_seen[`BBL_REQ_WB] - seen_before[`BBL_REQ_WB]);
    expect_true(u_home.poison_seen[`BBL_RSP_S] > seen_before[`BBL_RSP_S], "no poison in RspS");
    expect_true(u_home.poison_seen[`BBL_RSP_ODATA] > seen_before[`BBL_RSP_ODATA],
                "no poison in RspOdata");
    expect_true(u_home.poison_seen[`BBL_RSP_V] > seen_before[`BBL_RSP_V], "no poison in RspV");
    expect_true(u_home.poison_seen[`BBL_RSP_RVK_O] > seen_before[`BBL_RSP_RVK_O],
                "no poison in RspRvkO");
    expect_true(u_home.poison_seen[`BBL_REQ_WB] > seen_before[`BBL_REQ_WB], "no poison in ReqWB");
  endtask

  // Send the next request for a line in the cycle after the L2 takes the
  // previous answer
  task automatic case_request_after_answer();
    // Upgrade right after a shared fill
    u_l2.follow_at_once(ACT_STORE, 0, 0);
    l2_do(ACT_LOAD, 0);
    expect_true(u_l2.is_modified(0), "the upgrade after the shared fill did not complete");
    expect_true(u_home.requests_of[0][`BBL_REQ_S] == 1 &&
                u_home.requests_of[0][`BBL_REQ_ODATA] == 1,
                "the fill and the upgrade were not one ReqS and one ReqOdata");

    // Drop a shared copy right after its fill
    u_l2.follow_at_once(ACT_EVICT, 1, 0);
    l2_do(ACT_LOAD, 1);
    expect_true(u_l2.is_invalid(1), "PutS after the shared fill was not acknowledged");
    expect_true(u_home.requests_of[1][`BBL_REQ_S] == 1 &&
                u_home.requests_of[1][`BBL_REQ_WB] == 0, "PutS of a shared copy reached the home");

    // Write back right after an ownership fill
    u_l2.follow_at_once(ACT_EVICT, 2, 0);
    l2_do(ACT_STORE, 2);
    expect_true(u_l2.is_invalid(2), "PutM after the ownership fill was not acknowledged");
    expect_true(u_home.requests_of[2][`BBL_REQ_ODATA] == 1 &&
                u_home.requests_of[2][`BBL_REQ_WB] == 1,
                "the fill and the write-back were not one ReqOdata and one ReqWB");
    expect_true(u_home.owned_by(2, DUT_AGENT) == 0, "the home still names the unit as owner");

    // Read and write again right after a PutAck
    l2_do(ACT_STORE, 3);
    u_l2.follow_at_once(ACT_LOAD, 3, 0);
    l2_do(ACT_EVICT, 3);
    expect_true(u_l2.is_shared(3), "the load after the PutAck did not install the line");
    expect_true(u_home.requests_of[3][`BBL_REQ_WB] == 1 &&
                u_home.requests_of[3][`BBL_REQ_S] == 1,
                "the write-back and the reload were not one ReqWB and one ReqS");
    l2_do(ACT_STORE, 4);
    u_l2.follow_at_once(ACT_STORE, 4, 0);
    l2_do(ACT_EVICT, 4);
    expect_true(u_l2.is_modified(4), "the store after the PutAck did not complete");
    expect_true(u_home.requests_of[4][`BBL_REQ_ODATA] == 2,
                "the store after the PutAck sent no ReqOdata");
  endtask

  // Follow a use-once fill at once with a load or a store to the line
  task automatic use_once_then(int line, int kind);
    u_home.auto_service = 0;
    u_l2.follow_at_once(kind, line, 0);
    u_l2.post(ACT_LOAD, line);
    wait_requests(1);
    u_home.rsp_delay = 80;
    home_do(CMD_SERVE, 0, 0, 0, 0);
    u_home.rsp_delay = -1;
    u_home.fwd_delay = 0;
    home_do(CMD_CU_WRITE, 0, line, 16'h0003, 0);
    u_home.fwd_delay = -1;
    u_home.auto_service = 1;
    while (u_l2.follow_kind[line] >= 0 && !abort) tick();
    u_l2.wait_stable(line);
    expect_true(u_l2.inv_fills[line] == 1, "the fill was not marked use-once");
  endtask

  task automatic case_request_after_use_once();
    use_once_then(0, ACT_LOAD);
    expect_true(u_l2.is_shared(0), "the load after the use-once fill did not install the line");
    expect_true(u_home.requests_of[0][`BBL_REQ_S] == 2,
                "the load after the use-once fill sent no ReqS");
    use_once_then(1, ACT_STORE);
    expect_true(u_l2.is_modified(1), "the store after the use-once fill did not complete");
    expect_true(u_home.requests_of[1][`BBL_REQ_ODATA] == 1,
                "the store after the use-once fill sent no ReqOdata");
  endtask

  // Defer an owner forward behind a GetM, and send the L2's next request for
  // the line as soon as it takes the fill or the replayed forward
  task automatic replay_then(int line, int command, int kind, bit on_forward);
    u_home.auto_service = 0;
    u_l2.answer_delay = 30;
    u_l2.follow_at_once(kind, line, on_forward);
    u_l2.post(ACT_STORE, line);
    wait_requests(1);
    u_home.rsp_delay = 80;
    home_do(CMD_SERVE, 0, 0, 0, 0);
    u_home.rsp_delay = -1;
    u_home.auto_service = 1;
    u_home.fwd_delay = 0;
    home_do(command, ACC_A, line, FULL, 0);
    u_home.fwd_delay = -1;
    wait_expects();
    while (u_l2.follow_kind[line] >= 0 && !abort) tick();
    u_l2.wait_stable(line);
    u_l2.answer_delay = 3;
  endtask

  task automatic case_request_after_replay();
    replay_then(0, CMD_ACC_OWN, ACT_LOAD, 1);
    expect_true(u_l2.is_shared(0), "the load after the replayed FwdReqO did not install the line");
    expect_true(u_home.requests_of[0][`BBL_REQ_S] == 1, "the load after the replay sent no ReqS");
    replay_then(1, CMD_ACC_OWN, ACT_STORE, 1);
    expect_true(u_l2.is_modified(1), "the store after the replayed FwdReqO did not complete");
    expect_true(u_home.requests_of[1][`BBL_REQ_ODATA] == 2,
                "the store after the replay sent no ReqOdata");
    replay_then(2, CMD_CPU_READ, ACT_EVICT, 1);
    expect_true(u_l2.is_invalid(2), "PutS after the replayed FwdReqS was not acknowledged");
    expect_true(u_home.requests_of[2][`BBL_REQ_ODATA] == 1 &&
                u_home.requests_of[2][`BBL_REQ_WB] == 0,
                "PutS after the replayed FwdReqS reached the home");
    replay_then(3, CMD_CPU_READ, ACT_STORE, 1);
    expect_true(u_l2.is_modified(3), "the upgrade after the replayed FwdReqS did not complete");
    expect_true(u_home.requests_of[3][`BBL_REQ_ODATA] == 2,
                "the upgrade after the replay sent no ReqOdata");

    // Send a PutM while the forward waits, so its ReqWB finds the words given away
    replay_then(4, CMD_ACC_OWN, ACT_EVICT, 0);
    expect_true(u_l2.is_invalid(4), "PutM during the replay was not acknowledged");
    expect_true(u_l2.forwards_seen[4] == 1, "the replayed forward did not reach the L2");
    expect_true(u_home.requests_of[4][`BBL_REQ_WB] == 1, "PutM during the replay sent no ReqWB");
    expect_true(u_home.owned_by(4, ACC_A) == FULL, "the stale ReqWB changed the owners");
  endtask

  // Send forwards into the write-back window after the copy was given up
  task automatic case_writeback_released();
    int seen;
    int nacks;
    l2_do(ACT_STORE, 1);
    l2_do(ACT_STORE, 2);
    u_home.auto_service = 0;
    seen = u_l2.forwards_seen[1];
    u_l2.post(ACT_EVICT, 1);
    wait_requests(1);

    // Recall the words from the copy, then expect the predictions refused
    home_do(CMD_RECALL, 0, 1, FULL, 0);
    nacks = u_home.nacks_seen;
    home_do(CMD_PRED_READ, ACC_B, 1, 16'hF0F0, 0);
    wait_expects();
    expect_true(u_home.nacks_seen == nacks + 1,
                "a predicted FwdReqV after the recall was answered");
    home_do(CMD_PRED_WRITE, ACC_A, 1, 16'h0FF0, 0);
    wait_expects();
    expect_true(u_home.nacks_seen == nacks + 2,
                "a predicted FwdWTfwd after the recall was applied");
    home_do(CMD_SERVE, 0, 0, 0, 0);
    u_l2.wait_stable(1);
    expect_true(u_l2.is_invalid(1), "the write-back did not complete");

    // Make the unit a sharer with FwdReqS, so a write sends FwdInv into the window
    u_l2.post(ACT_EVICT, 2);
    wait_requests(1);
    home_do(CMD_CPU_READ, 0, 2, 0, 0);
    wait_expects();
    home_do(CMD_CU_WRITE, 0, 2, 16'h0100, 0);
    expect_true(u_home.acks_seen == 1,
                "the FwdInv in the write-back window was not acknowledged");
    home_do(CMD_SERVE, 0, 0, 0, 0);
    u_l2.wait_stable(2);
    expect_true(u_l2.is_invalid(2), "the write-back did not complete");
    expect_true(u_l2.forwards_seen[1] == seen && u_l2.forwards_seen[2] == 0,
                "the L2 saw a forward during its write-back");
    u_home.auto_service = 1;
  endtask

  // Offer one request for every line, one per cycle, and expect each taken in
  // the cycle it is offered
  task automatic request_burst(int kind, string name);
    longint span;
    u_l2.request_takes.delete();
    for (int line = 0; line < LINES; line++) u_l2.post(kind, line);
    while (u_l2.request_takes.size() < LINES && !abort) tick();
    if (abort) return;
    span = u_l2.request_takes[LINES-1] - u_l2.request_takes[0] + 1;
    $display("[%0d] l2_port_rate: %0d %s requests taken in %0d cycles", cycle, LINES, name, span);
    expect_true(span == LINES, {"the ", name, " requests were not taken one per cycle"});
    for (int line = 0; line < LINES; line++) u_l2.wait_stable(line);
  endtask

  // Hold answers at the L2, then offer them in consecutive cycles
  task automatic answer_burst(int count);
    longint span;
    longint first_three;
    u_l2.hold_answers = 1;
    for (int line = 0; line < count; line++) u_home.post(CMD_ACC_READ, ACC_A, line, FULL, 0);
    while (u_l2.answers.size() < count && !abort) tick();
    u_l2.answer_takes.delete();
    u_l2.hold_answers = 0;
    while (u_l2.answer_takes.size() < count && !abort) tick();
    if (abort) return;
    span = u_l2.answer_takes[count-1] - u_l2.answer_takes[0] + 1;
    first_three = u_l2.answer_takes[2] - u_l2.answer_takes[0] + 1;
    $display("[%0d] l2_port_rate: %0d answers taken in %0d cycles, the first three in %0d", cycle,
             count, span, first_three);
    expect_true(first_three == 3, "the first three answers were not taken in consecutive cycles");
    wait_expects();
  endtask

  task automatic case_l2_port_rate();
    repeat (20) tick();
    request_burst(ACT_LOAD, "GetS");
    for (int line = 0; line < LINES; line++) begin
      expect_true(u_l2.is_shared(line), "a load of the burst did not install its line");
    end
    request_burst(ACT_STORE, "GetM");
    for (int line = 0; line < LINES; line++) begin
      expect_true(u_l2.is_modified(line), "an upgrade of the burst did not complete");
    end
    answer_burst(4);
    request_burst(ACT_EVICT, "PutM");
    for (int line = 0; line < LINES; line++) begin
      expect_true(u_l2.is_invalid(line), "a write-back of the burst did not complete");
    end
  endtask

  task automatic case_random(int run);
    u_l2.random_ops       = 1;
    u_l2.op_percent       = 12 + 4 * run;
    u_l2.ready_percent    = (run % 2 == 0) ? 100 : 60;
    u_l2.answer_delay     = 2 + 3 * run;
    u_home.random_ops     = 1;
    u_home.op_percent     = 3 + run;
    u_home.credit_percent = (run % 2 == 0) ? 80 : 50;
    u_home.delay_max      = 8 + 8 * run;
    deferrals             = 0;
    use_once_marks        = 0;
    copy_answers          = 0;
    stalls                = 0;
    for (int step = 0; step < RANDOM_CYCLES && !abort; step += 2000) begin
      repeat (2000) tick();
      $display("[%0d] random %0d: %0d requests, %0d peer operations, %0d errors", cycle, run,
               u_l2.requests_sent, u_home.ops_done, errors);
    end
    upgrade_passes = 0;
    for (int line = 0; line < LINES; line++) upgrade_passes += u_l2.upgrade_invs[line];
    $display("[%0d] random %0d: %0d deferred, %0d use-once, %0d from copy, %0d upgrade FwdInv,",
             cycle, run, deferrals, use_once_marks, copy_answers, upgrade_passes);
    $display("[%0d] random %0d: %0d nacks, %0d reads, %0d acks, %0d forward stall cycles", cycle,
             run, u_home.nacks_seen, u_home.reads_seen, u_home.acks_seen, stalls);
  endtask

  `include "tb_mesi_tu_closure.svh"
  `include "tb_mesi_tu_replay.svh"
  `include "tb_mesi_tu_quiesce.svh"
  `include "tb_mesi_tu_port.svh"

  function automatic string case_name(int index);
    case (index)
      0: return "fwdinv_in_is";
      1: return "fwdinv_upgrade";
      2: return "deferred_fwd_reqo";
      3: return "fwdreqv_pending_owner";
      4: return "partial_fwd_reqo";
      5: return "fwdreqs_keeps_s";
      6: return "writeback_window";
      7: return "rsps_three_sources";
      8: return "quiesce_reset";
      9: return "rsp_err_poison";
      10: return "fwdwtfwd_nack";
      11 + RANDOM_RUNS: return "poison_return";
      12 + RANDOM_RUNS: return "request_after_answer";
      13 + RANDOM_RUNS: return "request_after_use_once";
      14 + RANDOM_RUNS: return "request_after_replay";
      15 + RANDOM_RUNS: return "writeback_released";
      16 + RANDOM_RUNS: return "l2_port_rate";
      17 + RANDOM_RUNS: return "writeback_error";
      18 + RANDOM_RUNS: return "replay_fwd_rvko";
      19 + RANDOM_RUNS: return "replay_fwd_reqs";
      20 + RANDOM_RUNS: return "replay_fwd_reqodata";
      21 + RANDOM_RUNS: return "replay_fwd_reqo";
      22 + RANDOM_RUNS: return "quiesce_release_idle";
      23 + RANDOM_RUNS: return "quiesce_release_busy";
      24 + RANDOM_RUNS: return "writeback_in_stage";
      25 + RANDOM_RUNS: return "writeback_at_port";
      default: return $sformatf("random_%0d", index - 11);
    endcase
  endfunction

  task automatic run_case(int index);
    int errors_before = errors;
    rng_seed(base_seed * 1000 + index);
    reset_all();
    case_start = cycle;
    in_case = 1;
    $display("[%0d] case %s: start", cycle, case_name(index));
    case (index)
      0: case_inv_in_is();
      1: case_inv_upgrade();
      2: case_deferred_owner();
      3: case_read_pending_owner();
      4: case_partial_owner();
      5: case_reqs_keeps_shared();
      6: case_writeback_window();
      7: case_three_sources();
      8: case_quiesce_reset();
      9: case_error_poison();
      10: case_wtfwd_nack();
      11 + RANDOM_RUNS: case_poison_return();
      12 + RANDOM_RUNS: case_request_after_answer();
      13 + RANDOM_RUNS: case_request_after_use_once();
      14 + RANDOM_RUNS: case_request_after_replay();
      15 + RANDOM_RUNS: case_writeback_released();
      16 + RANDOM_RUNS: case_l2_port_rate();
      17 + RANDOM_RUNS: case_writeback_error();
      18 + RANDOM_RUNS: case_replay_fwd_rvko();
      19 + RANDOM_RUNS: case_replay_fwd_reqs();
      20 + RANDOM_RUNS: case_replay_fwd_reqodata();
      21 + RANDOM_RUNS: case_replay_fwd_reqo();
      22 + RANDOM_RUNS: case_quiesce_release_idle();
      23 + RANDOM_RUNS: case_quiesce_release_busy();
      24 + RANDOM_RUNS: case_writeback_in_stage();
      25 + RANDOM_RUNS: case_writeback_at_port();
      default: case_random(index - 11);
    endcase
    drain();
    in_case = 0;
    if (abort) repeat (50) tick();
    if (errors == errors_before) begin
      passed++;
      $display("[%0d] case %s: pass", cycle, case_name(index));
    end else begin
      failed++;
      $display("[%0d] case %s: FAIL (%0d errors)", cycle, case_name(index), errors - errors_before);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", base_seed)) base_seed = 1;
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("case=%d", only_case)) only_case = -1;
    $display("tb_mesi_tu: seed %0d", base_seed);
    tb_rst = 1'b1;
    dut_rst = 1'b1;
    quiesce_req = 1'b0;
    for (int index = 0; index < CASES; index++) begin
      if (only_case < 0 || only_case == index) run_case(index);
    end

    // Fail a +case that names no case, so that it never reads as a clean run
    if (only_case >= CASES) begin
      $display("ERROR: +case=%0d names no case, the cases are 0 to %0d", only_case, CASES - 1);
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mesi_tu: %0d cases failed", failed);
    $finish;
  end

endmodule
