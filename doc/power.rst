Power
=====

Every datapath unit runs on its own gated clock. The gate of a unit is opened
by the unit's activity (input and output valids, its busy state, layer
restarts and table-bus requests) and stays open for a fixed number of clocks
after the last activity, so that work already inside the unit drains before
its flops stop. A unit with no work therefore clocks none of its flops. Inside
the units, small RAMs built from flops are clocked only on a write or a read,
and the GI search of zk_sync is clocked only while it searches. The RAM
macros behind ``zk_spram`` are not flops. Their accesses follow the chip
enables, and zk_tdi puts its banks to sleep when they hold no active carrier
(see the zk_tdi chapter).

Clock gates
-----------

``zk_cg`` is the clock-gate wrapper. Its enable is latched while the clock is
low and ANDed with the clock, and the test enable is tied low. In synthesis it
is the ASAP7 integrated clock gate ``ICGx1_ASAP7_75t_R``. In simulation it is
the same latch and AND, and it counts the rising edges of its gated clock in
``enabled_cycles`` (64 bits, not reset, so it is read as a difference). The
bench ``dv/tb/zk_cg`` drives a register on ``i_clk`` into one on the gated
clock and back, with the enable changed at both edges and glitched in the
high phase, and compares both against a model that samples the enable at the
clock edge. It passes under Verilator 5.052, so a gated clock is scheduled
without a race. The bench covers one level of gating. The array gates sit
under the unit gates and so are two levels deep, which only the unit benches
and the zk_demod tests exercise.

``zk_idle_cg`` is the unit gate. It holds a counter that is loaded with
``HOLD`` on activity and counts down, and it enables its ``zk_cg`` while
``i_rst_n`` is low, on activity, on an edge of the datapath reset and while
the counter is not zero. The edge of the datapath reset wakes the unit so
that its synchronous resets take effect, and a unit held in DP_RESET stops
``HOLD`` clocks later.

======================  ====  ======================================================
port                    dir   meaning
======================  ====  ======================================================
``i_clk``               in    clock
``i_rst_n``             in    reset of everything, synchronous, active low
``i_dp_rst_n``          in    datapath reset of the unit, edges wake the unit
``i_activity``          in    the unit has work this clock
``o_clk``               out   gated clock of the unit
======================  ====  ======================================================

The unit gate is built from what a unit top level already shows, rather than
from an exact idle term for every register group inside the unit. That keeps
the change to each unit to a few lines at its top level, at the cost of the
hold after the last activity, which is discussed below.

Gates and their enables
-----------------------

``HOLD`` is set per unit well above the longest time the unit can work
without any activity on its ports or busy signals. Flop counts are those of
the large build.

=====================  ======  =====  =========================================================
gate                   flops   HOLD   activity
=====================  ======  =====  =========================================================
zk_sync                2,942   256    an input sample outside reset, an integer offset, CFO, SFO
                                      or path report
zk_sync search group   48      64     a sample while unlocked, the block that loses GI lock
zk_fft                 2,064   256    an input sample, a job sample, busy, an output valid, the
                                      overrun flag, an edge of ``i_enable``
zk_pilot               7,696   512    an input carrier, busy, a phase other than idle, a held
                                      first carrier, any output valid or report, an edge of
                                      ``i_frame_valid``, a frame load or force, a table request
zk_tmcc                1,657   512    a TMCC or AC item, a commit, a parsed symbol, a frame
                                      boundary, a table request
zk_chest               10,276  256    an input carrier, busy, a cell, job or path output, a
                                      profile sample
zk_fdi                 1,657   256    an input cell, the input register, a full half, an output
                                      cell, a table request
zk_tdi                 1,968   256    an input cell, the input register, a pipeline stage, a
                                      configuration load, an output cell, a layer restart, a
                                      table request
zk_demap               1,660   256    an input cell, the input register, an output step, a layer
                                      restart, a table request
zk_vit                 1,737   2,048  an input step, busy, a traceback, an output byte, a layer
                                      restart
zk_rs                  3,043   1,024  an input byte, an output byte, a layer restart, a table
                                      request
