-f rtl/zk_demod_large.f
dv/tb/common/zk_reset_cover.sv
dv/tb/zk_demod_wiring/tb_zk_demod_wiring.sv
