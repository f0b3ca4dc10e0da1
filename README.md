# zelkova-demod

zelkova-demod is an ISDB-T channel demodulator IP for 6 MHz channels, written
in SystemVerilog. It takes 12-bit baseband samples, decodes up to three
hierarchical layers and delivers the MPEG-2 transport stream on AXI4-Stream,
with APB4 control and one interrupt. It targets ASAP7 at 390.1 MHz in two
builds: a large full-seg build (13 segments, three layers, 2k/4k/8k FFT) and a
small one-segment build (center segment at one eighth of the rate).

```
 i_bb -> zk_sync -> zk_fft -> zk_pilot -> zk_chest -> zk_fdi -> zk_tdi
            ^          ^ |       |   \        |
            |          +-IFFT-+  |    +-> zk_tmcc (frame, parameters, epoch)
            +-- CFO, SFO, offset, window --+
 zk_tdi -> zk_demap -> zk_vit -> zk_rs -> zk_ts -> o_ts (AXI4-Stream)
 APB4 <-> zk_regs (registers, interrupts, table bus to every unit)
```

## State of the design

All twelve units exist in RTL and are wired in the top module `zk_demod`,
which passes lint and elaboration on both builds. Each unit has its own bench
against the bit-true or reference model. On the large build, mode 1, GI 1/8,
with parameters and frame timing forced by register, 13 segments of QPSK 1/2,
QPSK 2/3 (with a carrier offset and +20 ppm), 16QAM 3/4 and 64QAM 7/8 decode
end to end, and the TS at `o_ts` equals the model's from packet 11 of the
first multiplex frame after decoding starts (`zk_demod` `main_qpsk12_first`)
and in full from the second (`main_qpsk12`, `main_qpsk23_offsets`,
`main_16qam34`, `main_64qam78`). Three layers of QPSK, 16QAM and 64QAM share
the one zk_vit (`hier_three_layers_mixed`), and a +100 ppm sampling offset
passes 86 window slips without a TS error (`hier_ppm100`). The small build
decodes its center segment in modes 1, 2 and 3 and acquires with nothing
forced but the receive choice (`zk_demod_small`). Longer top-level runs
(`make test-long`) show path selection on echoes and a transmitter handover,
every unit boundary equal to the bit-true chain in modes 1 and 2, acquisition
with nothing forced at DQPSK alone and with a DQPSK layer beside a coherent
one, loss of lock, a symbol overrun, three layers in partial and full
reception, time interleaving at I = 2 and 4 with an impulse, a counted-drop
stall, both resets under three-layer traffic, and the partial-reception power
count, and a countdown switch of layer B's modulation and segment count
while layer A streams without loss, also with the last countdown field erased
(`hier_switch_b`, `hier_switch_b_erased`), and a change of receive choice
during decoding in both directions (`hier_partial_switch`,
`hier_partial_leave`). Those runs were made on the trees of the separate
changes of this release, not on the final tree (doc/verification.rst). The
block is not complete: no block has passed layout, and doc/verification.rst
lists every known issue.

| unit | what works today, in its own bench |
|---|---|
| zk_sync | Farrow resampler, NCO, GI search for every mode and GI on the large build, leading-edge timing for long guards, CFO, +-100 ppm tracking with window slips, window placement from the first path, impulse detector |
| zk_fft | radix-4/2 engine with block floating point for 256 to 8,192 points, butterfly pruning to the center segment, N/4 and narrow N/32 IFFT jobs, overrun, no enable while idle |
| zk_pilot | carrier classification, pilot removal, integer offset (+-32 carriers), SP phase, CPE, CFO and SFO estimates, TMCC and AC extraction, frame numbers |
| zk_tmcc | DBPSK combining, sync word, frame lock, parameter sets with the broadcast's partial flag and the receive choice, countdown flywheel, register commits, epochs, planned switches kept apart from restarts, search held during a GI loss |
| zk_chest | SP time interpolation, delay profile by IFFT job, path selection with the threshold register, frequency filter shifted to the surviving paths, first and last path to zk_sync, equalization with reciprocal normalization, CSI in 1.5 dB steps relative to a 32-symbol average of the pilot level, one cell scale for a coherent group of mixed modulation, MER |
| zk_fdi | layer division, inverse inter- and intra-segment interleaving |
| zk_tdi | per-carrier delay lines in banked RAM, restarts, bank sleep |
| zk_demap | QPSK, 16QAM and 64QAM soft demapping (also on the scale of a mixed group), DQPSK differential detection, bit deinterleaving with loaded 64QAM delays, depuncturing for all rates |
| zk_vit | shared K=7 decoder with per-layer contexts, a switched layer's old stream decoded to its end, a restarted layer's presented byte withdrawn |
| zk_rs | sync lock (a frame-start byte found in hunt held at once), a restarted layer's held byte dropped, byte deinterleaving, first frame from the deinterleaver fill, energy-dispersal removal, RS(204,188), a switched layer's last codeword delivered |
| zk_ts | packet pool in linked lists, slot-map recombination by frame number, null insertion, stall catch-up, bank switching |
| zk_regs | APB4 registers, interrupts, table windows, shadow commit |

