+incdir+rtl/include
+incdir+dv/unit/mesi_tu
+define+BBL_ASAP7_MACROS
rtl/common/bbl_fifo.v
rtl/common/bbl_credit_tx.v
rtl/common/bbl_credit_rx.v
rtl/common/bbl_ram_1r1w.v
rtl/agent/bbl_mesi_tu_skid.v
rtl/agent/bbl_mesi_tu_mshr.v
rtl/agent/bbl_mesi_tu_fwd.v
rtl/agent/bbl_mesi_tu.v
dv/sva/bbl_sva_reset.sv
dv/sva/bbl_fifo_sva.sv
dv/sva/bbl_credit_tx_sva.sv
dv/sva/bbl_credit_rx_sva.sv
dv/sva/bbl_mesi_tu_skid_sva.sv
dv/sva/bbl_mesi_tu_sva.sv
dv/cov/bbl_cov_mesi_l2.sv
dv/cov/bbl_cov_mesi_fwd.sv
dv/cov/bbl_cov_bind.sv
dv/unit/common/fakeregfile_32x46.sv
dv/unit/mesi_tu/tb_mesi_tu_pkg.sv
dv/unit/mesi_tu/tb_mesi_l2.sv
dv/unit/mesi_tu/tb_mesi_home.sv
dv/unit/mesi_tu/tb_mesi_tu.sv
