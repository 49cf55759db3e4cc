+incdir+rtl/include
rtl/common/bbl_fifo.v
rtl/common/bbl_credit_tx.v
rtl/common/bbl_credit_rx.v
rtl/common/bbl_ram_1r1w.v
rtl/common/bbl_ram_fifo.v
rtl/slice/bbl_fwd_engine.v
dv/sva/bbl_sva_reset.sv
dv/sva/bbl_fifo_sva.sv
dv/sva/bbl_ram_fifo_sva.sv
dv/sva/bbl_credit_tx_sva.sv
dv/sva/bbl_credit_rx_sva.sv
dv/sva/bbl_fwd_engine_sva.sv
dv/unit/fwd_engine/tb_fwd_engine.sv
