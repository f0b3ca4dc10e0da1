Pilots (zk_pilot)
=================

zk_pilot sits between zk_fft and zk_chest. It takes the active carriers of
every symbol, removes the phase ramp of window moves, stores the symbol, and
measures it against the symbol before: the integer carrier offset, the SP
phase, the common phase drift and the phase slope across the band. It then
reads the symbol back, removes the accumulated common phase error (CPE) and
the pilot modulation, tags every carrier and sends it to zk_chest. TMCC and AC
carriers are copied to zk_tmcc on a second stream.

.. code-block:: text

    o_fd (zk_fft) -> ramp derotation -> symbol bank n ----------> CPE derotation -> pilot sign -> tag -> o_fd (zk_chest)
                                          |                                                 \
                         symbol bank n-1 -+-> products -> offset metric, drift, slope         +-> o_tm (zk_tmcc)
                                               power at SP candidates -> decisions -> zk_sync

A symbol passes in two phases. In the input phase the carriers are accepted at
one per clock, derotated and written to one of two symbol banks, while the
other bank, which holds the previous symbol, is read at the same address. In
the output phase the bank is read back as zk_chest takes carriers, one step in
eight clocks, and the input is held off (``o_fd_ready`` low). The input phase
takes about K clocks and the output phase about 8K, well within the 81 clocks
per cell of the budget, and a symbol leaves before the next one is accepted.

The modules are in ``rtl/pilot``, and sines and cosines come from
``zk_fft_twiddle``.

=====================  ==============================================================
module                 contents
=====================  ==============================================================
``zk_pilot``           top, phase sequencing, first carrier and symbol geometry
``zk_pilot_ramp``      window offset M, ramp phase, SP slot of each input carrier
``zk_pilot_walk``      carrier classification from the position and reference tables
``zk_pilot_kind``      segment layouts, U, F, E and V flags, output kind and
                       tag
``zk_pilot_tables``    table RAMs and table bus
``zk_pilot_in``        input pipeline, symbol products and accumulators
``zk_pilot_bank``      the two symbol banks
``zk_pilot_decide``    offset and SP decisions, locks, symbol index, epoch and
                       parameter copy
``zk_pilot_estimate``  CORDIC runs, CPE, CFO and SFO reports
``zk_pilot_cordic``    vectoring CORDIC
``zk_pilot_out``       output pipeline
``zk_pilot_fifo``      output FIFOs
``zk_pilot_pkg``       constants, types and table addressing
=====================  ==============================================================

Ports
-----

=========================  ====  ===========================  =====================================================
port                       dir   type / width                 meaning
=========================  ====  ===========================  =====================================================
``i_clk``                  in    1                            clock
``i_rst_n``                in    1                            reset of everything, synchronous, active low
``i_dp_rst_n``             in    1                            datapath reset, synchronous, active low
``i_gi_lock``              in    1                            ``STATUS.GI_LOCK`` (zk_sync), see `Loss of GI lock`_
``i_mode``                 in    ``zk_mode_e``                mode, sampled when a symbol's first carrier is accepted
``i_param_sets``           in    ``zk_param_set_t [2]``       published parameter sets, indexed by the epoch's low bit
``i_epoch``                in    ``zk_epoch_t``               newest published epoch
``i_frame_valid``          in    1                            frame timing known (zk_tmcc lock or forced timing)
``i_frame_load``           in    1                            pulse, the symbol of sequence number ``i_frame_seq`` has index ``i_frame_symbol``
``i_frame_force``          in    1                            pulse, the next symbol started gets index ``i_frame_symbol``
``i_frame_seq``            in    8                            sequence number of the symbol named by a load
``i_frame_symbol``         in    8                            symbol index, 0 to 203
``i_hyst_offset``          in    4                            ``LOCK_HYSTERESIS[7:4]``
``i_hyst_sp``              in    4                            ``LOCK_HYSTERESIS[11:8]``
``i_fd_valid``             in    1                            carrier stream from zk_fft
``o_fd_ready``             out   1
``i_fd_data``              in    ``zk_cplx_t``
``i_fd_tag``               in    ``zk_tag_t``                 carrier, symbol start and impulse are used
``i_fd_exp``               in    8, signed                    block exponent, taken from the first carrier
``i_fd_move``              in    13, signed                   window move, taken from the first carrier
``o_fd_valid``             out   1                            carrier stream to zk_chest
``i_fd_ready``             in    1
``o_fd_data``              out   ``zk_cplx_t``
``o_fd_tag``               out   ``zk_tag_t``
``o_fd_exp``               out   8, signed                    block exponent of the symbol, unchanged
``o_tm_valid``             out   1                            TMCC and AC stream to zk_tmcc
``i_tm_ready``             in    1
``o_tm_item``              out   ``zk_pilot_tm_t``
``o_offset_valid``         out   1                            pulse, integer offset report to zk_sync
``o_offset``               out   7, signed                    offset of the signal in carriers
``o_cfo_valid``            out   1                            pulse, residual CFO estimate to zk_sync
``o_cfo``                  out   16, signed                   correction to add to the NCO word, 2^-24 cycles per sample
``o_sfo_valid``            out   1                            pulse, residual SFO estimate to zk_sync
``o_sfo``                  out   24, signed                   correction to add to the ratio word, 2^-32
``o_offset_lock``          out   1                            ``STATUS.OFFSET_LOCK``
``o_sp_lock``              out   1                            ``STATUS.SP_LOCK``
``o_busy``                 out   1                            a symbol is in the unit
``i_tbus_req``             in    ``zk_tbus_req_t``            table bus
``o_tbus_rsp``             out   ``zk_tbus_rsp_t``
=========================  ====  ===========================  =====================================================

