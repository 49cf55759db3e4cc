// Directory pipeline checker

`include "bbl_defs.vh"

module bbl_dir_pipe_sva #(
    parameter SET_W = 9,
    parameter WAY_W = 4,
    parameter WAYS  = 16,
    parameter OP_W  = 90,
    parameter ACC_EN = 1
) (
    input logic             clk,
    input logic             rst_in,
    input logic             s0_valid,
    input logic [SET_W-1:0] s0_set,
    input logic             s1_valid,
    input logic             s2_valid,
    input logic             s3_valid,
    input logic             s4_valid,
    input logic [SET_W-1:0] s1_set,
    input logic [SET_W-1:0] s2_set,
    input logic [SET_W-1:0] s3_set,
    input logic [SET_W-1:0] s4_set,
    input logic [ OP_W-1:0] s0_op,
    input logic             s0_amo,
    input logic             s4_reads_for_write,
    input logic             amo_slot_valid,
    input logic             amo_read,
    input logic             amo_write,
    input logic             scrub_read,
    input logic             scrub_write,
    input logic             s3_decided,
    input logic             s3_writes_later,
    input logic             s3_reads_now,
    input logic [     15:0] data_wmask,
    input logic [     15:0] rsp_line_words,
    input logic [     15:0] rsp_mask,
    input logic [ OP_W-1:0] s1_op,
    input logic [ OP_W-1:0] s2_op,
    input logic [ OP_W-1:0] s3_op,
    input logic [ OP_W-1:0] s4_op,
    input logic             s1_miss,
    input logic             victim_found,
    input logic [WAY_W-1:0] victim_way,
    input logic [ WAYS-1:0] held_ways,
    input logic [ WAYS-1:0] allowed_ways,
    input logic [ WAYS-1:0] broken_ways,
    input logic             init_busy,
    input logic             tsb_alloc,
    input logic             tsb_retire,
    input logic             data_en,
    input logic             data_we,
    input logic             rsp_valid,
    input logic             rsp_src_array,
    input logic             rsp_data,
    input logic             dir_write,
    input logic [`BBL_DIR_W-1:0] dir_new,
    input logic             s4_walk,
    input logic [WAY_W-1:0] s4_way,
    input logic [WAY_W-1:0] s4_op_way,
    input logic             s1_error,
    input logic             s2_error,
    input logic             tag_event,
    input logic             dir_event,
    input logic             s3_entry_done_rsp,
    input logic             s4_done,
    input logic             s4_hit,
    input logic [     15:0] s4_op_mask,
    input logic [`BBL_MSG_W-1:0] rsp_type
);

  // Hold the checks off until the first reset
  logic rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen()
  );

  // Stages advance every cycle
  s1_follows :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> (s1_valid == $past(
      s0_valid
  )) && (!s1_valid || (s1_op == $past(
      s0_op
  ))));
  s2_follows :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> (s2_valid == $past(
      s1_valid
  )) && (!s2_valid || (s2_op == $past(
      s1_op
  ))));
  s3_follows :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> (s3_valid == $past(
      s2_valid
  )) && (!s3_valid || (s3_op == $past(
      s2_op
  ))));
  s4_follows :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> (s4_valid == $past(
      s3_valid
  )) && (!s4_valid || (s4_op == $past(
      s3_op
  ))));

  // No operation enters during the tag walk
  quiet_in_init :
  assert property (@(posedge clk) disable iff (rst) init_busy |-> !s0_valid);

  // At most one operation of a set in S1 to S4
  s1_alone :
  assert property (@(posedge clk) disable iff (rst)
      s1_valid |-> !(s2_valid && (s2_set == s1_set)) && !(s3_valid && (s3_set == s1_set)) &&
      !(s4_valid && (s4_set == s1_set)));
  s2_alone :
  assert property (@(posedge clk) disable iff (rst)
      s2_valid |-> !(s3_valid && (s3_set == s2_set)) && !(s4_valid && (s4_set == s2_set)));
  s3_alone :
  assert property (@(posedge clk) disable iff (rst) s3_valid |-> !(s4_valid && (s4_set == s3_set)));

  // The victim is permitted and never held
  victim_not_held :
  assert property (@(posedge clk) disable iff (rst)
      (s1_valid && s1_miss && victim_found) |-> !held_ways[victim_way]);
  victim_allowed :
  assert property (@(posedge clk) disable iff (rst)
      (s1_valid && s1_miss && victim_found) |-> allowed_ways[victim_way]);

  // A miss waits for its set only when every permitted way is held, retired
  // or fatal
  usable_way_taken :
  assert property (@(posedge clk) disable iff (rst)
      (s1_valid && s1_miss && ((allowed_ways & ~held_ways & ~broken_ways) != '0)) |->
      victim_found);

  // A completion on a hit answers exactly when its first pass left the answer
  // to it, and then answers every word of an ownership request. This holds on
  // a fatal line too, where the directory no longer tells which words went.
  logic s4_entry_done_rsp;

  always_ff @(posedge clk) s4_entry_done_rsp <= s3_entry_done_rsp;

  done_answers_as_recorded :
  assert property (@(posedge clk) disable iff (rst)
      (s4_done && s4_hit) |-> (rsp_valid == s4_entry_done_rsp));

  done_answers_whole :
  assert property (@(posedge clk) disable iff (rst)
      (s4_done && s4_hit && rsp_valid &&
       ((rsp_type == `BBL_RSP_O) || (rsp_type == `BBL_RSP_ODATA))) |-> (rsp_mask == s4_op_mask));

  // One entry action per operation
  alloc_or_retire :
  assert property (@(posedge clk) disable iff (rst) !(tsb_alloc && tsb_retire));

  // A response never takes array words that this cycle writes
  array_single_use :
  assert property (@(posedge clk) disable iff (rst)
      (data_en && data_we && rsp_valid && rsp_data && rsp_src_array) |->
      (rsp_mask & ~rsp_line_words & data_wmask) == 16'h0);

  // A write pass enters S0 in the cycle after it was asked for, beside a
  // read pass in S4 that did read, and writes four cycles after the read
  amo_slot_taken :
  assert property (@(posedge clk) disable iff (rst) amo_slot_valid |=> s0_valid && s0_amo);

  amo_beside_read :
  assert property (@(posedge clk) disable iff (rst) s0_valid && s0_amo |-> s4_reads_for_write);

  // The slot is asked for exactly when S3 decides to read for a write pass
  slot_matches_decision :
  assert property (@(posedge clk) disable iff (rst) s3_decided |-> s3_writes_later == s3_reads_now);

  scrub_read_written :
  assert property (@(posedge clk) disable iff (rst) scrub_read |-> ##4 scrub_write);

  scrub_write_after_read :
  assert property (@(posedge clk) disable iff (rst) scrub_write |-> $past(scrub_read, 4));

  amo_read_written :
  assert property (@(posedge clk) disable iff (rst) amo_read |-> ##4 amo_write);

  amo_write_after_read :
  assert property (@(posedge clk) disable iff (rst) amo_write |-> $past(amo_read, 4));

  // A walk pass works on exactly the way it names
  walk_own_way :
  assert property (@(posedge clk) disable iff (rst) s4_walk |-> s4_way == s4_op_way);

  // Error events leave one cycle after the stage that found them
  tag_event_late :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> tag_event == $past(s1_error));
  dir_event_late :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> dir_event == $past(s2_error));

  // A narrow entry keeps one owner per line. Check at every write of a new
  // entry that the line is owned whole or not at all and that every owned
  // word names the same owner. The entry was compressed one cycle earlier.
  if (ACC_EN == 0) begin : line_owner_gen
    logic [`BBL_DIR_W-1:0] written;
    logic [`BBL_MASK_W-1:0] owned;
    logic [`BBL_AGENT_W-1:0] owner;
    logic same_owner;

    always_ff @(posedge clk) written <= dir_new;

    assign owned = written[`BBL_DIR_OWNED_MSB:`BBL_DIR_OWNED_LSB];
    assign owner = written[`BBL_DIR_OWNERS_LSB+:`BBL_AGENT_W];

    always_comb begin
      same_owner = 1'b1;
      for (int word = 0; word < `BBL_WORDS; word++) begin
        if (owned[word] && (written[`BBL_DIR_OWNERS_LSB+word*`BBL_AGENT_W+:`BBL_AGENT_W] != owner))
        begin
          same_owner = 1'b0;
        end
      end
    end

    line_owned_whole :
    assert property (@(posedge clk) disable iff (rst)
        dir_write |-> (owned == '0) || (owned == '1));

    line_one_owner :
    assert property (@(posedge clk) disable iff (rst) dir_write |-> same_owner);
  end

