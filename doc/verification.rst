Verification
============

Verification rests on one reference model and on self-checking SystemVerilog
testbenches. The Python model (``dv/model``, described in doc/model.rst) holds
the transmit chain of the reference documents, the channels and a
double-precision receiver. Its bit-true part (``dv/model/zkmodel/bittrue``)
follows the fixed-point chapters of doc/ and was written from them alone,
without the RTL. Expected values come from the model or from an independent
implementation (reedsolo for RS), never from the RTL.

Each unit bench computes its expected values in its generator
(``dv/tb/<bench>/gen.py``). Where that generator was written by the unit's
designer, the bench also recomputes every expected value with the bit-true
model and stops before simulation on any difference. This holds for zk_fft,
zk_vit, zk_pilot, zk_tmcc, zk_demap and zk_fdi. zk_chest's generator is
compared with the bit-true model by ``test_bittrue_chest`` on four of its
tests. zk_tdi and zk_ts check their outputs inside the testbench against
models in SystemVerilog and Python written from their chapters by the units'
designers, and zk_tdi's chapter has a separate model in
``bittrue/tdi.py`` with its own self-test. zk_regs is checked against
doc/interface.rst by its bench.

Running the tests
-----------------

``make test`` builds every bench under ``dv/tb`` with Verilator and runs the
tests listed in each bench's ``tests`` file in parallel, then runs the model's
self-tests under ``dv/model/tests``. ``make test BENCH=zk_rs`` runs one bench,
and ``python3 dv/run_tests.py zk_rs:<test>`` runs one test. Every test is
built with assertions on, ``--x-assign unique`` and ``--x-initial unique``,
and runs with random initial state from the seed in its ``tests`` line. A test
passes only if the simulation exits cleanly and prints ``TEST PASSED``. Every
bench has a cycle watchdog that ends the test with ``$fatal``. The runner
prints one line per test and a closing ``N passed, N failed`` line. A test
named in ``dv/known_issues.txt`` is reported on its own line and is not
counted, and is listed below.

A bench may also have a ``tests_long`` file. Its tests are top-level runs too
long for CI (up to 100 M clocks). ``make test-long`` runs them with the CI
tests, and ``python3 dv/run_tests.py zk_demod:<test>`` runs one of them.
``make ber`` runs the BER measurement of the model (``dv/model/ber.py``),
which takes hours of CPU and is not run in CI.

``make lint`` runs ``verilator --lint-only -Wall`` and slang on the top of
each build, with the waivers in ``rtl/lint.vlt`` and the Makefile (each has its
reason beside it). ``make elab`` reads each build into Yosys with
``read_slang`` and fails on any latch, combinational loop, undriven or
multiply driven net. ``make mutants`` runs the mutant table. ``make formal``
runs the SymbiYosys proofs under ``formal/``. ``.ci/run`` runs lint, elab,
test and mutants.

Benches
-------

