+incdir+rtl
rtl/ery_pkg.sv
rtl/ery_health_chan.sv
rtl/ery_health.sv
rtl/ery_dup_cmp.sv
dv/unit/health/tb_health.sv
