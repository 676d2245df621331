[options]
mode bmc
depth 24

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top ery_resync ery_ecc_pkg.sv ery_crc_pkg.sv ery_pkg.sv ery_crc64_model.sv ery_ram_sp_model.sv ery_ram_1r1w_model.sv ery_ram_yield.sv ery_resync_buffer.sv ery_resync_intake.sv ery_resync_regs.sv ery_resync_link.sv ery_resync_queue.sv ery_resync.sv ery_resync_props.sv
prep -top ery_resync

[files]
rtl/ery_assert.svh
rtl/lib/ery_ecc_pkg.sv
rtl/lib/ery_crc_pkg.sv
rtl/ery_pkg.sv
dv/formal/ery_crc64_model.sv
dv/formal/ery_ram_sp_model.sv
dv/formal/ery_ram_1r1w_model.sv
rtl/lib/ery_ram_yield.sv
rtl/ery_resync_buffer.sv
rtl/ery_resync_intake.sv
rtl/ery_resync_regs.sv
rtl/ery_resync_link.sv
rtl/ery_resync_queue.sv
rtl/ery_resync.sv
dv/formal/ery_resync_props.sv
