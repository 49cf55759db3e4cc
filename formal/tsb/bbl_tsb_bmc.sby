# Bounded check (smtbmc, yices) of the proof's properties at 32 entries, four
# lines and a 4-bit count, without the proof helpers. Depth 12 (steps 0 to 11)
# passed in 5.4 minutes (4.2 minutes of process time) on a shared machine, and
# in 50 s (35 s of solver time) with walk passes on a quiet one.
# Deeper runs were not timed, so 12 is below what 15 minutes on one core allow.

[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang -I. bbl_ram_1r1w.v bbl_tsb_age.v bbl_tsb_sink.v bbl_tsb.v bbl_tsb_formal.sv --top bbl_tsb_formal -G ENTRIES=32 -G IDX_W=5 -G HELPERS=0
prep -top bbl_tsb_formal
flatten
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/include/bbl_defs.vh
../../rtl/common/bbl_ram_1r1w.v
../../rtl/slice/bbl_tsb_age.v
../../rtl/slice/bbl_tsb_sink.v
../../rtl/slice/bbl_tsb.v
bbl_tsb_formal.sv
