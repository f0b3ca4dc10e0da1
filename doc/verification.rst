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
compared with the bit-true model by ``test_bittrue_chest`` on fourteen of its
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
long for CI (up to 265 M clocks). ``make test-long`` runs them with the CI
tests, and ``python3 dv/run_tests.py zk_demod:<test>`` runs one of them.
``make ber`` runs the BER measurement of the model (``dv/model/ber.py``),
which takes hours of CPU and is not run in CI.

``make lint`` runs ``verilator --lint-only -Wall`` and slang on the top of
each build, with the waivers in ``rtl/lint.vlt`` and the Makefile (each has its
reason beside it). ``make elab`` reads each build into Yosys with
``read_slang`` and fails on any latch, combinational loop, undriven or
multiply driven net. ``make mutants`` runs the mutant table. ``make formal``
runs the SymbiYosys proofs under ``formal/``. ``.ci/run`` runs lint, elab,
``make power-flops`` (doc/power.rst), ``make formal-ci`` (Formal), test and
mutants. ``make coverage`` and its floor are not part of
``.ci/run``, because one whole run took 1 hour 49 minutes (Coverage), far
beyond the time a CI run is allowed.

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
   * - ``zk_cg``
     - a register on ``i_clk`` into one on the gated clock and back, with the
       enable changed at both edges and glitched in the high phase, against a
       model that samples the enable at the clock edge, and the test enable
       holding the gate open (``test_enable``)
     - 20,000 clocks
   * - ``zk_regs``
     - reset values, APB wait states and idle cycles, PSLVERR, byte strobes,
       W1C against events, interrupts, shadow commit, a commit written under
       DP_RESET and its pulse in the first cycle after the release
       (``commit_dp_reset``), table windows through a bench owner with random
       delays, slot-map bank state, each reset alone in mid-traffic and an
       access in the first cycle after it
     - 0.4 M
   * - ``zk_sync``, ``zk_sync_small``
     - every sample to zk_fft against a model of the NCO and resampler, mode
       and GI for all twelve combinations, coarse timing, CFO, tracking at
       +-100 ppm with window slips counted, window moves on the fixed grid,
       and again from a lock at the period's last position (T0 wrapped to 0),
       window placement from the first path with its margin and across a
       change of profile width, a 40-sample handover at GI 1/32 (one move,
       lock held), the 1:1 0/500 echo at GI 1/4 locked on the leading edge,
       forces, both resets, lock loss and re-acquisition, impulse detector
     - 3 M
   * - ``zk_fft``, ``zk_fft_small``
     - bit-exact against the bit-true model, SQNR against double precision per
       size and for the IFFT job, butterfly pruning bit-exact against the
       chapter's pruning rule and within 0.5 dB of the unpruned SQNR, busy
       clocks and buffer accesses per mode pruned and unpruned with the N/4 and
       the narrow N/32 job (DR-13), prune switches between symbols, mode
       switches, overrun, both resets mid-symbol and in pruned passes, no flop
       group or buffer enabled while idle, clocks from each window's last
       sample to its first carrier, also behind a job taken just before
     - 4 M
   * - ``zk_pilot``, ``zk_pilot_small``
     - every carrier, tag, TMCC item, offset, CFO and SFO report and lock
       against the chapter, integer offsets of +6, -20 and +30 (DR-03) with
       the turn between symbols that the guard interval gives them, every
       offset from -32 to +32 at each guard interval in mode 1 up to its
       first decision on the whole band and on the small build's range, and
       samples in modes 2 and 3, SP phase, CPE,
       window-move derotation, impulse, pruning, both resets while a
       symbol's cells flow, a symbol cut short by the next ``symbol_start``,
       the output pilot phase continuous within a bound across a change of
       c0 and back (``mode1_range_switch``) and after an abandoned symbol
       (``mode1_abandon_phase``)
     - 3 M
   * - ``zk_tmcc``, ``zk_tmcc_small``
     - acquisition, countdown switch at the wrap, the last frame's field erased
       or read wrong (DR-17), impulse over the sync word (DR-06), a wrong
       current set for one frame and for two, commit switch, reserved code, DP
       reset, GI lock low over a sync word and missed symbols with the search
       held and the set and epoch kept (``gi_loss``), the planned-switch and
       restart outputs kept apart, acquisition with the segment layouts
       unknown and full-power data on the other layout's pilot positions in
       modes 1 and 3 on both builds (``layout_*``)
     - 4 M
   * - ``zk_chest``, ``zk_chest_small``
     - every IFFT job point, path report and cell bit-exact against the
       chapter through profile, threshold, first and last path and filter
       shift, with threshold changes and a path that crosses the threshold,
       narrow jobs in pruned ranges, the 813-sample echo in mode 3, SDR against
       the floating-point version of the same estimator at C/N 20 dB for the
       0/50, 0/500 and 5:3:2 profiles static and at 39.5 Hz Doppler, the fixed
       filter on the long profiles, CSI 0 in deep fades of the estimate and on
       impulse symbols, the averaged CSI reference over a 10 dB fade of eight
       symbols (``ref_fade``), DQPSK, modes 2 and 3, pruning and a switch into it
       mid-stream with narrow jobs after whole-band ones (``switch_pruned``),
       the switch out of it, where the pilots outside the pruned range were
       never stored (``leave_pruned``),
       coherent groups of mixed modulation with the data carriers spread by
       inter-segment interleaving (``spread_layers``, ``mixed_groups``), a
       layer changing between DQPSK and 64QAM at an epoch while another
       stays coherent (``dqpsk_to_coherent``, ``dqpsk_to_coherent_wide``,
       ``coherent_to_dqpsk``), ``o_busy`` after a symbol's first carrier
       with the next one held back (``busy_start``), both resets, and
       ``i_dp_rst_n`` while a job is sent (``reset_send``). The
       generator's expected jobs, reports and cells were compared job by job
       with the separate bit-true model (``test_bittrue_chest``) on fourteen tests
     - 1.2 M
   * - ``zk_fdi``
     - every output cell and tag for one, two and three layers, partial
       reception, split coherent and differential groups, epoch and mode
       switches, missing segments, table writes refused while in use, both
       resets, and small-build sizes, the cells of mixed groups brought back
       to their own scale, and the MER registers against the bit-true model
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
       layers of mixed modulation, three layers of one mixed coherent group on
       the 64QAM scale (``mixed3_groups``), restarts, epoch changes between
       modulations, the end marker of a layer stopped by an invalid frame
       start under a new epoch (``param_stop``), backpressure, both resets, table writes refused while in
       use (also during full-rate streaming), frame number and epoch on every
       step, clocks per cell for each modulation
     - 1 M
   * - ``zk_vit``, ``zk_vit_small``
     - error-free decoding at each code rate with erasures, bit-exact against
       the bit-true model at moderate C/N, layer contexts under random
       valid/ready, ring-full backpressure, restarts and a step held across
       one (``restart_held``), a stream ended by a planned switch decoded to
       its last byte against the bit-true model and a restart that drops the
       partial block (``switch``), streams ended by zk_demap's end marker,
       one with no stream after it (``switch_marker``), a byte held on the
       output withdrawn at its
       layer's restart (``restart_sync``), both resets, traceback tie-break,
       occupancy
     - 6 M
   * - ``zk_rs``, ``zk_rs_small``
     - every byte and flag against reedsolo and the chapter with 0 to 8 and 9
       or more symbol errors, miscorrection, sync lock and its loss, byte
       deinterleaver fill and the first frame delivered from it
       (``first_frame``), a frame-start byte erased to 0x00 taken in hunt
       (``first_frame_erased``) and with the next two sync bytes garbled too
       (``first_frame_syncs``), a byte of a restarted layer held at the input
       dropped (``restart_held``), the last codeword of a stream ended by a
       planned switch and the new stream from its frame start (``switch``),
       restart, tables, both resets, backpressure, bytes per clock
     - 4 M
   * - ``zk_ts``, ``zk_ts_small``
     - TS order, nulls and flags against a slot-level model, random tready,
       a 2 ms stall without loss at the worst configuration, the shared pool
       held by one layer while another streams, a full pool, a longer stall
       with counted drops (DR-09),
       DP reset with the sink stalled mid-packet (DR-08, DR-18), bank switches
       (DR-04, DR-16), a switch at the second frame after the first
       frame-start packet arrived late, with and without a ready bank and
       after a DP reset (``first_epoch_late``, ``first_epoch_late_not_ready``,
       ``first_epoch_late_dp_reset``), a switch at the output frame of a new
       epoch whose restarted streams arrive after that frame has started
       (``restart_switch``, ``restart_switch_commit``,
       ``small_restart_switch``), late packets, placement by frame
       number and skip count (``late_frame_start``, ``part_frame``,
       ``first_frame_missing``), both resets
     - per test, one frame past the last expected packet
   * - ``zk_demod_wiring``, ``zk_demod_wiring_small``
     - outputs quiet and PREADY low through reset, a register read across the
       end of reset, one entry of each table through its window, samples
       reaching zk_sync after DP reset, DP_RESET and ``i_rst_n`` under
       traffic with an access in the first cycle after each, forced parameters
       and frame timing committed with ``CTRL`` = 0x3 and released 5 to 200
       clocks later (``commit_dp_reset``: ``PARAM_SWITCH``, ``EPOCH`` 1 and
       ``TMCC_CURRENT`` at the release, forced timing handed to zk_pilot)
     - 0.3 M
   * - ``zk_demod``
     - written from doc/interface.rst and the model without the RTL: every
       register's reset value and access, interrupts, a commit written under
       ``DP_RESET``, table loading from the
       model's load file with read-back and refused writes, i_rst_n and
       DP_RESET in mid-traffic with a sample and an access in the first cycle
       after each, DP_RESET with the sink stalled mid-packet, ``i_test_mode``
       high with every gate open and the TS unchanged
       (``main_qpsk12_first_test_mode``), random tready
       and stalls, and the main path (13 segments QPSK 1/2 and 2/3, forced
       parameters and frame timing) against the model's TS, multiplex frame 1
       whole in ``main_qpsk12`` and ``main_qpsk23_offsets`` and 150 packets
       of multiplex frame 0 from its first error-free one in
       ``main_qpsk12_first``, with AXI4-Stream and APB checks in the sink
       and driver. ``main_qpsk12``, ``main_16qam34`` and ``main_64qam78``
       also replay the bit-true zk_demap and zk_vit models on the cells and
       steps each unit saw (``+unit_check``) and fail if more than 1% of LLRs
       could have been changed by the +-127 limit, a bound because the cell
       before the limit is not seen at the top. ``ts_stall_2ms`` stalls the sink
       for 780,200 clocks with no loss. ``hier_three_layers_mixed`` and
       ``hier_ppm100`` are described below. In ``tests_long``: every unit
       boundary against the bit-true chain (``boundary_*``), a stall past the
       absorbed length, both resets under three-layer traffic, loss of lock,
       a symbol overrun, path selection (``path_*``), DQPSK acquisition,
       acquisition with the segment layouts unknown on mixed layouts
       (``hier_acquire_mixed``, ``hier_acquire_partial_mode2``,
       ``hier_sp_unknown_one_coherent``, ``hier_sp_unknown_dqpsk13``), the
       zk_vit occupancy at nominal spacing and the longer hierarchical tests
     - 35 M (CI), 265 M (long)
   * - ``zk_demod_small``
     - register map, a commit written under ``DP_RESET``, both resets in
       mid-traffic, the first slot-map bank switch after a start, and the
       main path on
       partial reception (layer A QPSK 1/2 on the center segment, B on the
       other 12, forced parameters and frame timing) in mode 2 against the
       model's TS with multiplex frame 1 compared whole. Modes 1 and 3 (frame 1
       whole) and acquisition with nothing forced but ``PARTIAL_RX`` at a
       -20-carrier offset (DR-03, a frame of slots compared from the first
       decoded packet) are in ``tests_long``, with four acquisitions with
       nothing forced at the nominal 384 clocks a sample on a QPSK center
       segment, in mode 1 with the model's and with drawn pilot positions and
       in mode 2 GI 1/32 with two drawings (``small_acquire_*``)
     - 13.5 M (CI), 235 M (long)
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
delivers it. A time-interleaved layer starts at the first frame-start cell
that leaves zk_tdi valid, which is on carrier 0 with a delay of 95 I
symbols, so it can start a frame or more after the others and deliver that
frame from its packet 11. With a frame lag that frame can come before
multiplex frame 0. While a layer refills after a switch, its slots may carry a
null or an errored packet of the layer, and an error-free packet there must
still be the one sent.

