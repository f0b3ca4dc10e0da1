rtl/common/zk_cg.sv
dv/tb/zk_cg/tb_zk_cg.sv
