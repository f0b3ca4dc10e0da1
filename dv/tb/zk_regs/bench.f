rtl/pkg/zk_build_large_pkg.sv
rtl/pkg/zk_pkg.sv
rtl/pkg/zk_regs_pkg.sv
rtl/common/zk_cg.sv
rtl/common/zk_idle_cg.sv
rtl/regs/zk_regs_counters.sv
rtl/regs/zk_regs_capture.sv
rtl/regs/zk_regs.sv
dv/tb/common/zk_reset_cover.sv
dv/tb/zk_regs/tb_zk_regs.sv