Every test also watches zk_vit at its ports in ``rtl/zk_demod.sv``. A block
of a layer is complete when the layer's ring holds its last tail step
(step 1,088 + 1,024 n, counted from the layer's start), and it leaves as 128
bytes of that layer in a row. A block of another layer that leaves after a
block was complete, and was itself completed after it, certainly began after
it. The test fails when more than two such blocks come before the waiting
block, when a block leaves before its steps are in the ring, or when bytes
of two layers mix inside a block. At a planned switch of a layer the
monitor ends the old stream at the layer's first frame-start step after the
``i_switch`` pulse. Blocks not complete by then count as complete at that
step, the stream must end after floor(L / 8) of its L steps in bytes, and
counting starts again for the new stream. The forced tests also compare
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
       configuration interrupt. The set switches in at the end of the lock
       frame, and multiplex frame 3 is compared whole.
     - 52 M
     - ``make test-long``
   * - ``hier_switch_b``
     - mode 1 GI 1/32, mode, GI and frame timing forced, the sets from the
       TMCC. Countdown switch at frame 6 of B from QPSK 1/2 on 6 segments to
       QPSK 3/4 on 8 (C from 6 to 4). Bank 1 marked for the countdown once
       the acquired set streams. ``TMCC_NEXT`` before the switch,
       ``PARAM_SWITCH`` at the wrap with the epoch one up, ``SLOT_SWITCH``
       and bank 1 active, no ``CFG_SLOT_BANK``, ``TMCC_INFO.COUNTDOWN`` 15
       at ``PARAM_SWITCH``. Multiplex frame 2, the first decoded after the
       acquisition switch, from each layer's packet 11, then frames 3 to 5
       and 300 packets of frame 6, A without loss across the switch.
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
   * - ``hier_switch_a_dqpsk``
     - the flow of ``hier_switch_b`` with the countdown switch at frame 5 and
       A on 8 segments from 64QAM 3/4 to DQPSK 1/2, B QPSK 2/3 on 5 segments
       unchanged, I = 0, 26 dB. Multiplex frame 3, the last before the
       switch, is compared whole, so A's packets there must be error-free
       while zk_chest has no coherent columns after them, then frame 4 with
       B without loss and 200 packets of frame 5 with A on its new set.
     - 56 M
     - ``make test-long``
   * - ``hier_switch_a_coherent``
     - the same with A from DQPSK 1/2 to 64QAM 3/4, so the delay-profile
       jobs after the switch see some of A's columns absent while B streams
     - 56 M
     - ``make test-long``
   * - ``hier_switch_mixed_i2``
     - mode 2 GI 1/32, 16 dB, the sets from the TMCC: A QPSK 7/8 on 7
       segments and B QPSK 3/4 on 6, both at I = 2. B switches to 16QAM 1/2
       at frame 5, so the coherent group goes from one modulation to mixed
       while A's cells of the 190 symbols before the switch are still in
       zk_tdi. A compared without loss from multiplex frame 2 through 300
       packets of frame 4, B before the switch and from packet 11 of the
       frame its restart delivers first. B's last frame before the switch is
       compared whole, so zk_vit must finish B's old stream at zk_demap's
       end marker rather than at B's next valid frame start a frame later.
     - 111 M
     - ``make test-long``
   * - ``hier_broadcast``
     - mode 3 GI 1/8, 25 dB, forced parameters and frame timing: A QPSK 2/3
       on the partial-reception segment at I = 4, B 64QAM 3/4 on 12 segments
       at I = 2. Every slot in order from B's packet 11 of multiplex frame
       -1, with the slot map's nulls, until A (from packet 11 of frame 0)
       and B each have 200 packets compared, bank sleep. ``MER_A`` and
       ``MER_B`` within 0.5 dB of the model's MER 40 symbols after the
       commit and again at the end. The model's MER is taken from the
       double-precision receiver's equalized cells against each layer's own
       constellation, as the MER section of doc/chest.rst defines it.
     - 248 M
     - ``make test-long``
   * - ``hier_mode2_ti``
     - mode 2 GI 1/16: A QPSK 2/3 and C QPSK 5/6 at I = 2, B QPSK 1/2 at
       I = 0. The first 400 packets of frame 1, bank sleep.
     - 51 M
     - ``make test-long``
   * - ``hier_mode3_ti``
     - mode 3 GI 1/32: A QPSK 2/3 and C QPSK 1/2 at I = 1, B QPSK 7/8 at
       I = 0. The first 400 packets of frame 1, bank sleep.
     - 93 M
     - ``make test-long``
   * - ``hier_impulse_i4``
     - mode 1 I = 4, A QPSK 1/2 and B QPSK 2/3 on 12 segments, a 20 dB
       impulse over symbols 700 and 701 (DR-05). Every cell that zk_chest
       flags as an impulse cell has CSI 0, and both symbols are flagged.
       Frame 1, which holds cells of both symbols, whole and error-free.
     - 48 M
     - ``make test-long``
   * - ``hier_partial_switch``
     - the ``hier_three_layers`` case in full reception, ``PARTIAL_RX``
       committed in OFDM frame 2 with slot-map bank 1 giving nulls for B and
       C. A compared across multiplex frames 1 and 2, B and C nulls in frame
       2, ``SLOT_SWITCH``, FFT pruning on, and one step of the slot grid at
       the first output frame whose frame-start symbol was pruned, earlier
       and within the bound of doc/ts.rst.
     - 40 M
     - ``make test-long``
   * - ``hier_partial_leave``
     - the ``hier_three_layers`` case started in partial reception, bank 0
       with nulls for B and C, ``PARTIAL_RX`` cleared in OFDM frame 2 with
       bank 1 holding the whole map. A compared across multiplex frames 1
       and 2, B and C nulls in frame 1 and equal to the model from their
       packet 11 in frame 2, ``SLOT_SWITCH``, pruning off, one later step of
       the slot grid within the bound.
     - 40 M
     - ``make test-long``
   * - ``hier_partial_switch_64qam``
     - mode 1 GI 1/32, partial-reception flag, A 64QAM 7/8 on segment 0, B
       QPSK 1/2 on 12, no noise, forced parameters and frame timing, so
       decoding starts with OFDM frame 1. ``PARTIAL_RX`` is committed in
       that frame with bank 1 giving nulls for B, so the switch falls at
       its end and the CPE that zk_pilot has accumulated meets the first
       pruned symbols. A compared from its packet 11 of multiplex frame 0
       and over the whole of frame 1, the first of the new epoch, no packet
       of A with the error flag and ``RS_UNCORRECTABLE`` of A 0 at every
       poll and at the end. Wrong packets of A and wrong slots of B are
       listed with their clock and failed at the end, and the checks of
       ``hier_partial_switch`` follow.
     - 23 M
     - ``make test-long``
   * - ``hier_partial_leave_64qam``
     - the same case started in partial reception, ``PARTIAL_RX`` cleared in
       OFDM frame 1 with bank 1 holding the whole map. A as above, B nulls
       in frame 0 and equal to the model from its packet 11 in frame 1, and
       the checks of ``hier_partial_leave``.
     - 23 M
     - ``make test-long``
   * - ``hier_sp_one_coherent``
     - SP phase beside differential segments: mode 1 GI 1/32, no noise, A
       DQPSK 1/2 on segments 0 to 11 and B QPSK 1/2 on segment 12, mode, GI
       and parameters forced, ``CTRL`` = 0x2, 48 clocks per sample. No
       integer offset report before ``OFFSET_LOCK`` (within 20 symbols of GI
       lock), ``SP_LOCK`` within 4 symbols of ``OFFSET_LOCK`` (the two
       agreeing decisions of doc/pilot.rst plus two symbols of latency, and
       ``hier_three_layers`` sees 2), ``PARAM_SWITCH`` from the releasing
       commit only, ``FRAME_LOCK`` at index 16 to 19 of frame 2. Multiplex
       frame 2 from each layer's packet 11 and frame 3 whole are compared,
       and ``STATUS`` reads every lock at the end with ``TMCC_INFO`` at
       epoch 1. Packet 11 of the DQPSK layer is free, because the first
       symbol of its start is erased (doc/demap.rst, DQPSK) and the byte
       deinterleaver puts 12 of the 144 bytes decoded from it into that
       packet, more than the 8 that RS corrects.
     - 89 M
     - ``make test-long``
   * - ``hier_sp_one_coherent_partial``
     - the same with the partial-reception flag, A QPSK 1/2 on segment 0 and
       B DQPSK 1/2 on the other 12, at 24 clocks per sample.
     - 45 M
     - ``make test-long``
   * - ``hier_partial_leave_dqpsk``
     - mode 1 GI 1/32, partial-reception flag, A DQPSK 1/2 on segment 0, B
       16QAM 1/2 on 12, no noise, forced parameters and frame timing,
       started in partial reception. ``PARTIAL_RX`` cleared at index 100 of
       OFDM frame 2 with bank 1 holding the whole map. A compared from its
       packet 11 of multiplex frame 0 over frames 1 and 2 without a flagged
       packet, B nulls in frames 0 and 1 and equal to the model from its
       packet 11 in frame 2. GI and offset lock at every poll, pruning at
       every poll of partial reception, because SP lock is not required
       there (doc/acquisition.rst), ``LOCK_LOST`` before the switch only
       as an SP fall, ``SP_LOCK`` high from B's first packet out of zk_rs,
       ``RS_UNCORRECTABLE`` 0 for every layer, and the checks of
       ``hier_partial_leave``.
     - 34 M
     - ``make test-long``
   * - ``hier_partial_leave_dqpsk_ab``
     - the same with B DQPSK 1/2 on segments 1 and 2 and C 16QAM 1/2 on the
       other 10, so the pruned range holds no SP, and the commit in symbol
       200 or 201 of OFDM frame 2, so that SP lock can still be low when C
       needs it (DR-26). C takes B's place in the SP check.
     - 34 M
     - ``make test-long``

Other top-level runs in ``tests_long``: ``ts_stall_drop`` stalls the sink
for 9.5 M clocks from the first packet of a frame, so 54 packets are dropped
and counted with ``TS_DROP`` and ``o_irq``, later packets of that frame move
into the dropped ones' slots (doc/ts.rst), and the TS is exact from the next
frame. ``rst_three_layers`` and ``dp_reset_three_layers`` apply each reset in
mid-packet under three QPSK layers, load the tables again after ``i_rst_n``
and compare the TS exactly afterwards. ``lock_loss`` is described below.
``overrun`` overloads zk_vit until the FFT drops a symbol.
``throughput_64qam78`` measures the zk_vit occupancy at nominal spacing
(DR-12). ``power_partial`` counts the enabled flop-cycles of every flop
(through the flop tables of ``make power-flops``) and the zk_tdi accesses per
symbol over 16 symbols of 13-segment 64QAM 7/8 decoding and of partial
reception, checks the 35% and 10% limits, and checks that no clock gate opens
in 20,000 clocks after ``i_rst_n``, under ``DP_RESET`` and after it with the
input stopped. ``power_partial_qpsk12`` makes the same count against
13-segment QPSK 1/2. The ``path_*`` tests run path selection at the top, and the
``boundary_*`` tests compare every unit boundary with the bit-true chain,
with the RTL's loop words and path reports replayed.

Commit and slot-bank tests
~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests check a commit written while ``CTRL.DP_RESET`` holds the
datapath and the first slot-map bank switch after a start
(``zk_demod_commit_tests.svh``), and a bank switch at a countdown switch that
restarts every running layer (``zk_demod_bank_tests.svh``).

.. list-table::
   :header-rows: 1
   :widths: 22 58 10 10

   * - test
     - stimulus and checks
     - clocks
     - run by
   * - ``commit_under_reset``, ``small_commit_under_reset``
     - nothing at the input. Three rounds, each after an ``i_rst_n`` pulse:
       ``FORCE_LAYER_A..C`` and ``FORCE_CTRL`` with ``PARAMS_EN`` (no
       ``FRAME_EN``, ``PARTIAL_FLAG`` in two rounds), ``CTRL`` = 0x3, and
       5, 37 or 200 cycles later ``CTRL`` = 0x0. 20 cycles after the release
       ``IRQ_STATUS`` holds ``PARAM_SWITCH`` alone, ``TMCC_INFO`` shows
       epoch 1, the forced ``PARTIAL`` and countdown 15, and
       ``TMCC_CURRENT_A..C`` equal the forced words.
     - 500
     - ``make test``
   * - ``commit_under_reset_frame``
     - the ``hier_three_layers`` case with the forces, ``FRAME_EN`` and
       ``PARTIAL_RX`` committed with ``CTRL`` = 0x3 before the samples
       flow, and the release written with 0x0 so that zk_sync takes its
       first sample six symbols into them. ``FRAME_SYMBOL`` is the index
       of the first window that the zk_sync model places from that sample.
       Bank 0 holds nulls for B and C. No ``FRAME_LOCK`` in ``STATUS`` or
       ``IRQ_STATUS``, FFT pruning from 8 symbols after frame 1 begins, no
       packet of B or C out of zk_rs, and multiplex frame 1 compared whole
       with A equal to the model and nulls in the slots of B and C. The set
       with ``PARTIAL_RX`` switches in at frame 1, after windows collected
       whole, so the slot grid must step once, earlier, at slot 0 of the
       second output frame and within the bound of doc/ts.rst. Window moves
       between the first two frame starts are taken out of the step before
       the bound is applied, because they add to it.
     - 26 M
     - ``make test-long``
   * - ``small_bank_first_switch``
     - partial reception, mode 1 GI 1/32, A QPSK 2/3 on the center segment
       and B 16QAM 3/4 on 12, no noise, ``TS_START_DELAY`` 40, forced
       parameters and frame timing, so decoding starts at frame 1. During
       frame 1 bank 1 is loaded with the map in use and ``SLOT_BANK`` is
       written 0x300, and in its symbol 20 the forces are committed again.
       ``SLOT_SWITCH`` alone within the output frame of frame 2, no
       earlier than a symbol before its start, with the epoch one up,
       ``SLOT_BANK`` 0x201, no second bank event, and multiplex frame 1,
       which that output frame carries, compared whole.
     - 6.6 M
     - ``make test``
   * - ``small_bank_first_switch_unready``
     - the same with no bank marked: ``CFG_SLOT_BANK`` alone at that output
       frame and ``SLOT_BANK`` 0
     - 6.6 M
     - ``make test``
   * - ``small_bank_countdown_restart``
     - partial reception, mode 1 GI 1/32, no noise, A QPSK 1/2 on the
       center segment and B 16QAM 3/4 on 12, 34 clocks per sample,
       ``TS_START_DELAY`` 39. Timing and the broadcast's set are forced, so
       decoding starts at frame 1, and in its symbol 4 a commit with
       ``FRAME_EN`` and ``PARAMS_EN`` clear hands them back to the TMCC.
       The countdown takes A to 16QAM 1/2 (24 packets a frame) at the wrap
       into frame 6, which restarts A, the only running layer. During frame
       2 bank 1 is loaded with the new map and ``SLOT_BANK`` is written
       0x100. Exactly one ``PARAM_SWITCH`` between the hand-back and the
       countdown, and one ``CFG_SLOT_BANK`` with bank 1 kept. At the wrap
       ``PARAM_SWITCH`` with ``TMCC_CURRENT_A..C`` as sent. ``SLOT_SWITCH``
       alone, polled every 16 clocks, between the last slot of multiplex
       frame 4 and slot 0 of frame 5, with ``SLOT_BANK`` 0x001. In frame 5,
       A's packets 11 to 23 equal to the model in the new map's slots, late
       nulls in the slots of packets 0 to 10 and nulls in every other slot.
       Frame 6 compared whole, ``TS_LATE`` of A 0 from the wrap on, and
       ``SLOT_BANK`` 0x001 at the end. Up to frame 4 every slot carries the
       layer of the old map. Frame 1 of the multiplex gets no output frame,
       because zk_pilot marks no frame start while the TMCC searches.
     - 13.9 M
     - ``make test-long``

Lock and MER tests
~~~~~~~~~~~~~~~~~~

These tests check the lock monitor of doc/sync.rst and the ``MER_A..C``
registers at the top (``gen_level.py``, ``check_level.py`` and
``zk_demod_level_tests.svh``). The MER check reads the registers over APB
and runs the double-precision receiver of the model on the same 12-bit
samples. For every reading and layer it takes the layer's frequency
deinterleaved cells of the symbols whose 4,096 cells the register can hold
(the symbols five back from the reading and before), measures them against
the nearest point of the layer's own constellation
(``zkmodel.mapping.mer_db``) and requires the register within 0.5 dB of
that figure. The lock test uses the samples of a ``make ber`` point, made
for the whole 1,400-symbol run because the noise depends on the run length,
and plays the first part.

.. list-table::
   :header-rows: 1
   :widths: 22 58 10 10

   * - test
     - stimulus and checks
     - clocks
     - run by
   * - ``lock_loss``
     - three QPSK layers, 25 dB, forced. Noise of the signal's level
       replaces the signal from two symbols ahead for the detection bound
       of doc/sync.rst plus four symbols. The limit is read from
       ``LOCK_HYSTERESIS[3:0]`` and from ``FRAME_LOCK`` and ``SP_LOCK``
       when the noise starts. ``LOCK_LOST`` on ``o_irq`` and ``GI_LOCK``
       (read every sample period) must come within the bound of the
       first noise sample and not before it, the later stages must
       restart, and the TS is exact again after the frame timing is
       committed again.
     - 42 M
     - ``make test-long``
   * - ``lock_qpsk12_cn48``
     - 13 segments QPSK 1/2, mode 1 GI 1/8, AWGN 4.8 dB, seed 148006, the
       samples of the ``make ber`` run at that point. The bit-true zk_sync
       model lost GI lock there at the reset values in symbol 557. Forced
       parameters and frame timing. From SP lock to symbol 660 no
       ``LOCK_LOST``, ``PARAM_MISMATCH`` or ``SYMBOL_OVERRUN`` and
       ``GI_LOCK`` high. zk_demap and zk_vit against their bit-true models
       (``+unit_check``). Layer A's packets on the TS in order, bytes and
       error flags equal to zk_rs's bit-true model fed with zk_vit's bytes,
       at least a frame of them, and no late null after the first.
     - 26 M
     - ``make test-long``
   * - ``acquire_offset_m4``
     - 13 segments of 16QAM 2/3, mode 1 GI 1/16, no noise, the whole signal
       exactly 4 carrier spacings low. Tables from the model, ``FORCE_CTRL``
       with ``MODE_EN`` and ``GI_EN`` only, ``CTRL`` = 0x2, 24 clocks per
       sample. ``CFO`` and ``STATUS`` are read every 200 clocks. After GI
       lock ``CFO`` may move by less than half a carrier within one symbol
       (the fractional estimate). Until the offset lock zk_pilot sends no frequency
       estimate, so ``CFO`` then moves only by integer reports: the first
       must come within 9 symbols of GI lock and be -4 carriers (-32,768,
       2^(24-n) per carrier with n = 11), and no second one may follow.
       ``OFFSET_LOCK`` must rise within 20 symbols of GI lock, the 16
       zk_pilot symbols of the decision rules of doc/pilot.rst (one
       without a predecessor, four to the first decision, three settling
       after its report, eight to the two agreeing decisions) plus four of
       window and FFT latency, with ``CFO`` then within half a carrier of
       the fractional estimate minus 4 carriers. Frame lock, the
       parameters from the TMCC and 300 slots from the first error-free
       packet equal to the model follow, with no lock loss after frame
       lock.
     - 27 M
     - ``make test-long``
   * - ``hier_three_layers_mixed``
     - the hierarchical test above, with ``MER_A..C`` read at its end
       (``+mer_check``)
     - 26 M
     - ``make test``
   * - ``mer_qpsk``, ``mer_16qam``, ``mer_64qam``
     - 13 segments of QPSK 1/2 and 16QAM 3/4 at 20 dB and 64QAM 7/8 at
       26 dB (32 clocks per sample), forced. Six readings four symbols
       apart from eight symbols after the set took effect.
     - 3 M, 3 M, 4 M
     - ``make test-long``

The long runs of both benches' ``tests_long`` files were taken on this
tree's RTL, with the zk_pilot SP decision and the zk_tmcc layout choice, by
``python3 dv/run_tests.py`` with the long tests named, up to six at a time
beside the CI run and a layout router. Of the eight tests added with those
changes, ``hier_sp_unknown_one_coherent``, ``hier_sp_unknown_dqpsk13``,
``hier_acquire_mixed`` and ``hier_acquire_partial_mode2`` were run by their
writers on the same RTL, and the two mode-1 ``small_acquire_*`` tests in the
runs above. 49 of the 55 long tests ran on this RTL and passed, and none
failed. Six did not run on it, for lack of time. ``hier_mode3_ti``,
``hier_switch_mixed_i2`` and ``hier_broadcast`` last passed at 58f3b9d
(below). ``hier_sp_one_coherent`` passed on the RTL with the zk_pilot change
and before the zk_tmcc rule, with SP lock 2 symbols after offset lock, and
``small_acquire_drawn_mode2`` and ``small_acquire_redrawn_mode2`` passed on
the RTL with the zk_tmcc rule and before the zk_pilot change (184.4 M clocks
each). ``acquire_dqpsk13`` passes again, with no SP lock in its
13 DQPSK segments. On this tree ``power_partial`` measured 14.6 % of the
enabled flop-cycles (91.2 M against 623.9 M per symbol) and 7.7 % of the
zk_tdi accesses (476 against 6,188 at I = 4), ``power_partial_qpsk12`` 26.1 %,
``throughput_64qam78`` a zk_vit occupancy of 58.62 % over 2,676 blocks, and
``lock_loss`` read ``GI_LOCK`` low 36,586 samples after the first noise sample
against the bound of 149,762.

.. list-table::
   :header-rows: 1
   :widths: 40 24 36

   * - test
     - result
     - M clocks
   * - ``acquire_dqpsk13``
     - pass
     - 28.5
   * - ``acquire_dqpsk_a``
     - pass
     - 39.2
   * - ``acquire_offset_m4``
     - pass
     - 26.8
   * - ``boundary_mode2``
     - pass
     - 26.9
   * - ``boundary_qpsk12``
     - pass
     - 13.7
   * - ``boundary_qpsk23_offsets``
     - pass
     - 13.7
   * - ``commit_under_reset_frame``
     - pass
     - 25.5
   * - ``dp_reset_three_layers``
     - pass
     - 18.0
   * - ``hier_acquire``
     - pass
     - 47.8
   * - ``hier_acquire_mixed``
     - pass
     - 49.2
   * - ``hier_acquire_partial_mode2``
     - pass
     - 69.7
   * - ``hier_broadcast``
     - not run on this tree
     - --
   * - ``hier_impulse_i4``
     - pass
     - 48.4
   * - ``hier_mode2_ti``
     - pass
     - 50.3
   * - ``hier_mode3_ti``
     - not run on this tree
     - --
   * - ``hier_partial_leave``
     - pass
     - 36.8
   * - ``hier_partial_leave_64qam``
     - pass
     - 22.9
   * - ``hier_partial_leave_dqpsk``
     - pass
     - 34.1
   * - ``hier_partial_leave_dqpsk_ab``
     - pass
     - 34.1
   * - ``hier_partial_switch``
     - pass
     - 36.8
   * - ``hier_partial_switch_64qam``
     - pass
     - 22.9
   * - ``hier_sp_one_coherent``
     - not run on this tree
     - --
   * - ``hier_sp_one_coherent_partial``
     - pass
     - 44.4
   * - ``hier_sp_unknown_dqpsk13``
     - pass
     - 57.4
   * - ``hier_sp_unknown_one_coherent``
     - pass
     - 88.7
   * - ``hier_switch_a_coherent``
     - pass
     - 55.7
   * - ``hier_switch_a_dqpsk``
     - pass
     - 55.7
   * - ``hier_switch_b``
     - pass
     - 67.5
   * - ``hier_switch_b_erased``
     - pass
     - 67.5
   * - ``hier_switch_b_mixed``
     - pass
     - 67.5
   * - ``hier_switch_mixed_i2``
     - not run on this tree
     - --
   * - ``hier_three_layers``
     - pass
     - 25.5
   * - ``hier_three_layers_full``
     - pass
     - 25.5
   * - ``lock_loss``
     - pass
     - 18.1
   * - ``lock_qpsk12_cn48``
     - pass
     - 25.8
   * - ``mer_16qam``
     - pass
     - 3.0
   * - ``mer_64qam``
     - pass
     - 3.9
   * - ``mer_qpsk``
     - pass
     - 3.0
   * - ``overrun``
     - pass
     - 28.4
   * - ``path_echo500``
     - pass
     - 16.2
   * - ``path_echo813``
     - pass
     - 53.6
   * - ``path_handover``
     - pass
     - 15.2
   * - ``power_partial``
     - pass
     - 25.7
   * - ``power_partial_qpsk12``
     - pass
     - 26.6
   * - ``rst_three_layers``
     - pass
     - 18.0
   * - ``small_acquire_drawn_mode1``
     - pass
     - 101.9
   * - ``small_acquire_drawn_mode2``
     - not run on this tree
     - --
   * - ``small_acquire_mode1``
     - pass
     - 12.6
   * - ``small_acquire_model_mode1``
     - pass
     - 101.9
   * - ``small_acquire_redrawn_mode2``
     - not run on this tree
     - --
   * - ``small_bank_countdown_restart``
     - pass
     - 13.9
   * - ``small_main_mode1``
     - pass
     - 6.9
   * - ``small_main_mode3``
     - pass
     - 23.9
   * - ``throughput_64qam78``
     - pass
     - 45.6
   * - ``ts_stall_drop``
     - pass
     - 27.9

The record of 58f3b9d, the tree before these changes, follows. 46 of its 47
long tests passed there, and ``acquire_dqpsk13`` failed on a false SP lock.

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - test
     - result
     - M clocks
   * - ``acquire_dqpsk13``
     - fail
     - 30.6
   * - ``acquire_dqpsk_a``
     - pass
     - 39.2
   * - ``acquire_offset_m4``
     - pass
     - 26.8
   * - ``boundary_mode2``
     - pass
     - 26.9
   * - ``boundary_qpsk12``
     - pass
     - 13.7
   * - ``boundary_qpsk23_offsets``
     - pass
     - 13.7
   * - ``commit_under_reset_frame``
     - pass
     - 25.5
   * - ``dp_reset_three_layers``
     - pass
     - 18.0
   * - ``hier_acquire``
     - pass
     - 47.8
   * - ``hier_broadcast``
     - pass
     - 247.6
   * - ``hier_impulse_i4``
     - pass
     - 48.4
   * - ``hier_mode2_ti``
     - pass
     - 50.3
   * - ``hier_mode3_ti``
     - pass
     - 93.1
   * - ``hier_partial_leave``
     - pass
     - 36.8
   * - ``hier_partial_leave_64qam``
     - pass
     - 22.9
   * - ``hier_partial_leave_dqpsk``
     - pass
     - 34.1
   * - ``hier_partial_leave_dqpsk_ab``
     - pass
     - 34.1
   * - ``hier_partial_switch``
     - pass
     - 36.8
   * - ``hier_partial_switch_64qam``
     - pass
     - 22.9
   * - ``hier_sp_one_coherent``
     - pass
     - 88.7
   * - ``hier_sp_one_coherent_partial``
     - pass
     - 44.4
   * - ``hier_switch_a_coherent``
     - pass
     - 55.7
   * - ``hier_switch_a_dqpsk``
     - pass
     - 55.7
   * - ``hier_switch_b``
     - pass
     - 67.5
   * - ``hier_switch_b_erased``
     - pass
     - 67.5
   * - ``hier_switch_b_mixed``
     - pass
     - 67.5
   * - ``hier_switch_mixed_i2``
     - pass
     - 110.2
   * - ``hier_three_layers``
     - pass
     - 25.5
   * - ``hier_three_layers_full``
     - pass
     - 25.5
   * - ``lock_loss``
     - pass
     - 18.1
   * - ``lock_qpsk12_cn48``
     - pass
     - 25.8
   * - ``mer_16qam``
     - pass
     - 3.0
   * - ``mer_64qam``
     - pass
     - 3.9
   * - ``mer_qpsk``
     - pass
     - 3.0
   * - ``overrun``
     - pass
     - 28.4
   * - ``path_echo500``
     - pass
     - 16.2
   * - ``path_echo813``
     - pass
     - 53.6
   * - ``path_handover``
     - pass
     - 15.2
   * - ``power_partial``
     - pass
     - 25.7
   * - ``power_partial_qpsk12``
     - pass
     - 26.6
   * - ``rst_three_layers``
     - pass
     - 18.0
   * - ``throughput_64qam78``
     - pass
     - 45.6
   * - ``ts_stall_drop``
     - pass
     - 27.9
   * - ``small_acquire_mode1``
     - pass
     - 12.6
   * - ``small_bank_countdown_restart``
     - pass
     - 13.9
   * - ``small_main_mode1``
     - pass
     - 6.9
   * - ``small_main_mode3``
     - pass
     - 23.9

At 58f3b9d ``hier_broadcast`` compared expected packets 4,628 to 24,337
equal to the model, 11,287 data packets and none errored, and read ``MER_A``
23.21 dB and ``MER_B`` 23.27 dB at its end against the model's 23.35 and
23.38 dB.
``hier_switch_mixed_i2`` compared expected packets 6,416 to 10,859 equal.
``power_partial`` measured 14.6 % of the enabled flop-cycles (90.5 M against
618.5 M per symbol) and 7.7 % of the zk_tdi accesses (476 against 6,188 at
I = 4), and ``power_partial_qpsk12``
26.3 %. ``throughput_64qam78`` measured
a zk_vit occupancy of 58.62 % over 2,676 blocks. ``lock_loss`` read
``GI_LOCK`` low 36,586 samples after the first noise sample against the bound
of 149,762.

The rows below keep the figures of each long run's earlier record, with the
tree it was made on.

.. list-table::
   :header-rows: 1
   :widths: 28 14 58

   * - test
     - result
     - tree and figures
   * - ``commit_under_reset_frame``
     - pass
     - the tree before zk_ts took each frame's epoch from its received
       frame, with the commit kept under ``DP_RESET``. Released at symbol 186, first window index 194,
       pruning from symbol 205. The grid stepped -161 samples at expected
       packet 1152, -11 of them from a window move at symbol 209 and -150
       from the change against the bound of 152. Expected packets 792 to
       2303 equal, the 180 slots of B and C in frame 1 nulls, 25.5 M
       clocks.
   * - ``lock_loss``
     - pass
     - with the failure-score lock monitor. Limit 64 blocks at the start of
       the noise (``SP_LOCK`` high), bound 149,762 samples. ``LOCK_LOST``
       rose 17,185 samples after the first noise sample (SP lock falling)
       and ``GI_LOCK`` read 0 after 36,589 samples (15.9 symbols), 301
       packets in order after the recovery, 18.1 M clocks.
   * - ``lock_loss``
     - pass
     - tree before the failure-score lock monitor, with the noise and bound
       check of this test. The limit read at the start of the noise was 64
       blocks (``SP_LOCK`` high), a bound of 149,762 samples. ``GI_LOCK``
       read 0 and ``LOCK_LOST`` rose 8,939 samples (3.9 symbols) after the
       first noise sample, as the old rule of four failed blocks gives. 301
       packets in order after the recovery, 18.1 M clocks.
   * - ``lock_qpsk12_cn48``, ``hier_impulse_i4``, ``path_handover``
     - pass
     - with the failure-score lock monitor and MER per layer.
       ``path_handover``: moves of -4 and +12, offset 8 as the bit-true
       chain's, no lock loss, 15.2 M clocks.
       ``lock_qpsk12_cn48``: every lock held from symbol 215 to 660,
       zk_demap (309,504 steps) and zk_vit (38,656 bytes) equal to their
       bit-true models, 169 packets of layer A equal to zk_rs's model,
       none uncorrectable, 25.8 M clocks. ``hier_impulse_i4``: 3,744
       impulse-flagged cells all at CSI 0, expected packets 2370 to 4607
       equal, 48.4 M clocks.
   * - ``lock_qpsk12_cn48``
     - pass
     - tree before the failure-score lock monitor. Every lock held from
       symbol 215 to 660, past symbol 557 where the bit-true zk_sync model
       with zero loop words lost GI lock on these samples, so the RTL with
       its own loop words did not show that loss. zk_demap (309,504 steps)
       and zk_vit (38,656 bytes) equal to their bit-true models, 169 packets
       of layer A equal to zk_rs's model in order, none uncorrectable,
       25.8 M clocks.
   * - ``path_handover``, ``hier_impulse_i4``
     - pass
     - trees before the failure-score lock monitor, as references for the
       run after it. ``path_handover``: moves of -4 at start-up and +12
       after the handover, offset 8 as the bit-true chain's, no lock loss,
       15.2 M clocks. ``hier_impulse_i4``: 3,744 impulse-flagged cells
       all at CSI 0, expected packets 2370 to 4607 equal, 48.4 M clocks.
   * - ``mer_qpsk``, ``mer_16qam``, ``mer_64qam``
     - pass
     - tree before MER per layer, where a group of one modulation is
       already measured on its own grid. Register against model over six
       readings: 18.22 to 18.40 against 18.28 to 18.43 dB (QPSK 1/2, 20 dB),
       18.09 to 18.38 against 18.26 to 18.42 dB (16QAM 3/4, 20 dB) and 24.27
       to 24.43 against 24.33 to 24.43 dB (64QAM 7/8, 26 dB), at most 0.21
       dB apart. 3.0, 3.0 and 4.0 M clocks.
   * - ``hier_three_layers_mixed``
     - pass
     - with MER per layer in zk_fdi. Expected packets 34 to 2303 equal,
       ``MER_A..C`` at symbol 639 30.20, 30.25 and 30.25 dB against the
       model's 30.37, 30.41 and 30.30 dB, 25.5 M clocks. It failed on the
       tree before, where all three read 17.46 to 17.50 dB.
   * - ``mer_qpsk``, ``mer_16qam``, ``mer_64qam``
     - pass
     - with MER per layer in zk_fdi. Registers 18.19 to 18.40, 18.04 to
       18.38 and 24.33 to 24.43 dB against the model's 18.28 to 18.43,
       18.26 to 18.42 and 24.33 to 24.43 dB, at most 0.26 dB apart.
   * - ``acquire_dqpsk_a``
     - pass
     - with the zk_rs held-on-tag rule and ``TS_START_DELAY`` 33. Frame lock
       at symbol 425, no lock cycling, layer B's first frame from packet 11,
       300 slots from layer A's packet 11 of the first decoded frame equal,
       39.2 M clocks.
   * - ``acquire_dqpsk13``
     - pass
     - the same tree. First decoded frame delivered from packet 11, 300
       slots from its packet 12 equal, 28.5 M clocks.
   * - ``hier_switch_b``
     - pass
     - with zk_chest leaving out pilots it never stored. Expected packets
       2220 to 6635 equal, countdown switch at symbol 1224, ``SLOT_SWITCH``
       at 1251, one short block at the end of each old stream of B and C,
       no errored packet, 67.5 M clocks.
   * - ``hier_switch_b_erased``
     - pass
     - the same tree and figures, with the last countdown field erased
       (DR-17). It failed before this rule with its own random initial
       values, see Known issues.
   * - ``hier_switch_b_mixed``
     - pass
     - the same tree. Expected packets 2148 to 6635 equal, countdown switch
       at symbol 1224, ``SLOT_SWITCH`` at 1251, no errored packet, 67.5 M
       clocks.
   * - ``hier_partial_switch``, ``hier_partial_leave``
     - pass
     - with zk_sync's reference after a change of profile width. Every
       compared packet of A, B and C equal, one grid step at the specified
       frame, -149 and +150 samples against the bound of 152, no window move
       after start-up, 36.8 M clocks each.
   * - ``acquire_offset_m4``
     - pass
     - with the offset metric that the turn between symbols does not
       change, before and after its weighted pilot positions, with the same
       figures. GI lock at symbol 187, ``CFO`` 0x0000_000F, the first
       report -4 carriers (``CFO`` 0xFFFF_800F) at symbol 193,
       ``OFFSET_LOCK`` at symbol 204, 17 symbols after GI lock, frame lock
       at 425, 300 slots from packet 29 of multiplex frame 2 equal, 26.8 M
       clocks.
   * - ``acquire_offset_m4``
     - fail
     - the tree before that metric. The first report moved ``CFO`` by
       -49,152 (-6 carriers) at symbol 193, six symbols after GI lock,
       clock 792,722.
   * - ``hier_partial_switch_64qam``, ``hier_partial_leave_64qam``
     - pass
     - with the CPE held across a change of carrier range and zk_ts's
       reference epoch from the first frame-start tag. ``SLOT_SWITCH`` at
       symbol 425, expected packets 81 and 185 on to 2111 equal, steps of
       -150 and +149 samples at the specified frames, no packet of A with
       the error flag, ``RS_UNCORRECTABLE`` of A 0, 22.9 M clocks each.
       ``RS_CORRECTED`` of A read 1 from symbol 248 and 249, in the first
       decoded frame and before the commit, on a signal without noise. A
       probe of each test's first 5 M clocks traced it to seven bytes of
       packet 11 at positions 1, 13 to 73 in steps of 12, which come from
       the bit deinterleaver's fill erasures (doc/rs.rst, Frames). The LLRs,
       zk_vit bytes and packets from the frame start equal the bit-true
       chain's.
       ``hier_partial_switch`` and ``hier_partial_leave`` pass with the
       flows as changed for these tests on the tree before the weighted
       offset metric and zk_demap's end marker, where the 64QAM tests gave
       the same figures.
   * - ``hier_partial_leave_dqpsk``, ``hier_partial_leave_dqpsk_ab``
     - pass
     - cc8c183's RTL, before the zk_pilot SP power and zk_ts epoch
       changes, run one after the other. ``PARAM_SWITCH`` at symbol 612, ``SLOT_SWITCH``
       at 646, one grid step of +150 samples at expected packet 2112
       against the bound of 152, expected packets 969 and 970 on to 3167
       equal, no flagged packet, ``RS_UNCORRECTABLE`` 0 and no
       ``LOCK_LOST``, 34.1 M clocks and about 6.5 minutes each. With B
       coherent beside A, SP lock was set at symbol 203 and held through
       partial reception by the SPs of B's segments in the pruned range's
       margins. With a DQPSK B it stayed low while pruned, and after the
       commit in symbol 610 (index 202) it was low at the switch and set at
       symbol 614, with A streaming on and C decoded from its packet 11.
       A run of the variant with the commit at index 100, before the check
       of SP lock at the switch was added, also passed, with SP lock set at
       symbol 512, before the switch.
   * - ``hier_partial_switch_64qam``, ``hier_partial_leave_64qam``
     - fail
     - the tree before both changes. No ``SLOT_SWITCH``, so B's slots of
       multiplex frame 1 left as late nulls (from output packet 1056, clock
       12,532,712) into partial reception and as slot-map nulls from B's
       packet 11 out of it. Layer A was error-free and equal to the model
       in both, see Known issues.
   * - ``power_partial``
     - pass
     - this release's final RTL, with zk_chest's CSI reference flops on
       its gated clock. 15.1% of the flop-cycles and 7.7% of the zk_tdi
       accesses, no gate enabled in the idle states, 25.7 M clocks.
   * - ``power_partial_qpsk12``
     - pass
     - the same tree, 27.4% against its own 35% check, 26.6 M clocks.
   * - ``path_echo813``
     - pass
     - previous release's starting RTL. Slots 0 to 99 of frame 1 equal (18
       data packets), one move of -33 as in the bit-true chain, 230 path
       reports, no GI lock loss.
   * - ``path_echo500``
     - pass
     - previous release, with its zk_rs hunt rule and planned-switch
       changes.
   * - ``boundary_qpsk12``, ``boundary_qpsk23_offsets``, ``path_handover``
     - pass
     - RTL before the CSI, TMCC and back-end changes of the previous
       release. All nine boundaries equal.
   * - ``path_handover``
     - pass
     - with zk_sync's reference after a change of profile width. Moves of
       -4 at start-up and +12 after the handover, offset 8 as the bit-true
       chain's, 15.2 M clocks.
   * - ``boundary_qpsk12``
     - pass
     - with the bit-true chain's zk_rs on the held-on-tag rule. All nine
       boundaries equal, 155 packets of layer A out of zk_rs from packet 11
       of the first frame (4 with open bytes), 13.7 M clocks, equal with
       and without the replay of open zk_vit bytes.
   * - ``boundary_qpsk23_offsets``
     - pass
     - with the bit-true chain's zk_rs on the held-on-tag rule and the RTL's
       zk_vit bytes at open positions replayed (doc/model.rst). All nine
       boundaries equal, 209 packets of layer A out of zk_rs, 13.7 M
       clocks. Without the replay it failed at zk_rs's output (3,140 of
       3,196 items from item 0), because the four sync bytes after the
       frame-start byte come from open cells and the chain's 0x00 there
       lost its lock where the RTL kept it.
   * - ``boundary_mode2``
     - pass
     - with the bit-true chain's zk_rs on the held-on-tag rule. Every
       boundary equal, zk_rs's output of layers B (126 packets, 3 with
       open bytes) and C (29 packets) among them. Layer A's 896 bytes
       into zk_rs do not fill its delay line, so A has no packet to
       compare. 26.9 M clocks. The comparison, run again on the same output
       with the open zk_vit bytes replayed, is equal too.
   * - ``boundary_mode2``, ``hier_mode2_ti``
     - pass
     - previous release, with the TMCC switch output. Every boundary from
       zk_sync to zk_rs equal in mode 2 to symbol 446, packets 4352 to 4751
       of frame 1 equal with bank sleep as expected.
   * - ``throughput_64qam78``
     - pass
     - previous release's starting RTL. zk_vit occupancy 58.62% over 2,676
       blocks, no drop or overrun, zk_demap and zk_vit equal to their
       bit-true models.
   * - ``overrun``, ``dp_reset_three_layers``, ``hier_impulse_i4``
     - pass
     - previous release's starting RTL. Overrun at symbol 230 with 300
       packets of frame 2 equal, DP_RESET in mid-packet with 714 packets
       equal afterwards, 3,744 impulse-flagged cells all at CSI 0 with frame
       1 whole.
   * - ``hier_three_layers``, ``hier_three_layers_full``, ``lock_loss``,
       ``hier_acquire``, ``ts_stall_drop``, ``rst_three_layers``
     - pass
     - on the trees of earlier releases
   * - ``small_main_mode1``, ``small_main_mode3``, ``small_acquire_mode1``
     - pass
     - this release's tree before the zk_pilot and zk_chest fixes. The
       scoreboard's slots 0 to 1,151 equal in mode 1 (6.9 M clocks) and 0 to
       4,223 in mode 3 (23.9 M clocks), and slots 2,209 to 3,360 after
       acquisition with nothing forced but ``PARTIAL_RX`` (12.6 M clocks),
       no errored packet.
   * - ``hier_mode3_ti``
     - pass
     - this release's tree before the zk_pilot and zk_chest fixes, after
       the bench's expected list gained frame -1 and the start rule of a
       layer at I = 1. Expected packets 80 to 8847
       equal, from layer B's multiplex frame -1 through the first 400
       packets of frame 1, with 337 late nulls while the layers fill and no
       errored packet, every zk_vit block within two blocks of the other
       layers, bank sleep as expected, 93.1 M clocks.
   * - ``hier_switch_a_dqpsk``
     - fail
     - the RTL before the zk_chest rules for absent columns, before and
       after the refactoring of package functions, with the same result.
       It passed with those rules (Known issues). Expected packets 2139 to 4209
       equal, countdown switch at symbol 1020, then expected packet 4210,
       A's packet 426 of the 432 in multiplex frame 3, with ``tuser`` 4 and
       TEI set at clock 43.2 M.
   * - ``hier_switch_a_coherent``
     - pass
     - the RTL before the zk_chest rules and the package refactoring.
       Expected packets 2233 to 5479 equal, countdown switch
       at symbol 1020, ``SLOT_SWITCH`` at 1037, no errored packet, 55.7 M
       clocks.
   * - ``hier_broadcast``
     - not run to the end
     - the same RTL, with the run starting at symbol 190 rather than 180
       (the commit fell in symbol 204, index 0). ``MER_A`` 23.32 dB and
       ``MER_B`` 23.27 dB at symbol 244 against the model's 23.39 and 23.38
       dB. Aligned at expected packet 4628, B's packet 11 of multiplex
       frame -1, as the start rule predicts. The run was stopped at symbol
       1,108 (about 203 M clocks) with every slot equal up to then: 8,804
       data packets, no errored one, while zk_rs had delivered 142 packets
       of A (from its packet 11 of frame 0) and 8,826 of B. A's 200th
       packet falls near symbol 1,300, so the test has neither passed nor
       failed.
   * - ``hier_switch_mixed_i2``
     - pass
     - the tree before the zk_pilot SP power and zk_ts epoch changes, with
       zk_demap's end marker and the zk_vit stream end at it. Expected packets 6416 to 10859 equal, countdown switch at symbol
       1020, B's marker at symbol 1024 ending its old stream of 352,512
       steps (one multiplex frame, 345 blocks, one short), ``SLOT_SWITCH``
       at 1037, no errored packet, 110.2 M clocks. The tree before the
       marker failed at expected packet 8439, B's last packet of multiplex
       frame 2 (slot 2103), sent as a late null (``tuser`` 7). A rerun of
       that tree with B's differences listed rather than fatal showed
       zk_vit ending B's old stream only at symbol 1228, with B's next
       valid frame start, and zk_ts discarding the packet as late at
       symbol 1229. Every other compared slot equalled the model.

