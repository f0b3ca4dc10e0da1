-f rtl/zk_demod_small.f
dv/tb/common/zk_reset_cover.sv
dv/tb/zk_demod_wiring/tb_zk_demod_wiring.sv
