// Accelerator MSHR checker

module bbl_acc_mshr_sva #(
    parameter ENTRIES = 8,
    parameter IDX_W   = 3,
    parameter SET_W   = 6,
    parameter WAYS    = 4,
    parameter WAY_W   = 2
) (
    input logic               clk,
    input logic               rst_in,
    input logic [ENTRIES-1:0] valid_reg,
    input logic [       33:0] line_reg          [ENTRIES],
    input logic [       15:0] req_reg           [ENTRIES],
    input logic [       15:0] out_reg           [ENTRIES],
    input logic [       15:0] refused_reg       [ENTRIES],
    input logic [       15:0] got_reg           [ENTRIES],
    input logic [       15:0] err_reg           [ENTRIES],
    input logic [ENTRIES-1:0] send_reg,
    input logic [ENTRIES-1:0] installing_reg,
    input logic [ENTRIES-1:0] pin_reg,
    input logic [  WAY_W-1:0] pin_way_reg       [ENTRIES],
    input logic [       33:0] search_line,
    input logic [  IDX_W-1:0] lookup_idx,
    input logic [   WAYS-1:0] pinned_ways,
    input logic               alloc_en,
    input logic [       33:0] alloc_line,
    input logic               free_any,
    input logic               lookup_hit,
    input logic               retry_take,
    input logic               retry_valid,
    input logic [  IDX_W-1:0] retry_idx,
    input logic [ENTRIES-1:0] write_kind,
    input logic [ENTRIES-1:0] resending_reg,
    input logic               resend_take,
    input logic               resend_valid,
    input logic               resend_result,
    input logic [  IDX_W-1:0] entry_idx,
    input logic               install_take,
    input logic               install_valid,
    input logic               install_done,
    input logic               install_reject,
    input logic [  IDX_W-1:0] install_result_idx
);

  // Hold the checks off until the first reset
  logic rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen()
  );

  // Search the entries afresh for the line that entered P1
  logic [     33:0] p1_line;
  logic             fresh_hit;
  logic [IDX_W-1:0] fresh_idx;
  logic [ WAYS-1:0] fresh_pins;
  int               fresh_held;
  int               alloc_held;
  int               set_held   [ENTRIES];

  always_ff @(posedge clk) p1_line <= search_line;

  always_comb begin
    fresh_hit  = 1'b0;
    fresh_idx  = '0;
    fresh_pins = '0;
    fresh_held = 0;
    alloc_held = 0;
    for (int index = ENTRIES - 1; index >= 0; index--) begin
      if (valid_reg[index] && pin_reg[index]) begin
        if (line_reg[index][SET_W-1:0] == p1_line[SET_W-1:0]) fresh_held++;
        if (line_reg[index][SET_W-1:0] == alloc_line[SET_W-1:0]) alloc_held++;
      end
      if (valid_reg[index] && line_reg[index] == p1_line) begin
        fresh_hit = 1'b1;
        fresh_idx = IDX_W'(index);
      end
      if (valid_reg[index] && pin_reg[index] && line_reg[index][SET_W-1:0] == p1_line[SET_W-1:0]) begin
        fresh_pins[pin_way_reg[index]] = 1'b1;
      end
    end
  end

  // The search made in P0 is exact in P1, after any allocation or retire between
  search_exact :
  assert property (@(posedge clk) disable iff (rst)
                   lookup_hit == fresh_hit && (!fresh_hit || lookup_idx == fresh_idx) &&
                   pinned_ways == fresh_pins);

  // Allocation takes a free entry and never a second one for a line
  alloc_free :
  assert property (@(posedge clk) disable iff (rst) alloc_en |-> free_any && !lookup_hit);

  // Pending misses hold at most all ways but one of a set, and a set at that
  // limit offers no free entry and takes no new miss
  held_set_not_free :
  assert property (@(posedge clk) disable iff (rst) fresh_held >= WAYS - 1 |-> !free_any);

  held_set_no_alloc :
  assert property (@(posedge clk) disable iff (rst) alloc_en |-> alloc_held < WAYS - 1);

  retry_offered :
  assert property (@(posedge clk) disable iff (rst) retry_take |-> retry_valid);

  // Write-through words are re-sent through the pipeline, which reads their data
  retry_is_read :
  assert property (@(posedge clk) disable iff (rst) retry_take |-> !write_kind[retry_idx]);

  resend_offered :
  assert property (@(posedge clk) disable iff (rst) resend_take |-> resend_valid);

  resend_answered :
  assert property (@(posedge clk) disable iff (rst) resend_result |->
                   resending_reg[entry_idx] && valid_reg[entry_idx] && write_kind[entry_idx] &&
                   send_reg[entry_idx]);

  install_offered :
  assert property (@(posedge clk) disable iff (rst) install_take |-> install_valid);

  install_result :
  assert property (@(posedge clk) disable iff (rst)
                   (install_done || install_reject) |-> installing_reg[install_result_idx] &&
                   valid_reg[install_result_idx] && !(install_done && install_reject));

  // Count the entries that hold a way of each entry's set
  always_comb begin
    for (int index = 0; index < ENTRIES; index++) begin
      set_held[index] = 0;
      for (int other = 0; other < ENTRIES; other++) begin
        if (valid_reg[other] && pin_reg[other] &&
            line_reg[other][SET_W-1:0] == line_reg[index][SET_W-1:0]) begin
          set_held[index]++;
        end
      end
    end
  end

  genvar entry;
  genvar other;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : entry_gen
      // No set has every way held
      held_ways_limit :
      assert property (@(posedge clk) disable iff (rst) valid_reg[entry] |->
                       set_held[entry] <= WAYS - 1);

      // Every requested word is outstanding, refused or answered, exactly once
      words_accounted :
      assert property (@(posedge clk) disable iff (rst) valid_reg[entry] |->
                       (out_reg[entry] | refused_reg[entry] | got_reg[entry] | err_reg[entry]) ==
                       req_reg[entry] && (out_reg[entry] & (refused_reg[entry] | got_reg[entry])) == 0);

      // A retry goes out only when the previous request is fully answered
      retry_after_answers :
      assert property (@(posedge clk) disable iff (rst) send_reg[entry] && valid_reg[entry] |->
                       out_reg[entry] == 0);

      for (other = entry + 1; other < ENTRIES; other = other + 1) begin : other_gen
        one_entry_per_line :
        assert property (@(posedge clk) disable iff (rst)
                         !(valid_reg[entry] && valid_reg[other] && line_reg[entry] == line_reg[other]));

        // A pinned way belongs to one entry
        one_entry_per_pin :
        assert property (@(posedge clk) disable iff (rst)
                         !(valid_reg[entry] && valid_reg[other] && pin_reg[entry] && pin_reg[other] &&
                           line_reg[entry][SET_W-1:0] == line_reg[other][SET_W-1:0] &&
                           pin_way_reg[entry] == pin_way_reg[other]));
      end
    end
  endgenerate

