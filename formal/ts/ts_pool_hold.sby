[tasks]
free_hold

[options]
mode prove
depth 8
multiclock on

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -D TS_FORMAL_WORDS zk_build_ts_pkg.sv zk_pkg.sv zk_cg_real.sv zk_idle_cg.sv zk_spram.sv zk_regs_counters.sv fakeram7_2048x39_cut.sv zk_ts_queue.sv zk_ts_timer.sv zk_ts_slot_map.sv zk_ts_sender.sv zk_ts.sv ts_pool_reader.sv ts_input_harness.sv --top ts_input_harness
cutpoint -blackbox
cutpoint c:*u_dut.u_sender.* c:*u_dut.u_timer.* c:*u_dut.u_slot_map.*
prep -top ts_input_harness
# the hold count of the queue's gate is free, so the gate may give or leave out the clock
# after each move
cutpoint w:u_dut.u_queue_gate.g_hold.hold_r
memory_map
opt -fast

[files]
zk_build_ts_pkg.sv
../../rtl/pkg/zk_pkg.sv
../common/zk_cg_open.sv
../common/zk_cg_real.sv
../../rtl/common/zk_cg.sv
../../rtl/common/zk_idle_cg.sv
../../rtl/common/zk_spram.sv
../../rtl/regs/zk_regs_counters.sv
fakeram7_2048x39_cut.sv
../../rtl/ts/zk_ts_queue.sv
../../rtl/ts/zk_ts_timer.sv
../../rtl/ts/zk_ts_slot_map.sv
../../rtl/ts/zk_ts_sender.sv
../../rtl/ts/zk_ts.sv
ts_pool_reader.sv
ts_input_harness.sv
