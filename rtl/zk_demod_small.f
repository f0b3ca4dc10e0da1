rtl/pkg/zk_build_small_pkg.sv
rtl/pkg/zk_pkg.sv
rtl/common/zk_spram.sv
