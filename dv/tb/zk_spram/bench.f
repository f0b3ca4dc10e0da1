rtl/common/zk_spram.sv
rtl/common/zk_cg.sv
rtl/common/zk_idle_cg.sv
dv/tb/zk_spram/tb_zk_spram.sv
