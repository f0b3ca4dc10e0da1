[tasks]
prove
sanity
dp_sanity
dp_stall
bank_sanity

[options]
prove: mode prove
prove: depth 4
sanity: mode bmc
sanity: depth 20
sanity: expect fail
dp_sanity: mode bmc
dp_sanity: depth 24
dp_sanity: expect fail
dp_stall: mode bmc
dp_stall: depth 24
dp_stall: expect fail
bank_sanity: mode bmc
bank_sanity: depth 16
bank_sanity: expect fail

[engines]
smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D FORMAL zk_build_formal_pkg.sv zk_pkg.sv zk_ts_sender.sv ts_sender_harness.sv --top ts_sender_harness
sanity: read_slang -D SYNTHESIS -D FORMAL -D TS_FORMAL_SANITY zk_build_formal_pkg.sv zk_pkg.sv zk_ts_sender.sv ts_sender_harness.sv --top ts_sender_harness
dp_sanity: read_slang -D SYNTHESIS -D FORMAL -D TS_FORMAL_DP_SANITY zk_build_formal_pkg.sv zk_pkg.sv zk_ts_sender.sv ts_sender_harness.sv --top ts_sender_harness
dp_stall: read_slang -D SYNTHESIS -D FORMAL -D TS_FORMAL_DP_STALL zk_build_formal_pkg.sv zk_pkg.sv zk_ts_sender.sv ts_sender_harness.sv --top ts_sender_harness
bank_sanity: read_slang -D SYNTHESIS -D FORMAL -D TS_FORMAL_BANK_SANITY zk_build_formal_pkg.sv zk_pkg.sv zk_ts_sender.sv ts_sender_harness.sv --top ts_sender_harness
prep -top ts_sender_harness

[files]
../common/zk_build_formal_pkg.sv
../../rtl/pkg/zk_pkg.sv
../../rtl/ts/zk_ts_sender.sv
ts_sender_harness.sv
