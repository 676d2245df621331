+incdir+rtl
rtl/lib/ery_ecc_pkg.sv
rtl/lib/ery_crc_pkg.sv
rtl/ery_pkg.sv
rtl/lib/ery_crc32c.sv
rtl/ery_chan_rx.sv
dv/unit/chan_rx/tb_chan_rx.sv
