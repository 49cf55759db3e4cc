# Scrub operation index
#
# Mutant M59 gives the scrub's own operation TSB index 31 instead of 0. This
# proof builds two copies of the scrub queue, ingress and directory pipeline,
# connected as in bbl_slice: one as the tree has it, and one whose scrub
# operations carry a free index in every cycle. Every other input is shared,
# which stands for the rest of the slice. equiv_make asserts that every
# like-named wire is equal in both copies, except those in
# scrub_tsb.blacklist, which carry an operation's index or depend on it only
# for a scrub. In their place the core compares the operations in the pipeline
# and the replay queue with the index of a scrub operation cleared, and the
# payload, operand and retire indexes while their enables are set, because the
# TSB reads them only then. The read data of the tag, directory, header and
# payload RAMs are inputs shared by both copies. This is sound because the
# enables, addresses and write inputs of these RAMs are asserted equal. Both
# copies start from one reset, with the flops that have no reset at zero, and
# k-induction proves every assertion, so the slice ports see the same values
# with either index. It runs in the default build, the build of the row.
# scripts/mutants.sh runs it on the mutant's copy.

[tasks]
default

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
default: read_slang -I. bbl_fifo.v bbl_ram_fifo.v bbl_ram_1r1w.v bbl_credit_rx.v bbl_secded_enc.v bbl_secded_syndrome.v bbl_secded_correct.v bbl_secded_dec.v bbl_ingress.v bbl_ingress_class.v bbl_arbiter.v bbl_dir_pipe.v bbl_dir_set_hazard.v bbl_tag_array.v bbl_dir_array.v bbl_dir_way_choice.v bbl_victim_select.v bbl_maint_pick.v bbl_protocol.v bbl_scrub.v scrub_tsb_core.sv --top scrub_tsb_core -G FREE_TSB=0
rename scrub_tsb_core gold
default: read_slang -I. bbl_fifo.v bbl_ram_fifo.v bbl_ram_1r1w.v bbl_credit_rx.v bbl_secded_enc.v bbl_secded_syndrome.v bbl_secded_correct.v bbl_secded_dec.v bbl_ingress.v bbl_ingress_class.v bbl_arbiter.v bbl_dir_pipe.v bbl_dir_set_hazard.v bbl_tag_array.v bbl_dir_array.v bbl_dir_way_choice.v bbl_victim_select.v bbl_maint_pick.v bbl_protocol.v bbl_scrub.v scrub_tsb_core.sv --top scrub_tsb_core -G FREE_TSB=1
rename scrub_tsb_core gate
proc
opt_clean
setattr -set keep 1 w:ingress.payload_ram.* w:ingress.header_ram.* w:dir_pipe.tag_array.tag_ram.* w:dir_pipe.dir_array.dir_ram.*
expose -input w:ingress.payload_ram.flop_gen.rd_data_reg w:ingress.header_ram.flop_gen.rd_data_reg w:dir_pipe.tag_array.tag_ram.flop_gen.rd_data_reg w:dir_pipe.dir_array.dir_ram.flop_gen.rd_data_reg
opt_clean
memory -nomap
opt_mem
opt_clean
memory_map
opt -keepdc -fast
equiv_make -make_assert -blacklist scrub_tsb.blacklist gold gate equiv
hierarchy -top equiv
async2sync
sim -clock clk -reset rst_reg -n 1 -w equiv
setundef -zero -init

[files]
../../../rtl/include/bbl_defs.vh
../../../rtl/common/bbl_fifo.v
../../../rtl/common/bbl_ram_fifo.v
../../../rtl/common/bbl_ram_1r1w.v
../../../rtl/common/bbl_credit_rx.v
../../../rtl/common/bbl_secded_enc.v
../../../rtl/common/bbl_secded_syndrome.v
../../../rtl/common/bbl_secded_correct.v
../../../rtl/common/bbl_secded_dec.v
../../../rtl/slice/bbl_ingress.v
../../../rtl/slice/bbl_ingress_class.v
../../../rtl/slice/bbl_arbiter.v
../../../rtl/slice/bbl_dir_pipe.v
../../../rtl/slice/bbl_dir_set_hazard.v
../../../rtl/slice/bbl_tag_array.v
../../../rtl/slice/bbl_dir_array.v
../../../rtl/slice/bbl_dir_way_choice.v
../../../rtl/slice/bbl_victim_select.v
../../../rtl/slice/bbl_maint_pick.v
../../../rtl/slice/bbl_protocol.v
../../../rtl/slice/bbl_scrub.v
scrub_tsb_core.sv
scrub_tsb.blacklist
