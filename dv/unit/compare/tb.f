+incdir+rtl
rtl/ery_pkg.sv
rtl/ery_compare.sv
dv/unit/compare/tb_compare.sv
