+incdir+rtl/include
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
