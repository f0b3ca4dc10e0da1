[tasks]
prove
gated
pool_gated
pool_miss
words_ahead
drop
reuse

[options]
prove: mode prove
prove: depth 4
gated: mode prove
gated: depth 8
gated: multiclock on
pool_gated: mode prove
pool_gated: depth 8
pool_gated: multiclock on
pool_miss: mode bmc
pool_miss: depth 40
pool_miss: multiclock on
pool_miss: expect fail
# the first packet is whole about 190 clocks after reset
words_ahead: mode bmc
words_ahead: depth 260
words_ahead: expect fail
words_ahead: aigsmt none
# a drop needs two whole packets first, and a reused place a third after a read that
# stalls the second
drop: mode bmc
drop: depth 400
drop: expect fail
drop: aigsmt none
reuse: mode bmc
reuse: depth 500
reuse: expect fail
reuse: aigsmt none

[engines]
prove: smtbmc yices
gated: smtbmc yices
pool_gated: smtbmc yices
pool_miss: smtbmc yices
words_ahead: abc bmc3
drop: abc bmc3
reuse: abc bmc3

[script]
prove: read_slang -D SYNTHESIS -D FORMAL zk_build_ts_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_regs_counters.sv fakeram7_2048x39_cut.sv zk_ts_queue.sv zk_ts_timer.sv zk_ts_slot_map.sv zk_ts_sender.sv zk_ts.sv ts_pool_reader.sv ts_input_harness.sv --top ts_input_harness
words_ahead: read_slang -D SYNTHESIS -D FORMAL -D TS_FORMAL_WORDS -D TS_FORMAL_WORDS_AHEAD zk_build_ts_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_regs_counters.sv fakeram7_2048x39_cut.sv zk_ts_queue.sv zk_ts_timer.sv zk_ts_slot_map.sv zk_ts_sender.sv zk_ts.sv ts_pool_reader.sv ts_input_harness.sv --top ts_input_harness
gated: read_slang -D SYNTHESIS -D FORMAL zk_build_ts_pkg.sv zk_pkg.sv zk_cg_real.sv zk_idle_cg.sv zk_spram.sv zk_regs_counters.sv fakeram7_2048x39_cut.sv zk_ts_queue.sv zk_ts_timer.sv zk_ts_slot_map.sv zk_ts_sender.sv zk_ts.sv ts_pool_reader.sv ts_input_harness.sv --top ts_input_harness
pool_gated: read_slang -D SYNTHESIS -D FORMAL -D TS_FORMAL_WORDS zk_build_ts_pkg.sv zk_pkg.sv zk_cg_real.sv zk_idle_cg.sv zk_spram.sv zk_regs_counters.sv fakeram7_2048x39_cut.sv zk_ts_queue.sv zk_ts_timer.sv zk_ts_slot_map.sv zk_ts_sender.sv zk_ts.sv ts_pool_reader.sv ts_input_harness.sv --top ts_input_harness
pool_miss: read_slang -D SYNTHESIS -D FORMAL -D TS_FORMAL_WORDS -D TS_FORMAL_GATE_MISS zk_build_ts_pkg.sv zk_pkg.sv zk_cg_real.sv zk_idle_cg.sv zk_spram.sv zk_regs_counters.sv fakeram7_2048x39_cut.sv zk_ts_queue.sv zk_ts_timer.sv zk_ts_slot_map.sv zk_ts_sender.sv zk_ts.sv ts_pool_reader.sv ts_input_harness.sv --top ts_input_harness
drop: read_slang -D SYNTHESIS -D FORMAL -D TS_FORMAL_DROP zk_build_ts_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_regs_counters.sv fakeram7_2048x39_cut.sv zk_ts_queue.sv zk_ts_timer.sv zk_ts_slot_map.sv zk_ts_sender.sv zk_ts.sv ts_pool_reader.sv ts_input_harness.sv --top ts_input_harness
reuse: read_slang -D SYNTHESIS -D FORMAL -D TS_FORMAL_REUSE zk_build_ts_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_regs_counters.sv fakeram7_2048x39_cut.sv zk_ts_queue.sv zk_ts_timer.sv zk_ts_slot_map.sv zk_ts_sender.sv zk_ts.sv ts_pool_reader.sv ts_input_harness.sv --top ts_input_harness
# the sender, the slot timer and the slot map are cut, so their outputs are free
cutpoint -blackbox
cutpoint c:*u_dut.u_sender.* c:*u_dut.u_timer.* c:*u_dut.u_slot_map.*
prep -top ts_input_harness
# the queue gate's latch is replaced by the harness's, which may leave out a clock
pool_miss: cutpoint w:u_dut.u_queue_gate.u_cg.enable_latch
# the RAM's read mux has leaves past word 187, which sby reads as free values, so a read out of
# range fails the word check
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
