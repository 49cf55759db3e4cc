// Accelerator write-coalescing buffer coverage

`ifdef BBL_FCOV
module bbl_cov_acc_wcb #(
    parameter ENTRIES = 8
) (
    input logic               clk,
    input logic               store,
    input logic               alloc,
    input logic [ENTRIES-1:0] busy
);

  covergroup cg_acc_wcb with function sample (int used, logic new_entry);
    cp_used: coverpoint used {
      bins empty = {0};
      bins one = {1};
      bins few = {[2 : 4]};
      bins many = {[5 : ENTRIES - 1]};
      bins full = {ENTRIES};
    }
    cp_store: coverpoint new_entry {bins coalesce = {1'b0}; bins allocate = {1'b1};}
    x_used_store: cross cp_used, cp_store;
  endgroup

  cg_acc_wcb wcb_cov = new();

  // Sample the occupancy that each store finds
  always @(posedge clk) begin
    if (store) wcb_cov.sample($countones(busy), alloc);
  end

endmodule
`endif