Every output is driven from a flop.

Carrier geometry
----------------

Let mu be 0, 1 or 2 for modes 1, 2 and 3, S = 108 x 2^mu the carriers per
segment and K = 13 S + 1. n = ``FFT_LOG2_MIN`` + mu is log2 of the FFT size N
of the build. Carrier c (0 to K-1) has the signed bin f = c - 13 S / 2.

Segment positions p = 0 to 12 run from the lowest frequency, and position p
holds carriers p S to p S + S - 1. Segment numbers follow the standard, with
segment 0 in the center and the others alternating outward:

==========  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===
position p  0    1    2    3    4    5    6    7    8    9    10   11   12
segment s   11   9    7    5    3    1    0    2    4    6    8    10   12
==========  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===

Carrier c = p S + k has in-segment index k. The upper band-edge pilot
c = 13 S is a CP and belongs to segment 12 for its tag.

A symbol arrives as carriers c0 to c1 in increasing order, one per transfer.
c0 is the ``carrier`` of the transfer with ``symbol_start`` and c1 is K - 1
when c0 = 0 and 13 S - 1 - c0 otherwise (doc/fft.rst). A transfer with
``symbol_start`` that arrives before c1 ends the symbol early. Its carriers
are discarded and the new symbol starts. The new symbol has no usable
predecessor, although the other bank still holds the last complete symbol,
so it measures nothing and keeps the CPE (see `CPE and estimates`_). Note that the window move of the
abandoned symbol has already been added to M, and that its products stay in
the offset accumulators when it fell inside a group of four.

Segment layout and layer
~~~~~~~~~~~~~~~~~~~~~~~~

The parameter copy of the unit (see `Frame timing and epoch`_) gives each
segment a layer. With a, b and c the ``segments`` fields of layers A, B and C
(15 counts as 0), segment s belongs to A when s < a, to B when s < a + b, to C
when s < a + b + c, and to no layer otherwise. A segment of a layer whose
modulation is DQPSK has the differential layout, one whose modulation is
QPSK, 16QAM or 64QAM the coherent layout, and any other segment (no layer, or
an unused modulation code) has an unknown layout.

Carrier kind
~~~~~~~~~~~~

Tcoh(s, k) and Tdif(s, k) are the 2-bit codes of ``TABLE_PILOT_POS`` for the
coherent and differential layouts (0 none, 1 TMCC, 2 AC, 3 CP). The kind in
the output tag of carrier c of a symbol with index i is, in order of
precedence:

#. CP for c = 13 S.
#. NULL when the segment's layout is unknown.
#. TMCC, AC or CP when the table code of the segment's layout is 1, 2 or 3.
#. SP when the layout is coherent and k mod 12 = 3 (i mod 4).
#. data otherwise.

``segment`` is s, ``layer`` the segment's layer (``LAYER_NULL`` for no
layer), and for c = 13 S both are those of segment 12. The union flag U(c) is
1 when Tcoh(s, k) or Tdif(s, k) is nonzero or c = 13 S, and 0 outside the band.
The fixed flag F(c) is 1 when both Tcoh(s, k) and Tdif(s, k) are nonzero or
c = 13 S, so these positions carry a pilot whatever the layout.
The estimation flag E(c) is 1 for c = 13 S, for Tcoh(s, k) != 0 or
Tdif(s, k) != 0 in a segment of the coherent or differential layout
respectively, and F(c) in a segment of unknown layout. The union would
also take data carriers, and QPSK data products of +j or -j then bias the
drift through the sign decision below.

Tables
------

