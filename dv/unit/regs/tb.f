+incdir+rtl/include
rtl/llc/bbl_class_counters.v
rtl/llc/bbl_regs.v
dv/sva/bbl_sva_reset.sv
dv/sva/bbl_regs_sva.sv
dv/unit/regs/tb_regs.sv
