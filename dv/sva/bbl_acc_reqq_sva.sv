// Accelerator request queue checker

`include "bbl_defs.vh"

module bbl_acc_reqq_sva #(
    parameter int DEPTH = 8,
    parameter int IDX_W = 3,
    parameter int WB_W  = 2
) (
    input logic                       clk,
    input logic                       rst_in,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic [     `BBL_MSG_W-1:0] s_type,
    input logic [          IDX_W-1:0] s_buffer,
    input logic                       push,
    input logic                       head_pop,
    input logic [     `BBL_MSG_W-1:0] head_type,
    input logic [          IDX_W-1:0] head_buffer,
    input logic                       fetch_valid_reg,
    input logic                       fetch_move,
    input logic                       load,
    input logic                       m_req_valid,
    input logic [`BBL_REQ_FLIT_W-1:0] m_req_flit
);

  // Hold the checks off until the first reset
  logic rst;
  logic reset_seen;

  bbl_sva_reset sva_reset (
      .clk       (clk),
      .rst_in    (rst_in),
      .rst       (rst),
      .reset_seen(reset_seen)
  );

  // Headers are pushed only with room reserved in P1
  push_fits :
  assert property (@(posedge clk) disable iff (rst) s_valid |-> s_ready);

  // Count the queued headers of requests and the write-back slots of queued
  // ReqWBs. A ReqWB holds its slot until after it is sent.
  localparam int SLOTS = 1 << WB_W;
  localparam int REQUESTS = DEPTH - SLOTS;

  logic             push_writeback;
  logic             pop_writeback;
  logic [      7:0] request_count_reg;
  logic [SLOTS-1:0] slot_queued_reg;

  assign push_writeback = push && s_ready && (s_type == `BBL_REQ_WB);
  assign pop_writeback  = head_pop && (head_type == `BBL_REQ_WB);

  always_ff @(posedge clk) begin
    if (rst_in) begin
      request_count_reg <= 8'd0;
      slot_queued_reg   <= {SLOTS{1'b0}};
    end else begin
      request_count_reg <= request_count_reg + 8'(push && s_ready && !push_writeback) -
          8'(head_pop && !pop_writeback);
      if (pop_writeback) begin
        slot_queued_reg[head_buffer[WB_W-1:0]] <= 1'b0;
      end
      if (push_writeback) begin
        slot_queued_reg[s_buffer[WB_W-1:0]] <= 1'b1;
      end
    end
  end

  // Requests stay within their places, and the rest is one ReqWB per slot
  requests_in_place :
  assert property (@(posedge clk) disable iff (rst) request_count_reg <= 8'(REQUESTS));

  one_writeback_per_slot :
  assert property (@(posedge clk) disable iff (rst) push_writeback |->
                   !slot_queued_reg[s_buffer[WB_W-1:0]]);

  writeback_beyond_requests_c :
  cover property (@(posedge clk) disable iff (rst) push_writeback &&
                  request_count_reg == 8'(REQUESTS));

  quiet_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst_in |=> !m_req_valid);

  // The fetch stage keeps its header until the send stage takes it
  fetch_filled :
  assert property (@(posedge clk) disable iff (rst) head_pop |=> fetch_valid_reg);

  fetch_holds :
  assert property (@(posedge clk) disable iff (rst) fetch_valid_reg && !fetch_move |=>
                   fetch_valid_reg);

  // A flit leaves in the cycle after its credit was spent, and only then
  sent_after_load :
  assert property (@(posedge clk) disable iff (rst) load |=> m_req_valid);

  no_flit_without_load :
  assert property (@(posedge clk) disable iff (rst) !load |=> !m_req_valid);

endmodule

bind bbl_acc_reqq bbl_acc_reqq_sva #(
    .DEPTH(DEPTH),
    .IDX_W(IDX_W),
    .WB_W (WB_W)
) reqq_sva (
    .clk            (clk),
    .rst_in         (rst),
    .s_valid        (s_valid),
    .s_ready        (s_ready),
    .s_type         (s_type),
    .s_buffer       (s_buffer),
    .push           (push),
    .head_pop       (head_pop),
    .head_type      (head_hdr[HDR_W-1-:`BBL_MSG_W]),
    .head_buffer    (head_buffer),
    .fetch_valid_reg(fetch_valid_reg),
    .fetch_move     (fetch_move),
    .load           (load),
    .m_req_valid    (m_req_valid),
    .m_req_flit     (m_req_flit)
);
