[tasks]
passes

[options]
passes: mode bmc
# a pass has at most 32 points, so every pass of both sizes ends within the depth
passes: depth 36

[engines]
passes: smtbmc yices

[script]
read_slang -D FORMAL zk_build_small_pkg.sv zk_fft_pkg.sv zk_fft_order.sv order_harness.sv --top order_harness
prep -top order_harness
# the variable part-selects of the digit reversal map to shifts that are undefined out of
# range, which is never selected; any value there keeps the proof conservative
flatten
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/pkg/zk_build_small_pkg.sv
../../rtl/fft/zk_fft_pkg.sv
../../rtl/fft/zk_fft_order.sv
order_harness.sv
