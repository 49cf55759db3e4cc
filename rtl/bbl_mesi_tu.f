+incdir+rtl/include
rtl/common/bbl_fifo.v
rtl/common/bbl_credit_tx.v
rtl/common/bbl_credit_rx.v
rtl/common/bbl_ram_1r1w.v
rtl/agent/bbl_mesi_tu_skid.v
rtl/agent/bbl_mesi_tu_mshr.v
rtl/agent/bbl_mesi_tu_fwd.v
rtl/agent/bbl_mesi_tu.v
