+incdir+rtl/include
+incdir+dv/unit/acc_cache
+define+BBL_ASAP7_MACROS
dv/unit/common/fakeregfile_32x46.sv
dv/unit/common/fakeregfile_64x64.sv
dv/unit/common/fakeregfile_128x64.sv
rtl/common/bbl_fifo.v
rtl/common/bbl_ram_fifo.v
rtl/common/bbl_credit_tx.v
rtl/common/bbl_credit_rx.v
rtl/common/bbl_send_stage.v
rtl/common/bbl_ram_1r1w.v
rtl/common/bbl_ram_2r1w.v
rtl/agent/bbl_acc_regs.v
rtl/agent/bbl_acc_alu.v
rtl/agent/bbl_acc_epoch.v
rtl/agent/bbl_acc_dpq.v
rtl/agent/bbl_acc_issue.v
rtl/agent/bbl_acc_array.v
rtl/agent/bbl_acc_match.v
rtl/agent/bbl_acc_snoop.v
rtl/agent/bbl_acc_access.v
rtl/agent/bbl_acc_line.v
rtl/agent/bbl_acc_reply.v
rtl/agent/bbl_acc_lookup.v
rtl/agent/bbl_acc_finish.v
rtl/agent/bbl_acc_mshr.v
rtl/agent/bbl_acc_wcb.v
rtl/agent/bbl_acc_wb.v
rtl/agent/bbl_acc_fwd.v
rtl/agent/bbl_acc_rspq.v
rtl/agent/bbl_acc_reqq.v
rtl/agent/bbl_acc_fwdq.v
rtl/agent/bbl_acc_flush.v
rtl/agent/bbl_acc_cache.v
dv/sva/bbl_sva_reset.sv
dv/sva/bbl_fifo_sva.sv
dv/sva/bbl_ram_fifo_sva.sv
dv/sva/bbl_credit_tx_sva.sv
dv/sva/bbl_credit_rx_sva.sv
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
dv/cov/bbl_cov_acc_op.sv
dv/cov/bbl_cov_acc_wcb.sv
dv/cov/bbl_cov_acc_escalation.sv
dv/cov/bbl_cov_acc_predict.sv
dv/cov/bbl_cov_bind.sv
dv/unit/acc_cache/tb_acc_cache.sv
