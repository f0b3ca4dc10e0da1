[tasks]
prove
reach

[options]
prove: mode prove
reach: mode prove
reach: expect fail
# the trace of abc cannot be mapped back to the design (yosys-witness stops), so it is not replayed
reach: aigsmt none

[engines]
abc pdr

[script]
prove: read_slang -D SYNTHESIS -D FORMAL zk_build_small_pkg.sv zk_pkg.sv zk_regs_pkg.sv zk_cg_open.sv zk_spram.sv zk_tmcc_pkg.sv zk_tmcc_params.sv tmcc_switch_harness.sv --top tmcc_switch_harness
reach: read_slang -D TMCC_FORMAL_REACH -D SYNTHESIS -D FORMAL zk_build_small_pkg.sv zk_pkg.sv zk_regs_pkg.sv zk_cg_open.sv zk_spram.sv zk_tmcc_pkg.sv zk_tmcc_params.sv tmcc_switch_harness.sv --top tmcc_switch_harness
prep -top tmcc_switch_harness

[files]
../../rtl/pkg/zk_build_small_pkg.sv
../../rtl/pkg/zk_pkg.sv
../../rtl/pkg/zk_regs_pkg.sv
../common/zk_cg_open.sv
../../rtl/common/zk_spram.sv
../../rtl/tmcc/zk_tmcc_pkg.sv
../../rtl/tmcc/zk_tmcc_params.sv
tmcc_switch_harness.sv