zk_ts                  3,399   256    a packet byte, a recovered sample, a frame start, an
                                      output byte, a table request
``zk_spram`` arrays    15,713  none   a write (array) or a read (read data register)
=====================  ======  =====  =========================================================

Every unit gate also opens while ``i_rst_n`` is low and for ``HOLD`` clocks
after each edge of its datapath reset. The arrays are the flop RAMs of 4,096
bits or less: the three layer rings of the zk_rs packet buffer (2,992 flops
each), the three zk_demap line buffers (1,440 each), the zk_vit output
buffer (2,048) and the zk_tmcc code table (320). They sit inside the gated
units, so their gates only act while the unit clock runs.

The holds are margins, not pipeline depths. The activity terms are the
signals that each unit top level can see: port valids, the busy outputs the
units already had, and a few of their own registers. They are not shown to
cover every internal state that can change with none of them active (for
example the drain of dropped bytes from the zk_vit output buffer after a
restart, or the BM, Chien and Forney steps inside zk_rs). For zk_rs the hold
is four times the longest packet latency of the zk_rs chapter (271 clocks),
and for zk_vit twice the 1,090-clock traceback, which is also an activity
term. The other holds were set without such a bound. Every unit bench of
both builds passes with the gates in place, except zk_tdi and zk_fdi, which
have no small-build bench, and zk_regs, which has no gate.

Register groups that are not listed run on ``i_clk`` and count as enabled on
every clock: the register block (zk_regs), the layer restart and pruning
control, the hold counters and reset-edge flops of the gates, and the edge
detectors of the level inputs of zk_pilot and zk_fft.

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
``dv/power/small/zk_demod_flops.svh``. These generated files hold the flops
on ``i_clk`` and, for every ``zk_cg``, its hierarchical path and flop count.
``python3 dv/power/flops.py --check`` compares the committed files with the
RTL and fails on any difference, so a change of the RTL that moves flops
needs the tables written again.

=========  ======  ============  =====
build      flops   on ``i_clk``  gates
=========  ======  ============  =====
large      55,373  1,513         28
small      39,698  956           20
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
so the access rate is already steady there, although the lines take up to
380 symbols to fill. The targets are 35 % of the flop-cycles and 10 % of the
zk_tdi accesses of full decoding. ``power_partial_qpsk12`` is the same test
with 13-segment QPSK 1/2 as full decoding.

The same test checks the idle states. After ``i_rst_n`` with
``CTRL.DP_RESET`` set, under DP_RESET with the input stopped and after
DP_RESET is cleared with the input stopped, no ``zk_cg`` may produce a clock
edge in 20,000 clocks, counted from 2,148 clocks after the state is entered.

Results
-------

Neither test has produced the ratio yet. ``power_partial`` stops in its full
decoding phase because no packet leaves zk_rs in 13-segment 64QAM 7/8 (the
zk_demod test ``main_64qam78`` fails the same way on this tree, also with
every gate held open). ``power_partial_qpsk12`` measured full decoding and
then stopped in the partial-reception phase on the zk_chest assertion
``a_job_length``. The figures it reached are these (``make test``,
``zk_demod:power_partial_qpsk12``):

===============================================  ===================
measurement                                      value
===============================================  ===================
idle after ``i_rst_n`` with DP_RESET set          no gate enabled
full decoding, QPSK 1/2, flop-cycles per symbol  914,525,359
full decoding, QPSK 1/2, zk_tdi accesses         1,248 per symbol
===============================================  ===================

In that window zk_sync, zk_fft and zk_ts were enabled on every clock, and
with the 1,513 flops on ``i_clk`` they make 9,918 of the 12,404 flops
enabled on an average clock. Their gates never close while samples arrive,
because the holds (256 clocks) are longer than the sample spacing. The same
share is spent in partial reception, so the 35 % target cannot be met until
these three units are enabled only for the clocks that a sample takes and
zk_regs is gated too. The chest, pilot, fdi, tdi, demap, vit and rs gates
were enabled 2 % to 22 % of the clocks in full QPSK decoding.
