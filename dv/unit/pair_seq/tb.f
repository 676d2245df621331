+incdir+rtl
+incdir+dv/unit/common
-f rtl/ery_lib.f
-f rtl/ery_sram_models.f
rtl/ery_pkg.sv
rtl/ery_safety_rx.sv
rtl/ery_safety_tx.sv
rtl/ery_safety_state.sv
rtl/ery_pair_role.sv
rtl/ery_pair_track.sv
rtl/ery_pair_regs.sv
rtl/ery_pair_ctrl.sv
rtl/ery_cycle_seq.sv
dv/unit/pair_seq/pair_seq_run.sv
dv/unit/pair_seq/tb_pair_seq.sv
