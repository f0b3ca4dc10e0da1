[tasks]
steady
stall
sanity
reach

[options]
mode bmc
steady: depth 136
stall: depth 56
sanity: depth 60
sanity: expect fail
reach: depth 136
reach: expect fail

[engines]
smtbmc bitwuzla

[script]
steady: read_slang -D SYNTHESIS -D FORMAL -D TDI_FORMAL_STEADY zk_build_small_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_tdi_pkg.sv zk_tdi_table.sv zk_tdi_config.sv zk_tdi.sv tdi_harness.sv --top tdi_harness
stall: read_slang -D SYNTHESIS -D FORMAL zk_build_small_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_tdi_pkg.sv zk_tdi_table.sv zk_tdi_config.sv zk_tdi.sv tdi_harness.sv --top tdi_harness
sanity: read_slang -D SYNTHESIS -D FORMAL -D TDI_FORMAL_SANITY zk_build_small_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_tdi_pkg.sv zk_tdi_table.sv zk_tdi_config.sv zk_tdi.sv tdi_harness.sv --top tdi_harness
reach: read_slang -D SYNTHESIS -D FORMAL -D TDI_FORMAL_STEADY -D TDI_FORMAL_REACH zk_build_small_pkg.sv zk_pkg.sv zk_cg_open.sv zk_idle_cg.sv zk_spram.sv zk_tdi_pkg.sv zk_tdi_table.sv zk_tdi_config.sv zk_tdi.sv tdi_harness.sv --top tdi_harness
prep -top tdi_harness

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
