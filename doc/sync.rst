Synchronization (zk_sync)
=========================

zk_sync turns the baseband samples of the tuner into the recovered sample
stream on the transmitter's grid and cuts it into FFT windows for zk_fft. Each
input sample is first rotated by a numerically controlled oscillator (NCO)
that removes the carrier frequency offset, then a cubic Farrow resampler
interpolates it onto the transmitter's sampling grid. The recovered samples
pass through one guard-interval correlator, which finds mode, guard interval
and symbol timing during acquisition and then watches the timing while
locked. A window generator places the FFT windows, an impulse detector flags
hit symbols, and two loop filters steer the NCO and the resampler from the
per-symbol estimates of zk_pilot.

.. code-block:: text

    i_bb -> NCO mixer -> Farrow resampler -> FIFO -> correlator -> window, tag -> o_td
                ^               ^           |          |
                |               |           +-> o_sample_strobe
          frequency loop    timing loop         search, lock, CORDIC, impulse

The modules are in ``rtl/sync``: ``zk_sync`` (top), ``zk_sync_nco``,
``zk_sync_farrow``, ``zk_sync_corr``, ``zk_sync_search``, ``zk_sync_cordic``,
``zk_sync_loops``, ``zk_sync_window`` and the package ``zk_sync_pkg``. The NCO
reads the twiddle table of zk_fft (``zk_fft_twiddle``).

Sizes
-----

In the formulas below n = log2 N is the FFT size exponent of the mode, which is
``FFT_LOG2_MIN`` + mode (11 to 13 in the large build, 8 to 10 in the small
build), G = N / 4, N / 8, N / 16 or N / 32 is the guard length in samples,
g = log2 G, and L = N + G is the symbol length.

=============================  ===================  ===================
item                           large                small
=============================  ===================  ===================
N (modes 1, 2, 3)              2,048 / 4,096 /      256 / 512 / 1,024
                               8,192
sample delay line (D words)    8,192 x 16           1,024 x 16
product RAM (P words)          2,048 x 32           256 x 32
block sum RAM (B words)        not built            1,280 x 31
=============================  ===================  ===================

D is ``2**FFT_LOG2_MAX``, P is ``2**(FFT_LOG2_MAX-2)`` and B is D + P, the
longest symbol. All three are ``zk_spram`` instances. The block sum RAM is
built only when more than one period is summed per decision (see Block sums).

Ports
-----

=========================  ====  ===============  ==============================================================
port                       dir   type / width     meaning
=========================  ====  ===============  ==============================================================
``i_clk``                  in    1                clock
``i_rst_n``                in    1                synchronous reset, active low
``i_dp_rst_n``             in    1                datapath reset, active low
``i_bb_valid``             in    1                input sample strobe
``i_bb_i``, ``i_bb_q``     in    12, signed       input sample
``i_force_mode_en``        in    1                search only the forced mode
``i_force_mode``           in    ``zk_mode_e``
``i_force_gi_en``          in    1                search only the forced GI
``i_force_gi``             in    ``zk_gi_e``
``i_gi_threshold``         in    8                correlation threshold T, unsigned 0.8
``i_lock_hysteresis``      in    4                h, failure score limit of the lock monitor (0 acts as 1)
``i_frame_lock``           in    1                ``STATUS.FRAME_LOCK`` (zk_tmcc)
``i_sp_lock``              in    1                ``STATUS.SP_LOCK`` (zk_pilot)
``i_impulse_threshold``    in    8                impulse threshold, unsigned 4.4
``i_move_margin``          in    4                window moves smaller than or equal to this are not made
``i_offset_valid``         in    1                integer carrier offset from zk_pilot
``i_offset``               in    7, signed        offset of the signal in carriers (-32 to 32)
``i_cfo_valid``            in    1                per-symbol residual CFO estimate from zk_pilot
``i_cfo``                  in    16, signed       correction to add to the NCO word, units of 2^-24 cycles per sample
``i_sfo_valid``            in    1                per-symbol residual SFO estimate from zk_pilot
``i_sfo``                  in    24, signed       correction to add to the ratio word, units of 2^-32
``i_path_valid``           in    1                delay-profile report from zk_chest
``i_first_path``           in    13, signed       first path on the fixed grid, in samples
``i_last_path``            in    13, signed       last path on the fixed grid, in samples
``i_path_narrow``          in    1                the report comes from a narrow (partial-reception) profile
``o_td_valid``             out   1                recovered sample to zk_fft
``o_td_data``              out   ``zk_sample_t``
``o_td_tag``               out   ``zk_td_tag_t``  window start, impulse, window move
``o_sample_strobe``        out   1                one-clock pulse per recovered sample
``o_gi_lock``              out   1                mode, GI and timing found
``o_mode``                 out   ``zk_mode_e``    locked mode, or the hypothesis under test
``o_gi``                   out   ``zk_gi_e``      locked GI, or the hypothesis under test
``o_cfo``                  out   24, signed       NCO frequency word in use
``o_sfo``                  out   24, signed       resampler ratio word in use
``o_slip_insert``          out   1                pulse, the resampler made two outputs from one input
``o_slip_skip``            out   1                pulse, the resampler made no output from one input
=========================  ====  ===============  ==============================================================

