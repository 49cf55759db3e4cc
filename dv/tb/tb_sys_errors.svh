// Error, counter and maintenance tests

// Register offsets of one slice
function automatic logic [11:0] slice_reg(int s, int offset);
  return 12'(`BBL_REG_SLICE_BASE + `BBL_REG_SLICE_STRIDE * s + offset);
endfunction

function automatic logic [11:0] counter_reg(int s, int cls, int index);
  return slice_reg(s, `BBL_SREG_COUNTERS + `BBL_SREG_CLASS_STRIDE * cls + 4 * index);
endfunction

function automatic int set_of(laddr_t line);
  return int'(line[`BBL_SLICE_W+:SET_BITS]);
endfunction

function automatic int axi_pending_all();
  return g_mem[0].u_mem.pending() + g_mem[1].u_mem.pending() + g_mem[2].u_mem.pending() +
      g_mem[3].u_mem.pending();
endfunction

// Wait until no request, flit or AXI transfer has been open for 64 cycles
task automatic wait_quiet();
  int quiet = 0;
  int waited = 0;
  while (quiet < 64 && waited < 20000) begin
    @(posedge clk);
    waited++;
    if (bbl_ref_pkg::tracks.size() != 0 || u_noc.pending() != 0 || axi_pending_all() != 0) quiet = 0;
    else quiet++;
  end
  check(quiet >= 64, "traffic did not settle within 20000 cycles");
endtask

// Run what the programs hold; every busy agent ends with release, barrier and acquire
task automatic run_round();
  int mask = 0;
  for (int a = 0; a < AGENTS; a++) if (prog[a].size() != 0) mask[a] = 1'b1;
  if (mask == 0) return;
  set_active(mask);
  add_phase_end(0);
  for (int a = 0; a < AGENTS; a++) if (agent_active[a]) add(a, make_op(OP_END));
  run_programs();
  wait_quiet();
endtask

// Random evictions in the L2s would write the arrays behind the test's back
function automatic void hold_l2_lines();
  g_cpu[0].u_l2.evict_pct = 0;
  g_cpu[1].u_l2.evict_pct = 0;
  g_cpu[2].u_l2.evict_pct = 0;
  g_cpu[3].u_l2.evict_pct = 0;
endfunction

task automatic set_class_ways(int cls, logic [15:0] ways);
  u_llc_apb.write(12'(`BBL_REG_WAYS_CPU + 4 * cls), {16'b0, ways});
endtask