The CI tests of ``zk_demod`` and ``zk_demod_small`` take 6 to 35 M clocks
each and run in parallel with the other benches. On the 8-core machine,
``.ci/run`` took 36 minutes on a fresh clone of this release's tree at
26d14e0 with an empty home directory (later changes are to documents), while
a layout router and six long runs shared the machine. An earlier tree took 20
minutes on the idle machine. Lint, elab, the flop-table check and the proofs
of ``make formal-ci`` passed, 483 tests passed with none listed as a known
issue, and of the 46 mutants 43 were killed, one was proved equivalent and
two are waived. ``make test`` allows each test 3,600 s of wall-clock time,
and each test's clock budget remains its own limit. Each test group of the top bench runs from its own process,
so its test tasks compile as separate C++ functions. In one process they
formed one function of about 13 MB whose compile took about 15 minutes.

Coverage
--------

``make coverage`` builds every bench under ``build/cov`` with
``--coverage-line --coverage-user`` and runs its CI tests, each writing its
own ``coverage.dat``. ``dv/coverage.py`` then runs ``verilator_coverage``
three times. ``--write`` merges the data of every test into
``build/cov/merged.dat``, ``--write-info`` writes the merged data as lcov
records to ``build/cov/merged.info``, and ``--annotate`` with
``--annotate-min 1`` writes each source that holds a point not hit, with the
count of every point, to ``build/cov/annotate``. The script only adds these counts up per unit. A unit
is a folder of ``rtl/``, with ``rtl/top`` and ``rtl/zk_demod.sv`` counted as
top.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - figure
     - counted from
   * - lines
     - The ``DA`` records of the lcov info, one per source line of a file. A
       line is hit when a point that spans it counted, in any instance and
       test.
   * - branches
     - The points of the merged data whose comment names an arm (``if``,
       ``elsif``, ``else``, ``case``, ``cond_then``, ``cond_else``),
       whether Verilator gave them its line or its branch type. The implicit
       else of an if is one of them. An arm is identified by file, line and
       column and summed over instances and tests.
   * - cover points
     - Every cover property and covergroup bin in the merged data. A cover
       property is named from the top of its testbench and a bin from its
       covergroup, so a bin counts once over the large and small benches of
       a unit.

