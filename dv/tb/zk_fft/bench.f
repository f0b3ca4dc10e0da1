rtl/pkg/zk_build_large_pkg.sv
rtl/pkg/zk_pkg.sv
rtl/common/zk_spram.sv
rtl/common/zk_cg.sv
rtl/common/zk_idle_cg.sv
rtl/fft/zk_fft_pkg.sv
rtl/fft/zk_fft_twiddle_rom.sv
rtl/fft/zk_fft_twiddle.sv
rtl/fft/zk_fft_butterfly.sv
rtl/fft/zk_fft_order.sv
rtl/fft/zk_fft_engine.sv
rtl/fft/zk_fft_collect.sv
rtl/fft/zk_fft_readout.sv
rtl/fft/zk_fft.sv
dv/tb/common/zk_reset_cover.sv
dv/tb/zk_fft/tb_zk_fft.sv
