// TSB unit testbench

`include "bbl_defs.vh"

module tb_tsb;

  localparam int ENTRIES = `BBL_TSB_ENTRIES;
  localparam int IDX_W = `BBL_TSB_IDX_W;
  localparam int LINE_W = `BBL_LINE_ADDR_W;
  localparam int SET_W = 9;
  localparam int COUNT_W = 5;
  localparam int WAYS = 16;
  localparam int WB_SLOTS = 8;
  localparam int SENDERS = 4;
  localparam int WATCHDOG = 40000;

  // Model entry states
  localparam int M_FREE = 0;
  localparam int M_OWNER = 1;
  localparam int M_WAIT_LINE = 2;
  localparam int M_WAIT_SET = 3;
  localparam int M_READY = 4;

  // Operation kinds
  localparam int K_REQ = 0;
  localparam int K_WAKE = 1;
  localparam int K_DONE = 2;
  localparam int K_MAINT = 3;
  localparam int K_AMO = 5;

  // Decisions taken in S1
  localparam int ACT_NONE = 0;
  localparam int ACT_OWNER = 1;
  localparam int ACT_WAIT_LINE = 2;
  localparam int ACT_WAIT_SET = 3;
  localparam int ACT_RETIRE = 4;
  localparam int ACT_AMO_READ = 5;
  localparam int ACT_AMO_KEEP = 6;

  logic clk = 1'b0;
  logic rst;

  always #5 clk = !clk;

  // DUT ports
  logic [LINE_W-1:0] s1_lookup_addr;
  logic [SET_W-1:0] s1_lookup_set;
  logic [WAYS-1:0] tsb_held_ways;
  logic tsb_match;
  logic tsb_match_owner;
  logic [IDX_W-1:0] tsb_match_idx;
  logic [IDX_W-1:0] tsb_free_idx;
  logic s4_tsb_alloc;
  logic [IDX_W-1:0] s4_tsb_idx;
  logic s4_tsb_waiter;
  logic s4_tsb_set_waiter;
  logic [2:0] s4_tsb_kind;
  logic [`BBL_MSG_W-1:0] s4_tsb_type;
  logic [`BBL_AGENT_W-1:0] s4_tsb_src;
  logic [`BBL_CLASS_W-1:0] s4_tsb_class;
  logic [`BBL_TXN_W-1:0] s4_tsb_txn;
  logic [LINE_W-1:0] s4_tsb_addr;
  logic [SET_W-1:0] s4_tsb_set;
  logic [15:0] s4_tsb_mask;
  logic [`BBL_AMO_W-1:0] s4_tsb_amo;
  logic [2:0] s4_tsb_slot;
  logic s4_tsb_has_slot;
  logic [COUNT_W-1:0] s4_tsb_count;
  logic s4_tsb_wait_mem;
  logic s4_tsb_has_victim;
  logic [LINE_W-1:0] s4_tsb_victim_addr;
  logic [3:0] s4_tsb_victim_way;
  logic [3:0] s4_tsb_way;
  logic [2:0] s4_tsb_wb_slot;
  logic [15:0] s4_tsb_write_mask;
  logic s4_tsb_rvk_class_cpu;
  logic s4_tsb_taken;
  logic s4_tsb_operand_valid;
  logic [63:0] s4_tsb_operand;
  logic [1:0] s4_tsb_operand_poison;
  logic tsb_operand_rd_en;
  logic [IDX_W-1:0] tsb_operand_rd_idx;
  logic [63:0] tsb_operand_rd_data;
  logic [1:0] tsb_operand_rd_poison;
  logic s4_tsb_retire;
  logic [IDX_W-1:0] s4_tsb_retire_idx;
  logic s4_tsb_way_free;
  logic tsb_pay_rd_en;
  logic [IDX_W-1:0] tsb_pay_rd_idx;
  logic [`BBL_LINE_W-1:0] tsb_pay_rd_data;
  logic [15:0] tsb_pay_rd_poison;
  logic [2:0] ent_kind;
  logic [SET_W-1:0] ent_set;
  logic [3:0] ent_way;
  logic ent_has_victim;
  logic [LINE_W-1:0] ent_victim_addr;
  logic [3:0] ent_victim_way;
  logic [2:0] ent_wb_slot;
  logic [15:0] ent_write_mask;
  logic ent_rvk_class_cpu;
  logic rsp_valid;
  logic [`BBL_HALF_FLIT_W-1:0] rsp_flit;
  logic wbd_valid;
  logic [2:0] wbd_slot;
  logic wbd_half;
  logic [7:0] wbd_mask;
  logic [255:0] wbd_data;
  logic [7:0] wbd_poison;
  logic wb_ready;
  logic [2:0] wb_ready_slot;
  logic fill_valid;
  logic [IDX_W-1:0] fill_tsb;
  logic fill_half;
  logic [255:0] fill_data;
  logic [7:0] fill_poison;
  logic fill_ready;
  logic op_valid;
  logic [2:0] op_kind;
  logic [`BBL_MSG_W-1:0] op_type;
  logic [`BBL_AGENT_W-1:0] op_src;
  logic [`BBL_CLASS_W-1:0] op_class;
  logic [`BBL_TXN_W-1:0] op_txn;
  logic [LINE_W-1:0] op_addr;
  logic [15:0] op_mask;
  logic [`BBL_AMO_W-1:0] op_amo;
  logic [IDX_W-1:0] op_tsb;
  logic [2:0] op_slot;
  logic op_has_slot;
  logic op_ready;
  logic retire_valid;
  logic [`BBL_CLASS_W-1:0] retire_class;
  logic [IDX_W:0] busy_count;
  logic sink_err_pulse;

  bbl_tsb dut (
      .clk                  (clk),
      .rst                  (rst),
      .s1_lookup_addr       (s1_lookup_addr),
      .s1_lookup_set        (s1_lookup_set),
      .tsb_held_ways        (tsb_held_ways),
      .tsb_match            (tsb_match),
      .tsb_match_owner      (tsb_match_owner),
      .tsb_match_idx        (tsb_match_idx),
      .tsb_free_idx         (tsb_free_idx),
      .s4_tsb_alloc         (s4_tsb_alloc),
      .s4_tsb_idx           (s4_tsb_idx),
      .s4_tsb_waiter        (s4_tsb_waiter),
      .s4_tsb_set_waiter    (s4_tsb_set_waiter),
      .s4_tsb_kind          (s4_tsb_kind),
      .s4_tsb_type          (s4_tsb_type),
      .s4_tsb_src           (s4_tsb_src),
      .s4_tsb_class         (s4_tsb_class),
      .s4_tsb_txn           (s4_tsb_txn),
      .s4_tsb_addr          (s4_tsb_addr),
      .s4_tsb_set           (s4_tsb_set),
      .s4_tsb_mask          (s4_tsb_mask),
      .s4_tsb_amo           (s4_tsb_amo),
      .s4_tsb_slot          (s4_tsb_slot),
      .s4_tsb_has_slot      (s4_tsb_has_slot),
      .s4_tsb_count         (s4_tsb_count),
      .s4_tsb_wait_mem      (s4_tsb_wait_mem),
      .s4_tsb_has_victim    (s4_tsb_has_victim),
      .s4_tsb_victim_addr   (s4_tsb_victim_addr),
      .s4_tsb_victim_way    (s4_tsb_victim_way),
      .s4_tsb_way           (s4_tsb_way),
      .s4_tsb_wb_slot       (s4_tsb_wb_slot),
      .s4_tsb_write_mask    (s4_tsb_write_mask),
      .s4_tsb_rvk_class_cpu (s4_tsb_rvk_class_cpu),
      .s4_tsb_done_rsp      (1'b0),
      .s4_tsb_copy_victim   (1'b0),
      .s4_tsb_taken         (s4_tsb_taken),
      .s4_tsb_operand_valid (s4_tsb_operand_valid),
      .s4_tsb_operand       (s4_tsb_operand),
      .s4_tsb_operand_poison(s4_tsb_operand_poison),
      .s4_tsb_retire        (s4_tsb_retire),
      .s4_tsb_retire_idx    (s4_tsb_retire_idx),
      .s4_tsb_way_free      (s4_tsb_way_free),
      .tsb_done_rsp         (),
      .tsb_pay_rd_en        (tsb_pay_rd_en),
      .tsb_pay_rd_idx       (tsb_pay_rd_idx),
      .tsb_pay_rd_data      (tsb_pay_rd_data),
      .tsb_pay_rd_poison    (tsb_pay_rd_poison),
      .tsb_operand_rd_en    (tsb_operand_rd_en),
      .tsb_operand_rd_idx   (tsb_operand_rd_idx),
      .tsb_operand_rd_data  (tsb_operand_rd_data),
      .tsb_operand_rd_poison(tsb_operand_rd_poison),
      .ent_kind             (ent_kind),
      .ent_set              (ent_set),
      .ent_way              (ent_way),
      .ent_has_victim       (ent_has_victim),
      .ent_victim_addr      (ent_victim_addr),
      .ent_victim_way       (ent_victim_way),
      .ent_wb_slot          (ent_wb_slot),
      .ent_write_mask       (ent_write_mask),
      .ent_rvk_class_cpu    (ent_rvk_class_cpu),
      .rsp_valid            (rsp_valid),
      .rsp_flit             (rsp_flit),
      .wbd_valid            (wbd_valid),
      .wbd_slot             (wbd_slot),
      .wbd_half             (wbd_half),
      .wbd_mask             (wbd_mask),
      .wbd_data             (wbd_data),
      .wbd_poison           (wbd_poison),
      .wb_ready             (wb_ready),
      .wb_ready_slot        (wb_ready_slot),
      .fill_valid           (fill_valid),
      .fill_tsb             (fill_tsb),
      .fill_half            (fill_half),
      .fill_data            (fill_data),
      .fill_poison          (fill_poison),
      .fill_ready           (fill_ready),
      .op_valid             (op_valid),
      .op_kind              (op_kind),
      .op_type              (op_type),
      .op_src               (op_src),
      .op_class             (op_class),
      .op_txn               (op_txn),
      .op_addr              (op_addr),
      .op_mask              (op_mask),
      .op_amo               (op_amo),
      .op_tsb               (op_tsb),
      .op_slot              (op_slot),
      .op_has_slot          (op_has_slot),
      .op_ready             (op_ready),
      .retire_valid         (retire_valid),
      .retire_class         (retire_class),
      .busy_count           (busy_count),
      .sink_err_pulse       (sink_err_pulse)
  );

  // Pipe operation with the decision taken in S1
  class Op;
    int kind;
    int tsb;
    longint addr;
    int set;
    int act;
    int req_kind;
    int req_type;
    int src;
    int cls;
    int txn;
    logic [15:0] mask;
    int amo;
    int slot;
    bit has_slot;
    int count;
    bit wait_mem;
    bit has_victim;
    longint victim;
    int victim_way;
    int way;
    int wb_slot;
    logic [15:0] write_mask;
    bit rvk_cpu;
    bit holds_wb;
    bit atomic;
    logic [63:0] operand;
    logic [1:0] operand_poison;
    Op partner;
  endclass

  // Response flit waiting at a sender
  class Flit;
    logic [`BBL_HALF_FLIT_W-1:0] bits;
    longint ready_at;
  endclass

  // Fill beat waiting at the memory unit
  class Beat;
    int tsb;
    bit half;
    logic [255:0] data;
    logic [7:0] poison;
    longint ready_at;
  endclass

  // Reference model of every entry
  int m_state[ENTRIES];
  bit m_offered[ENTRIES];
  longint m_line[ENTRIES];
  int m_set[ENTRIES];
  int m_way[ENTRIES];
  bit m_has_victim[ENTRIES];
  longint m_victim[ENTRIES];
  int m_victim_way[ENTRIES];
  int m_wb_slot[ENTRIES];
  int m_count[ENTRIES];
  bit m_wait_mem[ENTRIES];
  bit [1:0] m_fill_seen[ENTRIES];
  bit m_wb_pend[ENTRIES];
  logic [15:0] m_write_mask[ENTRIES];
  logic [15:0] m_data_mask[ENTRIES];
  int m_kind[ENTRIES];
  int m_type[ENTRIES];
  int m_src[ENTRIES];
  int m_class[ENTRIES];
  int m_txn[ENTRIES];
  logic [15:0] m_mask[ENTRIES];
  int m_amo[ENTRIES];
  int m_slot[ENTRIES];
  bit m_has_slot[ENTRIES];
  bit m_rvk_cpu[ENTRIES];
  longint m_seq[ENTRIES];
  bit m_atomic[ENTRIES];
  bit m_operand_valid[ENTRIES];
  logic [65:0] m_operand[ENTRIES];
  logic [32:0] m_pay[ENTRIES][16];
  longint m_next_seq;

  // Model of the registered outputs and the wake stage. An entry the wake
  // stage picks turns ready at the next edge.
  bit mw_valid;
  bit mw_pick[ENTRIES];
  longint mw_line;
  int mw_set;
  longint mw_victim;
  bit mw_has_victim;
  bit mf_valid;
  int mf_set;
  bit m_wb_ready;
  int m_wb_ready_slot;
  bit m_retire_valid;
  int m_retire_class;
  bit m_wbd_valid;
  int m_wbd_slot;
  bit m_wbd_half;
  logic [7:0] m_wbd_mask;
  logic [255:0] m_wbd_data;
  logic [7:0] m_wbd_poison;
  int m_busy;

  // Sink write registered for the next edge
  bit ms_dec;
  bit ms_write;
  int ms_entry;
  bit ms_half;
  logic [7:0] ms_lanes;
  logic [32:0] ms_words[8];

  // Pipe stages S0 to S4 (index 0 unused), payload read check
  Op stage[5];
  bit pay_check_valid;
  int pay_check_idx;
  logic [32:0] pay_check_data[16];
  logic [15:0] pay_check_mask;
  bit opd_check_valid;
  int opd_check_idx;
  logic [65:0] opd_check_data;
  bit look_check_valid;
  bit look_check_match;
  int look_check_owner;

  // Cache tags seen by the pipe
  longint tag_line[int][WAYS];
  bit tag_valid[int][WAYS];

  // Traffic sources
  Flit sender_q[SENDERS][$];
  logic [`BBL_HALF_FLIT_W-1:0] manual_q[$];
  Beat fill_q[$];
  Beat fill_cur;
  Op script_q[$];
  bit wb_free[WB_SLOTS];
  int wb_reserved;
  int entries_reserved;

  // Knobs
  int knob_ways;
  int knob_req_pct;
  int knob_take_pct;
  int knob_own_pct;
  int knob_max_count;
  int knob_count;
  int knob_type;
  logic [15:0] knob_rvk_mask;
  int knob_rsp_delay;
  int knob_fill_delay;
  int knob_rsp_pct;
  int knob_fill_pct;
  int knob_amo_pct;
  int knob_walk_pct;
  bit knob_done_burst;
  bit knob_random_reqs;
  bit hold_rsp;
  bit hold_fill;
  bit hold_wakes;
  bit free_req;
  int free_req_set;
  longint lines[$];

  // Line watched after every edge, with its two waiters
  bit watch_on;
  longint watch_line;
  int watch_older;
  int watch_younger;

  // Bookkeeping
  longint now = 0;
  int trace_set = -1;
  int errors;
  int test_errors;
  int passed;
  int failed;
  int seed;
  int wake_order[$];
  longint wake_addr[$];
  int alloc_order[$];
  int collide_cycles;
  int wbd_count;
  int wb_ready_count;
  int set_wakes;
  int paired_retires;
  int last_retire_set;
  int done_count;
  int amo_reads;
  int amo_keeps;
  int walk_takes;
  int walk_sleeps;
  int walk_ahead_of_ready;
  int line_wakes_dropped;
  bit first_cycle_alloc;

  // Drive values for this cycle
  bit drv_rsp_valid;
  logic [`BBL_HALF_FLIT_W-1:0] drv_rsp_flit;
  bit drv_fill_valid;
  bit drv_op_ready;
  Op drv_s0;

  function automatic void fail(string what);
    if (test_errors < 10) $display("  error at cycle %0d: %s", now, what);
    test_errors++;
  endfunction

  function automatic int rand_range(int low, int high);
    return int'($urandom_range(high, low));
  endfunction

  function automatic int set_of(longint line);
    return int'((line >> 2) & ((1 << SET_W) - 1));
  endfunction

  // Build a response flit
  function automatic logic [`BBL_HALF_FLIT_W-1:0] make_flit(int kind, int src, longint addr,
                                                            logic [15:0] mask, int htxn, bit half,
                                                            logic [255:0] data, logic [7:0] poison);
    logic [`BBL_HALF_FLIT_W-1:0] flit;
    flit = '0;
    flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB] = kind[4:0];
    flit[`BBL_HDR_SRC_MSB:`BBL_HDR_SRC_LSB] = src[4:0];
    flit[`BBL_HDR_DST_MSB:`BBL_HDR_DST_LSB] = 5'd16;
    flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB] = addr[33:0];
    flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB] = mask;
    flit[`BBL_HDR_REQ_MSB:`BBL_HDR_REQ_LSB] = 4'd5;
    flit[`BBL_HDR_TXN_MSB:`BBL_HDR_TXN_LSB] = 5'd3;
    flit[`BBL_HDR_HTXN_MSB:`BBL_HDR_HTXN_LSB] = htxn[4:0];
    flit[`BBL_HDR_HALF_BIT] = half;
    flit[`BBL_FLIT_DATA_MSB:`BBL_FLIT_DATA_LSB] = data;
    flit[`BBL_FLIT_POISON_MSB:`BBL_FLIT_POISON_LSB] = poison;
    return flit;
  endfunction

  function automatic logic [255:0] rand_half();
    logic [255:0] value;
    for (int word = 0; word < 8; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  // Queue the answers to an owner's forwards
  function automatic void queue_answers(int tsb, int count, longint addr);
    for (int message = 0; message < count; message++) begin
      int sender = rand_range(0, SENDERS - 1);
      int kind;
      logic [15:0] mask;
      longint ready_at = now + 2 + rand_range(0, knob_rsp_delay);
      if (knob_type == 1) kind = `BBL_RSP_INV_ACK;
      else if (knob_type == 2) kind = `BBL_RSP_RVK_O;
      else kind = rand_range(0, 1) ? `BBL_RSP_RVK_O : `BBL_RSP_INV_ACK;
      if (kind == `BBL_RSP_INV_ACK) begin
        Flit flit = new();
        flit.bits = make_flit(kind, sender, addr, 16'hFFFF, tsb, 1'b0, '0, '0);
        flit.ready_at = ready_at;
        sender_q[sender].push_back(flit);
      end else begin
        mask = knob_rvk_mask;
        while (mask == 0) mask = 16'($urandom());
        for (int half = 0; half < 2; half++) begin
          if (mask[half*8+:8] != 0) begin
            Flit flit = new();
            flit.bits =
                make_flit(kind, sender, addr, mask, tsb, half[0], rand_half(), 8'($urandom()));
            flit.ready_at = ready_at;
            sender_q[sender].push_back(flit);
          end
        end
      end
    end
  endfunction

  // Queue the two fill beats of a miss, either half first
  function automatic void queue_fill(int tsb);
    bit first = rand_range(0, 1);
    for (int beat_index = 0; beat_index < 2; beat_index++) begin
      Beat beat = new();
      beat.tsb = tsb;
      beat.half = first ^ beat_index[0];
      beat.data = rand_half();
      beat.poison = 8'($urandom());
      beat.ready_at = now + 2 + rand_range(0, knob_fill_delay);
      fill_q.push_back(beat);
    end
  endfunction

  // Lookups on the model
  function automatic bit model_match(longint addr);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (m_state[entry] != M_FREE && m_line[entry] == addr) return 1'b1;
      if (m_state[entry] == M_OWNER && m_has_victim[entry] && m_victim[entry] == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int model_owner(longint addr);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (m_state[entry] == M_OWNER &&
          (m_line[entry] == addr || (m_has_victim[entry] && m_victim[entry] == addr)))
        return entry;
    end
    return -1;
  endfunction

  // A line or victim wakeup is dropped while that line has a ready or picked entry
  function automatic bit line_has_ready(longint addr);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if ((m_state[entry] == M_READY || mw_pick[entry]) && m_line[entry] == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int oldest_waiter_on(longint addr);
    int best = -1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if ((m_state[entry] == M_WAIT_LINE || m_state[entry] == M_WAIT_SET) && !mw_pick[entry] &&
          m_line[entry] == addr && (best < 0 || m_seq[entry] < m_seq[best]))
        best = entry;
    end
    return best;
  endfunction

  function automatic int oldest_match(longint addr);
    int best = -1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (m_state[entry] != M_FREE && m_line[entry] == addr &&
          (best < 0 || m_seq[entry] < m_seq[best]))
        best = entry;
    end
    return best;
  endfunction

  // Set waiters on the retired line or its victim are left to the line wakeups
  function automatic int oldest_set_waiter(int set, longint line, bit has_victim, longint victim);
    int best = -1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (m_state[entry] == M_WAIT_SET && !mw_pick[entry] && m_set[entry] == set &&
          m_line[entry] != line &&
          !(has_victim && m_line[entry] == victim) &&
          (best < 0 || m_seq[entry] < m_seq[best]))
        best = entry;
    end
    return best;
  endfunction

  function automatic logic [15:0] model_held(int set);
    logic [15:0] held = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (m_state[entry] == M_OWNER && m_set[entry] == set) begin
        held[m_way[entry]] = 1'b1;
        if (m_has_victim[entry]) held[m_victim_way[entry]] = 1'b1;
      end
    end
    return held;
  endfunction

  function automatic int model_free();
    for (int entry = 0; entry < ENTRIES; entry++) if (m_state[entry] == M_FREE) return entry;
    return -1;
  endfunction

  function automatic int free_count();
    int total = 0;
    for (int entry = 0; entry < ENTRIES; entry++) if (m_state[entry] == M_FREE) total++;
    return total;
  endfunction

  // Offer expected on the op port: kind or -1, and entry
  function automatic int expected_offer(output int entry_out);
    int best = -1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (m_state[entry] == M_OWNER && m_count[entry] == 0 && !m_wait_mem[entry] &&
          !m_wb_pend[entry] && !m_offered[entry] && (best < 0 || m_seq[entry] < m_seq[best]))
        best = entry;
    end
    if (best >= 0) begin
      entry_out = best;
      return K_DONE;
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (m_state[entry] == M_READY && !m_offered[entry] &&
          (best < 0 || m_seq[entry] < m_seq[best]))
        best = entry;
    end
    entry_out = best;
    return (best >= 0) ? K_WAKE : -1;
  endfunction

  function automatic bit set_busy(int set);
    for (int index = 1; index <= 4; index++) begin
      if (stage[index] != null && stage[index].set == set) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Let a DONE follow other DONEs of its set, which the TSB must take
  // although the slice's pipe never sends it, because a retirement changes
  // nothing that a later decision of the set reads
  function automatic bit offer_blocked(int set, int kind);
    if (!(knob_done_burst && kind == K_DONE)) return set_busy(set);
    for (int index = 1; index <= 4; index++) begin
      if (stage[index] != null && stage[index].set == set && stage[index].kind != K_DONE)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // The walker has one pass in flight and at most two entries
  function automatic bit walk_busy();
    int entries = 0;
    for (int index = 1; index <= 4; index++) begin
      if (stage[index] != null && stage[index].req_kind == K_MAINT) return 1'b1;
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (m_state[entry] != M_FREE && m_kind[entry] == K_MAINT) begin
        if (m_state[entry] != M_OWNER) return 1'b1;
        entries++;
      end
    end
    return entries >= 2;
  endfunction

  function automatic int take_wb_slot();
    for (int slot = 0; slot < WB_SLOTS; slot++) begin
      if (wb_free[slot]) begin
        wb_free[slot] = 1'b0;
        return slot;
      end
    end
    return -1;
  endfunction

  function automatic int free_wb_slots();
    int total = 0;
    for (int slot = 0; slot < WB_SLOTS; slot++) if (wb_free[slot]) total++;
    return total;
  endfunction

  // Clear the model, the pipe and every queue
  function automatic void clear_all();
    for (int entry = 0; entry < ENTRIES; entry++) begin
      m_state[entry] = M_FREE;
      m_offered[entry] = 1'b0;
      m_count[entry] = 0;
      m_wait_mem[entry] = 1'b0;
      m_fill_seen[entry] = 2'b00;
      m_wb_pend[entry] = 1'b0;
      m_data_mask[entry] = '0;
      mw_pick[entry] = 1'b0;
    end
    m_next_seq = 0;
    mw_valid = 1'b0;
    mf_valid = 1'b0;
    free_req = 1'b0;
    m_wb_ready = 1'b0;
    m_retire_valid = 1'b0;
    m_wbd_valid = 1'b0;
    m_busy = 0;
    ms_dec = 1'b0;
    ms_write = 1'b0;
    for (int index = 0; index < 5; index++) stage[index] = null;
    pay_check_valid  = 1'b0;
    look_check_valid = 1'b0;
    tag_line.delete();
    tag_valid.delete();
    for (int sender = 0; sender < SENDERS; sender++) sender_q[sender].delete();
    manual_q.delete();
    fill_q.delete();
    fill_cur = null;
    script_q.delete();
    for (int slot = 0; slot < WB_SLOTS; slot++) wb_free[slot] = 1'b1;
    wb_reserved = 0;
    entries_reserved = 0;
  endfunction

  // Request fields drawn for a new operation
  function automatic Op new_request(longint addr);
    Op op = new();
    op.kind = K_REQ;
    op.tsb = -1;
    op.addr = addr;
    op.set = set_of(addr);
    op.req_kind = 0;
    op.req_type = rand_range(1, 8);
    op.src = rand_range(0, 15);
    op.cls = rand_range(0, 3);
    op.txn = rand_range(0, 31);
    op.mask = 16'($urandom());
    op.amo = rand_range(0, 8);
    op.slot = rand_range(0, 7);
    op.has_slot = rand_range(0, 1);
    op.write_mask = 16'($urandom());
    op.rvk_cpu = rand_range(0, 1);
    op.holds_wb = 1'b0;
    op.atomic = (rand_range(0, 99) < knob_amo_pct);
    op.operand = {$urandom(), $urandom()};
    op.operand_poison = 2'($urandom());
    op.partner = null;
    return op;
  endfunction

  // Flush pass of a walk over one way of the set of addr
  function automatic Op new_pass(longint addr, int way);
    Op op = new();
    op.kind = K_MAINT;
    op.tsb = -1;
    op.addr = addr;
    op.set = set_of(addr);
    op.req_kind = K_MAINT;
    op.req_type = `BBL_MSG_MAINT;
    op.src = 0;
    op.cls = 3;
    op.txn = 0;
    op.mask = '0;
    op.amo = 1;
    op.slot = 0;
    op.has_slot = 1'b0;
    op.way = way;
    op.write_mask = '0;
    op.rvk_cpu = 1'b0;
    op.holds_wb = 1'b0;
    op.atomic = 1'b0;
    op.operand = '0;
    op.operand_poison = '0;
    op.partner = null;
    return op;
  endfunction

  // Write pass of an atomic whose read pass is in S3
  function automatic Op amo_write_op(Op read_op);
    Op op = new();
    op.kind = K_AMO;
    op.tsb = -1;
    op.addr = read_op.addr;
    op.set = read_op.set;
    op.atomic = 1'b1;
    op.holds_wb = 1'b0;
    op.partner = read_op;
    return op;
  endfunction

  // Fields of an entry replayed as WAKE or DONE
  function automatic Op op_from_entry(int entry, int kind);
    Op op = new();
    op.kind = kind;
    op.tsb = entry;
    op.addr = m_line[entry];
    op.set = m_set[entry];
    op.req_kind = m_kind[entry];
    op.req_type = m_type[entry];
    op.src = m_src[entry];
    op.cls = m_class[entry];
    op.txn = m_txn[entry];
    op.mask = m_mask[entry];
    op.amo = m_amo[entry];
    op.slot = m_slot[entry];
    op.has_slot = m_has_slot[entry];
    op.write_mask = m_write_mask[entry];
    op.rvk_cpu = m_rvk_cpu[entry];
    op.way = m_way[entry];
    op.holds_wb = 1'b0;
    op.atomic = m_atomic[entry];
    op.partner = null;
    return op;
  endfunction

  function automatic int draw_count();
    if (knob_count >= 0) return knob_count;
    if (rand_range(0, 99) == 0) return 17;
    return rand_range(0, knob_max_count);
  endfunction

  // A walk pass looks at its own way only. It waits only when an owner holds
  // the way, and otherwise takes the line past any waiter of it, with the line
  // as its own victim. A flush leaves the line in its way.
  function automatic void decide_pass(Op op);
    logic [15:0] held;
    op.has_victim = 1'b0;
    op.victim = '0;
    op.victim_way = 0;
    op.wb_slot = 0;
    op.count = 0;
    op.wait_mem = 1'b0;
    if (!tag_valid.exists(op.set) || !tag_valid[op.set][op.way]) begin
      op.act = (op.kind == K_WAKE) ? ACT_RETIRE : ACT_NONE;
      return;
    end

    // A replayed pass acts only on the line it slept on and otherwise retires,
    // so that the wakeup it holds for that line is passed on
    if (op.kind == K_WAKE && tag_line[op.set][op.way] != op.addr) begin
      op.act = ACT_RETIRE;
      return;
    end
    op.addr = tag_line[op.set][op.way];
    held = model_held(op.set);
    if (held[op.way]) begin
      op.act = ACT_WAIT_LINE;
      walk_sleeps++;
      return;
    end
    if (line_has_ready(op.addr)) walk_ahead_of_ready++;
    walk_takes++;
    op.act = ACT_OWNER;
    op.count = draw_count();
    op.has_victim = 1'b1;
    op.victim = op.addr;
    op.victim_way = op.way;
    op.wb_slot = take_wb_slot();
    op.holds_wb = 1'b1;
  endfunction

  // Decide the action of the op in S1 from the model, as the pipe would
  function automatic void decide(Op op);
    int owner;
    int hit_way = -1;
    logic [15:0] held;
    int candidates[$];
    if (op.kind == K_AMO) begin
      op.act = ACT_RETIRE;
      return;
    end
    if (op.kind == K_DONE) begin
      op.act = m_atomic[op.tsb] ? ACT_AMO_KEEP : ACT_RETIRE;
      return;
    end
    if (op.req_kind == K_MAINT) begin
      decide_pass(op);
      return;
    end
    owner = model_owner(op.addr);
    if (op.kind == K_REQ && model_match(op.addr)) begin
      op.act = ACT_WAIT_LINE;
      return;
    end
    if (op.kind == K_WAKE && owner >= 0) begin
      op.act = ACT_WAIT_LINE;
      return;
    end
    for (int way = 0; way < WAYS; way++) begin
      if (tag_valid.exists(op.set) && tag_valid[op.set][way] && tag_line[op.set][way] == op.addr)
        hit_way = way;
    end
    op.has_victim = 1'b0;
    op.victim = '0;
    op.victim_way = 0;
    op.wb_slot = 0;
    if (hit_way >= 0) begin
      op.way = hit_way;
      op.count = 0;
      op.wait_mem = 1'b0;
      if (rand_range(0, 99) < knob_own_pct) begin
        op.act   = ACT_OWNER;
        op.count = draw_count();
      end else begin
        op.act = (op.kind == K_WAKE) ? ACT_RETIRE : ACT_NONE;
      end
      // An atomic with nothing to wait for reads now and holds its entry
      if (op.atomic && (op.count == 0)) op.act = ACT_AMO_READ;
      return;
    end
    held = model_held(op.set);
    for (int way = 0; way < knob_ways; way++) if (!held[way]) candidates.push_back(way);
    if (candidates.size() == 0) begin
      op.act = ACT_WAIT_SET;
      return;
    end
    op.act = ACT_OWNER;
    op.way = candidates[rand_range(0, candidates.size()-1)];
    op.wait_mem = 1'b1;
    if (!tag_valid.exists(op.set)) begin
      for (int way = 0; way < WAYS; way++) tag_valid[op.set][way] = 1'b0;
    end
    if (tag_valid[op.set][op.way]) begin
      op.has_victim = 1'b1;
      op.victim = tag_line[op.set][op.way];
      op.victim_way = op.way;
      op.wb_slot = take_wb_slot();
      op.holds_wb = 1'b1;
      op.count = draw_count();
    end else begin
      op.count = 0;
    end
    tag_valid[op.set][op.way] = 1'b1;
    tag_line[op.set][op.way]  = op.addr;
  endfunction

  // Drive the S4 write of the op in S4
  function automatic void drive_s4(Op op);
    s4_tsb_taken = 1'b0;
    s4_tsb_operand_valid = 1'b0;
    s4_tsb_operand = '0;
    s4_tsb_operand_poison = '0;
    s4_tsb_alloc = 1'b0;
    s4_tsb_retire = 1'b0;
    s4_tsb_idx = '0;
    s4_tsb_retire_idx = '0;
    s4_tsb_waiter = 1'b0;
    s4_tsb_set_waiter = 1'b0;
    s4_tsb_way_free = 1'b0;

    // Return a way of the requested set to use in a cycle without an op
    if (op == null) begin
      if (free_req) begin
        s4_tsb_way_free = 1'b1;
        s4_tsb_set = free_req_set[SET_W-1:0];
      end
      return;
    end
    if (op.kind == K_AMO) op.tsb = op.partner.tsb;
    if (op.act == ACT_RETIRE) begin
      s4_tsb_retire = 1'b1;
      s4_tsb_retire_idx = op.tsb[IDX_W-1:0];
      return;
    end
    if ((op.act == ACT_NONE) || (op.act == ACT_AMO_KEEP)) return;
    if (op.kind == K_REQ || op.kind == K_MAINT) op.tsb = model_free();
    s4_tsb_taken = (op.act == ACT_AMO_READ);
    s4_tsb_operand_valid = op.atomic && (op.kind == K_REQ);
    s4_tsb_operand = op.operand;
    s4_tsb_operand_poison = op.operand_poison;
    s4_tsb_alloc = 1'b1;
    s4_tsb_idx = op.tsb[IDX_W-1:0];
    s4_tsb_waiter = (op.act != ACT_OWNER) && (op.act != ACT_AMO_READ);
    s4_tsb_set_waiter = (op.act == ACT_WAIT_SET);
    s4_tsb_kind = op.req_kind[2:0];
    s4_tsb_type = op.req_type[4:0];
    s4_tsb_src = op.src[3:0];
    s4_tsb_class = op.cls[1:0];
    s4_tsb_txn = op.txn[4:0];
    s4_tsb_addr = op.addr[LINE_W-1:0];
    s4_tsb_set = op.set[SET_W-1:0];
    s4_tsb_mask = op.mask;
    s4_tsb_amo = op.amo[3:0];
    s4_tsb_slot = op.slot[2:0];
    s4_tsb_has_slot = op.has_slot;
    s4_tsb_count = (op.act == ACT_OWNER) ? op.count[COUNT_W-1:0] : '0;
    s4_tsb_wait_mem = (op.act == ACT_OWNER) && op.wait_mem;
    s4_tsb_has_victim = (op.act == ACT_OWNER) && op.has_victim;
    s4_tsb_victim_addr = op.victim[LINE_W-1:0];
    s4_tsb_victim_way = op.victim_way[3:0];
    s4_tsb_way = op.way[3:0];
    s4_tsb_wb_slot = op.wb_slot[2:0];
    s4_tsb_write_mask = op.write_mask;
    s4_tsb_rvk_class_cpu = op.rvk_cpu;
  endfunction

  // Pick this cycle's inputs
  task automatic drive_inputs();
    int offer_kind;
    int offer_entry;
    int senders_ready[$];

    // Response link, one flit a cycle from a random ready sender
    drv_rsp_valid = 1'b0;
    drv_rsp_flit  = '0;
    if (manual_q.size() > 0 && !rst) begin
      drv_rsp_valid = 1'b1;
      drv_rsp_flit  = manual_q.pop_front();
    end else if (!hold_rsp && !rst) begin
      for (int sender = 0; sender < SENDERS; sender++) begin
        if (sender_q[sender].size() > 0 && sender_q[sender][0].ready_at <= now)
          senders_ready.push_back(sender);
      end
      if (senders_ready.size() > 0 && rand_range(0, 99) < knob_rsp_pct) begin
        int sender = senders_ready[rand_range(0, senders_ready.size()-1)];
        drv_rsp_valid = 1'b1;
        drv_rsp_flit  = sender_q[sender][0].bits;
        void'(sender_q[sender].pop_front());
      end
    end
    rsp_valid = drv_rsp_valid;
    rsp_flit  = drv_rsp_flit;

    // Fill beat, held until taken
    if (fill_cur == null && !hold_fill && !rst) begin
      for (int index = 0; index < fill_q.size(); index++) begin
        if (fill_q[index].ready_at <= now && rand_range(0, 99) < knob_fill_pct) begin
          fill_cur = fill_q[index];
          fill_q.delete(index);
          break;
        end
      end
    end
    drv_fill_valid = (fill_cur != null);
    fill_valid = drv_fill_valid;
    if (fill_cur != null) begin
      fill_tsb = fill_cur.tsb[IDX_W-1:0];
      fill_half = fill_cur.half;
      fill_data = fill_cur.data;
      fill_poison = fill_cur.poison;
    end else begin
      fill_tsb = IDX_W'($urandom());
      fill_half = 1'($urandom());
      fill_data = rand_half();
      fill_poison = 8'($urandom());
    end

    // S0: the write pass of an atomic reading in S3, a TSB operation, else a
    // new request
    drv_op_ready = 1'b0;
    drv_s0 = null;
    offer_kind = expected_offer(offer_entry);
    if (!rst && (stage[3] != null) &&
        ((stage[3].act == ACT_AMO_READ) || (stage[3].act == ACT_AMO_KEEP))) begin
      drv_s0 = amo_write_op(stage[3]);
    end else if (!rst && offer_kind >= 0 && !(hold_wakes && offer_kind == K_WAKE) && !offer_blocked(
            m_set[offer_entry], offer_kind
        ) && rand_range(
            0, 99
        ) < knob_take_pct && (offer_kind == K_DONE || free_wb_slots() > wb_reserved)) begin
      drv_op_ready = 1'b1;
      drv_s0 = op_from_entry(offer_entry, offer_kind);
    end else if (!rst && free_count() > entries_reserved && free_wb_slots() > wb_reserved) begin
      Op candidate = null;
      if (script_q.size() > 0) begin
        if (!set_busy(script_q[0].set)) candidate = script_q.pop_front();
      end else if (knob_random_reqs && lines.size() > 0 && !walk_busy() && rand_range(
              0, 99
          ) < knob_walk_pct) begin
        longint addr = lines[rand_range(0, lines.size()-1)];
        if (!set_busy(set_of(addr))) candidate = new_pass(addr, rand_range(0, knob_ways - 1));
      end else if (knob_random_reqs && lines.size() > 0 && rand_range(0, 99) < knob_req_pct) begin
        longint addr = lines[rand_range(0, lines.size()-1)];
        if (!set_busy(set_of(addr))) candidate = new_request(addr);
      end
      if (candidate != null) begin
        drv_s0 = candidate;
        entries_reserved++;
      end
    end
    if (drv_s0 != null) wb_reserved++;
    op_ready = drv_op_ready;

    // S1 lookup, a random line when the stage is empty
    if (stage[1] != null) begin
      s1_lookup_addr = stage[1].addr[LINE_W-1:0];
      s1_lookup_set  = stage[1].set[SET_W-1:0];
    end else begin
      longint addr = (lines.size() > 0) ? lines[rand_range(0, lines.size()-1)] : 0;
      s1_lookup_addr = addr[LINE_W-1:0];
      s1_lookup_set  = SET_W'(set_of(addr));
    end

    // S3 payload read: the DONE op, else any entry
    tsb_pay_rd_en  = 1'b0;
    tsb_pay_rd_idx = '0;
    if (stage[3] != null && stage[3].kind == K_DONE) begin
      tsb_pay_rd_en  = 1'b1;
      tsb_pay_rd_idx = stage[3].tsb[IDX_W-1:0];
    end else if (rand_range(0, 1)) begin
      tsb_pay_rd_en  = 1'b1;
      tsb_pay_rd_idx = IDX_W'($urandom());
    end

    drive_s4(stage[4]);

    // S3 operand read: an atomic's WAKE or DONE, else any entry
    tsb_operand_rd_en  = 1'b0;
    tsb_operand_rd_idx = '0;
    if (stage[3] != null && stage[3].atomic &&
        ((stage[3].kind == K_WAKE) || (stage[3].kind == K_DONE))) begin
      tsb_operand_rd_en  = 1'b1;
      tsb_operand_rd_idx = stage[3].tsb[IDX_W-1:0];
    end else if (rand_range(0, 1)) begin
      tsb_operand_rd_en  = 1'b1;
      tsb_operand_rd_idx = IDX_W'($urandom());
    end
  endtask

  // Compare the outputs with the model
  task automatic check_outputs();
    int offer_kind;
    int offer_entry;
    int owner;
    int expect_idx;
    bit expect_match;
    int entry;

    if (rst) return;

    // Lookup of last cycle, held ways of this one
    if (look_check_valid) begin
      expect_match = look_check_match;
      owner = look_check_owner;
      if (tsb_match !== expect_match)
        fail($sformatf("tsb_match %0b, model %0b", tsb_match, expect_match));
      if (tsb_match_owner !== (owner >= 0))
        fail($sformatf("tsb_match_owner %0b, model %0b", tsb_match_owner, owner >= 0));
      if (owner >= 0) begin
        expect_idx = owner;
        if (tsb_match_idx !== expect_idx[IDX_W-1:0])
          fail($sformatf("tsb_match_idx %0d, model %0d", tsb_match_idx, expect_idx));
      end
    end
    if (tsb_held_ways !== model_held(int'(s1_lookup_set)))
      fail($sformatf("tsb_held_ways %h, model %h", tsb_held_ways, model_held(int'(s1_lookup_set))));
    if (model_free() >= 0 && tsb_free_idx !== model_free())
      fail($sformatf("tsb_free_idx %0d, model %0d", tsb_free_idx, model_free()));

    // Offer
    offer_kind = expected_offer(offer_entry);
    if (op_valid !== (offer_kind >= 0))
      fail($sformatf("op_valid %0b, model offer %0d", op_valid, offer_kind));
    if (offer_kind >= 0 && op_valid) begin
      entry = offer_entry;
      if (op_kind !== offer_kind[2:0] || op_tsb !== entry[IDX_W-1:0])
        fail(
            $sformatf(
            "offer kind %0d entry %0d, model kind %0d entry %0d", op_kind, op_tsb, offer_kind, entry
            ));
      else if (op_type !== m_type[entry][4:0] || op_src !== m_src[entry][3:0] ||
               op_class !== m_class[entry][1:0] || op_txn !== m_txn[entry][4:0] ||
               op_addr !== m_line[entry][LINE_W-1:0] || op_mask !== m_mask[entry] ||
               op_amo !== m_amo[entry][3:0] || op_slot !== m_slot[entry][2:0] ||
               op_has_slot !== m_has_slot[entry])
        fail($sformatf("offer fields of entry %0d differ", entry));
    end

    // Entry read port, which shows the offered entry
    entry = int'(op_tsb);
    if (op_valid && m_state[entry] != M_FREE) begin
      if (ent_kind !== m_kind[entry][2:0] || ent_set !== m_set[entry][SET_W-1:0] ||
          ent_write_mask !== m_write_mask[entry] || ent_rvk_class_cpu !== m_rvk_cpu[entry])
        fail($sformatf("entry port fields of entry %0d differ", entry));
      if (m_state[entry] == M_OWNER && (ent_way !== m_way[entry][3:0] ||
          ent_has_victim !== m_has_victim[entry] ||
          (m_has_victim[entry] && (ent_victim_addr !== m_victim[entry][LINE_W-1:0] ||
          ent_victim_way !== m_victim_way[entry][3:0] || ent_wb_slot !== m_wb_slot[entry][2:0]))))
        fail($sformatf("entry port owner fields of entry %0d differ", entry));
    end

    // Registered outputs
    if (fill_ready !== !ms_write)
      fail($sformatf("fill_ready %0b with a sink write %0b", fill_ready, ms_write));
    if (sink_err_pulse !== 1'b0) fail("sink_err_pulse");
    if (busy_count !== m_busy[IDX_W:0])
      fail($sformatf("busy_count %0d, model %0d", busy_count, m_busy));
    if (retire_valid !== m_retire_valid) fail("retire_valid");
    if (m_retire_valid && retire_class !== m_retire_class[1:0]) fail("retire_class");
    if (wb_ready !== m_wb_ready) fail($sformatf("wb_ready %0b, model %0b", wb_ready, m_wb_ready));
    if (m_wb_ready && wb_ready_slot !== m_wb_ready_slot[2:0])
      fail($sformatf("wb_ready_slot %0d, model %0d", wb_ready_slot, m_wb_ready_slot));
    if (wbd_valid !== m_wbd_valid)
      fail($sformatf("wbd_valid %0b, model %0b", wbd_valid, m_wbd_valid));
    if (m_wbd_valid && (wbd_slot !== m_wbd_slot[2:0] || wbd_half !== m_wbd_half ||
                        wbd_mask !== m_wbd_mask || wbd_data !== m_wbd_data || wbd_poison !== m_wbd_poison))
      fail("wbd fields");

    // Operand read issued last cycle
    if (opd_check_valid && ({tsb_operand_rd_poison, tsb_operand_rd_data} !== opd_check_data))
      fail($sformatf(
           "operand of entry %0d is %h, model %h",
           opd_check_idx,
           {
             tsb_operand_rd_poison, tsb_operand_rd_data
           },
           opd_check_data
           ));

    // Payload read issued last cycle
    if (pay_check_valid) begin
      for (int lane = 0; lane < 16; lane++) begin
        if (pay_check_mask[lane] &&
            ({tsb_pay_rd_poison[lane], tsb_pay_rd_data[lane*32+:32]} !== pay_check_data[lane]))
          fail($sformatf(
               "payload entry %0d word %0d is %h, model %h",
               pay_check_idx,
               lane,
               {
                 tsb_pay_rd_poison[lane], tsb_pay_rd_data[lane*32+:32]
               },
               pay_check_data[lane]
               ));
      end
    end
  endtask

  // Advance the model and the pipe by one clock edge
  task automatic update_model();
    int offer_kind;
    int offer_entry;
    int wb_pick = -1;
    int wake_line = -1;
    int wake_victim = -1;
    int wake_set = -1;
    int retire_entry = -1;
    int alloc_entry = -1;
    bit sink_ok;
    bit fill_held;
    int entry;
    int kind;
    longint addr;
    logic [15:0] mask;
    bit half;
    bit last;
    logic [7:0] lanes;
    Op op4;

    if (rst) return;
    offer_kind = expected_offer(offer_entry);

    // Choices on the state before the edge
    for (int index = 0; index < ENTRIES; index++) begin
      if (wb_pick < 0 && m_wb_pend[index] && m_count[index] == 0) wb_pick = index;
    end
    if (mw_valid) begin
      if (!line_has_ready(mw_line)) wake_line = oldest_waiter_on(mw_line);
      else if (oldest_waiter_on(mw_line) >= 0) line_wakes_dropped++;
      if (mw_has_victim && !line_has_ready(mw_victim)) wake_victim = oldest_waiter_on(mw_victim);
      wake_set = oldest_set_waiter(mw_set, mw_line, mw_has_victim, mw_victim);
    end

    // A returned way shares the set query with the retirement
    if (mf_valid) begin
      int free_pick;
      free_pick = oldest_set_waiter(mf_set, -1, 1'b0, -1);
      if (free_pick >= 0 && (wake_set < 0 || m_seq[free_pick] < m_seq[wake_set]))
        wake_set = free_pick;
    end

    // Operand snapshot, taken before this edge's allocation writes
    opd_check_idx   = int'(tsb_operand_rd_idx);
    opd_check_valid = tsb_operand_rd_en && m_operand_valid[opd_check_idx];
    opd_check_data  = m_operand[opd_check_idx];

    // Payload snapshot for next cycle's compare
    pay_check_valid = tsb_pay_rd_en;
    pay_check_idx   = int'(tsb_pay_rd_idx);
    pay_check_mask  = (m_state[pay_check_idx] != M_FREE) ? m_data_mask[pay_check_idx] : '0;
    for (int lane = 0; lane < 16; lane++) pay_check_data[lane] = m_pay[pay_check_idx][lane];

    // Lookup snapshot for next cycle's compare
    look_check_valid = 1'b1;
    look_check_match = model_match(longint'(s1_lookup_addr));
    look_check_owner = model_owner(longint'(s1_lookup_addr));

    // Apply the sink write registered at the last edge
    fill_held = ms_write;
    if (ms_dec) m_count[ms_entry]--;
    if (ms_write) begin
      for (int word = 0; word < 8; word++) begin
        if (ms_lanes[word]) begin
          m_pay[ms_entry][ms_half*8+word] = ms_words[word];
          m_data_mask[ms_entry][ms_half*8+word] = 1'b1;
        end
      end
    end
    ms_dec = 1'b0;
    ms_write = 1'b0;

    // Response sink
    m_wbd_valid = 1'b0;
    if (drv_rsp_valid) begin
      kind = int'(drv_rsp_flit[`BBL_HDR_TYPE_MSB:`BBL_HDR_TYPE_LSB]);
      addr = longint'(drv_rsp_flit[`BBL_HDR_ADDR_MSB:`BBL_HDR_ADDR_LSB]);
      mask = drv_rsp_flit[`BBL_HDR_MASK_MSB:`BBL_HDR_MASK_LSB];
      entry = int'(drv_rsp_flit[`BBL_HDR_HTXN_MSB:`BBL_HDR_HTXN_LSB]);
      half = drv_rsp_flit[`BBL_HDR_HALF_BIT];
      sink_ok = m_state[entry] == M_OWNER && m_count[entry] > 0 &&
          (m_line[entry] == addr || (m_has_victim[entry] && m_victim[entry] == addr));
      if (!sink_ok) fail($sformatf("testbench sent an unexpected flit to entry %0d", entry));
      last = (kind == `BBL_RSP_INV_ACK) || half || (mask[15:8] == 0);
      ms_dec = last;
      ms_entry = entry;
      if (kind == `BBL_RSP_RVK_O) begin
        if (m_has_victim[entry] && m_victim[entry] == addr) begin
          m_wbd_valid  = 1'b1;
          m_wbd_slot   = m_wb_slot[entry];
          m_wbd_half   = half;
          m_wbd_mask   = mask[half*8+:8];
          m_wbd_data   = drv_rsp_flit[`BBL_FLIT_DATA_MSB:`BBL_FLIT_DATA_LSB];
          m_wbd_poison = drv_rsp_flit[`BBL_FLIT_POISON_MSB:`BBL_FLIT_POISON_LSB];
          wbd_count++;
        end else begin
          ms_write = 1'b1;
          ms_half  = half;
          ms_lanes = mask[half*8+:8] & ~m_write_mask[entry][half*8+:8];
          for (int word = 0; word < 8; word++) begin
            ms_words[word] = {
              drv_rsp_flit[`BBL_FLIT_POISON_LSB+word], drv_rsp_flit[`BBL_FLIT_DATA_LSB+word*32+:32]
            };
          end
        end
      end
    end

    // Fill beat
    if (drv_fill_valid && fill_held) collide_cycles++;
    if (drv_fill_valid && !fill_held) begin
      entry = fill_cur.tsb;
      half  = fill_cur.half;
      lanes = ~m_write_mask[entry][half*8+:8];
      for (int word = 0; word < 8; word++) begin
        if (lanes[word]) begin
          m_pay[entry][half*8+word] = {fill_cur.poison[word], fill_cur.data[word*32+:32]};
          m_data_mask[entry][half*8+word] = 1'b1;
        end
      end
      if (m_fill_seen[entry][!half]) m_wait_mem[entry] = 1'b0;
      m_fill_seen[entry][half] = 1'b1;
      fill_cur = null;
    end

    // Victim hand-off
    m_wb_ready = (wb_pick >= 0);
    if (wb_pick >= 0) begin
      m_wb_ready_slot = m_wb_slot[wb_pick];
      m_wb_pend[wb_pick] = 1'b0;
      wb_free[m_wb_slot[wb_pick]] = 1'b1;
      wb_ready_count++;
    end

    // Offer taken
    if (drv_op_ready && offer_kind >= 0) begin
      m_offered[offer_entry] = 1'b1;
      if (offer_kind == K_WAKE) begin
        wake_order.push_back(offer_entry);
        wake_addr.push_back(m_line[offer_entry]);
      end else begin
        done_count++;
      end
    end

    // Wake last edge's picks and hold this edge's for one cycle
    for (int index = 0; index < ENTRIES; index++) begin
      if (mw_pick[index]) m_state[index] = M_READY;
      mw_pick[index] = 1'b0;
    end
    if (wake_line >= 0) mw_pick[wake_line] = 1'b1;
    if (wake_victim >= 0) mw_pick[wake_victim] = 1'b1;
    if (wake_set >= 0) begin
      mw_pick[wake_set] = 1'b1;
      set_wakes++;
    end

    // Retire or allocate in S4
    op4 = stage[4];
    if (trace_set >= 0) begin
      if (op4 != null && op4.set == trace_set)
        $display(
            "    %0d S4 kind %0d entry %0d line %h act %0d way %0d victim %0b:%h",
            now,
            op4.kind,
            op4.tsb,
            op4.addr,
            op4.act,
            op4.way,
            op4.has_victim,
            op4.victim
        );
      if (wake_line >= 0 && m_set[wake_line] == trace_set)
        $display("    %0d wake line %0d", now, wake_line);
      if (wake_victim >= 0 && m_set[wake_victim] == trace_set)
        $display("    %0d wake victim %0d", now, wake_victim);
      if (wake_set >= 0 && m_set[wake_set] == trace_set)
        $display("    %0d wake set %0d", now, wake_set);
    end
    mw_valid = 1'b0;
    m_retire_valid = 1'b0;
    mf_valid = s4_tsb_way_free;
    mf_set = free_req_set;
    if (s4_tsb_way_free) free_req = 1'b0;
    if (op4 != null && (op4.kind == K_REQ || op4.kind == K_MAINT)) entries_reserved--;
    if (op4 != null && op4.act == ACT_RETIRE && m_set[op4.tsb] == last_retire_set) paired_retires++;
    last_retire_set = (op4 != null && op4.act == ACT_RETIRE) ? m_set[op4.tsb] : -1;
    if (op4 != null && op4.act == ACT_RETIRE) begin
      retire_entry = op4.tsb;
      mw_valid = 1'b1;
      mw_line = m_line[retire_entry];
      mw_set = m_set[retire_entry];
      mw_victim = m_victim[retire_entry];
      mw_has_victim = m_state[retire_entry] == M_OWNER && m_has_victim[retire_entry];
      m_retire_valid = 1'b1;
      m_retire_class = m_class[retire_entry];
      m_state[retire_entry] = M_FREE;
      m_offered[retire_entry] = 1'b0;
      m_wb_pend[retire_entry] = 1'b0;
      m_busy--;
    end else if (op4 != null && op4.act == ACT_AMO_KEEP) begin
      amo_keeps++;
    end else if (op4 != null && op4.act != ACT_NONE) begin
      alloc_entry = op4.tsb;
      if (m_state[alloc_entry] == M_FREE) begin
        m_seq[alloc_entry] = m_next_seq++;
        m_busy++;
        if (op4.act != ACT_OWNER) alloc_order.push_back(alloc_entry);
      end
      m_state[alloc_entry] = (op4.act == ACT_WAIT_SET) ? M_WAIT_SET :
          (op4.act == ACT_WAIT_LINE) ? M_WAIT_LINE : M_OWNER;
      m_offered[alloc_entry] = (op4.act == ACT_AMO_READ);
      if (op4.act == ACT_AMO_READ) amo_reads++;
      if (op4.kind == K_REQ || op4.kind == K_MAINT) m_atomic[alloc_entry] = op4.atomic;
      if (op4.atomic && (op4.kind == K_REQ)) begin
        m_operand_valid[alloc_entry] = 1'b1;
        m_operand[alloc_entry] = {op4.operand_poison, op4.operand};
      end
      m_line[alloc_entry] = op4.addr;
      m_set[alloc_entry] = op4.set;
      m_kind[alloc_entry] = op4.req_kind;
      m_type[alloc_entry] = op4.req_type;
      m_src[alloc_entry] = op4.src;
      m_class[alloc_entry] = op4.cls;
      m_txn[alloc_entry] = op4.txn;
      m_mask[alloc_entry] = op4.mask;
      m_amo[alloc_entry] = op4.amo;
      m_slot[alloc_entry] = op4.slot;
      m_has_slot[alloc_entry] = op4.has_slot;
      m_write_mask[alloc_entry] = op4.write_mask;
      m_rvk_cpu[alloc_entry] = op4.rvk_cpu;
      m_data_mask[alloc_entry] = '0;
      m_fill_seen[alloc_entry] = 2'b00;
      m_way[alloc_entry] = op4.way;
      m_has_victim[alloc_entry] = (op4.act == ACT_OWNER) && op4.has_victim;
      m_victim[alloc_entry] = op4.victim;
      m_victim_way[alloc_entry] = op4.victim_way;
      m_wb_slot[alloc_entry] = op4.wb_slot;
      if (op4.act == ACT_OWNER) begin
        m_count[alloc_entry] = op4.count;
        m_wait_mem[alloc_entry] = op4.wait_mem;
        m_wb_pend[alloc_entry] = op4.has_victim;
        queue_answers(alloc_entry, op4.count, op4.has_victim ? op4.victim : op4.addr);
        if (op4.wait_mem) queue_fill(alloc_entry);
      end else begin
        m_count[alloc_entry] = 0;
        m_wait_mem[alloc_entry] = 1'b0;
        m_wb_pend[alloc_entry] = 1'b0;
      end
    end

    // Advance the pipe, deciding in S1
    if (stage[1] != null) begin
      decide(stage[1]);
      wb_reserved--;
    end
    stage[4] = stage[3];
    stage[3] = stage[2];
    stage[2] = stage[1];
    stage[1] = drv_s0;
  endtask

  // Drive, check and advance the model once a cycle, in one place
  always @(negedge clk) begin
    if (!rst) begin
      drive_inputs();
      #1;
      check_outputs();
      update_model();
    end
  end

  always @(posedge clk) now <= now + 1;

  function automatic bit dut_ready(int entry);
    return dut.state_reg[entry*3+:3] == 3'(M_READY) || dut.wake_pend_reg[entry];
  endfunction

  // Check that the watched line has one ready or picked entry at most, in the
  // DUT and in the model, and that the younger waiter is not woken beside the
  // older one
  function automatic void check_watch();
    int dut_count = 0;
    int model_count = 0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (m_line[entry] != watch_line) continue;
      if (dut_ready(entry)) dut_count++;
      if (m_state[entry] == M_READY || mw_pick[entry]) model_count++;
    end
    if (dut_count > 1) fail($sformatf("%0d ready entries on line %h", dut_count, watch_line));
    if (model_count > 1)
      fail($sformatf("model has %0d ready entries on line %h", model_count, watch_line));
    if (dut_ready(watch_younger) && (m_state[watch_older] == M_READY || mw_pick[watch_older]))
      fail($sformatf(
           "entry %0d woken while the older entry %0d has not replayed", watch_younger, watch_older
           ));
  endfunction

  // Wait one clock cycle
  task automatic step();
    @(posedge clk);
    #2;
    if (watch_on) check_watch();
  endtask

  // Reset and clear the model
  task automatic do_reset(int cycles);
    rst = 1'b1;
    clear_all();
    rsp_valid = 1'b0;
    fill_valid = 1'b0;
    op_ready = 1'b0;
    s4_tsb_alloc = 1'b0;
    s4_tsb_retire = 1'b0;
    tsb_pay_rd_en = 1'b0;
    repeat (cycles) @(posedge clk);
    #2;
    rst = 1'b0;
  endtask

  function automatic void default_knobs();
    knob_ways = 2;
    knob_req_pct = 60;
    knob_take_pct = 80;
    knob_own_pct = 60;
    knob_max_count = 4;
    knob_count = -1;
    knob_type = 0;
    knob_rvk_mask = '0;
    knob_rsp_delay = 12;
    knob_fill_delay = 20;
    knob_rsp_pct = 80;
    knob_fill_pct = 70;
    knob_amo_pct = 0;
    knob_walk_pct = 0;
    knob_done_burst = 1'b0;
    amo_reads = 0;
    amo_keeps = 0;
    knob_random_reqs = 1'b0;
    hold_rsp = 1'b0;
    hold_fill = 1'b0;
    hold_wakes = 1'b0;
    watch_on = 1'b0;
    lines.delete();
    wake_order.delete();
    wake_addr.delete();
    alloc_order.delete();
    collide_cycles = 0;
    wbd_count = 0;
    wb_ready_count = 0;
    set_wakes = 0;
    paired_retires = 0;
    last_retire_set = -1;
    done_count = 0;
    walk_takes = 0;
    walk_sleeps = 0;
    walk_ahead_of_ready = 0;
    line_wakes_dropped = 0;
  endfunction

  // Line address in a chosen set
  function automatic longint line_in(int set, int tag);
    return (longint'(tag) << (SET_W + 2)) | (longint'(set) << 2);
  endfunction

  function automatic bit pipe_empty();
    for (int index = 1; index <= 4; index++) if (stage[index] != null) return 1'b0;
    return script_q.size() == 0;
  endfunction

  // Run until every entry is free and nothing is in flight
  task automatic drain(int limit);
    int cycles = 0;
    knob_random_reqs = 1'b0;
    while (cycles < limit && test_errors == 0) begin
      step();
      cycles++;
      if (m_busy == 0 && pipe_empty() && busy_count == 0) break;
    end
    if (cycles >= limit) begin
      fail($sformatf("not drained after %0d cycles, %0d entries busy", limit, m_busy));
      dump_entries();
    end
  endtask

  // Print every entry in use
  function automatic void dump_entries();
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (m_state[entry] != M_FREE)
        $display(
            "    entry %0d state %0d line %h set %0d way %0d victim %0b:%h count %0d wait_mem %0b wb_pend %0b offered %0b age %0d",
            entry,
            m_state[entry],
            m_line[entry],
            m_set[entry],
            m_way[entry],
            m_has_victim[entry],
            m_victim[entry],
            m_count[entry],
            m_wait_mem[entry],
            m_wb_pend[entry],
            m_offered[entry],
            m_seq[entry]
        );
    end
  endfunction

  task automatic run_cycles(int cycles);
    repeat (cycles) begin
      if (test_errors != 0) break;
      step();
    end
  endtask

  task automatic wait_until_busy(int target, int limit);
    int cycles = 0;
    while (m_busy != target && cycles < limit && test_errors == 0) begin
      step();
      cycles++;
    end
    if (m_busy != target)
      fail($sformatf("expected %0d busy entries, model has %0d", target, m_busy));
  endtask

  task automatic issue(longint addr);
    script_q.push_back(new_request(addr));
  endtask

  task automatic finish_test(string name);
    if (test_errors == 0) begin
      passed++;
      $display("pass: %s", name);
    end else begin
      failed++;
      $display("FAIL: %s (%0d errors)", name, test_errors);
    end
  endtask

  task automatic start_test(string name, int test_seed);
    $display("test: %s (seed %0d)", name, test_seed);
    void'($urandom(test_seed));
    test_errors = 0;
    default_knobs();
    do_reset(3);
  endtask

  // Tests
  task automatic test_reset_state();
    start_test("reset_state", seed);
    lines.push_back(line_in(5, 7));
    run_cycles(3);
    if (op_valid !== 1'b0 || busy_count !== '0 || tsb_match !== 1'b0 || tsb_free_idx !== '0)
      fail("outputs after reset");
    finish_test("reset_state");
  endtask

  task automatic test_line_waiters();
    int waiters[$];
    int seen[$];
    longint addr;
    start_test("line_waiters_oldest_first", seed + 1);
    addr = line_in(9, 3);
    lines.push_back(addr);
    knob_own_pct = 100;
    hold_fill = 1'b1;
    issue(addr);
    wait_until_busy(1, 50);
    issue(addr);
    issue(addr);
    issue(addr);
    wait_until_busy(4, 80);
    waiters = alloc_order;
    knob_count = 0;
    hold_fill = 1'b0;
    drain(2000);
    for (int index = 0; index < wake_order.size(); index++) begin
      if (wake_addr[index] == addr) seen.push_back(wake_order[index]);
    end
    if (seen.size() != 3 || waiters.size() != 3)
      fail($sformatf("%0d wakes for %0d waiters", seen.size(), waiters.size()));
    else if (seen != waiters) fail("waiters woken out of age order");
    finish_test("line_waiters_oldest_first");
  endtask

  // Hold the one permitted way of a set with a miss whose fill is held back,
  // and put two misses of the same set to sleep behind it
  task automatic park_set_waiters(int set, output longint line_a, output longint line_b,
                                  output longint line_c);
    line_a = line_in(set, 1);
    line_b = line_in(set, 2);
    line_c = line_in(set, 3);
    lines.push_back(line_a);
    knob_ways = 1;
    knob_count = 1;
    knob_own_pct = 0;
    hold_fill = 1'b1;
    issue(line_a);
    wait_until_busy(1, 50);
    issue(line_b);
    issue(line_c);
    wait_until_busy(3, 80);
    run_cycles(20);
    if (wake_order.size() != 0) fail("set waiter woken while its way is held");
  endtask

  task automatic test_set_waiter();
    longint line_a;
    longint line_b;
    longint line_c;
    int first_wake;
    start_test("set_waiter_woken_by_free_way", seed + 2);
    park_set_waiters(17, line_a, line_b, line_c);
    hold_fill = 1'b0;
    drain(3000);
    if (set_wakes < 2) fail($sformatf("only %0d set waiters woken", set_wakes));
    if (wake_order.size() < 2 || wake_addr[0] != line_b) fail("oldest set waiter not woken first");
    finish_test("set_waiter_woken_by_free_way");
  endtask

  // Return a way to use while every way of the set is held. The oldest set
  // waiter replays and waits again, and the younger one stays asleep.
  task automatic test_way_free();
    longint line_a;
    longint line_b;
    longint line_c;
    start_test("set_waiter_woken_by_returned_way", seed + 9);
    park_set_waiters(21, line_a, line_b, line_c);
    free_req_set = set_of(line_a);
    free_req = 1'b1;
    run_cycles(40);
    if (free_req) fail("returned way never driven");
    if (wake_order.size() != 1 || wake_addr[0] != line_b)
      fail($sformatf("%0d set waiters woken by the returned way", wake_order.size()));
    hold_fill = 1'b0;
    drain(3000);
    finish_test("set_waiter_woken_by_returned_way");
  endtask

  // Retire two owners of one set in consecutive cycles. The second wake
  // stage runs while the first one's set waiter is not yet ready, and must
  // wake the next set waiter.
  task automatic test_paired_retires();
    longint line_a;
    longint line_b;
    start_test("paired_retires_wake_two_set_waiters", seed + 8);
    line_a = line_in(21, 1);
    line_b = line_in(21, 2);
    lines.push_back(line_a);
    knob_ways = 2;
    knob_count = 0;
    knob_take_pct = 0;
    hold_fill = 1'b1;
    issue(line_a);
    issue(line_b);
    wait_until_busy(2, 80);
    issue(line_in(21, 3));
    issue(line_in(21, 4));
    issue(line_in(21, 5));
    wait_until_busy(5, 80);
    hold_fill = 1'b0;
    run_cycles(80);
    knob_done_burst = 1'b1;
    knob_take_pct   = 100;
    drain(3000);
    if (paired_retires == 0) fail("no two retirements of one set in consecutive cycles");
    if (set_wakes < 3) fail($sformatf("only %0d set waiters woken", set_wakes));
    finish_test("paired_retires_wake_two_set_waiters");
  endtask

  function automatic int way_of(longint addr);
    int set = set_of(addr);
    if (!tag_valid.exists(set)) return -1;
    for (int way = 0; way < WAYS; way++)
    if (tag_valid[set][way] && tag_line[set][way] == addr) return way;
    return -1;
  endfunction

  task automatic wait_for_state(int entry, int state, int limit, string what);
    int cycles = 0;
    while (!(m_state[entry] == state && !m_offered[entry] && !mw_pick[entry]) && cycles < limit &&
           test_errors == 0) begin
      step();
      cycles++;
    end
    if (cycles >= limit) fail($sformatf("%s: entry %0d not in state %0d", what, entry, state));
  endtask

  // Wake the older of two waiters behind an owner of a cached line, hold its
  // WAKE, and let a flush pass take the line while it is ready. Returns the
  // waiters and the walk's entry.
  task automatic walk_past_woken(longint addr, bit hold_walk, output int older, output int younger,
                                 output int walk);
    int holder;
    int cycles;
    lines.push_back(addr);
    knob_own_pct = 0;
    issue(addr);
    drain(300);

    // Owner with its answer held, two waiters behind it
    knob_own_pct = 100;
    knob_count = 1;
    knob_type = 1;
    hold_rsp = 1'b1;
    issue(addr);
    wait_until_busy(1, 50);
    holder = oldest_match(addr);
    issue(addr);
    issue(addr);
    wait_until_busy(3, 80);
    older = (alloc_order.size() > 0) ? alloc_order[0] : 0;
    younger = (alloc_order.size() > 1) ? alloc_order[1] : 0;
    watch_line = addr;
    watch_older = older;
    watch_younger = younger;
    watch_on = 1'b1;

    // Retire the owner and keep the older waiter's WAKE untaken
    knob_own_pct = 0;
    hold_wakes = 1'b1;
    hold_rsp = 1'b0;
    wait_for_state(holder, M_FREE, 100, "owner");
    wait_for_state(older, M_READY, 20, "older waiter");
    if (m_state[younger] != M_WAIT_LINE) fail("younger waiter no longer waiting");

    // Flush pass over the line's way, which no owner holds
    hold_rsp = hold_walk;
    script_q.push_back(new_pass(addr, way_of(addr)));
    walk   = -1;
    cycles = 0;
    while (walk < 0 && cycles < 40 && test_errors == 0) begin
      step();
      cycles++;
      walk = model_owner(addr);
    end
    if (walk < 0 || m_kind[walk] != K_MAINT) fail("walk pass did not take the line");
    if (walk_ahead_of_ready != 1) fail("walk pass did not meet the ready waiter");
  endtask

  function automatic void check_wakes(longint addr, int expected[$]);
    int seen[$];
    for (int index = 0; index < wake_order.size(); index++)
    if (wake_addr[index] == addr) seen.push_back(wake_order[index]);
    if (seen != expected) fail($sformatf("line wakes %p, expected %p", seen, expected));
  endfunction

  // The walk's entry retires while the older waiter is ready. Its wakeup must
  // leave the younger waiter asleep until the older one has replayed.
  task automatic test_walk_retires_first();
    longint addr;
    int older;
    int younger;
    int walk;
    start_test("walk_retires_beside_ready_waiter", seed + 10);
    addr = line_in(90, 4);
    walk_past_woken(addr, 1'b0, older, younger, walk);
    if (walk >= 0) wait_for_state(walk, M_FREE, 200, "walk entry");
    if (m_state[older] != M_READY || m_offered[older]) fail("older waiter replayed too early");

    // Hold the older WAKE a while longer, on through any error, so that the
    // bound checker sees a second ready entry too
    repeat (20) step();
    if (dut.state_reg[younger*3+:3] !== 3'(M_WAIT_LINE) || dut.wake_pend_reg[younger])
      fail("younger waiter woken by the walk's retirement");
    hold_wakes = 1'b0;
    drain(400);
    if (test_errors == 0) check_wakes(addr, '{older, younger});
    finish_test("walk_retires_beside_ready_waiter");
  endtask

  // The older waiter replays while the walk's entry holds the line and waits
  // again. The walk's retirement must then wake it, not the younger waiter.
  task automatic test_walk_sends_waiter_back();
    longint addr;
    int older;
    int younger;
    int walk;
    start_test("walk_sends_ready_waiter_back", seed + 11);
    addr = line_in(91, 5);
    walk_past_woken(addr, 1'b1, older, younger, walk);
    hold_wakes = 1'b0;
    wait_for_state(older, M_WAIT_LINE, 60, "older waiter");
    if (walk >= 0 && m_state[walk] != M_OWNER) fail("walk entry retired before the replay");
    run_cycles(10);
    hold_rsp = 1'b0;
    drain(400);
    if (test_errors == 0) check_wakes(addr, '{older, older, younger});
    finish_test("walk_sends_ready_waiter_back");
  endtask

  task automatic test_rsp_and_fill();
    longint hit_line;
    longint miss_line;
    start_test("fill_held_by_sink_write", seed + 3);
    hit_line  = line_in(33, 1);
    miss_line = line_in(40, 1);
    lines.push_back(hit_line);
    knob_own_pct = 0;
    knob_fill_delay = 0;
    knob_rsp_delay = 0;
    issue(hit_line);
    drain(200);
    done_count = 0;
    knob_own_pct = 100;
    knob_count = 3;
    knob_type = 2;
    hold_rsp = 1'b1;
    hold_fill = 1'b1;
    issue(hit_line);
    issue(miss_line);
    wait_until_busy(2, 80);
    run_cycles(4);
    knob_rsp_pct = 100;
    knob_fill_pct = 100;
    hold_rsp = 1'b0;
    hold_fill = 1'b0;
    drain(400);
    if (collide_cycles == 0) fail("no fill beat held by a sink payload write");
    if (done_count != 2) fail($sformatf("%0d completions, expected 2", done_count));
    finish_test("fill_held_by_sink_write");
  endtask

  task automatic test_two_half_rvko();
    longint addr;
    int entry;
    int sender;
    start_test("two_half_rvko_last_flit", seed + 4);
    addr = line_in(50, 6);
    lines.push_back(addr);
    knob_own_pct = 0;
    issue(addr);
    drain(200);
    done_count = 0;
    knob_own_pct = 100;
    knob_count = 1;
    knob_type = 2;
    knob_rvk_mask = 16'h8101;
    hold_rsp = 1'b1;
    issue(addr);
    wait_until_busy(1, 50);
    entry  = oldest_match(addr);
    sender = -1;
    for (int index = 0; index < SENDERS; index++) if (sender_q[index].size() == 2) sender = index;
    if (sender < 0) fail("two-flit message not queued");
    else begin
      // Send the low half alone
      manual_q.push_back(sender_q[sender].pop_front().bits);
      run_cycles(4);
      if (dut.count_reg[entry*COUNT_W+:COUNT_W] !== 5'd1) fail("count moved on the first half");
      if (op_valid) fail("DONE offered after the first half");

      // Then the high half, counted one cycle after it arrives
      manual_q.push_back(sender_q[sender].pop_front().bits);
      step();
      if (dut.count_reg[entry*COUNT_W+:COUNT_W] !== 5'd1) fail("count moved in the flit cycle");
      if (op_valid) fail("DONE offered before the sink write");
      step();
      if (dut.count_reg[entry*COUNT_W+:COUNT_W] !== 5'd0)
        fail("count not decremented on the last half");
      if (m_data_mask[entry] !== (16'h8101 & ~m_write_mask[entry]))
        fail("merged words differ from the message mask");
      if (!op_valid || op_kind !== 3'd2 || op_tsb !== entry[IDX_W-1:0])
        fail("DONE not offered after the last half");
    end
    hold_rsp = 1'b0;
    drain(200);
    if (done_count != 1) fail($sformatf("%0d completions, expected 1", done_count));
    finish_test("two_half_rvko_last_flit");
  endtask

  task automatic test_victim_writeback();
    longint line_a;
    longint line_b;
    start_test("victim_to_writeback", seed + 5);
    line_a = line_in(70, 1);
    line_b = line_in(70, 2);
    knob_ways = 1;
    knob_own_pct = 0;
    issue(line_a);
    drain(200);
    knob_count = 3;
    knob_type  = 2;
    issue(line_b);
    drain(400);
    if (wbd_count < 3) fail($sformatf("%0d write-back flits, expected at least 3", wbd_count));
    if (wb_ready_count != 1) fail($sformatf("%0d wb_ready pulses, expected 1", wb_ready_count));
    finish_test("victim_to_writeback");
  endtask

  task automatic test_reset_mid_traffic();
    Op op;
    start_test("reset_mid_traffic", seed + 6);
    for (int tag = 0; tag < 6; tag++) begin
      lines.push_back(line_in(100, tag));
      lines.push_back(line_in(101, tag));
    end
    knob_random_reqs = 1'b1;
    run_cycles(300);
    if (m_busy == 0) fail("no traffic before reset");
    do_reset(2);

    // Allocate an owner in the first cycle after reset
    op = new_request(line_in(100, 9));
    op.act = ACT_OWNER;
    op.count = 1;
    op.wait_mem = 1'b1;
    op.way = 0;
    op.has_victim = 1'b0;
    op.victim = '0;
    op.victim_way = 0;
    op.wb_slot = 0;
    stage[4] = op;
    entries_reserved = 1;
    #1;
    if (fill_ready !== 1'b1 || op_valid !== 1'b0 || tsb_free_idx !== '0)
      fail("first cycle after reset");
    step();
    if (busy_count !== 1 || dut.state_reg[2:0] !== 3'd1) fail("first-cycle allocation lost");
    knob_random_reqs = 1'b1;
    run_cycles(300);
    drain(4000);
    finish_test("reset_mid_traffic");
  endtask

  task automatic test_atomic_entries();
    longint addr;
    start_test("atomic_entry_held_until_write", seed + 7);
    addr = line_in(80, 2);
    lines.push_back(addr);
    knob_own_pct = 0;
    issue(addr);
    drain(200);

    // Hits with nothing to wait for read at once and hold a taken entry
    knob_amo_pct = 100;
    issue(addr);
    issue(addr);
    issue(addr);
    drain(400);
    if (amo_reads != 3) fail($sformatf("%0d atomic reads, expected 3", amo_reads));

    // Atomics that wait for answers read in their DONE and keep the entry
    knob_own_pct = 100;
    knob_count = 2;
    knob_type = 1;
    issue(addr);
    issue(addr);
    drain(800);
    if (amo_keeps != 2) fail($sformatf("%0d atomic DONE passes, expected 2", amo_keeps));
    finish_test("atomic_entry_held_until_write");
  endtask

  task automatic test_random(string name, int test_seed, int ways, int sets, int tags, int cycles);
    start_test(name, test_seed);
    knob_ways = ways;
    knob_amo_pct = 20;
    for (int set = 0; set < sets; set++) begin
      int set_value = rand_range(0, (1 << SET_W) - 1);
      for (int tag = 0; tag < tags; tag++)
      lines.push_back(line_in(set_value, rand_range(0, (1 << (LINE_W - SET_W - 2)) - 1)));
    end
    knob_random_reqs = 1'b1;
    knob_take_pct = rand_range(50, 100);
    knob_req_pct = rand_range(30, 90);
    knob_walk_pct = rand_range(5, 20);
    for (int chunk = 0; chunk < cycles / 1000; chunk++) begin
      run_cycles(1000);
      $display(
          "  %s: %0d cycles, %0d busy, %0d wakes, %0d set wakes, %0d completions, %0d atomic reads",
          name, (chunk + 1) * 1000, m_busy, wake_order.size(), set_wakes, done_count,
          amo_reads + amo_keeps);
      $display("  %s: walk took %0d lines, %0d with a ready entry, slept %0d, dropped %0d wakeups",
               name, walk_takes, walk_ahead_of_ready, walk_sleeps, line_wakes_dropped);
      if (test_errors != 0) break;
    end
    drain(6000);
    if (done_count == 0 || wake_order.size() == 0) fail("random traffic did not exercise wakes");
    finish_test(name);
  endtask

  // Cycle watchdog
  longint watchdog_mark;

  always @(posedge clk) begin
    if (now - watchdog_mark > WATCHDOG) begin
      $display("FAIL: watchdog, no test finished in %0d cycles", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace_set=%d", trace_set)) trace_set = -1;

    passed = 0;
    failed = 0;
    rst = 1'b1;
    rsp_valid = 1'b0;
    fill_valid = 1'b0;
    op_ready = 1'b0;
    s4_tsb_alloc = 1'b0;
    s4_tsb_retire = 1'b0;
    tsb_pay_rd_en = 1'b0;
    clear_all();
    @(posedge clk);
    watchdog_mark = now;
    test_reset_state();
    watchdog_mark = now;
    test_line_waiters();
    watchdog_mark = now;
    test_set_waiter();
    watchdog_mark = now;
    test_way_free();
    watchdog_mark = now;
    test_rsp_and_fill();
    watchdog_mark = now;
    test_two_half_rvko();
    watchdog_mark = now;
    test_victim_writeback();
    watchdog_mark = now;
    test_reset_mid_traffic();
    watchdog_mark = now;
    test_atomic_entries();
    watchdog_mark = now;
    test_paired_retires();
    watchdog_mark = now;
    test_walk_retires_first();
    watchdog_mark = now;
    test_walk_sends_waiter_back();
    watchdog_mark = now;
    test_random("random_two_ways", seed * 7 + 11, 2, 3, 5, 8000);
    watchdog_mark = now;
    test_random("random_one_way", seed * 7 + 12, 1, 2, 4, 8000);
    watchdog_mark = now;
    test_random("random_three_ways", seed * 7 + 13, 3, 4, 7, 8000);
    watchdog_mark = now;
    test_random("random_many_sets", seed * 7 + 14, 4, 12, 6, 8000);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unit test failed");
    $finish;
  end

endmodule
