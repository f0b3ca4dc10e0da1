[tasks]
layers
owners
wait
sanity

[options]
layers: mode prove
owners: mode prove
wait: mode prove
# a stream ended by a switch launches a one-byte block first, at step 14 at the earliest
sanity: mode bmc
sanity: depth 45
sanity: expect fail
sanity: aigsmt none

[engines]
layers: abc pdr
owners: abc pdr
wait: abc pdr
sanity: abc bmc3

[script]
layers: read_slang -D SYNTHESIS -D FORMAL zk_build_formal_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_vit_pkg.sv zk_vit_ring.sv zk_vit_acs.sv zk_vit_trace.sv zk_vit_out.sv zk_vit.sv vit_harness.sv --top vit_harness
owners: read_slang -D SYNTHESIS -D FORMAL -D VIT_FORMAL_OWNERS -D VIT_FORMAL_CUT zk_build_formal_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_vit_pkg.sv zk_vit_ring.sv zk_vit_acs.sv zk_vit_trace.sv zk_vit_out.sv zk_vit.sv vit_harness.sv --top vit_harness
wait: read_slang -D SYNTHESIS -D FORMAL -D VIT_FORMAL_WAIT -D VIT_FORMAL_CUT zk_build_formal_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_vit_pkg.sv zk_vit_ring.sv zk_vit_acs.sv zk_vit_trace.sv zk_vit_out.sv zk_vit.sv vit_harness.sv --top vit_harness
sanity: read_slang -D SYNTHESIS -D FORMAL -D VIT_FORMAL_SANITY zk_build_formal_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_vit_pkg.sv zk_vit_ring.sv zk_vit_acs.sv zk_vit_trace.sv zk_vit_out.sv zk_vit.sv vit_harness.sv --top vit_harness
# the rings' block-side outputs become free values, which covers any arrival of steps
owners: cutpoint zk_vit_ring/w:o_eligible zk_vit_ring/w:o_first zk_vit_ring/w:o_full zk_vit_ring/w:o_handover zk_vit_ring/w:o_launch_block
wait: cutpoint zk_vit_ring/w:o_eligible zk_vit_ring/w:o_first zk_vit_ring/w:o_full zk_vit_ring/w:o_handover zk_vit_ring/w:o_launch_block
prep -top vit_harness

[files]
../common/zk_build_formal_pkg.sv
../../rtl/pkg/zk_pkg.sv
../common/zk_cg_open.sv
../../rtl/common/zk_idle_cg.sv
../../rtl/common/zk_spram.sv
../../rtl/vit/zk_vit_pkg.sv
../../rtl/vit/zk_vit_ring.sv
../../rtl/vit/zk_vit_acs.sv
../../rtl/vit/zk_vit_trace.sv
../../rtl/vit/zk_vit_out.sv
../../rtl/vit/zk_vit.sv
vit_harness.sv
