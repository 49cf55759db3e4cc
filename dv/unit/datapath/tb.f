+incdir+rtl/include
rtl/common/bbl_fifo.v
rtl/common/bbl_credit_tx.v
rtl/common/bbl_credit_rx.v
rtl/common/bbl_ram_1rw.v
rtl/common/bbl_ram_1r1w.v
rtl/common/bbl_ram_fifo.v
rtl/common/bbl_secded_enc.v
rtl/common/bbl_secded_syndrome.v
rtl/common/bbl_secded_correct.v
rtl/common/bbl_secded_dec.v
rtl/slice/bbl_data_array.v
rtl/slice/bbl_amo_alu.v
rtl/slice/bbl_rsp_links.v
rtl/slice/bbl_datapath.v
dv/sva/bbl_sva_reset.sv
dv/sva/bbl_fifo_sva.sv
dv/sva/bbl_ram_fifo_sva.sv
dv/sva/bbl_credit_tx_sva.sv
dv/sva/bbl_credit_rx_sva.sv
dv/sva/bbl_rsp_links_sva.sv
dv/sva/bbl_datapath_sva.sv
dv/sva/bbl_inject_sva.sv
dv/unit/datapath/tb_datapath.sv
