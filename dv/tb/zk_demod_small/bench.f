-f rtl/zk_demod_small.f
-f rtl/sim_macros.f
+incdir+dv/tb/zk_demod
+incdir+dv/power/small
dv/power/zk_cg_count.sv
dv/tb/common/zk_reset_cover.sv
dv/tb/zk_demod/zk_demod_tb_pkg.sv
dv/tb/zk_demod/zk_apb_if.sv
dv/tb/zk_demod/zk_bb_player.sv
dv/tb/zk_demod/zk_axis_sink.sv
+incdir+dv/tb/zk_demod
dv/tb/zk_demod/tb_zk_demod.sv