Both tables are read by the datapath through the input and output phases and
are in use whenever ``i_dp_rst_n`` is high. A write then completes with
``err`` and changes nothing. Reads are served at any time in cycles in which
the datapath does not read the same RAM. Writes are served while
``i_dp_rst_n`` is low. Bits above an entry's format are ignored and read as 0.

TABLE_PILOT_POS
~~~~~~~~~~~~~~~

The index is 4096 mu + 2048 d + 128 s + e (interface.rst), with d = 1 for the
differential layout. Entry e of segment s holds the codes of in-segment
carriers 16 e to 16 e + 15:

=========  =================================================
bits       contents
=========  =================================================
2 j + 1:   code of carrier k = 16 e + j (j = 0 to 15): 0 none,
2 j        1 TMCC, 2 AC (AC1 or AC2), 3 CP
=========  =================================================

A mode has W = 7, 14 or 27 entries per segment (S / 16 rounded up). Codes of
carriers k >= S in the last entry are ignored. An index with mu = 3, s > 12
or e >= W is outside the table and is answered with ``err``. The continual
pilot of a differential segment (k = 0) is in the table as code 3.

The entries are kept in two RAMs of 624 words by 32 bits, one per layout,
at address B(mu) + W s + e with B = 0, 91 and 273.

TABLE_PILOT_REF
~~~~~~~~~~~~~~~

The index is 8192 mu + c, and bit 0 of the entry is the reference bit Wi of
band carrier c. Every index below 24,576 is in the table. Thirty-two entries
share a word of a 768 x 32 RAM (address 256 mu + c[12:5], bit c[4:0]), so a
write takes one read and one write of the RAM.

Input phase
-----------

Window-move derotation
~~~~~~~~~~~~~~~~~~~~~~

The unit keeps the accumulated window offset M (n bits, 0 after either
reset). When the first carrier of a symbol is accepted, M becomes
(M + ``i_fd_move``) mod N, and this value applies to the whole symbol. A
positive move means the window starts later, which turns carrier f by
exp(j 2 pi f m / N). Carrier c is multiplied by the twiddle
W(u) = 16384 exp(-j 2 pi u / 8192) of doc/fft.rst with

.. code-block:: text

    r(c0)   = (f(c0) * M) mod N
    r(c+1)  = (r(c) + M) mod N
    u(c)    = r(c) * 2^(13-n)

and, for an input value z,

.. code-block:: text

    v.re = z.re * w.re - z.im * w.im
    v.im = z.re * w.im + z.im * w.re
    y.re = sat16((v.re + 2^13) >> 14)
    y.im = sat16((v.im + 2^13) >> 14)

where >> is an arithmetic shift and sat16 clamps to -32768 to 32767. With
M = 0 the value is unchanged. y is written to the symbol bank at address
c - c0. The block exponent is ignored by every estimate, because each compares
values within one symbol or angles only.

Symbol products
~~~~~~~~~~~~~~~

The previous symbol is usable when it was received completely, with the same
mode and c0, and no reset came between. For such a symbol x(c) is its stored
value and, exactly,

.. code-block:: text

    p.re = y.re * x.re + y.im * x.im
    p.im = y.im * x.re - y.re * x.im
    q    = p >> 16                      (each part, arithmetic shift)
    m(c) = |q.re| - |q.im|
    b(c) = min(|q.re|, |q.im|)          q.re and q.im both negative or both not
    b(c) = -min(|q.re|, |q.im|)         otherwise

On a pilot of fixed position (CP, TMCC, AC) q is the channel power turned by
a phase common to all carriers, with a sign flip where a DBPSK bit is 1. The
common turn is the CPE drift plus d G / N cycles for a signal d carriers off
its nominal position (G the guard length, N the FFT size), because the
symbol period is N + G samples. For a product of magnitude r and angle psi,

.. code-block:: text

    m = r (|cos psi| - |sin psi|)
    b = r min(|cos psi|, |sin psi|) sgn(sin 2 psi)

so the pair follows the real and imaginary parts of q^2 / r and does not
change with the DBPSK sign. On data carriers both average 0.

The drift and slope below take q as close to real on the pilots, which holds
once zk_sync has removed the integer offset and the turn is the CPE drift
alone, and ``o_cfo`` and ``o_sfo`` are sent only with the offset lock. The
CPE also sums drifts from before the offset was removed, but that leaves a
constant phase in the output, which is part of the channel for zk_chest and
cancels in the symbol products of zk_tmcc. The SP power is taken from y alone
and the SP search starts with the offset lock, so only the offset search
must work at any turn.

Offset metric
~~~~~~~~~~~~~

For every candidate d from -32 to 32 the unit sums

