-f rtl/ery_sim.f
+incdir+rtl
+incdir+dv/top
dv/top/tb.vlt
dv/top/ery_tb_pkg.sv
dv/top/ery_tb_peer_pkg.sv
dv/top/ery_tb_chan_bfm.sv
dv/top/ery_tb_om_bfm.sv
dv/top/ery_tb_apb_bfm.sv
dv/top/ery_tb_port_bfm.sv
dv/top/ery_tb_model.sv
dv/top/ery_tb_trivium.sv
dv/top/ery_tb_records_model.sv
dv/top/ery_tb_cover.sv
dv/top/ery_tb_peer_bfm.sv
dv/top/ery_tb_peer_model.sv
dv/top/tb_top.sv
