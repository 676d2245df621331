+incdir+rtl
rtl/ery_pkg.sv
rtl/ery_voter.sv
rtl/ery_dup_cmp.sv
dv/unit/voter/tb_voter.sv
