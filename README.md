# zelkova-demod 0.9 (pre-release)

zelkova-demod is an ISDB-T channel demodulator IP for 6 MHz channels, written
in SystemVerilog. This is pre-release 0.9, because the release conditions
listed below are not all met yet. The block takes 12-bit baseband samples
from the tuner's decimator, decodes up to three hierarchical layers of DQPSK,
QPSK, 16QAM or 64QAM at code rates 1/2 to 7/8 in modes 1, 2 and 3, and
delivers the MPEG-2 transport stream on AXI4-Stream. It is controlled over
APB4 and has one level interrupt. It has one clock, specified at 390.1 MHz,
and targets ASAP7. The tables that the design does not fix, such as the
carrier randomization, the pilot and TMCC positions, the time-interleave
delays and the slot map, are loaded over APB at initialization. The 82 TMCC parity bits are passed to firmware undecoded, so
in that one respect the block is a subset of a full demodulator.

```
i_bb -> zk_sync -> zk_fft -> zk_pilot -> zk_chest -> zk_fdi -> zk_tdi
            ^         ^ |       |  \         |
            |         +-IFFT-+  |   +-> zk_tmcc (frame, parameters, epoch)
            +-- CFO, SFO, offset, first path, impulse --+
zk_tdi -> zk_demap -> zk_vit -> zk_rs -> zk_ts -> o_ts (AXI4-Stream)
APB4 <-> zk_regs (registers, interrupts, table bus to every unit)
```

The buffers are single-port RAMs behind `zk_spram`, which tiles the ASAP7
fakeram macros in synthesis. The datapath runs on gated clocks, one gate for
each group of registers with its own pending-work term (doc/power.rst). The
input `i_test_mode` opens every gate for a scan-inserted netlist and must be
held low in operation. The ports and registers are specified in
doc/interface.rst and the units in the other chapters of `doc/`, starting
with doc/architecture.rst.

## Release conditions

A release needs every condition below. The open ones are listed here, and
their figures are in Results.

