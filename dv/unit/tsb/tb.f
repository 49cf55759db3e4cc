+incdir+rtl/include
rtl/common/bbl_ram_1r1w.v
rtl/slice/bbl_tsb_age.v
rtl/slice/bbl_tsb_sink.v
rtl/slice/bbl_tsb.v
dv/sva/bbl_sva_reset.sv
dv/sva/bbl_tsb_sva.sv
dv/unit/tsb/tb_tsb.sv
