+incdir+rtl/include
+define+BBL_ASAP7_MACROS
rtl/common/bbl_fifo.v
rtl/common/bbl_credit_tx.v
rtl/common/bbl_credit_rx.v
rtl/common/bbl_ram_1rw.v
rtl/common/bbl_ram_1r1w.v
rtl/common/bbl_ram_2r1w.v
rtl/common/bbl_ram_fifo.v
rtl/common/bbl_secded_enc.v
rtl/common/bbl_secded_syndrome.v
rtl/common/bbl_secded_correct.v
rtl/common/bbl_secded_dec.v
dv/sva/bbl_sva_reset.sv
dv/sva/bbl_fifo_sva.sv
dv/sva/bbl_ram_fifo_sva.sv
dv/sva/bbl_credit_tx_sva.sv
dv/sva/bbl_credit_rx_sva.sv
dv/unit/common/fakeram7_2048x39.sv
dv/unit/common/fakeregfile_32x46.sv
dv/unit/common/fakeregfile_64x64.sv
dv/unit/common/fakeregfile_128x64.sv
dv/unit/common/secded_check.sv
dv/unit/common/ram_1rw_check.sv
dv/unit/common/ram_1r1w_check.sv
dv/unit/common/ram_2r1w_check.sv
dv/unit/common/ram_fifo_check.sv
dv/unit/common/tb_common.sv
