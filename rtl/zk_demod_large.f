rtl/pkg/zk_build_large_pkg.sv
rtl/pkg/zk_pkg.sv
rtl/pkg/zk_regs_pkg.sv
rtl/common/zk_spram.sv
rtl/common/zk_cg.sv
rtl/common/zk_idle_cg.sv
rtl/regs/zk_regs_counters.sv
rtl/regs/zk_regs_capture.sv
rtl/regs/zk_regs.sv
rtl/tdi/zk_tdi_pkg.sv
rtl/tdi/zk_tdi_table.sv
rtl/tdi/zk_tdi_config.sv
rtl/tdi/zk_tdi.sv
rtl/ts/zk_ts_queue.sv
rtl/ts/zk_ts_timer.sv
rtl/ts/zk_ts_slot_map.sv
rtl/ts/zk_ts_sender.sv
rtl/ts/zk_ts.sv
rtl/fft/zk_fft_pkg.sv
rtl/fft/zk_fft_twiddle_rom.sv
rtl/fft/zk_fft_twiddle.sv
rtl/fft/zk_fft_butterfly.sv
rtl/fft/zk_fft_order.sv
rtl/fft/zk_fft_engine.sv
rtl/fft/zk_fft_collect.sv
rtl/fft/zk_fft_readout.sv
rtl/fft/zk_fft.sv
rtl/vit/zk_vit_pkg.sv
rtl/vit/zk_vit_ring.sv
rtl/vit/zk_vit_acs.sv
rtl/vit/zk_vit_trace.sv
rtl/vit/zk_vit_out.sv
rtl/vit/zk_vit.sv
rtl/rs/zk_rs_pkg.sv
rtl/rs/zk_rs_deint.sv
rtl/rs/zk_rs_descramble.sv
rtl/rs/zk_rs_syndrome.sv
rtl/rs/zk_rs_bm.sv
rtl/rs/zk_rs_chien.sv
rtl/rs/zk_rs_forney.sv
rtl/rs/zk_rs_pktbuf.sv
rtl/rs/zk_rs.sv
rtl/sync/zk_sync_pkg.sv
rtl/sync/zk_sync_nco.sv
rtl/sync/zk_sync_farrow.sv
rtl/sync/zk_sync_corr.sv
rtl/sync/zk_sync_impulse.sv
rtl/sync/zk_sync_search.sv
rtl/sync/zk_sync_cordic.sv
rtl/sync/zk_sync_loops.sv
rtl/sync/zk_sync_window.sv
rtl/sync/zk_sync.sv
rtl/chest/zk_chest_pkg.sv
rtl/chest/zk_chest_rom_pkg.sv
rtl/chest/zk_chest_equalize.sv
rtl/chest/zk_chest_step.sv
rtl/chest/zk_chest_span.sv
rtl/chest/zk_chest_profile.sv
rtl/chest/zk_chest_column.sv
rtl/chest/zk_chest.sv
rtl/demap/zk_demap_pkg.sv
rtl/demap/zk_demap_soft.sv
rtl/demap/zk_demap_line.sv
rtl/demap/zk_demap_punct.sv
rtl/demap/zk_demap_table.sv
rtl/demap/zk_demap.sv
rtl/fdi/zk_fdi_pkg.sv
rtl/fdi/zk_fdi_layout.sv
rtl/fdi/zk_fdi_table.sv
rtl/fdi/zk_fdi_order.sv
rtl/fdi/zk_fdi_mer.sv
rtl/fdi/zk_fdi.sv
rtl/pilot/zk_pilot_pkg.sv
rtl/pilot/zk_pilot_walk.sv
rtl/pilot/zk_pilot_tables.sv
rtl/pilot/zk_pilot_cordic.sv
rtl/pilot/zk_pilot_fifo.sv
rtl/pilot/zk_pilot_in.sv
rtl/pilot/zk_pilot_out.sv
rtl/pilot/zk_pilot.sv
rtl/pilot/zk_pilot_ramp.sv
rtl/pilot/zk_pilot_kind.sv
rtl/pilot/zk_pilot_bank.sv
rtl/pilot/zk_pilot_decide.sv
rtl/pilot/zk_pilot_estimate.sv
rtl/tmcc/zk_tmcc_pkg.sv
rtl/tmcc/zk_tmcc_detect.sv
rtl/tmcc/zk_tmcc_frame.sv
rtl/tmcc/zk_tmcc_params.sv
rtl/tmcc/zk_tmcc.sv
rtl/top/zk_demod_control.sv
rtl/zk_demod.sv
