rtl/pkg/zk_build_small_pkg.sv
rtl/pkg/zk_pkg.sv
rtl/common/zk_spram.sv
rtl/common/zk_cg.sv
rtl/common/zk_idle_cg.sv
rtl/ts/zk_ts_queue.sv
rtl/ts/zk_ts_timer.sv
rtl/ts/zk_ts_slot_map.sv
rtl/ts/zk_ts_sender.sv
rtl/ts/zk_ts.sv
dv/tb/common/zk_reset_cover.sv
dv/tb/zk_ts/tb_zk_ts.sv
