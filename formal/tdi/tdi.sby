[tasks]
steady
free
late
reach
stall

[options]
steady: mode bmc
steady: depth 150
free: mode bmc
free: depth 59
late: mode bmc
late: depth 100
late: expect fail
# the traces of abc cannot be mapped back to the design (yosys-witness stops), so the tasks
# that must fail do not replay them
late: aigsmt none
# the first cell leaves at step 41 and one more every four steps without stalls
reach: mode bmc
reach: depth 150
reach: expect fail
reach: aigsmt none
stall: mode bmc
stall: depth 90
stall: expect fail
stall: aigsmt none

[engines]
steady: abc bmc3
free: abc bmc3
late: abc bmc3
reach: abc bmc3
stall: abc bmc3

[script]
steady: read_slang -D SYNTHESIS -D FORMAL -D TDI_FORMAL_STEADY zk_build_small_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_tdi_pkg.sv zk_tdi_table.sv zk_tdi_config.sv zk_tdi.sv tdi_harness.sv --top tdi_harness
free: read_slang -D SYNTHESIS -D FORMAL zk_build_small_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_tdi_pkg.sv zk_tdi_table.sv zk_tdi_config.sv zk_tdi.sv tdi_harness.sv --top tdi_harness
late: read_slang -D SYNTHESIS -D FORMAL -D TDI_FORMAL_STEADY -D TDI_FORMAL_LATE zk_build_small_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_tdi_pkg.sv zk_tdi_table.sv zk_tdi_config.sv zk_tdi.sv tdi_harness.sv --top tdi_harness
reach: read_slang -D SYNTHESIS -D FORMAL -D TDI_FORMAL_STEADY -D TDI_FORMAL_REACH zk_build_small_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_tdi_pkg.sv zk_tdi_table.sv zk_tdi_config.sv zk_tdi.sv tdi_harness.sv --top tdi_harness
stall: read_slang -D SYNTHESIS -D FORMAL -D TDI_FORMAL_REACH -D TDI_FORMAL_STALL zk_build_small_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_tdi_pkg.sv zk_tdi_table.sv zk_tdi_config.sv zk_tdi.sv tdi_harness.sv --top tdi_harness
# the cell banks are cut, and the harness's store model gives their read data
select -assert-count 3 w:u_dut.g_bank[*].u_cells.o_rdata
cutpoint w:u_dut.g_bank[*].u_cells.o_rdata
prep -top tdi_harness
# register arrays become flops, and the x bits of selects past the last element or shift, which
# are never taken, become free values
memory_map
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/pkg/zk_build_small_pkg.sv
../../rtl/pkg/zk_pkg.sv
../common/zk_cg_open.sv
../../rtl/common/zk_idle_cg.sv
../../rtl/common/zk_spram.sv
../../rtl/tdi/zk_tdi_pkg.sv
../../rtl/tdi/zk_tdi_table.sv
../../rtl/tdi/zk_tdi_config.sv
../../rtl/tdi/zk_tdi.sv
tdi_harness.sv
