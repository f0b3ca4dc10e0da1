# Mutant equivalence proofs

Each `.sby` file here proves that one row of `dv/mutants/table.tsv` cannot
change any output of its module that the rest of the design reads. The script
reads the product RTL, copies the module, applies the row's fault to the copy
at the RTLIL level (the cell is selected by its source line and column, and the
script stops if it does not find exactly one), and checks a miter of the two
copies with shared inputs.

`make formal` runs every proof, or one is run by hand with
`cd formal/mutants && sby -f m07.sby`.

| file | row | result |
|---|---|---|
| `m07.sby` | M07, `rtl/vit/zk_vit_trace.sv` line 137, `&&` to `\|\|` | `prove` passes (abc pdr, unbounded) for whole blocks (last survivor address 1,087, last byte 127), `sanity` fails as expected |

For M07 the harness assumes what zk_vit guarantees: `i_start` is high only
while `o_idle` is high, because `trace_start` in `zk_vit.sv` includes
`trace_idle`. Outputs are compared where zk_vit reads them. `o_layer` and
`o_surv_bank` are compared while a job runs, `o_surv_addr` with
`o_surv_read`, and `o_byte_index` and `o_byte_data` with `o_byte_write`,
because the output buffer RAM stores them only on a write. The `sanity` task
drops the start assumption and must find a difference (within 90 cycles), which
shows that the miter sees the mutated cell.
