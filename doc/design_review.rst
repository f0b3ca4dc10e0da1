Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported the faults they could show.
A second reading of the plan and the requirements added the findings from
DR-14 on. Each row gives the failing case, its severity, the fix now in the
specification, and the test or run that covers it. A finding whose test does
not exist yet says so, and the test is in the test plan
(doc/verification.rst).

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
     - no test yet (zk_chest and zk_demap are not built)
   * - DR-02 first path
     - With the 0/500-sample 1:1 profile at GI 1/4 the GI correlation is flat,
       so the window sat about 250 samples late and the first path leaked into
       ISI.
     - high
     - The first and last path of the delay profile place the window. Moves
       are tagged and derotated so time interpolation never mixes positions.
     - no test yet (zk_sync, zk_pilot and zk_chest are not built)
   * - DR-03 integer offset
     - A band-edge correlator sees no edge on the small build or a pruned
       large build, so a 6-carrier offset went undetected and TMCC never
       synchronized.
     - high
     - The integer offset is found from symbol-to-symbol products at the TMCC,
       AC and CP positions within one segment. Pruning is lifted below lock.
     - no test yet (zk_pilot is not built)
   * - DR-04 slot-map bank
     - The bank switched at the received frame boundary while about 68 slots
       of the old output frame were still to go, and DP reset restored a stale
       bank.
     - medium
     - The epoch travels to zk_ts, which switches at the output frame carrying
       it, only into a bank marked ready. The bank state is in the register
       domain.
     - ``zk_ts`` bench, bank-switch tests
   * - DR-05 impulse
     - An impulse over two symbols corrupted eight symbols of pilots through
       time interpolation and left confident bad cells after the delay lines.
     - medium
     - Impulse symbols are flagged, left out of interpolation, written with
       CSI 0 and erased in TMCC.
     - no test yet (zk_sync and zk_chest are not built)
   * - DR-06 TMCC robustness
     - Noise on the countdown of the last frame missed or advanced the switch,
       and a burst on the sync word restarted every layer.
     - high
     - Countdown flywheel, a current-set check over two frames, no field change
       from one frame, tolerance and hysteresis on every lock.
     - no test yet (zk_tmcc is not built)
   * - DR-07 delay-line pointers
     - After a change from I = 8 to I = 2 a stale pointer ran past its shorter
       sub-region and overwrote neighbours, and a table write while running
       moved the bases of streaming layers.
     - high
     - Pointers restart at zero on every segment start, with an assertion that
       each stays below its delay. Writes to an in-use table are refused with
       PSLVERR.
     - ``zk_tdi`` bench, ``zk_regs`` bench
   * - DR-08 reset on the TS port
     - DP reset with the sink stalled mid-packet dropped tvalid without a
       handshake and the sink saw a packet of the wrong length.
     - medium
     - The packet in flight completes, then the port idles. See DR-18 for the
       bytes it carries.
     - ``zk_ts`` bench, DP reset test
   * - DR-09 stall recovery
     - After a 2 ms stall the output kept one packet per slot and never caught
       up, so a queue stayed full and dropped packets every frame.
     - medium
     - Slots that fell due during a stall go out back to back until the output
       is back on the slot timer. doc/ts.rst states the longest stall absorbed.
     - ``zk_ts`` bench, stall tests
   * - DR-10 CI cost of targets
     - Measuring BER, SDR, occupancy and power on the whole chain needs about
       460 million clocks, far past a ten-minute CI.
     - high
     - Frame timing can be forced. Targets are measured from the unit boundary
       where the RTL matches the bit-true model, with a clock budget per test.
     - no test yet (the targets need the back end and zk_chest)
   * - DR-11 partial power
     - Output pruning alone leaves about 72% of FFT work and zk_sync always
       runs, so the 35% partial-reception target fails.
     - medium
     - Flop-cycles are budgeted per unit, the GI search is gated after lock,
       and the IFFT covers the center segment only in partial reception.
     - no test yet (power measurement needs the top level)
   * - DR-12 RAM port contracts
     - One-per-clock rates were impossible on single-port RAMs, and a ring
       overflow error could not coexist with valid/ready.
     - low
     - Rates are restated with every access counted, backpressure runs back to
       the FFT readout, and ring overflow is an assertion.
     - ``zk_vit``, ``zk_rs`` and ``zk_tdi`` benches measure their unit rates
   * - DR-13 FFT budget per mode
     - A mode-3 FFT cannot fit in 20% of the mode-1 symbol.
     - low
     - The limit is per mode, with the IFFT under 25% of the symbol.
     - ``zk_fft`` bench, busy-clock check
   * - DR-14 DQPSK lock
     - A signal with only differential segments never reaches SP lock, so
       TMCC detection, which waited for it, never started. A DQPSK layer A
       with partial reception could cycle between lock and restart.
     - high
     - TMCC detection starts after the integer offset. SP lock is required
       only while a received segment is coherent (doc/acquisition.rst).
     - no test yet (zk_pilot and zk_tmcc are not built)
   * - DR-15 window move feedback
     - Derotation hides a window move from the delay profile, so a profile
       read as relative to the present window asked for the same move again
       and walked the window out of the guard interval.
     - high
     - Path positions are reported on the fixed recovered-sample grid and
       zk_sync subtracts the accumulated window offset before a move
       (doc/acquisition.rst).
     - no test yet (zk_sync, zk_pilot and zk_chest are not built)
   * - DR-16 slot map source
     - A register commit (such as a change to partial reception) during a
       countdown changed the epoch and took the bank prepared for the
       countdown switch, so layer A overran its slots and the real wrap found
       no ready bank.
     - medium
     - Firmware marks a bank ready for a switch source, countdown or commit,
       and zk_ts changes banks only on a switch from that source. The marks
       survive DP reset.
     - ``zk_ts`` bench, unrelated-switch test
   * - DR-17 countdown in the last frame
     - An erased or corrupted countdown field in the last frame kept the
       switch from arming, so units kept the old set for two more frames.
     - high
     - A flywheel confirmed by two consecutive fields arms the switch when its
       prediction reaches 0000, whatever the last field reads
       (doc/acquisition.rst).
     - no test yet (zk_tmcc is not built)
   * - DR-18 packet cut by DP reset
     - Filling the rest of a cut packet with 0xFF cannot set TEI, which has
       already left in the second byte, so the sink saw a clean header with a
       false payload.
     - medium
     - The packet in flight is exempt from DP reset and finishes with its real
       bytes and flags. Only packets not yet started are discarded.
     - ``zk_ts`` bench, DP reset test
