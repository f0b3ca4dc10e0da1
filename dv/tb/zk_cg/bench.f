rtl/common/zk_cg.sv
dv/power/zk_cg_count.sv
dv/tb/zk_cg/tb_zk_cg.sv
