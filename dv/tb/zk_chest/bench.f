rtl/pkg/zk_build_large_pkg.sv
rtl/pkg/zk_pkg.sv
rtl/common/zk_spram.sv
rtl/common/zk_cg.sv
rtl/common/zk_idle_cg.sv
rtl/chest/zk_chest_pkg.sv
rtl/chest/zk_chest_rom_pkg.sv
rtl/chest/zk_chest_equalize.sv
rtl/chest/zk_chest_step.sv
rtl/chest/zk_chest_span.sv
rtl/chest/zk_chest_profile.sv
rtl/chest/zk_chest_column.sv
rtl/chest/zk_chest.sv
dv/tb/common/zk_reset_cover.sv
dv/tb/zk_chest/tb_zk_chest.sv