Every output comes from a flop, through at most an inversion (``o_gi``) or a
gate with the resets (``o_td_valid`` and ``o_sample_strobe``). ``o_cfo`` and
``o_sfo`` are the values of the ``CFO`` and ``SFO`` registers. Two tuning
inputs have no register in doc/interface.rst, and the top ties them to the
reset values of ``zk_sync_pkg``:
``GI_THRESHOLD_RESET`` = 96 (0.375) and ``MOVE_MARGIN_RESET`` = 2.
``i_impulse_threshold`` and ``i_lock_hysteresis[3:0]`` come from the
``IMPULSE_THRESHOLD`` and ``LOCK_HYSTERESIS`` registers.

Input strobes must be at least ``SYNC_MIN_SPACING`` = 24 clocks apart, half the
nominal spacing of the large build. The spacing is otherwise free and is never
assumed. Estimates and reports from zk_pilot and zk_chest are taken only while
``o_gi_lock`` is high.

Sample path
-----------

NCO mixer
~~~~~~~~~

The NCO has a 24-bit phase accumulator ph and uses the 24-bit signed frequency
word F (``o_cfo``). The phase is 0 after a reset. Input sample x[k] = I + iQ is
rotated with the phase ph[k], and then ph[k+1] = (ph[k] + F) mod 2^24. The
table index is

.. code-block:: text

    u = ((ph[k] + 1024) >> 11) mod 8192

and W(u) = w.re + i w.im is the twiddle of zk_fft for angle u (doc/fft.rst,
Twiddle table), which is 16384 exp(-2 pi i u / 8192) rounded. The products are
exact and the result is rounded half up and saturated:

.. code-block:: text

    v.re = I w.re - Q w.im
    v.im = I w.im + Q w.re
    y.i  = sat12((v.re + 8192) >> 14)
    y.q  = sat12((v.im + 8192) >> 14)

where ``>>`` is an arithmetic shift and sat12 clamps to -2048 to 2047. A
positive F removes a positive frequency offset. F and the ratio word R of the
resampler are both sampled at the strobe and stay with that sample, so a word
updated at a clock edge applies to every strobe in a later cycle.

Farrow resampler
~~~~~~~~~~~~~~~~

The resampler keeps the last four mixer outputs x0 = y[k-3], x1 = y[k-2],
x2 = y[k-1] and x3 = y[k] (zero after a reset) and interpolates between x1
and x2 with a cubic Lagrange polynomial in Farrow form. The output time is
held in the 34-bit unsigned register ph_r, with 32 fraction bits, which is
2^32 (one sample) after a reset. The ratio word R (``o_sfo``, 24 bits signed)
gives the output spacing 1 + R 2^-32 in input samples.

For every mixer output, the taps shift by one and

.. code-block:: text

    ph_r = ph_r - 2^32
    while ph_r < 2^32:
        emit one output at mu = ph_r[31:16]   (unsigned, 16 bits)
        ph_r = ph_r + 2^32 + R

The loop runs at most twice because R is far smaller than 2^31. Two outputs
from one input are an insertion (``o_slip_insert``), no output is a skip
(``o_slip_skip``). These are the window slips: every output is one
transmitted sample, so the windows stay on the transmitted grid. With a
receiver clock e ppm slow against the transmitter the loop settles at
R = -e 10^-6 2^32, and an insertion occurs about every 10^6 / e inputs.

