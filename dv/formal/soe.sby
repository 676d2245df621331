[options]
mode bmc
depth 8

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top ery_soe ery_ecc_pkg.sv ery_pkg.sv ery_ram_sp_model.sv ery_ram_yield.sv ery_soe.sv ery_soe_props.sv
prep -top ery_soe

[files]
rtl/ery_assert.svh
rtl/lib/ery_ecc_pkg.sv
rtl/ery_pkg.sv
rtl/ery_soe.sv
dv/formal/ery_ram_sp_model.sv
rtl/lib/ery_ram_yield.sv
dv/formal/ery_soe_props.sv