The datapath runs on gated clocks, one gate for each group of registers with
its own pending-work term, and the testbench counts the enabled flop-cycles of
every flop (doc/power.rst). The input `i_test_mode` opens every gate for a
scan-inserted netlist and must be held low in operation (doc/interface.rst).

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, with the file lists `zk_demod_large.f` and `zk_demod_small.f` |
| `dv/` | testbenches (`dv/tb`), the Python reference model (`dv/model`), test cases (`dv/tests/cases`), mutant table (`dv/mutants`), gate-level check (`dv/gate`), coverage report (`dv/coverage.py`) |
| `doc/` | specification, starting with `doc/architecture.rst` and `doc/interface.rst` |
| `formal/` | SymbiYosys proofs |
| `syn/` | synthesis and layout scripts for the OpenROAD flow |
| `sw/` | C register header |

## Running the checks

The tools are Verilator 5.052, slang, Icarus Verilog 13, the OpenROAD flow for
ASAP7, Yosys 0.69 with `read_slang`,
SymbiYosys, Verible and Python 3.11 with NumPy, SciPy and reedsolo. The test
command is

```
make test
```

`make lint`, `make elab`, `make mutants` and `make formal` run the other
checks, and `.ci/run` installs the Python packages and runs lint, elab, the
flop-table check, the proofs of `make formal-ci`, test and mutants.
`make test-long` adds the top-level runs that are too long for CI, `make ber`
and `make csi-fade` the BER measurements of the model, `make coverage` the
coverage figures and `make test-xinit` the top tests from other initial
states. doc/verification.rst
describes the benches, the test plan and the known issues.

## Measured results

Each figure comes from the bench named, run by `make test` (or
`make test BENCH=<bench>`) unless the row names another target. Unit benches
use compressed sample spacing.