Each output is computed exactly as follows (products exact, additions in
wide integers, ``>>`` arithmetic):

.. code-block:: text

    d3 = -x0 + 3 x1 - 3 x2 + x3
    d2 = 3 x0 - 6 x1 + 3 x2
    d1 = -2 x0 - 3 x1 + 6 x2 - x3
    r(v) = (v + 32768) >> 16
    h2 = r(d3 mu) + d2
    h1 = r(h2 mu) + d1
    t  = r(h1 mu)
    y  = sat12(x1 + r(t 10923))

d1 to d3 are 16-bit, h2 and h1 18-bit and t 18-bit values. The constant 10923
is 2^16 / 6 rounded, because d1 to d3 are six times the Farrow coefficients.
The output is x1 exactly at mu = 0.

Every output raises ``o_sample_strobe`` for one clock, whatever the lock
state, and is written to a four-entry FIFO in front of the correlator. The
correlator takes 12 clocks per sample, so the FIFO never holds more than two
entries at the minimum spacing. An assertion checks that it never overflows.

Correlator
~~~~~~~~~~

The correlator counts its samples with the recovered sample index s from the
datapath reset. Each sample y is quantized to 8 bits for the correlation only:

.. code-block:: text

    q.i = sat8((y.i + 8) >> 4)       q.q = sat8((y.q + 8) >> 4)

with sat8 clamping to -128 to 127. q is written to address s mod D of the
sample delay line as {q.i, q.q}, and e = q[s - N] is read from address
(s - N) mod D. The product is

.. code-block:: text

    p.re = sat16(q.i e.i + q.q e.q)
    p.im = sat16(q.q e.i - q.i e.q)

and is written to address s mod P of the product RAM as {p.re, p.im}. The
moving sum over the last G products is kept as a 28-bit complex value C:

.. code-block:: text

    C = C + p - p[s - G]        (p[s - G] read from address (s - G) mod P)

At the start of each hypothesis (see below) C is cleared, and for its first G
samples nothing is subtracted. The magnitude estimate is

.. code-block:: text

    a = |C.re|, b = |C.im|
    m = max(a, b) + (min(a, b) >> 1)

So C at sample s is the sum of q[j] conj(q[j - N]) for j = s - G + 1 to s, and
it peaks at the last sample of a symbol, where the guard interval matches the
end of the useful part.

Power and impulse detector
~~~~~~~~~~~~~~~~~~~~~~~~~~

The sample power is pw = q.i^2 + q.q^2 (16 bits unsigned). Blocks of 64
samples are counted from the datapath reset (samples s = 64 b to 64 b + 63),
and the block energy E is the sum of pw over the block (22 bits). The running
average A (22 bits unsigned, in the units of E) is updated at the end of each
block:

.. code-block:: text

    first block after reset:   A = E
    otherwise if not flagged:  A = A + ((E - A) >> 4)     (signed difference, arithmetic shift)

A block is flagged when at least 16 blocks have updated A and 16 E > H A,
with A before this block's own update and H = ``i_impulse_threshold``
(unsigned 4.4, 128 means 8.0).
A flagged block leaves A unchanged, so a burst does not raise the average it
is measured against. A long run of flagged blocks is a change of level rather
than a burst: the 512th consecutive flagged block (the 64th in the small
build, the same time at its rate) is still flagged but loads A with its E, as
the first block after a reset does, and starts the count again.

The impulse bit of ``o_td_tag`` is set on the last sample of a flagged block.
If that sample is outside every FFT window (in a guard interval or before
lock), the flag is also held and set on the next window start, so the next
symbol is flagged instead of none. zk_fft ORs the bit over the window. A
block that straddles the end of a window flags the next symbol and not the
one it ends after.

Acquisition
-----------

Search
~~~~~~

The search tests one hypothesis (mode, GI) at a time in the order mode 1 GI
1/32, 1/16, 1/8, 1/4, then mode 2 and mode 3 in the same GI order, and wraps
around after the last one. ``i_force_mode_en`` and ``i_force_gi_en`` restrict
the list to the forced mode or GI (both forced leave one hypothesis, which then
only finds the timing). The forced mode code 3 acts as mode 3. Force inputs
are read when a hypothesis starts and, before the first one, in every cycle.
The first hypothesis starts at recovered sample s = D, once the delay line is
full, and every later one at the sample after the previous one failed.