Every line, arm and cover point that was not hit is written to
``build/cov/uncovered.txt``.

The target is 90% of the lines and 90% of the branches of every unit, every
cover property and covergroup bin hit, and every cover point of the test plan
hit. The report fails when one of these is missed. It also fails when a test
left no data, when a module file of either build that holds an always block
or a function has no record in the lcov info, when a unit has no lines, when a line of the
merged data, of a test's data or of the lcov info cannot be parsed or a
record is left open, and when an excluded line no longer holds the text given
for it. The following are left out, each with its reason printed in the
report:

* ``rtl/sim``, the simulation models of the ASAP7 fakeram macros, which are
  replaced by the macros in layout.
* The implicit else arms of the two ``zk_spram`` ifs (lines 53 and 84) that
  repeat the condition of their own clock gate, so they hold at every edge
  of that clock.
* Package files need not be in the data, because Verilator places points in
  the functions of some packages only. In the benches run on this tree only
  ``zk_fft_pkg`` and ``zk_rs_pkg`` have points, and the functions of the other packages are
  counted only through the lines that call them. A package that has points is
  counted with its unit. ``rtl/pkg`` holds packages only and is reported with
  no points when it has none. Which property of a package decides this was
  not worked out.

Verilator places the counter of an arm after the arm's statements. After a
``return`` that counter cannot be reached and is removed, and the arm reads 0
whether it ran or not. RTL functions therefore assign their result in each
arm and return once at the end. On this tree the functions of zk_sync and
zk_chest still return from their arms, and those arms count as not hit.