| target | requirement | measured | bench |
|---|---|---|---|
| FFT SQNR against double precision | at least 55 dB | 66.2 to 67.1 dB over the whole band, 60.6 dB or more on pruned ranges, 62.8 dB or more for the IFFT | `zk_fft`, `zk_fft_small` |
| FFT busy clocks per symbol, modes 1 / 2 / 3 | at most 20,275 / 40,550 / 81,101 | 13,786 / 27,478 / 63,069, pruned 10,177 / 21,973 / 46,524 | `zk_fft` `busy`, `busy_pruned` |
| FFT with the delay-profile IFFT job | under 25,344 / 50,688 / 101,376 | 19,989 / 39,825 / 91,811 with the N/4 job, pruned 10,726 / 23,301 / 49,132 with the N/32 job | `zk_fft` `job`, `job_narrow` |
| Viterbi occupancy, 13 segments 64QAM 7/8 GI 1/32 | at most 65% | 58.6% at the configuration's input rate | `zk_vit` `occupancy` |
| zk_demap rate, 64QAM | one cell per 12 clocks | 9.97 clocks a cell, 11.96 with six delayed branches | `zk_demap` `throughput_64qam`, `throughput_64qam_six` |
| SDR, 1:1 0/50, mode 1 GI 1/4, C/N 20 dB | within 1 dB of the floating-point estimator | 24.69 against 24.70 dB static, 19.12 against 19.12 dB at 39.5 Hz | `zk_chest` `sdr_11_50_static`, `sdr_11_50_doppler` |
| SDR, 1:1 0/500 | the same | 11.68 against 11.68 dB static, 12.06 against 12.06 dB at 39.5 Hz | `zk_chest` `sdr_11_500_static`, `sdr_11_500_doppler` |
| SDR, 5:3:2 0/250/500 | the same | 15.18 against 15.18 dB static, 20.27 against 20.27 dB at 39.5 Hz | `zk_chest` `sdr_532_static`, `sdr_532_doppler` |
| 2 ms sink stall without loss | no loss at the worst configuration | no loss, with a 12-segment 64QAM 7/8 layer beside a 1-segment QPSK 1/2 layer and at 13 segments 64QAM 7/8; at the top, 301 packets in order across the stall (13 segments QPSK 1/2) | `zk_ts` `stall_2ms_mixed`, `stall_2ms`; `zk_demod` `ts_stall_2ms` |
| zk_vit service bound at the top | a ready layer waits at most two blocks | at most one block of another layer begun after a complete block, over 2,052 blocks of three layers, measured before the CSI change | `zk_demod` `hier_three_layers_mixed` |
| BER 2x10^-4 after Viterbi, mode 1 GI 1/8 AWGN | at most 0.5 dB above the double-precision model | met: bit-true crossings 4.89, 13.91 and 21.61 dB against double precision 4.76, 13.77 and 21.44 dB for QPSK 1/2, 16QAM 3/4 and 64QAM 7/8 (0.13, 0.14 and 0.17 dB), at least 500 errors at every bracket point; at the double-precision crossing + 0.5 dB (5.2, 14.2, 21.9 dB) 8.3x10^-5, 1.09x10^-4 and 9.3x10^-5 | `make ber` (model only, hours of CPU, not in CI) |
| BER over a 10 dB flat fade of eight symbols, QPSK 1/2, mode 1, I = 4, C/N 4.9 dB | no figure in the requirements (review finding DR-33) | 4.0x10^-4 with the averaged CSI reference against 7.3x10^-4 with the per-symbol one, bit-true chain, one seed; in AWGN at the same C/N 2.24x10^-4 against 2.33x10^-4 | `make csi-fade` (model only, not in CI) |
| DR-01 cell limit | at most 1% of LLRs changed by the +-127 limit (doc/demap.rst) | 0.06%, 0.31% and 0.03% at those three points | `make ber` |
| Viterbi occupancy in the chain, 13 segments 64QAM 7/8 GI 1/32, nominal spacing | at most 65%, no overflow, TS equal to the model's | 58.62% over 2,676 blocks, no drop or overrun, frame 1 equal | `zk_demod` `throughput_64qam78` (`make test-long`) |
| DR-01 in the chain | at most 1% of LLRs changed by the +-127 limit | at most 0.014% (16QAM 3/4 at 20 dB) and 0.001% (64QAM 7/8 at 26 dB), an upper bound from the top | `zk_demod` `main_16qam34`, `main_64qam78` |
| partial-reception power, large build | at most 35% of the enabled flop-cycles and 10% of the zk_tdi accesses per symbol of 13-segment 64QAM 7/8 decoding | 16.8% (98.0 M against 584.3 M flop-cycles per symbol) and 7.7% (476 against 6,188 accesses at I = 4), no gate enabled in the idle states; 30.1% against 13-segment QPSK 1/2 (`power_partial_qpsk12`) | `zk_demod` `power_partial` (`make test-long`) |

Without path selection, the unshifted filter gives -0.34 dB on the 0/500
profile and 3.59 dB on the 5:3:2 profile (`zk_chest` `fixed_11_500_static`,
`fixed_532_static`), which is why the filter follows the delay profile.

`make synth` synthesizes each unit and the top for ASAP7 and times them at
the slow corner before placement. On this release's tree every unit of both
builds meets 2,563 ps with the clock gates and passes the memory check. The
least slack is 451 ps (zk_sync, small build) and 501 ps (zk_chest, large
build). zk_chest has 55,134 cells in the large build and 49,864 in the small
one. Neither top was synthesized on this tree. The small top (368,652 cells,
624 ps of slack) was last synthesized before zk_chest's filter and equalizer
were time-shared, and the large top before path selection.
`make pnr` runs one unit through the OpenROAD flow and checks its reports,
but no block has passed it yet: zk_tmcc routed with no DRC violation and
960 ps of setup slack at WC, and misses hold by 2.6 ps at WC and 1.8 ps at BC
after detailed routing (doc/synthesis.rst).
`make gate` simulates the zk_vit netlist from X in Icarus, and every output is
known after reset and matches the RTL on one bench test per build. Both zk_rs
netlists fail the same check, because a few packet-ring counter bits stay
unknown through reset. In the large build this makes `o_byte_ready` and two
`o_locked` bits unknown shortly before the first byte (doc/synthesis.rst).

The BER figures were measured on the bit-true model as it was before the
leading-edge timing was added to its zk_sync and before the averaged CSI
reference, and `make ber` was not run again since. The chain occupancy and
the DR-01 bounds in the chain were measured on the RTL at the start of the
previous release. The power figures come from this release's RTL after the zk_chest and zk_sync
changes.
