FFT
===

zk_fft turns each FFT window from zk_sync into the active carriers of one OFDM
symbol and serves the delay-profile IFFT of zk_chest in its idle time. It is a
memory-based engine with one radix-4 butterfly. Every clock of a pass it reads
one complex point from one working buffer and writes one complex point to
another, so a pass over M points takes M clocks plus the pipeline drain. The
three working buffers are ``zk_spram`` instances of ``2**FFT_LOG2_MAX`` words
by 32 bits (8,192 in the large build, 1,024 in the small build), each word
holding a 16-bit real part in bits 31:16 and a 16-bit imaginary part in bits
15:0. Scaling is block floating point: every pass picks its own shift from the
data written by the pass before, and the sum of the shifts leaves with the
symbol as a block exponent.

Sizes
-----

The FFT size follows ``i_mode``. The active band is centred on the FFT bin of
DC and holds K = 13 S + 1 carriers, where S is the number of carriers per
segment.

======  ===========  ===========  ======  ======
mode    large N      small N      S       K
======  ===========  ===========  ======  ======
1       2,048        256          108     1,405
2       4,096        512          216     2,809
3       8,192        1,024        432     5,617
======  ===========  ===========  ======  ======

Carrier c (0 to K-1, in the numbering of the full 13-segment band in both
builds) sits on the signed frequency bin f = c - 13 S / 2, which is FFT bin
(f mod N).

Ports
-----

=====================  ====  ===============  ======================================================
port                   dir   type / width     meaning
=====================  ====  ===============  ======================================================
``i_clk``              in    1                clock
``i_rst_n``            in    1                synchronous reset, active low
``i_dp_rst_n``         in    1                datapath reset, active low
``i_enable``           in    1                accept FFT windows and IFFT jobs
``i_mode``             in    ``zk_mode_e``    FFT size, sampled at each window start and job start
``i_prune``            in    1                prune to the center segment (large build), per window
``i_prune_margin``     in    6                carriers kept on each side of the center segment
``i_td_valid``         in    1                time-domain sample strobe, no backpressure
``i_td_data``          in    ``zk_sample_t``  12-bit I and Q
``i_td_tag``           in    ``zk_td_tag_t``  window start, impulse flag, window move
``o_fd_valid``         out   1                carrier stream to zk_pilot
``i_fd_ready``         in    1
``o_fd_data``          out   ``zk_cplx_t``    carrier value
``o_fd_tag``           out   ``zk_tag_t``     carrier index, symbol start, impulse
``o_fd_exp``           out   8, signed        block exponent of the symbol, valid with ``o_fd_valid``
``o_fd_move``          out   13, signed       window move of the symbol, valid with ``o_fd_valid``
``i_job_valid``        in    1                IFFT job input from zk_chest
``o_job_ready``        out   1
``i_job_data``         in    ``zk_cplx_t``    job point, N/4 or N/32 points per job
``i_job_narrow``       in    1                N/32-point job (large build), with the first point
``o_prof_valid``       out   1                IFFT result to zk_chest
``i_prof_ready``       in    1
``o_prof_data``        out   ``zk_cplx_t``    result point, natural order
``o_prof_exp``         out   8, signed        block exponent of the job, valid with ``o_prof_valid``
``o_prof_last``        out   1                last point of the job result
``o_overrun``          out   1                one-clock pulse when a completed window is dropped
``o_busy``             out   1                high while the engine or a readout is active
=====================  ====  ===============  ======================================================

Input and collection
--------------------

A window starts with the sample whose ``i_td_tag.symbol_start`` is set and
holds exactly N samples. Sample n of the window (n = 0 to N-1) is written to
address n of the collect buffer as real part ``i_td_data.i`` and imaginary part
``i_td_data.q``, each sign-extended from 12 to 16 bits. Samples that arrive
while no window is open are ignored. A ``symbol_start`` inside an open window
discards the partial window and starts a new one at address 0. The impulse flag
of the symbol is the OR of ``i_td_tag.impulse`` over the N samples, and the
window move is ``i_td_tag.window_move`` of the first sample. ``i_mode``,
``i_prune`` and ``i_prune_margin`` are sampled with the first sample and hold
for the whole symbol, its passes and its readout, whatever they do later. While
``i_enable`` is low no window is opened and an open window is discarded, and
work already in flight finishes.

Decomposition
-------------

Let M = 2**m be the transform size (N for a symbol, N/4 or N/32 for a job) and
A the array of M complex integers being transformed, with A[n] the n-th input
point. The transform is a decimation-in-frequency FFT of floor(m/2) radix-4
passes followed, when m is odd, by one radix-2 pass. Each pass reads the whole
array and writes a whole new array at the same addresses.

