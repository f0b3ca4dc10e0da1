rtl/common/zk_spram.sv
dv/tb/zk_spram/tb_zk_spram.sv
