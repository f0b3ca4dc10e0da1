rtl/pkg/zk_build_small_pkg.sv
rtl/pkg/zk_pkg.sv
rtl/common/zk_spram.sv
rtl/common/zk_cg.sv
rtl/common/zk_idle_cg.sv
rtl/demap/zk_demap_pkg.sv
rtl/demap/zk_demap_soft.sv
rtl/demap/zk_demap_line.sv
rtl/demap/zk_demap_punct.sv
rtl/demap/zk_demap_table.sv
rtl/demap/zk_demap.sv
dv/tb/common/zk_reset_cover.sv
dv/tb/zk_demap/tb_zk_demap.sv
