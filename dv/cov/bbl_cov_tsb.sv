// TSB occupancy and quota coverage

`ifdef BBL_FCOV
`include "bbl_defs.vh"

module bbl_cov_tsb (
    input logic                    clk,
    input logic                    alloc,
    input logic [`BBL_TSB_IDX_W:0] busy_count,
    input logic [`BBL_QUOTA_W-1:0] held      [0:`BBL_CLASSES-1],
    input logic [`BBL_QUOTA_W-1:0] quota     [0:`BBL_CLASSES-1]
);

  covergroup cg_tsb_quota with function sample (
      int busy, logic cpu_full, logic cu_full, logic acc_full
  );
    cp_busy: coverpoint busy {
      bins empty = {0};
      bins low = {[1 : 8]};
      bins mid = {[9 : 16]};
      bins high = {[17 : 28]};
      bins reserved = {[29 : 32]};
    }
    cp_cpu: coverpoint cpu_full {bins open = {1'b0}; bins reached = {1'b1};}
    cp_cu: coverpoint cu_full {bins open = {1'b0}; bins reached = {1'b1};}
    cp_acc: coverpoint acc_full {bins open = {1'b0}; bins reached = {1'b1};}
    x_busy_cpu: cross cp_busy, cp_cpu;
    x_busy_cu: cross cp_busy, cp_cu;
    x_busy_acc: cross cp_busy, cp_acc;
  endgroup

  cg_tsb_quota quota_cov = new();

  // Sample the occupancy that each new entry finds
  always @(posedge clk) begin
    if (alloc) begin
      quota_cov.sample(int'(busy_count), held[`BBL_CLASS_CPU] >= quota[`BBL_CLASS_CPU],
                       held[`BBL_CLASS_CU] >= quota[`BBL_CLASS_CU],
                       held[`BBL_CLASS_ACC] >= quota[`BBL_CLASS_ACC]);
    end
  end

endmodule
`endif