.. code-block:: text

    w(c) = 4 when F(c) = 1, 1 when U(c) = 1 and F(c) = 0, 0 otherwise
    A(d) = sum over received c of w(c - d) m(c)
    B(d) = sum over received c of w(c - d) b(c)

in 32-bit accumulators over four symbols with a valid measurement (see
`Decisions`_). The accumulators are cleared at the start of the first symbol
of each group of four, and symbols without a valid measurement add nothing.
Four symbols at full scale fill less than a tenth of the accumulators' range.
A signal received d carriers above its nominal position puts its pilots on
c + d, so the score

.. code-block:: text

    R(d) = 2 |A(d)| + 3 |B(d)|

peaks at the offset. A pilot of magnitude r, weight w and a turn psi between 0
and an eighth of a cycle adds w r (2 cos psi + sin psi) to R, and the pattern
repeats mirrored in every eighth of a cycle, so a pilot adds between 2 w r
and 2.24 w r at any turn. The search therefore needs neither the guard
interval nor an estimate of the turn. The decision d*, taken at the fourth
valid symbol of a group, is the smallest d with the largest R(d).

The fixed pilots of a coherent segment are the positions with F = 1, 3 of
the 12 union positions per segment in mode 1. Without the weight, the data
products on the other positions bring the sum of a wrong candidate close to
that of the offset when the range is one segment and a margin. Four symbols
are needed because a pruned range can hold as few as three fixed pilots per
segment.

Drift and slope
~~~~~~~~~~~~~~~

For every received c with E(c) = 1, with sigma = -1 when q.re < 0 and +1
otherwise, sigma q is added to L (for f < 0) or to H (for f >= 0). Both are
complex 32-bit accumulators, and D = L + H. The angles a = ang(D),
aL = ang(L) and aH = ang(H) come from the CORDIC below. The drift is
Delta = a and the slope is sl = (aH - aL) mod 2^16, both read as signed
16-bit values in units of 2^-16 cycles.

SP power
~~~~~~~~

P(j) counts only the positions that can carry an SP. The SP flag V(c) is 1
when c < 13 S and, by the layout of segment s in the parameter copy that
applies to the input phase, Tcoh(s, k) = 0 in a coherent segment or
Tcoh(s, k) = Tdif(s, k) = 0 in a segment of unknown layout. It is 0 in a
differential segment. For every received c with V(c) = 1 and c mod 12 = 3 j
(j = 0 to 3), (y.re^2 + y.im^2) >> 12 is added to the 32-bit unsigned
accumulator P(j), and the 9-bit count N(j) rises by one. A flag of the
symbol is set when such a position lies in a segment of unknown layout.

SPs carry 16/9 of the mean data power. A fixed pilot carries as much, and
without the flag the CP at k = 0 of every differential segment would add to
P(0) in every symbol, as would the TMCC and AC carriers of that layout on
c mod 3 = 0 to their candidates. With twelve differential segments this
outweighs the SPs of the one coherent segment beside them.

The candidates hold different numbers of positions (93 against 104 to 106 on
the whole band in mode 1 with every layout unknown), so each power is
compared per position. Q(j) is P(j) times the counts N of the three other
candidates, formed exactly, and j* is the smallest j with the largest Q(j).
With Q1 the largest Q, Q2 the largest of the other three and Q4 the
smallest, the symbol has an SP decision when

.. code-block:: text

    Q1 > Q2                                       flag clear
    Q1 + 4 Q4 > 5 Q2  and  Q1 > Q2 + (Q2 >> 5)    flag set

The margin applies while a segment of unknown layout is counted, because such
a segment may be differential and then adds data carriers from which no SP
stands out. Q1 must then lead Q2 by four times the spread Q2 - Q4 of the other
three, which follows the noise of the powers, and by 1/32 of Q2, which keeps
the rounding noise of a clean signal from deciding. One coherent segment
beside twelve differential ones raises its candidate by 5 to 7% on a clean
signal, so it decides in every symbol, while the powers of a signal without
SPs seldom lead by the margin at any C/N (doc/model.rst, SP search with the
layouts unknown). With every layout known, every counted position is in a
coherent segment and carries an SP in one of the four symbols, so the
largest power decides.

CORDIC
~~~~~~

ang(v) is computed by a vectoring CORDIC on 36-bit signed x and y with a
16-bit angle z (2^16 is one cycle). Start with x = v.re, y = v.im, z = 0, or
x = -v.re, y = -v.im, z = 32768 when v.re < 0. Then for i = 0 to 15:

.. code-block:: text

    y >= 0:  x, y, z = x + (y >> i), y - (x >> i), z + t(i)
    y <  0:  x, y, z = x - (y >> i), y + (x >> i), z - t(i)

