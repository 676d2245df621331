[options]
mode bmc
depth 20

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top ery_regfile ery_ecc_pkg.sv ery_crc_pkg.sv ery_pkg.sv ery_ram_sp_model.sv ery_ram_yield.sv ery_regfile_walk.sv ery_regfile_commit.sv ery_regfile_regs.sv ery_regfile_cfg.sv ery_regfile.sv ery_regfile_cfg_props.sv
prep -top ery_regfile

[files]
rtl/ery_assert.svh
rtl/lib/ery_ecc_pkg.sv
rtl/lib/ery_crc_pkg.sv
rtl/ery_pkg.sv
dv/formal/ery_ram_sp_model.sv
rtl/lib/ery_ram_yield.sv
rtl/ery_regfile_walk.sv
rtl/ery_regfile_commit.sv
rtl/ery_regfile_regs.sv
rtl/ery_regfile_cfg.sv
rtl/ery_regfile.sv
dv/formal/ery_regfile_cfg_props.sv
