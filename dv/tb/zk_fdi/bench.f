rtl/pkg/zk_build_large_pkg.sv
rtl/pkg/zk_pkg.sv
rtl/common/zk_spram.sv
rtl/common/zk_cg.sv
rtl/common/zk_idle_cg.sv
rtl/fdi/zk_fdi_pkg.sv
rtl/fdi/zk_fdi_layout.sv
rtl/fdi/zk_fdi_table.sv
rtl/fdi/zk_fdi_order.sv
rtl/fdi/zk_fdi_mer.sv
rtl/fdi/zk_fdi.sv
dv/tb/common/zk_reset_cover.sv
dv/tb/zk_fdi/tb_zk_fdi_env.sv
dv/tb/zk_fdi/tb_zk_fdi.sv
