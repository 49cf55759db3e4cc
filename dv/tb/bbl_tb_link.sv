// Link ends for the testbench agents

`include "bbl_defs.vh"

// Sender: a queue of flits behind a credit counter
module bbl_tb_link_tx
  import bbl_tb_pkg::*;
#(
    parameter int WIDTH = `BBL_HALF_FLIT_W
) (
    input  logic             clk,
    input  logic             rst,
    output logic             m_valid,
    output logic [WIDTH-1:0] m_flit,
    output logic             m_tx_ready,
    input  logic             m_credit,
    input  logic             m_rx_ready
);

  logic [WIDTH-1:0] queue     [$];
  int               credits;
  bit               staged;
  logic             valid_reg;
  logic             level_reg;

  assign m_tx_ready = level_reg && !rst;
  assign m_valid    = valid_reg && m_tx_ready && m_rx_ready;

  function automatic void push(logic [WIDTH-1:0] flit);
    queue.push_back(flit);
  endfunction

  function automatic int size();
    return queue.size();
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      level_reg <= 1'b0;
      valid_reg <= 1'b0;
      m_flit    <= '0;
      credits = 0;
      staged  = 0;
      queue.delete();
    end else begin
      automatic bit up = level_reg && m_rx_ready;
      level_reg <= 1'b1;
      if (staged) begin
        staged = 0;
        if (up) void'(queue.pop_front());
      end
      if (!up) credits = 0;
      else if (m_credit) credits++;
      if (queue.size() != 0 && credits > 0) begin
        staged = 1;
        credits--;
        m_flit <= queue[0];
      end
      valid_reg <= staged;
    end
  end

endmodule

// Receiver: a buffer of DEPTH flits that returns one credit per freed place
module bbl_tb_link_rx
  import bbl_tb_pkg::*;
#(
    parameter int    WIDTH = `BBL_HALF_FLIT_W,
    parameter int    DEPTH = 4,
    parameter string NAME  = "link"
) (
    input  logic             clk,
    input  logic             rst,
    input  logic             s_valid,
    input  logic [WIDTH-1:0] s_flit,
    input  logic             s_tx_ready,
    output logic             s_credit,
    output logic             s_rx_ready,
    input  logic             hold
);

  logic [WIDTH-1:0] fifo      [$];
  int               owed;
  int               avail;
  int               freed;
  logic             level_reg;

  assign s_rx_ready = level_reg && !rst && !hold;

  function automatic int size();
    return fifo.size();
  endfunction

  function automatic logic [WIDTH-1:0] peek();
    return fifo[0];
  endfunction

  function automatic logic [WIDTH-1:0] pop();
    freed++;
    return fifo.pop_front();
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      level_reg <= 1'b0;
      s_credit  <= 1'b0;
      fifo.delete();
      owed  = DEPTH;
      avail = 0;
      freed = 0;
    end else begin
      automatic bit up = s_rx_ready && s_tx_ready;
      automatic bit credit = 0;
      level_reg <= 1'b1;
      if (s_valid) begin
        if (!up)
          fail($sformatf(
               "%s: flit while the link is down: %s",
               NAME,
               hdr_text(
                   unpack_hdr(s_flit[`BBL_HDR_W-1:0])
               )
               ));
        else if (avail == 0)
          fail($sformatf(
               "%s: sender exceeds its %0d credits: %s",
               NAME,
               DEPTH,
               hdr_text(
                   unpack_hdr(s_flit[`BBL_HDR_W-1:0])
               )
               ));
        else avail--;
        fifo.push_back(s_flit);
      end
      owed += freed;
      freed = 0;
      if (!up) begin
        avail = 0;
        owed  = DEPTH - fifo.size();
      end else if (owed > 0) begin
        owed--;
        avail++;
        credit = 1;
      end
      s_credit <= credit;
    end
  end

endmodule