Benches named ``*_small`` run the same testbench on the small build. The
budget is the cycle watchdog of the bench's longest test.

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - bench
     - checks
     - budget (clocks)
   * - ``zk_spram``, ``zk_spram_tiled``
     - random reads and writes against an array model for a deep, a wide and a
       flop array, sleep and rewrite, once on the plain model and once through
       the ASAP7 macro tiling
     - 0.2 M
   * - ``zk_regs``
     - reset values, APB wait states and idle cycles, PSLVERR, byte strobes,
       W1C against events, interrupts, shadow commit, table windows through a
       bench owner with random delays, slot-map bank state, each reset alone in
       mid-traffic and an access in the first cycle after it
     - 0.4 M
   * - ``zk_sync``, ``zk_sync_small``
     - every sample to zk_fft against a model of the NCO and resampler, mode
       and GI for all twelve combinations, coarse timing, CFO, tracking at
       +-100 ppm with window slips counted, window moves on the fixed grid,
       window placement from the first path with its margin, a 40-sample
       handover at GI 1/32 (one move, lock held), the 1:1 0/500 echo at GI 1/4
       locked on the leading edge, forces, DP reset, lock loss and
       re-acquisition, impulse detector
     - 3 M
   * - ``zk_fft``, ``zk_fft_small``
     - bit-exact against the bit-true model, SQNR against double precision per
       size and for the IFFT job, butterfly pruning bit-exact against the
       chapter's pruning rule and within 0.01 dB of the unpruned SQNR, busy
       clocks and buffer accesses per mode pruned and unpruned with the N/4 and
       the narrow N/32 job (DR-13), prune switches between symbols, mode
       switches, overrun, both resets mid-symbol and in pruned passes, no flop
       group or buffer enabled while idle
     - 4 M
   * - ``zk_pilot``, ``zk_pilot_small``
     - every carrier, tag, TMCC item, offset, CFO and SFO report and lock
       against the chapter, integer offsets of +6, -20 and +30 (DR-03), SP
       phase, CPE, window-move derotation, impulse, pruning, DP reset
     - 3 M
   * - ``zk_tmcc``, ``zk_tmcc_small``
     - acquisition, countdown switch at the wrap, the last frame's field erased
       or read wrong (DR-17), impulse over the sync word (DR-06), a wrong
       current set for one frame and for two, commit switch, reserved code, DP
       reset
     - 4 M
   * - ``zk_chest``, ``zk_chest_small``
     - every IFFT job point, path report and cell bit-exact against the
       chapter through profile, threshold, first and last path and filter
       shift, with threshold changes and a path that crosses the threshold,
       narrow jobs in pruned ranges, the 813-sample echo in mode 3, SDR against
       the floating-point version of the same estimator at C/N 20 dB for the
       0/50, 0/500 and 5:3:2 profiles static and at 39.5 Hz Doppler, the fixed
       filter on the long profiles, CSI 0 in deep fades of the estimate and on
       impulse symbols, DQPSK, modes 2 and 3, pruning, both resets. The
       generator's expected jobs, reports and cells were compared job by job
       with the separate bit-true model (``test_bittrue_chest``) on five tests
     - 1.2 M
   * - ``zk_fdi``
     - every output cell and tag for one, two and three layers, partial
       reception, split coherent and differential groups, epoch and mode
       switches, missing segments, table writes refused while in use, both
       resets, and small-build sizes
     - 1 M
   * - ``zk_tdi``
     - every carrier exactly D symbols late for every mode and interleaving
       length, random pointer RAM, restart of one segment while others stream,
       region overflow, table writes refused while in use, bank sleep, access
       counts, both resets, small-build sizes
     - 4 M
   * - ``zk_demap``, ``zk_demap_small``
     - every LLR pair bit-exact for QPSK, 16QAM, 64QAM and DQPSK at each code
       rate, DQPSK in modes 1 to 3 and behind another layer, one and three
       layers of mixed modulation, restarts, epoch changes between
       modulations, backpressure, both resets, table writes refused while in
       use (also during full-rate streaming), frame number and epoch on every
       step, clocks per cell for each modulation
     - 1 M
   * - ``zk_vit``, ``zk_vit_small``
     - error-free decoding at each code rate with erasures, bit-exact against
       the bit-true model at moderate C/N, layer contexts under random
       valid/ready, ring-full backpressure, restarts, both resets, traceback
       tie-break, occupancy
     - 6 M
   * - ``zk_rs``, ``zk_rs_small``
     - every byte and flag against reedsolo and the chapter with 0 to 8 and 9
       or more symbol errors, miscorrection, sync lock and its loss, byte
       deinterleaver fill and the first frame delivered from it
       (``first_frame``), restart, tables, both resets, backpressure, bytes
       per clock
     - 4 M
   * - ``zk_ts``, ``zk_ts_small``
     - TS order, nulls and flags against a slot-level model, random tready,
       a 2 ms stall without loss at the worst configuration, the shared pool
       held by one layer while another streams, a full pool, a longer stall
       with counted drops (DR-09),
       DP reset with the sink stalled mid-packet (DR-08, DR-18), bank switches
       (DR-04, DR-16), late packets, placement by frame number and skip count
       (``late_frame_start``, ``part_frame``, ``first_frame_missing``), both
       resets
     - per test, one frame past the last expected packet
   * - ``zk_demod_wiring``, ``zk_demod_wiring_small``
     - outputs quiet and PREADY low through reset, a register read across the
       end of reset, one entry of each table through its window, samples
       reaching zk_sync after DP reset
     - 0.3 M
   * - ``zk_demod``
     - written from doc/interface.rst and the model without the RTL: every
       register's reset value and access, interrupts, table loading from the
       model's load file with read-back and refused writes, i_rst_n and
       DP_RESET in mid-traffic with a sample and an access in the first cycle
       after each, DP_RESET with the sink stalled mid-packet, random tready
       and stalls, and the main path (13 segments QPSK 1/2 and 2/3, forced
       parameters and frame timing) against the model's TS from packet 11 of
       the first multiplex frame, with AXI4-Stream and APB checks in the sink
       and driver. ``main_qpsk12``, ``main_16qam34`` and ``main_64qam78``
       also replay the bit-true zk_demap and zk_vit models on the cells and
       steps each unit saw (``+unit_check``). ``ts_stall_2ms`` stalls the sink
       for 780,200 clocks with no loss. ``hier_three_layers_mixed`` and
       ``hier_ppm100`` are described below. In ``tests_long``: every unit
       boundary against the bit-true chain (``boundary_*``), a stall past the
       absorbed length, both resets under three-layer traffic, loss of lock,
       a symbol overrun, path selection (``path_*``), DQPSK acquisition, the
       zk_vit occupancy at nominal spacing and the longer hierarchical tests
     - 35 M (CI), 100 M (long)
   * - ``zk_demod_small``
     - register map and both resets in mid-traffic, and the main path on
       partial reception (layer A QPSK 1/2 on the center segment, B on the
       other 12, forced parameters and frame timing) in mode 2 against the
       model's TS. Modes 1 and 3 and acquisition with nothing forced but
       ``PARTIAL_RX`` at a -20-carrier offset (DR-03) are in ``tests_long``
     - 10 M (CI), 18 M (long)
   * - model self-tests
     - transmit then receive error-free for every mode, GI, modulation and
       rate, interleaver inverses, RS against reedsolo, TMCC round trip,
       channels, switching, and each bit-true model against its chapter
     - 3 minutes each

