rtl/pkg/zk_build_small_pkg.sv
rtl/pkg/zk_pkg.sv
rtl/common/zk_spram.sv
rtl/common/zk_cg.sv
rtl/common/zk_idle_cg.sv
rtl/fft/zk_fft_pkg.sv
rtl/fft/zk_fft_twiddle_rom.sv
rtl/fft/zk_fft_twiddle.sv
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
dv/tb/common/zk_reset_cover.sv
dv/tb/zk_sync/tb_zk_sync.sv
