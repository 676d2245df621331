+incdir+rtl
rtl/ery_pkg.sv
rtl/ery_sweep.sv
dv/unit/sweep/tb_sweep.sv