Radix-4 pass p (p = 0, 1, ...) has quarter span Q = M / 4**(p+1). For every
block base b that is a multiple of 4Q and every j from 0 to Q-1 it takes
x0 to x3 from A[b+j], A[b+j+Q], A[b+j+2Q] and A[b+j+3Q] and computes, exactly
and with wider integers:

.. code-block:: text

    a  = x0 + x2      b  = x0 - x2
    c  = x1 + x3      d  = x1 - x3
    y0 = a + c        y1 = (b.re + d.im) + i (b.im - d.re)
    y2 = a - c        y3 = (b.re - d.im) + i (b.im + d.re)

Output y_k is multiplied by the twiddle W(u) with u = (j k) * 8192 / (4Q),
then rounded and shifted as described below, and written to A[b+j+kQ].

The radix-2 pass takes every pair x0 = A[2h], x1 = A[2h+1] and writes
y0 = x0 + x1 to A[2h] and y1 = x0 - x1 to A[2h+1]. It has no twiddle. To use
the same datapath it multiplies by W(0) = 16384 + i 0, which is exact.

After the last pass A holds the spectrum in digit-reversed order. Write an FFT
bin index as digits, from the least significant, d0, d1, ... (base 4, one per
radix-4 pass) and, when m is odd, a last digit e (base 2). The bin is stored at
the address whose digits, from the most significant, are d0, d1, ... and then e
(two bits each for the d digits and one bit for e). For m = 11, bin
d0 + 4 d1 + 16 d2 + 64 d3 + 256 d4 + 1024 e lives at address
512 d0 + 128 d1 + 32 d2 + 8 d3 + 2 d4 + e.

Twiddle table
-------------

W(u) for u = 0 to 8191 is exp(-2 pi i u / 8192) scaled by 16384. It is read
from a table of one octant and folded. The table holds, for i = 0 to 1024,

.. code-block:: text

    TC[i] = floor(16384 cos(2 pi i / 8192) + 0.5)
    TS[i] = floor(16384 sin(2 pi i / 8192) + 0.5)

evaluated in double precision (no value falls near a tie). The entries are
unsigned and at most 16384. The table is the module ``zk_fft_twiddle_rom``,
generated by ``rtl/fft/gen_twiddle.py``. The small build uses the same module
and reaches only every eighth entry.

For a given u, let o = u >> 10 (the octant) and r = u & 1023. The index is
i = r for even o and i = 1024 - r for odd o, and with C = TC[i] and S = TS[i]
the cosine and sine of 2 pi u / 8192 are:

====  ======  ======
o     cos     sin
====  ======  ======
0     C       S
1     S       C
2     -S      C
3     -C      S
4     -C      -S
5     -S      -C
6     S       -C
7     C       -S
====  ======  ======

The twiddle is W(u) = cos - i sin, so ``w.re = cos`` and ``w.im = -sin``. Both
are 16-bit signed values in -16384 to 16384.

Butterfly arithmetic
--------------------

Every pass stores 16-bit two's complement values. The sums a to d and y0 to y3
are exact (18 bits). The products are exact:

.. code-block:: text

    p.re = y.re * w.re - y.im * w.im
    p.im = y.re * w.im + y.im * w.re

Each product component v is then rounded half up and shifted by the pass shift
t, and saturated to 16 bits:

.. code-block:: text

    z = (v + 2**(t-1)) >> t      (arithmetic shift, floor)   for t > 0
    z = v                                                     for t = 0
    z = min(max(z, -32768), 32767)

Block floating point
--------------------

Before every pass the engine knows B, the bit length of the OR over every real
and imaginary part v of the pass input of ``(v ^ (v >> 15)) & 0x7fff``. So
every component of the input lies in -2**B to 2**B - 1, and B is 0 to 15. For
pass 0 this is measured on the collected samples or the job input, and for
later passes on the values written by the pass before. The pass shift is

.. code-block:: text

    t = B + 2    for a radix-4 pass
    t = B        for the radix-2 pass

which keeps a radix-4 output below about 0.71 of full scale and needs
saturation only for the radix-2 pair x0 = 2**15 - 1, x1 = -2**15, whose
difference saturates to 32767.
The block exponent is the sum of (t - 14) over the passes, so that an output
value z stands for z * 2**E in the units of the input. A 12-bit full-scale
symbol therefore starts with t = 13 (a gain of two) in pass 0.

Symbol output
-------------