Within a hypothesis, sample k = 0, 1, ... is counted from its start, and the
period position pc starts at 0 on k = G and counts 0 to L - 1 cyclically. The
periods are grouped into blocks of K periods, and every decision is taken on a
block. K depends on the build and the guard length:

=====================  =====  =====
hypothesis             large  small
=====================  =====  =====
G of 16 or fewer       1      8
G of 32 or more        1      4
=====================  =====  =====

These are ``AVERAGE_LOG2``, ``AVERAGE_LONG_LOG2`` and ``SHORT_GUARD_LOG2`` in
``zk_sync_pkg``. The block sum S(pc) is m at position pc summed over the K
periods of the block. In the last period of the block the peak is the first
largest S, with its pc and the C of that sample (Cpk, from the last period
alone). The block's position pk is the peak's pc. For a guard of 256 samples
or more, once a block of the hypothesis (or of the lock) has passed the
threshold, pk is taken from the leading edge of the correlation instead: among
the positions of the last period whose S reaches Sp >> 1, Sp being the
previous block's peak S, the first one counted cyclically from the position
half a period (L >> 1) before the previous block's pk, plus G >> 1, modulo L.
The previous block is the one just before, whether it passed or not.
If no position reaches that level, pk is the peak's pc. For one path the
correlation is a triangle and the edge lies G/2 before its peak, so pk is the
peak. For a long echo the correlation is a plateau over the echo span, on
which the peak wanders from block to block, while pk stays at the first path.
Shorter guards keep the peak, because there the edge moves by more than the
position tolerance from block to block.

.. code-block:: text

    S_peak >= K thr,   thr = (T A) >> (14 - g)

with T = ``i_gi_threshold`` and A as updated by the blocks of 64 samples that
ended before that sample. Because A is 64 times the mean sample power, thr is
T/256 x G x the mean power, which is the peak expected from a fully
correlated guard interval scaled by T. The first block only has to pass. Each
later block must pass, and its pk must also be within tol = (G >> 2) + 2 of
the previous block's pk, measured cyclically (the difference d is mapped to
-L/2 < d <= L/2 before the comparison). After 3 consecutive good blocks
following the first (4 blocks), the hypothesis is accepted. Any other block
ends the hypothesis.

A guard-too-short hypothesis, which is tried before the true one, passes the
threshold but fails the position check, because its period is shorter by the
difference in guard lengths (at least its own guard length), so the true peak
moves by that much from one period to the next and smears over the block sum.
A wrong mode gives peaks at random positions. The threshold is low on purpose:
at a sampling offset of 100 ppm in mode 3 the guard and its copy are 0.8
samples apart, which lowers the correlation peak to about 0.6 of its nominal
value until the timing loop has settled.

On acceptance ``o_gi_lock`` rises from the next sample, ``o_mode`` and
``o_gi`` hold the hypothesis, and the timing point is T0 = (pk + 1) mod L: the
position in the period of the first sample of a guard interval.

Block sums
~~~~~~~~~~

In the small build a single period does not place the peak reliably. The
signal of about one segment fills only part of the FFT band (about 108 of 256
carriers in mode 1), so neighboring samples are strongly correlated and a
guard of 8 or 16 samples holds only a few independent values. The guard
correlation of one period then peaks away from the end of the symbol often
enough that consecutive periods disagree. Even at 64 samples the single-period
peak moves by more than the tolerance from time to time. Summing m over
several periods at each position brings the peak position within the
tolerance at every guard length.
Magnitudes are summed rather than C, so that a change of the frequency word
during tracking cannot cancel the sum.

S(pc) is held in the block sum RAM (B words of ``AVERAGE_W`` = 31 bits,
address pc). In the first period of a block m is written, in the later periods
S(pc) + m is written, and in the last period the sum goes to the peak search
and is not written. After each write the word of the next position is read
and registered, so it is ready before the next magnitude arrives, at least 12
clocks later. A word read before a restart is never used, because the block starts
again with the new hypothesis. The RAM is not read or written in reset.

