// Ingress checker

`include "bbl_defs.vh"

module bbl_ingress_sva #(
    parameter SLOTS          = 8,
    parameter FWD_JOBS       = 8,
    parameter RSP_FIFO_DEPTH = 17,
    parameter WB_SLOTS       = 8,
    parameter HELD_W         = 6,
    parameter FWD_W          = 4,
    parameter RSP_W          = 5,
    parameter WB_W           = 4
) (
    input logic                          clk,
    input logic                          rst_in,
    input logic [            HELD_W-1:0] held_cpu,
    input logic [            HELD_W-1:0] held_cu,
    input logic [            HELD_W-1:0] held_acc,
    input logic [            HELD_W-1:0] quota_cpu,
    input logic [            HELD_W-1:0] quota_cu,
    input logic [            HELD_W-1:0] quota_acc,
    input logic [             FWD_W-1:0] fwd_used,
    input logic [             RSP_W-1:0] rsp_used_0,
    input logic [             RSP_W-1:0] rsp_used_1,
    input logic [              WB_W-1:0] wb_used,
    input logic                          rel_tsb_valid,
    input logic [      `BBL_CLASS_W-1:0] rel_tsb_class,
    input logic                          tsb_retire_valid,
    input logic [      `BBL_CLASS_W-1:0] tsb_retire_class,
    input logic                          rel_fwd,
    input logic                          fwd_slot_free,
    input logic                          rel_wb,
    input logic                          wb_slot_free,
    input logic                          arrive,
    input logic [      `BBL_CLASS_W-1:0] s_req_pool,
    input logic [`BBL_CLASSES*SLOTS-1:0] slot_busy,
    input logic                          replay_valid,
    input logic                          replay_ready,
    input logic [      `BBL_CLASSES-1:0] sel_class,
    input logic                          sel_tsb,
    input logic                          sel_replay,
    input logic                          tsb_op_kind_wake,
    input logic [      `BBL_CLASSES-1:0] head_valid,
    input logic [      `BBL_CLASSES-1:0] head_link,
    input logic                          tsb_link,
    input logic [                   4:0] pipe_set_busy_mask,
    input logic                          pipe_init,
    input logic                          s0_class,
    input logic                          s0_set_agrees
);

  // Hold the checks off until the first reset
  logic rst;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen()
  );

  localparam QUOTA_CAP = `BBL_TSB_ENTRIES - `BBL_TSB_RESERVED;

  logic [HELD_W:0] held_total;
  logic [HELD_W-1:0] held[3];
  logic [HELD_W-1:0] quota[3];
  logic [RSP_W-1:0] rsp_used[2];

  assign held_total = held_cpu + held_cu + held_acc;
  assign held = '{held_cpu, held_cu, held_acc};
  assign quota = '{quota_cpu, quota_cu, quota_acc};
  assign rsp_used = '{rsp_used_0, rsp_used_1};

  // Counters stay inside their limits
  held_cpu_bound :
  assert property (@(posedge clk) disable iff (rst) held_cpu <= QUOTA_CAP);
  held_cu_bound :
  assert property (@(posedge clk) disable iff (rst) held_cu <= QUOTA_CAP);
  held_acc_bound :
  assert property (@(posedge clk) disable iff (rst) held_acc <= QUOTA_CAP);
  held_total_bound :
  assert property (@(posedge clk) disable iff (rst) held_total <= QUOTA_CAP);
  fwd_bound :
  assert property (@(posedge clk) disable iff (rst) fwd_used <= FWD_JOBS);
  rsp_bound_0 :
  assert property (@(posedge clk) disable iff (rst) rsp_used_0 <= RSP_FIFO_DEPTH);
  rsp_bound_1 :
  assert property (@(posedge clk) disable iff (rst) rsp_used_1 <= RSP_FIFO_DEPTH);
  wb_bound :
  assert property (@(posedge clk) disable iff (rst) wb_used <= WB_SLOTS);

  // Nothing is returned that was not reserved
  fwd_no_underflow :
  assert property (@(posedge clk) disable iff (rst)
      (32'(rel_fwd) + 32'(fwd_slot_free)) <= 32'(fwd_used));
  wb_no_underflow :
  assert property (@(posedge clk) disable iff (rst)
      (32'(rel_wb) + 32'(wb_slot_free)) <= 32'(wb_used));
  tsb_no_underflow :
  assert property (@(posedge clk) disable iff (rst)
      (rel_tsb_valid && tsb_retire_valid && (rel_tsb_class == tsb_retire_class) &&
       (rel_tsb_class < 3)) |-> held[rel_tsb_class] >= 2);
  rel_tsb_no_underflow :
  assert property (@(posedge clk) disable iff (rst)
      (rel_tsb_valid && (rel_tsb_class < 3)) |-> held[rel_tsb_class] != 0);
  retire_no_underflow :
  assert property (@(posedge clk) disable iff (rst)
      (tsb_retire_valid && (tsb_retire_class < 3)) |-> held[tsb_retire_class] != 0);

  // No pool overrun
  pool_room :
  assert property (@(posedge clk) disable iff (rst)
      arrive |-> !(&slot_busy[s_req_pool*SLOTS+:SLOTS]));
  replay_room :
  assert property (@(posedge clk) disable iff (rst) replay_valid |-> replay_ready);

  // At most one operation issued per cycle
  one_issue :
  assert property (@(posedge clk) disable iff (rst) $onehot0({sel_class, sel_tsb, sel_replay}));

  // A request is issued only with every reservation in hand
  for (genvar cls = 0; cls < 3; cls++) begin : class_issue
    issue_reserved :
    assert property (@(posedge clk) disable iff (rst)
        sel_class[cls] |-> head_valid[cls] && !pipe_init && !pipe_set_busy_mask[2+cls] &&
        (held[cls] < quota[cls]) && (held_total < QUOTA_CAP) && (fwd_used < FWD_JOBS) &&
        (wb_used < WB_SLOTS) && (rsp_used[head_link[cls]] + 2 <= RSP_FIFO_DEPTH));
  end

  tsb_issue_reserved :
  assert property (@(posedge clk) disable iff (rst)
      sel_tsb |-> !pipe_init && !pipe_set_busy_mask[1] && (fwd_used < FWD_JOBS) &&
      (rsp_used[tsb_link] + 2 <= RSP_FIFO_DEPTH) && (!tsb_op_kind_wake || (wb_used < WB_SLOTS)));

  replay_issue_clear :
  assert property (@(posedge clk) disable iff (rst) sel_replay |-> !pipe_set_busy_mask[0]);

  // The header read for a class request names the set that selection compared
  class_header_set :
  assert property (@(posedge clk) disable iff (rst) s0_class |-> s0_set_agrees);

endmodule

bind bbl_ingress bbl_ingress_sva #(
    .SLOTS         (SLOTS),
    .FWD_JOBS      (FWD_JOBS),
    .RSP_FIFO_DEPTH(RSP_FIFO_DEPTH),
    .WB_SLOTS      (WB_SLOTS),
    .HELD_W        (HELD_W),
    .FWD_W         (FWD_W),
    .RSP_W         (RSP_W),
    .WB_W          (WB_W)
) ingress_sva (
    .clk(clk),
    .rst_in(rst),
    .held_cpu(held_reg[0]),
    .held_cu(held_reg[1]),
    .held_acc(held_reg[2]),
    .quota_cpu(quota_cap[0]),
    .quota_cu(quota_cap[1]),
    .quota_acc(quota_cap[2]),
    .fwd_used(fwd_used_reg),
    .rsp_used_0(rsp_used_reg[0]),
    .rsp_used_1(rsp_used_reg[1]),
    .wb_used(wb_used_reg),
    .rel_tsb_valid(rel_tsb_valid),
    .rel_tsb_class(rel_tsb_class),
    .tsb_retire_valid(tsb_retire_valid),
    .tsb_retire_class(tsb_retire_class),
    .rel_fwd(rel_fwd),
    .fwd_slot_free(fwd_slot_free),
    .rel_wb(rel_wb),
    .wb_slot_free(wb_slot_free),
    .arrive(arrive),
    .s_req_pool(s_req_pool),
    .slot_busy(slot_busy),
    .replay_valid(replay_valid),
    .replay_ready(replay_ready),
    .sel_class(sel_class),
    .sel_tsb(sel_tsb),
    .sel_replay(sel_replay),
    .tsb_op_kind_wake(tsb_op_kind == 3'd1),
    .head_valid(head_valid),
    .head_link(head_link),
    .tsb_link(tsb_op_src[0]),
    .pipe_set_busy_mask(pipe_set_busy_mask),
    .pipe_init(pipe_init),
    .s0_class(s0_class_reg),
    .s0_set_agrees(s0_op_addr[`BBL_SLICE_W+:SET_W] == s0_set)
);
