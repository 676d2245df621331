[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL --top ery_health ery_pkg.sv ery_health_chan.sv ery_health.sv ery_health_props.sv
prep -top ery_health

[files]
rtl/ery_assert.svh
rtl/ery_pkg.sv
rtl/ery_health_chan.sv
rtl/ery_health.sv
dv/formal/ery_health_props.sv
