// Response links checker

`include "bbl_defs.vh"

module bbl_rsp_links_sva #(
    parameter RSP_FIFO_DEPTH = 17
) (
    input logic       clk,
    input logic       rst_in,
    input logic       port_rst,
    input logic       s_valid,
    input logic       s_link,
    input logic       s_two,
    input logic [1:0] pop,
    input logic [1:0] m_rsp_valid,
    input logic [1:0] rsp_flit_sent,
    input logic [1:0] row_ready,
    input logic [1:0] late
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

  // The links share one late copy, so at most one reads it in a cycle
  one_late_copy :
  assert property (@(posedge clk) disable iff (rst) $onehot0(late));

  // Shadow each link's occupancy. Space is reserved at S0, so a message must
  // always find room for all its flits.
  genvar link;
  generate
    for (link = 0; link < 2; link = link + 1) begin : link_gen
      int   occupancy_reg;
      logic push;

      assign push = s_valid && (s_link == link);

      always_ff @(posedge clk) begin
        if (rst) begin
          occupancy_reg <= 0;
        end else begin
          occupancy_reg <= occupancy_reg + (push ? (s_two ? 2 : 1) : 0) - pop[link];
        end
      end

      room_for_message :
      assert property (@(posedge clk) disable iff (rst)
          push |-> occupancy_reg + (s_two ? 2 : 1) - pop[link] <= RSP_FIFO_DEPTH);

      room_for_row :
      assert property (@(posedge clk) disable iff (rst) push |-> row_ready[link]);

      sent_from_stored :
      assert property (@(posedge clk) disable iff (rst) pop[link] |-> occupancy_reg > 0);

      // A flit is on the port and counted by the ingress in the cycle after
      // it leaves the queue, unless the port reset came in between
      port_valid_registered :
      assert property (@(posedge clk) disable iff (rst)
          !$past(port_rst) |-> m_rsp_valid[link] == $past(pop[link]));

      quiet_after_port_reset :
      assert property (@(posedge clk) disable iff (!reset_seen)
          $past(port_rst) |-> !m_rsp_valid[link]);

      sent_is_valid :
      assert property (@(posedge clk) disable iff (rst) rsp_flit_sent[link] == m_rsp_valid[link]);
    end
  endgenerate

endmodule

bind bbl_rsp_links bbl_rsp_links_sva #(
    .RSP_FIFO_DEPTH(RSP_FIFO_DEPTH)
) rsp_links_sva (
    .clk          (clk),
    .rst_in       (rst),
    .port_rst     (port_rst),
    .s_valid      (s_valid),
    .s_link       (s_link),
    .s_two        (s_two),
    .pop          ({link_gen[1].pop, link_gen[0].pop}),
    .m_rsp_valid  (m_rsp_valid),
    .rsp_flit_sent(rsp_flit_sent),
    .row_ready    ({link_gen[1].row_ready, link_gen[0].row_ready}),
    .late         ({link_gen[1].late_reg, link_gen[0].late_reg})
);
