-f rtl/ery_lib.f
-f rtl/ery_sram_models.f
dv/unit/lib_fifo/tb_lib_fifo.sv
