[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top ery_dup_cmp ery_pkg.sv ery_dup_cmp.sv ery_dup_cmp_props.sv
prep -top ery_dup_cmp

[files]
rtl/ery_assert.svh
rtl/ery_pkg.sv
rtl/ery_dup_cmp.sv
dv/formal/ery_dup_cmp_props.sv
