[tasks]
layers
owners
reach
wait
tight
sanity

[options]
layers: mode prove
owners: mode prove
owners: depth 4
wait: mode prove
wait: depth 4
# the traces of abc cannot be mapped back to the design (yosys-witness stops), so the tasks
# that must fail do not replay them
reach: mode bmc
reach: depth 120
reach: expect fail
reach: aigsmt none
tight: mode bmc
tight: depth 200
tight: expect fail
tight: aigsmt none
# a stream ended by a switch launches a one-byte block first, at step 14 at the earliest
sanity: mode bmc
sanity: depth 45
sanity: expect fail
sanity: aigsmt none

[engines]
layers: abc pdr
owners: smtbmc yices
wait: smtbmc yices
reach: abc bmc3
tight: abc bmc3
sanity: abc bmc3

[script]
layers: read_slang -D SYNTHESIS -D FORMAL zk_build_formal_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_vit_pkg.sv zk_vit_ring.sv zk_vit_acs.sv zk_vit_trace.sv zk_vit_out.sv zk_vit.sv vit_harness.sv --top vit_harness
owners: read_slang -D SYNTHESIS -D FORMAL -D VIT_FORMAL_OWNERS -D VIT_FORMAL_CUT zk_build_formal_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_vit_pkg.sv zk_vit_ring.sv zk_vit_acs.sv zk_vit_trace.sv zk_vit_out.sv zk_vit.sv vit_harness.sv --top vit_harness
wait: read_slang -D SYNTHESIS -D FORMAL -D VIT_FORMAL_WAIT zk_build_formal_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_vit_pkg.sv zk_vit_ring.sv zk_vit_acs.sv zk_vit_trace.sv zk_vit_out.sv zk_vit.sv vit_harness.sv --top vit_harness
reach: read_slang -D SYNTHESIS -D FORMAL -D VIT_FORMAL_REACH -D VIT_FORMAL_CUT zk_build_formal_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_vit_pkg.sv zk_vit_ring.sv zk_vit_acs.sv zk_vit_trace.sv zk_vit_out.sv zk_vit.sv vit_harness.sv --top vit_harness
tight: read_slang -D SYNTHESIS -D FORMAL -D VIT_FORMAL_TIGHT -D VIT_FORMAL_CUT zk_build_formal_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_vit_pkg.sv zk_vit_ring.sv zk_vit_acs.sv zk_vit_trace.sv zk_vit_out.sv zk_vit.sv vit_harness.sv --top vit_harness
sanity: read_slang -D SYNTHESIS -D FORMAL -D VIT_FORMAL_SANITY zk_build_formal_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_vit_pkg.sv zk_vit_ring.sv zk_vit_acs.sv zk_vit_trace.sv zk_vit_out.sv zk_vit.sv vit_harness.sv --top vit_harness
# the rings' block-side outputs become free values, which covers any arrival of steps
owners: select -assert-count 15 w:*u_ring.o_eligible w:*u_ring.o_first w:*u_ring.o_full w:*u_ring.o_handover w:*u_ring.o_launch_block
owners: cutpoint w:*u_ring.o_eligible w:*u_ring.o_first w:*u_ring.o_full w:*u_ring.o_handover w:*u_ring.o_launch_block
reach: select -assert-count 15 w:*u_ring.o_eligible w:*u_ring.o_first w:*u_ring.o_full w:*u_ring.o_handover w:*u_ring.o_launch_block
reach: cutpoint w:*u_ring.o_eligible w:*u_ring.o_first w:*u_ring.o_full w:*u_ring.o_handover w:*u_ring.o_launch_block
tight: select -assert-count 15 w:*u_ring.o_eligible w:*u_ring.o_first w:*u_ring.o_full w:*u_ring.o_handover w:*u_ring.o_launch_block
tight: cutpoint w:*u_ring.o_eligible w:*u_ring.o_first w:*u_ring.o_full w:*u_ring.o_handover w:*u_ring.o_launch_block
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