Under ``--coverage`` the ``--jobs`` count bounds compile jobs and
simulations together. The benches are built one at a time, top benches
first, on at most two of those jobs and never on all of them, so the tests
of the benches already built run beside the later builds. Coverage builds
split large functions as well as files (``--output-split-cfuncs 2000``) and
compile the run-once code, most of it the set-up of the coverage counters,
without optimisation (``OPT_SLOW=-O0``). Compiled with ``-O1``, that set-up
took about 6 of the 11 minutes of a ``zk_demod_small`` coverage build with
three jobs. The build time with the new settings was not compared with the
old ones on an equal load.

On this tree the report has run on nine unit benches only. They were built
and run with ``python3 dv/run_tests.py --coverage --jobs 2`` in three runs
(zk_regs, zk_tmcc, zk_tdi, zk_ts and zk_fdi, then zk_fft and zk_pilot, then
zk_rs and zk_demap) and summed with ``python3 dv/coverage.py build/cov``. All
209 tests of these benches passed and left their data. The report as a whole
failed, because the units of the benches that were not run have no data, and
two points of the test plan (every mode and GI, and each code rate with
erasures in zk_vit) are in those benches. The other seven points of the plan
were hit, and so were all 64 cover properties and covergroup bins in the
data. The ``rtl/common`` figures are those of its modules as the nine benches
instance them.

.. list-table::
   :header-rows: 1

   * - unit
     - bench (CI tests)
     - lines
     - branches
   * - common (``rtl/common``)
     - the nine below
     - 33 / 33
     - 17 / 17
   * - zk_demap
     - zk_demap (44)
     - 522 / 522
     - 249 / 249
   * - zk_fdi
     - zk_fdi (28)
     - 323 / 325 (99.4%)
     - 159 / 161 (98.8%)
   * - zk_fft
     - zk_fft (20)
     - 1,575 / 1,578 (99.8%)
     - 1,275 / 1,280 (99.6%)
   * - zk_pilot
     - zk_pilot (20)
     - 952 / 954 (99.8%)
     - 471 / 477 (98.7%)
   * - zk_regs
     - zk_regs (12)
     - 355 / 355
     - 129 / 129
   * - zk_rs
     - zk_rs (22)
     - 602 / 624 (96.5%)
     - 267 / 269 (99.3%)
   * - zk_tdi
     - zk_tdi (19)
     - 341 / 344 (99.1%)
     - 181 / 184 (98.4%)
   * - zk_tmcc
     - zk_tmcc (18)
     - 558 / 558
     - 222 / 224 (99.1%)
   * - zk_ts
     - zk_ts (26)
     - 643 / 649 (99.1%)
     - 297 / 308 (96.4%)

The arms that the earlier report could not measure in these units are counted
now. The saturation arms of ``zk_fft_butterfly``, ``zk_pilot_in``,
``zk_pilot_out`` and ``zk_pilot_estimate`` and the three arms of
``symbol_log2`` in ``zk_fft_pkg`` are hit by their unit tests, and of
``restart_of_layer`` in ``zk_tdi`` only the default arm is not. The zk_ts
tests reach ``frame_slots`` in ``zk_ts_timer`` in mode 1 at GI 1/4 and 1/32
only, so four of its arms and its two default arms are not hit in this run.
The constant functions of ``zk_rs_pkg`` (22 lines) have points and are not
hit, as in the earlier run.

The whole-suite figures below are from an earlier tree and from the earlier
report, which read Verilator's generated C++ to tell arms that end in a
``return`` from the others. That report counted as lines only the source lines
of Verilator's line points, so the statements of an if without an else were
not among them, and it reported the return arms and the lines after them as
not measured. They stand until ``make coverage`` is run on the final tree.

That run was one of ``make coverage JOBS=3`` on this
release's tree before the zk_pilot fix for an abandoned symbol, the zk_chest
fixes and the hole tests (Uncovered lines and branches), which built the 28 benches and ran the 384 CI tests of every bench,
the 17 of ``zk_demod`` among them. Every test passed and left its data, and
the report ended with ``coverage: PASS on the measured units, not measured:
pkg``. The run took 1 hour 49 minutes of wall time. Its tests took 4.0 hours
of job time and its builds 29 minutes, ``zk_demod_small`` the longest at 7
minutes. The machine (8 cores) was shared with a layout and the builds and
simulations of other work, at a load average of 10 to 29. ``main_64qam78``
ran at a lowered priority (nice 10, set from outside the run) and took 85
minutes, most of the wall time. The other top tests took up to 20 minutes
each, the model's generation of the test included.

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - branches
     - cover points
   * - zk_chest
     - 373 / 390 (95.6%)
     - 490 / 522 (93.9%)
     - 2 / 2
   * - common (``rtl/common``)
     - 18 / 18
     - 18 / 18
     - none
   * - zk_demap
     - 307 / 307
     - 249 / 249
     - 13 / 13
   * - zk_fdi
     - 163 / 165 (98.8%)
     - 159 / 161 (98.8%)
     - 2 / 2
   * - zk_fft
     - 1,277 / 1,284 (99.5%)
     - 1,270 / 1,280 (99.2%)
     - 2 / 2
   * - zk_pilot
     - 387 / 410 (94.4%)
     - 458 / 477 (96.0%)
     - 2 / 2
   * - ``rtl/pkg``
     - not measured
     - not measured
     - none
   * - zk_regs
     - 210 / 210
     - 129 / 129
     - 2 / 2
   * - zk_rs
     - 352 / 374 (94.1%)
     - 266 / 269 (98.9%)
     - 12 / 12
   * - zk_sync
     - 219 / 231 (94.8%)
     - 358 / 371 (96.5%)
     - 21 / 21
   * - zk_tdi
     - 185 / 193 (95.9%)
     - 177 / 184 (96.2%)
     - 21 / 21
   * - zk_tmcc
     - 224 / 224
     - 218 / 224 (97.3%)
     - 2 / 2
   * - top (``rtl/top``, ``rtl/zk_demod.sv``)
     - 15 / 15
     - 15 / 15
     - 4 / 4
   * - zk_ts
     - 359 / 369 (97.3%)
     - 296 / 308 (96.1%)
     - 8 / 8
   * - zk_vit
     - 239 / 243 (98.4%)
     - 268 / 272 (98.5%)
     - 13 / 13

The zk_pilot row comes from the run above, before the unit tests for its
holes and its fix for an abandoned symbol. After both, ``python3
dv/run_tests.py --coverage zk_pilot zk_pilot_small`` reached the lines and
branches of the abandoned symbol.

Every measured unit is at or above 90% of its lines and of its branches, and
every cover point of every unit is hit. Arms that end in a return and the
lines after them, 48 lines and 51 branches of zk_chest, zk_fft, zk_pilot,
zk_sync, zk_tdi and zk_ts, are not measured and count as not hit in these
figures.

The plan's cover points are hit: every mode and GI, each code rate with
erasures in zk_vit and in zk_demap, 0 to 8 and 9 or more RS symbol errors,
each interleaving length per mode, a stall past the absorbed length, DP reset
with the sink stalled mid-packet and each slot-map bank outcome. Each reset
alone in mid-traffic with an access in the first cycle after it is hit in
every testbench that holds ``zk_reset_cover``. In the unit benches it was hit
in this run by the tests below (the small benches' tests of the same names
as well). ``full_reset_mid``, ``mode1_dp_reset_traffic``,
``mode1_rst_traffic``, ``reset_byte_first``, ``reset``, ``full_reset``,
``dp_reset_traffic`` and ``rst_traffic`` check the unit's output after the
reset against the bench's own expected values.

.. list-table::
   :header-rows: 1

   * - bench
     - ``i_rst_n``
     - DP reset
   * - zk_fdi
     - ``full_reset``, ``full_reset_mid``
     - ``dp_reset``
   * - zk_pilot
     - ``mode1_rst_traffic``
     - ``mode1_dp_reset``, ``mode1_dp_reset_traffic``
   * - zk_rs
     - ``reset_byte_first``
     - ``dp_reset``
   * - zk_sync
     - ``reset``
     - ``dp_reset``
   * - zk_tdi
     - ``full_reset``
     - ``dp_reset``
   * - zk_ts
     - ``rst_traffic``
     - ``dp_reset_traffic``

The zk_fdi bench counts a table request as traffic as
well as a cell, because after ``i_rst_n`` the bench holds the datapath reset
until the tables are written, so the first access is a table request. The
wiring bench hits the point for DP_RESET with a release written just before an
ID read.

Uncovered lines and branches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every line and branch left uncovered is listed below by unit, with its
reason. The reasons that recur are named as follows.

* Default arm: the default of a case whose register or input holds only the
  listed values. It is unreachable by design.
* Return arm: an if or case arm whose body ended in a ``return``, which had
  no counter in the model of the earlier run (Coverage). It was not measured
  and counted as not hit. The lines of the function after the first such arm
  were not measured either and are listed with it. Outside zk_sync and
  zk_chest these functions now return once, so the next run measures them.
* Saturation: an arm that clamps a value to its range. Whether any input can
  reach the clamp was not worked out.
* Constant function: a function called only to build a constant table at
  elaboration, which never runs in simulation. Verilator gives it no counter.

The tables come from the earlier ``make coverage`` run above and give the
line numbers of that tree. The unit tests written afterwards for holes that a
unit test could reach were each run alone with ``python3 dv/run_tests.py
--coverage`` and their ``coverage.dat`` read for the lines and branches of the
hole, and the rows of the holes they reached were removed or narrowed. The
unit figures above do not include them.

zk_chest
^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - place
     - lines, branches
     - reason
   * - ``chest/zk_chest_column.sv`` 79-82
     - 1, 3
     - Return arm.
   * - ``chest/zk_chest_column.sv`` 123-127
     - 5, 5
     - Return arm.
   * - ``chest/zk_chest_equalize.sv`` 158-160, 297-299, 325-327
     - 3, 6
     - Return arm (saturation).
   * - ``chest/zk_chest_equalize.sv`` 319-321
     - 1, 2
     - Return arm.
   * - ``chest/zk_chest_profile.sv`` 414-417
     - 1, 2
     - Return arm (saturation).
   * - ``chest/zk_chest_profile.sv`` 456
     - 1, 1
     - Default arm.
   * - ``chest/zk_chest_step.sv`` 100
     - 0, 1
     - Input register emptied while the input is not ready. ``in_take``
       itself makes ``o_fd_ready`` true, so the arm is unreachable by design.
   * - ``chest/zk_chest_step.sv`` 181
     - 1, 1
     - Default arm.
   * - ``chest/zk_chest_step.sv`` 375-377, 383-385
     - 2, 4
     - Return arm (saturation).

zk_fdi
^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - place
     - lines, branches
     - reason
   * - ``fdi/zk_fdi_mer.sv`` 55-58
     - 2, 1
     - Default arm of the modulation case, which holds the three codes that
       the type does not name. Only QPSK, 16QAM and 64QAM cells enter the
       measurement, which an assertion checks. The row was set when the MER
       moved from zk_chest to zk_fdi and has not been measured since.
   * - ``fdi/zk_fdi_order.sv`` 196
     - 1, 1
     - Default arm.
   * - ``fdi/zk_fdi_table.sv`` 66
     - 1, 1
     - Default arm.

zk_fft
^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - place
     - lines, branches
     - reason
   * - ``fft/zk_fft_butterfly.sv`` 203-205, 208
     - 3, 2
     - Return arm (saturation).
   * - ``fft/zk_fft_engine.sv`` 125-127
     - 1, 5
     - Default arm.
   * - ``fft/zk_fft_pkg.sv`` 39-41
     - 3, 3
     - Return arm.

zk_pilot
^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - place
     - lines, branches
     - reason
   * - ``pilot/zk_pilot.sv`` 320
     - 1, 1
     - Default arm.
   * - ``pilot/zk_pilot_estimate.sv`` 114-116, 119
     - 3, 2
     - Return arm (saturation).
   * - ``pilot/zk_pilot_in.sv`` 118-120, 123
     - 3, 2
     - Return arm (saturation).
   * - ``pilot/zk_pilot_out.sv`` 115-117, 120
     - 3, 2
     - Return arm (saturation).
   * - ``pilot/zk_pilot_tables.sv`` 206
     - 0, 1
     - Write-back of a ``TABLE_PILOT_REF`` write kept waiting for the RAM
       port. Writes are served only with ``i_dp_rst_n`` low, when the
       datapath reads no table, so it is unreachable by design. Line 187, a
       read kept waiting, is reached by ``mode1_write_release``.
   * - ``pilot/zk_pilot_tables.sv`` 212
     - 1, 1
     - Default arm.

zk_rs
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - place
     - lines, branches
     - reason
   * - ``rs/zk_rs_deint.sv`` 298
     - 0, 1
     - A codeword's last byte refused while its decoder slot is still busy. In
       the benches the slot is always free by then.
   * - ``rs/zk_rs_pkg.sv`` 103-109, 111, 124-125, 129-139, 141
     - 22, 0
     - Constant function.
   * - ``rs/zk_rs_pkg.sv`` 120
     - 0, 1
     - Negative exponent of ``gf_alpha``, which is called with constant
       operands 0 and above only. Unreachable by design.

