[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL --top ery_peer_link ery_crc_pkg.sv ery_pkg.sv ery_safety_rx.sv ery_safety_tx.sv ery_safety_state.sv ery_peer_link.sv ery_peer_link_props.sv
prep -top ery_peer_link

[files]
rtl/ery_assert.svh
rtl/lib/ery_crc_pkg.sv
rtl/ery_pkg.sv
rtl/ery_safety_rx.sv
rtl/ery_safety_tx.sv
rtl/ery_safety_state.sv
rtl/ery_peer_link.sv
dv/formal/ery_peer_link_props.sv
