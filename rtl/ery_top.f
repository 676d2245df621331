+incdir+rtl
rtl/lib/ery_ecc_pkg.sv
rtl/lib/ery_crc_pkg.sv
rtl/ery_pkg.sv
rtl/lib/ery_sync_bit.sv
rtl/lib/ery_sync_bit_free.sv
rtl/lib/ery_rst_sync.sv
rtl/lib/ery_clk_gate.sv
rtl/lib/ery_async_fifo.sv
rtl/lib/ery_crc32c.sv
rtl/lib/ery_crc64.sv
rtl/lib/ery_sram_1p_tile.sv
rtl/lib/ery_sram_2p_tile.sv
rtl/lib/ery_sram_1p_block.sv
rtl/lib/ery_sram_2p_block.sv
rtl/lib/ery_ram_sp_array.sv
rtl/lib/ery_ram_2p_array.sv
rtl/lib/ery_ram_sp.sv
rtl/lib/ery_ram_1r1w.sv
rtl/lib/ery_ram_yield.sv
rtl/ery_agreed_store.sv
rtl/ery_analog_sel.sv
rtl/ery_chan_rx.sv
rtl/ery_chan_tx.sv
rtl/ery_compare.sv
rtl/ery_cycle_seq.sv
rtl/ery_dup_cmp.sv
rtl/ery_health.sv
rtl/ery_health_chan.sv
rtl/ery_image_store.sv
rtl/ery_out_readback.sv
rtl/ery_out_events.sv
rtl/ery_out_pulse.sv
rtl/ery_out_ctrl.sv
rtl/ery_regfile.sv
rtl/ery_regfile_cfg.sv
rtl/ery_regfile_walk.sv
rtl/ery_regfile_commit.sv
rtl/ery_regfile_regs.sv
rtl/ery_safe_state.sv
rtl/ery_sweep.sv
rtl/ery_voter.sv
rtl/ery_xcheck.sv
rtl/ery_resync_buffer.sv
rtl/ery_resync_regs.sv
rtl/ery_resync_intake.sv
rtl/ery_resync_link.sv
rtl/ery_resync_queue.sv
rtl/ery_resync.sv
rtl/ery_diag_sched.sv
rtl/ery_cfg_crc.sv
rtl/ery_loopback.sv
rtl/ery_march.sv
rtl/ery_selftest_table.sv
rtl/ery_selftest.sv
rtl/ery_soe.sv
rtl/ery_proof_track.sv
rtl/ery_safety_rx.sv
rtl/ery_safety_tx.sv
rtl/ery_safety_state.sv
rtl/ery_peer_link.sv
rtl/ery_pair_role.sv
rtl/ery_pair_track.sv
rtl/ery_pair_regs.sv
rtl/ery_pair_ctrl.sv
rtl/ery_trivium.sv
rtl/ery_tap.sv
rtl/ery_dap_bridge.sv
rtl/ery_diag_port.sv
rtl/ery_top.sv