zk_sync
^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - place
     - lines, branches
     - reason
   * - ``sync/zk_sync_corr.sv`` 181-184
     - 1, 1
     - Saturation. The function was a return arm without a counter and now
       assigns in each arm and returns once. The coverage run was not
       repeated since, so the reach of these arms is not measured.
   * - ``sync/zk_sync_corr.sv`` 324-327
     - 0, 4
     - Saturation.
   * - ``sync/zk_sync_farrow.sv`` 77-82
     - 3, 2
     - Saturation, a former return arm, not measured since (as above).
   * - ``sync/zk_sync_farrow.sv`` 131-132
     - 2, 1
     - Default arm.
   * - ``sync/zk_sync_loops.sv`` 47-52
     - 3, 2
     - Saturation, a former return arm, not measured since (as above).
   * - ``sync/zk_sync_search.sv`` 206, 519-520
     - 3, 2
     - Default arm.
   * - ``sync/zk_sync_search.sv`` 490
     - 0, 1
     - Lock confirmed with the peak at the last sample of the period, where
       the timing wraps to 0. Not met by the benches' start positions.

zk_tdi
^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - place
     - lines, branches
     - reason
   * - ``tdi/zk_tdi.sv`` 262-263
     - 2, 1
     - Segment age held at its maximum of 2,047 symbols. The longest unit
       test, full_m1, runs 1,528 symbols.
   * - ``tdi/zk_tdi.sv`` 274-278
     - 5, 5
     - Return arm.
   * - ``tdi/zk_tdi_config.sv`` 108
     - 1, 1
     - Default arm.

zk_tmcc
^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - place
     - lines, branches
     - reason
   * - ``tmcc/zk_tmcc_detect.sv`` 98
     - 0, 1
     - TMCC position counter held at its full count, for a symbol whose items
       never end with ``last``. Every bench ends each symbol's items with
       ``last``.

zk_ts
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - place
     - lines, branches
     - reason
   * - ``ts/zk_ts_sender.sv`` 87-90
     - 4, 4
     - Return arm.
   * - ``ts/zk_ts_timer.sv`` 43
     - 1, 1
     - Default arm.
   * - ``ts/zk_ts_timer.sv`` 46-49
     - 4, 4
     - Return arm.

zk_vit
^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - place
     - lines, branches
     - reason
   * - ``vit/zk_vit.sv`` 238
     - 1, 1
     - Default arm.
   * - ``vit/zk_vit_ring.sv`` 116
     - 0, 1
     - A stream's end written in the same cycle as a traceback releases steps.
       Not met in the benches.
   * - ``vit/zk_vit_trace.sv`` 71
     - 1, 1
     - Default arm.


``make test-xinit`` runs the CI top tests again with other seeds of the
initial state (``+verilator+seed`` 1001 and 2002, with
``+verilator+rand+reset+2``), with the stimulus and checks of the CI run.
By default ``XINIT_TESTS`` names both top benches, so the target runs all 20
CI top tests, and ``XINIT_TESTS="zk_demod:<test> ..."`` runs some of them.
It has been run in parts, every CI top test with both seeds, and every run
passed.

.. list-table::
   :header-rows: 1
   :widths: 50 18 32

   * - tests
     - clocks per seed
     - run
   * - ``apb_regs``, ``apb_irq``, ``tables``, ``rst_traffic``,
       ``dp_reset_traffic``, ``dp_reset_ts_stall``, ``ts_backpressure``,
       ``main_qpsk12_first``, ``dp_reset_ts_stall_decoded``,
       ``small_apb_regs``, ``small_rst_traffic``, ``small_main_mode2``
     - within budgets of up to 15 M
     - an earlier tree
   * - ``main_64qam78``
     - 33,223,125
     - before the last zk_chest and zk_sync changes, 50 minutes
   * - ``hier_three_layers_mixed``
     - 25,504,755
     - before the last zk_chest and zk_sync changes, 29 minutes
   * - ``main_qpsk12``
     - 24,942,841
     - before the last zk_chest and zk_sync changes, 24 minutes
   * - ``main_qpsk12_first_test_mode``
     - 4,731,816
     - before the last zk_chest and zk_sync changes, 19 minutes for the two seeds in turn
   * - ``main_qpsk23_offsets``
     - 24,942,841
     - before the last zk_chest and zk_sync changes, 14 minutes
   * - ``main_16qam34``
     - 24,942,841
     - before the last zk_chest and zk_sync changes, 11 minutes
   * - ``hier_ppm100``
     - 23,570,651
     - this release's tree before the zk_pilot and zk_chest fixes, 16 minutes
   * - ``ts_stall_2ms``
     - 7,499,189
     - the same tree, 5 minutes

Before the last zk_chest and zk_sync changes of this release the target ran as ``make test-xinit JOBS=2
XINIT_TESTS="zk_demod:main_qpsk12 zk_demod:main_qpsk23_offsets
zk_demod:ts_stall_2ms zk_demod:main_16qam34 zk_demod:main_64qam78
zk_demod:hier_three_layers_mixed zk_demod:hier_ppm100"``, which runs the two
seeds of a test in parallel, longest budget first, and was stopped after
``main_16qam34``. ``main_qpsk12_first_test_mode`` ran through ``run_tests.py``
with the target's options and one job. Each wall time includes the model's
generation of the test, on a machine shared with other simulations (load
average 15 to 27 on 8 cores), so it says little about the speed of the
bench. Every run compared what its CI run compares: ``main_64qam78`` and
``main_qpsk12`` multiplex frame 1 whole with zk_demap and zk_vit equal to
their bit-true models, ``main_16qam34`` the same, ``main_qpsk23_offsets``
multiplex frame 1 whole, ``hier_three_layers_mixed`` expected packets 34 to
2,303, and ``main_qpsk12_first_test_mode`` packets 82 to 231 of multiplex
frame 0 with every clock gate open. ``hier_ppm100`` and ``ts_stall_2ms``
ran later with ``python3 dv/run_tests.py --reset-seed 1001 --reset-seed 2002
--jobs 2`` and the target's limit, with both seeds side by side.
``hier_ppm100`` compared expected packets 77 to 2,175 with each seed, and
``ts_stall_2ms`` every slot from the 780,200-clock stall on, as in CI.
The long test ``hier_switch_b`` passed with ``+verilator+seed`` 1001 and its
own stimulus (67.5 M clocks) after the zk_chest fix for pilots never stored,
and 2002 was not run for it. No test of this target ran on the final tree.

Mutants
-------

The mutant table ``dv/mutants/table.tsv`` holds deliberate test bugs. Each row
is one line of RTL, its original text, the faulty text and the test that must
catch it. ``dv/mutants/draw.py`` draws a unit's lines with ``shuf`` from a
fixed random source, half of them in control logic, and picks each fault from
a fixed list of operators. A unit's rows were drawn and committed in the
landing where its own tests first passed, before any mutant run. The shares
of the first draw are three rows each for zk_fft, zk_vit, zk_rs, zk_tdi, zk_ts
and zk_chest and two each for zk_sync, zk_pilot, zk_tmcc, zk_fdi, zk_demap and
zk_regs, 30 in all. Rows M10 and M11 left when zk_chest was split into step and
column modules, because the line of M10 was gone and the text of M11 had changed,
and M31 and M32 were drawn for zk_chest in their place (``draw.py --refill``).
Rows M16 and M22 were redrawn as M33 and M34 because their lines left the
RTL. Rows M09 and M32 left when the named widths and the shared rounding
function of ``zk_chest_step`` changed their text, and two rows were drawn
for zk_chest in their place (``draw.py --refill``), numbered M53 and M54
because the table had grown meanwhile. ``dv/mutants/run.py`` applies each row to a copy of the tree and runs its
test, finding the line by its text when its number has moved. A row counts as killed only when the test fails or its watchdog fires.
A build error or a wall-clock time-out is not a kill. A row that survived its
first test names the test that was added or found to catch it.

A second draw (M35 to M45, ``draw.py --more --lines``) covers logic added
after the first: ``zk_chest_profile``, ``zk_demap_soft``, ``zk_idle_cg``,
``zk_ts_queue``, the switch handling of ``zk_vit`` and ``zk_vit_ring``, and
the sync hunt of ``zk_rs_deint``. It takes only lines whose text is unique in
their file. No row fell in ``zk_chest_span`` or ``zk_demap_line``. M39 did
not build and left the table, and M45 was drawn in its place. M45 left when
its line went with the hold count of ``zk_idle_cg``, and M46 was drawn from
``zk_idle_cg`` in its place (``draw.py --refill``). M46 stops every group
gate after reset, so ``zk_ts:idle_enables``, whose watchdog starts only after
the table load, runs into the wall-clock limit, and the row names
``zk_tdi:table``, whose watchdog fires. M38 widens a cast in ``zk_demap_soft`` from 17 to 19 bits
where no value of 8-bit cells can reach the upper bits (a diagonal is at most
32,768 in magnitude, checked exhaustively for every cell pair), and it is
waived with that reason. M53 survived ``zk_chest:static_high``. It widens the
enable of zk_chest's ``power_r`` from ``valid_r[1] && token_r.has_in`` to
``||``, and the extra loads write either the squares of the token that reads
``power_r`` in its ``valid_r[2]`` clock or values that no clock reads, because
the squares change only in the ``valid_r[0]`` clock of a token and tokens are
``STEP_CLOCKS`` apart. It is waived with that reason, which was argued from
the RTL and not proved, and it is the second of the two waivers allowed.

A third draw (M47 to M52) covers the failure score of ``zk_sync_search`` and
the scale and MER stages of zk_fdi, drawn over line ranges and committed
before any run. Against the tests first named, M48 and M51 were killed, and
M47, M49, M50 and M52 survived. M50 and M52 are killed by ``zk_fdi:missing``
and ``zk_fdi:mer_single``, whose MER checks they fail. M49 makes a peak at
the period's last position give a coarse timing of L, and ``zk_sync:timing_wrap``
was added to accept a lock there. M47 also loads the reference position on a
block below the threshold, so the next passing block is scored as a failure,
and ``zk_sync:gap_lock`` was added, in which such blocks alternate with passing
ones and the mutant loses the lock.

Formal
------

``make formal`` runs each ``.sby`` file under ``formal/`` and fails at the
end on any failed, undecided or broken task. The proofs run with the clock
gates open (``formal/common/zk_cg_open.sv``), except the ``gated``,
``pool_gated`` and ``pool_miss`` tasks of ``formal/ts/ts_input.sby``. Those read the simulation model of zk_cg (a
latch open while the clock is low, and an AND) through
``formal/common/zk_cg_real.sv`` and run with ``multiclock on``, so a gated
group that misses a clock it needs fails the proof. Elsewhere gating is
checked in simulation only. A property is also a concurrent assertion at the
end of its unit, so the unit benches check it in simulation, except those
listed under Known issues. Tasks marked "must fail" check the harness: each
must reach its cover-like failure, or the proof would be vacuous.

Times are the process time of each task in one run of ``make formal-ci``
held to two cores (``taskset -c 4,5``) on the shared machine, where sby runs
the tasks of a file side by side, so they include waiting for the other
task. The ``ts_queue.sby`` times come from a run of that file outside ``make
formal`` on two cores. After the hold clock of the zk_ts queue gate was
removed, the ``gated``, ``pool_gated`` and ``pool_miss`` tasks of
``ts_input.sby`` were run again one at a time beside one other proof and
took 4 s, 253 s and 19 s of process time (``pool_miss`` failing at step 7, as
it must). The ``tdi.sby`` times are the wall-clock times of each task run
alone from ``formal/tdi`` (``sby -f -d <work folder> tdi.sby <task>``) beside
one other proof on the shared machine. The ``ts_sender.sby`` times come from
one run of ``make formal PROOFS=formal/ts/ts_sender.sby`` on the shared
machine without ``taskset``, its five tasks side by side.

