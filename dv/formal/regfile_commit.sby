[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL --top ery_regfile_commit ery_ecc_pkg.sv ery_crc_pkg.sv ery_pkg.sv ery_regfile_commit.sv ery_regfile_commit_props.sv
prep -top ery_regfile_commit

[files]
rtl/ery_assert.svh
rtl/lib/ery_ecc_pkg.sv
rtl/lib/ery_crc_pkg.sv
rtl/ery_pkg.sv
rtl/ery_regfile_commit.sv
dv/formal/ery_regfile_commit_props.sv
