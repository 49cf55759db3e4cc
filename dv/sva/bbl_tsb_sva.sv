// TSB checker

`include "bbl_defs.vh"

module bbl_tsb_sva #(
    parameter int ENTRIES = 32,
    parameter int IDX_W = 5,
    parameter int LINE_W = 34,
    parameter int SET_W = 9,
    parameter int SET_LSB = 2,
    parameter int COUNT_W = 5,
    parameter int KIND_W = 3,
    parameter int SLOT_W = 3,
    parameter int WAY_W = 4,
    parameter int WB_SLOT_W = 3
) (
    input logic                                      clk,
    input logic                                      rst_in,
    input logic [                     ENTRIES*3-1:0] state_reg,
    input logic [                       ENTRIES-1:0] offered_reg,
    input logic [               ENTRIES*COUNT_W-1:0] count_reg,
    input logic [                       ENTRIES-1:0] wait_mem_reg,
    input logic [                     ENTRIES*2-1:0] fill_seen_reg,
    input logic [                ENTRIES*LINE_W-1:0] line_reg,
    input logic [ENTRIES*(LINE_W-SET_LSB-SET_W)-1:0] victim_tag_reg,
    input logic [                        LINE_W-1:0] s1_lookup_addr,
    input logic [                         SET_W-1:0] s1_lookup_set,
    input logic                                      wake_valid_reg,
    input logic [                        LINE_W-1:0] wake_line,
    input logic [          LINE_W-SET_LSB-SET_W-1:0] wake_victim_tag,
    input logic                                      free_valid_reg,
    input logic [                         SET_W-1:0] free_set_reg,
    input logic                                      retire_valid,
    input logic [                  `BBL_CLASS_W-1:0] retire_class,
    input logic [                       ENTRIES-1:0] has_victim_reg,
    input logic [                       ENTRIES-1:0] sink_dec,
    input logic [                       ENTRIES-1:0] count_zero,
    input logic                                      sink_wr_en,
    input logic [                         IDX_W-1:0] sink_wr_idx,
    input logic                                      fill_wr_en,
    input logic                                      rsp_valid,
    input logic [              `BBL_HALF_FLIT_W-1:0] rsp_flit,
    input logic                                      sink_err_pulse,
    input logic                                      fill_valid,
    input logic                                      fill_ready,
    input logic [                         IDX_W-1:0] fill_tsb,
    input logic                                      fill_half,
    input logic                                      op_valid,
    input logic                                      op_ready,
    input logic [                        KIND_W-1:0] op_kind,
    input logic [                         IDX_W-1:0] op_tsb,
    input logic                                      s4_tsb_alloc,
    input logic [                         IDX_W-1:0] s4_tsb_idx,
    input logic                                      s4_tsb_taken,
    input logic                                      s4_tsb_waiter,
    input logic [                       COUNT_W-1:0] s4_tsb_count,
    input logic                                      s4_tsb_wait_mem,
    input logic                                      s4_tsb_has_victim,
    input logic                                      s4_tsb_operand_valid,
    input logic                                      s4_tsb_retire,
    input logic [                         IDX_W-1:0] s4_tsb_retire_idx,
    input logic [                       ENTRIES-1:0] wake_sel,
    input logic [                       ENTRIES-1:0] wake_pend_reg,
    input logic [                           IDX_W:0] busy_count,
    input logic [                       ENTRIES-1:0] wb_pend_reg,
    input logic [                    `BBL_MSG_W-1:0] op_type,
    input logic [                  `BBL_AGENT_W-1:0] op_src,
    input logic [                    `BBL_TXN_W-1:0] op_txn,
    input logic [                   `BBL_MASK_W-1:0] op_mask,
    input logic [                    `BBL_AMO_W-1:0] op_amo,
    input logic [                        SLOT_W-1:0] op_slot,
    input logic                                      op_has_slot,
    input logic [                    `BBL_MSG_W-1:0] s4_tsb_type,
    input logic [                  `BBL_AGENT_W-1:0] s4_tsb_src,
    input logic [                    `BBL_TXN_W-1:0] s4_tsb_txn,
    input logic [                   `BBL_MASK_W-1:0] s4_tsb_mask,
    input logic [                    `BBL_AMO_W-1:0] s4_tsb_amo,
    input logic [                        SLOT_W-1:0] s4_tsb_slot,
    input logic                                      s4_tsb_has_slot,
    input logic [                        LINE_W-1:0] op_addr,
    input logic [                  `BBL_CLASS_W-1:0] op_class,
    input logic [                        KIND_W-1:0] ent_kind,
    input logic [                         SET_W-1:0] ent_set,
    input logic [                         WAY_W-1:0] ent_way,
    input logic                                      ent_has_victim,
    input logic [                        LINE_W-1:0] ent_victim_addr,
    input logic [                         WAY_W-1:0] ent_victim_way,
    input logic [                     WB_SLOT_W-1:0] ent_wb_slot,
    input logic [                   `BBL_MASK_W-1:0] ent_write_mask,
    input logic                                      ent_rvk_class_cpu,
    input logic [                  `BBL_CLASS_W-1:0] s4_tsb_class,
    input logic [                        KIND_W-1:0] s4_tsb_kind,
    input logic [                        LINE_W-1:0] s4_tsb_addr,
    input logic [                         SET_W-1:0] s4_tsb_set,
    input logic [                         WAY_W-1:0] s4_tsb_way,
    input logic [                        LINE_W-1:0] s4_tsb_victim_addr,
    input logic [                         WAY_W-1:0] s4_tsb_victim_way,
    input logic [                     WB_SLOT_W-1:0] s4_tsb_wb_slot,
    input logic [                   `BBL_MASK_W-1:0] s4_tsb_write_mask,
    input logic                                      s4_tsb_rvk_class_cpu
);

  // Hold the checks off until the first reset
  logic rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen()
  );

  localparam logic [2:0] ST_FREE = 3'd0;
  localparam logic [2:0] ST_OWNER = 3'd1;
  localparam logic [2:0] ST_WAIT_LINE = 3'd2;
  localparam logic [2:0] ST_WAIT_SET = 3'd3;
  localparam logic [2:0] ST_READY = 3'd4;
  localparam logic [KIND_W-1:0] OP_WAKE = 3'd1;
  localparam logic [KIND_W-1:0] OP_DONE = 3'd2;

  function automatic logic [2:0] state_of(input int entry);
    return state_reg[entry*3+:3];
  endfunction

  function automatic logic [LINE_W-1:0] line_of(input int entry);
    return line_reg[entry*LINE_W+:LINE_W];
  endfunction

  // A victim keeps only its tag, below which it shares its line's bits
  localparam int LOW_W = SET_LSB + SET_W;
  localparam int TAG_W = LINE_W - LOW_W;

  function automatic logic [LINE_W-1:0] victim_of(input int entry);
    logic [LINE_W-1:0] victim;
    victim = line_of(entry);
    victim[LINE_W-1:LOW_W] = victim_tag_reg[entry*TAG_W+:TAG_W];
    return victim;
  endfunction

  // Record walk entries at allocation, since the entry type lives in a register file
  logic [ENTRIES-1:0] walk_shadow;

  always_ff @(posedge clk) begin
    if (s4_tsb_alloc) walk_shadow[s4_tsb_idx] <= (s4_tsb_type == `BBL_MSG_MAINT);
  end

  function automatic logic walk_of(input int entry);
    return walk_shadow[entry];
  endfunction

  // An entry picked by the wake stage keeps its waiting state for one more
  // cycle, and is counted as ready rather than waiting from the pick on
  logic [ENTRIES-1:0] waiting_state;
  logic [ENTRIES-1:0] waiting;
  logic [ENTRIES-1:0] ready;
  logic [ENTRIES-1:0] ready_soon;

  always_comb begin
    /*verilator unroll_disable*/
    for (int entry = 0; entry < ENTRIES; entry++) begin
      waiting_state[entry] = state_of(entry) == ST_WAIT_LINE || state_of(entry) == ST_WAIT_SET;
      waiting[entry] = waiting_state[entry] && !wake_pend_reg[entry];
      ready[entry] = state_of(entry) == ST_READY;
      ready_soon[entry] = ready[entry] || wake_pend_reg[entry];
    end
  end

  function automatic logic [COUNT_W-1:0] count_of(input int entry);
    return count_reg[entry*COUNT_W+:COUNT_W];
  endfunction

  wake_only_waiters :
  assert property (@(posedge clk) disable iff (rst) wake_sel == (wake_sel & waiting));

  // Apply every pick in the next cycle, to an entry still waiting
  logic [ENTRIES-1:0] wake_pend_seen;

  always_ff @(posedge clk) begin
    if (rst) wake_pend_seen <= '0;
    else wake_pend_seen <= wake_pend_reg;
  end

  // A way returned to use wakes a set waiter of its set, if there is one
  logic [ENTRIES-1:0] free_set_waiters;

  always_comb begin
    /*verilator unroll_disable*/
    for (int entry = 0; entry < ENTRIES; entry++) begin
      free_set_waiters[entry] = state_of(entry) == ST_WAIT_SET && !wake_pend_reg[entry] &&
          line_reg[entry*LINE_W+SET_LSB+:SET_W] == free_set_reg;
    end
  end

  free_way_wakes_set :
  assert property (@(posedge clk) disable iff (rst) free_valid_reg && free_set_waiters != '0 |->
      (wake_sel & free_set_waiters) != '0);

  wake_pend_waiting :
  assert property (@(posedge clk) disable iff (rst) (wake_pend_reg & ~waiting_state) == '0);

  wake_pend_ready :
  assert property (@(posedge clk) disable iff (rst) (wake_pend_seen & ~ready) == '0);

  // Addresses held by two owners
  logic owner_conflict;
  logic both_victims;

  always_comb begin
    owner_conflict = 1'b0;
    both_victims   = 1'b0;
    /*verilator unroll_disable*/
    for (int first = 0; first < ENTRIES; first++) begin
      if (state_of(first) == ST_OWNER) begin
        // A maintenance entry evicts its own line
        if (has_victim_reg[first] && victim_of(first) == line_of(first) && !walk_of(first))
          owner_conflict = 1'b1;
        /*verilator unroll_disable*/
        for (int second = first + 1; second < ENTRIES; second++) begin
          both_victims = has_victim_reg[first] && has_victim_reg[second];
          if (state_of(second) == ST_OWNER) begin
            if (line_of(first) == line_of(second)) owner_conflict = 1'b1;
            if (has_victim_reg[second] && line_of(first) == victim_of(second))
              owner_conflict = 1'b1;
            if (has_victim_reg[first] && victim_of(first) == line_of(second)) owner_conflict = 1'b1;
            if (both_victims && victim_of(first) == victim_of(second)) owner_conflict = 1'b1;
          end
        end
      end
    end
  end

  one_owner_per_line :
  assert property (@(posedge clk) disable iff (rst) !owner_conflict);

  // Response sink
  logic [IDX_W-1:0] rsp_idx;
  logic [      2:0] rsp_state;
  logic [      2:0] fill_state;

  assign rsp_idx = rsp_flit[`BBL_HDR_HTXN_LSB+:IDX_W];
  assign rsp_state = state_of(int'(rsp_idx));
  assign fill_state = state_of(int'(fill_tsb));

  // States of the entries named at the ports
  logic [        2:0] op_state;
  logic [COUNT_W-1:0] op_count;
  logic [        2:0] alloc_state;
  logic [        2:0] retire_state;

  assign op_state = state_of(int'(op_tsb));
  assign op_count = count_of(int'(op_tsb));
  assign alloc_state = state_of(int'(s4_tsb_idx));
  assign retire_state = state_of(int'(s4_tsb_retire_idx));

  count_no_underflow :
  assert property (@(posedge clk) disable iff (rst) (sink_dec & count_zero) == '0);

  rsp_for_live_entry :
  assert property (@(posedge clk) disable iff (rst) rsp_valid |-> rsp_state == ST_OWNER);

  no_sink_error :
  assert property (@(posedge clk) disable iff (rst) !sink_err_pulse);

  one_payload_writer :
  assert property (@(posedge clk) disable iff (rst) !(sink_wr_en && fill_wr_en));

  // The sink writes a cycle after the flit. Nothing it writes may land once
  // the entry is offered as DONE, because the S3 read of that DONE comes
  // four or more cycles after the offer and must see every word.
  sink_write_before_done :
  assert property (@(posedge clk) disable iff (rst) op_valid && op_kind == OP_DONE |->
      !(sink_wr_en && sink_wr_idx == op_tsb) && !sink_dec[op_tsb]);

  no_sink_write_after_done :
  assert property (@(posedge clk) disable iff (rst)
      !(sink_wr_en && offered_reg[sink_wr_idx]) && (sink_dec & offered_reg) == '0);

  // Fill port
  fill_hold :
  assert property (@(posedge clk) disable iff (rst) fill_valid && !fill_ready |=> fill_valid);

  fill_expected :
  assert property (@(posedge clk) disable iff (rst) fill_wr_en |->
      fill_state == ST_OWNER && wait_mem_reg[fill_tsb] &&
      !fill_seen_reg[int'(fill_tsb)*2+int'(fill_half)]);

  // Offers to ingress
  done_count_zero :
  assert property (@(posedge clk) disable iff (rst) op_valid && op_kind == OP_DONE |->
      op_count == '0 && !wait_mem_reg[op_tsb] && op_state == ST_OWNER);

  wake_is_ready :
  assert property (@(posedge clk) disable iff (rst) op_valid && op_kind == OP_WAKE |->
      op_state == ST_READY && !offered_reg[op_tsb]);

  op_hold :
  assert property (@(posedge clk) disable iff (rst) op_valid && !op_ready |=> op_valid);

  // Pipe writes
  one_s4_write :
  assert property (@(posedge clk) disable iff (rst) !(s4_tsb_alloc && s4_tsb_retire));

  alloc_free_or_taken :
  assert property (@(posedge clk) disable iff (rst) s4_tsb_alloc |->
      alloc_state == ST_FREE || offered_reg[s4_tsb_idx]);

  // An entry taken at allocation belongs to an atomic or a scrub between its
  // read and its write, which owns the line and waits for nothing
  taken_owner_idle :
  assert property (@(posedge clk) disable iff (rst) s4_tsb_alloc && s4_tsb_taken |->
      !s4_tsb_waiter && s4_tsb_count == '0 && !s4_tsb_wait_mem && !s4_tsb_has_victim);

  operand_with_fresh_entry :
  assert property (@(posedge clk) disable iff (rst) s4_tsb_alloc && s4_tsb_operand_valid |->
      alloc_state == ST_FREE);

  retire_taken :
  assert property (@(posedge clk) disable iff (rst) s4_tsb_retire |->
      retire_state != ST_FREE && offered_reg[s4_tsb_retire_idx]);

  // Entries in use
  logic [IDX_W:0] used;

  always_comb begin
    used = '0;
    /*verilator unroll_disable*/
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (state_of(entry) != ST_FREE) used = used + 1'b1;
    end
  end

  busy_matches :
  assert property (@(posedge clk) disable iff (rst) busy_count == used);

  // Allocation order, kept here independently of the age matrix
  longint unsigned alloc_rank[ENTRIES];
  longint unsigned next_rank;

  always_ff @(posedge clk) begin
    if (rst) begin
      next_rank <= 0;
    end else if (s4_tsb_alloc && alloc_state == ST_FREE) begin
      alloc_rank[s4_tsb_idx] <= next_rank;
      next_rank <= next_rank + 1;
    end
  end

  // Waiters of one line are woken oldest first, and a line has at most one
  // ready or picked entry
  logic order_fault;
  logic ready_twice;

  always_comb begin
    order_fault = 1'b0;
    ready_twice = 1'b0;
    /*verilator unroll_disable*/
    for (int entry = 0; entry < ENTRIES; entry++) begin
      /*verilator unroll_disable*/
      for (int other = 0; other < ENTRIES; other++) begin
        if (other != entry && line_of(other) == line_of(entry)) begin
          if (wake_sel[entry] && !wake_sel[other] && waiting[other] &&
              alloc_rank[other] < alloc_rank[entry])
            order_fault = 1'b1;
          if (ready_soon[entry] && ready_soon[other]) ready_twice = 1'b1;
        end
      end
    end
  end

  oldest_woken_first :
  assert property (@(posedge clk) disable iff (rst) !order_fault);

  one_ready_per_line :
  assert property (@(posedge clk) disable iff (rst) !ready_twice);

  // The oldest ready entry is offered first
  logic wake_order_fault;

  always_comb begin
    wake_order_fault = 1'b0;
    if (op_valid && op_kind == OP_WAKE) begin
      /*verilator unroll_disable*/
      for (int other = 0; other < ENTRIES; other++) begin
        if (ready[other] && !offered_reg[other] && alloc_rank[other] < alloc_rank[op_tsb])
          wake_order_fault = 1'b1;
      end
    end
  end

  oldest_offered_first :
  assert property (@(posedge clk) disable iff (rst) !wake_order_fault);

  // DONE goes before WAKE, and the oldest DONE first
  logic [ENTRIES-1:0] done_ready;
  logic               done_order_fault;

  always_comb begin
    done_order_fault = 1'b0;
    /*verilator unroll_disable*/
    for (int entry = 0; entry < ENTRIES; entry++) begin
      done_ready[entry] = state_of(entry) == ST_OWNER && count_of(entry) == '0 &&
          !wait_mem_reg[entry] && !wb_pend_reg[entry] && !offered_reg[entry];
    end
    if (op_valid && op_kind == OP_DONE) begin
      /*verilator unroll_disable*/
      for (int other = 0; other < ENTRIES; other++) begin
        if (done_ready[other] && alloc_rank[other] < alloc_rank[op_tsb]) done_order_fault = 1'b1;
      end
    end
  end

  done_before_wake :
  assert property (@(posedge clk) disable iff (rst) op_valid && op_kind == OP_WAKE |->
      done_ready == '0);

  every_candidate_offered :
  assert property (@(posedge clk) disable iff (rst) (done_ready != '0 || (ready & ~offered_reg) != '0)
      |-> op_valid);

  oldest_done_first :
  assert property (@(posedge clk) disable iff (rst) !done_order_fault);

  // The offered fields and the entry port are those written at allocation,
  // although they are read from the register file a cycle ahead
  localparam int FIELDS_W = `BBL_MSG_W + `BBL_AGENT_W + `BBL_TXN_W + `BBL_MASK_W + `BBL_AMO_W +
      SLOT_W + 1 + LINE_W + `BBL_CLASS_W;
  localparam int ENT_W = KIND_W + SET_W + 2 * WAY_W + 1 + LINE_W + WB_SLOT_W + `BBL_MASK_W + 1;

  logic [FIELDS_W-1:0] fields_shadow[ENTRIES];
  logic [   ENT_W-1:0] ent_shadow   [ENTRIES];

  always_ff @(posedge clk) begin
    if (s4_tsb_alloc) begin
      fields_shadow[s4_tsb_idx] <= {
        s4_tsb_type,
        s4_tsb_src,
        s4_tsb_txn,
        s4_tsb_mask,
        s4_tsb_amo,
        s4_tsb_slot,
        s4_tsb_has_slot,
        s4_tsb_addr,
        s4_tsb_class
      };
      ent_shadow[s4_tsb_idx] <= {
        s4_tsb_kind,
        s4_tsb_set,
        s4_tsb_way,
        s4_tsb_has_victim,
        s4_tsb_victim_addr,
        s4_tsb_victim_way,
        s4_tsb_wb_slot,
        s4_tsb_write_mask,
        s4_tsb_rvk_class_cpu
      };
    end
  end

  offer_fields_match :
  assert property (@(posedge clk) disable iff (rst) op_valid |->
      {op_type, op_src, op_txn, op_mask, op_amo, op_slot, op_has_slot, op_addr, op_class} ==
      fields_shadow[op_tsb]);

  entry_port_match :
  assert property (@(posedge clk) disable iff (rst) op_valid |->
      {ent_kind, ent_set, ent_way, ent_has_victim, ent_victim_addr, ent_victim_way, ent_wb_slot,
       ent_write_mask, ent_rvk_class_cpu} == ent_shadow[op_tsb]);

  // The set and the victim's low bits are taken from the line address
  lookup_set_in_line :
  assert property (@(posedge clk) disable iff (rst)
      s1_lookup_set == s1_lookup_addr[SET_LSB+:SET_W]);

  alloc_set_in_line :
  assert property (@(posedge clk) disable iff (rst) s4_tsb_alloc |->
      s4_tsb_set == s4_tsb_addr[SET_LSB+:SET_W]);

  alloc_victim_in_set :
  assert property (@(posedge clk) disable iff (rst) s4_tsb_alloc && s4_tsb_has_victim |->
      s4_tsb_victim_addr[LOW_W-1:0] == s4_tsb_addr[LOW_W-1:0]);

  // The wake stage reads the retired entry's line, victim tag and class from a
  // register file; compare them with the entry as the flops held it
  logic [      LINE_W-1:0] retired_line;
  logic [      LINE_W-1:0] retired_victim;
  logic [`BBL_CLASS_W-1:0] retired_class;

  always_ff @(posedge clk) begin
    if (s4_tsb_retire) begin
      retired_line   <= line_of(int'(s4_tsb_retire_idx));
      retired_victim <= victim_of(int'(s4_tsb_retire_idx));
      retired_class  <= fields_shadow[s4_tsb_retire_idx][`BBL_CLASS_W-1:0];
    end
  end

  wake_reads_retired_entry :
  assert property (@(posedge clk) disable iff (rst) wake_valid_reg |->
      wake_line == retired_line && wake_victim_tag == retired_victim[LINE_W-1:LOW_W]);

  retire_class_of_entry :
  assert property (@(posedge clk) disable iff (rst) retire_valid |-> retire_class == retired_class);

endmodule

bind bbl_tsb bbl_tsb_sva #(
    .ENTRIES(ENTRIES),
    .IDX_W(IDX_W),
    .LINE_W(LINE_W),
    .SET_W(SET_W),
    .SET_LSB(SET_LSB),
    .COUNT_W(COUNT_W),
    .KIND_W(KIND_W),
    .SLOT_W(SLOT_W),
    .WAY_W(WAY_W),
    .WB_SLOT_W(WB_SLOT_W)
) tsb_sva (
    .clk                 (clk),
    .rst_in              (rst),
    .state_reg           (state_reg),
    .offered_reg         (offered_reg),
    .count_reg           (count_reg),
    .wait_mem_reg        (wait_mem_reg),
    .fill_seen_reg       (fill_seen_reg),
    .line_reg            (line_reg),
    .victim_tag_reg      (victim_tag_reg),
    .s1_lookup_addr      (s1_lookup_addr),
    .s1_lookup_set       (s1_lookup_set),
    .wake_valid_reg      (wake_valid_reg),
    .wake_line           (wake_line),
    .wake_victim_tag     (wake_victim_tag),
    .free_valid_reg      (free_valid_reg),
    .free_set_reg        (free_set_reg),
    .retire_valid        (retire_valid),
    .retire_class        (retire_class),
    .has_victim_reg      (has_victim_reg),
    .sink_dec            (sink_dec),
    .count_zero          (count_zero),
    .sink_wr_en          (sink_wr_en),
    .sink_wr_idx         (sink_wr_idx),
    .fill_wr_en          (fill_wr_en),
    .rsp_valid           (rsp_valid),
    .rsp_flit            (rsp_flit),
    .sink_err_pulse      (sink_err_pulse),
    .fill_valid          (fill_valid),
    .fill_ready          (fill_ready),
    .fill_tsb            (fill_tsb),
    .fill_half           (fill_half),
    .op_valid            (op_valid),
    .op_ready            (op_ready),
    .op_kind             (op_kind),
    .op_tsb              (op_tsb),
    .s4_tsb_alloc        (s4_tsb_alloc),
    .s4_tsb_idx          (s4_tsb_idx),
    .s4_tsb_taken        (s4_tsb_taken),
    .s4_tsb_waiter       (s4_tsb_waiter),
    .s4_tsb_count        (s4_tsb_count),
    .s4_tsb_wait_mem     (s4_tsb_wait_mem),
    .s4_tsb_has_victim   (s4_tsb_has_victim),
    .s4_tsb_operand_valid(s4_tsb_operand_valid),
    .s4_tsb_retire       (s4_tsb_retire),
    .s4_tsb_retire_idx   (s4_tsb_retire_idx),
    .wake_sel            (wake_sel),
    .wake_pend_reg       (wake_pend_reg),
    .busy_count          (busy_count),
    .wb_pend_reg         (wb_pend_reg),
    .op_type             (op_type),
    .op_src              (op_src),
    .op_txn              (op_txn),
    .op_mask             (op_mask),
    .op_amo              (op_amo),
    .op_slot             (op_slot),
    .op_has_slot         (op_has_slot),
    .s4_tsb_type         (s4_tsb_type),
    .s4_tsb_src          (s4_tsb_src),
    .s4_tsb_txn          (s4_tsb_txn),
    .s4_tsb_mask         (s4_tsb_mask),
    .s4_tsb_amo          (s4_tsb_amo),
    .s4_tsb_slot         (s4_tsb_slot),
    .s4_tsb_has_slot     (s4_tsb_has_slot),
    .op_addr             (op_addr),
    .op_class            (op_class),
    .ent_kind            (ent_kind),
    .ent_set             (ent_set),
    .ent_way             (ent_way),
    .ent_has_victim      (ent_has_victim),
    .ent_victim_addr     (ent_victim_addr),
    .ent_victim_way      (ent_victim_way),
    .ent_wb_slot         (ent_wb_slot),
    .ent_write_mask      (ent_write_mask),
    .ent_rvk_class_cpu   (ent_rvk_class_cpu),
    .s4_tsb_class        (s4_tsb_class),
    .s4_tsb_kind         (s4_tsb_kind),
    .s4_tsb_addr         (s4_tsb_addr),
    .s4_tsb_set          (s4_tsb_set),
    .s4_tsb_way          (s4_tsb_way),
    .s4_tsb_victim_addr  (s4_tsb_victim_addr),
    .s4_tsb_victim_way   (s4_tsb_victim_way),
    .s4_tsb_wb_slot      (s4_tsb_wb_slot),
    .s4_tsb_write_mask   (s4_tsb_write_mask),
    .s4_tsb_rvk_class_cpu(s4_tsb_rvk_class_cpu)
);
