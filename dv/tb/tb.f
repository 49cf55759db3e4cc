+incdir+rtl/include
+incdir+dv/tb
-f rtl/bbl_llc.f
-f rtl/bbl_mesi_tu.f
-f rtl/bbl_acc_cache.f
-f dv/tb/macros.f
-f dv/tb/sva.f
dv/tb/bbl_tb_pkg.sv
dv/tb/bbl_ref_model.sv
dv/tb/bbl_tb_link.sv
dv/tb/bbl_noc_model.sv
dv/tb/bbl_axi_mem.sv
dv/tb/bbl_apb_master.sv
dv/tb/bbl_cu_bfm.sv
dv/tb/bbl_l2_bfm.sv
dv/tb/bbl_acc_driver.sv
dv/tb/tb_sys.sv
-f dv/cov/cov.f
