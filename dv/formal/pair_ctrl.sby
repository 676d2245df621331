[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top ery_pair_role ery_pkg.sv ery_pair_role.sv ery_pair_ctrl_props.sv
prep -top ery_pair_role

[files]
rtl/ery_assert.svh
rtl/ery_pkg.sv
rtl/ery_pair_role.sv
dv/formal/ery_pair_ctrl_props.sv
