+incdir+rtl
-f rtl/ery_lib.f
rtl/ery_pkg.sv
rtl/ery_health_chan.sv
rtl/ery_health.sv
rtl/ery_voter.sv
rtl/ery_dup_cmp.sv
rtl/ery_selftest_table.sv
rtl/ery_selftest.sv
dv/unit/selftest/tb.vlt
dv/unit/selftest/tb_selftest.sv