with arithmetic shifts, z modulo 2^16, and t(i) = 8192, 4836, 2555, 1297,
651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1, 0. The result is z.

Decisions
---------

The decisions of a symbol are taken after its last carrier has been through
the input pipeline. The measurement of the symbol is valid when the previous
symbol was usable, neither symbol has the impulse flag, and the settling count
(below) is 0.

The offset scan takes one candidate per clock. A candidate's A and B are
fetched into registers, R is formed in the next clock and compared in the
clock after, so the scan takes 67 clocks. The SP candidates enter a
four-stage product pipeline one per clock in the first clocks of the scan,
and Q1, Q2 and Q4 are kept as they come, so the SP decision is ready within
the first ten clocks of the scan. ``o_cfo`` and ``o_sfo`` are formed as soon as the
three CORDIC runs are done. When both the scan and the CORDIC runs are done,
the locks, the symbol index, the CPE and the reports are updated in one clock.

Integer offset
~~~~~~~~~~~~~~

The offset lock starts low. A hysteresis count h is ``i_hyst_offset``, with
0 acting as 1. At every decision:

* Unlocked, d* = 0: the agreement count rises, and at 2 the lock is set.
* Unlocked, d* != 0: ``o_offset`` = d* with ``o_offset_valid`` for one cycle,
  the agreement count is cleared and the settling count is set to 3.
* Locked, d* = 0: the failure count is cleared.
* Locked, d* != 0: the failure count rises, and at h the lock is cleared with
  both counts.

The settling count falls by one after every symbol on which it is nonzero,
so the three symbols after a report, which may have been taken before zk_sync
applied it, measure nothing.

SP phase
~~~~~~~~

The SP lock starts low, and h is ``i_hyst_sp`` with 0 acting as 1. The SP
search is the stage after the offset, so while the offset lock (after this
symbol's offset decision) is low, the SP lock, both counts and the previous
decision are cleared. Otherwise the symbol index i of the symbol (next
section) is fixed first, and for a symbol without the impulse flag:

* Unlocked, with an SP decision: when the previous decision exists and
  j* = (previous j* + 1) mod 4, the agreement count rises, and at 2 the lock
  is set. Otherwise the count is cleared. j* is kept as the previous decision.
* Unlocked, without a decision: the agreement count is cleared and the
  previous decision is forgotten.
* Locked: when j* != i mod 4 the failure count rises, and at h the lock is
  cleared with both counts. When j* = i mod 4 with a decision, the failure
  count is cleared, and without one it is kept.

A false lock therefore falls. Once the layouts show that no segment is
coherent, every Q(j) is 0 and j* = 0, which raises the failure count in
three symbols of four and never clears it. The previous decision is also
forgotten when the previous symbol is not usable.

Loss of GI lock
~~~~~~~~~~~~~~~

zk_sync clears its frequency integrator when it loses the GI lock, which
drops the integer offset it applied. In every cycle in which ``i_gi_lock`` is
low the unit therefore clears the offset lock, the SP lock, their agreement
and failure counts, the settling count, the measurement group and the previous
SP decision, drops the offset report of that cycle, and marks the stored
symbol as not usable. The next symbol then has no usable predecessor, and both
searches start as after a reset. The sequence number, the symbol index, the
frame count, the epoch, the window offset M and the parameter copy are kept.
No symbol arrives while zk_sync is unlocked, because zk_fft runs only with
the GI lock.

Frame timing and epoch
~~~~~~~~~~~~~~~~~~~~~~

Every symbol gets an 8-bit sequence number, which counts the symbols that
reached their decisions, from 0 after either reset. The index i of a symbol is, first match:

#. ``i_frame_symbol`` of an ``i_frame_force`` pulse that came in or after
   the clock in which the previous symbol started and before the clock in
   which this symbol started (the last such pulse). A symbol starts in the
   clock after its first carrier is taken, or later when it ends a symbol
   early. doc/interface.rst (Parameter forcing and commit) gives the symbol
   that a commit names.
#. With ``i_frame_valid`` high and an ``i_frame_load`` pulse received since
   the previous decision (the last one), Y + ((sq - X) mod 256) reduced
   modulo 204, where X and Y are the load's sequence number and index and sq
   is this symbol's sequence number.
#. (i' + 1) mod 204, where i' is the previous symbol's index (0 after reset,
   so the first symbol is 1).
#. When ``i_frame_valid`` is low, the SP lock is low after this symbol's
   decision and the symbol has an SP decision, rule 3 or 1 gives i3 and
   i = i3 - (i3 mod 4) + j*, so the low two bits follow the SP power.