The large build's shortest guard is 64 samples, and its 13 segments fill most
of the band (1,405 of 2,048 carriers in mode 1). A single period places the
peak within the tolerance in every large-build test, so K is 1 there and the
RAM, which would need 10,240 words, is not built.

The sums cost acquisition time in the small build. A hypothesis is accepted
after G + 4 K L samples from its start, against G + 4 L without sums, and a
rejected one normally ends on its second block, after G + 2 K L samples.
Acceptance therefore takes from 8,456 samples (mode 1 GI 1/32) to 20,736
samples (mode 3 GI 1/4), and a pass over all twelve hypotheses with each
rejected on its second block takes 73,416 samples, 72 ms at the small build's
sample rate of 1.016 MHz.

Fractional carrier offset
~~~~~~~~~~~~~~~~~~~~~~~~~

Cpk of the accepting block is turned into an angle by a vectoring CORDIC on
(x, y) = (Cpk.re, Cpk.im), sign-extended to 30 bits. If x < 0 both are negated
and z = 32768, otherwise z = 0. Then for i = 0 to 13:

.. code-block:: text

    if y >= 0:  x, y, z = x + (y >> i), y - (x >> i), z + at[i]
    else:       x, y, z = x - (y >> i), y + (x >> i), z - at[i]
    at[i] = floor(65536 atan(2^-i) / (2 pi) + 0.5)
          = 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1

with z a 16-bit value wrapping modulo 2^16 (a full circle). The frequency
word is then raised by

.. code-block:: text

    dF = (z 256 + 2^(n-1)) >> n        (z signed, arithmetic shift)

which is the residual offset z / 2^16 cycles per N samples in units of 2^-24
cycles per sample. This covers half a carrier spacing either way.

Integer carrier offset
~~~~~~~~~~~~~~~~~~~~~~

zk_pilot reports the signal's offset in whole carriers on ``i_offset``. The
integrator of the frequency loop is raised by ``i_offset`` x 2^(24-n), one
carrier spacing per unit.

Tracking
--------

Loop filters
~~~~~~~~~~~~

Both loops are proportional-integral filters with 24-bit signed integrators
that saturate at -2^23 and 2^23 - 1, updated once per estimate. zk_pilot
gives each estimate as the correction to add to the word in use, measured on
one symbol.

.. code-block:: text

    frequency:  If = sat24(If + (cfo >> 2))       Pf = cfo >> 2      F = sat24(If + Pf)
    timing:     It = sat24(It + (sfo >> 2))       Pt = sfo >> 2      R = sat24(It + Pt)

The CORDIC result and the integer offset are added to If (saturating), and F
is recomputed from the new If and the held Pf. Terms that arrive in the same
cycle are added together before the saturation. All of If, Pf, It and Pt are 0
after a reset and after a loss of lock. The words reach the NCO and the
resampler three clocks after the input. The loops are control, not datapath:
a bit-true model replays the words seen on ``o_cfo`` and ``o_sfo`` at each
strobe rather than predicting the clock of each update.

Lock monitor
~~~~~~~~~~~~

While locked, the correlator keeps running with the accepted mode and GI (the
tracking correlator) and every block is checked as during the search. A block
is good when it passes the threshold and its pk is within tol = (G >> 2) + 2
of the reference, measured cyclically, and every other block fails. The
reference is the pk of the last block that passed the threshold, starting with
the accepting block. A lasting jump of the peak, such as a transmitter
handover that delays the first path, therefore fails one block and not every
later one. The window follows the paths through the reports of zk_chest, and
T0 stays where the acceptance put it.

The decision is taken on a failure score F rather than on a run of failed
blocks, because near the C/N at which QPSK 1/2 still decodes single blocks
fail at random, mostly where the leading edge of the correlation moves by
about G/10 from block to block, and a short run of failures comes every few
hundred symbols (doc/model.rst, Lock monitor at low C/N). F is 0 at
acceptance. A good block lowers it by one, down to 0, and a failed block
raises it by one. The lock is lost at the failed block that brings F to the
limit

.. code-block:: text

    Lf = 4 h     while neither i_frame_lock nor i_sp_lock is high
    Lf = 16 h    while either is high

