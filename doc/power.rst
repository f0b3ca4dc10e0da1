Power
=====

The flops of the datapath run on gated clocks. Each gate serves one group of
registers (a unit, a stage of a unit, a layer's ring or a small array) and is
open in a clock when the group has work in flight in that clock: an input
valid, a busy state, a pipeline valid, a pending output or a table-bus request
of the group. A group with no work clocks none of its flops, so a unit that
receives nothing and holds nothing stops completely. The RAM macros behind
``zk_spram`` are not flops. Their accesses follow the chip enables. The GI
search group of zk_sync is clocked only while it searches.

zk_tdi marks a cell bank asleep when it holds no active carrier (see the zk_tdi
chapter), but the sleep input of ``zk_spram`` only blocks the bank's chip
enable. The ASAP7 fakeram macros have no power-down or retention pin, so a
sleeping bank keeps its supply and its contents, and the requirement that zk_tdi
banks holding no active carrier are powered down is not met. The loss of
contents in sleep exists in the simulation model only.

Clock gates
-----------

``zk_cg`` is the clock-gate wrapper. Its enable is latched while the clock is
low and ANDed with the clock. The test enable of every ``zk_cg`` is the
top-level ``i_test_mode``, which opens every gate for scan test and is held low
in operation. In synthesis it
is the ASAP7 integrated clock gate ``ICGx1_ASAP7_75t_R``. In simulation it is
the same latch and AND. The benches that count flop-cycles bind
``dv/power/zk_cg_count.sv`` into every ``zk_cg``, which counts the rising
edges of the gated clock. The bench ``dv/tb/zk_cg`` drives a register on ``i_clk`` into one on the gated
clock and back, with the enable changed at both edges and glitched in the
high phase, and compares both against a model that samples the enable at the
clock edge. The array gates of ``zk_spram`` and the step gates of the zk_sync
correlator and Farrow sit under other gates and so are two levels deep,
which only the unit benches and the zk_demod tests exercise.

``zk_idle_cg`` is the group gate. It enables its ``zk_cg`` while ``i_rst_n``
is low, in every clock with ``i_activity`` set, and in the first clock after
each edge of the group's datapath reset, so that the synchronous resets take
effect and a group held in reset then stops.

======================  ====  ======================================================
port                    dir   meaning
======================  ====  ======================================================
``i_clk``               in    clock
``i_rst_n``             in    reset of everything, synchronous, active low
``i_dp_rst_n``          in    datapath reset of the group, an edge opens the gate
``i_test_mode``         in    opens the gate on every clock (scan test)
``i_activity``          in    the group has work in this clock
``o_clk``               out   gated clock of the group
======================  ====  ======================================================

Small arrays (4,096 bits or less) are flops, and ``zk_spram`` clocks the array
only on a write and the read data register only on a read.

Gates and their activity
------------------------

Flop counts are those of the large build (``make power-flops``). Where a term
names a busy output of a submodule, that output is the OR of the submodule's
state and pipeline valids and is given in the submodule's source.

============================  ======  ==============================================================
gate                          flops   activity
============================  ======  ==============================================================
zk_sync NCO                   305     an input sample outside reset, the lookup and multiply steps
zk_sync Farrow                167     a mixed sample, the state machine, the Horner valids, a slip
                                      pulse
zk_sync Farrow coefficients   120     the coefficient state
zk_sync Farrow pipeline       688     a sample entering or moving in the Horner pipeline
zk_sync correlator            44      a resampled sample, a restart, the input FIFO, the 12 slot
                                      steps, the output valid
zk_sync correlator steps      510     per register group, its own slot step (eight gates: FIFO
                                      write, pop, delay read, multiply, product, sum, magnitude,
                                      result)
zk_sync track                 558     a correlator output or busy slot, the impulse check, the
                                      search pipeline and pulses, stale geometry
zk_sync search group          48      a block end while searching, the block that loses the lock,
                                      stale geometry or hypothesis
zk_sync CORDIC                82      an accepted lock, the iterations, the result valid
zk_sync loops                 204     a CORDIC angle, a lock loss, the update and apply flags, an
                                      offset, CFO or SFO report
zk_sync window                164     a sample position, the window pipeline, a lock loss, a path
                                      report
zk_fft collect                99      an input sample, the buffer write, a window closed by the
                                      enable
zk_fft engine                 1,143   a start, the engine's passes
zk_fft symbol readout         299     a start, the readout
zk_fft job readout            299     a start, the readout
zk_fft control                218     a full collect buffer, an overrun, an engine start or done, a
                                      job allocation, load or start, a readout done
zk_pilot                      9,940   an input carrier, busy, a phase other than idle, a held first
                                      carrier, the input and output pipelines, any output valid or
                                      report, an edge of ``i_frame_valid`` or ``i_gi_lock``, a frame
                                      load or force, a table request
zk_tmcc                       2,602   a TMCC or AC item, a commit, the input pacing, the detection
                                      and frame pipelines, the frame pulses, a search due to a lost
                                      GI lock, the parsing, a switch and its events, a commit waiting
                                      without frame timing, readings due to be cleared, a table
                                      request
zk_chest                      4,746   an input carrier or one held in the input register, the step
                                      and equalizer tokens, the output FIFO, the profile, a cell,
                                      job or path output
zk_fdi                        2,267   an input cell, the input register, a full half, the readout,
                                      the scale stage, the MER pipeline, an output cell, a table
                                      request
zk_tdi                        1,969   an input cell, the input register, the issue gap, the
                                      pipeline, a bank access, a configuration load or restart, an
                                      output cell, a layer restart, the table clear, a table request
zk_demap                      1,721   an input cell, the input register, stage 1, the
                                      previous-symbol read, the soft pipeline, the line, the
                                      serializer, an output step, a layer restart, a table request
zk_demap front, per layer     47      a cell of the layer in the input register, a restart of the
                                      layer
zk_vit                        1,542   an input step, a restart, a launch, the decode, the
                                      traceback, the output buffer
zk_vit ring, per layer        65      a write, read, launch, consume or restart of the layer
zk_rs                         2,674   an input byte, the deinterleaver registers and a restart in
                                      progress, the descrambler output, a finished syndrome, the
                                      Berlekamp-Massey step, a packet sent, ready or waiting for its
                                      verdict, the read pipeline and output FIFO, a decoder event, a
                                      switch, a table request
zk_rs deinterleaver, per      126     a byte of the layer in the input register, a restart of the
layer                                 layer
zk_ts timer                   94      a recovered sample, a frame start, a slot taken
zk_ts queue                   3,099   a packet start, a word to write, a read, a purge, a pending
                                      base, a packet kept through a datapath reset
zk_ts control                 206     an input byte, a word to write, a drop, the sender, the slot
                                      map, a table request, a frame due
zk_regs APB group             419     ``i_apb_psel``, a transfer in progress, a table-bus request,
                                      a slot-map switch
zk_regs counters              384     an event or a clear
zk_regs TMCC capture          207     a TMCC frame, a release or clear, the capture flag
zk_regs AC capture            332     an AC item, a release or clear, the capture flag
``zk_spram`` arrays           15,713  a write (array) or a read (read data register)
============================  ======  ==============================================================

Every gate follows its unit's pending work, with no clock after the last of
it. A level that a unit follows without other work (the GI lock in zk_pilot
and zk_tmcc, frame tracking in zk_tmcc) counts as activity until the clock
that applies it has passed.

The front state of zk_demap and the lock, frame and pointer state of the
zk_rs deinterleaver have a gate per layer. The zk_rs layer gates sit under
the unit gate. The zk_demap serializer phase and held bit (7 flops per layer) and the
per-layer registers of zk_vit other than the rings stay in their unit gate,
so they are clocked whenever the unit works on any layer. The layer arrays
(zk_demap lines, zk_rs packet rings and zk_vit rings) are clocked only by
their own layer.

The interrupt, lock-edge and DP_RESET registers of zk_regs, the reset-edge
flops of the gates and the top-level control run on ``i_clk`` and
count as enabled on every clock.

Flop count
----------

``dv/power/flops.py`` reads the RTL of a build with Yosys as ``make elab``
does (``read_slang`` with ``SYNTHESIS`` defined), runs ``proc``, ``flatten``,
``memory_collect`` and ``opt_clean``, and takes the width of every flip-flop
cell and the size of every writable memory (arrays of flops, read ports
included as flip-flops). Each is assigned to the clock net that drives it,
which is either ``i_clk`` or the output of the ICG in one ``zk_cg``. A flop on
any other clock, a latch or an ICG outside a ``zk_cg`` stops the script with
an error, so the count takes in every flop of the design. Constant tables are
logic, and the RAM macros are not counted.

The script writes ``dv/power/large/zk_demod_flops.svh`` and
``dv/power/small/zk_demod_flops.svh``, which hold the flops on ``i_clk`` and,
for every ``zk_cg``, its hierarchical path and flop count.
``make power-flops`` compares the committed files with the RTL and fails on
any difference.

=========  ======  ============  =====
build      flops   on ``i_clk``  gates
=========  ======  ============  =====
large      53,048  100           63
small      37,307  76            49
=========  ======  ============  =====

Measurement
-----------

The zk_demod test ``power_partial`` measures enabled flop-cycles per symbol as
the sum over the gates of enabled clocks times flops, plus the flops on
``i_clk`` times all clocks, and zk_tdi accesses per symbol from
``o_access_count`` (every RAM chip enable). The flop-cycles are taken over 16
whole symbols of steady decoding, counted from four symbols after the first
packet leaves zk_rs, at 32 clocks per sample. Full decoding is the 13-segment
64QAM 7/8 case at 26 dB. Partial reception is the three-layer QPSK case with
a partial-reception segment (A QPSK 2/3 on the center segment, B and C on six
segments each) with ``PARTIAL_RX`` set, so that only layer A is decoded and
the FFT output is pruned. The time deinterleaver of both cases is off
(I = 0), so the zk_tdi accesses are counted on copies of the two cases with
I = 4 on every layer, over 16 symbols from the symbol after the first frame
boundary. The delay lines are read and written from their first symbol on,
so the access rate is already steady there. The targets are 35 % of the
flop-cycles and 10 % of the zk_tdi accesses of full decoding.
``power_partial_qpsk12`` is the same test with 13-segment QPSK 1/2 as full
decoding.

The count is taken on the gated clocks, so it needs ``i_test_mode`` low, and
the test stops if it is set. The same test checks the idle states. After ``i_rst_n`` with
``CTRL.DP_RESET`` set, under DP_RESET with the input stopped and after
DP_RESET is cleared with the input stopped, no ``zk_cg`` may produce a clock
edge in 20,000 clocks, counted from 2,148 clocks after the state is entered.

Results
-------

The rows come from ``make test-long BENCH=zk_demod:power_partial`` (25,684,377
clocks) and ``power_partial_qpsk12`` (26,642,841 clocks), both run to their
end on the RTL in which zk_chest's CSI reference flops run on the unit's
gated clock. Against the runs before that move, 100 flops instead of 255 stayed
on ``i_clk``, and the flop-cycles per symbol fell by 8.8 M in full decoding
and by 11.2 M in partial reception, with the zk_tdi counts unchanged. The MER
has since moved from zk_chest's gate to zk_fdi's with the cell scale stage
(403 flops out of zk_chest, 606 into zk_fdi, 9 out of zk_demap), and the
queue gate of zk_ts lost its hold flop, and these tests were not run again
after those two changes.

=======================================================  =============
measurement                                              value
=======================================================  =============
idle after ``i_rst_n`` with DP_RESET set                 no gate enabled
idle under DP_RESET, input stopped                       no gate enabled
idle after DP_RESET, input stopped                       no gate enabled
full decoding, 64QAM 7/8, flop-cycles per symbol         575,521,442
full decoding, QPSK 1/2, flop-cycles per symbol          316,949,003
partial reception, flop-cycles per symbol                86,823,503
partial over 64QAM 7/8 full decoding (target 35 %)       15.1 %
partial over QPSK 1/2 full decoding                      27.4 %
zk_tdi accesses per symbol, I = 4, 64QAM full decoding   6,188
zk_tdi accesses per symbol, I = 4, partial reception     476
zk_tdi accesses, partial over full (target 10 %)         7.7 %
=======================================================  =============

``power_partial_qpsk12`` applies the same 35 % to the lighter 13-segment QPSK
1/2 reference and passes with 27.4 %. In partial reception the sample-rate
groups run only for the clocks a sample takes (the NCO 7 of 32 clocks, the
correlator control 13 of 32, each correlator step and the zk_ts timer 1 of
32), and the largest shares there are the zk_sync track group (558 flops,
34.4 % of clocks), the Farrow pipeline (688, 21.9 %), the zk_fft engine (1,143,
14.1 %), zk_chest (5,149, 2.4 %) and zk_pilot (7,696, 2.3 %). In 64QAM 7/8
decoding most enabled flop-cycles are in zk_vit (83.0 % of clocks), zk_fdi
(49.4 %), zk_demap (48.0 %), zk_tdi (46.1 %), zk_chest (24.4 %) and zk_pilot
(17.4 %), and zk_rs is enabled in 3.8 % of clocks. zk_pilot's gate stays open
through its output phase, which zk_chest paces at one carrier per eight
clocks, so its 9,940 flops are clocked about four times as often as when
zk_chest took a carrier per clock. Gating zk_pilot's registers that wait on
zk_chest apart from the rest would recover most of that.