// A compute unit writes word 0 so the line is Valid and dirty in the chosen way
task automatic place_line(int agent, laddr_t line, int way);
  if (way >= 0) set_class_ways(1, 16'(1 << way));
  add_store(agent, byte_addr(line, 0), 32'(rng_next(prog_rng)));
  run_round();
  if (way >= 0) set_class_ways(1, 16'hFFFF);
endtask

// Error injection
function automatic logic [31:0] inject_value(int s, logic [1:0] array, bit double, int bit_index,
                                             int word);
  logic [31:0] value = '0;
  value[`BBL_INJ_SLICE_MSB:`BBL_INJ_SLICE_LSB] = 2'(s);
  value[`BBL_INJ_ARRAY_MSB:`BBL_INJ_ARRAY_LSB] = array;
  value[`BBL_INJ_DOUBLE_BIT] = double;
  value[`BBL_INJ_ARMED_BIT] = 1'b1;
  value[`BBL_INJ_BIT_MSB:`BBL_INJ_BIT_LSB] = 7'(bit_index);
  value[`BBL_INJ_WORD_MSB:`BBL_INJ_WORD_LSB] = 4'(word);
  return value;
endfunction

task automatic arm_injection(int s, logic [1:0] array, bit double, int bit_index, int word);
  logic [31:0] value = inject_value(s, array, double, bit_index, word);
  logic [31:0] readback;
  u_llc_apb.write(`BBL_REG_ERR_INJECT, value);
  u_llc_apb.read(`BBL_REG_ERR_INJECT, readback);
  note($sformatf(
       "armed %s flip in slice %0d array %0d bit %0d word or way %0d (ERR_INJECT %h)",
       double ? "double" : "single",
       s,
       array,
       bit_index,
       word,
       readback
       ));
  check(readback == value, $sformatf("ERR_INJECT reads %h after writing %h", readback, value));
endtask

task automatic check_injection_used(string what);
  logic [31:0] value;
  u_llc_apb.read(`BBL_REG_ERR_INJECT, value);
  check(!value[`BBL_INJ_ARMED_BIT], $sformatf(
        "%s: ERR_INJECT still armed (%h) after the write it targets", what, value));
endtask

// Hamming position of bit b of a stored code word of data_w bits and check_w check bits: data
// bits take the positions that are not powers of two, check bit k sits at 2**k and the overall
// parity bit, the top one, at 0
function automatic int code_position(int b, int data_w = `BBL_WORD_W,
                                     int check_w = `BBL_ECC_WORD_CHECK);
  int position = 2;
  int count = -1;
  if (b >= data_w + check_w - 1) return 0;
  if (b >= data_w) return 1 << (b - data_w);
  while (count < b) begin
    position++;
    if ((position & (position - 1)) != 0) count++;
  end
  return position;
endfunction

// ERR_INFO syndrome of an injected flip: overall parity error in bit 6, position in bits 5 to 0
function automatic logic [7:0] flip_syndrome(int bit_index, bit double);
  if (double) return 8'(code_position(bit_index) ^ code_position(bit_index + 1));
  return 8'h40 | 8'(code_position(bit_index));
endfunction

// Directory code word of the build: 100-bit entry and eight check bits, or with ACC_EN 0 the
// 24-bit entry and six check bits
function automatic int dir_entry_bits();
  return build_acc ? `BBL_DIR_W : `BBL_DIRC_W;
endfunction

function automatic int dir_check_bits();
  return build_acc ? 8 : 6;
endfunction

// Directory syndrome: the parity error sits above a position of seven or five bits
function automatic logic [7:0] dir_syndrome(int bit_index, bit double);
  int data_w = dir_entry_bits();
  int check_w = dir_check_bits();
  int position = code_position(bit_index, data_w, check_w);
  if (double) position ^= code_position(bit_index + 1, data_w, check_w);
  return 8'(position) | (double ? 8'h00 : 8'(1 << (check_w - 1)));
endfunction

// Error log of one slice
typedef struct {
  logic [31:0] info;
  logic [39:0] addr;
  logic [31:0] ce;
  logic [31:0] ue;
  logic [31:0] cause;
  logic [31:0] loc;
} err_log_t;

task automatic read_err_log(int s, output err_log_t entry);
  logic [31:0] value;
  u_llc_apb.read(slice_reg(s, `BBL_SREG_ERR_INFO), entry.info);
  u_llc_apb.read(slice_reg(s, `BBL_SREG_ERR_ADDR_LO), value);
  entry.addr[31:0] = value;
  u_llc_apb.read(slice_reg(s, `BBL_SREG_ERR_ADDR_HI), value);
  entry.addr[39:32] = value[7:0];
  u_llc_apb.read(slice_reg(s, `BBL_SREG_CE_COUNT), entry.ce);
  u_llc_apb.read(slice_reg(s, `BBL_SREG_UE_COUNT), entry.ue);
  u_llc_apb.read(slice_reg(s, `BBL_SREG_IRQ_CAUSE), entry.cause);
  u_llc_apb.read(slice_reg(s, `BBL_SREG_ERR_LOC), entry.loc);
endtask

function automatic string err_log_text(int s, err_log_t entry);
  return $sformatf(
      "slice %0d ERR_INFO %h ERR_ADDR %h ERR_LOC %h CE_COUNT %0d UE_COUNT %0d IRQ_CAUSE %h",
      s,
      entry.info,
      entry.addr,
      entry.loc,
      entry.ce,
      entry.ue,
      entry.cause
  );
endfunction

// Check the logged error; uncorrectable, word and syndrome are not checked when negative
task automatic check_err_log(string what, int s, logic [1:0] array, int uncorrectable, bit fatal,
                             laddr_t line, int word, int way, int syndrome,
                             output err_log_t entry);
  string text;
  read_err_log(s, entry);
  text = {what, ": ", err_log_text(s, entry)};
  note(text);
  check(entry.info[0], {text, ": VALID is not set"});
  check(entry.info[3:2] == array, $sformatf("%s: array %0d, expected %0d", text, entry.info[3:2], array
        ));
  check(entry.info[5] == fatal, $sformatf("%s: FATAL %0d, expected %0d", text, entry.info[5], fatal));
  if (uncorrectable >= 0)
    check(entry.info[4] == uncorrectable[0], $sformatf(
          "%s: UNCORRECTABLE %0d, expected %0d", text, entry.info[4], uncorrectable));
  check(entry.info[15:8] != 0, {text, ": syndrome is zero"});
  if (syndrome >= 0)
    check(entry.info[15:8] == 8'(syndrome), $sformatf(
          "%s: syndrome %h, expected %h", text, entry.info[15:8], 8'(syndrome)));
  if (word >= 0)
    check(int'(entry.info[19:16]) == word, $sformatf(
          "%s: word %0d, expected %0d", text, entry.info[19:16], word));
  if (array == `BBL_ARRAY_TAG)
    check(entry.addr == 0, $sformatf("%s: ERR_ADDR %h for a tag error, expected zero", text,
                                     entry.addr));
  else
    check(entry.addr[39:6] == line && (entry.addr[5:0] == 0 || (array == `BBL_ARRAY_DATA &&
                                                                  int'(entry.addr[5:2]) == word &&
                                                                  entry.addr[1:0] == 0)),
          $sformatf("%s: ERR_ADDR %h, expected line %h", text, entry.addr, byte_addr(line, 0)));
  check(int'(entry.loc[15:0]) == set_of(line) && entry.loc[31:20] == 0, $sformatf(
        "%s: ERR_LOC set %0d, expected %0d", text, entry.loc[15:0], set_of(line)));
  if (way >= 0)
    check(int'(entry.loc[19:16]) == way, $sformatf(
          "%s: ERR_LOC way %0d, expected %0d", text, entry.loc[19:16], way));
endtask

task automatic clear_errors(int s);
  u_llc_apb.write(slice_reg(s, `BBL_SREG_ERR_INFO), 32'h1);
  u_llc_apb.write(slice_reg(s, `BBL_SREG_IRQ_CAUSE), 32'h1F);
endtask

task automatic check_cause(int s, logic [4:0] expected, string when);
  logic [31:0] value;
  u_llc_apb.read(slice_reg(s, `BBL_SREG_IRQ_CAUSE), value);
  check(value == {27'b0, expected}, $sformatf(
        "%s: slice %0d IRQ_CAUSE %h, expected %h", when, s, value, expected));
endtask

// IRQ_STATUS and the irq pin, with CTRL.IRQ_EN set
task automatic check_irq(logic [3:0] expected, string when);
  logic [31:0] value;
  u_llc_apb.read(`BBL_REG_IRQ_STATUS, value);
  repeat (2) @(posedge clk);
  check(value == {28'b0, expected}, $sformatf(
        "%s: IRQ_STATUS %h, expected %h", when, value, expected));
  check(llc_irq == (expected != 0), $sformatf(
        "%s: irq %0d with IRQ_STATUS %h", when, llc_irq, expected));
endtask

task automatic read_count(int s, int offset, output longint count);
  logic [31:0] value;
  u_llc_apb.read(slice_reg(s, offset), value);
  count = longint'(value);
endtask

// Inject into a data word on its next write, then read it back through another agent
task automatic inject_data_and_read(int s, laddr_t line, int word, int bit_index, bit double,
                                    int writer, int reader);
  arm_injection(s, `BBL_ARRAY_DATA, double, bit_index, word);
  add_store(writer, byte_addr(line, word), 32'(rng_next(prog_rng)));
  run_round();
  check_injection_used($sformatf("data word %0d of line %h", word, line));
  add_load(reader, byte_addr(line, word));
  run_round();
endtask

// Corrected errors in data, directory and tag
task automatic test_error_single();
  laddr_t data_line = make_line(1, 20, 3000);
  laddr_t check_line = make_line(0, 23, 3000);
  laddr_t dir_line = make_line(2, 21, 3000);
  laddr_t tag_line = make_line(3, 22, 3000);
  err_log_t entry;
  longint ce_before;
  longint ce_after;
  longint ue_total;
  int dir_bit = build_acc ? 1 : `BBL_DIRC_W + 3;
  quiet_noc();
  hold_l2_lines();

  // Lines for the data and directory errors, each in a known way
  place_line(4, data_line, 5);
  place_line(5, check_line, 3);
  place_line(6, dir_line, 9);

  // Data bit with CORRECTED disabled: cause set, no interrupt
  read_count(1, `BBL_SREG_CE_COUNT, ce_before);
  inject_data_and_read(1, data_line, 6, 9, 0, 4, 5);
  check_err_log("single flip of data bit 9", 1, `BBL_ARRAY_DATA, 0, 0, data_line, 6, 5,
                flip_syndrome(9, 0), entry);
  check(entry.ce == ce_before + 1, $sformatf(
        "slice 1 CE_COUNT went from %0d to %0d on one corrected word", ce_before, entry.ce));

  // The scrub writes the word back, so a second read counts nothing
  add_load(7, byte_addr(data_line, 6));
  run_round();
  read_count(1, `BBL_SREG_CE_COUNT, ce_after);
  note($sformatf("slice 1 CE_COUNT %0d after reading the corrected word twice", ce_after));
  check(ce_after == ce_before + 1, $sformatf(
        "slice 1 CE_COUNT went from %0d to %0d after two reads of one corrected word", ce_before,
        ce_after));
  check(entry.info[1] == 0, "slice 1 OVERFLOW set after one error");
  check_cause(1, 5'b00001, "corrected data word");
  check_irq(4'b0000, "corrected data word with CORRECTED disabled");
  clear_errors(1);
  read_err_log(1, entry);
  check(entry.info[1:0] == 0 && entry.cause == 0, {
        "after clearing: ", err_log_text(1, entry)});

  // Directory entry, flipped by the ReqS that makes the line Shared
  read_count(2, `BBL_SREG_CE_COUNT, ce_before);
  arm_injection(2, `BBL_ARRAY_DIR, 0, dir_bit, 0);
  add_load(7, byte_addr(dir_line, 1), VAR_SHARED);
  run_round();
  check_injection_used("directory entry");
  add_load(8, byte_addr(dir_line, 2));
  run_round();
  check_err_log("single flip of a directory entry", 2, `BBL_ARRAY_DIR, 0, 0, dir_line, -1, 9,
                dir_syndrome(dir_bit, 0), entry);
  check(entry.ce == ce_before + 1, $sformatf(
        "slice 2 CE_COUNT went from %0d to %0d on one corrected entry", ce_before, entry.ce));
  check_cause(2, 5'b00001, "corrected directory entry");
  check_irq(4'b0000, "corrected directory entry with CORRECTED disabled");
  clear_errors(2);

  // Tag, flipped by the fill of a miss into way 12
  read_count(3, `BBL_SREG_CE_COUNT, ce_before);
  set_class_ways(1, 16'h1000);
  arm_injection(3, `BBL_ARRAY_TAG, 0, 1, 12);
  add_load(9, byte_addr(tag_line, 0));
  run_round();
  set_class_ways(1, 16'hFFFF);
  check_injection_used("tag of way 12");
  add_load(10, byte_addr(tag_line, 1));
  run_round();
  check_err_log("single flip of a tag", 3, `BBL_ARRAY_TAG, 0, 0, tag_line, -1, 12,
                flip_syndrome(1, 0), entry);
  check(entry.ce >= ce_before + 1, $sformatf(
        "slice 3 CE_COUNT went from %0d to %0d after a corrected tag", ce_before, entry.ce));
  check_cause(3, 5'b00001, "corrected tag");

  // A second error before VALID is cleared sets OVERFLOW and keeps the first
  read_count(3, `BBL_SREG_CE_COUNT, ce_before);
  inject_data_and_read(3, tag_line, 2, 0, 0, 11, 4);
  read_err_log(3, entry);
  note({"second error: ", err_log_text(3, entry)});
  check(entry.info[1:0] == 2'b11 && entry.info[3:2] == `BBL_ARRAY_TAG, {
        "second error: the log does not keep the tag error with OVERFLOW: ", err_log_text(
            3, entry
        )});
  check(entry.ce == ce_before + 1, $sformatf(
        "slice 3 CE_COUNT went from %0d to %0d on one corrected word", ce_before, entry.ce));
  clear_errors(3);
  read_err_log(3, entry);
  check(entry.info[1:0] == 0, {"slice 3 VALID or OVERFLOW left after clearing: ", err_log_text(
        3, entry)});

  // Check bit with CORRECTED enabled: interrupt until the cause is cleared
  u_llc_apb.write(`BBL_REG_IRQ_ENABLE, 32'h1F);
  check_irq(4'b0000, "no cause left");
  read_count(0, `BBL_SREG_CE_COUNT, ce_before);
  inject_data_and_read(0, check_line, 15, 35, 0, 5, 6);
  check_err_log("single flip of check bit 3", 0, `BBL_ARRAY_DATA, 0, 0, check_line, 15, 3,
                flip_syndrome(35, 0), entry);
  check(entry.ce == ce_before + 1, $sformatf(
        "slice 0 CE_COUNT went from %0d to %0d on one corrected word", ce_before, entry.ce));
  check_irq(4'b0001, "corrected word with CORRECTED enabled");
  u_llc_apb.write(`BBL_REG_CTRL, 32'h0);
  repeat (2) @(posedge clk);
  check(!llc_irq, "irq stays high with CTRL.IRQ_EN clear");
  u_llc_apb.write(`BBL_REG_CTRL, 32'h1);
  clear_errors(0);
  check_irq(4'b0000, "CORRECTED cleared");
  u_llc_apb.write(`BBL_REG_IRQ_ENABLE, `BBL_IRQ_ENABLE_RESET);

  // Single flips are never counted as uncorrectable
  ue_total = 0;
  for (int s = 0; s < SLICES; s++) begin
    longint count;
    read_count(s, `BBL_SREG_UE_COUNT, count);
    ue_total += count;
  end
  check(ue_total == 0, $sformatf("UE_COUNT sums to %0d after single flips only", ue_total));
endtask

// A corrected word is written back, so a second read finds no error
task automatic test_error_scrub();
  laddr_t line = make_line(1, 24, 3000);
  err_log_t entry;
  longint ce_before;
  quiet_noc();
  hold_l2_lines();
  place_line(4, line, -1);
  read_count(1, `BBL_SREG_CE_COUNT, ce_before);
  inject_data_and_read(1, line, 4, 17, 0, 5, 6);
  read_err_log(1, entry);
  note({"first read: ", err_log_text(1, entry)});
  check(entry.ce == ce_before + 1, $sformatf(
        "CE_COUNT went from %0d to %0d on the first read", ce_before, entry.ce));
  clear_errors(1);

  // Read the word again, then the whole line
  add_load(7, byte_addr(line, 4));
  run_round();
  load_words(8, line, 16'hFFFF);
  run_round();
  read_err_log(1, entry);
  note({"after two more reads: ", err_log_text(1, entry)});
  check(entry.ce == ce_before + 1, $sformatf(
        "CE_COUNT rose to %0d on later reads, so the corrected word was not written back", entry.ce
        ));
  check(!entry.info[0], "a later read of the corrected word logged an error again");
  clear_errors(1);
endtask

// Double error in a line whose other words three accelerators own
task automatic test_error_double_owned();
  laddr_t line = make_line(2, 30, 3100);
  laddr_t neighbour = make_line(2, 30, 3101);
  laddr_t stale_line = make_line(2, 31, 3100);
  int way = 6;
  err_log_t entry;
  longint ce_before;
  longint ue_before;
  line_t memory;
  if (!build_acc) begin
    error_double_owned_line();
    return;
  end
  quiet_noc();
  hold_l2_lines();
  acc_config = '{
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O),
      acc_cfg(0, `BBL_ACFG_RTYPE_V, 0, `BBL_ACFG_WTYPE_WT)
  };
  set_active(16'hFFFF);
  configure_accs();
  read_count(2, `BBL_SREG_CE_COUNT, ce_before);
  read_count(2, `BBL_SREG_UE_COUNT, ue_before);

  // Three owners take words 0 to 11; the fill brings word 13 in with two bits flipped
  set_class_ways(2, 16'(1 << way));
  arm_injection(2, `BBL_ARRAY_DATA, 1, 20, 13);
  store_words(12, line, 16'h000F);
  store_words(13, line, 16'h00F0);
  store_words(14, line, 16'h0F00);
  run_round();
  set_class_ways(2, 16'hFFFF);
  check_injection_used("word 13 of the owned line");
  begin
    int owned = 0;
    for (int w = 0; w < 16; w++) if (bbl_ref_pkg::owner_of({line, 4'(w)}) >= 0) owned++;
    note($sformatf("line %h: %0d words owned by acc12 to acc14 before the reads", line, owned));
  end
  for (int w = 0; w < 12; w++)
    check(bbl_ref_pkg::owner_of({line, 4'(w)}) == 12 + w / 4, $sformatf(
          "word %0d of line %h is owned by %0d, expected %0d",
          w,
          line,
          bbl_ref_pkg::owner_of(
              {line, 4'(w)}
          ),
          12 + w / 4
          ));

  // A compute unit and an accelerator read around the owners
  bbl_ref_pkg::expect_poison[{line, 4'd13}] = 1;
  load_words(4, line, 16'hFFFF);
  load_words(15, line, 16'hF001);
  run_round();

  // A CPU read recalls every owned word with FwdReqS
  load_words(0, line, 16'hFFFF);
  run_round();
  for (int w = 0; w < 12; w++)
    check(bbl_ref_pkg::owner_of({line, 4'(w)}) < 0, $sformatf(
          "word %0d of line %h is still owned after a CPU read", w, line));

  // The recalled words come back clean from the home
  load_words(5, line, 16'hFFFF);
  load_words(15, line, 16'h2FFF);
  run_round();

  check_err_log("double flip in word 13", 2, `BBL_ARRAY_DATA, 1, 0, line, 13, way,
                flip_syndrome(20, 1), entry);
  check(entry.ue >= ue_before + 1, $sformatf(
        "UE_COUNT went from %0d to %0d with word 13 read uncorrectable", ue_before, entry.ue));
  check(entry.ce == ce_before, $sformatf(
        "CE_COUNT went from %0d to %0d on a double flip", ce_before, entry.ce));
  check_cause(2, 5'b00010, "uncorrectable data word");
  check_irq(4'b0100, "uncorrectable data word");

  // The line leaves for memory with word 13 still poisoned
  set_class_ways(2, 16'(1 << way));
  load_words(15, neighbour, 16'h0001);
  run_round();
  set_class_ways(2, 16'hFFFF);
  memory = ddr_read(line);
  check(ddr_poison[line] == 16'h2000, $sformatf(
        "line %h written to memory with poison %h, expected 2000", line, ddr_poison[line]));
  for (int w = 0; w < 16; w++) begin
    logic [31:0] expected = bbl_ref_pkg::committed_value({line, 4'(w)});
    if (w == 13) continue;
    check(memory[w*32+:32] == expected, $sformatf(
          "memory word %0d of line %h holds %h, expected %h", w, line, memory[w*32+:32], expected));
  end
  load_words(6, line, 16'hFFFF);
  run_round();
  clear_errors(2);
  check_irq(4'b0000, "UNCORRECTABLE cleared");

  // A bad stale copy of an owned word never reaches a reader
  read_count(2, `BBL_SREG_UE_COUNT, ue_before);
  arm_injection(2, `BBL_ARRAY_DATA, 1, 3, 2);
  store_words(12, stale_line, 16'h0004);
  run_round();
  check_injection_used("stale copy of an owned word");
  load_words(1, stale_line, 16'hFFFF);
  run_round();
  load_words(7, stale_line, 16'hFFFF);
  run_round();
  read_err_log(2, entry);
  note($sformatf(
       "after the stale copy was recalled: %s (UE_COUNT was %0d)", err_log_text(2, entry), ue_before));
  clear_errors(2);
endtask

// With ACC_EN 0 only a CPU owns, and it owns the whole line. The owner takes the line with
// word 13 poisoned, and every later answer comes from the owner's copy or its revoked data.
task automatic error_double_owned_line();
  laddr_t line = make_line(2, 30, 3100);
  laddr_t neighbour = make_line(2, 30, 3101);
  int way = 6;
  err_log_t entry;
  longint ce_before;
  longint ue_before;
  line_t memory;
  quiet_noc();
  hold_l2_lines();
  set_active(16'hFFFF);
  read_count(2, `BBL_SREG_CE_COUNT, ce_before);
  read_count(2, `BBL_SREG_UE_COUNT, ue_before);

  // The fill of a compute unit's write brings word 13 in with two bits flipped
  set_class_ways(1, 16'(1 << way));
  arm_injection(2, `BBL_ARRAY_DATA, 1, 20, 13);
  store_words(4, line, 16'h0001);
  run_round();
  set_class_ways(1, 16'hFFFF);
  check_injection_used("word 13 of the line");

  // CPU0 takes the line with ReqOdata, word 13 poisoned, and writes words 0 to 11
  bbl_ref_pkg::expect_poison[{line, 4'd13}] = 1;
  store_words(0, line, 16'h0FFF);
  run_round();
  for (int w = 0; w < 16; w++)
    check(bbl_ref_pkg::owner_of({line, 4'(w)}) == 0, $sformatf(
          "word %0d of line %h is owned by %0d, expected CPU0", w, line, bbl_ref_pkg::owner_of(
          {line, 4'(w)})));

  // A compute unit and an accelerator read from the owner
  load_words(5, line, 16'hFFFF);
  load_words(15, line, 16'hF001);
  run_round();

  // A CPU read recalls the line with FwdReqS
  load_words(1, line, 16'hFFFF);
  run_round();
  for (int w = 0; w < 16; w++)
    check(bbl_ref_pkg::owner_of({line, 4'(w)}) < 0, $sformatf(
          "word %0d of line %h is still owned after a CPU read", w, line));
  load_words(6, line, 16'hFFFF);
  load_words(14, line, 16'h2FFF);
  run_round();

  check_err_log("double flip in word 13", 2, `BBL_ARRAY_DATA, 1, 0, line, 13, way,
                flip_syndrome(20, 1), entry);
  check(entry.ue >= ue_before + 1, $sformatf(
        "UE_COUNT went from %0d to %0d with word 13 read uncorrectable", ue_before, entry.ue));
  check(entry.ce == ce_before, $sformatf(
        "CE_COUNT went from %0d to %0d on a double flip", ce_before, entry.ce));
  check_cause(2, 5'b00010, "uncorrectable data word");
  check_irq(4'b0100, "uncorrectable data word");

  // The line leaves for memory with word 13 still poisoned
  for (int a = 0; a < 4; a++) add(a, make_op(OP_FLUSH));
  run_round();
  set_class_ways(2, 16'(1 << way));
  load_words(15, neighbour, 16'h0001);
  run_round();
  set_class_ways(2, 16'hFFFF);
  memory = ddr_read(line);
  check(ddr_poison[line] == 16'h2000, $sformatf(
        "line %h written to memory with poison %h, expected 2000", line, ddr_poison[line]));
  for (int w = 0; w < 16; w++) begin
    logic [31:0] expected = bbl_ref_pkg::committed_value({line, 4'(w)});
    if (w == 13) continue;
    check(memory[w*32+:32] == expected, $sformatf(
          "memory word %0d of line %h holds %h, expected %h", w, line, memory[w*32+:32], expected));
  end
  load_words(7, line, 16'hFFFF);
  run_round();
  clear_errors(2);
  check_irq(4'b0000, "UNCORRECTABLE cleared");
endtask

// Walk a range of lines in the chosen slices and wait for DONE
task automatic maint_walk(logic [1:0] op, int slices, laddr_t first, laddr_t last, int limit);
  logic [39:0] base = byte_addr(first, 0);
  logic [39:0] final_byte = byte_addr(last, 15);
  logic [31:0] status;
  int waited = 0;
  u_llc_apb.write(`BBL_REG_MAINT_BASE_L, base[31:0]);
  u_llc_apb.write(`BBL_REG_MAINT_BASE_H, {24'b0, base[39:32]});
  u_llc_apb.write(`BBL_REG_MAINT_LAST_L, final_byte[31:0]);
  u_llc_apb.write(`BBL_REG_MAINT_LAST_H, {24'b0, final_byte[39:32]});
  u_llc_apb.write(`BBL_REG_MAINT_CMD, {24'b0, 4'(slices), 2'b0, op});
  note($sformatf(
       "%s walk of slices %b from %h to %h started",
       op == `BBL_MAINT_FLUSH ? "FLUSH" : "INVALIDATE",
       4'(slices),
       base,
       final_byte
       ));
  do begin
    repeat (16) @(posedge clk);
    u_llc_apb.read(`BBL_REG_MAINT_STATUS, status);
    waited += 20;
  end while ((status[7:4] & 4'(slices)) != 4'(slices) && waited < limit);
  note($sformatf("walk ended after about %0d cycles, MAINT_STATUS %h", waited, status));
  check((status[7:4] & 4'(slices)) == 4'(slices), $sformatf(
        "walk not DONE after %0d cycles: MAINT_STATUS %h", limit, status));
  check((status[3:0] & 4'(slices)) == 0, $sformatf(
        "BUSY still set with DONE: MAINT_STATUS %h", status));
endtask

// The model forgets the words of a lost line and takes the memory copy
function automatic void lose_line(laddr_t line);
  line_t memory = ddr_read(line);
  for (int w = 0; w < 16; w++) begin
    waddr_t waddr = {line, 4'(w)};
    bbl_ref_pkg::touch(waddr);
    bbl_ref_pkg::expect_poison.delete(waddr);
    if (ddr_poison[line][w]) bbl_ref_pkg::expect_poison[waddr] = 1;
    bbl_ref_pkg::words[waddr].committed = memory[w*32+:32];
    bbl_ref_pkg::words[waddr].written = 0;
    bbl_ref_pkg::add_history(waddr, $sformatf("line lost, memory %h", memory[w*32+:32]));
  end
endfunction

// Uncorrectable directory entry and tag: fatal line, retired way, INVALIDATE brings them back
task automatic test_error_tag_fatal();
  laddr_t dir_line = make_line(1, 40, 3200);
  laddr_t tag_line = make_line(3, 41, 3200);
  err_log_t entry;
  longint ue_before;
  longint writes_before;
  line_t memory_before;
  int dir_bit = build_acc ? 1 : dir_entry_bits() + dir_check_bits() - 2;
  quiet_noc();
  hold_l2_lines();

  // Directory entry made uncorrectable by the ReqS that writes it
  place_line(4, dir_line, 4);
  read_count(1, `BBL_SREG_UE_COUNT, ue_before);
  arm_injection(1, `BBL_ARRAY_DIR, 1, dir_bit, 0);
  add_load(5, byte_addr(dir_line, 3), VAR_SHARED);
  run_round();
  check_injection_used("directory entry");

  // Every later request gets its usual answer with every word poisoned
  for (int w = 0; w < 16; w++) bbl_ref_pkg::expect_poison[{dir_line, 4'(w)}] = 1;
  load_words(6, dir_line, 16'hFFFF);
  add_load(12, byte_addr(dir_line, 5));
  add_load(0, byte_addr(dir_line, 7));
  add(0, make_op(OP_FLUSH));
  run_round();

  // A write to the fatal line is acknowledged and dropped
  add_store(7, byte_addr(dir_line, 0), 32'(rng_next(prog_rng)));
  run_round();
  bbl_ref_pkg::expect_poison[{dir_line, 4'd0}] = 1;
  add_load(8, byte_addr(dir_line, 0));
  run_round();
  check_err_log("uncorrectable directory entry", 1, `BBL_ARRAY_DIR, -1, 1, dir_line, -1, 4,
                dir_syndrome(dir_bit, 1), entry);
  check(entry.ue >= ue_before + 1, $sformatf(
        "slice 1 UE_COUNT went from %0d to %0d on a directory error", ue_before, entry.ue));
  check(entry.cause[`BBL_IRQ_FATAL], "slice 1 FATAL cause not set");
  check_irq(4'b0010, "fatal directory entry");

  // The fatal line is never chosen as a victim
  for (int k = 0; k < 32; k++) load_words(4 + k % 8, make_line(1, 40, 3300 + k), 16'h0001);
  run_round();
  add_load(9, byte_addr(dir_line, 8));
  run_round();

  // INVALIDATE drops it without writing it back
  memory_before = ddr_read(dir_line);
  writes_before = axi_writes(1);
  maint_walk(`BBL_MAINT_INVALIDATE, 4'b0010, dir_line, dir_line, 20000);
  wait_quiet();
  check(ddr_data[dir_line] == memory_before && axi_writes(1) == writes_before, $sformatf(
        "INVALIDATE wrote the fatal line back (%0d writes)", axi_writes(1) - writes_before));
  read_err_log(1, entry);
  check(entry.cause[`BBL_IRQ_MAINT_DONE], "slice 1 MAINT_DONE cause not set after the walk");
  lose_line(dir_line);
  load_words(10, dir_line, 16'hFFFF);
  run_round();
  clear_errors(1);

  // Tag made uncorrectable by the fill of a miss into way 7; that first answer is not specified
  read_count(3, `BBL_SREG_UE_COUNT, ue_before);
  set_class_ways(1, 16'h0080);
  arm_injection(3, `BBL_ARRAY_TAG, 1, 1, 7);
  g_cu[4].u_cu.probe_read(tag_line, 16'hFFFF);
  wait_quiet();
  set_class_ways(1, 16'hFFFF);
  check_injection_used("tag of way 7");

  // Look up the set once more, since the bad tag is found when it is next read
  g_cu[4].u_cu.probe_read(make_line(3, 41, 3214), 16'h0001);
  wait_quiet();
  check_err_log("uncorrectable tag", 3, `BBL_ARRAY_TAG, -1, 1, tag_line, -1, 7,
                flip_syndrome(1, 1), entry);
  check(entry.ue >= ue_before + 1, $sformatf(
        "slice 3 UE_COUNT went from %0d to %0d on a tag error", ue_before, entry.ue));
  check(entry.cause[`BBL_IRQ_FATAL], "slice 3 FATAL cause not set");
  check_irq(4'b1000, "fatal tag");

  // The line misses and comes from memory; with one way retired sixteen dirty lines overflow the set
  writes_before = axi_writes(3);
  add_store(5, byte_addr(tag_line, 0), 32'(rng_next(prog_rng)));
  for (int k = 0; k < 15; k++) store_words(6 + k % 6, make_line(3, 41, 3201 + k), 16'h0001);
  run_round();
  load_words(11, tag_line, 16'hFFFE);
  run_round();
  note($sformatf("sixteen dirty lines in a set with a retired way: %0d write-backs", axi_writes(3) -
                                                                                     writes_before));
  check(axi_writes(3) > writes_before,
        "sixteen dirty lines fit a set with a retired way, so the way is still in use");

  // INVALIDATE over the set returns the way: sixteen new dirty lines then fit
  maint_walk(`BBL_MAINT_INVALIDATE, 4'b1000, tag_line, make_line(3, 41, 3215), 40000);
  wait_quiet();
  writes_before = axi_writes(3);
  for (int k = 0; k < 16; k++) store_words(4 + k % 8, make_line(3, 41, 3220 + k), 16'h0001);
  run_round();
  note($sformatf("sixteen dirty lines after INVALIDATE: %0d write-backs", axi_writes(3) -
                                                                          writes_before));
  check(axi_writes(3) == writes_before,
        "sixteen dirty lines do not fit the set after INVALIDATE returned the retired way");
  clear_errors(3);
  check_irq(4'b0000, "FATAL and MAINT_DONE cleared");
  add_final_reads();
  run_programs();
endtask

// A scrub and a write or atomic to the same word in flight together
task automatic test_scrub_race();
  int word = 5;
  longint ce_before;
  longint ce_after;
  int scrubs_seen = 0;
  hold_l2_lines();
  acc_config[0] = acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O);
  set_active(16'hFFFF);
  configure_accs();
  for (int round = 0; round < 16; round++) begin
    laddr_t line = make_line(0, 8 + round, 3400 + round);
    int kind = round % 4;
    int delay = rng_below(prog_rng, 12);
    store_words(4, line, 16'h0001);
    run_round();
    arm_injection(0, `BBL_ARRAY_DATA, 0, (7 * round) % 39, word);
    add_store(5, byte_addr(line, word), 32'(rng_next(prog_rng)));
    run_round();
    check_injection_used($sformatf("round %0d", round));
    read_count(0, `BBL_SREG_CE_COUNT, ce_before);

    // A full-line read corrects word 5 while a write or atomic reaches it
    case (kind)
      0: add_load(6, byte_addr(line, 4), VAR_FULL);
      1: begin
        add_load(6, byte_addr(line, 4), VAR_FULL);
        add_idle(7, delay);
        add_store(7, byte_addr(line, word), 32'(rng_next(prog_rng)));
      end
      2: begin
        op_t op = make_op(OP_AMO, byte_addr(line, word), 32'(rng_next(prog_rng)));
        op.amo = `BBL_AMO_ADD;
        add_load(6, byte_addr(line, 4), VAR_FULL);
        add_idle(12, delay);
        add(12, op);
      end
      default: begin
        add_idle(6, delay);
        add_load(6, byte_addr(line, 4), VAR_FULL);
        add_store(7, byte_addr(line, word), 32'(rng_next(prog_rng)));
      end
    endcase
    run_round();
    if (kind == 2) begin
      flush_acc(0);
      wait_quiet();
    end

    // Later reads from the home see the last update
    add_load(8, byte_addr(line, word));
    run_round();
    add_load(9, byte_addr(line, word));
    run_round();
    read_count(0, `BBL_SREG_CE_COUNT, ce_after);
    note($sformatf(
         "round %0d (%s, delay %0d): CE_COUNT %0d to %0d",
         round,
         kind == 0 ? "read alone" : kind == 2 ? "atomic" : "write",
         delay,
         ce_before,
         ce_after
         ));
    if (kind == 0) begin
      check(ce_after == ce_before + 1, $sformatf(
            "round %0d: CE_COUNT rose by %0d over three reads of one corrected word",
            round,
            ce_after - ce_before
            ));
      if (ce_after == ce_before + 1) scrubs_seen++;
    end
    clear_errors(0);
  end
  require_event("rounds where the scrub was seen to write the word back", scrubs_seen);
endtask

// Accelerator cache flush through CTRL.FLUSH; afterwards it owns nothing
int flushed_words = 0;

task automatic flush_acc(int index);
  logic [31:0] value;
  int reads = 0;
  int owned = 0;
  int write_backs;
  bit owned_lines[laddr_t];
  foreach (bbl_ref_pkg::owner[waddr])
    if (bbl_ref_pkg::owner[waddr] == 12 + index) begin
      owned++;
      owned_lines[waddr[37:4]] = 1;
    end
  flushed_words += owned;
  write_backs = bbl_ref_pkg::sent_count[12+index][`BBL_REQ_WB];
  acc_read(index, `BBL_ACC_REG_CTRL, value);
  value[`BBL_ACC_CTRL_FLUSH_BIT] = 1'b1;
  acc_write(index, `BBL_ACC_REG_CTRL, value);
  do begin
    acc_read(index, `BBL_ACC_REG_CTRL, value);
    reads++;
  end while (value[`BBL_ACC_CTRL_FLUSH_BIT] && reads < 1000);
  check(!value[`BBL_ACC_CTRL_FLUSH_BIT], $sformatf(
        "acc%0d CTRL.FLUSH still reads 1 after %0d reads", 12 + index, reads));
  foreach (bbl_ref_pkg::owner[waddr])
    if (bbl_ref_pkg::owner[waddr] == 12 + index)
      fail($sformatf("acc%0d still owns word %h after CTRL.FLUSH", 12 + index, {waddr, 2'b00}));
  write_backs = bbl_ref_pkg::sent_count[12+index][`BBL_REQ_WB] - write_backs;

  // Other agents can take owned lines during the flush, so the ReqWB count is only logged
  note($sformatf(
       "acc%0d flushed %0d owned words in %0d lines with %0d ReqWB, CTRL.FLUSH read %0d times",
       12 + index,
       owned,
       owned_lines.size(),
       write_backs,
       reads
       ));
endtask

// A write-back answered with RspErr sets WRITE_ERROR and fails the next fence only
task automatic check_write_back_error();
  laddr_t line = make_line(2, 60, 3600);
  waddr_t waddr = {line, 4'd0};
  logic [31:0] old_value;
  logic [31:0] status;
  longint illegal_before;
  longint illegal_after;
  int wrong_slice = (home_of(line) + 1) % SLICES;
  int errors_before;
  require_event("owned words written back by CTRL.FLUSH before a reset", flushed_words);
  acc_write(1, `BBL_ACC_REG_CONFIG, acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_O));
  old_value = bbl_ref_pkg::committed_value(waddr);

  // The word is owned, then its write-back goes to a slice that does not home it
  add_store(13, byte_addr(line, 0), 32'(rng_next(prog_rng)));
  run_round();
  read_count(wrong_slice, `BBL_SREG_ILLEGAL_COUNT, illegal_before);
  errors_before = bbl_ref_pkg::got_count[13][`BBL_RSP_ERR];
  knob_misroute_wb = 13;
  flush_acc(1);
  wait_quiet();
  knob_misroute_wb = -1;
  read_count(wrong_slice, `BBL_SREG_ILLEGAL_COUNT, illegal_after);
  check(bbl_ref_pkg::got_count[13][`BBL_RSP_ERR] == errors_before + 1, $sformatf(
        "acc13 got %0d RspErr for its misrouted write-back",
        bbl_ref_pkg::got_count[13][`BBL_RSP_ERR] - errors_before
        ));
  check(illegal_after == illegal_before + 1, $sformatf(
        "slice %0d ILLEGAL_COUNT went from %0d to %0d", wrong_slice, illegal_before, illegal_after));
  acc_read(1, `BBL_ACC_REG_STATUS, status);
  note($sformatf(
       "acc13 write-back sent to slice %0d: ILLEGAL_COUNT %0d to %0d, STATUS %h",
       wrong_slice,
       illegal_before,
       illegal_after,
       status
       ));
  check(status[`BBL_ACC_STATUS_WRITE_ERROR_BIT], $sformatf(
        "acc13 STATUS %h without WRITE_ERROR after a RspErr write-back", status));

  // The dropped word keeps its old value at the home; no agent reads it again
  bbl_ref_pkg::words[waddr].committed = old_value;
  bbl_ref_pkg::add_history(waddr, $sformatf("write-back dropped, home keeps %h", old_value));

  // Only the first fence completes with an error
  g_acc[13].u_drv.expect_errors = 1;
  g_acc[13].u_drv.errors_seen = 0;
  add(13, make_op(OP_RELEASE));
  add(13, make_op(OP_RELEASE));
  run_round();
  note($sformatf("acc13: %0d of two fences completed with m_dp_error", g_acc[13].u_drv.errors_seen
       ));
  check(g_acc[13].u_drv.errors_seen == 1, $sformatf(
        "%0d fences completed with m_dp_error after one failed write-back",
        g_acc[13].u_drv.errors_seen
        ));
  g_acc[13].u_drv.expect_errors = 0;
  acc_read(1, `BBL_ACC_REG_STATUS, status);
  check(status[`BBL_ACC_STATUS_WRITE_ERROR_BIT], "WRITE_ERROR cleared by the fence");
  acc_write(1, `BBL_ACC_REG_CTRL, 32'h200 | `BBL_ACC_RETRY_RESET);
  acc_read(1, `BBL_ACC_REG_STATUS, status);
  check(!status[`BBL_ACC_STATUS_WRITE_ERROR_BIT], $sformatf(
        "acc13 STATUS %h after CTRL.CLEAR_ERROR", status));
  acc_read(1, `BBL_ACC_REG_CTRL, status);
  check(status == 32'(`BBL_ACC_RETRY_RESET), $sformatf(
        "acc13 CTRL reads %h after CLEAR_ERROR", status));
  clear_errors(wrong_slice);
endtask

// Per-class counters against the reference model's own count
longint counter_now[SLICES][3][`BBL_CNT_EVENTS];
longint model_before[SLICES][3][`BBL_CNT_EVENTS];
longint model_moved[`BBL_CNT_EVENTS];
longint requests_before[SLICES][3];

function automatic string counter_name(int index);
  case (index)
    0: return "LOOKUPS";
    1: return "HITS";
    2: return "MISSES";
    3: return "FORWARDS";
    4: return "RETRIES";
    default: return "ERRORS";
  endcase
endfunction

task automatic read_counters();
  logic [31:0] value;
  for (int s = 0; s < SLICES; s++)
  for (int c = 0; c < 3; c++)
  for (int k = 0; k < `BBL_CNT_EVENTS; k++) begin
    u_llc_apb.read(counter_reg(s, c, k), value);
    counter_now[s][c][k] = longint'(value);
  end
endtask

function automatic void counter_mark();
  model_before = bbl_ref_pkg::class_events;
  requests_before = bbl_ref_pkg::class_req_count;
endfunction

function automatic longint requests_since_mark();
  longint total = 0;
  foreach (requests_before[s, c])
    total += bbl_ref_pkg::class_req_count[s][c] - requests_before[s][c];
  return total;
endfunction

// Compare every counter of every slice and class with the model at a quiet point
task automatic check_counters(string phase);
  string names[3] = '{"CPU", "CU", "ACC"};
  int left = bbl_ref_pkg::settle_counts();
  check(left == 0, $sformatf(
        "%s: %0d requests are still open in the model at a quiet point", phase, left));
  read_counters();
  for (int s = 0; s < SLICES; s++)
  for (int c = 0; c < 3; c++) begin
    string where = $sformatf("%s: slice %0d %s", phase, s, names[c]);
    string text = "";
    bit moved = 0;
    for (int k = 0; k < `BBL_CNT_EVENTS; k++) begin
      longint model = bbl_ref_pkg::class_events[s][c][k];
      longint delta = model - model_before[s][c][k];
      if (delta > 0) model_moved[k] += delta;
      if (delta != 0 || counter_now[s][c][k] != model) moved = 1;
      text = {text, $sformatf(" %s %0d/%0d", counter_name(k), counter_now[s][c][k], model)};
      check(counter_now[s][c][k] == model, $sformatf(
            "%s: %s reads %0d, the model counted %0d", where, counter_name(k), counter_now[s][c][k],
            model));
    end
    if (verbose || moved) note({where, ":", text});
    check(bbl_ref_pkg::undecided[s][c] == 0, $sformatf(
          "%s: the model cannot tell hit or miss for %0d lookups", where,
          bbl_ref_pkg::undecided[s][c]));
  end
  counter_mark();
endtask

function automatic int agent_of_class(int cls, int index);
  if (cls == 0) return index % 4;
  if (cls == 1) return FIRST_CU + index % 8;
  return FIRST_ACC + index % 4;
endfunction

// One access by one agent to each line, so no request waits behind another
function automatic void touch_lines(laddr_t lines[$], int first_class, int turn, bit writes);
  foreach (lines[i]) begin
    int cls = (first_class + i) % 3;
    int agent = agent_of_class(cls, turn + i);
    if (writes) add_store(agent, byte_addr(lines[i], (turn + i) % 16), 32'(rng_next(prog_rng)));
    else add_load(agent, byte_addr(lines[i], (turn + i) % 16));
  end
endfunction

// Empty the L2s between measured phases, so no capacity eviction falls inside one
task automatic flush_l2s();
  for (int a = 0; a < 4; a++) add(a, make_op(OP_FLUSH));
  run_round();
endtask

task automatic test_counters();
  laddr_t lines[SLICES][3][$];
  laddr_t all_lines[$];
  laddr_t cpu_written[$];
  laddr_t others[$];
  int next_set[SLICES] = '{0, 0, 0, 0};
  int turn = 0;
  int nacks_before;
  logic [31:0] value;
  logic [3:0] code;
  longint illegal_before;
  longint illegal_after;
  quiet_noc();
  hold_l2_lines();
  for (int i = 0; i < 4; i++) acc_config[i] = acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT);
  set_active(16'hFFFF);
  configure_accs();
  foreach (model_moved[k]) model_moved[k] = 0;

  // Counters are zero out of reset
  read_counters();
  foreach (counter_now[s, c, k])
    check(counter_now[s][c][k] == 0, $sformatf(
          "slice %0d class %0d counter %0d reads %0d after reset", s, c, k, counter_now[s][c][k]));
  counter_mark();

  // First touch of every line misses; each line has a set of its own
  for (int s = 0; s < SLICES; s++)
  for (int c = 0; c < 3; c++) begin
    int count = 1 + (s + 2 * c) % 3;
    for (int k = 0; k < count; k++) begin
      laddr_t line = make_line(s, next_set[s]++, 4000);
      lines[s][c].push_back(line);
      all_lines.push_back(line);
      add_load(agent_of_class(c, turn++), byte_addr(line, 0));
    end
  end
  run_round();
  check_counters("first touch");

  // Writes from every class to Shared and Valid lines: hits and invalidations
  for (int s = 0; s < SLICES; s++)
  for (int c = 0; c < 3; c++)
  for (int k = 0; k < lines[s][c].size(); k++) begin
    laddr_t line = lines[s][c][k];
    int cls = (s + k + c) % 3;
    int agent = agent_of_class(cls, turn++);
    add_store(agent, byte_addr(line, 1 + k), 32'(rng_next(prog_rng)));
    if (cls == 0) cpu_written.push_back(line);
    else others.push_back(line);
  end
  run_round();
  check_counters("writes");

  // Reads of lines that CPUs own go to the owner; other lines are read by CPUs
  foreach (cpu_written[i]) add_load(agent_of_class(1, turn++), byte_addr(cpu_written[i], 9));
  foreach (others[i]) add_load(agent_of_class(0, turn++), byte_addr(others[i], 10));
  run_round();
  check_counters("reads of owned lines");

  // The L2s write back their modified lines
  for (int a = 0; a < 4; a++) add(a, make_op(OP_FLUSH));
  run_round();
  check_counters("write-backs");

  // Two agents of one class miss on one line together, so the later one waits
  for (int s = 0; s < SLICES; s++)
  for (int c = 0; c < 3; c++) begin
    laddr_t line = make_line(s, next_set[s]++, 4000);
    add_load(agent_of_class(c, 2 * s), byte_addr(line, 0));
    add_load(agent_of_class(c, 2 * s + 1), byte_addr(line, 1));
    all_lines.push_back(line);
  end
  run_round();
  check_counters("waiting misses");

  // A write-through waits behind an invalidation of the same line
  for (int s = 0; s < SLICES; s++) begin
    laddr_t line = lines[s][0][0];
    add_store(agent_of_class(2, s), byte_addr(line, 12), 32'(rng_next(prog_rng)));
    add_store(agent_of_class(1, s), byte_addr(line, 13), 32'(rng_next(prog_rng)));
  end
  run_round();
  check_counters("writes behind a held line");

  // A read nacked by its predicted owner is sent again to the home as a new lookup
  if (build_pred) begin
    acc_config[0] = pred_cfg(1, `BBL_ACFG_RTYPE_V, 1, 13, 1, `BBL_ACFG_WTYPE_WT, 0, 0);
    configure_accs();
    nacks_before = bbl_ref_pkg::got_count[12][`BBL_RSP_NACK];
    for (int s = 0; s < SLICES; s++) add_load(12, byte_addr(lines[s][1][0], 14));
    run_round();
    note($sformatf("acc12 reads after a predicted owner: %0d RspNack",
                   bbl_ref_pkg::got_count[12][`BBL_RSP_NACK] - nacks_before));
    check(bbl_ref_pkg::got_count[12][`BBL_RSP_NACK] - nacks_before == SLICES, $sformatf(
          "acc12 got %0d RspNack from its predicted owner for %0d reads",
          bbl_ref_pkg::got_count[12][`BBL_RSP_NACK] - nacks_before, SLICES));
    check_counters("nacked reads");
    acc_config[0] = acc_cfg(0, `BBL_ACFG_RTYPE_V, 1, `BBL_ACFG_WTYPE_WT);
    configure_accs();
  end

  // RspErr and poisoned answers count as errors; the illegal request is no lookup
  g_cu[4].u_cu.expect_errors = 1;
  g_cu[4].u_cu.send_raw(`BBL_REQ_V, make_line(0, 2, 4100), 16'h0001, AGENTS + 1, 0, code);
  g_cu[4].u_cu.expect_errors = 0;
  check(code == `BBL_ERR_HOME, $sformatf("ReqV to the wrong slice answered with code %0d", code));
  begin
    laddr_t cu_line = make_line(2, next_set[2]++, 4000);
    laddr_t acc_line = make_line(3, next_set[3]++, 4000);
    laddr_t cpu_line = make_line(0, next_set[0]++, 4000);
    axi_read_error[cu_line] = 1;
    axi_read_error[acc_line] = 2;
    axi_read_error[cpu_line] = 1;
    for (int w = 0; w < 8; w++) begin
      bbl_ref_pkg::expect_poison[{cu_line, 4'(w)}] = 1;
      bbl_ref_pkg::expect_poison[{acc_line, 4'(w + 8)}] = 1;
      bbl_ref_pkg::expect_poison[{cpu_line, 4'(w)}] = 1;
    end
    add_load(5, byte_addr(cu_line, 0), VAR_FULL);
    add_load(13, byte_addr(acc_line, 8));
    add_load(2, byte_addr(cpu_line, 0));
    run_round();
    axi_read_error.delete();
  end
  check_counters("errors");
  for (int s = 0; s < SLICES; s++) clear_errors(s);

  // Nothing moves while FREEZE is set
  flush_l2s();
  check_counters("L2 flush");
  u_llc_apb.write(`BBL_REG_CNT_CTRL, 32'h1);
  u_llc_apb.read(`BBL_REG_CNT_CTRL, value);
  check(value == 32'h1, $sformatf("CNT_CTRL reads %h with FREEZE written", value));
  touch_lines(all_lines, 0, turn, 1);
  turn += 5;
  run_round();
  touch_lines(all_lines, 1, turn, 0);
  turn += 5;
  run_round();
  require_event("requests delivered while the counters were frozen", int'(requests_since_mark()));
  check_counters("frozen");

  // CLEAR works while FREEZE is set and leaves the error and illegal counts alone
  read_count(1, `BBL_SREG_ILLEGAL_COUNT, illegal_before);
  u_llc_apb.write(`BBL_REG_CNT_CTRL, 32'h3);
  u_llc_apb.read(`BBL_REG_CNT_CTRL, value);
  check(value == 32'h1, $sformatf("CNT_CTRL reads %h after CLEAR with FREEZE", value));
  check_counters("CLEAR while frozen");
  foreach (counter_now[s, c, k])
    check(counter_now[s][c][k] == 0, $sformatf(
          "slice %0d class %0d counter %0d reads %0d after CLEAR while frozen",
          s,
          c,
          k,
          counter_now[s][c][k]
          ));
  read_count(1, `BBL_SREG_ILLEGAL_COUNT, illegal_after);
  check(illegal_after == illegal_before && illegal_before != 0, $sformatf(
        "slice 1 ILLEGAL_COUNT went from %0d to %0d on CLEAR", illegal_before, illegal_after));
  u_llc_apb.write(`BBL_REG_CNT_CTRL, 32'h0);

  // Counting resumes after FREEZE
  flush_l2s();
  touch_lines(all_lines, 2, turn, 1);
  turn += 5;
  run_round();
  check_counters("after FREEZE");

  // CLEAR zeroes every counter and reads as zero
  u_llc_apb.write(`BBL_REG_CNT_CTRL, 32'h2);
  u_llc_apb.read(`BBL_REG_CNT_CTRL, value);
  check(value == 32'h0, $sformatf("CNT_CTRL reads %h after CLEAR", value));
  check_counters("CLEAR");
  foreach (counter_now[s, c, k])
    check(counter_now[s][c][k] == 0, $sformatf(
          "slice %0d class %0d counter %0d reads %0d after CLEAR", s, c, k, counter_now[s][c][k]));
  flush_l2s();
  touch_lines(all_lines, 1, turn, 0);
  turn += 5;
  run_round();
  check_counters("after CLEAR");

  // Every counter must have moved for the comparison to mean anything
  for (int k = 0; k < `BBL_CNT_EVENTS; k++)
    require_event($sformatf("%s counted by the model over the test", counter_name(k)),
                  int'(model_moved[k]));
endtask

// Poison given to a MESI cluster and given back by PutM or a forward answer
task automatic test_poison_mesi();
  laddr_t put_line = make_line(1, 44, 3500);
  laddr_t gets_line = make_line(2, 45, 3500);
  laddr_t getv_line = make_line(3, 46, 3500);
  laddr_t getm_line = make_line(0, 47, 3500);
  laddr_t lines[4] = '{put_line, gets_line, getv_line, getm_line};
  quiet_noc();
  hold_l2_lines();

  // Memory holds word 3 of each line poisoned
  foreach (lines[i]) begin
    void'(ddr_read(lines[i]));
    ddr_poison[lines[i]] = 16'h0008;
    bbl_ref_pkg::expect_poison[{lines[i], 4'd3}] = 1;
  end

  // PutM: the cluster writes the line back with the mark
  add_store(0, byte_addr(put_line, 5), 32'(rng_next(prog_rng)));
  add_load(0, byte_addr(put_line, 3));
  add(0, make_op(OP_FLUSH));
  run_round();
  load_words(4, put_line, 16'hFFFF);
  add_load(12, byte_addr(put_line, 3));
  add_load(12, byte_addr(put_line, 4));
  run_round();

  // FwdGetS: the answer goes to the reader and back to the home
  add_store(1, byte_addr(gets_line, 6), 32'(rng_next(prog_rng)));
  run_round();
  load_words(2, gets_line, 16'hFFFF);
  run_round();
  load_words(5, gets_line, 16'hFFFF);
  run_round();

  // FwdGetV, then FwdRvkO from a write-through
  add_store(3, byte_addr(getv_line, 7), 32'(rng_next(prog_rng)));
  run_round();
  load_words(6, getv_line, 16'hFFFF);
  add_load(13, byte_addr(getv_line, 3));
  run_round();
  add_store(7, byte_addr(getv_line, 8), 32'(rng_next(prog_rng)));
  run_round();
  load_words(8, getv_line, 16'hFFFF);
  run_round();

  // FwdGetM moves the mark to the next cluster, which writes it back
  add_store(0, byte_addr(getm_line, 9), 32'(rng_next(prog_rng)));
  run_round();
  add_store(1, byte_addr(getm_line, 10), 32'(rng_next(prog_rng)));
  add_load(1, byte_addr(getm_line, 3));
  run_round();
  add(1, make_op(OP_FLUSH));
  run_round();
  load_words(9, getm_line, 16'hFFFF);
  run_round();
  require_event("FwdGetS answered by cpu1", g_cpu[1].u_l2.forwards_seen[0]);
  require_event("FwdGetV answered by cpu3", g_cpu[3].u_l2.forwards_seen[3]);
  require_event("FwdGetM answered by cpu0", g_cpu[0].u_l2.forwards_seen[1]);
endtask

// Slice flush and invalidate under random traffic on all sixteen agents
bit walk_programs_done;

task automatic walk_and_check(logic [1:0] op, int s, laddr_t first, laddr_t last, int phase);
  logic [31:0] snapshot[waddr_t];
  logic [31:0] released[waddr_t];
  int start_phase;
  int checked = 0;
  int exact = 0;
  int wrong = 0;
  // Start at the phase, or at once when the programs have ended
  wait (barrier_phase >= phase || walk_programs_done);
  start_phase = bbl_ref_pkg::phase;
  foreach (used_lines[i])
  if (home_of(used_lines[i]) == s)
    for (int w = 0; w < 16; w++)
      snapshot[{used_lines[i], 4'(w)}] = bbl_ref_pkg::committed_value({used_lines[i], 4'(w)});
  repeat (20 + rng_below(prog_rng, 200)) @(posedge clk);
  released = bbl_ref_pkg::released;
  maint_walk(op, 1 << s, first, last, 200000);

  // Memory holds the last value released before the walk or a value stored after it
  foreach (snapshot[waddr]) begin
    line_t memory = ddr_read(waddr[37:4]);
    logic [31:0] value = memory[waddr[3:0]*32+:32];
    bit ok;
    int later = -1;
    bbl_ref_pkg::stored_t stores[$];
    if (bbl_ref_pkg::store_log.exists(waddr)) stores = bbl_ref_pkg::store_log[waddr];
    if (released.exists(waddr))
      for (int j = stores.size() - 1; j >= 0 && later < 0; j--)
        if (stores[j].value == released[waddr]) later = j + 1;
    if (later >= 0) begin
      exact++;
      ok = value == released[waddr];
      for (int j = later; j < stores.size(); j++) if (stores[j].value == value) ok = 1;
    end else begin
      ok = value == snapshot[waddr];
      foreach (stores[j]) if (stores[j].phase >= start_phase && stores[j].value == value) ok = 1;
    end
    checked++;
    if (!ok) begin
      wrong++;
      if (wrong <= 8)
        fail($sformatf(
             "after the walk memory holds %h for %s; released before it: %h",
             value,
             bbl_ref_pkg::word_text(
                 waddr
             ),
             later >= 0 ? released[waddr] : snapshot[waddr]
             ));
    end
  end
  note($sformatf(
       "%s walk from phase %0d: %0d words of slice %0d checked in memory, %0d of them against a release seen at the ports, %0d wrong",
       op == `BBL_MAINT_FLUSH ? "FLUSH" : "INVALIDATE",
       start_phase,
       checked,
       s,
       exact,
       wrong
       ));
  check(wrong == 0, "memory lost words released before the walk");
  clear_errors(s);
endtask

task automatic test_flush_under_traffic();
  int s = 1;
  laddr_t first = make_line(s, 0, 0);
  laddr_t last = make_line(s, SETS - 1, pool_tags);
  counters = 0;

  // Keep traffic running through both walks, which take about 7,000 cycles
  // each at one pass per way, against about 600 cycles per phase
  phases = 28;
  for (int i = 0; i < 4; i++) acc_config[i] = random_acc_config();
  configure_accs();
  gen_drf();
  bbl_ref_pkg::store_log_on = 1;
  bbl_ref_pkg::released.delete();
  walk_programs_done = 0;
  fork
    begin
      run_programs();
      walk_programs_done = 1;
    end
    begin
      walk_and_check(`BBL_MAINT_FLUSH, s, first, last, 2);

      walk_and_check(`BBL_MAINT_INVALIDATE, s, first, last, barrier_phase + 1);
    end
  join
  bbl_ref_pkg::store_log_on = 0;
endtask

// IRQ_STATUS follows IRQ_CAUSE under IRQ_ENABLE
task automatic check_irq_summary();
  laddr_t line = make_line(1, 50, 3700);
  logic [31:0] value;
  bit slverr;
  axi_read_error[line] = 1;
  for (int w = 0; w < 8; w++) bbl_ref_pkg::expect_poison[{line, 4'(w)}] = 1;
  add_load(4, byte_addr(line, 0));
  run_round();
  axi_read_error.delete();
  check_cause(1, 5'b01000, "AXI read error");
  check_irq(4'b0010, "AXI cause enabled");

  u_llc_apb.write(`BBL_REG_IRQ_ENABLE, 32'h17);
  check_irq(4'b0000, "AXI cause disabled");
  check_cause(1, 5'b01000, "AXI cause disabled");
  u_llc_apb.write(`BBL_REG_IRQ_ENABLE, `BBL_IRQ_ENABLE_RESET);
  check_irq(4'b0010, "AXI cause enabled again");

  u_llc_apb.write(`BBL_REG_CTRL, 32'h0);
  u_llc_apb.read(`BBL_REG_IRQ_STATUS, value);
  repeat (2) @(posedge clk);
  check(value == 32'h2 && !llc_irq, $sformatf(
        "CTRL.IRQ_EN clear: IRQ_STATUS %h irq %0d, expected 2 and 0", value, llc_irq));
  u_llc_apb.write(`BBL_REG_CTRL, 32'h1);

  // IRQ_STATUS is read-only; IRQ_CAUSE and ERR_INFO clear only on a 1
  u_llc_apb.transfer(1, `BBL_REG_IRQ_STATUS, 32'h0, 4'hF, value, slverr);
  check_irq(4'b0010, "write of zero to IRQ_STATUS");
  u_llc_apb.write(slice_reg(1, `BBL_SREG_IRQ_CAUSE), 32'h0);
  check_cause(1, 5'b01000, "write of zero to IRQ_CAUSE");
  u_llc_apb.write(slice_reg(1, `BBL_SREG_ERR_INFO), 32'h0);
  u_llc_apb.read(slice_reg(1, `BBL_SREG_ERR_INFO), value);
  check(value[0], $sformatf("ERR_INFO %h lost VALID on a write of zero", value));
  u_llc_apb.write(slice_reg(1, `BBL_SREG_IRQ_CAUSE), 32'h8);
  check_irq(4'b0000, "AXI cause cleared");
  u_llc_apb.write(slice_reg(1, `BBL_SREG_ERR_INFO), 32'h1);
  u_llc_apb.read(slice_reg(1, `BBL_SREG_ERR_INFO), value);
  check(value[1:0] == 0, $sformatf("ERR_INFO %h after writing 1 to VALID", value));
endtask

// Reset values and access types of the injection, interrupt, counter and maintenance registers
task automatic check_error_registers();
  logic [31:0] value;
  bit slverr;
  check_reg(`BBL_REG_ERR_INJECT, 32'h0, "ERR_INJECT");
  check_reg(`BBL_REG_IRQ_ENABLE, `BBL_IRQ_ENABLE_RESET, "IRQ_ENABLE");
  check_reg(`BBL_REG_CNT_CTRL, 32'h0, "CNT_CTRL");
  check_reg(`BBL_REG_MAINT_BASE_L, 32'h0, "MAINT_BASE_L");
  check_reg(`BBL_REG_MAINT_BASE_H, 32'h0, "MAINT_BASE_H");
  check_reg(`BBL_REG_MAINT_LAST_L, 32'h0, "MAINT_LAST_L");
  check_reg(`BBL_REG_MAINT_LAST_H, 32'h0, "MAINT_LAST_H");
  check_reg(`BBL_REG_MAINT_CMD, 32'h0, "MAINT_CMD");
  check_reg(`BBL_REG_MAINT_STATUS, 32'h0, "MAINT_STATUS");
  for (int s = 0; s < SLICES; s++) begin
    check_reg(slice_reg(s, `BBL_SREG_ERR_ADDR_LO), 32'h0, $sformatf("slice %0d ERR_ADDR_LO", s));
    check_reg(slice_reg(s, `BBL_SREG_ERR_ADDR_HI), 32'h0, $sformatf("slice %0d ERR_ADDR_HI", s));
    check_reg(slice_reg(s, `BBL_SREG_IRQ_CAUSE), 32'h0, $sformatf("slice %0d IRQ_CAUSE", s));
    check_reg(slice_reg(s, `BBL_SREG_ERR_LOC), 32'h0, $sformatf("slice %0d ERR_LOC", s));
    for (int c = 0; c < 3; c++)
    for (int k = 0; k < `BBL_CNT_EVENTS; k++)
      check_reg(counter_reg(s, c, k), 32'h0, $sformatf("slice %0d class %0d counter %0d", s, c, k));
  end

  // Indices 6 and 7 of a class name no counter
  u_llc_apb.transfer(0, counter_reg(0, 0, 6), '0, 4'h0, value, slverr);
  check(slverr && value == 0, $sformatf(
        "slice 0 CPU counter index 6: pslverr %0d data %h, expected unmapped", slverr, value));
  u_llc_apb.transfer(0, counter_reg(3, 2, 7), '0, 4'h0, value, slverr);
  check(slverr && value == 0, $sformatf(
        "slice 3 ACC counter index 7: pslverr %0d data %h, expected unmapped", slverr, value));

  // Writable fields
  u_llc_apb.write(`BBL_REG_ERR_INJECT, 32'hFFFF_FFDF);
  check_reg(`BBL_REG_ERR_INJECT, 32'h000F_7F1F, "ERR_INJECT after writing ones except ARMED");
  u_llc_apb.write(`BBL_REG_ERR_INJECT, inject_value(0, `BBL_ARRAY_DATA, 0, 3, 0));
  check_reg(`BBL_REG_ERR_INJECT, inject_value(0, `BBL_ARRAY_DATA, 0, 3, 0),
            "ERR_INJECT while armed and idle");
  u_llc_apb.write(`BBL_REG_ERR_INJECT, 32'h0);
  check_reg(`BBL_REG_ERR_INJECT, 32'h0, "ERR_INJECT after disarming");
  u_llc_apb.write(`BBL_REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  check_reg(`BBL_REG_IRQ_ENABLE, 32'h1F, "IRQ_ENABLE after writing ones");
  u_llc_apb.transfer(1, `BBL_REG_IRQ_ENABLE, 32'h0, 4'b0001, value, slverr);
  check_reg(`BBL_REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after writing zero to byte 0");
  u_llc_apb.write(`BBL_REG_IRQ_ENABLE, `BBL_IRQ_ENABLE_RESET);
  u_llc_apb.write(`BBL_REG_CNT_CTRL, 32'hFFFF_FFFF);
  check_reg(`BBL_REG_CNT_CTRL, 32'h1, "CNT_CTRL after writing ones (CLEAR reads 0)");
  u_llc_apb.write(`BBL_REG_CNT_CTRL, 32'h0);
  u_llc_apb.write(`BBL_REG_MAINT_BASE_L, 32'h8765_4340);
  check_reg(`BBL_REG_MAINT_BASE_L, 32'h8765_4340, "MAINT_BASE_L");
  u_llc_apb.write(`BBL_REG_MAINT_BASE_H, 32'hFFFF_FFFF);
  check_reg(`BBL_REG_MAINT_BASE_H, 32'hFF, "MAINT_BASE_H after writing ones");
  u_llc_apb.write(`BBL_REG_MAINT_LAST_L, 32'h1234_5640);
  check_reg(`BBL_REG_MAINT_LAST_L, 32'h1234_5640, "MAINT_LAST_L");
  u_llc_apb.write(`BBL_REG_MAINT_LAST_H, 32'hFFFF_FFFF);
  check_reg(`BBL_REG_MAINT_LAST_H, 32'hFF, "MAINT_LAST_H after writing ones");
  for (int i = 0; i < 4; i++) u_llc_apb.write(12'(`BBL_REG_MAINT_BASE_L + 4 * i), 32'h0);

  // A command with OP zero starts nothing; MAINT_CMD reads as zero
  u_llc_apb.write(`BBL_REG_MAINT_CMD, 32'h0000_00F0);
  check_reg(`BBL_REG_MAINT_CMD, 32'h0, "MAINT_CMD after a write");
  check_reg(`BBL_REG_MAINT_STATUS, 32'h0, "MAINT_STATUS after a command with OP zero");

  // Read-only and write-1-to-clear registers ignore writes of ones at reset
  u_llc_apb.transfer(1, `BBL_REG_MAINT_STATUS, 32'hFFFF_FFFF, 4'hF, value, slverr);
  check_reg(`BBL_REG_MAINT_STATUS, 32'h0, "MAINT_STATUS after a write");
  u_llc_apb.transfer(1, slice_reg(2, `BBL_SREG_ERR_LOC), 32'hFFFF_FFFF, 4'hF, value, slverr);
  check_reg(slice_reg(2, `BBL_SREG_ERR_LOC), 32'h0, "slice 2 ERR_LOC after a write");
  u_llc_apb.transfer(1, counter_reg(3, 2, 5), 32'hFFFF_FFFF, 4'hF, value, slverr);
  check_reg(counter_reg(3, 2, 5), 32'h0, "slice 3 ACC ERRORS after a write");
  u_llc_apb.write(slice_reg(0, `BBL_SREG_IRQ_CAUSE), 32'hFFFF_FFFF);
  check_reg(slice_reg(0, `BBL_SREG_IRQ_CAUSE), 32'h0, "slice 0 IRQ_CAUSE after writing ones");
  check_reg(`BBL_REG_IRQ_STATUS, 32'h0, "IRQ_STATUS with no cause");

  check_irq_summary();
endtask
