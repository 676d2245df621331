[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL --top ery_safe_state ery_pkg.sv ery_safe_state.sv ery_safe_state_props.sv
prep -top ery_safe_state

[files]
rtl/ery_assert.svh
rtl/ery_pkg.sv
rtl/ery_safe_state.sv
dv/formal/ery_safe_state_props.sv
