# Accelerator cache replacement bits
#
# Mutant M27 resets the replacement bits to ones. The bits feed only the tree
# choice of a victim, and that choice reads the root only when a way of the set
# holds state and a pair bit only when a way of that pair holds state. This
# proof shows by k-induction from reset that every such bit was written since
# reset, so the two reset values give the same victims and the cache is
# equivalent at its ports. scripts/mutants.sh runs it on the mutant's copy.

[tasks]
pred1
pred0

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
pred1: read_slang -I. bbl_fifo.v bbl_ram_fifo.v bbl_credit_tx.v bbl_credit_rx.v bbl_send_stage.v bbl_ram_1r1w.v bbl_ram_2r1w.v bbl_acc_regs.v bbl_acc_alu.v bbl_acc_epoch.v bbl_acc_dpq.v bbl_acc_issue.v bbl_acc_array.v bbl_acc_match.v bbl_acc_snoop.v bbl_acc_access.v bbl_acc_line.v bbl_acc_reply.v bbl_acc_lookup.v bbl_acc_finish.v bbl_acc_mshr.v bbl_acc_wcb.v bbl_acc_wb.v bbl_acc_fwd.v bbl_acc_rspq.v bbl_acc_reqq.v bbl_acc_fwdq.v bbl_acc_flush.v bbl_acc_cache.v acc_plru_formal.sv --top acc_plru_formal
pred0: read_slang -I. bbl_fifo.v bbl_ram_fifo.v bbl_credit_tx.v bbl_credit_rx.v bbl_send_stage.v bbl_ram_1r1w.v bbl_ram_2r1w.v bbl_acc_regs.v bbl_acc_alu.v bbl_acc_epoch.v bbl_acc_dpq.v bbl_acc_issue.v bbl_acc_array.v bbl_acc_match.v bbl_acc_snoop.v bbl_acc_access.v bbl_acc_line.v bbl_acc_reply.v bbl_acc_lookup.v bbl_acc_finish.v bbl_acc_mshr.v bbl_acc_wcb.v bbl_acc_wb.v bbl_acc_fwd.v bbl_acc_rspq.v bbl_acc_reqq.v bbl_acc_fwdq.v bbl_acc_flush.v bbl_acc_cache.v acc_plru_formal.sv --top acc_plru_formal -G PRED_EN=0
prep -top acc_plru_formal
flatten
memory_map t:$mem_v2 t:$mem_v2 r:MEMID=*flop_gen.mem* %i %d
setundef -anyseq

[files]
../../../rtl/include/bbl_defs.vh
../../../rtl/common/bbl_fifo.v
../../../rtl/common/bbl_ram_fifo.v
../../../rtl/common/bbl_credit_tx.v
../../../rtl/common/bbl_credit_rx.v
../../../rtl/common/bbl_send_stage.v
../../../rtl/common/bbl_ram_1r1w.v
../../../rtl/common/bbl_ram_2r1w.v
../../../rtl/agent/bbl_acc_regs.v
../../../rtl/agent/bbl_acc_alu.v
../../../rtl/agent/bbl_acc_epoch.v
../../../rtl/agent/bbl_acc_dpq.v
../../../rtl/agent/bbl_acc_issue.v
../../../rtl/agent/bbl_acc_array.v
../../../rtl/agent/bbl_acc_match.v
../../../rtl/agent/bbl_acc_snoop.v
../../../rtl/agent/bbl_acc_access.v
../../../rtl/agent/bbl_acc_line.v
../../../rtl/agent/bbl_acc_reply.v
../../../rtl/agent/bbl_acc_lookup.v
../../../rtl/agent/bbl_acc_finish.v
../../../rtl/agent/bbl_acc_mshr.v
../../../rtl/agent/bbl_acc_wcb.v
../../../rtl/agent/bbl_acc_wb.v
../../../rtl/agent/bbl_acc_fwd.v
../../../rtl/agent/bbl_acc_rspq.v
../../../rtl/agent/bbl_acc_reqq.v
../../../rtl/agent/bbl_acc_fwdq.v
../../../rtl/agent/bbl_acc_flush.v
../../../rtl/agent/bbl_acc_cache.v
acc_plru_formal.sv
