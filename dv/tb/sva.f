dv/sva/bbl_sva_reset.sv
dv/sva/bbl_fifo_sva.sv
dv/sva/bbl_ram_fifo_sva.sv
dv/sva/bbl_credit_tx_sva.sv
dv/sva/bbl_credit_rx_sva.sv
dv/sva/bbl_ingress_sva.sv
dv/sva/bbl_dir_pipe_sva.sv
dv/sva/bbl_scrub_sva.sv
dv/sva/bbl_inject_sva.sv
dv/sva/bbl_tsb_sva.sv
dv/sva/bbl_maint_walk_sva.sv
dv/sva/bbl_fwd_engine_sva.sv
dv/sva/bbl_mem_unit_sva.sv
dv/sva/bbl_datapath_sva.sv
dv/sva/bbl_rsp_links_sva.sv
dv/sva/bbl_regs_sva.sv
dv/sva/bbl_mesi_tu_skid_sva.sv
dv/sva/bbl_mesi_tu_sva.sv
dv/sva/bbl_acc_array_sva.sv
dv/sva/bbl_acc_cache_sva.sv
dv/sva/bbl_acc_mshr_sva.sv
dv/sva/bbl_acc_wcb_sva.sv
dv/sva/bbl_acc_dpq_sva.sv
dv/sva/bbl_acc_fwd_sva.sv
dv/sva/bbl_acc_epoch_sva.sv
dv/sva/bbl_acc_issue_sva.sv
dv/sva/bbl_acc_lookup_sva.sv
dv/sva/bbl_acc_wb_sva.sv
dv/sva/bbl_acc_rspq_sva.sv
dv/sva/bbl_acc_reqq_sva.sv
dv/sva/bbl_acc_fwdq_sva.sv
dv/sva/bbl_acc_flush_sva.sv
