// MESI L2 model of one CPU cluster

`include "bbl_defs.vh"

module bbl_l2_bfm
  import bbl_tb_pkg::*;
#(
    parameter int AGENT = 0,
    parameter int LINES = 16,
    parameter int MSHRS = 8
) (
    input  logic                        clk,
    input  logic                        rst,
    output logic                        m_l2req_valid,
    input  logic                        m_l2req_ready,
    output logic [                 1:0] m_l2req_type,
    output logic [`BBL_LINE_ADDR_W-1:0] m_l2req_addr,
    output logic [     `BBL_LINE_W-1:0] m_l2req_data,
    output logic [     `BBL_MASK_W-1:0] m_l2req_poison,
    input  logic                        s_l2rsp_valid,
    output logic                        s_l2rsp_ready,
    input  logic [                 1:0] s_l2rsp_type,
    input  logic [`BBL_LINE_ADDR_W-1:0] s_l2rsp_addr,
    input  logic [     `BBL_LINE_W-1:0] s_l2rsp_data,
    input  logic [     `BBL_MASK_W-1:0] s_l2rsp_poison,
    input  logic                        s_l2rsp_inv,
    input  logic                        s_l2fwd_valid,
    output logic                        s_l2fwd_ready,
    input  logic [                 1:0] s_l2fwd_type,
    input  logic [`BBL_LINE_ADDR_W-1:0] s_l2fwd_addr,
    output logic                        m_l2ans_valid,
    input  logic                        m_l2ans_ready,
    output logic [     `BBL_LINE_W-1:0] m_l2ans_data,
    output logic [     `BBL_MASK_W-1:0] m_l2ans_poison,
    output logic                        m_l2ans_has_data,
    output logic                        m_l2ans_dirty,
    output logic                        quiesce_req,
    input  logic                        quiesce_ack
);

  // L2 request, response and forward codes
  localparam logic [1:0] GET_S = 2'd0;
  localparam logic [1:0] GET_M = 2'd1;
  localparam logic [1:0] PUT_S = 2'd2;
  localparam logic [1:0] PUT_M = 2'd3;
  localparam logic [1:0] RSP_DATA = 2'd0;
  localparam logic [1:0] RSP_PUT_ACK = 2'd1;
  localparam logic [1:0] FWD_GET_S = 2'd0;
  localparam logic [1:0] FWD_GET_M = 2'd1;
  localparam logic [1:0] FWD_INV = 2'd2;
  localparam logic [1:0] FWD_GET_V = 2'd3;

  typedef enum int {
    ST_I,
    ST_S,
    ST_M,
    ST_IS,
    ST_IM,
    ST_SM,
    ST_MI,
    ST_SI,
    ST_II
  } state_e;

  typedef struct {
    op_t         op;
    logic [63:0] expected;
    longint      start;
  } pend_t;

  typedef struct {
    logic [1:0] kind;
    laddr_t     addr;
    line_t      data;
    mask_t      poison;
  } l2req_t;

  typedef struct {
    line_t data;
    mask_t poison;
    bit    has_data;
    bit    dirty;
  } ans_t;

  state_e          state           [laddr_t];
  line_t           line_data       [laddr_t];
  mask_t           line_poison     [laddr_t];
  bit              line_dirty      [laddr_t];
  bit              line_inv        [laddr_t];
  longint          line_since      [laddr_t];
  pend_t           waiting         [laddr_t] [$];
  l2req_t          req_queue       [      $];
  ans_t            ans_queue       [      $];
  bit              fwd_taking;
  bit              core_in_barrier;
  int              core_phase;
  int              core_idle;
  int              fwd_quiet;
  bit              point_entered;
  int              use_once_fills;
  longint unsigned rng;
  int              evict_pct;
  int              mshr_limit;
  bit              bare_in_mi;
  int              bare_answers;
  bit              quiesce;
  int              stale_inv_in_m;
  int              inv_in_is;
  int              forwards_seen   [      4];
  int              ops_done;

  initial begin
    rng = rng_seed(300 + AGENT);
    evict_pct = 2;
    mshr_limit = MSHRS;
    bare_in_mi = 0;
    bare_answers = 0;
    quiesce = 0;
  end

  assign quiesce_req = quiesce;

  function automatic state_e get_state(laddr_t line);
    return state.exists(line) ? state[line] : ST_I;
  endfunction

  function automatic void set_state(laddr_t line, state_e next);
    if (next == ST_I) begin
      state.delete(line);
      line_poison.delete(line);
      line_dirty.delete(line);
      line_inv.delete(line);
    end else begin
      state[line] = next;
      line_since[line] = cycle;
    end
  endfunction

  function automatic bit transient(state_e value);
    return value != ST_I && value != ST_S && value != ST_M;
  endfunction

  function automatic int count_transient();
    int count = 0;
    foreach (state[line]) if (transient(state[line])) count++;
    return count;
  endfunction

  function automatic int count_held();
    return state.size();
  endfunction

  function automatic int count_waiting();
    int count = 0;
    foreach (waiting[line]) count += waiting[line].size();
    return count;
  endfunction

  // The L2 keeps the poison mark of every word it holds
  function automatic mask_t poison_of(laddr_t line);
    return line_poison.exists(line) ? line_poison[line] : '0;
  endfunction

  function automatic void send_l2req(logic [1:0] kind, laddr_t line);
    l2req_t entry;
    entry.kind = kind;
    entry.addr = line;
    entry.data = (kind == PUT_M) ? line_data[line] : '0;
    entry.poison = (kind == PUT_M) ? poison_of(line) : '0;
    req_queue.push_back(entry);
  endfunction

  function automatic void answer(bit with_data, laddr_t line);
    ans_t entry;
    entry.has_data = with_data;
    entry.data = with_data ? line_data[line] : '0;
    entry.poison = with_data ? poison_of(line) : '0;
    entry.dirty = with_data && line_dirty.exists(line) && line_dirty[line];
    ans_queue.push_back(entry);
  endfunction

  // Carry out one core operation on a line held in M (or a load on S)
  function automatic void perform(pend_t pend);
    laddr_t line = line_of(pend.op.addr);
    int w = word_of(pend.op.addr);
    logic [31:0] old_value = line_data[line][w*32+:32];
    mask_t held = poison_of(line);
    case (pend.op.kind)
      OP_LOAD:
      bbl_ref_pkg::check_load(AGENT, pend.op.addr, pend.expected[31:0], old_value, held[w], "load");
      OP_STORE: begin
        line_data[line][w*32+:32] = pend.op.data;
        line_poison[line] = poison_of(line) & ~(mask_t'(1) << w);
        line_dirty[line] = 1;
      end
      OP_AMO: begin
        logic [63:0] current = {32'b0, old_value};
        logic [63:0] result;
        if (pend.op.wide) current[63:32] = line_data[line][(w+1)*32+:32];
        if (current !== pend.expected)
          fail($sformatf(
               "cpu%0d: AMO on %h read %h, expected %h; %s",
               AGENT,
               pend.op.addr,
               current,
               pend.expected,
               bbl_ref_pkg::word_text(
                   waddr_of(pend.op.addr)
               )
               ));
        else pass();
        result = amo_apply(pend.op.amo, current, {pend.op.data_hi, pend.op.data}, pend.op.wide);
        line_data[line][w*32+:32] = result[31:0];
        if (pend.op.wide) line_data[line][(w+1)*32+:32] = result[63:32];
        line_poison[line] = poison_of(line) & ~(mask_t'(pend.op.wide ? 3 : 1) << w);
        line_dirty[line] = 1;
      end
      OP_COUNT: begin
        bbl_ref_pkg::note_count_result(AGENT, pend.op.addr, old_value);
        line_data[line][w*32+:32] = old_value + 32'd1;
        line_poison[line] = poison_of(line) & ~(mask_t'(1) << w);
        line_dirty[line] = 1;
      end
      OP_ATOMIC: begin
        logic [63:0] current = {32'b0, old_value};
        logic [63:0] result;
        if (pend.op.wide) current[63:32] = line_data[line][(w+1)*32+:32];
        bbl_ref_pkg::note_atomic_result(AGENT, pend.op.addr, int'(pend.expected), current, 0);
        result = amo_apply(pend.op.amo, current, {pend.op.data_hi, pend.op.data}, pend.op.wide);
        line_data[line][w*32+:32] = result[31:0];
        if (pend.op.wide) line_data[line][(w+1)*32+:32] = result[63:32];
        line_dirty[line] = 1;
      end
      default: ;
    endcase
    ops_done++;
  endfunction

  // Record the expectation of an operation in program order
  function automatic pend_t issue(op_t op);
    pend_t pend;
    pend.op = op;
    pend.start = cycle;
    pend.expected = '0;
    case (op.kind)
      OP_LOAD: pend.expected[31:0] = bbl_ref_pkg::expect_load(AGENT, op.addr);
      OP_STORE: bbl_ref_pkg::note_store(AGENT, op.addr, op.data);
      OP_AMO:
      pend.expected = bbl_ref_pkg::note_amo(AGENT, op.addr, op.amo, {op.data_hi, op.data}, op.wide);
      OP_COUNT: bbl_ref_pkg::note_count_issue(AGENT, op.addr);
      OP_ATOMIC:
      pend.expected = 64'(bbl_ref_pkg::note_atomic_issue(AGENT, op.addr, op.amo, {
                                                            op.data_hi, op.data}, op.wide));
      default: ;
    endcase
    return pend;
  endfunction

  // Pick a stable line to give up
  function automatic bit evict_one();
    laddr_t candidates[$];
    foreach (state[line]) begin
      if (transient(state[line])) continue;
      if (waiting.exists(line) && waiting[line].size() != 0) continue;
      if (s_l2fwd_valid && s_l2fwd_addr == line) continue;
      candidates.push_back(line);
    end
    if (candidates.size() == 0) return 0;
    if (count_transient() >= mshr_limit) return 0;
    begin
      laddr_t line = candidates[rng_below(rng, candidates.size())];
      if (state[line] == ST_M) begin
        send_l2req(PUT_M, line);
        set_state(line, ST_MI);
      end else if (rng_pct(rng, 50)) begin
        set_state(line, ST_I);
      end else begin
        send_l2req(PUT_S, line);
        set_state(line, ST_SI);
      end
    end
    return 1;
  endfunction

  // One core operation; returns 0 when it must wait
  function automatic bit try_op(op_t op);
    laddr_t line = line_of(op.addr);
    state_e current = get_state(line);
    bit is_write = (op.kind == OP_STORE || op.kind == OP_AMO || op.kind == OP_COUNT ||
                    op.kind == OP_ATOMIC);
    case (op.kind)
      OP_LOAD, OP_STORE, OP_AMO, OP_COUNT, OP_ATOMIC: begin
        if (s_l2fwd_valid && s_l2fwd_addr == line) return 0;
        if (current == ST_MI || current == ST_SI || current == ST_II) return 0;
        if (current == ST_IS && is_write) return 0;
        if (current == ST_M || (current == ST_S && !is_write)) begin
          perform(issue(op));
          return 1;
        end
        if (current == ST_IS || current == ST_IM || current == ST_SM) begin
          waiting[line].push_back(issue(op));
          return 1;
        end
        if (count_transient() >= mshr_limit) return 0;
        if (current == ST_I && count_held() >= LINES) begin
          void'(evict_one());
          return 0;
        end
        waiting[line].push_back(issue(op));
        if (current == ST_S) begin
          send_l2req(GET_M, line);
          set_state(line, ST_SM);
        end else if (is_write) begin
          send_l2req(GET_M, line);
          set_state(line, ST_IM);
        end else begin
          send_l2req(GET_S, line);
          set_state(line, ST_IS);
        end
        return 1;
      end
      OP_RELEASE: return count_waiting() == 0;
      // The unit acknowledges FwdInv before the L2 has dropped its copy, and the
      // testbench barrier takes no time, so wait for the forward channel to settle.
      OP_ACQUIRE: return fwd_quiet >= 16;
      OP_BARRIER: begin
        if (count_waiting() != 0) return 0;
        core_phase = barrier_phase;
        barrier_arrived++;
        core_in_barrier = 1;
        return 1;
      end
      OP_IDLE: begin
        core_idle++;
        if (core_idle < op.delay) return 0;
        core_idle = 0;
        return 1;
      end
      OP_FLUSH: begin
        if (count_held() == 0) return 1;
        void'(evict_one());
        return 0;
      end
      OP_POINT: begin
        if (count_waiting() != 0) return 0;
        if (!point_entered) begin
          point_entered   = 1;
          at_point[AGENT] = 1;
        end
        if (at_point[AGENT]) return 0;
        point_entered = 0;
        return 1;
      end
      OP_END: begin
        agent_done[AGENT] = 1;
        return 1;
      end
      default: begin
        fail($sformatf("cpu%0d: operation %0d not supported", AGENT, op.kind));
        return 1;
      end
    endcase
  endfunction

  // A forward that the L2 can answer now
  function automatic bit fwd_ready_for(logic [1:0] kind, laddr_t line);
    state_e current = get_state(line);
    if ((kind == FWD_GET_S || kind == FWD_GET_M) && (current == ST_IM || current == ST_SM))
      return 0;
    return 1;
  endfunction

  // With bare_in_mi set, a line whose PutM is not yet answered is given up without data
  function automatic void take_forward(logic [1:0] kind, laddr_t line);
    state_e current = get_state(line);
    bit mi_data = !bare_in_mi;
    forwards_seen[kind]++;
    if (current == ST_MI && bare_in_mi) bare_answers++;
    case (kind)
      FWD_GET_S: begin
        if (current == ST_M) begin
          answer(1, line);
          line_dirty[line] = 0;
          set_state(line, ST_S);
        end else if (current == ST_MI) begin
          answer(mi_data, line);
          set_state(line, ST_II);
        end else begin
          answer(0, line);
        end
      end
      FWD_GET_M: begin
        if (current == ST_M) begin
          answer(1, line);
          set_state(line, ST_I);
        end else if (current == ST_MI) begin
          answer(mi_data, line);
          set_state(line, ST_II);
        end else begin
          answer(0, line);
          if (current == ST_S) set_state(line, ST_I);
        end
      end
      FWD_INV: begin
        case (current)
          ST_M: begin
            stale_inv_in_m++;
            answer(1, line);
            set_state(line, ST_I);
          end
          ST_MI: begin
            answer(mi_data, line);
            set_state(line, ST_II);
          end
          ST_S: begin
            answer(0, line);
            set_state(line, ST_I);
          end
          ST_SM: begin
            answer(0, line);
            set_state(line, ST_IM);
          end
          ST_IS: begin
            inv_in_is++;
            answer(0, line);
            line_inv[line] = 1;
          end
          default: answer(0, line);
        endcase
      end
      default: begin
        answer(current == ST_M || (current == ST_MI && mi_data), line);
      end
    endcase
  endfunction

  function automatic void take_response(logic [1:0] kind, laddr_t line, line_t data, mask_t poison,
                                        bit inv);
    state_e current = get_state(line);
    mask_t  expected = '0;
    if (kind == RSP_PUT_ACK) begin
      if (current == ST_MI || current == ST_SI || current == ST_II) set_state(line, ST_I);
      else fail($sformatf("cpu%0d: PutAck for line %h in state %s", AGENT, line, current.name()));
      return;
    end
    for (int w = 0; w < 16; w++) if (bbl_ref_pkg::expect_poison.exists({line, 4'(w)})) expected[w] = 1;
    if ((poison & ~expected) != 0)
      fail($sformatf("cpu%0d: data for line %h carries poison %h", AGENT, line, poison));
    if (inv) use_once_fills++;
    case (current)
      ST_IS: begin
        line_data[line]   = data;
        line_poison[line] = poison;
        if (inv || (line_inv.exists(line) && line_inv[line])) begin
          foreach (waiting[line][i]) perform(waiting[line][i]);
          waiting.delete(line);
          set_state(line, ST_I);
        end else begin
          set_state(line, ST_S);
          foreach (waiting[line][i]) perform(waiting[line][i]);
          waiting.delete(line);
        end
      end
      ST_IM, ST_SM: begin
        if (inv) fail($sformatf("cpu%0d: GetM data for line %h marked use-once", AGENT, line));
        line_data[line]   = data;
        line_poison[line] = poison;
        line_dirty[line]  = 0;
        set_state(line, ST_M);
        foreach (waiting[line][i]) perform(waiting[line][i]);
        waiting.delete(line);
      end
      default: fail($sformatf("cpu%0d: data for line %h in state %s", AGENT, line, current.name()));
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      m_l2req_valid <= 1'b0;
      m_l2ans_valid <= 1'b0;
      s_l2rsp_ready <= 1'b0;
      s_l2fwd_ready <= 1'b0;
      fwd_taking = 0;
      core_in_barrier = 0;
      core_idle = 0;
      point_entered = 0;
      req_queue.delete();
      ans_queue.delete();
      state.delete();
      line_poison.delete();
      waiting.delete();
    end else begin

      // Response first, then the forward taken in the same cycle
      if (s_l2rsp_valid && s_l2rsp_ready)
        take_response(s_l2rsp_type, s_l2rsp_addr, s_l2rsp_data, s_l2rsp_poison, s_l2rsp_inv);
      fwd_quiet = s_l2fwd_valid ? 0 : fwd_quiet + 1;
      if (s_l2fwd_valid && s_l2fwd_ready) take_forward(s_l2fwd_type, s_l2fwd_addr);

      // Requests and answers leave in order
      if (m_l2req_valid && m_l2req_ready) void'(req_queue.pop_front());
      if (m_l2ans_valid && m_l2ans_ready) void'(ans_queue.pop_front());

      // Core
      if (core_in_barrier) begin
        if (barrier_phase != core_phase) core_in_barrier = 0;
      end else if (prog[AGENT].size() != 0) begin
        if (try_op(prog[AGENT][0])) void'(prog[AGENT].pop_front());
      end
      if (rng_pct(rng, evict_pct)) void'(evict_one());

      // Drive the channels for the next cycle
      m_l2req_valid <= req_queue.size() != 0;
      if (req_queue.size() != 0) begin
        m_l2req_type <= req_queue[0].kind;
        m_l2req_addr <= req_queue[0].addr;
        m_l2req_data <= req_queue[0].data;
        m_l2req_poison <= req_queue[0].poison;
      end
      m_l2ans_valid <= ans_queue.size() != 0;
      if (ans_queue.size() != 0) begin
        m_l2ans_data     <= ans_queue[0].data;
        m_l2ans_poison   <= ans_queue[0].poison;
        m_l2ans_has_data <= ans_queue[0].has_data;
        m_l2ans_dirty    <= ans_queue[0].dirty;
      end
      s_l2rsp_ready <= rng_pct(rng, knob_agent_ready_pct);
      s_l2fwd_ready <= s_l2fwd_valid && !(s_l2fwd_ready) && fwd_ready_for(
          s_l2fwd_type, s_l2fwd_addr
      ) && rng_pct(
          rng, knob_agent_ready_pct
      );

      // Watchdog on lines in transient states
      foreach (state[line]) begin
        if (transient(state[line]) && cycle - line_since[line] == longint'(knob_req_bound))
          fail($sformatf(
               "cpu%0d: line %h in state %s for %0d cycles",
               AGENT,
               line,
               state[line].name(),
               knob_req_bound
               ));
      end
    end
  end

endmodule
