// MESI L2 model

`include "bbl_defs.vh"

module tb_mesi_l2
  import tb_mesi_tu_pkg::*;
(
    input logic clk,
    input logic rst,

    output logic                        s_l2req_valid,
    input  logic                        s_l2req_ready,
    output logic [                 1:0] s_l2req_type,
    output logic [`BBL_LINE_ADDR_W-1:0] s_l2req_addr,
    output logic [     `BBL_LINE_W-1:0] s_l2req_data,
    output logic [     `BBL_MASK_W-1:0] s_l2req_poison,

    input  logic                        m_l2rsp_valid,
    output logic                        m_l2rsp_ready,
    input  logic [                 1:0] m_l2rsp_type,
    input  logic [`BBL_LINE_ADDR_W-1:0] m_l2rsp_addr,
    input  logic [     `BBL_LINE_W-1:0] m_l2rsp_data,
    input  logic [     `BBL_MASK_W-1:0] m_l2rsp_poison,
    input  logic                        m_l2rsp_inv,

    input  logic                        m_l2fwd_valid,
    output logic                        m_l2fwd_ready,
    input  logic [                 1:0] m_l2fwd_type,
    input  logic [`BBL_LINE_ADDR_W-1:0] m_l2fwd_addr,

    output logic                   s_l2ans_valid,
    input  logic                   s_l2ans_ready,
    output logic [`BBL_LINE_W-1:0] s_l2ans_data,
    output logic [`BBL_MASK_W-1:0] s_l2ans_poison,
    output logic                   s_l2ans_has_data,
    output logic                   s_l2ans_dirty
);

  // Line states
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
  } state_t;

  typedef struct {
    int          kind;
    int          line;
    line_t       data;
    logic [15:0] poison;
  } request_t;

  typedef struct {
    longint      due;
    line_t       data;
    logic [15:0] poison;
    bit          has_data;
  } answer_t;

  state_t          state               [LINES];
  line_t           data                [LINES];
  logic     [15:0] marks               [LINES];
  bit              store_pending       [LINES];
  request_t        requests            [    $];
  request_t        actions             [    $];
  answer_t         answers             [    $];

  // Controls
  bit              random_ops = 0;
  bit              allow_evict = 1;
  int              op_percent = 10;
  int              ready_percent = 100;
  int              answer_delay = 3;
  bit              hold_answers = 0;
  bit              hold_forwards = 0;
  bit              hold_responses = 0;

  // An L2 that has sent PutM no longer holds the line in M. With this control
  // cleared it answers a forward in that window without data, as it may.
  bit              putm_keeps_data = 1;

  // Word that a store writes, or -1 for a random word
  int              store_word = -1;

  // Processor operation run in the cycle that the line's answer or forward is
  // taken, as an L2 does that sends its next request for the line at once
  int              follow_kind         [LINES];
  bit              follow_forward      [LINES];

  // Observations for directed cases
  int              inv_fills           [LINES];
  int              upgrade_invs        [LINES];
  int              forwards_seen       [LINES];
  int              requests_sent;
  longint          fill_cycle          [LINES];
  longint          getm_cycle          [LINES];
  longint          first_accept;
  longint          last_accept;
  longint          request_takes       [    $];
  longint          answer_takes        [    $];
  logic     [15:0] last_poison         [LINES];
  state_t          forward_state       [LINES];
  longint          forward_cycle       [LINES];
  longint          request_cycle       [LINES];
  int              dataless_answers    [LINES];

  function automatic string state_name(state_t value);
    return value.name();
  endfunction

  function automatic bit stable(int line);
    return state[line] == ST_I || state[line] == ST_S || state[line] == ST_M;
  endfunction

  function automatic bit quiet();
    for (int line = 0; line < LINES; line++) if (!stable(line)) return 0;
    return requests.size() == 0 && actions.size() == 0 && answers.size() == 0;
  endfunction

  function automatic void clear();
    for (int line = 0; line < LINES; line++) begin
      state[line]         = ST_I;
      data[line]          = '0;
      marks[line]         = '0;
      store_pending[line] = 0;
      inv_fills[line]     = 0;
      upgrade_invs[line]  = 0;
      forwards_seen[line] = 0;
      fill_cycle[line]    = -1;
      getm_cycle[line]    = -1;
      last_poison[line]   = '0;
      follow_kind[line]   = -1;
      follow_forward[line] = 0;
      forward_state[line] = ST_I;
      forward_cycle[line] = -1;
      request_cycle[line] = -1;
      dataless_answers[line] = 0;
    end
    requests.delete();
    actions.delete();
    answers.delete();
    requests_sent = 0;
    first_accept  = -1;
    last_accept   = -1;
    request_takes.delete();
    answer_takes.delete();
  endfunction

  // Check the copy against the value model before touching it. A poisoned
  // word has no value, only its mark.
  function automatic void check_owned(int line, string where);
    if (marks[line] !== poison_truth[line]) begin
      fail($sformatf(
           "L2 %s line %0d poison marks %h, model %h", where, line, marks[line], poison_truth[line]
           ));
    end
    for (int word = 0; word < WORDS; word++) begin
      if (!marks[line][word] && word_of(data[line], word) !== truth[line][word]) begin
        fail($sformatf(
             "L2 %s line %0d word %0d holds %h, model %h",
             where,
             line,
             word,
             word_of(
                 data[line], word
             ),
             truth[line][word]
             ));
        return;
      end
    end
  endfunction

  function automatic void write_word(int line);
    int word = (store_word >= 0) ? store_word : rnd_below(WORDS);
    logic [31:0] value = rnd();
    check_owned(line, "store");
    data[line][word*32+:32] = value;
    marks[line][word] = 1'b0;
    value_write(line, word, value);
  endfunction

  function automatic void issue(int kind, int line);
    requests.push_back('{kind: kind, line: line, data: data[line], poison: marks[line]});
  endfunction

  // Processor-side operations
  function automatic void do_load(int line);
    if (state[line] == ST_I) begin
      state[line] = ST_IS;
      issue(L2_GETS, line);
    end
  endfunction

  function automatic void do_store(int line);
    case (state[line])
      ST_I: begin
        state[line] = ST_IM;
        store_pending[line] = 1;
        issue(L2_GETM, line);
      end
      ST_S: begin
        state[line] = ST_SM;
        store_pending[line] = 1;
        issue(L2_GETM, line);
      end
      ST_M: write_word(line);
      default: ;
    endcase
  endfunction

  function automatic void do_evict(int line);
    case (state[line])
      ST_S: begin
        state[line] = ST_SI;
        issue(L2_PUTS, line);
      end
      ST_M: begin
        check_owned(line, "evict");
        state[line] = ST_MI;
        issue(L2_PUTM, line);
      end
      default: ;
    endcase
  endfunction

  function automatic bit is_invalid(int line);
    return state[line] == ST_I;
  endfunction

  function automatic bit is_shared(int line);
    return state[line] == ST_S;
  endfunction

  function automatic bit is_modified(int line);
    return state[line] == ST_M;
  endfunction

  task automatic wait_stable(int line);
    while (!stable(line) && !abort) @(posedge clk);
  endtask

  // Queue a processor operation for the next clock
  function automatic void post(int kind, int line);
    actions.push_back('{kind: kind, line: line, data: '0, poison: '0});
  endfunction

  function automatic int random_action();
    int pick = rnd_below(100);
    return (pick < 40) ? ACT_LOAD : (pick < 85 || !allow_evict) ? ACT_STORE : ACT_EVICT;
  endfunction

  function automatic void perform(int kind, int line);
    case (kind)
      ACT_LOAD:  do_load(line);
      ACT_STORE: do_store(line);
      default:   do_evict(line);
    endcase
  endfunction

  // Arm or run the operation that follows an answer or a forward at once
  function automatic void follow_at_once(int kind, int line, bit on_forward);
    follow_kind[line]    = kind;
    follow_forward[line] = on_forward;
  endfunction

  function automatic void follow(int line, bit forward);
    if (follow_kind[line] < 0 || follow_forward[line] != forward) return;
    perform(follow_kind[line], line);
    follow_kind[line] = -1;
  endfunction

  // Apply a response
  function automatic void take_response();
    int line = line_index(m_l2rsp_addr);
    if (line < 0) begin
      fail($sformatf("L2 response for unknown line %h", m_l2rsp_addr));
      return;
    end
    if (m_l2rsp_type == 2'(L2_PUTACK)) begin
      if (state[line] != ST_MI && state[line] != ST_SI && state[line] != ST_II) begin
        fail($sformatf("PutAck for line %0d in %s", line, state_name(state[line])));
      end
      state[line] = ST_I;
      follow(line, 0);
      return;
    end
    if (state[line] != ST_IS && state[line] != ST_IM && state[line] != ST_SM) begin
      fail($sformatf("Data for line %0d in %s", line, state_name(state[line])));
      return;
    end
    if (!fill_expected[line]) begin
      fail($sformatf("Data for line %0d that the home never answered", line));
    end else begin
      if (m_l2rsp_poison !== fill_poison[line]) begin
        fail($sformatf(
             "line %0d fill poison %h, expected %h", line, m_l2rsp_poison, fill_poison[line]));
      end
      for (int word = 0; word < WORDS; word++) begin
        if (!fill_poison[line][word] && word_of(
                m_l2rsp_data, word
            ) !== word_of(
                fill_data[line], word
            )) begin
          fail($sformatf(
               "line %0d fill word %0d is %h, expected %h",
               line,
               word,
               word_of(
                   m_l2rsp_data, word
               ),
               word_of(
                   fill_data[line], word
               )
               ));
          break;
        end
      end
    end
    fill_expected[line] = 0;
    fill_cycle[line] = cycle;
    last_poison[line] = m_l2rsp_poison;
    if (m_l2rsp_inv && state[line] != ST_IS) begin
      fail($sformatf("use-once fill for line %0d in %s", line, state_name(state[line])));
    end
    // A fill with every word poisoned is dropped; a partly poisoned one is
    // kept with its marks
    if (m_l2rsp_poison == FULL) begin
      state[line] = ST_I;
      store_pending[line] = 0;
    end else if (state[line] == ST_IS) begin
      if (m_l2rsp_inv) begin
        inv_fills[line]++;
        state[line] = ST_I;
      end else begin
        data[line]  = m_l2rsp_data;
        marks[line] = m_l2rsp_poison;
        state[line] = ST_S;
      end
    end else begin
      data[line]  = m_l2rsp_data;
      marks[line] = m_l2rsp_poison;
      state[line] = ST_M;
      if (store_pending[line]) write_word(line);
      store_pending[line] = 0;
    end
    follow(line, 0);
  endfunction

  // Apply a forward and queue its answer
  function automatic void take_forward();
    int line = line_index(m_l2fwd_addr);
    bit has = 0;
    if (line < 0) begin
      fail($sformatf("L2 forward for unknown line %h", m_l2fwd_addr));
      return;
    end
    forwards_seen[line]++;
    forward_state[line] = state[line];
    forward_cycle[line] = cycle;
    case (int'(m_l2fwd_type))
      L2_FWD_GETS: begin
        if (state[line] == ST_M) begin
          check_owned(line, "FwdGetS");
          has = 1;
          state[line] = ST_S;
        end else if (state[line] == ST_MI) begin
          has = putm_keeps_data;
          state[line] = ST_SI;
        end else begin
          fail($sformatf("FwdGetS for line %0d in %s", line, state_name(state[line])));
        end
      end
      L2_FWD_GETM: begin
        if (state[line] == ST_M) begin
          check_owned(line, "FwdGetM");
          has = 1;
          state[line] = ST_I;
          getm_cycle[line] = cycle;
        end else if (state[line] == ST_MI) begin
          has = putm_keeps_data;
          state[line] = ST_II;
        end else begin
          fail($sformatf("FwdGetM for line %0d in %s", line, state_name(state[line])));
        end
      end
      L2_FWD_INV: begin
        case (state[line])
          ST_M: begin
            check_owned(line, "FwdInv");
            has = 1;
            state[line] = ST_I;
          end
          ST_MI: begin
            has = putm_keeps_data;
            state[line] = ST_II;
          end
          ST_S: state[line] = ST_I;
          ST_SI: state[line] = ST_II;
          ST_SM: begin
            upgrade_invs[line]++;
            state[line] = ST_IM;
          end
          default: ;
        endcase
      end
      default: begin
        has = (state[line] == ST_M) || (state[line] == ST_MI && putm_keeps_data);
      end
    endcase
    // Drive inverted words on an answer without data after PutM, because the
    // unit must not use them
    if (!has && forward_state[line] == ST_MI) begin
      dataless_answers[line]++;
      answers.push_back('{due: cycle + longint'(rnd_below(answer_delay + 1)), data: ~data[line],
                        poison: '0, has_data: 0});
    end else begin
      answers.push_back('{due: cycle + longint'(rnd_below(answer_delay + 1)), data: data[line],
                        poison: marks[line], has_data: has});
    end
    follow(line, 1);
  endfunction

  // Drive the channels
  always @(posedge clk) begin
    if (rst) begin
      clear();
      s_l2req_valid <= 1'b0;
      m_l2rsp_ready <= 1'b0;
      m_l2fwd_ready <= 1'b0;
      s_l2ans_valid <= 1'b0;
    end else begin
      // A response is applied before a forward taken in the same cycle.
      if (m_l2rsp_valid && m_l2rsp_ready) take_response();
      if (m_l2fwd_valid && m_l2fwd_ready) take_forward();
      if (s_l2req_valid && s_l2req_ready) begin
        if (first_accept < 0) first_accept = cycle;
        last_accept = cycle;
        request_takes.push_back(cycle);
        requests_sent++;
        request_cycle[requests[0].line] = cycle;
        void'(requests.pop_front());
      end
      if (s_l2ans_valid && s_l2ans_ready) begin
        answer_takes.push_back(cycle);
        void'(answers.pop_front());
      end

      // Issue posted or random processor operations
      if (actions.size() != 0) begin
        perform(actions[0].kind, actions[0].line);
        void'(actions.pop_front());
      end else if (random_ops && requests.size() < 3 && chance(op_percent)) begin
        perform(random_action(), rnd_below(TRAFFIC_LINES));
      end

      s_l2req_valid <= (requests.size() != 0);
      if (requests.size() != 0) begin
        s_l2req_type   <= 2'(requests[0].kind);
        s_l2req_addr   <= line_addr(requests[0].line);
        s_l2req_data   <= requests[0].data;
        s_l2req_poison <= requests[0].poison;
      end
      m_l2rsp_ready <= chance(ready_percent) && !hold_responses;
      m_l2fwd_ready <= chance(ready_percent) && !hold_forwards;
      s_l2ans_valid <= !hold_answers && (answers.size() != 0) && (answers[0].due <= cycle);
      if (answers.size() != 0) begin
        s_l2ans_data     <= answers[0].data;
        s_l2ans_poison   <= answers[0].poison;
        s_l2ans_has_data <= answers[0].has_data;
        s_l2ans_dirty    <= answers[0].has_data;
      end
    end
  end

endmodule
