-f rtl/ery_lib.f
-f rtl/ery_sram_models.f
rtl/ery_pkg.sv
rtl/ery_chan_tx.sv
rtl/ery_chan_rx.sv
rtl/ery_health_chan.sv
rtl/ery_health.sv
rtl/ery_resync_buffer.sv
rtl/ery_resync_regs.sv
rtl/ery_resync_intake.sv
rtl/ery_resync_link.sv
rtl/ery_resync_queue.sv
rtl/ery_resync.sv
dv/unit/resync/tb_resync.sv
