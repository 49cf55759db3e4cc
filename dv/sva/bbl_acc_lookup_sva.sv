// Accelerator lookup checker

module bbl_acc_lookup_sva #(
    parameter WAYS    = 4,
    parameter WAY_W   = 2,
    parameter TAG_W   = 28,
    parameter STATE_W = 64
) (
    input logic                    clk,
    input logic                    rst_in,
    input logic                    p1_valid,
    input logic [             2:0] p1_kind,
    input logic [        WAYS-1:0] hit_ways,
    input logic                    hit,
    input logic [  WAYS*TAG_W-1:0] tags,
    input logic [WAYS*STATE_W-1:0] states,
    input logic [        WAYS-1:0] pinned_ways,
    input logic                    entry_pin,
    input logic [       WAY_W-1:0] entry_pin_way,
    input logic                    victim_any,
    input logic                    tag_wr_en,
    input logic [  WAYS*TAG_W-1:0] tag_wr_tags,
    input logic [WAYS*STATE_W-1:0] tag_wr_states,
    input logic                    install_done,
    input logic                    install_reject,
    input logic                    fwd_accept,
    input logic                    fwd_defer,
    input logic                    dp_reject,
    input logic                    dp_wait,
    input logic                    alloc_en,
    input logic                    store_en
);

  // Hold the checks off until the first reset
  logic rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen()
  );

  localparam logic [2:0] KIND_INSTALL = 3'd1;
  localparam logic [2:0] KIND_WALK = 3'd4;

  // Ways that the install in P1 writes, and the way its own entry pins
  logic            install;
  logic [WAYS-1:0] written;
  logic [WAYS-1:0] own_way;

  always_comb begin
    install = p1_valid && p1_kind == KIND_INSTALL;
    for (int way = 0; way < WAYS; way++) begin
      written[way] = tag_wr_en && (tag_wr_tags[way*TAG_W+:TAG_W] != tags[way*TAG_W+:TAG_W] ||
                                   tag_wr_states[way*STATE_W+:STATE_W] !=
                                   states[way*STATE_W+:STATE_W]);
      own_way[way] = entry_pin && entry_pin_way == WAY_W'(way);
    end
  end

  // A line sits in at most one way
  line_in_one_way :
  assert property (@(posedge clk) disable iff (rst) p1_valid && p1_kind != KIND_WALK |-> $onehot0(
      hit_ways
  ));

  // A pinned way holds its entry's line or nothing, so that entry always installs
  pinned_way_kept :
  assert property (@(posedge clk) disable iff (rst) install && entry_pin |->
                   (hit ? hit_ways[entry_pin_way] :
                    states[entry_pin_way*STATE_W+:STATE_W] == '0));

  pinned_install_done :
  assert property (@(posedge clk) disable iff (rst) install && entry_pin |-> !install_reject);

  // Other misses hold at most all ways but one, so an install without a pin
  // waits for nothing but write-back and request space
  unpinned_install_has_way :
  assert property (@(posedge clk) disable iff (rst) install && !entry_pin |-> victim_any);

  // An install never takes a way that another entry pins
  pinned_way_not_given :
  assert property (@(posedge clk) disable iff (rst) install |->
                   (written & pinned_ways & ~own_way) == '0);

  one_install_outcome :
  assert property (@(posedge clk) disable iff (rst) !(install_done && install_reject));

  one_forward_outcome :
  assert property (@(posedge clk) disable iff (rst) !(fwd_accept && fwd_defer));

  // A rejected request changes nothing
  reject_is_clean :
  assert property (@(posedge clk) disable iff (rst) dp_reject |-> !dp_wait && !alloc_en && !store_en);

endmodule

bind bbl_acc_lookup bbl_acc_lookup_sva #(
    .WAYS   (WAYS),
    .WAY_W  (WAY_W),
    .TAG_W  (TAG_W),
    .STATE_W(STATE_W)
) lookup_sva (
    .clk           (clk),
    .rst_in        (rst),
    .p1_valid      (p1_valid),
    .p1_kind       (p1_kind),
    .hit_ways      (hit_ways),
    .hit           (hit),
    .tags          (tags),
    .states        (states),
    .pinned_ways   (pinned_ways),
    .entry_pin     (entry_pin),
    .entry_pin_way (entry_pin_way),
    .victim_any    (line.victim_any),
    .tag_wr_en     (tag_wr_en),
    .tag_wr_tags   (tag_wr_tags),
    .tag_wr_states (tag_wr_states),
    .install_done  (install_done),
    .install_reject(install_reject),
    .fwd_accept    (fwd_accept),
    .fwd_defer     (fwd_defer),
    .dp_reject     (dp_reject),
    .dp_wait       (dp_wait),
    .alloc_en      (alloc_en),
    .store_en      (store_en)
);