| condition | state |
|---|---|
| every block passes `make pnr` (every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, at 390.1 MHz) | open. zk_regs of the small build and zk_demap of the large build pass on this tree and the present port budget, zk_demap of the small build misses hold by 1.8 ps, and the other units and builds do not yet pass |
| the full-size design is synthesized and timed (`make synth`) | open. Neither top was synthesized on this tree |
| the synthesized netlist passes one top-level test and leaves reset from X in Icarus with every control output known (`make gate`) | open. No top netlist has been simulated. The zk_vit and zk_rs unit netlists of both builds pass from X, zk_vit's on its RTL before the end marker of a switched stream |
| every target of the requirements is met | open. The BER, SDR, throughput and power targets and the CI run time are met by the figures below (the BER figures on the model before this tree's zk_pilot SP rules), but coverage was not measured on this tree. The power-down of idle zk_tdi banks is not met with the ASAP7 fakeram (Known issues) |
| every feature built, with no known data corruption or hang | open. Idle zk_tdi banks are not powered down (Known issues) |
| proofs, coverage, mutants and the long runs taken on one final tree | open. The mutants and the CI proofs ran in `.ci/run` at 26d14e0, this tree's RTL, and `ts_queue.sby` and the bounded `tdi.sby` at 72bc7bb, whose zk_ts and zk_tdi RTL is this tree's. 49 of the 55 long tests ran on this tree's RTL and passed, and six passed on earlier RTL only (doc/verification.rst). Coverage was not run on this tree |

## Builds

The build is chosen by its file list, `rtl/zk_demod_large.f` or
`rtl/zk_demod_small.f`. Both have the top module `zk_demod`.

| | large (full-seg) | small (one-segment) |
|---|---|---|
| segments | 13 | 1 (center segment) |
| FFT sizes | 2,048 / 4,096 / 8,192 | 256 / 512 / 1,024 |
| nominal clocks per sample | 48 | 384 |
| layers | A, B, C | A |
| time-deinterleaver cells | 1,048,576 (16 banks) | 131,072 (2 banks) |
| Viterbi radix-2 butterflies | 4 | 1 |
| TS packet pool | 192 places | 16 places |

## Building and testing

The tools are Verilator 5.052, slang, Yosys 0.69 with `read_slang`,
SymbiYosys, Verible, Icarus Verilog 13, the OpenROAD flow for ASAP7 (found
through `FLOW_HOME`) and Python 3.11 with NumPy, SciPy and reedsolo. The test
command is

```
make test
```

`.ci/run` installs the Python packages and then runs `make lint`, `make elab`,
`make power-flops`, `make formal-ci`, `make test` and `make mutants`. The
other targets run outside CI.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the top of each build, with the waivers in `rtl/lint.vlt` |
| `make elab` | Yosys reads each build and fails on a latch, combinational loop, undriven or multiply driven net |
| `make power-flops` | compares the committed flop tables of the power count with the RTL |
| `make test` | the benches under `dv/tb`, each with the tests of its `tests` file, and the model's self-tests (`make test BENCH=zk_rs` for one bench) |
| `make test-long` | the CI tests and the top-level runs of the `tests_long` files |
| `make test-xinit` | the CI top tests from two other seeds of the random initial state |
| `make formal`, `make formal-ci` | the SymbiYosys proofs under `formal/`, or the subset run in CI |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv`, each on a copy of the tree |
| `make coverage` | line, branch and cover-point coverage over the CI tests |
| `make ber`, `make csi-fade` | BER measurements on the model (hours of CPU) |
| `make sync-lock` | GI lock of the zk_sync model over long AWGN runs at low C/N (minutes) |
| `make offset-search` | integer offset search of the zk_pilot model over many acquisitions at low C/N (half an hour) |
| `make synth` | synthesis of each unit and the top for ASAP7, timed at the slow corner, with each unit's latest output, worst input slack and worst path from input to output |
| `make pnr UNIT=<unit>` | one unit through the OpenROAD flow and the checks of `syn/pnr_report.py`, whose report lists the port delays read back from the timing run |
| `make gate` | a zk_vit or zk_rs netlist replayed from X in Icarus against its RTL bench |

`make pnr` lays the design out unit by unit, from one config (`syn/pnr.mk`)
and one SDC (`syn/pnr.sdc`) shared by the units, so a path between units is
held by the port budget of doc/synthesis.rst. A unit's outputs must arrive
within 800 ps of the clock and its inputs are taken to arrive at 800 ps, so
the two parts of such a path add up to the period. The ready outputs that
follow the offered valid or tag (zk_vit, zk_chest) and their receivers are
split at 1,400 ps, and the resets arrive at 300 ps. doc/verification.rst
describes the benches, the test plan, the proofs, the mutants and the
coverage.

| folder | contents |
|---|---|
| `rtl/` | RTL and the two file lists |
| `dv/` | testbenches (`dv/tb`), the Python reference model (`dv/model`), test cases (`dv/tests/cases`), power count (`dv/power`), mutant table (`dv/mutants`), gate-level check (`dv/gate`), coverage report (`dv/coverage.py`) |
| `doc/` | specification and verification, in reStructuredText |
| `formal/` | SymbiYosys proofs |
| `syn/` | synthesis and layout configs, constraints and report scripts |
| `sw/` | C register header `zk_demod_regs.h` |

## Features

Each feature below is shown by the named top-level tests of the `zk_demod`
or `zk_demod_small` bench where their result is a pass. The tests compare the
TS at `o_ts` with the model's, packet by packet in transmit order with the
nulls of the slot map.
The large-build tests feed samples 24 clocks apart and the small-build tests
48 clocks apart, closer than nominal, unless the row says otherwise.

These run in `make test`, and dv/known_issues.txt lists none of them.

| feature | tests |
|---|---|
| register map, APB4 rules, interrupts, table loading from the model with read-back and refused writes | `apb_regs`, `apb_irq`, `tables`, `small_apb_regs`, and the wiring benches' `wiring`, `wiring_seed2`, `small_wiring` |
| 13 segments in mode 1 GI 1/8 with parameters and frame timing forced, multiplex frame 1 compared whole, at QPSK 1/2, at QPSK 2/3 with a 1.5 kHz carrier offset and +20 ppm, at 16QAM 3/4 and at 64QAM 7/8 (32 clocks a sample) | `main_qpsk12`, `main_qpsk23_offsets`, `main_16qam34`, `main_64qam78` |
| zk_demap and zk_vit equal to their bit-true models on the cells and steps they saw, and at most 1% of LLRs changed by the cell limit | `main_qpsk12`, `main_16qam34`, `main_64qam78` |
| the first multiplex frame after decoding starts delivered from its first error-free packet, and the same with `i_test_mode` high and every gate open | `main_qpsk12_first`, `main_qpsk12_first_test_mode` |
| three layers of QPSK 2/3, 16QAM 3/4 and 64QAM 7/8 sharing the one zk_vit, every block within the service bound of two blocks, and `MER_A` to `MER_C` each within 0.5 dB of the model's MER against the layer's own constellation | `hier_three_layers_mixed` |
| +100 ppm sampling offset, frame 1 compared whole across the window slips | `hier_ppm100` |
| `i_rst_n` and `DP_RESET` in mid-traffic, with a sample and an access in the first cycle after each | `rst_traffic`, `dp_reset_traffic`, `small_rst_traffic` |
| `DP_RESET` with the sink stalled mid-packet | `dp_reset_ts_stall`, `dp_reset_ts_stall_decoded` |
| random `tready`, a four-slot stall with catch-up, and a 2 ms stall without loss | `ts_backpressure`, `ts_stall_2ms` |
| small build, partial reception of the center segment in mode 2 GI 1/16, multiplex frame 1 compared whole | `small_main_mode2` |
| a commit written while `CTRL.DP_RESET` stays 1, applied whole at the release (`PARAM_SWITCH`, `EPOCH` 1, `TMCC_CURRENT_A..C` as forced) on both builds | `commit_under_reset`, `small_commit_under_reset`, and the wiring benches' `commit_dp_reset`, `small_commit_dp_reset` |
| the first slot-map bank switch after a start, at the output frame of the first switch, or `CFG_SLOT_BANK` when no bank is ready | `small_bank_first_switch`, `small_bank_first_switch_unready` |

These run in `make test-long`. All but six passed on this tree's RTL.
`hier_mode3_ti`, `hier_switch_mixed_i2` and `hier_broadcast` last passed at
58f3b9d, before the zk_pilot SP decision and the zk_tmcc layout choice,
`hier_sp_one_coherent` with the first of these only, and the two mode-2
`small_acquire_*` tests with the second only (doc/verification.rst gives the
clocks and figures of each run).

| feature | tests | result |
|---|---|---|
| acquisition with nothing forced, three layers | `hier_acquire` | pass, with its expected list corrected to the first-frame rule of doc/rs.rst |
| acquisition with nothing forced, 13 DQPSK segments, and a DQPSK center segment beside 12 coherent ones in partial reception | `acquire_dqpsk13`, `acquire_dqpsk_a` | pass |
| acquisition with the segment layouts unknown: one QPSK segment beside twelve DQPSK at an SP lock count of 1, 13 DQPSK segments at 15.3 dB with drawn pilot positions and no SP lock, a DQPSK and 16QAM signal with drawn positions, and a QPSK partial-reception segment beside 12 DQPSK in mode 2 at an SP lock count of 1 | `hier_sp_unknown_one_coherent`, `hier_sp_unknown_dqpsk13`, `hier_acquire_mixed`, `hier_acquire_partial_mode2` | pass. All but `hier_acquire_mixed` fail on the RTL before the SP decision margin |
| small build, acquisition with nothing forced at 384 clocks a sample on a QPSK center segment, the sent set acquired with no `CFG_TMCC_CODE` or `PARAM_MISMATCH` and every raw TMCC frame as sent, in mode 1 with the model's and with drawn pilot positions and in mode 2 GI 1/32 with two drawings | `small_acquire_model_mode1`, `small_acquire_drawn_mode1`, `small_acquire_drawn_mode2`, `small_acquire_redrawn_mode2` | pass. The two mode-1 tests ran on this tree, the two mode-2 tests on the RTL with the zk_tmcc rule and before the zk_pilot SP decision change. Three of the four fail on the RTL before the zk_tmcc rule (`small_acquire_drawn_mode2` passes there) |
| integer carrier offset of -4 carriers at GI 1/16 found by the first decision, then offset lock and decoding | `acquire_offset_m4` | pass |
| countdown switch of layer B's code rate and segment count while layer A streams without loss, also with the last countdown field erased | `hier_switch_b`, `hier_switch_b_erased` | pass |
| countdown switch of layer B's modulation and segment count | `hier_switch_b_mixed` | pass |
| switch into partial reception during decoding, and out of it, also with a 64QAM 7/8 center segment delivered without error, and out of it with a DQPSK center segment, where SP lock becomes required at the switch | `hier_partial_switch`, `hier_partial_leave`, `hier_partial_switch_64qam`, `hier_partial_leave_64qam`, `hier_partial_leave_dqpsk`, `hier_partial_leave_dqpsk_ab` | pass |
| a `FRAME_EN` and `PARTIAL_RX` commit written under `DP_RESET` and released while samples flow | `commit_under_reset_frame` | pass |
| the unit boundaries equal to the bit-true chain in mode 1 and mode 2 | `boundary_qpsk12`, `boundary_qpsk23_offsets`, `boundary_mode2` | pass |
| path selection on a transmitter handover | `path_handover` | pass |
| path selection on the 1:1 0/500 echo and on an 813-sample echo in mode 3 | `path_echo500`, `path_echo813` | pass |
| partial-reception power count and idle gates, 32 clocks a sample | `power_partial`, `power_partial_qpsk12` | pass |
| zk_vit occupancy at nominal spacing | `throughput_64qam78` | pass |
| time interleaving in mode 2 at I = 2 and in mode 3 at I = 1, with bank sleep (chip enables blocked, contents lost in the simulation model only) | `hier_mode2_ti`, `hier_mode3_ti` | pass |
| a two-symbol impulse at I = 4 recovered error-free | `hier_impulse_i4` | pass |
| symbol overrun and restart | `overrun` | pass |
| countdown switches of layer A from 64QAM to DQPSK and back while layer B streams, A's last frame before each switch error-free, I = 0 | `hier_switch_a_dqpsk`, `hier_switch_a_coherent` | pass |
| a streaming layer at I = 2 in a coherent group that turns mixed at another layer's switch, the switched layer's old stream delivered to its end | `hier_switch_mixed_i2` | pass |
| the broadcast configuration: mode 3 GI 1/8, A QPSK 2/3 on the partial-reception segment at I = 4, B 64QAM 3/4 on 12 segments at I = 2, AWGN 25 dB, 200 packets of each layer and `MER_A`, `MER_B` within 0.5 dB of the model | `hier_broadcast` | pass. 23.21 and 23.27 dB against the model's 23.35 and 23.38 dB |
| `DP_RESET` and `i_rst_n` under three-layer traffic | `dp_reset_three_layers`, `rst_three_layers` | pass |
| three QPSK layers in partial and in full reception | `hier_three_layers`, `hier_three_layers_full` | pass |
| loss of lock and re-acquisition, the loss within the detection bound of doc/sync.rst | `lock_loss` | pass. `GI_LOCK` low 36,586 samples after the noise starts, against a bound of 149,762 |
| GI lock held on the samples of a `make ber` QPSK 1/2 point at 4.8 dB at which the former bit-true zk_sync lost lock, zk_demap and zk_vit equal to their bit-true models | `lock_qpsk12_cn48` | pass. It also passed with the former monitor, so at the top it shows that the lock holds, not that the former rule lost it there |
| `MER_A` within 0.5 dB of the model for 13 segments of QPSK 1/2, 16QAM 3/4 (20 dB) and 64QAM 7/8 (26 dB) | `mer_qpsk`, `mer_16qam`, `mer_64qam` | pass |
| a stall past the absorbed length, with counted drops | `ts_stall_drop` | pass |
| small build in modes 1 and 3, and acquisition with nothing forced but `PARTIAL_RX` at a -20-carrier offset | `small_main_mode1`, `small_main_mode3`, `small_acquire_mode1` | pass |
| SP lock with one coherent segment beside twelve DQPSK segments, the coherent one last or on the partial-reception segment | `hier_sp_one_coherent`, `hier_sp_one_coherent_partial` | pass |
| a countdown switch that restarts every running layer takes the new slot-map bank at the output frame of the new epoch (small build) | `small_bank_countdown_restart` | pass |

## Results

Each figure names the make target that measured it. Unit benches use
compressed sample spacing. Where the requirements give no figure, the target
column names the design budget that the test checks.

| figure | target | measured | make target |
|---|---|---|---|
| BER 2x10^-4 after Viterbi, QPSK 1/2, mode 1 GI 1/8, AWGN | at most 0.5 dB above the double-precision model | met. Bit-true crossing 4.90 dB against 4.74 dB (0.15 dB), 1,160 and 1,087 errors either side (769 and 1,039 in double precision), no loss of GI lock in any bit-true run | `make ber` |
| the same, 16QAM 3/4 | the same | met. Bit-true crossing 13.93 dB against 13.77 dB (0.16 dB), 1,236 and 866 errors either side (1,425 and 739 in double precision) | `make ber` |
| the same, 64QAM 7/8 | the same | met. Bit-true crossing 21.65 dB against 21.47 dB (0.18 dB), 4,635 and 778 errors either side (2,978 and 4,150 in double precision) | `make ber` |
| SDR, 1:1 0/50, mode 1 GI 1/4, C/N 20 dB | within 1 dB of the floating-point model of the same estimator | 24.69 against 24.70 dB static, 19.12 against 19.12 dB at 39.5 Hz Doppler | `make test` (`zk_chest` `sdr_11_50_*`) |
| SDR, 1:1 0/500 | the same | 11.68 against 11.68 dB static, 12.06 against 12.06 dB at 39.5 Hz | `make test` (`zk_chest` `sdr_11_500_*`) |
| SDR, 5:3:2 0/250/500 | the same | 15.18 against 15.18 dB static, 20.27 against 20.27 dB at 39.5 Hz | `make test` (`zk_chest` `sdr_532_*`) |
| zk_vit occupancy, 13 segments 64QAM 7/8 GI 1/32 | at most 65%, no TS buffer overflow | 58.60% at the configuration's input rate | `make test` (`zk_vit` `occupancy`) |
| the same in the chain at nominal spacing | at most 65%, no TS buffer overflow | 58.62% over 2,676 blocks, no drop or overrun, on this tree | `make test-long` (`throughput_64qam78`) |
| partial-reception power, large build | at most 35% of the enabled flop-cycles and 10% of the zk_tdi accesses of full 13-segment 64QAM decoding | 14.6% (91.2 M against 623.9 M flop-cycles per symbol) and 7.7% (476 against 6,188 accesses at I = 4), no gate enabled in the idle states, and 26.1% against 13-segment QPSK 1/2, on this tree | `make test-long` (`power_partial`, `power_partial_qpsk12`) |
| FFT SQNR against double precision | at least 55 dB | 66.2 to 67.0 dB over the whole band, 60.6 dB or more on pruned ranges, 62.8 dB or more for IFFT jobs | `make test` (`zk_fft`, `zk_fft_small`) |
| FFT busy clocks per symbol, modes 1 / 2 / 3 | design budget of 20% of a GI 1/32 symbol, 20,275 / 40,550 / 81,101 | 13,786 / 27,478 / 63,069, pruned 10,177 / 21,973 / 46,524 | `make test` (`zk_fft` `busy`, `busy_pruned`) |
| FFT with the delay-profile IFFT job | design budget of 25%, 25,344 / 50,688 / 101,376 | 19,989 / 39,825 / 91,811 with the N/4 job, pruned 10,726 / 23,301 / 49,132 with the narrow job | `make test` (`zk_fft` `job`, `job_narrow`) |
| zk_demap clocks per 64QAM cell | design budget of 12 | 9.97, and 11.96 with six delayed branches | `make test` (`zk_demap` `throughput_64qam`, `throughput_64qam_six`) |
| 2 ms sink stall | design review case DR-09, no loss at the worst configuration | no loss in zk_ts at the worst configuration and at 13 segments 64QAM 7/8 | `make test` (`zk_ts` `stall_2ms_mixed`, `stall_2ms`) |
| LLRs changed by the +-127 cell limit at the BER target points | design limit of 1% (doc/demap.rst) | 0.10%, 0.30% and 0.03% | `make ber` |
| BER over a 10 dB flat fade of eight symbols, QPSK 1/2, I = 4, C/N 4.9 dB | none | 4.0x10^-4 with the averaged CSI reference against 7.3x10^-4 with the per-symbol one, one seed, GI lock kept through the fade at the reset values | `make csi-fade` |
| GI lock at 3.77 dB, 1 dB below the double-precision QPSK 1/2 crossing, AWGN, reset values | design review case DR-38, no loss over 20,000 locked symbols in mode 1 at every guard and in mode 3 at GI 1/32 | no loss in any of the five, highest failure score 6 of its limit of 16 (mode 1 GI 1/8, 1,733 failed blocks) | `make sync-lock` |
| synthesis at the slow corner | one clock of 390.1 MHz (2,563 ps) on both builds | every unit of both builds meets it before placement and passes the memory check, least slack 33 ps (zk_rs's `o_byte_ready`, large build, 767 ps after the clock). Neither top was synthesized on this tree: with the earlier port delays of 513 ps the small top met it with 624 ps before zk_chest was time-shared, the large top with 777 ps before path selection | `make synth` |
| layout | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | met on this tree and the present port budget by zk_regs of the small build (every net routed, no DRC violation, 73.8 ps setup slack at WC and 11.3 ps hold slack at BC) and zk_demap of the large build (every net routed, no DRC violation, 169.8 ps setup slack at WC and 0.9 ps hold slack at BC, with a macro halo of 5 um after its second attempt failed in clock tree synthesis), with the port delays of the budget read back in the report. zk_regs of the large build passed on the same budget (85.3 ps setup at WC, 10.3 ps hold at BC) on an earlier tree, before its commit is kept under `DP_RESET`, and was not laid out again. zk_tmcc (large) is listed with its first attempt (no DRC violation, 960 ps setup slack at WC, hold missed by 2.6 ps at WC and 1.8 ps at BC); its third run, after the hold-uncertainty and core changes, and zk_vit's second attempt, reached the first iteration of detailed routing (1,043 and 606 ps setup, 15.2 and 15.9 ps hold after global routing, worst of both corners) and did not finish. zk_fft's first attempt was stopped in detailed routing to free memory. These runs used the earlier port delays of 513 ps. On the present port budget zk_fdi (large) failed setup by 21.3 ps after global routing on its second attempt (`i_rst_n` to `o_tbus_rsp`, 471 ps from port to port against 450 ps) and was stopped in detailed routing. zk_sync (large) had 4.85 ps of setup slack after global routing in both of its attempts, and both routers were stopped by the kernel for lack of memory, the second at 17.8 GB. zk_demap of the small build routed with no DRC violation and 151.9 ps of setup slack at WC but missed hold by 1.8 ps at BC on its first attempt. zk_ts (large) was stopped 90% into its first iteration of detailed routing (7,431 violations, 14.9 GB) when the machine's memory ran short beside the CI run. zk_ts (small) failed in clock tree synthesis on its second attempt, on the earlier port delays. No other unit was laid out | `make pnr` |
| gate-level simulation | the netlist passes one top-level test and leaves reset from X with every control output known | not met. The zk_vit and zk_rs netlists of both builds each pass one bench test from X with every output known and equal to the RTL (zk_rs 100,700 and 43,582 clocks compared). No top netlist has been simulated | `make gate` |
| coverage | 90% of lines and of branches in every unit, and the test plan's cover points | not measured on this tree. An earlier tree, with the earlier report, met it on the measured units with at least 94.1% of lines (zk_rs) and 93.9% of branches (zk_chest), every cover point hit and all 384 CI tests run, `rtl/pkg` not measured and arms that end in a `return` counted as not hit | `make coverage` |
| CI run time | about half an hour | met. 36 minutes for `.ci/run` on a fresh clone at 26d14e0 (this tree's RTL and benches) with an empty home directory on the 8-core machine beside a layout router and six long runs (lint, elab, flop tables, proofs, 483 tests, 46 mutants). An earlier tree took 20 minutes on the idle machine | `.ci/run` |

The BER figures come from `make ber` on the model before this tree's zk_pilot
SP power and decision rules, which change only the SP phase decision, and
were not measured again. That model has the
leading-edge timing and the failure-score lock monitor in its zk_sync and the
averaged CSI reference (doc/model.rst). Two processes of one job each ran on
the same results folder and were stopped once every crossing held 500 errors
on each side. Whether the RTL keeps lock on the samples of the QPSK 1/2 points
that lost it under the former rule was not run.
Without path selection the unshifted filter gives
-0.34 dB of SDR on the 0/500 profile and 3.59 dB on the 5:3:2 profile
(`zk_chest` `fixed_11_500_static`, `fixed_532_static`).

## Known issues

doc/verification.rst lists the known issues with their reasons. The ones that
matter when the block is integrated are these.

| item | in short |
|---|---|
| long runs | coverage did not run on this tree, and six of the 55 long tests passed on earlier RTL only. Switches at the top with time interleaving run in mode 2 at I = 2 only, with QPSK and 16QAM layers |
| layout and timing | of the units only zk_regs (small build on this tree, large build on an earlier one) and zk_demap (large) have passed `make pnr`, zk_demap with 0.9 ps of hold slack at BC, zk_tmcc misses hold by 2.6 ps (before its segment layout choice), zk_demap (small) misses hold by 1.8 ps, zk_sync's router needs more memory than the machine gives beside other work (4.85 ps setup after global routing, two attempts), zk_vit, zk_tmcc, zk_sync, zk_ts (large), zk_fft and zk_fdi did not finish detailed routing, zk_ts (small) failed in clock tree synthesis, zk_fdi misses setup by 21.3 ps on its reset-to-output paths under the present budget, and the large top was last synthesized before path selection |
| port budget | zk_rs's `o_byte_ready` is combinational and reaches its port 767 ps after the clock before placement (large build), beyond the 750 ps that `make pnr` allows with its setup uncertainty. It was not made faster without changing the handshake's cycle behaviour, and zk_rs was not laid out. The budget gives the wires between units at the top no time beyond a 5 fF load |
| gate level | no top-level test has run on a netlist |
| coverage | the whole-suite figures come from an earlier tree and the earlier report, and the report that sums `verilator_coverage`'s output has run on nine unit benches only |
| BER and GI lock | each crossing rests on one set of seeds per process, and a layer of a mixed coherent group was not measured |
| CSI | CSI clamps at 15 on 25% of QPSK cells at the BER point, and after a lasting 12 dB level step the averaged reference takes 78 symbols to come within 1 dB |
| mixed coherent groups | QPSK and 16QAM cells of a mixed group are rounded twice (on the 64QAM scale in zk_chest, on their own in zk_fdi), at a BER cost that was not measured |
| low input level | 12 dB below normal input costs 5.6 dB of SDR against the double-precision estimator |
| long echoes | SDR on the 0/500 and 5:3:2 profiles meets its target but is low for 64QAM |
| first frame after a start | a layer loses its first frame when four or more sync bytes after its frame-start byte are wrong (not tested) |
| change of receive choice | a `PARTIAL_RX` commit written after symbol 0 of the new frame leaves that symbol pruned (doc/interface.rst forbids that timing). Leaving partial reception with a DQPSK center segment passes at the top with forced frame timing only, so `FRAME_LOCK` from the TMCC search is not held across it in any run |
| LOCK_LOST without a loss | an `SP_LOCK` fall while SP lock is not required (no coherent segment received, as when pruning to a DQPSK center segment removes the last SPs, after which a held SP lock falls because no SP power decides) sets `LOCK_LOST`, although nothing restarts and layer A streams on. Firmware that re-acquires on every `LOCK_LOST` would drop a good stream, so doc/acquisition.rst (Loss of lock) tells how to recognise the case. A `FRAME_EN` commit while `FRAME_LOCK` is high does the same with `FRAME_LOCK` (found by reading the RTL). No test makes the SP lock fall while it is not required |
| parameter forcing | a `DP_RESET` after a commit has taken effect, with no new commit, leaves zk_sync on the forced mode and guard while zk_tmcc returns to unforced parameters and frame timing, and a commit waiting for a frame boundary is dropped. Firmware commits again after each `DP_RESET` (doc/interface.rst). A commit that clears `FRAME_EN` while frame timing is forced sends zk_tmcc back to its frame search, and the frame decoded meanwhile is lost: in `small_bank_countdown_restart` multiplex frame 1 had no output frame and its 12 packets of A counted in `RS_UNCORRECTABLE` on a clean signal. Keeping the forced timing until zk_tmcc has its own frame lock was not looked into |
| integer offset search | `make offset-search` (bit-true `zk_pilot` model, 4.9 and 3.9 dB): on the small build in mode 1, 9 to 25% of first decisions are wrong, 3 of 5,200 acquisitions locked on a wrong offset, and a held offset lock fell 11 times in 32,533 symbols, each fall a restart of every layer. The large build in mode 1 made no wrong decision |
| SP search with the layouts unknown | until the segment layouts are known, an SP decision needs its candidate to lead by four times the spread of the other three powers. The bit-true model saw no false SP lock in 335,664 symbols of 13 DQPSK segments from 3 dB to no noise, but the rule allows a rare one, which falls through the hysteresis and after frame lock raises `LOCK_LOST`. Beside one coherent segment of thirteen, the SPs decide in only 4 to 18% of the symbols at 13 dB and below, so that SP lock comes late or not at all before the layouts are known (`make sp-search`, doc/model.rst) |
| TMCC before the layouts are known | a segment's layout is chosen from an exact and unerased B1 to B19 of one layout, so `SYNC_TOLERANCE` applies only from the confirmation on, and a frame in which no segment has such a head does not start the search. Data that match the head by chance cost a frame. AC bits still take both layouts' positions until the layouts are known, and B17 to B19 of a raw frame with both segment types are the sign of the mixed sum (doc/tmcc.rst). The zk_tmcc fault that this rule mends was shown on the small build and in the zk_tmcc bench only |
| CPE at a change of carrier range | the CPE is held, so the output phase steps once by one symbol's residual drift. The top tests with a 64QAM center segment did not show the former loss at 24 clocks a sample, so the rule rests on the `zk_pilot` tests `mode1_range_switch` and `mode1_abandon_phase`. |
| first packet of a stream | the first 120 cells of a started or restarted layer carry the bit deinterleaver's fill erasures (doc/demap.rst), so at every rate but QPSK 1/2 the first information bits of the stream are lost. Their branch-0 bytes leave in packet 11, the first packet delivered, which is then corrected with no noise (7 bytes at 64QAM 7/8 in `hier_partial_switch_64qam` and `hier_partial_leave_64qam`, 5 to 7 in model runs) and keeps a margin of 1 to 3 bytes, so at low C/N it is more often flagged. A starting DQPSK layer has its whole first symbol erased (doc/demap.rst), so with 8 or more segments at rate 1/2 its packet 11 leaves uncorrectable on a clean signal, as `hier_sp_one_coherent` shows |
| DQPSK and coherent switches | the held columns and the delay-profile job rule at a change between DQPSK and a coherent modulation are checked in the `zk_chest` bench, and at the top by layer A's switches at I = 0 only. The model's double-precision receiver keeps the old parameter set for the layer that such a switch leaves unchanged, so it does not decode B after the switch and those tests take B's expected packets from the transmitter |
| window moves | at start-up the window can move twice where once would do, and a first path more than about 43 samples from G/8 can be read as its alias |
| lock hysteresis | the GI lock decides on a failure score whose limit is 4 or 16 times `LOCK_HYSTERESIS`, so a real loss takes up to 17 symbols to detect, or 65 while frame or SP lock holds (four times as many periods in the small build); values below the reset value of 4 were not run at low C/N. At guards of 256 samples or more, where the block position follows the leading edge measured against the previous block's peak, a signal with every other symbol replaced by noise lost GI lock after 23 symbols in a probe of the `zk_sync` bench (mode 1 GI 1/8), so `gap_lock` runs at GI 1/16 |
| FFT pruning | pruned outputs follow the pruning rule of doc/fft.rst rather than the unpruned transform, and the ten bins around DC reached 55.8 dB in a model probe |
| power | zk_pilot's gate stays open while zk_chest paces its output, and the power count is valid only with `i_test_mode` low |
| zk_tdi bank power-down | not met. A sleeping bank only has its chip enables blocked, because the ASAP7 fakeram macros have no power-down or retention pin, so idle banks are not powered down as the requirements ask. The loss of contents in sleep exists in the simulation model only (doc/tdi.rst) |
| small build | the top tests run samples 48 clocks apart rather than 384 and without time interleaving, and a set without a partial-reception segment gives no configuration error |
| top-level test plan | the CI top tests run mode 1 (mode 2 on the small build) with I = 0, countdown switches at the top run at I = 0, the impulse runs on QPSK layers only, and TMCC frame-lock loss and a wrong current set for two frames are tested in the zk_tmcc bench only |
| table values | several table contents of the model (TMCC and AC positions and randomization in modes 2 and 3, pilot PRBS seeds per segment) are the model's own construction (doc/model.rst), and the energy-dispersal PRBS is not clocked during sync bytes, which the reference documents at hand do not settle |
| formal | all proofs but three zk_ts tasks run with the clock gates open, the zk_ts pool and zk_tdi proofs are left out of CI for their run time, and the zk_tdi proof is bounded (150 steps without stalls, 59 with free stalls) |