endmodule

bind bbl_acc_mshr bbl_acc_mshr_sva #(
    .ENTRIES(ENTRIES),
    .IDX_W  (IDX_W),
    .SET_W  (SET_W),
    .WAYS   (WAYS),
    .WAY_W  (WAY_W)
) mshr_sva (
    .clk               (clk),
    .rst_in            (rst),
    .valid_reg         (valid_reg),
    .line_reg          (line_reg),
    .req_reg           (req_reg),
    .out_reg           (out_reg),
    .refused_reg       (refused_reg),
    .got_reg           (got_reg),
    .err_reg           (err_reg),
    .send_reg          (send_reg),
    .installing_reg    (installing_reg),
    .pin_reg           (pin_reg),
    .pin_way_reg       (pin_way_reg),
    .search_line       (search_line),
    .lookup_idx        (lookup_idx),
    .pinned_ways       (pinned_ways),
    .alloc_en          (alloc_en),
    .alloc_line        (alloc_line),
    .free_any          (free_any),
    .lookup_hit        (lookup_hit),
    .retry_take        (retry_take),
    .retry_valid       (retry_valid),
    .retry_idx         (retry_idx),
    .write_kind        (write_kind),
    .resending_reg     (resending_reg),
    .resend_take       (resend_take),
    .resend_valid      (resend_valid),
    .resend_result     (resend_result),
    .entry_idx         (entry_idx_reg),
    .install_take      (install_take),
    .install_valid     (install_valid),
    .install_done      (install_done),
    .install_reject    (install_reject),
    .install_result_idx(entry_idx_reg)
);
