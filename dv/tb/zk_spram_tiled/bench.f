rtl/common/zk_spram.sv
rtl/common/zk_cg.sv
rtl/common/zk_idle_cg.sv
dv/tb/zk_spram/tb_zk_spram.sv
rtl/sim/fakeram7_2048x39.sv
rtl/sim/fakeram7_256x32.sv
rtl/sim/fakeram7_64x256.sv
