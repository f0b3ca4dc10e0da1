[tasks]
lists
words

[options]
lists: mode prove
words: mode bmc
words: depth 20

[engines]
lists: abc pdr
words: abc bmc3

[script]
lists: read_slang -D SYNTHESIS -D FORMAL -D TS_LISTS_ONLY zk_build_small_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_ts_queue.sv ts_pool_reader.sv ts_queue_harness.sv --top ts_queue_harness
words: read_slang -D SYNTHESIS -D FORMAL zk_build_small_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_ts_queue.sv ts_pool_reader.sv ts_queue_harness.sv --top ts_queue_harness
prep -top ts_queue_harness

[files]
../../rtl/pkg/zk_build_small_pkg.sv
../../rtl/pkg/zk_pkg.sv
../common/zk_cg_open.sv
../../rtl/common/zk_idle_cg.sv
../../rtl/common/zk_spram.sv
../../rtl/ts/zk_ts_queue.sv
ts_pool_reader.sv
ts_queue_harness.sv