.. list-table::
   :header-rows: 1
   :widths: 22 50 16 12

   * - proof
     - property
     - depth
     - time
   * - ``formal/vit/vit.sby`` ``layers``
     - a short zk_vit build (three layers, blocks of 8 + 16 + 8 steps, a ring
       of 64) never mixes layer contexts: the ACS reads LLRs only from its
       job's ring and path metrics only after its own job wrote them,
       traceback starts from its job's best state with its layer, and a
       buffered byte leaves with the layer of the job that wrote it, under
       free inputs, stalls, restarts, switches and DP resets
     - unbounded (abc pdr)
     - 44 s
   * - ``formal/vit/vit.sby`` ``owners``
     - with the rings' outputs free, a survivor word is read only by the
       traceback of the job that wrote it, and nothing of a stream ended by a
       restart leaves the buffer
     - unbounded (k-induction, depth 4)
     - 11 s
   * - ``formal/vit/vit.sby`` ``wait``
     - a layer with a complete block waits for at most two blocks of other
       layers
     - unbounded (k-induction, depth 4)
     - 12 s
   * - ``formal/vit/vit.sby`` ``reach``, ``tight``, ``sanity``
     - must fail: a drained byte (step 86), two other blocks first (step 81),
       an LLR read of the watched layer (step 14)
     - 120, 200 and 45 steps (abc bmc3)
     - 13, 13 and 13 s
   * - ``formal/tmcc/tmcc_switch.sby`` ``prove``
     - zk_tmcc_params with free inputs: the set of the newest epoch is the
       set in use and changes only with the epoch, in one clock, the old
       epoch's set kept; epochs move only at a frame boundary or for a commit
       while no frame timing is valid; the countdown switch only at the wrap
       from 0 to 15, made also when the last countdown field is erased (DR-17)
       and with a commit pending, which then waits. One assumption: no frame
       boundary falls inside a field parse.
     - unbounded (abc pdr)
     - 15 s
   * - ``formal/tmcc/tmcc_switch.sby`` ``reach``
     - must fail: the DR-17 switch with a commit pending is reachable
     - unbounded (abc pdr)
     - 37 s
   * - ``formal/ts/ts_sender.sby`` ``prove``
     - zk_ts_sender with three layers, free timer, slot map, sink and DP
       reset, and the queues as zk_ts_queue presents them, a DP reset
       discarding all but an exempt head: every packet has 188 bytes and one
       tuser, and a layer's packet is exactly its next head packet, whole, so
       none is sent twice, reordered or lost except those counted by
       ``o_late`` and those a DP reset discards before their first byte is on
       the port. Only a present packet is read and only the packet on the
       port is exempt. A stalled beat stays unchanged, ``o_ts_tvalid`` stays
       high from a packet's first byte taken to its last, and no first byte
       is presented in the clock after DP reset was low. After a DP reset the
       first map read is of slot 0, with no late pulse. At every slot 0 a
       bank switch or bank error, never both, comes exactly when the frame's
       epoch differs from that of the frame reached before it since the DP
       reset (doc/ts.rst, Bank switching), and the active bank is read unless
       the frame switched.
     - unbounded (k-induction, depth 4)
     - 5 s
   * - ``formal/ts/ts_sender.sby`` ``sanity``, ``dp_sanity``, ``dp_stall``,
       ``bank_sanity``
     - must fail: packets expected one ahead (step 11), a DP reset that also
       discards the packet on the port (step 12), no beat stalled across a DP
       reset (step 10), the epoch of the last frame reached kept across a DP
       reset (step 8)
     - 20, 24, 24 and 16 steps
     - 12, 20, 7 and 3 s
   * - ``formal/ts/ts_input.sby`` ``prove``
     - zk_ts at two layers sharing a pool of two places, with the sender,
       slot timer and slot map cut and a reader shaped like the sender in
       their place, under a free source of whole packets and a free reader,
       count clears and DP reset. The reader may read from a packet without
       keeping it across a DP reset, as the sender does before the packet's
       first byte is on the port. Every packet offered is stored, with its
       layer and flags, exactly when a place is free and its layer is built,
       and is dropped otherwise. A drop pulses ``o_drop`` once for its layer
       in the next clock and moves the drop count of ``zk_regs_counters`` by
       exactly one until it saturates. The 94 words of a stored packet are
       written once each, in order, into its own place, and nothing of a
       dropped packet is written. Each layer's packets become present whole
       and leave the pool, read or discarded, in the order they were stored.
     - unbounded (k-induction, smtbmc with yices, depth 4)
     - 27 s
   * - ``formal/ts/ts_input.sby`` ``gated``
     - as ``prove``, with the gate model in the main and queue gates of
       zk_ts and in the gate of the drop count (the timer's gate is cut with
       the timer)
     - unbounded (k-induction, depth 8 steps of the global clock)
     - 34 s
   * - ``formal/ts/ts_input.sby`` ``pool_gated``
     - as ``gated``, and every word read is the next word of the packet the
       reader takes, with the read addresses and the RAM's contents (each
       place a list holds keeps the words written so far of the packet its
       flags name), so the queue with its gate reads and writes every packet
       whole
     - unbounded (k-induction, depth 8 steps of the global clock)
     - 250 s
   * - ``formal/ts/ts_input.sby`` ``pool_miss``
     - must fail: the queue's gate may stay shut while a packet is written
       (step 7)
     - 40 steps of the global clock
     - 51 s
   * - ``formal/ts/ts_input.sby`` ``words_ahead``
     - must fail: with open gates, on one steady stream of layer A packets
       read at once, every word read expected from the packet one ahead
       (step 193)
     - 260 steps (abc bmc3)
     - 82 s
   * - ``formal/ts/ts_input.sby`` ``drop``, ``reuse``
     - must fail, each on a steady stream of layer A packets: an overflow
       drop (step 379), and a packet stored into a place a read has released
       (step 472)
     - 400 and 500 steps (abc bmc3)
     - 42 and 59 s
   * - ``formal/ts/ts_queue.sby`` ``lists``
     - the zk_ts packet pool, at two layers and three places, keeps every
       layer's packets in order and its head and full flags right under a
       free writer, reader and DP reset
     - unbounded (abc pdr)
     - 1,294 s
   * - ``formal/ts/ts_queue.sby`` ``words``
     - the same, and every data word read is the right next word
     - 20 steps
     - 425 s
   * - ``formal/tdi/tdi.sby`` ``steady``
     - a reduced zk_tdi (regions of 12 cells across two banks, every delay
       from 0 to 12 symbols and overflowing regions, one watched cell picked
       at any time) with no stalls: every output has the valid flag the
       rules give, the watched cell leaves once, exactly its delay later,
       and is stored at one place only, and no sleeping bank is enabled.
       Depth 150 reaches output 26 (symbol 13), so the watched cell is
       checked at every delay D up to 12 for input symbols 0 to 12 - D.
     - 150 steps (abc bmc3)
     - 112 s
   * - ``formal/tdi/tdi.sby`` ``free``
     - the same with free input valid and output ready. Depth 59 reaches
       the first five outputs (to carrier 0 of symbol 2), so the only
       delayed cell that leaves within the bound is one of delay 2 from
       symbol 0, and the task checks the valid flags and undelayed cells
       otherwise.
     - 59 steps (abc bmc3)
     - 353 s
   * - ``formal/tdi/tdi.sby`` ``late``, ``reach``, ``stall``
     - must fail: the watched cell expected one delay later (step 58), the
       watched cell leaving at delay 12 (step 138), and leaving at a delay
       of 2 or more after an idle input and a stalled output while it
       waited in its line (step 58, free stalls)
     - 100, 150 and 90 steps (abc bmc3)
     - 26, 20 and 34 s
   * - ``formal/fft/order.sby``
     - zk_fft's pruned pass order visits and writes exactly the blocks and
       outputs that reach the carrier range, for 16- and 32-point transforms
     - 36 steps
     - 24 s
   * - ``formal/mutants/``
     - equivalence of mutant rows that no input can expose
     - see each file
     - 92 s and 213 s (``m07.sby`` ``prove`` and ``sanity``)

The input proof (``formal/ts/ts_input.sby``) follows each packet from
``i_pkt_valid`` into the pool and out of it. In place of the cut sender, the
reader of ``ts_queue.sby`` (``formal/ts/ts_pool_reader.sv``) reads or
discards one layer's head at a time, as ``ts_sender.sby`` takes the queues.
Together with ``ts_queue.sby`` (the lists at three places) and
``ts_sender.sby`` (the pool to ``o_ts``), this shows that zk_ts loses or
duplicates no packet, except those dropped on overflow and counted, those
discarded late and counted by ``o_late``, and those a DP reset discards
before their first byte is on the port. Each step rests on its own proof, and
no single proof runs the whole unit. Every one of the three takes DP reset.
The input proof shows safety only, so an input that stalls for good would not
fail it. The ``ts_queue.sby`` reader keeps every packet it has read from
across a DP reset, while the ``ts_input.sby`` reader may also let a DP reset
discard one, as the sender does before the packet's first byte is on the
port.

Two deliberate test faults, each applied to a copy of ``zk_ts.sv``, checked
the ``gated`` task before the read path was added. With ``drop_r`` taken out
of the activity of the main gate, ``gated`` failed at step 7 while ``prove``
passed on the same copy. The queue's gate gives no clock after its last
move, and ``pool_gated`` proves the pool with that gate, DP reset with a
packet kept or dropped included. The drop, pairing and write rules also stand as
concurrent assertions at the end of ``zk_ts`` (``a_drop_only_full`` to
``a_pend_held``). The packet numbers of the harness have no counterpart in
the RTL, so in simulation the order and contents of the packets are the
bench's own comparison. The step of one in the drop count has no concurrent
assertion in ``zk_regs_counters``.

``make formal`` took 3,930 s on the shared machine, most of it in
``ts_queue.sby`` (42 minutes for ``lists``), before ``ts_input.sby`` was
added, and has not been run whole since. CI runs ``make formal-ci``, the
zk_vit, zk_tmcc, zk_ts sender, zk_ts input, zk_fft order and mutant proofs.
It leaves to ``make formal`` the zk_ts pool proof, which takes most of an
hour, and the zk_tdi proof, whose five tasks take 545 s run one at a time and
would take ``make formal-ci`` well past its 9 minutes. On this release's
tree, ``make formal-ci`` passed in CI, and the two proofs left out of it were
run at 72bc7bb (the RTL and proofs of fa9f2fb) with ``make formal
PROOFS=...`` beside the long runs: ``ts_queue.sby`` passed (``lists`` in 8
minutes 18 s, ``words`` in 3 minutes 56 s of wall-clock time), and every
``tdi.sby`` task ended as its file expects, ``steady`` and ``free`` passing
(41 s and 84 s) and ``late``, ``reach`` and ``stall`` failing as they must.
With ``pool_gated``, ``words_ahead`` and the DP reset of the sender proof,
``make formal-ci`` took 8 minutes 59 s held to two cores on the shared
machine, the run that gave the times above.

The zk_tdi proof is bounded. Two unbounded attempts with abc pdr on the
properties of ``steady`` under free stalls were stopped without a result. The
first found the watched output by counting outputs and left the watched
cell's place to the solver. After shorter runs of all checks together it ran
for 15 minutes on the trace checks and 6 minutes on the valid flags. The
second queued the expected outputs at the input, as the harness now does. It
ran for 20 minutes on the trace checks with the place left to the solver and
for 43 minutes with the place given by the address rule, and for 37 minutes
on the valid flags. k-induction was not tried. The output buffer keeps any contents for as long
as the output stalls, so the step would need invariants that tie every cell
in flight (input register, nine pipeline stages, output buffer, pointer RAM
and the store model) to the harness's queue.

Known issues
------------

