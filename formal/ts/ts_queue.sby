[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL zk_build_small_pkg.sv zk_pkg.sv zk_spram.sv zk_ts_queue.sv ts_queue_harness.sv --top ts_queue_harness
prep -top ts_queue_harness

[files]
../../rtl/pkg/zk_build_small_pkg.sv
../../rtl/pkg/zk_pkg.sv
../../rtl/common/zk_spram.sv
../../rtl/ts/zk_ts_queue.sv
ts_queue_harness.sv
