rtl/pkg/zk_build_large_pkg.sv
rtl/pkg/zk_pkg.sv
rtl/common/zk_spram.sv
rtl/common/zk_cg.sv
rtl/common/zk_idle_cg.sv
rtl/fft/zk_fft_pkg.sv
rtl/fft/zk_fft_twiddle_rom.sv
rtl/fft/zk_fft_twiddle.sv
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
dv/tb/common/zk_reset_cover.sv
dv/tb/zk_pilot/tb_zk_pilot.sv
dv/tb/zk_pilot/zk_pilot_phase_check.sv