endmodule

bind bbl_dir_pipe bbl_dir_pipe_sva #(
    .SET_W(SET_W),
    .WAY_W(WAY_W),
    .WAYS  (WAYS),
    .OP_W  (OP_W),
    .ACC_EN(ACC_EN)
) dir_pipe_sva (
    .clk               (clk),
    .rst_in            (rst),
    .s0_valid          (s0_valid),
    .s0_set            (s0_set),
    .s1_valid          (s1_valid_reg),
    .s2_valid          (s2_valid_reg),
    .s3_valid          (s3_valid_reg),
    .s4_valid          (s4_valid_reg),
    .s1_set            (s1_op_reg[O_ADDR+`BBL_SLICE_W+:SET_W]),
    .s2_set            (s2_op_reg[O_ADDR+`BBL_SLICE_W+:SET_W]),
    .s3_set            (s3_op_reg[O_ADDR+`BBL_SLICE_W+:SET_W]),
    .s4_set            (s4_op_reg[O_ADDR+`BBL_SLICE_W+:SET_W]),
    .s0_op             (s1_op_in),
    .s0_amo            (s0_op_kind == `BBL_OP_AMO),
    .s4_reads_for_write(s4_amo_read || s4_scrub_read),
    .amo_slot_valid    (amo_slot_valid),
    .amo_read          (s4_amo_read),
    .amo_write         (s4_amo_write),
    .scrub_read        (s4_scrub_read),
    .scrub_write       (s4_scrub_write),
    .s3_decided        (s3_valid_reg && !s3_fix_reg && !s3_dir_fatal_reg &&
                        (s3_op_reg[O_KIND+:KIND_W] != `BBL_OP_AMO)),
    .s3_writes_later   (s3_writes_later_reg),
    .s3_reads_now      (p_amo_read || p_scrub_read),
    .data_wmask        (s4_data_wmask),
    .rsp_line_words    (s4_rsp_line_words),
    .rsp_mask          (s4_rsp_mask),
    .s1_op             (s1_op_reg),
    .s2_op             (s2_op_reg),
    .s3_op             (s3_op_reg),
    .s4_op             (s4_op_reg),
    .s1_miss           (!s1_hit && (s1_kind != OP_DONE) && (s1_kind != OP_AMO)),
    .victim_found      (victim_found),
    .victim_way        (way_choice.victim_way),
    .held_ways         (tsb_held_ways),
    .allowed_ways      (way_choice.allowed_ways),
    .broken_ways       (way_double | way_retired | way_fatal),
    .init_busy         (init_busy),
    .tsb_alloc         (s4_tsb_alloc),
    .tsb_retire        (s4_tsb_retire),
    .data_en           (s4_data_en),
    .data_we           (s4_data_we),
    .rsp_valid         (s4_rsp_valid),
    .rsp_src_array     (s4_rsp_src_array),
    .rsp_data          (s4_rsp_data),
    .dir_write         (s4_act && s4_dir_we_reg && !s4_dir_fatal_reg),
    .dir_new           (p_dir_new),
    .s4_walk           (s4_valid_reg && s4_walk),
    .s4_way            (s4_way_reg),
    .s4_op_way         (s4_op_reg[O_WAY+:WAY_W]),
    .s1_error          (s1_valid_reg && (fix_valid || tag_retire)),
    .s2_error          (s2_dir_live && (dir_rd_single || dir_rd_double)),
    .tag_event         (tag_ce_pulse || tag_ue_pulse),
    .dir_event         (dir_ce_pulse || dir_ue_pulse),
    .s3_entry_done_rsp (s3_done_rsp_reg),
    .s4_done           (s4_act && (s4_kind == OP_DONE)),
    .s4_hit            (s4_hit_reg),
    .s4_op_mask        (s4_op_reg[O_MASK+:`BBL_MASK_W]),
    .rsp_type          (s4_rsp_type)
);