Without pruning (``i_prune`` low, large build only) carriers 0 to K-1 are
sent. With pruning, and always in the small build, carriers 6 S - g to
7 S - 1 + g are sent, where g is ``i_prune_margin`` (0 to 63), which covers the
center segment (carriers 6 S to 7 S - 1) and g carriers on each side. Both
settings are those of the window's first sample.

Carriers leave in increasing order. Carrier c carries the value stored for bin
(c - 13 S / 2) mod N. Its tag has ``carrier`` = c, ``symbol_start`` set on the
first carrier sent, ``impulse`` equal to the impulse flag of the window on
every carrier, and every other field zero. ``o_fd_exp`` holds E of the symbol
and ``o_fd_move`` the window move while ``o_fd_valid`` is high.

So a carrier value z satisfies, up to the rounding of the engine,
z * 2**E = sum over n of x[n] exp(-2 pi i n f / N), with x[n] the input sample
as the integer I + i Q and f the signed bin of the carrier.

Pruning
-------

A pruned symbol computes only the butterflies whose outputs reach its carrier
range, and writes only those outputs. The range is a run of W = S + 2 g bins
starting at bin F = (-S/2 - g) mod N, so that carrier 6 S - g sits on bin F.
W is even in every mode.

After radix-4 pass p, the output at an address is fixed in the low p + 1
digits d0 to dp of the bins it can still become (see Decomposition). Call
r = d0 + 4 d1 + ... + 4**p dp its residue, which is a residue modulo 4**(p+1).
After the radix-2 pass, the residue is the bin itself, modulo M = N. An output
is kept when its residue equals some bin of the range modulo the same
modulus, that is when (r - F) mod 4**(p+1) < W (mod N after the radix-2
pass). A butterfly (or radix-2 pair) is computed when any of its outputs is
kept. All its outputs are then computed, but only the kept ones are written.

Within pass p all the butterflies of one block of 4Q points share the residue
modulo 4**p of their inputs, which is the block's address digits read in
reverse. A pass therefore computes the blocks of the residues F, F + 1, ...,
F + W - 1 modulo 4**p, which is every block while 4**p <= W. The radix-2
pass computes the pairs of the residues F to F + W - 1 modulo 4**P, where P is
the number of radix-4 passes. Every point that a computed butterfly reads was
kept by the pass before.

B stays the bit length of the OR over the values written by the pass before,
which in a pruned symbol are the kept outputs only. The bit-true model follows
this rule when it is given the range (``first`` and ``width``), and the
carriers sent equal its values. They equal those of the unpruned transform
whenever every pass finds the same B with and without pruning. A pass that
finds a smaller B leaves the pruned values with more bits and E smaller by as
much, so pruning does not cost precision. The bench checks this against the
unpruned transform of each window.

Pruned work per symbol, in points read (each pass of the unpruned symbol reads
N), with W = S + 2 g:

==========  ======================================  ============================
size        passes with fewer than N reads          with g = 32
==========  ======================================  ============================
2,048       radix-4 pass 4 (8 W), radix-2 (2 W)     1,376 and 344 of 2,048
4,096       radix-4 pass 5 (4 W)                    1,120 of 4,096
8,192       radix-4 pass 5 (8 W), radix-2 (2 W)     3,968 and 992 of 8,192
==========  ======================================  ============================

The small build prunes too, but W is close to N there. The last pass writes
fewer points, and only the radix-2 pass of the 512-point mode reads fewer
(2 W of 512 when W < 256).

A job is never pruned.

IFFT job
--------

A job transforms M = N/4 points (512, 1,024 or 2,048 in the large build, 64,
128 or 256 in the small build) with N taken from ``i_mode`` when the job's
first point is presented. A narrow job, requested by ``i_job_narrow`` high with
the first point, transforms M = N/32 points (64, 128 or 256) on the large
build. This is the size of the small build's job and covers the pilots of the
center segment in partial reception. The small build ignores ``i_job_narrow``,
because its N/4 job already has that size. ``i_mode`` and ``i_job_narrow`` must
be held with the first point until it is accepted, and are ignored for the
other points of the job. The IFFT is done by the forward engine with real and
imaginary parts swapped on the way in and on the way out, which is exact
because swapping is multiplication by i after conjugation. Job point k is
stored at address k with real part ``i_job_data.im`` and imaginary part
``i_job_data.re``, the transform of M points runs as above, and result point n
(n = 0 to M-1, in natural order) is read from the address of bin n with its two
parts swapped back. ``o_prof_last`` marks point M-1. So a result value z
satisfies z * 2**E = sum over k of x[k] exp(+2 pi i k n / M) with no 1/M
factor.

Buffers and scheduling
----------------------

