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
against the bit-true or reference model. The main path runs end to end: on
the large build, mode 1, GI 1/8, 13 segments of QPSK 1/2 (and 2/3 with a
carrier offset and +20 ppm), with parameters and frame timing forced by
register, the TS at `o_ts` equals the model's from the second multiplex frame
after decoding starts (`zk_demod` `main_qpsk12`, `main_qpsk23_offsets`). The
first multiplex frame is not delivered. The block is not complete: the
features below are missing, and doc/verification.rst lists every known
issue.

| unit | what works today, in its own bench |
|---|---|
| zk_sync | Farrow resampler, NCO, GI search for every mode and GI on the large build, CFO, +-100 ppm tracking with window slips, window moves, impulse detector |
| zk_fft | radix-4/2 engine with block floating point for 256 to 8,192 points, IFFT jobs, readout pruning, overrun |
| zk_pilot | carrier classification, pilot removal, integer offset (+-32 carriers), SP phase, CPE, CFO and SFO estimates, TMCC and AC extraction |
| zk_tmcc | DBPSK combining, sync word, frame lock, parameter sets, countdown flywheel, register commits, epochs |
| zk_chest | SP time interpolation, fixed frequency filter, equalization with reciprocal normalization, CSI, MER |
| zk_fdi | layer division, inverse inter- and intra-segment interleaving |
| zk_tdi | per-carrier delay lines in banked RAM, restarts, bank sleep |
| zk_demap | QPSK soft demapping, bit deinterleaving, depuncturing for all rates |
| zk_vit | shared K=7 decoder with per-layer contexts |
| zk_rs | sync lock, byte deinterleaving, energy-dispersal removal, RS(204,188) |
| zk_ts | packet queues, slot-map recombination, null insertion, stall catch-up, bank switching |
| zk_regs | APB4 registers, interrupts, table windows, shadow commit |

Not built yet: delay-profile path selection in zk_chest, 16QAM, 64QAM and
DQPSK demapping, and FFT butterfly pruning for partial reception.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, with the file lists `zk_demod_large.f` and `zk_demod_small.f` |
| `dv/` | testbenches (`dv/tb`), the Python reference model (`dv/model`), test cases (`dv/tests/cases`), mutant table (`dv/mutants`) |
| `doc/` | specification, starting with `doc/architecture.rst` and `doc/interface.rst` |
| `formal/` | SymbiYosys proofs |
| `syn/` | synthesis scripts |
| `sw/` | C register header |

## Running the checks

The tools are Verilator 5.052, slang, Yosys 0.69 with `read_slang`,
SymbiYosys, Verible and Python 3.11 with NumPy, SciPy and reedsolo. The test
command is

```
make test
```

`make lint`, `make elab`, `make mutants` and `make formal` run the other
checks, and `.ci/run` installs the Python packages and runs lint, elab, test
and mutants. doc/verification.rst describes the benches and the test plan.

## Measured results

Each figure comes from the bench named, run by `make test` (or
`make test BENCH=<bench>`). Unit benches use compressed sample spacing.

| target | requirement | measured | bench |
|---|---|---|---|
| FFT SQNR against double precision | at least 55 dB | 61.3 to 67.1 dB over 256 to 8,192 points, 62.8 dB or more for the IFFT | `zk_fft`, `zk_fft_small` |
| FFT busy clocks per symbol | at most 20% of the GI 1/32 symbol | 13,786 / 27,478 / 63,069 against 20,275 / 40,550 / 81,101 | `zk_fft` `busy` |
| FFT with the IFFT job | under 25% of the symbol | 18,586 / 37,018 / 86,196 against 25,344 / 50,688 / 101,376 | `zk_fft` `job` |
| Viterbi occupancy, 13 segments 64QAM 7/8 GI 1/32 | at most 65% | 58.6% at the configuration's input rate | `zk_vit` `occupancy` |
| channel-estimation SDR, 0/50 profile at C/N 20 dB | within 1 dB of the floating-point estimator | 24.68 against 24.69 dB static, 24.65 against 24.66 dB at 39.5 Hz | `zk_chest` `static_sdr`, `doppler_sdr` |
| 2 ms sink stall without loss | no loss at the worst configuration | no loss, with a 12-segment 64QAM 7/8 layer beside a 1-segment QPSK 1/2 layer and at 13 segments 64QAM 7/8 | `zk_ts` `stall_2ms_mixed`, `stall_2ms` |

`make synth` synthesizes each unit and the top for ASAP7 and times them at
the slow corner before placement. The top has 427,288 cells and 460 macros
and meets 2,563 ps with 777 ps of slack, and every unit meets it
(doc/synthesis.rst). The zk_ts pool's layer lists fail the memory check, and
placement and routing have not been run.

Not measured yet: BER after Viterbi, SDR on the 0/500 and 5:3:2 profiles, and
the partial-reception power ratio.
