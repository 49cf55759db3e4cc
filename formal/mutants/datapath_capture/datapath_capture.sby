# Data path read capture
#
# Mutant M84 loads the S5 index and line address in every cycle without a
# write, not only in a cycle that reads a bank. The two registers are read
# only by the error log and the scrub request, and only for a word that S5
# counts as read, so a bank was read in S4 in the cycle before. This proof
# shows by k-induction from reset that at every such read both registers hold
# the fields of that S4 read, as the product's registers do, so the data path
# is equivalent at its ports. scripts/mutants.sh runs it on the mutant's copy.
# It runs on two sets of two ways, because the capture does not depend on the
# size of the array, and in the builds with and without atomics.

[tasks]
amo1
amo0

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
amo1: read_slang -I. bbl_fifo.v bbl_credit_tx.v bbl_credit_rx.v bbl_ram_1rw.v bbl_ram_1r1w.v bbl_ram_fifo.v bbl_secded_enc.v bbl_secded_syndrome.v bbl_secded_correct.v bbl_secded_dec.v bbl_data_array.v bbl_amo_alu.v bbl_rsp_links.v bbl_datapath.v datapath_capture_formal.sv --top datapath_capture_formal
amo0: read_slang -I. bbl_fifo.v bbl_credit_tx.v bbl_credit_rx.v bbl_ram_1rw.v bbl_ram_1r1w.v bbl_ram_fifo.v bbl_secded_enc.v bbl_secded_syndrome.v bbl_secded_correct.v bbl_secded_dec.v bbl_data_array.v bbl_amo_alu.v bbl_rsp_links.v bbl_datapath.v datapath_capture_formal.sv --top datapath_capture_formal -G AMO_EN=0
prep -top datapath_capture_formal
flatten
setundef -anyseq

[files]
../../../rtl/include/bbl_defs.vh
../../../rtl/common/bbl_fifo.v
../../../rtl/common/bbl_credit_tx.v
../../../rtl/common/bbl_credit_rx.v
../../../rtl/common/bbl_ram_1rw.v
../../../rtl/common/bbl_ram_1r1w.v
../../../rtl/common/bbl_ram_fifo.v
../../../rtl/common/bbl_secded_enc.v
../../../rtl/common/bbl_secded_syndrome.v
../../../rtl/common/bbl_secded_correct.v
../../../rtl/common/bbl_secded_dec.v
../../../rtl/slice/bbl_data_array.v
../../../rtl/slice/bbl_amo_alu.v
../../../rtl/slice/bbl_rsp_links.v
../../../rtl/slice/bbl_datapath.v
datapath_capture_formal.sv
