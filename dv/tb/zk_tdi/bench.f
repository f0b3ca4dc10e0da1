rtl/pkg/zk_build_large_pkg.sv
rtl/pkg/zk_pkg.sv
rtl/common/zk_spram.sv
rtl/common/zk_cg.sv
rtl/common/zk_idle_cg.sv
rtl/tdi/zk_tdi_pkg.sv
rtl/tdi/zk_tdi_table.sv
rtl/tdi/zk_tdi_config.sv
rtl/tdi/zk_tdi.sv
dv/tb/common/zk_reset_cover.sv
dv/tb/zk_tdi/tb_zk_tdi_env.sv
dv/tb/zk_tdi/tb_zk_tdi.sv
