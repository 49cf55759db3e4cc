+incdir+rtl/include
+define+BBL_ASAP7_MACROS
rtl/common/bbl_fifo.v
rtl/common/bbl_ram_1r1w.v
rtl/common/bbl_ram_fifo.v
rtl/slice/bbl_read_tracker.v
rtl/slice/bbl_wb_buffer.v
rtl/slice/bbl_mem_unit.v
dv/sva/bbl_sva_reset.sv
dv/sva/bbl_fifo_sva.sv
dv/sva/bbl_ram_fifo_sva.sv
dv/sva/bbl_mem_unit_sva.sv
dv/unit/common/fakeregfile_32x46.sv
dv/unit/mem_unit/bbl_axi_mem_model.sv
dv/unit/mem_unit/tb_mem_unit.sv
