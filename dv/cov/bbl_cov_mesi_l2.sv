// Translation unit L2 request coverage

`ifdef BBL_FCOV
`include "bbl_defs.vh"

module bbl_cov_mesi_l2 #(
    parameter ENTRIES = 8
) (
    input logic                                clk,
    input logic                                valid,
    input logic [                         1:0] l2_type,
    input logic [        `BBL_LINE_ADDR_W-1:0] addr,
    input logic [               ENTRIES*3-1:0] states,
    input logic [ENTRIES*`BBL_LINE_ADDR_W-1:0] addrs
);

  // The unit's entry states, and no entry at all
  localparam logic [2:0] ST_FREE = 3'd0;
  localparam logic [2:0] ST_WAIT = 3'd1;
  localparam logic [2:0] ST_DONE = 3'd2;
  localparam logic [2:0] ST_HAND = 3'd3;
  localparam logic [2:0] ST_REPLAY = 3'd4;
  localparam logic [2:0] ST_WB = 3'd5;
  localparam logic [2:0] ST_WBACK = 3'd6;

  covergroup cg_mesi_l2 with function sample (logic [1:0] request, logic [2:0] state);
    cp_request: coverpoint request {
      bins gets = {`BBL_L2_GETS};
      bins getm = {`BBL_L2_GETM};
      bins puts = {`BBL_L2_PUTS};
      bins putm = {`BBL_L2_PUTM};
    }
    cp_state: coverpoint state {
      bins none = {ST_FREE};
      bins wait_data = {ST_WAIT};
      bins done = {ST_DONE};
      bins handed = {ST_HAND};
      bins replay = {ST_REPLAY};
      bins write_back = {ST_WB};
      bins write_back_acked = {ST_WBACK};
    }
    x_request_state: cross cp_request, cp_state;
  endgroup

  cg_mesi_l2 l2_cov = new();

  // Find the entry that holds the requested line
  function automatic logic [2:0] line_state();
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if ((states[entry*3+:3] != ST_FREE) &&
          (addrs[entry*`BBL_LINE_ADDR_W+:`BBL_LINE_ADDR_W] == addr)) begin
        return states[entry*3+:3];
      end
    end
    return ST_FREE;
  endfunction

  // Sample every request that the unit accepts from the L2
  always @(posedge clk) begin
    if (valid) l2_cov.sample(l2_type, line_state());
  end

endmodule
`endif