Each entry is a failing test, a missed target, a weakness or a feature not
built yet.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - item
     - reason
   * - BER measurement
     - ``make ber`` on the model before the zk_pilot SP power rule meets the BER target for QPSK 1/2
       (0.15 dB), 16QAM 3/4 (0.16 dB) and 64QAM 7/8 (0.18 dB), see
       doc/model.rst and README. Every bracket point holds at least 500
       bit errors, which at 5 to 14 bits per Viterbi error event are 57
       events or more. Each crossing rests on one set of seeds per
       process. ``make csi-fade`` measured the bit-true BER of QPSK 1/2
       in AWGN at 4.9 dB with both CSI rules on the same bits and noise:
       2.24x10^-4 (330 errors) with the averaged reference against
       2.33x10^-4 (344 errors) with the per-symbol one, one seed, the
       same counts before and after the failure score of the lock monitor
       entered the model. The double-precision receiver uses
       zk_chest's shifted eight-column filter, so the 0.5 dB margin
       covers the fixed-point loss only. The BER of a layer in a mixed
       coherent group was not measured.
   * - GI lock at low C/N
     - Before the failure score (DR-38) the zk_sync model lost GI lock in
       three of the four QPSK 1/2 runs of ``make ber`` at 4.8 to 5.2 dB.
       On this tree none of the 16 bit-true runs of ``make ber`` lost
       lock, and ``make sync-lock`` kept lock over 20,000 symbols at
       3.77 dB in mode 1 at every guard and in mode 3 at GI 1/32 with
       neither frame nor SP lock held. At the top ``lock_loss`` now runs
       noise for the detection bound plus four symbols and detects the
       loss within it, and ``lock_qpsk12_cn48`` runs the RTL on the
       samples of a point that lost lock before, see the results of the
       long runs.
   * - DR-01 range
     - At the BER target points 0.28%, 2.50% and 0.85% of QPSK, 16QAM
       and 64QAM cell axis values sit at +-127, and 0.10%, 0.30% and
       0.03% of the LLRs differ from those of the same cells without the
       limit (``make ber``). doc/demap.rst allows 1%.
   * - CSI clamp and reference
     - CSI clamps at 15 on 26.0% of QPSK cells at 5.2 dB, 12.4% of 16QAM
       cells at 14.2 dB and 0.3% of 64QAM cells at 21.9 dB (``make
       ber``, averaged reference). Its BER cost was not measured.
       Pilot noise raises the CSI reference by log2(1 + 9/(16 C/N))
       bits. The reference is a 32-symbol average of the pilot level
       (DR-33), so a lasting input-level change that the block exponent
       does not follow shifts every cell's CSI until the average takes
       it up; a 12 dB step takes 78 symbols to come within 1 dB. ``make
       csi-fade`` rests on one seed. It runs at the reset values, and
       the fade case keeps GI lock through the 10 dB fade.
   * - offset search at low C/N
     - The zk_pilot offset sweeps run with little noise. ``make
       offset-search`` ran the bit-true zk_pilot model on frequency-domain
       symbols at 4.9 dB (the bit-true QPSK 1/2 crossing) and 3.9 dB.
       On the small build in mode 1 it fails at both points: 8.8 to 24.6%
       of first decisions are wrong, 3 of 5,200 acquisitions locked on an
       offset outside the search range, and the held offset lock fell 11
       times in 32,533 symbols (once at 4.9 dB), each fall a restart of
       every layer. The small build in mode 2 makes 1.3 to 7.8% wrong first
       decisions without a wrong lock or a loss, and the large build in
       mode 1 made none (doc/model.rst). The RTL has not run at these C/N.
   * - SP search with the layouts unknown
     - Until the segment layouts are known, an SP decision needs its
       candidate to lead the second by four times the spread of the other
       three powers. ``make sp-search`` found no false SP lock in 335,664
       symbols of 13 DQPSK segments, on both builds, in modes 1 to 3 and
       from 3 dB to no noise, but the rule allows a rare one, which falls
       through the hysteresis and after frame lock raises ``LOCK_LOST``
       (found by reasoning). Beside one coherent segment of thirteen the
       SPs decide in only 4 to 18% of the symbols at 13 dB and below, so
       that SP lock comes late or not at all before the layouts are known
       (doc/pilot.rst, Known limits).
   * - TMCC before the layouts are known
     - A segment's layout is chosen from an exact and unerased B1 to B19
       of one layout, so ``SYNC_TOLERANCE`` applies only from the
       confirmation on. A frame in which no segment has such a head does
       not start the search, and data that match a head by chance cost a
       frame (found by reasoning, not tested with noise). AC bits still
       take both layouts' positions until the layouts are known, and B17
       to B19 of a raw frame with both segment types are the sign of the
       mixed sum (doc/tmcc.rst). The fault that this rule mends was shown
       on the small build and in the ``zk_tmcc`` bench only. The top test
       ``hier_acquire_mixed`` passes with and without the mend.
   * - mixed coherent groups
     - zk_chest equalizes every cell of a coherent group that mixes
       modulations on the 64QAM scale, and zk_fdi brings the cells of a
       QPSK or 16QAM layer back to their own scale, so these cells are
       rounded twice. The ±127 limit of the 64QAM scale leaves such QPSK
       cells within ±55, 1.7 times a point, against 4 times in a group of
       QPSK alone. The BER cost of either was not measured, and the BER of
       a layer in a mixed group was not measured. A streaming layer whose
       group another layer's switch makes mixed or single keeps its own
       scale through zk_tdi, and ``hier_switch_mixed_i2`` runs such a layer
       at I = 2 without loss.
   * - low input level
     - At an input 12 dB below normal with a fixed block exponent
       (``zk_chest:level_down``) the 11-bit data storage costs 5.6 dB of
       SDR against the double-precision estimator (43.08 against 48.67
       dB).
   * - countdown switch
     - ``zk_demod:hier_switch_b`` and ``hier_switch_b_erased`` pass.
       Before the rule for pilots never stored (doc/chest.rst), the erased
       run left layer B's packet 11 of multiplex frame 2, its first after
       the acquisition switch at symbol 612, uncorrectable, while
       ``hier_switch_b`` decoded it on the same stimulus with other random
       initial values. zk_chest interpolated the first symbols of the frame
       with column RAM words of the symbols before the first parameter set,
       which it had never written, and took its first delay-profile jobs
       over them. The cause was found by reading the RTL and the chapters
       and both runs pass with the rule. A probe of the
       RAM words at symbol 612 was not run to that point.
       ``hier_switch_b_mixed`` passes as well, so DR-17 and a change of
       modulation are shown at the top end to end.
   * - forcing after a DP reset
     - A ``DP_RESET`` after a commit has taken effect, with no new commit,
       resets zk_tmcc to unforced parameters and frame timing while zk_sync
       keeps the committed mode and guard (doc/interface.rst). The rule is
       specified and not changed, and no test covers a release without a
       new commit. A commit that clears ``FRAME_EN`` while frame timing is
       forced sends zk_tmcc back to its frame search, and the frame decoded
       meanwhile is lost: in ``small_bank_countdown_restart`` (at c54022a)
       multiplex frame 1 had no output frame and its 12 packets of A counted
       in ``RS_UNCORRECTABLE`` on a clean signal.
   * - change of receive choice
     - ``hier_partial_switch`` and ``hier_partial_leave`` pass with
       steps of -149 and +150 samples against the bound of 152, with 3
       and 2 samples to spare. Out of partial reception the whole-band
       first path read 43, 45 and then 47 samples, against 44 before the
       switch, while the timing loop made 45 insert and skip pairs in
       partial reception. The eight reference reports after the change
       of width (doc/sync.rst) took the 45, and the 47 stayed within the
       move margin. A larger displacement of the recovered grid during
       partial reception is followed as a real move of the paths and
       adds to the step, and a real move within the eight reference
       reports is not followed at all. A commit written after symbol 0
       of the new frame has entered the block leaves that symbol pruned
       when leaving partial reception. doc/interface.rst forbids that
       timing, and no test checks it. Leaving partial reception with a
       DQPSK center segment (DR-26) is run with forced frame timing only,
       so ``FRAME_LOCK`` from the TMCC search is not shown held across it.
   * - first slot-map bank switch, top level
     - ``small_bank_first_switch`` loads bank 1 with the map in use, so
       the TS is the same from either bank, and the change of bank is seen
       in ``SLOT_BANK`` and ``IRQ_STATUS`` only. The case runs one layer
       on the small build. A switch at the end of the first decoded frame
       to a different map on the large build, with B decoding, is run by
       ``hier_partial_switch_64qam`` and ``hier_partial_leave_64qam``.
   * - CPE at a change of carrier range, top level
     - ``hier_partial_switch_64qam`` and ``hier_partial_leave_64qam`` do
       not show the CPE that zk_pilot dropped at a change of c0 before it
       held it. On that tree layer A was error-free in both at 24 clocks
       per sample, and in the switch case also with seed 5, with a 1.5 kHz
       offset, with 1.5 kHz and +20 ppm, and at C/N 30 and 26 dB. The loss
       of 12 packets of A was seen at 16 clocks per sample, below zk_sync's
       minimum of 24, which the bench's player refuses. The CPE accumulated
       by the switch in these runs is not observed at the top, so the rule
       rests on zk_pilot's ``mode1_range_switch`` and
       ``mode1_abandon_phase``, which were not run with these tests.
   * - first frame after a start
     - zk_rs holds a frame-start byte found in hunt at once and
       tolerates up to three wrong sync bytes after it, so a layer whose
       first symbols decode badly keeps its first frame (``zk_rs``
       ``first_frame_syncs``, ``acquire_dqpsk13``, ``acquire_dqpsk_a``).
       A layer still loses its first frame when four or more sync bytes
       after its frame-start byte are wrong, as when a DQPSK layer's
       erased first symbol holds 816 bytes or more (mode 3, 13 segments
       at 7/8). Not tested. The bit-true model's zk_rs takes the
       frame-start byte in hunt in the same way (doc/model.rst).
   * - zk_chest at a modulation change, top level
     - The held columns, the variant 2 condition and the segment rule of
       the delay-profile jobs (doc/chest.rst) are checked by the
       ``zk_chest`` bench (``dqpsk_to_coherent``,
       ``dqpsk_to_coherent_wide``, ``coherent_to_dqpsk``) against the
       generator's model and the separate bit-true model. At the top the
       countdown switches of layer A between 64QAM 3/4 and DQPSK 1/2 with
       B streaming (``hier_switch_a_dqpsk``, ``hier_switch_a_coherent``)
       pass on this release's tree, at I = 0 only.
   * - long tests on one tree
     - The CI proofs ran in ``.ci/run`` at 26d14e0, this release's RTL.
       ``ts_queue.sby`` and ``tdi.sby`` ran at 72bc7bb, and the RTL of
       zk_ts and zk_tdi and the packages have not changed since. Coverage
       did not run (Coverage). 49 of the 55 long tests ran and passed on
       this release's RTL; ``hier_mode3_ti``, ``hier_switch_mixed_i2``,
       ``hier_broadcast``, ``hier_sp_one_coherent`` and the two mode-2
       ``small_acquire_*`` tests passed on earlier RTL only.
   * - top-level test plan
     - Every case that the requirements name has a top-level test, but
       several run only in ``tests_long`` and some have no result on the
       final tree. Every CI top test of the large build runs mode 1 with I = 0,
       and the small build's run mode 2, or mode 1 GI 1/32 for the bank
       switch, with I = 0, so time interleaving,
       mode 3, unforced acquisition, both resets under three-layer
       traffic, loss of lock and the symbol overrun are tested in
       ``tests_long`` only. A countdown change of B's modulation is tested
       by ``hier_switch_b_mixed`` alone, and the erased countdown field
       runs only with a change of code rate (``hier_switch_b_erased``).
       The one countdown switch at the top with I > 0 is
       ``hier_switch_mixed_i2`` (mode 2, I = 2). The impulse at I > 0 runs on QPSK layers only, where
       DR-05 also names 64QAM 7/8. ``lock_loss`` forces the frame timing,
       so a loss of TMCC frame lock and a wrong current set for two frames
       are tested in the zk_tmcc bench only. Unforced acquisition at the
       top runs in mode 1 only.
   * - pacing grid of the bench
     - The top bench takes its slot grid again after a spacing change,
       and follows one step of the grid at a change of receive choice as
       doc/ts.rst specifies. It cannot see a step of four samples or
       less.
   * - window moves
     - At start-up, path jobs whose time interpolation reaches pilots
       from before the window settled report a last path of 512 or 683
       samples, so the window moves to +32 and back (-36 in
       ``boundary_qpsk12``), two moves where one would do. After a
       handover the RTL moved once in ``path_handover`` (+12), where the
       bit-true chain moves three times (+12, -11, +11) to the same
       offset. A first path more than about 43 samples from G/8 on the
       fixed grid can be read as its alias. When decoding starts within a
       few symbols of the release (``commit_under_reset_frame``), a
       start-up move (-11 samples at symbol 209) falls between the first
       two frame starts and adds to the grid step of a change of receive
       choice, and the test takes it out before the bound.
   * - lock hysteresis at G = 256
     - With one path at G = 256 the leading edge moves by more than the
       position tolerance in about 3% of blocks (6 of 192 at C/N 30 dB
       in the bit-true model), and in 9% at 3.77 dB. The failure score
       takes each failure back at the next good block, and over 20,000
       symbols at 3.77 dB it reached 6 of its limit of 16 at the reset
       value (doc/model.rst, Lock monitor at low C/N). Lower values of
       ``LOCK_HYSTERESIS`` were not run at that C/N.
   * - long-echo SDR
     - The shifted eight-column filter reaches 11.7 dB (0/500) and 15.2
       dB (5:3:2) static at C/N 20 dB, within 1 dB of the floating-point
       estimator as required, but low for 64QAM on such echoes.
   * - power controls
     - ``power_partial`` passes with 15.1% of the flop-cycles and 7.7% of
       the zk_tdi accesses of 13-segment 64QAM 7/8 decoding, and
       ``power_partial_qpsk12`` with 27.4% against the lighter QPSK 1/2
       reference. zk_pilot's gate stays open while zk_chest paces its
       output phase at one carrier per eight clocks, so its flops are
       clocked in 17.4% of the clocks of 64QAM decoding (doc/power.rst).
       The zk_demap serializer phase (7 flops per layer) runs whenever
       zk_demap works on any layer, because it is smaller than a gate's
       own overhead. The power count is valid only with ``i_test_mode``
       low, which the bench enforces.
   * - small build
     - The small-build top tests feed samples 48 clocks apart, eight
       times faster than the nominal 384, and none runs time
       interleaving. A set without a partial-reception segment gives no
       configuration error on the small build (DR-27).
   * - synthesis of this release
     - Every unit of the large build meets 2,563 ps at WC before
       placement on this release's tree with the clock gates, and every
       unit of the small build and the small top (doc/synthesis.rst).
       zk_chest was synthesized again in both builds after its filter and
       equalizer were time-shared, the other units and the small top
       before it. The large top was last synthesized before path
       selection.
   * - FFT pruning
     - Pruned outputs are bit-exact with the chapter's pruning rule, not
       with the unpruned transform, because the block exponent is
       measured over the values a pruned pass writes. The SQNR of the
       ten bins around DC was 55.8 dB in a probe on the bit-true model,
       against 64 to 69 dB elsewhere.
   * - design review
     - The relative CSI, the two partial flags and the unit timing had
       an independent review (DR-24 to DR-31), and DR-32 to DR-37 come
       from a code review of the later changes. The frame number in the
       stream tag, the zk_ts pool in linked lists, the first frame from
       zk_rs's fill, path selection, the mixed-group scale and the
       planned-switch flush had no independent design review.
   * - top-level control glue
     - Layer restarts on symbol overrun and on loss of lock, FFT pruning
       and the region event are made by ``zk_demod_control`` in
       ``rtl/top`` rather than by a unit. The prune margin is a constant
       32 carriers.
   * - zk_rs packet ring
     - The ring holds two packets per layer (374 bytes) rather than the
       architecture's 204, because three layers in bursts reached only
       0.49 bytes per clock with one.
   * - energy-dispersal clocking
     - The PRBS is not clocked during sync bytes, as in the model. The
       reference documents at hand do not settle this.
   * - table values
     - Several table contents in the model (mode 2 and 3 TMCC and AC
       positions and randomization, pilot PRBS seeds per segment) are
       the model's own construction, listed in doc/model.rst. The RTL
       does not depend on them.
   * - small-build coverage
     - zk_tdi runs its small-build sizes as a second instance under the
       large package rather than from the small file list.
   * - timing and layout
     - zk_regs of the small build and zk_demap of the large build pass
       ``make pnr`` on this tree and the present port budget, zk_demap
       with 0.9 ps of hold slack at BC. zk_regs of the large build passed
       on an earlier tree, before its commit is kept under DP reset. zk_sync
       had 4.85 ps of setup slack after global routing and its router was
       stopped for lack of memory. zk_tmcc failed on hold in its first attempt and stopped
       at the hold repair's buffer limit in its second. Both ran with
       50 ps of hold uncertainty, which made nearly every short register
       path a hold endpoint. The hold uncertainty is now 10 ps, with the
       skew to a neighbour in the port delays, and zk_tmcc and zk_vit have
       cores just large enough for their macros, because detailed routing
       spends its time on the mostly empty core. Under these settings
       zk_tmcc (third run) and zk_vit (second attempt) met hold and setup
       after global routing, and their detailed routing had not finished
       when these results were collected. zk_fft was stopped in detailed
       routing under the earlier settings. zk_tdi, zk_pilot, zk_chest and
       the other units were not laid out, and neither top was
       synthesized again on this tree (doc/synthesis.rst).
   * - gate level
     - ``make gate`` runs one zk_vit bench test on its netlist per
       build, and every output is known and equal to the RTL's in
       every clock after reset. The small build's zk_rs netlist passes
       the same check, and so does the large build's, after the
       packet-ring counters were given a reset through library gates that
       synthesis keeps (doc/synthesis.rst). No top-level test has run on a
       synthesized netlist.
   * - coverage
     - ``make coverage`` has not run on this tree with the report that sums
       ``verilator_coverage``'s own output. Its whole-suite figures come from
       an earlier tree and the earlier report, which passed on the measured
       units with ``rtl/pkg`` not measured and the arms that end in a
       ``return`` counted as not hit (Coverage). On this tree only the
       zk_regs, zk_tmcc, zk_tdi, zk_ts, zk_fdi, zk_fft, zk_pilot, zk_rs and
       zk_demap benches have run under the new report. The functions of zk_sync and zk_chest
       still return from their arms, so those arms count as not hit.
       Verilator places points in the functions of some packages only
       (``zk_fft_pkg`` and ``zk_rs_pkg`` in the benches run), so the functions of the others
       have no figure of their own. ``make
       test-xinit`` has run every CI top test with both seeds, in parts, 18
       of them before the last zk_chest and zk_sync changes (Coverage).
   * - formal with open gates
     - Every proof but the ``gated`` and ``pool_gated`` tasks of
       ``ts_input.sby`` and ``ts_pool_hold.sby`` runs with the clock gates
       open. Those cover the input side and the pool of zk_ts with their
       gates, but the sender, slot
       timer and slot map are cut there, so a gating fault in them or in any
       other unit is found in simulation only. The zk_ts pool and zk_tdi
       proofs are not run in CI because of their run time (Formal).
   * - zk_tdi proof bounded
     - The zk_tdi proof is a bounded model check (Formal). Without stalls it
       reaches every delay of the reduced store, but with free stalls its
       59 steps reach delayed cells of delay 2 only, so cells delayed
       longer under backpressure are checked by the zk_tdi bench alone. The
       harness traces one bit of the cell (bit 0), and the other bits rest
       on their taking the same path, which the bench checks on every
       output cell. The queued outputs and the store model exist in the
       harness only, so zk_tdi carries no concurrent assertion of these
       rules, and in simulation they are the bench's own comparison.
   * - zk_ts proof properties without concurrent assertions
     - The DP reset and stream rules that ``ts_sender.sby`` proves (no first
       byte presented after a clock of DP reset, ``o_ts_tvalid`` high from a
       packet's first byte taken to its last, reads only of a present packet,
       exempt only for the packet on the port, slot 0 first after a DP
       reset, the bank rule at every slot 0) and the word check of
       ``pool_gated`` are
       written in the harnesses only. zk_ts_sender and zk_ts_queue carry no
       concurrent assertion of them, so the Verilator benches do not check
       them.
   * - lock at the QPSK 1/2 crossing, RTL
     - ``lock_qpsk12_cn48`` passes with the failure-score lock monitor
       and passed on the tree before it too. On these samples the bit-true zk_sync model lost
       GI lock with zero loop words, but the RTL, whose loops follow
       zk_pilot's estimates, held every lock to symbol 660. The test
       therefore shows that the RTL keeps lock and decodes as the model
       there, not that the old rule loses it at the top. No other seed or
       C/N was run at the top.
   * - MER per layer at the top
     - At 32 dB the model's MER of the three layers of
       ``hier_three_layers_mixed`` lies within 0.11 dB (30.30 to 30.41 dB),
       so the 0.5 dB check finds a layer measured on a wrong grid, as
       before MER per layer, but not cells of one layer counted in another
       layer's group of the same group scale. No test at the top gives the
       layers MERs further apart.
