[tasks]
prove
sanity

[options]
prove: mode prove
sanity: mode bmc
sanity: depth 90
sanity: expect fail

[engines]
prove: abc pdr
sanity: smtbmc bitwuzla

[script]
read_slang -D FORMAL zk_build_small_pkg.sv zk_pkg.sv zk_vit_pkg.sv zk_vit_trace.sv --top zk_vit_trace
copy zk_vit_trace zk_vit_trace_mutant
select -assert-count 1 zk_vit_trace_mutant/t:$logic_and zk_vit_trace_mutant/a:src=*zk_vit_trace.sv:137.9-137.38* %i
chtype -set $logic_or zk_vit_trace_mutant/t:$logic_and zk_vit_trace_mutant/a:src=*zk_vit_trace.sv:137.9-137.38* %i
prove: read_slang -D FORMAL zk_build_small_pkg.sv zk_pkg.sv zk_vit_pkg.sv zk_vit_trace.sv m07_harness.sv --top m07_harness --blackboxed-module zk_vit_trace
sanity: read_slang -D FORMAL -D M07_SANITY zk_build_small_pkg.sv zk_pkg.sv zk_vit_pkg.sv zk_vit_trace.sv m07_harness.sv --top m07_harness --blackboxed-module zk_vit_trace
chtype -set zk_vit_trace_mutant m07_harness/u_mutant
hierarchy -check -top m07_harness
flatten
prep -top m07_harness

[files]
../../rtl/pkg/zk_build_small_pkg.sv
../../rtl/pkg/zk_pkg.sv
../../rtl/vit/zk_vit_pkg.sv
../../rtl/vit/zk_vit_trace.sv
m07_harness.sv
