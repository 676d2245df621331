+incdir+rtl
rtl/lib/ery_ecc_pkg.sv
rtl/lib/ery_crc_pkg.sv
rtl/ery_pkg.sv
rtl/ery_safety_rx.sv
rtl/ery_safety_tx.sv
rtl/ery_safety_state.sv
rtl/ery_peer_link.sv