Each of the three buffers is free, collecting, holding a complete window,
working, holding a job, or draining a result. Samples have no backpressure, so
one buffer always collects. When a window completes, another free buffer takes
over collection and the completed window waits for the engine. If no other
buffer is free, the completed window is dropped, ``o_overrun`` pulses for one
clock, and the same buffer collects the next window. This is the symbol
overrun. At the nominal sample spacing it happens only when a readout or a job
result is held back for about a window.

A waiting window starts when the engine is idle and a second buffer is free.
Passes alternate between the two buffers, and the buffer that holds the last
pass's result is drained by the readout while the other becomes free. The
readout of a symbol runs at one carrier per clock while ``i_fd_ready`` allows.

The sleep input of the buffers is tied low. A free buffer can be taken for
collection in the cycle before its first write, which leaves no cycle for a
wake-up.

A job is accepted (``o_job_ready`` high) only when ``i_enable`` is high, no
window waits, the engine is idle, and a buffer other than the collecting one is
free. The job runs in place in that one buffer at half rate, reading the four
points of a butterfly and then writing its four results. Its result is drained
from the same buffer on the ``o_prof`` stream, after which the buffer is free
again. A window that completes while a job holds the engine waits for the job
to finish and drain, so the symbol always keeps priority over a later job.

Timing
------

A pass reads its points in butterfly order, four consecutive clocks per
butterfly, block by block in the residue order given under Pruning (starting
at residue 0 when the symbol is not pruned), and the writes follow a fixed
pipeline latency later. A pass starts
only when every write of the pass before has completed and B is known. The
complex multiply takes three stages, and RAM outputs are registered before any
arithmetic. A symbol keeps the engine for one pass per digit (six passes in
modes 1 and 2 and seven in mode 3 of the large build, four, five and five in
the small build), each of N clocks plus the pipeline drain (fewer in the
pruned passes), and the readout then takes one clock per carrier sent with no
backpressure. A job takes 2 M clocks per pass plus its input and output
transfers. The measured figures are in the verification section.

Resets and enable
-----------------

zk_fft owns no register or table, so ``i_rst_n`` and ``i_dp_rst_n`` have the
same effect: either one, while low, returns the buffers to their initial roles
(buffer 0 collecting, the others free), drops any window, job or readout in
flight, and holds ``o_fd_valid``, ``o_prof_valid`` and
``o_job_ready`` low. Buffer contents are not cleared. The first window accepted
after a reset is the first one whose ``symbol_start`` arrives after both resets
are high.

``o_busy`` is high while a pass, a job transfer or a readout is active. Every
register group has its own enable, which is low while the group has nothing
to do. With no window open, no job and no readout, no flop group and no buffer
is enabled, whether samples arrive outside a window or ``i_enable`` is low.

Verification
------------

The ``zk_fft`` bench (large build) and the ``zk_fft_small`` bench (small
build) in ``dv/tb`` drive OFDM-like windows (random QPSK and 16QAM levels on
the active carriers, 11 dB below full scale, some windows 6 and 20 dB lower)
and IFFT jobs of complex Gaussian points at three levels. Every output value
and exponent is compared for equality with the bit-true model
(``dv/model/zkmodel/bittrue/fft.py``), and the SQNR of every symbol and job is
measured against a double-precision NumPy FFT of the same integer inputs. The
SQNR of a pruned symbol must also not fall more than 0.5 dB below that of
the unpruned bit-true transform on the same carriers. The benches also check the carrier
order and range, the tags, the window move, the job's last flag, random
backpressure on both outputs, an overrun provoked by stalling the output (the
dropped window is the newly completed one), both resets in the middle of a
window, of a transform and of a readout with a window starting in the first
cycle after the reset, ``i_enable`` dropped in the middle of a window, mode
switches between windows, narrow jobs, and pruning switched on and off from
window to window with ``i_prune`` and ``i_prune_margin`` changed at random
after each window's first sample.

``formal/fft/order.sby`` checks the pass order of ``zk_fft_order`` with
SymbiYosys, bounded at depth 36, which holds every pass of a 16-point and of a
32-point transform. For every pass, first kept bin and even W it shows that
each address, kept flag and last flag equals the rule under Pruning worked out
with plain integer arithmetic, that no address is visited twice in a pass, and
that an unpruned pass visits every address. Larger sizes are covered by the
benches only.

=================  =============================================================
test               what it adds
=================  =============================================================
busy               unpruned symbols of every mode, busy clocks against 20%
busy_pruned        pruned symbols (g = 32) of every mode, busy clocks against 20%
job                unpruned symbols, each followed by an N/4 job, against 25%
job_narrow         pruned symbols (g = 32), each followed by a narrow job, against 25%
small_job_busy     the same on the small build (g = 32, jobs of N/4)
job_late           unpruned symbols, each window ending 0 or 1 clock after an N/4 job
                   was allocated, output latency against 25%
