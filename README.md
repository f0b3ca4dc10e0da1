# zelkova-demod

zelkova-demod is an ISDB-T channel demodulator IP for 6 MHz channels, written
in SystemVerilog. It takes 12-bit baseband samples, decodes up to three
hierarchical layers and delivers the MPEG-2 transport stream on AXI4-Stream,
with APB4 control. It targets ASAP7 at 390.1 MHz in two builds: a large
full-seg build (13 segments, three layers) and a small one-segment build.

```
 i_bb -> zk_sync -> zk_fft -> zk_pilot -> zk_chest -> zk_fdi -> zk_tdi
                       ^ |       |   \
                       +IFFT+    |    +-> zk_tmcc
 zk_tdi -> zk_demap -> zk_vit -> zk_rs -> zk_ts -> o_ts (AXI4-Stream)
 APB4 <-> zk_regs (registers, interrupts, table bus)
```

## State of the design

The block is under construction. What exists and is tested today:

| part | state |
|---|---|
| packages, stream tags, table bus, `zk_spram` | done, tested by the `zk_spram` and `zk_spram_tiled` benches |

The units that are not built yet, and every other open item, are listed in
the known issues of doc/verification.rst. The top module `zk_demod` is not
wired yet.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, with the file lists `zk_demod_large.f` and `zk_demod_small.f` |
| `dv/` | testbenches (`dv/tb`), the Python reference model (`dv/model`), test cases (`dv/tests/cases`), mutant table (`dv/mutants`) |
| `doc/` | specification in reStructuredText, starting with `doc/architecture.rst` and `doc/interface.rst` |
| `syn/` | synthesis scripts |
| `sw/` | C register header |

## Running the checks

The tools are Verilator 5.052, slang, Yosys 0.69 with `read_slang`, Verible
and Python 3.11 with NumPy, SciPy and reedsolo. The test command is

```
make test
```

`make lint` and `make elab` run the lint and elaboration checks, and `.ci/run`
installs the Python packages and runs all three. doc/verification.rst
describes the benches and the test plan.

## Measured results

No target of the requirements has been measured yet.
