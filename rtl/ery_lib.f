+incdir+rtl
rtl/lib/ery_ecc_pkg.sv
rtl/lib/ery_crc_pkg.sv
rtl/lib/ery_sync_bit.sv
rtl/lib/ery_sync_bit_free.sv
rtl/lib/ery_rst_sync.sv
rtl/lib/ery_clk_gate.sv
rtl/lib/ery_async_fifo.sv
rtl/lib/ery_crc32c.sv
rtl/lib/ery_crc64.sv
rtl/lib/ery_sram_1p_tile.sv
rtl/lib/ery_sram_2p_tile.sv
rtl/lib/ery_sram_1p_block.sv
rtl/lib/ery_sram_2p_block.sv
rtl/lib/ery_ram_sp_array.sv
rtl/lib/ery_ram_2p_array.sv
rtl/lib/ery_ram_sp.sv
rtl/lib/ery_ram_1r1w.sv
rtl/lib/ery_ram_yield.sv
