+incdir+rtl/include
+define+BBL_ASAP7_MACROS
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
rtl/slice/bbl_arbiter.v
rtl/slice/bbl_ingress_class.v
rtl/slice/bbl_ingress.v
rtl/slice/bbl_tag_array.v
rtl/slice/bbl_dir_array.v
rtl/slice/bbl_victim_select.v
rtl/slice/bbl_maint_pick.v
rtl/slice/bbl_dir_way_choice.v
rtl/slice/bbl_dir_set_hazard.v
rtl/slice/bbl_protocol.v
rtl/slice/bbl_dir_pipe.v
rtl/slice/bbl_tsb_age.v
rtl/slice/bbl_tsb_sink.v
rtl/slice/bbl_tsb.v
rtl/slice/bbl_fwd_engine.v
rtl/slice/bbl_data_array.v
rtl/slice/bbl_amo_alu.v
rtl/slice/bbl_rsp_links.v
rtl/slice/bbl_datapath.v
rtl/slice/bbl_scrub.v
rtl/slice/bbl_read_tracker.v
rtl/slice/bbl_wb_buffer.v
rtl/slice/bbl_mem_unit.v
rtl/slice/bbl_maint_walk.v
rtl/slice/bbl_slice.v
dv/sva/bbl_sva_reset.sv
dv/sva/bbl_fifo_sva.sv
dv/sva/bbl_ram_fifo_sva.sv
dv/sva/bbl_credit_tx_sva.sv
dv/sva/bbl_credit_rx_sva.sv
dv/sva/bbl_ingress_sva.sv
dv/sva/bbl_dir_pipe_sva.sv
dv/sva/bbl_scrub_sva.sv
dv/sva/bbl_inject_sva.sv
dv/sva/bbl_tsb_sva.sv
dv/sva/bbl_maint_walk_sva.sv
dv/sva/bbl_fwd_engine_sva.sv
dv/sva/bbl_mem_unit_sva.sv
dv/sva/bbl_datapath_sva.sv
dv/sva/bbl_rsp_links_sva.sv
dv/unit/common/fakeram7_2048x39.sv
dv/unit/common/fakeregfile_128x64.sv
dv/unit/common/fakeregfile_64x64.sv
dv/unit/common/fakeregfile_32x46.sv
dv/unit/slice/slice_axi_mem.sv
dv/unit/slice/tb_slice.sv
