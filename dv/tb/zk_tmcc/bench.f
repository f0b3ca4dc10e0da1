rtl/pkg/zk_build_large_pkg.sv
rtl/pkg/zk_pkg.sv
rtl/pkg/zk_regs_pkg.sv
rtl/pilot/zk_pilot_pkg.sv
rtl/common/zk_spram.sv
rtl/common/zk_cg.sv
rtl/common/zk_idle_cg.sv
rtl/tmcc/zk_tmcc_pkg.sv
rtl/tmcc/zk_tmcc_detect.sv
rtl/tmcc/zk_tmcc_frame.sv
rtl/tmcc/zk_tmcc_params.sv
rtl/tmcc/zk_tmcc.sv
dv/tb/common/zk_reset_cover.sv
dv/tb/zk_tmcc/tb_zk_tmcc.sv