with h = ``i_lock_hysteresis`` (0 acts as 1). Both inputs are sampled as each
block ends. ``i_frame_lock`` is ``STATUS.FRAME_LOCK`` of zk_tmcc and
``i_sp_lock`` is ``STATUS.SP_LOCK`` of zk_pilot. Either proves that the FFT
windows hold symbols of the locked mode at a usable timing, so a loss needs
four times the evidence while one of them holds. Neither can hold the GI lock
up by itself, because both fall when the GI lock falls and zk_pilot drops the
SP lock within a few symbols of a real loss. At the reset value h = 4 the
limits are 16 and 64 blocks. F never exceeds 16 h - 1 and is 8 bits wide.

When the lock is lost, ``o_gi_lock`` falls, the loops, window offset and
impulse hold are cleared, and the search restarts with the first allowed
hypothesis at the next sample. There is one correlator, used for the search
and then for tracking. While locked, only the tracking correlator, its block
sums and its block check run. The search group (the hypothesis, the
confirmation count, the first-period flag and the period, guard, tolerance and
block geometry derived from the hypothesis) sits behind its own clock gate,
which is enabled for 64 clocks after every sample while unlocked and on the
block that loses the lock, so it stops clocking once GI lock is reached
(DR-11).

Time to detect a loss
~~~~~~~~~~~~~~~~~~~~~

A real loss, such as a change of mode or GI, the signal going away or a
jump of the timing by more than tol that does not settle, makes every later
block fail. The block in which the change happens can still pass. From any
score, the lock is then lost on the Lf-th failed block at the latest, so
``o_gi_lock`` falls at most

.. code-block:: text

    D = (Lf + 1) K L recovered samples

after the first sample of the changed signal, plus two samples for the
pipeline. Recovered samples equal input samples up to the window slips. K is
the number of periods per block (see Search) and L the period of the locked
hypothesis. A block that still passes by chance after the
change (its peak above the threshold and within tol of the reference) lowers
F by one and so adds two blocks to D. A change to another mode leaves the
correlation at the old N without a peak, so no block passes. The bound in
symbols of the locked signal is (Lf + 1) K, at the reset value of
``LOCK_HYSTERESIS``:

=======================  =====================  =====================
build and guard          no frame or SP lock    frame or SP lock
=======================  =====================  =====================
large, every guard       17 symbols             65 symbols
small, G of 16 or fewer  136 symbols            520 symbols
small, G of 32 or more   68 symbols             260 symbols
=======================  =====================  =====================

In samples D is the symbol count times L. In the large build with frame or
SP lock that is 166,400, 149,760, 141,440 and 137,280 samples in mode 1 for
GI 1/4 to 1/32, twice as many in mode 2 and four times as many in mode 3. In
time a symbol count is the same in both builds, so 65 symbols are 20.5 ms in
mode 1 at GI 1/4 and 82 ms in mode 3.

Window generation
~~~~~~~~~~~~~~~~~

While locked, the window of every symbol starts at period position

.. code-block:: text

    ws = (T0 + W0 + Aw) mod L,        W0 = G - (G >> 3)

where Aw is the accumulated window offset, 0 after acceptance. The sample at
ws carries ``symbol_start`` and the N samples from it form the FFT window, so
consecutive window starts are L samples apart unless a move is made. W0 places
the window G/8 samples into the guard interval. The fixed grid of the path
reports is the window with Aw = 0, and a path at position p on it arrives p
samples after the start of that window.

A path report asks for the offset

.. code-block:: text

    want = max(first - (G >> 3), last - G) + Bw,   clamped to -W0 .. (G >> 3)

so the window starts G/8 samples before the first path, unless the last path
needs it later to stay out of the previous symbol. Bw is the width bias
described below, which is 0 while every report has the same width. The upper bound keeps every
window start at or before the end of the guard interval found by the
correlation (T0 + G), and the lower bound at or after its start, so a window
never overlaps the one before it. Reports are used only while locked. If the
magnitude of want - At exceeds ``i_move_margin``, the target At becomes want.
This margin is the hysteresis of the placement: a first path that wanders by
up to the margin around the target moves nothing. At is applied at the next
guard start (the sample at pc = T0): Aw takes the value of At there, and the
next window start carries ``window_move`` = At - Aw(old), every other sample 0.
A positive move starts the window later. Because Aw is only ever set from a
target on the fixed grid, a report that already reflects a move asks for no
further move.