``frame_start`` is set on the first carrier when ``i_frame_valid`` is high and
i = 0. When that happens, or whenever ``i_frame_valid`` is low, the unit
loads its epoch from ``i_epoch`` and its parameter copy from
``i_param_sets[i_epoch[0]]``. The copy applies to the output of this symbol
and to the input phase of the next. Every carrier of a symbol carries the same
``symbol``, ``epoch``, ``impulse`` and ``valid`` (always 1). ``frame`` starts
at 0 after a reset or DP reset and is incremented at every symbol that sets
``frame_start``, so that symbol and the rest of its frame carry the new value.

CPE and estimates
~~~~~~~~~~~~~~~~~

The CPE theta (16 bits, modulo 2^16) is theta' + Delta after a valid
measurement and theta' after any other, where theta' is the CPE of the last
complete symbol. It is 0 instead for a symbol that restarts the CPE, which is

* the first symbol after either reset,
* the first symbol after a loss of GI lock (see `Loss of GI lock`_), and
* a symbol whose mode differs from that of the last complete symbol.

A symbol with a new c0 (pruning starts or ends at a switch of partial
reception) or one after an abandoned symbol has no usable predecessor, but it
keeps theta'. zk_chest interpolates pilots across such a symbol while the
layers decode, and a CPE of 0 would turn it and every later symbol against
the symbols before. Its drift is not measured and never added later, so the
output phase moves once by the drift of one symbol, and elsewhere only by the
error of the estimate.