Top-level hierarchical tests
----------------------------

The ``hier_*`` tests of the ``zk_demod`` bench run the hierarchical features
through the whole chain from the model's samples (``gen_hier.py`` and
``zk_demod_hier_tests.svh``). Samples are 24 clocks apart. Firmware loads the
model's tables and sets ``TS_START_DELAY`` to cover the slowest layer: one
packet of its decoded bits plus one Viterbi block fill, plus four symbols.
Each test compares the TS with the model's from the first error-free data
packet on, packet by packet in transmit order with the nulls of the slot
map, and requires the first data packet of its first whole frame to be
compared. The frame before the first whole one is compared where zk_rs
delivers it. While a layer refills after a switch, its slots may carry a
null or an errored packet of the layer, and an error-free packet there must
still be the one sent.

Every test also watches zk_vit at its ports in ``rtl/zk_demod.sv``. A block
of a layer is complete when the layer's ring holds its last tail step
(step 1,088 + 1,024 n, counted from the layer's start), and it leaves as 128
bytes of that layer in a row. A block of another layer that leaves after a
block was complete, and was itself completed after it, certainly began after
it. The test fails when more than two such blocks come before the waiting
block, when a block leaves before its steps are in the ring, or when bytes
of two layers mix inside a block. The forced tests also compare
``o_bank_sleep`` of zk_tdi with the banks that the layers' delays use
(doc/tdi.rst) once the compared frame has begun.

.. list-table::
   :header-rows: 1
   :widths: 22 58 10 10

   * - test
     - stimulus and checks
     - clocks
     - run by
   * - ``hier_three_layers``
     - mode 1 GI 1/8, partial reception: A QPSK 2/3 on segment 0, B QPSK
       1/2 on 6, C QPSK 3/4 on 6, I = 0, forced parameters and frame
       timing. Multiplex frame 1 whole, the zk_vit bound.
     - 26 M
     - ``make test-long``
   * - ``hier_three_layers_full``
     - the same layers without partial reception
     - 26 M
     - ``make test-long``
   * - ``hier_three_layers_mixed``
     - A QPSK 2/3, B 16QAM 3/4 on 6 segments, C 64QAM 7/8 on 6, without
       partial reception, 32 dB
     - 26 M
     - ``make test``
   * - ``hier_ppm100``
     - 13 segments QPSK 1/2 at GI 1/16 and +100 ppm. Frame 1 whole across
       the window slips, whose count must be within 10% of one per 10,000
       samples, all in one direction. Slots are timed on the recovered
       samples, so packets may leave up to 150 ppm ahead of the input.
     - 25 M
     - ``make test``
   * - ``hier_acquire``
     - the three-layer case without partial reception and with nothing
       forced. The locks rise in order and never fall, ``STATUS`` shows the
       case's mode and GI, ``FRAME_LOCK`` is raised at index 16, then
       ``PARAM_SWITCH`` at a frame boundary with ``TMCC_CURRENT`` and
       ``TMCC_INFO`` as sent. No ``LOCK_LOST``, mismatch, overrun, drop or
       configuration interrupt. Frame 4 whole.
     - 62 M
     - ``make test-long``
   * - ``hier_switch_b``
     - mode 1 GI 1/32, mode, GI and frame timing forced, the sets from the
       TMCC. Countdown switch at frame 6 of B from QPSK 1/2 on 6 segments to
       QPSK 3/4 on 8 (C from 6 to 4). Bank 1 marked for the countdown once
       the acquired set streams. ``TMCC_NEXT`` before the switch,
       ``PARAM_SWITCH`` at the wrap with the epoch one up, ``SLOT_SWITCH``
       and bank 1 active, no ``CFG_SLOT_BANK``. Frames 3 to 5 and 300
       packets of frame 6, A without loss across the switch.
     - 67 M
     - ``make test-long``
   * - ``hier_switch_b_erased``
     - the same with the last frame's countdown field sent as 1111 (DR-17)
     - 67 M
     - ``make test-long``
   * - ``hier_switch_b_mixed``
     - the same switch with B from 16QAM 3/4 to QPSK 2/3 and C 64QAM 3/4
     - 67 M
     - ``make test-long``
   * - ``hier_mode2_ti``
     - mode 2 GI 1/16: A QPSK 2/3 and C QPSK 5/6 at I = 2, B QPSK 1/2 at
       I = 0. The first 400 packets of frame 1, bank sleep.
     - 51 M
     - ``make test-long``
   * - ``hier_mode3_ti``
     - mode 3 GI 1/32: A QPSK 2/3 and C QPSK 1/2 at I = 1, B QPSK 7/8 at
       I = 0. The first 400 packets of frame 1, bank sleep.
     - 97 M
     - ``make test-long``
   * - ``hier_impulse_i4``
     - mode 1 I = 4, A QPSK 1/2 and B QPSK 2/3 on 12 segments, a 20 dB
       impulse over symbols 700 and 701 (DR-05). Frame 1, which holds cells
       of both symbols, whole and error-free.
     - 48 M
     - ``make test-long``

The CI tests of ``zk_demod`` and ``zk_demod_small`` take 6 to 35 M clocks
each and run in parallel with the other benches. On an otherwise idle
8-core machine ``.ci/run`` took 34 minutes, of which ``make test`` (368
tests) took 30 and the mutants 3. About 14 of those minutes are the
Verilator builds of the top-level benches.

Cover points
------------

The points the plan requires, and the bench that reaches each: every mode and
GI (``zk_sync``, ``zk_fft``), each code rate with erasures (``zk_vit``,
``zk_demap``), 0 to 8 and 9 or more RS symbol errors (``zk_rs``), each
interleaving length per mode (``zk_tdi``), a stall past the absorbed length
(``zk_ts`` ``stall_long``), DP reset with the sink stalled mid-packet
(``zk_ts`` ``dp_reset``), each slot-map bank outcome (``zk_ts``), and each
reset alone in mid-traffic followed by an access in the first cycle after it
(every bench). They are reached by directed tests. Coverage collection
(``make coverage``) is not set up, so line, branch and cover-point figures do
not exist yet.

Mutants
-------

The mutant table ``dv/mutants/table.tsv`` holds deliberate test bugs. Each row
is one line of RTL, its original text, the faulty text and the test that must
catch it. ``dv/mutants/draw.py`` draws a unit's lines with ``shuf`` from a
fixed random source, half of them in control logic, and picks each fault from
a fixed list of operators. A unit's rows were drawn and committed in the
landing where its own tests first passed, before any mutant run. The shares
are three rows each for zk_fft, zk_vit, zk_rs, zk_tdi, zk_ts and zk_chest and
two each for zk_sync, zk_pilot, zk_tmcc, zk_fdi, zk_demap and zk_regs, 30 in
all. ``dv/mutants/run.py`` applies each row to a copy of the tree and runs its
test. A row counts as killed only when the test fails or its watchdog fires.
A build error or a wall-clock time-out is not a kill. A row that survived its
first test names the test that was added or found to catch it.

Formal
------

``make formal`` runs each ``.sby`` file under ``formal/``.

.. list-table::
   :header-rows: 1
   :widths: 25 55 20

   * - proof
     - property
     - depth
   * - ``formal/ts/ts_queue.sby`` ``lists``
     - the zk_ts packet pool, at two layers and three places, keeps every
       layer's packets in order and its head and full flags right under a
       free writer, reader and DP reset
     - unbounded (abc pdr)
   * - ``formal/ts/ts_queue.sby`` ``words``
     - the same, and every data word read is the right next word
     - 20 steps
   * - ``formal/tdi/tdi.sby`` ``steady``
     - every cell of a reduced zk_tdi comes out exactly its delay later, no
       two carriers share an address, with no stalls and delays up to 8
     - 136 steps
   * - ``formal/tdi/tdi.sby`` ``stall``
     - the same with free valid/ready and delays up to 4
     - 56 steps
   * - ``formal/fft/order.sby``
     - zk_fft's pruned pass order visits and writes exactly the blocks and
       outputs that reach the carrier range, for 16- and 32-point transforms
     - 36 steps
   * - ``formal/mutants/``
     - equivalence of mutant rows that no input can expose
     - see each file

The zk_vit, zk_tmcc and zk_ts ordering properties that the requirements name
for formal proof exist as concurrent assertions in simulation only.

Known issues
------------

Each entry is a failing test, a missed target, a weakness or a feature not
built yet.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - item
     - reason
   * - BER target missed
     - At the double-precision receiver's crossing of 2x10^-4 plus 0.5 dB
       (4.2, 13.3 and 20.9 dB for QPSK 1/2, 16QAM 3/4 and 64QAM 7/8, mode 1,
       GI 1/8, AWGN) the bit-true chain has a BER of 2.7x10^-3, 1.35x10^-3
       and 1.6x10^-3, with 1,266, 1,884 and 4,005 errors (``make ber``). The
       bit-true crossings themselves were not found. The double-precision
       receiver with the unshifted eight-column filter also misses the
       target, so the channel estimate and the LLR scale (next item) are the
       places to look.
   * - CSI and LLR scale
     - doc/chest.rst gives a normal CSI of 7 or 8, but the large build's
       cells carry 9 or 10 at the BER conditions, where 48% of 64QAM LLRs
       sit at +-7, and the small build's cells carry 5 or 6 in modes 1 and 3,
       where QPSK LLRs are 0 or 1. ``zk_demod_small:small_main_mode1``,
       ``small_main_mode3`` and ``small_acquire_mode1`` fail for this and
       only mode 2 decodes on the small build.
   * - DR-01 clipping
     - No clipping allowance is specified. At the BER conditions 10%, 3.2%
       and 1.2% of QPSK, 16QAM and 64QAM cell axis values sit at +-127
       (``make ber``).
   * - partial-reception broadcast in full reception
     - ``zk_demod:hier_three_layers`` fails. The published parameter set
       carries ``PARTIAL_RX`` as its partial flag, and zk_fdi groups segments
       by it, so a broadcast with a partial-reception segment received in
       full deinterleaves segment 0 with the coherent group and no layer
       decodes. The set needs the transmitted flag for zk_fdi and the
       receive choice for pruning and zk_tdi.
   * - COUNTDOWN after a switch
     - ``zk_demod:hier_switch_b`` fails. ``TMCC_INFO.COUNTDOWN`` reads 0
       rather than 15 in the first poll after the countdown switch. The TS
       and the switch itself were right.
   * - OFFSET_LOCK after a loss
     - ``zk_demod:lock_loss`` fails. OFFSET_LOCK stays set after GI lock is
       lost, where doc/acquisition.rst restarts every later stage. zk_pilot
       has no input that tells it of the loss. Forced frame timing also has
       to be committed again after a loss, which doc/interface.rst does not
       say.
   * - unit boundaries on the chain
     - ``zk_demod:boundary_qpsk12`` and ``boundary_qpsk23_offsets`` fail
       since the window is placed from zk_chest's path reports: the replay of
       the RTL's reports in the bit-true chain does not reproduce the RTL's
       window moves, so every boundary from zk_sync on differs. Before path
       selection all nine boundaries matched exactly.
   * - path_echo500
     - ``zk_demod:path_echo500`` fails on the model side. The bit-true
       zk_sync model does not follow the leading-edge timing of doc/sync.rst
       for guards of 256 samples or more, so the chain has no window offset
       to compare. The RTL locks, places the window from a report of (-12,
       488) and its TS matched for the compared packets.
   * - window moves after a handover
     - doc/acquisition.rst expects one move, but reports from jobs whose
       pilot symbols straddle the jump can make more. The RTL moved once in
       ``path_handover`` (+12), where the bit-true chain of the same case
       moves three times (+12, -11, +11) to the same offset of 8. A first
       path more than about 43 samples from G/8 on the fixed grid can be
       read as its alias.
   * - long-echo SDR
     - The shifted eight-column filter reaches 11.7 dB (0/500) and 15.2 dB
       (5:3:2) static at C/N 20 dB, within 1 dB of the floating-point
       estimator as required, but low for 64QAM on such echoes.
   * - zk_chest mode input
     - zk_chest uses ``i_mode`` directly for RAM offsets and the cell index,
       where doc/chest.rst samples it at each symbol start. A mode change in
       mid-symbol would move addresses.
   * - zk_chest large channel values
     - The normalization shift was computed in 5 bits, so a cell with
       \|H\|² of 2^25 or more saturated. It is fixed, but no test reaches
       such a channel estimate.
   * - long tests not run to completion
     - ``ts_stall_drop`` drops and counts 54 packets over a 9.5 M-clock
       stall, then a packet of the next frame leaves in slot 815 instead of
       its own slot 1043. Whether zk_ts's catch-up after drops or the test's
       slot accounting is wrong has not been diagnosed. ``rst_three_layers``, ``dp_reset_three_layers``,
       ``overrun``, ``throughput_64qam78``, ``acquire_dqpsk13``,
       ``acquire_dqpsk_a``, ``hier_switch_b_erased``, ``hier_switch_b_mixed``,
       ``hier_mode2_ti``, ``hier_mode3_ti`` and ``hier_impulse_i4`` have not
       run to completion, so DR-05, DR-14 and DR-17 at the chain level, time
       interleaving in modes 2 and 3 at the top and the zk_vit occupancy at
       nominal spacing in the chain are not shown. ``hier_three_layers_full``,
       ``hier_acquire`` and ``path_echo813`` passed on trees before the last
       merges and were not run again. ``path_handover`` passes on this tree
       (one move of +12 after the handover, lock held).
   * - first frame after acquisition
     - After acquisition with nothing forced the first multiplex frame is not
       delivered at all, where a forced start delivers it from zk_rs's
       deinterleaver fill.
   * - power controls
     - The partial-reception power target is not measured. No testbench
       count of enabled flop-cycles exists, and the GI search is not gated
       after lock (DR-11). zk_fft enables no flop group while idle.
   * - FFT pruning
     - Pruned outputs are bit-exact with the chapter's pruning rule, not with
       the unpruned transform, because the block exponent is measured over
       the values a pruned pass writes. The SQNR of the ten bins around DC
       was 55.8 dB in a probe on the bit-true model, against 64 to 69 dB
       elsewhere.
   * - design review of this release's changes
     - The frame number in the stream tag, the zk_ts pool in linked lists,
       the first frame from zk_rs's fill and path selection changed the
       architecture without an independent review.
   * - top-level control glue
     - Layer restarts on symbol overrun and on loss of lock, FFT pruning and
       the region event are made by ``zk_demod_control`` in ``rtl/top``
       rather than by a unit. The prune margin is a constant 32 carriers.
   * - zk_rs packet ring
     - The ring holds two packets per layer (374 bytes) rather than the
       architecture's 204, because three layers in bursts reached only 0.49
       bytes per clock with one.
   * - energy-dispersal clocking
     - The PRBS is not clocked during sync bytes, as in the model. The
       reference documents at hand do not settle this.
   * - table values
     - Several table contents in the model (mode 2 and 3 TMCC and AC
       positions and randomization, pilot PRBS seeds per segment) are the
       model's own construction, listed in doc/model.rst. The RTL does not
       depend on them.
   * - small-build coverage
     - zk_tdi runs its small-build sizes as a second instance under the large
       package rather than from the small file list.
   * - timing and layout
     - See doc/synthesis.rst. ``make pnr`` is not set up, and no gate-level
       simulation has been run.
   * - coverage
     - ``make coverage`` is not set up.