The reports come from delay profiles of two widths. The whole-band profile
has bins of 4/3 samples, and the narrow profile of partial reception
(``i_path_narrow`` high) has bins of 32/3 samples and a main lobe eight times
as wide, so for the same channel its first path reads about one bin earlier
(12 samples in mode 1 at GI 1/8). A change of width is therefore not taken
as a change of the channel. The first report after acceptance is used as
above. A later report whose width differs from that of the report before it,
and the seven reports after it, set a new reference instead: each makes
Bw = Bw + At - want, with want formed with the old Bw, and leaves At
unchanged, so the window stays where it is. Eight reports are taken because
zk_chest's time interpolation reads pilots up to seven symbols old, so the
first jobs after a change of carrier range still hold pilots of the old
range (doc/chest.rst, Time interpolation). From the ninth report of the new
width on, reports move the window by their change against the reference, as
before.
``SETTLE_REPORTS`` = 8 in ``zk_sync_pkg``. Bw is 0 after acceptance and stays
within -8,192 to 8,192 (an assertion checks this). It is kept when the width
changes back, so a small difference between the two widths' readings can
remain in the placement. A real move of the paths within the eight
reference reports is taken into the reference and not followed.

Output stream
~~~~~~~~~~~~~

``o_td_valid`` is high for one clock per recovered sample while locked,
starting with the sample after the accepting one, and ``o_td_data`` is y.
``o_td_valid`` and ``o_sample_strobe`` are flops gated by both resets, so they
fall in the first cycle of a reset. The tag holds ``symbol_start``,
``impulse`` and ``window_move`` as above. No sample is presented while
``o_gi_lock`` is low or either reset is active.

Resets
------

``i_rst_n`` and ``i_dp_rst_n`` both reset all of zk_sync: the NCO phase, the
resampler phase and taps, the FIFO, the sample index s, the search, the power
average, the loops and the window state. Samples are ignored while either is
low. After a datapath reset the first hypothesis starts D samples later, as
after power-up.

Verification
------------

The bench ``dv/tb/zk_sync`` (large build) and ``dv/tb/zk_sync_small`` (small
build) drive signals made by ``dv/tb/zk_sync/gen.py``: OFDM symbols with
random QPSK on the active carriers (13 segments, or about one segment in the
small build) and a cyclic prefix, a carrier offset of up to 0.4 carrier
spacings (less where a change to a finer carrier spacing would take it past
half a spacing), a sampling-rate offset (Kaiser-windowed sinc resampling), and
AWGN at C/N 20 dB (10 dB in ``low_cn``, -2 dB in ``noisy_lock``), quantized to
12 bits. The C/N of the bench is the SNR at the sample rate. Strobes are 24 to
27 clocks apart, near the minimum spacing, to fit the CI time. zk_pilot's
estimates are modelled in the bench from the true offsets: at every window
start it measures the true CFO and SFO words minus the words in use and
reports them two windows later, and it reports no integer offset (the
generator keeps the offset below half a carrier). zk_chest's path reports are
likewise set by the bench, and so are frame and SP lock, which follow the GI
lock where a test holds them.

The bench checks the following.

==================  ==============================================================================
check               rule
==================  ==============================================================================
datapath            every presented sample equals, bit for bit, a model of the NCO mixer and
                    the resampler written in the bench from this chapter and driven with the
                    input samples and the words seen on ``o_cfo`` and ``o_sfo`` at each strobe
mode and GI         the first lock shows the generated mode and GI, one test per combination
coarse timing       first window start within (G >> 2) + 2 samples of the nominal start (G/8
                    into the guard interval); the window placement from zk_chest corrects the rest
CFO acquisition     word before the first estimate within 5% of a carrier spacing of the truth,
                    checked after every lock
tracking            at the end, ratio word within 1 ppm and frequency word within 0.5% of a
                    carrier spacing of the truth
window slips        net insertions minus skips from 12 windows after lock to the end within 2 of
                    the input count times the offset, and at least 5 of them
windows             consecutive window starts exactly N + G (+ move) samples apart, every
                    recovered sample presented while locked, none without lock or in reset
