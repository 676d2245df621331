+incdir+rtl
+incdir+dv/unit/common
-f rtl/ery_lib.f
-f rtl/ery_sram_models.f
rtl/ery_pkg.sv
rtl/ery_proof_track.sv
dv/unit/proof_track/tb_proof_track.sv
