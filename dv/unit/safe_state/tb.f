+incdir+rtl
rtl/ery_pkg.sv
rtl/ery_safe_state.sv
dv/unit/safe_state/tb_safe_state.sv