window moves        reports of +6, +6 again and -10 from the nominal position give moves of +6,
                    none, and -16 on the next window start
timing wrap         ``timing_wrap``, mode 1 GI 1/8 with the reports of window moves, from a start
                    that places the accepted peak at the period's last position, so T0 wraps
                    to 0: a lock must accept there, then coarse timing and moves as above
profile width       one report a window, from the nominal position: -6 (whole band), -10 and
                    -16 seven times then -21 (narrow), -13 and -11 seven times then -4 (whole
                    band) give moves of -6, -5 and +7 only, so neither change of width moves
                    the window and both real steps do
handover            mode 1 GI 1/32, the signal 40 samples later in mid-stream and path reports
                    40 samples later from six symbols after it: exactly one move (+8, the
                    upper bound), no loss of lock, windows N + G (+ move) apart throughout
long echo           mode 1 GI 1/4, a 1:1 echo 500 samples late: lock, and coarse timing on the
                    first path within (G >> 2) + 2
forces              ``o_mode`` and ``o_gi`` never show an hypothesis outside the forced set
resets              ``i_dp_rst_n`` or ``i_rst_n`` right after a sample: lock falls, nothing is
                    presented, a sample in the first cycle after the reset is taken, and the
                    unit locks again with timing
lock loss           a change of mode and GI mid-stream loses lock within D of the change (Time
                    to detect a loss) and locks to the new signal, in ``lock_loss`` without
                    frame or SP lock, in ``lock_loss_held`` with frame lock and in
                    ``small_lock_loss_sp`` with SP lock held until the GI lock falls
noisy lock          ``noisy_lock``, mode 1 GI 1/8 at -2 dB SNR at the sample rate for 300
                    symbols: no loss, and at least four failed blocks in a row among the
                    failures, which the former count of failures in a row took as a loss
gap lock            ``gap_lock``, mode 1 GI 1/16, every other symbol after the lock replaced by
                    noise of the signal's power for 20 noise symbols: failed and passing
                    blocks alternate, and the lock holds
impulse             a 20 dB burst inside a window flags that window and no window away from it
level step          a lasting 12 dB step is flagged, and no window starting more than 512 (64)
                    blocks plus one symbol after it is flagged
==================  ==============================================================================

The benches hold 32 tests (``zk_sync``) and 27 (``zk_sync_small``). The
results below come from ``python3 dv/run_tests.py zk_sync zk_sync_small`` on
the tree that added the failure score, run on a shared machine, so no run
time is given.

===========  ===================================================================================
build        result
===========  ===================================================================================
large        30 of 30 tests pass. Coarse timing error -82 to +82 samples over all modes
             and guards. With one path the leading-edge timing of guards of 256 samples
             or more moves by up to a tenth of G from the peak, which the window
             placement from zk_chest then corrects. CFO acquisition error at most 190
             in 2^-24 cycles per sample (long echo) and 74 otherwise. Ratio word within
             1 of the truth at +-100 ppm. Net slips 8 (+100 ppm, mode 1), -9 (-100 ppm,
             mode 1) and 9 (+100 ppm, mode 3) against 8.7, -8.5 and 9.3 expected. Losses
             40,944 samples after the change in ``lock_loss`` (bound 43,524) and 165,686 in
             ``lock_loss_held`` (bound 166,404). ``noisy_lock`` failed 124 blocks, at most
             7 in a row, without a loss.
small        27 of 27 tests pass. Coarse timing error -1 to +15 samples. CFO acquisition error
             at most 292 in 2^-24 cycles per sample, at most 0.9% of the carrier spacing of
             the test's mode, and 901 (1.4%) at -2 dB in ``small_noisy_lock``. Lock
             from 9,481 input samples (mode 1 GI 1/32) to 80,713 (mode 3 GI 1/4) in the
             detection tests, including the 1,024 samples that fill the delay line. Ratio word
             within 1 of the truth at +-100 ppm. Net slips -8, 14 and 8 against -8.5, 13.8 and
             8.6 expected. Losses 20,891 samples after the change in ``small_lock_loss``
             (bound 21,764) and 82,381 in ``small_lock_loss_sp`` (bound 83,204).
             ``small_noisy_lock`` failed 21 blocks, at most 4 in a row, without a loss.
===========  ===================================================================================
