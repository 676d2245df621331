+incdir+rtl
-f rtl/ery_lib.f
rtl/ery_pkg.sv
rtl/ery_chan_tx.sv
dv/unit/chan_tx/tb_chan_tx.sv
