rtl/pkg/zk_build_small_pkg.sv
rtl/pkg/zk_pkg.sv
rtl/common/zk_spram.sv
rtl/common/zk_cg.sv
rtl/common/zk_idle_cg.sv
rtl/vit/zk_vit_pkg.sv
rtl/vit/zk_vit_ring.sv
rtl/vit/zk_vit_acs.sv
rtl/vit/zk_vit_trace.sv
rtl/vit/zk_vit_out.sv
rtl/vit/zk_vit.sv
dv/tb/common/zk_reset_cover.sv
dv/tb/zk_vit/tb_zk_vit.sv
