// Translation unit testbench shared state

`include "bbl_defs.vh"

package tb_mesi_tu_pkg;

  // L2 channel encodings
  localparam int L2_GETS = 0;
  localparam int L2_GETM = 1;
  localparam int L2_PUTS = 2;
  localparam int L2_PUTM = 3;
  localparam int L2_DATA = 0;
  localparam int L2_PUTACK = 1;
  localparam int L2_FWD_GETS = 0;
  localparam int L2_FWD_GETM = 1;
  localparam int L2_FWD_INV = 2;
  localparam int L2_FWD_GETV = 3;

  // Processor operations of the L2 model
  localparam int ACT_LOAD = 0;
  localparam int ACT_STORE = 1;
  localparam int ACT_EVICT = 2;

  // Operations of the home model
  localparam int CMD_SERVE = 0;
  localparam int CMD_CU_WRITE = 1;
  localparam int CMD_ACC_OWN = 2;
  localparam int CMD_ACC_READ = 3;
  localparam int CMD_PRED_READ = 4;
  localparam int CMD_PRED_WRITE = 5;
  localparam int CMD_CPU_READ = 6;
  localparam int CMD_RECALL = 7;

  // Agents and lines. Random traffic and most cases use the first six lines,
  // and the cases that fill every entry of the unit use the rest.
  localparam int LINES = 12;
  localparam int TRAFFIC_LINES = 6;
  localparam int WORDS = 16;
  localparam int DUT_AGENT = 2;
  localparam int CPU_PEER = 1;
  localparam int CU_PEER = 5;
  localparam int ACC_A = 12;
  localparam int ACC_B = 13;
  localparam int HOME = 31;
  localparam logic [33:0] LINE_BASE = 34'h0_1234_5670;
  localparam logic [15:0] FULL = 16'hFFFF;

  typedef logic [`BBL_LINE_W-1:0] line_t;

  // Seeded generator
  int unsigned rng_state = 1;

  function automatic void rng_seed(int unsigned seed);
    rng_state = seed * 32'h9E37_79B9 + 32'h7F4A_7C15;
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rnd_below(int limit);
    return (limit <= 1) ? 0 : int'(rnd() % limit);
  endfunction

  function automatic bit chance(int percent);
    return rnd_below(100) < percent;
  endfunction

  // Time, errors and the abort of a hung case
  longint cycle;
  int errors;
  bit abort;

  function automatic void fail(string text);
    errors++;
    $display("[%0d] ERROR: %s", cycle, text);
  endfunction

  // Lines of the test set
  function automatic logic [33:0] line_addr(int line);
    return LINE_BASE + 34'(line);
  endfunction

  function automatic int line_index(logic [33:0] addr);
    for (int line = 0; line < LINES; line++) begin
      if (line_addr(line) == addr) return line;
    end
    return -1;
  endfunction

  function automatic logic [4:0] home_node(int line);
    logic [33:0] addr = line_addr(line);
    return {1'b1, 2'b00, addr[1:0]};
  endfunction

  function automatic logic [31:0] word_of(line_t data, int word);
    return data[word*32+:32];
  endfunction

  // Value model: the current value of every word and its history
  typedef struct {
    longint at;
    logic [31:0] value;
  } stamp_t;

  logic [31:0] truth[LINES][WORDS];
  stamp_t history[LINES][WORDS][$];

  // Words whose value was lost to an uncorrectable error, until written again
  logic [15:0] poison_truth[LINES];

  // Value of each word where it is kept outside the unit: in the home's copy
  // or in the copy of the peer that owns it. A word given away with RspO
  // carries no value, so it is not known until its new owner writes it.
  logic [31:0] held[LINES][WORDS];
  logic [15:0] held_poison[LINES];
  logic [15:0] held_known[LINES];

  function automatic void value_reset();
    for (int line = 0; line < LINES; line++) begin
      for (int word = 0; word < WORDS; word++) begin
        truth[line][word] = {8'hA0 + 8'(line), 8'(word), 16'h0000};
        history[line][word].delete();
        history[line][word].push_back('{at: cycle, value: truth[line][word]});
      end
      poison_truth[line] = '0;
      for (int word = 0; word < WORDS; word++) held[line][word] = truth[line][word];
      held_poison[line] = '0;
      held_known[line]  = FULL;
    end
  endfunction

  function automatic void poison_set(int line, logic [15:0] mask);
    poison_truth[line] |= mask;
    held_poison[line]  |= mask;
  endfunction

  function automatic void value_write(int line, int word, logic [31:0] value);
    truth[line][word] = value;
    history[line][word].push_back('{at: cycle, value: value});
    poison_truth[line][word] = 1'b0;
  endfunction

  // Record a write by the home or by a peer that owns the word
  function automatic void outside_write(int line, int word, logic [31:0] value);
    value_write(line, word, value);
    held[line][word] = value;
    held_poison[line][word] = 1'b0;
    held_known[line][word] = 1'b1;
  endfunction

  // Record words that the unit gave up with their data
  function automatic void held_take(int line, logic [15:0] mask, line_t data, logic [15:0] poison);
    for (int word = 0; word < WORDS; word++) begin
      if (mask[word]) begin
        held[line][word] = word_of(data, word);
        held_poison[line][word] = poison[word];
        held_known[line][word] = 1'b1;
      end
    end
  endfunction

  function automatic void held_lose(int line, logic [15:0] mask);
    held_known[line] &= ~mask;
  endfunction

  function automatic line_t truth_line(int line);
    line_t data;
    for (int word = 0; word < WORDS; word++) data[word*32+:32] = truth[line][word];
    return data;
  endfunction

  // A value read without ownership may be any value the word held since the
  // read was sent.
  function automatic bit value_seen(int line, int word, logic [31:0] value, longint since);
    for (int index = history[line][word].size() - 1; index >= 0; index--) begin
      if (history[line][word][index].value == value) return 1;
      if (history[line][word][index].at < since) return 0;
    end
    return 0;
  endfunction

  // Fills the home has promised to the L2
  bit fill_expected[LINES];
  line_t fill_data[LINES];
  logic [15:0] fill_poison[LINES];

endpackage