After a valid measurement, and only while the offset lock is high (checked
after this symbol's offset decision), the unit sends

.. code-block:: text

    o_cfo = (Delta * 256 + 2^(n-1)) >> n
    o_sfo = sat24(-(sl * 2^G))      G = 6 - mu (c0 = 0) or 10 - mu (c0 > 0)

each with a one-cycle valid. ``o_cfo`` is the drift over one symbol spread over
N samples, so the guard interval is left out and the loop gain is up to 25%
high. ``o_sfo`` scales the slope by the distance of the centroids of the two
half bands (about 6.5 S carriers for the whole band and S / 2 for a pruned
range), again without the guard interval. A positive slope means the window
drifts late, which a smaller ratio word corrects. The reports keep no state
from symbol to symbol. A symbol without a valid measurement sends none, and
the first report after a change of c0 uses the G of the new range.

Output phase
------------

The output phase reads the bank of the symbol from c0 to c1. Each carrier is
turned back by the CPE and the pilot sign is removed:

.. code-block:: text

    u    = ((theta + 4) >> 3) mod 8192
    v    = y * W(u)             (as in the input phase)
    o    = sat16((v + 2^13) >> 14)
    data = sat16(-o)  when the kind is SP, CP, TMCC or AC and Wi(c) = 1
    data = o          otherwise

So SP and CP carry the channel times 4/3, and TMCC and AC carry the channel
times 4/3 (1 - 2 (B'i xor Wi)), which is the channel times 4/3 in symbol 0 of
a frame. ``o_fd_exp`` is the block exponent of the symbol. Carrier and
impulse are passed on from the input tag.

TMCC stream
~~~~~~~~~~~

A carrier whose segment has a known layout and a table code of 1 or 2 in it,
or whose segment has an unknown layout and a code of 1 or 2 in either layout,
is also sent on ``o_tm`` with the same value, in carrier order. After the last carrier of the symbol one closing item
is sent. ``zk_pilot_tm_t`` holds:

===============  =====  ==========================================================
field            bits   meaning
===============  =====  ==========================================================
``value``        32     ``zk_cplx_t``, the carrier value as sent to zk_chest
``carrier``      13     band carrier c
``segment``      4      segment number s
``code_coh``     2      Tcoh(s, k), 0 when the layout is known to be differential
``code_dif``     2      Tdif(s, k), 0 when the layout is known to be coherent
``symbol``       8      symbol index i
``seq``          8      sequence number of the symbol
``impulse``      1      impulse flag of the symbol
``last``         1      closing item of the symbol, every other field but symbol, seq
                        and impulse 0
===============  =====  ==========================================================

zk_tmcc detects DBPSK from consecutive symbols of the same carrier. The CPE
removal keeps their phases aligned, so the product of two consecutive values
is real up to noise.

Flow control and resets
-----------------------

``o_fd_ready`` is high while the unit waits for the first carrier of a
symbol and in the input phase. A transfer without ``symbol_start`` that
arrives while no symbol is open is discarded. Both outputs leave through
16-entry FIFOs, and the output phase reads a carrier only when both FIFOs
have room for everything in flight, so backpressure on either output stalls
the phase and never drops an item. ``o_fd_valid`` and ``o_tm_valid`` never
depend on the ready inputs of the same cycle.

``i_rst_n`` resets everything, including the table bus logic. ``i_dp_rst_n``
resets every other flop that holds control state: the phase, the banks'
validity, M, theta, the locks, counts, the sequence number, the symbol index,
the epoch and parameter copy and the FIFOs. While it is low no transfer is
accepted or presented and no estimate is sent, and table requests are served
as described above. Bank and table contents are kept.

Verification
------------

The ``zk_pilot`` bench (large build) and the ``zk_pilot_small`` bench (small
build) drive symbols built by ``dv/tb/zk_pilot/gen.py``, which holds its own
bit-true model of this chapter. Symbols carry the pilot structure of the
model's position and reference tables, loaded over the table bus in this
chapter's formats, with QPSK data, a common phase that steps from symbol to
symbol, an integer carrier offset with the turn of d G / N cycles per symbol
that it brings (G / N is 1/8 unless a test names another), window moves and
noise at a C/N of 31 dB unless a test names another C/N or none. Input valid
and both output readies are random. Every output carrier value and tag,
every TMCC item, every offset, CFO and SFO report and the two locks at every
symbol are compared for equality with the model. The generator also checks
the model against the applied impairments: each offset report must equal the
applied offset (which is then removed two symbols later, as zk_sync would),
and each measured drift must be within 160 units of 2^-16 cycles (0.015 rad)
of the applied step on the whole band, and within 500 on a pruned range
(2,000 and 4,000 at a C/N of 13 dB). The SP tests check the locks against
their bounds in ``gen.py`` (SP lock within two symbols of the offset lock and
held, or never), and the clean ones also that every symbol's SP decision
exists and equals the transmitted SP phase.
In the tests with a phase check, the mean of the SP and CP carriers of each
output symbol must also turn by no more than max(s, T) + 330 units from one
symbol to the next, where s is the applied step, T the drift tolerance and 330
covers the noise of the check and the rounding of theta. The step is s - Delta
after a valid measurement and s where theta is kept.
The table tests read entries back, access indices outside the tables and
write while the datapath runs (refused, contents unchanged).

========================  ====================================================
test                      contents
========================  ====================================================
mode1_coherent            13 coherent segments, forced frame timing from
                          symbol 200, two window moves
mode1_mixed               one differential and twelve 64QAM segments
mode1_unknown             no parameter set, both layouts sent on ``o_tm``
mode1_offset_p6           offset +6 carriers at GI 1/16 found, removed, then
                          locked
mode1_offset_m20          offset -20 carriers at GI 1/32 found, removed, then
                          locked
mode1_offset_p30          offset +30 carriers at GI 1/16, near the top of the
                          -32 to +32 search, found, removed, then locked
mode1_offsets_gi4         every offset from -32 to +32 at GI 1/4, each after a
                          loss of GI lock and over the five symbols up to its
                          first decision, which must equal the offset
mode1_offsets_gi8         the same at GI 1/8
mode1_offsets_gi16        the same at GI 1/16
mode1_offsets_gi32        the same at GI 1/32
mode2_offsets_gi8         the same for eight offsets in mode 2 at GI 1/8
mode3_offsets_gi16        six offsets in mode 3 at GI 1/16
mode3_offsets_gi32        six offsets in mode 3 at GI 1/32
mode1_pruned              pruned range with a 20-carrier margin
mode1_range_switch        c0 moved to a pruned range with a 20-carrier margin
                          at symbol 8 and back to the whole band at symbol
                          15, a CPE step of 0.06 rad, phase check
mode1_abandon_phase       an abandoned symbol after eight measured symbols,
                          a CPE step of 0.06 rad, phase check
mode1_impulse             impulse flag on one symbol
mode2_mixed               mode 2, three differential segments
mode3_coherent            mode 3, whole band
mode1_backpressure        output readies at 30%
mode1_dp_reset            ``i_dp_rst_n`` in the middle of a symbol's input
mode1_dp_reset_traffic    ``i_dp_rst_n`` while a symbol's cells flow, as soon
                          as the outputs before it have left, a cell offered
                          through it and in the first cycle after it
mode1_rst_traffic         the same with ``i_rst_n``, tables loaded again
                          before ``i_dp_rst_n`` is released
mode1_gi_loss             ``i_gi_lock`` low for four clocks after symbol 13,
                          both locks cleared and found again
mode1_lock_hysteresis     transmitted index one ahead of the forced one for
                          six symbols, SP lock lost through its hysteresis
                          with the offset lock held and found again, then an
                          offset of +3 at GI 1/4 that drops the offset lock
                          through its hysteresis until it is reported and
                          removed
mode1_abandon             the first half of a symbol cut short by the next
                          ``symbol_start``
mode1_three_layers        three layers, B with the segment count 15 (no
                          segments), so C follows A
mode1_frame_load          two ``i_frame_load`` pulses while running, whose sums
                          Y + ((sq - X) mod 256) are 408 and 204, both
                          giving index 0
mode1_write_release       a table write taken in DP reset and waiting for its
                          RAM when ``i_dp_rst_n`` rises, refused and the entry
                          unchanged, then table reads while the datapath reads
                          the same RAMs, some kept waiting for the port
mode1_dqpsk12_qpsk1       twelve DQPSK segments of layer A and one QPSK
                          segment of layer B, SP lock on the second symbol
                          after the offset lock and held
mode1_qpsk1_dqpsk12       layer A QPSK on segment 0 and B DQPSK on the other
                          twelve, the same bound
mode1_unknown_qpsk1       the same signal as ``mode1_dqpsk12_qpsk1`` with no
                          parameter set, the same bound
mode1_unknown_clean       the same without noise at an SP hysteresis of 1,
                          an SP decision equal to the transmitted SP phase in
                          every symbol, the same bound
mode1_dqpsk13_noise       thirteen DQPSK segments, no parameter set, C/N
                          13 dB, no SP lock in 600 symbols
small_mode3_offset_p6     small build, mode 3, offset +6 at GI 1/16, the center
                          segment and a 40-carrier margin
small_mode1_mixed         small build, differential center segment
small_mode1_dqpsk_margin  small build, a QPSK center segment and DQPSK
                          segments in the 63-carrier margin, SP lock on the
                          second symbol after the offset lock
small_mode2_coherent      small build, no margin
small_mode1_offsets_gi4   small build, mode 1, a 63-carrier margin, every
                          offset at GI 1/4 as in ``mode1_offsets_gi4``
small_mode1_offsets_gi8   the same at GI 1/8 with a differential center
                          segment
small_mode1_offsets_gi16  the same at GI 1/16
small_mode1_offsets_gi32  the same at GI 1/32, the center segment alone
small_mode2_offsets_gi4   small build, mode 2, the center segment alone,
                          eight offsets at GI 1/4
small_mode3_offsets_gi8   small build, mode 3, a 40-carrier margin, six offsets
                          at GI 1/8
small_mode1_unknown_qpsk  small build, a QPSK center segment and DQPSK
                          segments in the 63-carrier margin, no parameter
                          set, no noise, SP hysteresis 1, SP decision in
                          every symbol as in ``mode1_unknown_clean``
small_mode1_margin_sp     small build, a DQPSK center segment and QPSK
                          segments in the 32-carrier margin, no parameter
                          set, as ``small_mode1_unknown_qpsk``
small_mode1_dqpsk_noise   small build, DQPSK in the center segment and the
                          63-carrier margin, no parameter set, C/N 13 dB, no
                          SP lock in 600 symbols
========================  ====================================================

Every test passes (``python3 dv/run_tests.py zk_pilot zk_pilot_small``).
The benches do not cover a mode change between symbols, offset hysteresis
counts other than 4, or SP hysteresis counts other than 1 and 4.

Known limits
------------

A force pulse armed for a symbol that is then abandoned is lost.

While a segment of unknown layout is counted, the margin is set by the spread
of only four powers, so a signal without SPs still leads by it now and then,
and a false SP lock is rare but possible until the layouts are known. It
falls through the hysteresis, and after frame lock it raises ``LOCK_LOST``.
Beside one coherent segment of thirteen, the SPs decide only at a high C/N
until the layouts are known, and even at 30 dB some symbols of mode 1 have
no decision, so a hysteresis count of 1 holds that lock only on a cleaner
signal. doc/model.rst (SP search with the layouts unknown) gives the rates.

The offset sweeps run with the benches' noise (0.02 of the data amplitude).
At the C/N of the bit-true QPSK 1/2 crossing and 1 dB below it, ``make
offset-search`` found no wrong lock and no loss of a held offset lock on the
large build in mode 1 and the small build in modes 2 and 3. On the small
build in mode 1, one coherent segment with three fixed pilots per symbol, the
model's search locked on a wrong offset in rare acquisitions and lost a held
offset lock through its hysteresis (doc/model.rst, Offset search at low C/N).

The clock that applies the decisions evaluates the offset lock, then the SP
lock that depends on it, the symbol index with its reduction modulo 204, and
the enable of the epoch and parameter copy, in series. The path meets 390.1
MHz in unit synthesis (doc/synthesis.rst) but has not been laid out. It stays in one clock because
``i_frame_valid`` is sampled in that clock and an ``i_frame_load`` pulse counts
up to the clock before, so taking any of these steps earlier would change the
symbol index or the SP lock when those inputs change during the scan.
