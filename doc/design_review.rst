Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported the faults they could show.
A second reading of the plan and the requirements added the findings from
DR-14 on. A review of the relative CSI, the two partial flags and the timing of
the units, made after they were built, added DR-24 on. The BER runs of the model
added DR-38, and a top-level run with an integer offset added DR-39. Each row
gives the failing case, its severity, the fix now in the specification, and the
test or run that covers it. A finding whose test does not exist yet says so,
and the test is in the test plan (doc/verification.rst).

.. list-table::
   :header-rows: 1
   :widths: 8 30 7 30 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-01 cell scale
     - The cell held Y·conj(H) with a 4-bit log of \|H\|², so 64QAM decision
       thresholds landed up to 12% off and the outer points failed without
       noise.
     - high
     - zk_chest scales Y·conj(H) by a ROM reciprocal of \|H\|² and the cell
       holds the normalized value. The log CSI is only the LLR weight.
     - ``zk_chest`` bench: ``static_high`` and ``fade`` place 16QAM and 64QAM
       cells on the fixed grid. ``zk_demod`` ``main_16qam34`` and
       ``main_64qam78`` decode 13 segments at 20 and 26 dB. ``make ber``
       measures the share of LLRs changed by the cell limit against the 1%
       of doc/demap.rst, and the BER target, which all three
       configurations meet (doc/model.rst). The noiseless two-path 64QAM
       chain test is not run.
   * - DR-02 first path
     - With the 0/500-sample 1:1 profile at GI 1/4 the GI correlation is flat,
       so the window sat about 250 samples late and the first path leaked into
       ISI.
     - high
     - The first and last path of the delay profile place the window. Moves
       are tagged and derotated so time interpolation never mixes positions.
     - ``zk_sync`` ``echo500`` (the 0/500 echo at GI 1/4 locks on the
       leading edge) and ``handover``, ``zk_chest`` ``sdr_11_500_*``,
       ``sdr_532_*`` and ``echo_mode3``, and in ``tests_long`` ``zk_demod``
       ``path_echo500``, ``path_handover`` and ``path_echo813``, which pass
       with the window offset equal to the bit-true chain's.
   * - DR-03 integer offset
     - A band-edge correlator sees no edge on the small build or a pruned
       large build, so a 6-carrier offset went undetected and TMCC never
       synchronized.
     - high
     - The integer offset is found from symbol-to-symbol products at the TMCC,
       AC and CP positions within one segment. Pruning is lifted below lock.
     - ``zk_pilot`` bench: ``mode1_offset_p6``, ``mode1_offset_m20`` and, on the
       small build, ``small_mode3_offset_p6``. Loss and re-acquisition in
       partial reception need the top level and are not run yet.
   * - DR-04 slot-map bank
     - The bank switched at the received frame boundary while about 68 slots
       of the old output frame were still to go, and DP reset restored a stale
       bank.
     - medium
     - The epoch travels to zk_ts, which switches at the output frame carrying
       it, only into a bank marked ready. The bank state is in the register
       domain.
     - ``zk_ts`` bench ``bank_switch``, ``bank_not_ready`` and
       ``bank_dp_reset``
   * - DR-05 impulse
     - An impulse over two symbols corrupted eight symbols of pilots through
       time interpolation and left confident bad cells after the delay lines.
     - medium
     - Impulse symbols are flagged, left out of interpolation, written with
       CSI 0 and erased in TMCC.
     - ``zk_chest`` bench ``impulse`` (cells of a flagged symbol get CSI 0,
       its pilots are left out) and ``zk_pilot`` bench ``mode1_impulse``.
       ``zk_demod`` ``hier_impulse_i4`` in ``tests_long`` recovers a
       two-symbol impulse at I = 4 on QPSK layers error-free. The 64QAM 7/8
       case is not run at the top.
   * - DR-06 TMCC robustness
     - Noise on the countdown of the last frame missed or advanced the switch,
       and a burst on the sync word restarted every layer.
     - high
     - Countdown flywheel, a current-set check over two frames, no field change
       from one frame, tolerance and hysteresis on every lock.
     - ``zk_tmcc`` bench ``last_frame_erased``, ``last_frame_corrupt``,
       ``sync_impulse``, ``mismatch_one`` and ``mismatch_two``
   * - DR-07 delay-line pointers
     - After a change from I = 8 to I = 2 a stale pointer ran past its shorter
       sub-region and overwrote neighbours, and a table write while running
       moved the bases of streaming layers.
     - high
     - Pointers restart at zero on every segment start, with an assertion that
       each stays below its delay. Writes to an in-use table are refused with
       PSLVERR.
     - ``zk_tdi`` bench ``restart`` and ``table``, every zk_tdi test starting
       from a random pointer RAM, and the ``zk_regs`` bench ``tables``
       (PSLVERR on a refused write)
   * - DR-08 reset on the TS port
     - DP reset with the sink stalled mid-packet dropped tvalid without a
       handshake and the sink saw a packet of the wrong length.
     - medium
     - The packet in flight completes, then the port idles. See DR-18 for the
       bytes it carries.
     - ``zk_ts`` bench ``dp_reset``, with the bench's AXI4-Stream assertions
   * - DR-09 stall recovery
     - After a 2 ms stall the output kept one packet per slot and never caught
       up, so a queue stayed full and dropped packets every frame.
     - medium
     - Slots that fell due during a stall go out back to back until the output
       is back on the slot timer. doc/ts.rst states the longest stall absorbed.
     - ``zk_ts`` bench ``stall_2ms`` (13 segments of 64QAM 7/8, no loss),
       ``stall_2ms_mixed`` (a fast layer beside a slow one, no loss in the
       shared packet pool) and ``stall_long`` (counted drops, realignment),
       ``zk_demod`` ``ts_stall_2ms`` and, in ``tests_long``, ``ts_stall_drop``
       (54 whole packets dropped and counted, exact from the next frame)
   * - DR-10 CI cost of targets
     - Measuring BER, SDR, occupancy and power on the whole chain needs about
       460 million clocks, far past a ten-minute CI.
     - high
     - Frame timing can be forced. Targets are measured from the unit boundary
       where the RTL matches the bit-true model, with a clock budget per test.
     - Viterbi occupancy is measured by ``zk_vit`` ``occupancy`` and SDR by
       the six ``zk_chest`` ``sdr_*`` tests. BER is measured by ``make ber``
       outside CI, and the power targets by ``zk_demod`` ``power_partial`` in
       ``tests_long`` (doc/power.rst).
   * - DR-11 partial power
     - Output pruning alone leaves about 72% of FFT work and zk_sync always
       runs, so the 35% partial-reception target fails.
     - medium
     - Flop-cycles are budgeted per unit, the GI search is gated after lock,
       and the IFFT covers the center segment only in partial reception.
     - ``zk_fft`` ``busy_pruned`` and ``job_narrow`` (butterfly pruning and
       the N/32 job). The zk_sync search group has its own clock gate, which
       stops after GI lock (doc/sync.rst). The chain-level count is
       ``zk_demod`` ``power_partial`` in ``tests_long``, which passes
       (doc/power.rst).
   * - DR-12 RAM port contracts
     - One-per-clock rates were impossible on single-port RAMs, and a ring
       overflow error could not coexist with valid/ready.
     - low
     - Rates are restated with every access counted, backpressure runs back to
       the FFT readout, and ring overflow is an assertion.
     - ``zk_vit`` bench ``ring_full`` (assertion on a full ring) and
       ``occupancy``, ``zk_tdi`` (4.0 clocks a cell), ``zk_demap``
       ``throughput_1`` to ``throughput_64qam_six`` (at most 11.96 clocks a
       64QAM cell). The back-end test at 13 segments 64QAM 7/8 at nominal
       spacing is ``zk_demod`` ``throughput_64qam78`` in ``tests_long``
       (58.62% zk_vit occupancy, no overrun or drop).
   * - DR-13 FFT budget per mode
     - A mode-3 FFT cannot fit in 20% of the mode-1 symbol.
     - low
     - The limit is per mode, with the IFFT under 25% of the symbol.
     - ``zk_fft`` bench ``busy``, ``busy_pruned``, ``job`` and ``job_narrow``
       (the job offered as zk_chest offers it), and ``zk_fft_small``
       ``small_busy`` and ``small_job_busy``
   * - DR-14 DQPSK lock
     - A signal with only differential segments never reaches SP lock, so
       TMCC detection, which waited for it, never started. A DQPSK layer A
       with partial reception could cycle between lock and restart.
     - high
     - TMCC detection starts after the integer offset. SP lock is required
       only while a received segment is coherent (doc/acquisition.rst).
     - zk_tmcc takes TMCC items before SP lock (``zk_tmcc`` bench) and
       zk_pilot extracts them with the segment layout unknown (``zk_pilot``
       ``mode1_unknown``). The chain tests ``zk_demod`` ``acquire_dqpsk13``
       and ``acquire_dqpsk_a`` in ``tests_long`` hold every lock without
       cycling and pass with 300 slots compared (doc/verification.rst).
   * - DR-15 window move feedback
     - Derotation hides a window move from the delay profile, so a profile
       read as relative to the present window asked for the same move again
       and walked the window out of the guard interval.
     - high
     - Path positions are reported on the fixed recovered-sample grid and
       zk_sync subtracts the accumulated window offset before a move
       (doc/acquisition.rst).
     - ``zk_sync`` bench ``window_move``: reports of +6, +6 again and -10
       give moves of +6, none and -16. Every zk_chest report is checked on
       the fixed grid by the ``zk_chest`` bench, and ``zk_sync`` ``handover``
       and ``zk_demod`` ``path_handover`` move once for a 40-sample late
       path.
   * - DR-16 slot map source
     - A register commit (such as a change to partial reception) during a
       countdown changed the epoch and took the bank prepared for the
       countdown switch, so layer A overran its slots and the real wrap found
       no ready bank.
     - medium
     - Firmware marks a bank ready for a switch source, countdown or commit,
       and zk_ts changes banks only on a switch from that source. The marks
       survive DP reset.
     - ``zk_ts`` bench ``bank_unrelated``
   * - DR-17 countdown in the last frame
     - An erased or corrupted countdown field in the last frame kept the
       switch from arming, so units kept the old set for two more frames.
     - high
     - A flywheel confirmed by two consecutive fields arms the switch when its
       prediction reaches 0000, whatever the last field reads
       (doc/acquisition.rst).
     - ``zk_tmcc`` bench ``last_frame_erased``, ``last_frame_corrupt`` and
       ``countdown_trust``
   * - DR-18 packet cut by DP reset
     - Filling the rest of a cut packet with 0xFF cannot set TEI, which has
       already left in the second byte, so the sink saw a clean header with a
       false payload.
     - medium
     - The packet in flight is exempt from DP reset and finishes with its real
       bytes and flags. Only packets not yet started are discarded.
     - ``zk_ts`` bench ``dp_reset`` (the cut packet is an error-flagged one
       and leaves with its real bytes)
   * - DR-19 short guards, small build
     - On the small build a guard of 8 or 16 samples gave a single-period
       correlation peak that wandered by more than the position tolerance, so
       mode 1 at GI 1/16 and 1/32 and mode 2 at GI 1/32 were never found.
     - high
     - zk_sync sums the correlation magnitude over blocks of 8 periods (4
       for longer guards) in a 1,280 x 31 RAM that only the small build has
       (doc/sync.rst).
     - ``zk_sync_small`` ``small_detect_*``, ``small_force_mode``,
       ``small_track_minus100`` and ``small_lock_loss``
   * - DR-20 frame tag per layer
     - With three layers only layer A's first cell of symbol 0 carried the
       frame tag out of zk_fdi, so zk_demap never started layers B and C.
     - high
     - zk_fdi tags the first cell of each layer in symbol 0 (doc/fdi.rst).
     - ``zk_fdi`` ``layers3``, ``test_bittrue_fdi`` and ``test_bittrue_chain``
   * - DR-21 table-bus responses
     - zk_ts held its last slot-map read data on its response while idle.
       The responses are ORed, so reads of other tables while running came
       back with bits 1:0 set.
     - medium
     - Every owner drives zeros while it does not answer, checked by an
       assertion at the top.
     - ``zk_demod`` ``tables`` and the top's ``a_tbus_idle_zero`` assertion
   * - DR-22 RS packet ring
     - With one packet of room per layer, a decoded packet waiting behind
       another layer's packet on the shared output stalled the input, and
       three layers in bursts reached only 0.49 bytes per clock.
     - medium
     - The ring holds two packets per layer (374 bytes instead of 204).
     - ``zk_rs`` ``throughput3``
   * - DR-23 first frame after start
     - zk_rs counts a frame start only once its byte deinterleaver is full,
       so the first multiplex frame after decoding starts is not delivered.
       The armed layers of zk_ts then take the next frame's first packet in a
       late slot of the current output frame, so that frame leaves 59 slots
       early and misaligned.
     - high
     - zk_rs counts a frame start from the first byte of its lock and runs
       the layer from the deinterleaver fill. Its first packet carries the
       number of packets skipped (11 on a frame boundary). Every packet
       carries the frame number counted by zk_pilot, which also numbers
       zk_ts's output frames, so zk_ts sends packet k of a frame in the
       layer's slot k (doc/rs.rst, doc/ts.rst).
     - ``zk_rs`` ``first_frame``, ``zk_ts`` ``part_frame``,
       ``late_frame_start`` and ``first_frame_missing``, ``zk_demod``
       ``main_qpsk12_first`` and ``main_qpsk12``. At 16QAM, 64QAM and
       punctured QPSK the bit-interleave fill can erase the frame-start byte,
       so zk_rs takes a frame-start byte in hunt as a sync byte and confirms
       the lock on two exact 0x47 bytes (``zk_rs`` ``first_frame_erased``,
       ``zk_demod`` ``main_16qam34``, ``main_64qam78``, ``path_echo500``).
       At DQPSK zk_rs keeps the first frame while at most three sync bytes
       after its frame-start byte are wrong (``zk_rs`` ``first_frame_syncs``,
       ``zk_demod`` ``acquire_dqpsk13`` and ``acquire_dqpsk_a``). With four
       or more the frame is still lost, which is not tested
       (doc/verification.rst, Known issues).
   * - DR-24 cell scale per received segment
     - zk_chest scaled each carrier by the constellation of its received
       segment's layer, but inter-segment interleaving spreads every coherent
       layer's cells over the whole coherent group. With three layers of
       QPSK, 16QAM and 64QAM, A's cells reached zk_demap at +-72 instead of
       +-32 and C's cells from segment 0 at 0.44 of their grid.
     - high
     - A coherent group with one modulation keeps that modulation's scale. A
       group that mixes modulations puts every cell on the 64QAM scale in
       zk_chest, and zk_fdi, where a cell's layer is known, brings the cells
       of QPSK and 16QAM layers back to their own scale and measures the MER
       of every layer on its own grid (doc/chest.rst, doc/fdi.rst). A cell's
       scale after zk_fdi depends only on its own layer, so a streaming
       layer keeps it across another layer's switch.
     - ``zk_chest`` ``spread_layers`` and ``mixed_groups``, ``zk_fdi``
       ``mer_mixed`` and ``mer_partial``, ``zk_demap`` ``mixed3_groups``,
       ``zk_demod`` ``hier_three_layers_mixed``
   * - DR-25 per-symbol CSI reference
     - The CSI reference is the mean pilot power of one recent clear symbol,
       so a fade longer than about two symbols lowers the reference with the
       cells, and faded cells keep a CSI near 14 within the time
       interleaver's span.
     - medium
     - Closed by DR-33.
     - ``zk_chest`` ``ref_fade``
   * - DR-26 leaving partial reception
     - With A in DQPSK and B and C coherent, SP lock becomes required when
       ``PARTIAL_RX`` falls. A lock lost while pruned restarted every layer,
       A included.
     - medium
     - An SP lock that becomes required while low no longer counts as a lock
       loss (doc/acquisition.rst). Leaving partial reception is specified in
       doc/interface.rst: B and C restart with the switch and deliver the
       frame the new choice opens from their packet 11, and firmware gives
       them the whole slot map in the bank marked for the commit.
     - ``zk_demod`` ``hier_partial_leave`` (``tests_long``) leaves partial
       reception with a QPSK center segment, so SP lock is required on both
       sides of the switch. It passes.
       ``hier_partial_leave_dqpsk`` and ``hier_partial_leave_dqpsk_ab``
       leave it with a DQPSK center segment, the second with no SP in the
       pruned range and SP lock low at the switch, and pass.
   * - DR-27 small build without a partial segment
     - A small-build receiver of a broadcast with no partial-reception
       segment decodes erasures in layer A and reports no configuration
       error.
     - low
     - Open.
     - None
   * - DR-28 SP requirement on the small build
     - The SP requirement ignored the small build, so an SP lock that came
       and went could restart layer A.
     - low
     - On the small build only layer A's modulation decides whether SP lock
       is required.
     - ``zk_demod_small`` ``small_acquire_mode1``
   * - DR-29 zero pilot reference
     - A CSI reference can be committed with a zero pilot sum, which gives
       CSI 15 to cells that are then near 0 themselves.
     - note
     - Closed by DR-33. A symbol with a zero pilot sum is left out of the
       reference.
     - None
   * - DR-30 timing suspects
     - The zk_demap ready chain (26 to 30 levels by count), the zk_ts queue
       head path, the zk_fft order address and the zk_regs read decode were
       read as the deepest paths of their units.
     - medium
     - None needed. Each of those units met 2,563 ps before placement with
       more than 980 ps of slack, and none of these paths is among its 20
       worst endpoints.
     - ``make synth`` on both builds (doc/synthesis.rst)
   * - DR-31 documents and waivers
     - doc/demap.rst said the model comparison was off, doc/chest.rst called
       90.5 the QPSK grid magnitude, doc/tdi.rst named the partial flag where
       the RTL reads the receive choice, and a zk_fft waiver had no reason.
     - low
     - The chapters and the waiver were corrected.
     - None
   * - DR-32 stale byte at a restart
     - A byte of the old stream that zk_vit held on its output at a layer
       restart was taken by zk_rs as the first byte of the new stream. When it
       was 0x47 (about one restart in 256) the lock began off the packet grid
       and the layer's first frame was lost.
     - medium
     - A restart withdraws the byte zk_vit presents for the layer, and zk_rs
       drops a byte of the layer still in its input register when the restart
       is applied (doc/vit.rst, doc/rs.rst).
     - ``zk_vit`` ``restart_sync`` and ``zk_rs`` ``restart_held``, both failing
       on the RTL before the fix. At the top, ``lock_loss`` restarts every
       layer and compares the TS exactly afterwards, from the first packet
       decoded, so it would not notice a lost first frame. It was not run on
       this change.
   * - DR-33 CSI reference over fades
     - The CSI reference was the mean pilot power of one recent clear symbol.
       In a flat fade of 10 dB over eight symbols the output symbols whose
       pilots were all faded kept a mean CSI of 13.2 against 13.1 before the
       fade (the ``ref_fade`` stimulus in the bench's bit-true model), so
       zk_tdi could not weight their cells down.
     - medium
     - The reference is a first-order average of the pilot level in the log
       domain with a time constant of 32 symbols, restarted by either reset,
       without impulse-flagged symbols and symbols whose pilot sum is 0
       (doc/chest.rst, CSI).
     - ``zk_chest`` ``ref_fade``, ``make csi-fade`` (doc/chest.rst, CSI)
   * - DR-34 shifted filter tap table
     - The 32 shifted tap sets of the frequency filter are an 86,016-bit
       constant table, which was read as the reason zk_chest is the largest
       unit (128,615 cells) and too large for layout on the machines at hand.
     - high
     - The table was not the cause. A tap register filled by one multiplier
       matched the table for all 3,072 taps but made the unit larger (133,968
       cells), because the size lay in 32 parallel tap multipliers and 11
       equalizer multipliers. Since zk_chest needs one carrier step per eight
       clocks at most, the filter now takes one complex tap per clock on three
       multipliers and the equalizer shares two, and the table keeps 6 of its
       12 rows by symmetry (43,008 bits). zk_chest has 53,075 cells (large)
       and 46,632 (small), bit-exact with the old unit.
     - ``zk_chest`` and ``zk_chest_small`` benches unchanged, ``make synth
       UNITS=zk_chest`` (doc/synthesis.rst)
   * - DR-35 clock-gate test mode
     - The test enable of every ``zk_cg`` was tied low, so a scan-inserted
       netlist could not clock the gated flops.
     - medium
     - The top-level input ``i_test_mode`` drives the test enable of every
       gate (doc/interface.rst).
     - ``zk_cg`` ``test_enable``, and ``zk_demod``
       ``main_qpsk12_first_test_mode``, which counts every gate open on every
       clock and compares the same 150 packets as ``main_qpsk12_first``.
   * - DR-36 gate hold margins
     - zk_pilot, zk_tmcc and zk_rs kept their gates open 512 to 1,024 clocks
       after the last activity as a margin, and per-layer registers of
       zk_demap and zk_rs were clocked whenever their unit worked on any
       layer. A GI lock lost after zk_pilot or zk_tmcc had been idle for
       longer than the margin took effect only at their next activity (found
       by reading the RTL, not by a test).
     - medium
     - Each margin is replaced by the unit's own pending work, the GI lock
       and frame tracking count until applied, and the zk_demap front state
       and zk_rs deinterleaver state have a gate per layer (doc/power.rst).
     - The unit benches of zk_pilot, zk_tmcc, zk_rs and zk_demap, ``make
       power-flops`` and ``zk_demod`` ``power_partial``.
   * - DR-37 pacing across a switch of receive choice
     - zk_ts starts each output frame from the frame-start carrier leaving
       zk_pilot, and a pruned symbol takes zk_fft 3,609 fewer clocks in mode
       1. In ``hier_partial_switch`` every packet equalled the model across
       the switch into partial reception, but the slot grid moved 161
       samples earlier at 24 clocks per sample, and the top bench read the
       move as a pacing fault. The specification did not say what the TS
       does at such a switch.
     - low
     - A constant rate with one bounded step per change of ``PARTIAL_RX`` is
       specified, and zk_ts's latency is not padded: the grid steps once, at
       slot 0 of the first output frame of the new epoch, earlier into
       partial reception and later out of it, by at most ceil(D / T) + 1
       samples, with D the zk_fft clocks that pruning saves in the mode
       (doc/ts.rst, Change of receive choice, and doc/interface.rst).
     - ``zk_demod`` ``hier_partial_switch`` and ``hier_partial_leave``
       (``tests_long``) check exactly one step, its frame, direction and
       bound, and that no packet is lost or repeated. Both failed at 161
       and 165 samples while zk_sync moved the window at a change of
       delay-profile width. The first eight reports of a new width now set
       a new reference (doc/sync.rst), and both pass at -149 and +150
       samples. ``zk_sync`` ``width_change`` covers the rule.
   * - DR-38 GI lock at low C/N
     - In AWGN at 4.8 dB, mode 1, GI 1/8, the C/N at which QPSK 1/2 crosses
       the BER target, single blocks of the tracking correlation fail at
       random, because the leading edge of the correlation moves by about
       G/10 from block to block. Four failed blocks in a row ended the GI
       lock every few hundred symbols at the reset ``LOCK_HYSTERESIS`` of 4,
       so the bit-true QPSK 1/2 BER had no crossing.
     - high
     - The lock monitor keeps a failure score, raised by a failed block and
       lowered by a good one, and the lock is lost at 4 h, or at 16 h while
       frame or SP lock holds. A real loss is still detected within
       (Lf + 1) K L samples (doc/sync.rst, Lock monitor and Time to detect
       a loss).
     - ``zk_sync`` and ``zk_sync_small``: ``noisy_lock`` holds lock in
       noise that fails single blocks, ``lock_loss`` and ``lock_loss_held``
       detect a change of mode and GI within the bound without and with
       frame lock. ``make sync-lock`` (no loss over 20,000 symbols at
       3.77 dB in mode 1 at every guard and mode 3 at GI 1/32), ``make
       ber`` (no loss in 16 bit-true runs, QPSK 1/2 0.15 dB above the
       double-precision crossing) and ``make csi-fade`` (lock kept through
       the 10 dB fade at the reset values), doc/model.rst.
   * - DR-39 turn of an integer offset
     - An offset of d carriers turns every carrier by d G / N cycles from
       one symbol to the next. The offset metric summed \|q.re\| - \|q.im\|
       of the symbol products, which falls to 0 at an eighth of a cycle and
       goes negative at a quarter, so -4 carriers at GI 1/16 was reported
       as -19 and offset lock never followed. On the small build's mode-1
       range the data carriers among the union positions still buried the
       coherent pilots, and +3 carriers at GI 1/4 was found as -31.
     - high
     - Each candidate keeps a second sum of the cross term, and the
       decision takes the largest 2 \|A\| + 3 \|B\|, which a common turn
       changes by less than 12%. Positions that hold a pilot in both
       layouts count four times (doc/pilot.rst, Offset metric).
     - ``zk_pilot`` ``mode1_offsets_gi4`` to ``mode1_offsets_gi32`` (every
       offset from -32 to +32), ``mode2_offsets_gi8``,
       ``mode3_offsets_gi16``, ``mode3_offsets_gi32``,
       ``zk_pilot_small`` ``small_mode1_offsets_gi4`` to
       ``small_mode1_offsets_gi32`` (every offset), ``small_mode2_offsets_gi4``,
       ``small_mode3_offsets_gi8``. The top-level case is not written yet.
