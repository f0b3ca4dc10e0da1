rtl/pkg/zk_build_large_pkg.sv
rtl/pkg/zk_pkg.sv
rtl/common/zk_spram.sv
rtl/common/zk_cg.sv
rtl/common/zk_idle_cg.sv
rtl/common/zk_reset_mask.sv
rtl/rs/zk_rs_pkg.sv
rtl/rs/zk_rs_deint.sv
rtl/rs/zk_rs_descramble.sv
rtl/rs/zk_rs_syndrome.sv
rtl/rs/zk_rs_bm.sv
rtl/rs/zk_rs_chien.sv
rtl/rs/zk_rs_forney.sv
rtl/rs/zk_rs_pktbuf.sv
rtl/rs/zk_rs.sv
dv/tb/common/zk_reset_cover.sv
dv/tb/zk_rs/tb_zk_rs.sv