job_late_narrow    the same with pruned symbols (g = 32) and narrow jobs
small_job_late     the same on the small build (g = 32, jobs of N/4)
prune              pruned symbols (g = 37) under backpressure
prune_narrowest    pruned symbols of every mode with g = 0
prune_widest       pruned symbols of every mode with g = 63
prune_switch       pruning on every other window, settings scrambled within windows
prune_dp_reset     ``i_dp_rst_n`` during a pruned pass of a mode-1 symbol
prune_rst_reset    ``i_rst_n`` during the pruned pass of a mode-2 symbol
idle, small_idle   after traffic, 6,000 clocks of no input, of samples outside a
                   window, and of window starts and job requests with
                   ``i_enable`` low, with every flop-group and RAM enable low
=================  =============================================================

Busy clocks are counted while ``o_busy`` is high, from the engine start of a
symbol to the end of its readout, with the outputs always ready. In the job
tests each job is offered at one point per clock after the readout of a
symbol has ended, as zk_chest offers it, and its own busy run (input, passes
and result) is added to the symbol's. The limits are 20% of a GI 1/32 symbol
for a symbol and 25% for a symbol and its job. In partial reception the job
is the narrow one.

=========  ===============  ===============  ===============  ===============  ================
size       busy per         busy per         symbol and       pruned symbol    limit
           symbol           pruned symbol    N/4 job          and narrow job   (20% / 25%)
=========  ===============  ===============  ===============  ===============  ================
2,048      13,786           10,177           19,989           10,726           20,275 / 25,344
4,096      27,478           21,973           39,825           23,301           40,550 / 50,688
8,192      63,069           46,524           91,811           49,132           81,101 / 101,376
256        --               1,259            --               1,808            20,275 / 25,344
512        --               2,918            --               4,246            40,550 / 50,688
1,024      --               5,694            --               8,302            81,101 / 101,376
=========  ===============  ===============  ===============  ===============  ================

The large-build figures come from the busy, busy_pruned, job and job_narrow
tests of ``zk_fft``, and the small-build figures from small_busy and
small_job_busy of ``zk_fft_small``, where every symbol is pruned and the N/4
job has the narrow size. Run them with
``python3 dv/run_tests.py zk_fft zk_fft_small``.

The same tests count the buffer accesses of each symbol (every read and write
of the engine and the readout, without the collection of the next window).
The engine's flop groups are enabled only during its passes, so their enabled
cycles follow the busy clocks. The bench does not weight enables by the number
of flops they gate.

=========  ===================  ===================
size       accesses per         accesses per
           symbol               pruned symbol
=========  ===================  ===================
2,048      25,981               18,120
4,096      51,961               39,664
8,192      120,305              84,640
256        --                   2,136
512        --                   5,168
1,024      --                   10,208
=========  ===================  ===================

=========  ====================  ====================  ====================
size       lowest SQNR (dB),     lowest SQNR (dB),     lowest job SQNR
           whole band            pruned range          (dB)
=========  ====================  ====================  ====================
2,048      66.2 (33 symbols)     62.2 (18 symbols)     65.4 (N/4, 512)
4,096      66.4 (17 symbols)     62.2 (14 symbols)     64.5 (N/4, 1,024)
8,192      67.0 (13 symbols)     60.6 (10 symbols)     62.8 (N/4, 2,048)
256        --                    67.0 (13 symbols)     67.9 (narrow, 64), 68.6
512        --                    67.1 (18 symbols)     66.2 (narrow, 128), 67.6
1,024      --                    65.3 (14 symbols)     67.2 (narrow, 256), 66.5
=========  ====================  ====================  ====================

The SQNR figures are the lowest over every test of both benches. A job row
lists the large build's job of that size first and then the small build's.
The rounding error of the engine is largest around DC, where the pruned range
lies, so the range has a lower SQNR than the whole band with or without
pruning. Pruning itself cost no SQNR in any symbol of the benches: the pruned
SQNR was never below that of the unpruned transform on the same carriers.

Every test also counts the clocks from the last sample of each window to the
clock that raises ``o_fd_valid`` for its first carrier, and fails a count
above 20% of a GI 1/32 symbol, or 25% when the window ended after a job was
allocated. A window that ends before the symbol ahead of it has left, as in
the overrun tests, is reported and not checked. The least and most counts are
given in doc/interface.rst (Parameter forcing and commit), because firmware
places a ``FRAME_EN`` commit with them.
