-f rtl/ery_sim.f
+incdir+rtl
+incdir+dv/pair
dv/pair/tb.vlt
dv/top/ery_tb_pkg.sv
dv/pair/ery_pb_pkg.sv
dv/top/ery_tb_peer_pkg.sv
dv/top/ery_tb_apb_bfm.sv
dv/pair/ery_pb_link.sv
dv/pair/ery_pb_chan.sv
dv/pair/ery_pb_om.sv
dv/pair/ery_pb_model.sv
dv/pair/ery_pb_peer.sv
dv/pair/tb_pair.sv
