// APB4 master

module bbl_apb_master #(
    parameter int ADDR_W = 12
) (
    input  logic              clk,
    output logic              m_apb_psel,
    output logic              m_apb_penable,
    output logic              m_apb_pwrite,
    output logic [ADDR_W-1:0] m_apb_paddr,
    output logic [      31:0] m_apb_pwdata,
    output logic [       3:0] m_apb_pstrb,
    input  logic [      31:0] m_apb_prdata,
    input  logic              m_apb_pready,
    input  logic              m_apb_pslverr
);

  initial begin
    m_apb_psel    = 1'b0;
    m_apb_penable = 1'b0;
    m_apb_pwrite  = 1'b0;
    m_apb_paddr   = '0;
    m_apb_pwdata  = '0;
    m_apb_pstrb   = '0;
  end

  // One transfer: setup, then access until pready
  task automatic transfer(input bit write, input logic [ADDR_W-1:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    int waited = 0;
    @(posedge clk);
    m_apb_psel    <= 1'b1;
    m_apb_penable <= 1'b0;
    m_apb_pwrite  <= write;
    m_apb_paddr   <= addr;
    m_apb_pwdata  <= wdata;
    m_apb_pstrb   <= write ? strb : 4'b0;
    @(posedge clk);
    m_apb_penable <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 1000) bbl_tb_pkg::fail($sformatf("APB access to %h never completes", addr));
    end while (!m_apb_pready && waited <= 1000);
    rdata  = m_apb_prdata;
    slverr = m_apb_pslverr;
    m_apb_psel    <= 1'b0;
    m_apb_penable <= 1'b0;
  endtask

  task automatic write(input logic [ADDR_W-1:0] addr, input logic [31:0] data);
    logic [31:0] unused_rdata;
    bit slverr;
    transfer(1, addr, data, 4'hF, unused_rdata, slverr);
    if (slverr) bbl_tb_pkg::fail($sformatf("APB write to %h answered with pslverr", addr));
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [31:0] data);
    bit slverr;
    transfer(0, addr, '0, 4'h0, data, slverr);
    if (slverr) bbl_tb_pkg::fail($sformatf("APB read of %h answered with pslverr", addr));
  endtask

endmodule
