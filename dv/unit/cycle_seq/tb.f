+incdir+rtl
rtl/ery_pkg.sv
rtl/ery_cycle_seq.sv
dv/unit/cycle_seq/tb_cycle_seq.sv
