# Unbounded proof (abc pdr) at four entries, four lines and a 4-bit count

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I. bbl_ram_1r1w.v bbl_tsb_age.v bbl_tsb_sink.v bbl_tsb.v bbl_tsb_formal.sv --top bbl_tsb_formal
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
