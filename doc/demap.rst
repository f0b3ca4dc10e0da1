Demapper (zk_demap)
===================

zk_demap turns the deinterleaved cells of zk_tdi into depunctured soft bits
for zk_vit, one LLR pair per trellis step. Each cell is demapped to one 4-bit
LLR per coded bit, by max-log demapping on the fixed constellation grid of
doc/chest.rst weighted by the cell's log CSI. The bits then pass the bit
deinterleaver, which delays every branch of a layer so that all branches come
out 120 cells late, and the depuncturer, which places them on the G1 and G2
outputs of their trellis steps with erasures in the punctured places. Up to
three layers share the input stream, and every layer keeps its own context:
parameters, delay lines, puncture phase and held bit.

All four modulations are built: QPSK, 16QAM and 64QAM by coherent max-log
demapping, DQPSK by differential detection against the previous symbol.

The module is ``rtl/demap/zk_demap.sv``, which holds the input register, the
start decision, the layer contexts and the previous-symbol RAM. The soft-bit
pipeline is in ``zk_demap_soft.sv``, the bit deinterleaver with its line RAMs
in ``zk_demap_line.sv``, the depuncturer and output buffer in
``zk_demap_punct.sv``, the table bus in ``zk_demap_table.sv`` and the types and
puncture patterns in ``zk_demap_pkg.sv``.

Ports
-----

======================  ====  ==========================  =====================================================
port                    dir   type                        meaning
======================  ====  ==========================  =====================================================
``i_clk``               in    1                           clock
``i_rst_n``             in    1                           reset of everything, synchronous, active low
``i_dp_rst_n``          in    1                           datapath reset, synchronous, active low
``i_cell_valid``        in    1                           cell stream from zk_tdi
``o_cell_ready``        out   1
``i_cell_data``         in    ``zk_cell_t``
``i_cell_tag``          in    ``zk_btag_t``
``o_llr_valid``         out   1                           step stream to zk_vit
``i_llr_ready``         in    1
``o_llr_data``          out   ``zk_llr_pair_t``           ``g1`` for G1 (171), ``g2`` for G2 (133)
``o_llr_tag``           out   ``zk_btag_t``
``i_param_sets``        in    ``zk_param_set_t [2]``      published parameter sets, indexed by the epoch's low bit
``i_mode``              in    ``zk_mode_e``               transmission mode, for the DQPSK positions
``i_layer_restart``     in    ``LAYERS``                  one-cycle pulse per layer, restarts its context
``i_tbus_req``          in    ``zk_tbus_req_t``           table bus
``o_tbus_rsp``          out   ``zk_tbus_rsp_t``
``o_running``           out   ``LAYERS``                  the layer's context is running
======================  ====  ==========================  =====================================================

``LAYERS`` comes from ``zk_build_pkg`` (3 in the large build, 1 in the small
build). A cell whose layer is ``LAYER_NULL`` or not below ``LAYERS`` is
dropped, and an assertion flags the second case.

Soft demapping
--------------

Each axis of a cell is demapped on its own. The I axis carries the even bits
b0, b2, b4 and the Q axis the odd bits b1, b3, b5 of the cell, with b0 the
first bit of the cell in the coded stream. On an axis with grid step G the
levels are l G for the odd PAM levels l of the modulation (±1 for QPSK, ±1 and
±3 for 16QAM, ±1 to ±7 for 64QAM). The first bit of an axis is 0 for l > 0.
The second bit is 0 for \|l\| = 3 (16QAM) or for \|l\| in {5, 7} (64QAM). The
third bit of a 64QAM axis is 0 for \|l\| in {1, 7}. For the axis value v
(8 bits, signed) and bit k of the axis the distance difference is

.. code-block:: text

    Δk = min over levels with bit k = 1 of (v - l G)²
       - min over levels with bit k = 0 of (v - l G)²

which is an exact integer. The grid step G is 32 for QPSK and 16QAM and 16 for
64QAM. Every coherent cell arrives on the grid of its own layer's modulation,
also in a coherent group that mixes modulations, because zk_fdi brings such
cells back from the 64QAM scale of doc/chest.rst (doc/fdi.rst, Cell scale).
The scale of a cell therefore depends only on the modulation of its own layer
in its own symbol's set, and a layer that keeps streaming while another
layer's switch makes its group mixed or single keeps one scale through
zk_tdi. The CSI c (0 to 15) counts steps of 1.5 dB, so the weight of a cell is
2^(c/2), formed as 2^(c >> 1) times a factor f of 128 for an even c and 181
(128 sqrt(2) rounded) for an odd c. With the shift R of the modulation (17 for
QPSK and 16QAM, 15 for 64QAM and 18 for DQPSK) the LLR is

.. code-block:: text

    m   = min(7, (|Δk| × f × 2^(c >> 1) + 2^(R+6)) >> (R + 7))
    LLR = m for Δk > 0,  -m for Δk < 0,  0 for Δk = 0

so a positive LLR means the bit is more likely 0. CSI 0 gives LLR 0 for every
bit, and so does a cell whose tag has ``valid`` low. The rounding is
symmetric, so the LLR of -v is minus the LLR of v, and -8 never occurs.

Every decision threshold of every grid lies inside the +-127 range of the
cell, so the limit never turns the sign of an LLR and costs at most an
erasure. The limit may take one tenth of the 0.5 dB implementation margin of
the BER target, which an erased share of about 1% of the coded bits costs.
At the BER target point of each modulation at most 1% of the LLRs may
therefore differ from those computed from the same cells without the limit
(DR-01). ``make ber`` measures the share.

For QPSK (G = 32) Δ = 128 v, and the rule becomes

.. code-block:: text

    m = min(7, (|v| × f × 2^(c >> 1) + 2^16) >> 17)

A noiseless point (\|v\| = 32) gives 4 at CSI 14, 3 at CSI 13, 2 at CSI 12
and 6 at CSI 15. The weight follows \|H\|², which sets the noise variance of
the equalized cell. doc/chest.rst gives a carrier at its symbol's average
channel power CSI 14 in every build and mode, so the LLR scale does not depend
on the input level. The divisor shrinks with the grid step (2^R is
proportional to G²), so a noiseless point next to a decision threshold at the
average power gives 4 in every coherent modulation, which leaves room up to 7
for noise. The hardware multiplies the magnitude 2^(18 - R) \|Δk\| by f in a
stage of its own and shifts the product right by 24 - (c >> 1) in the next,
which gives the same LLR. A single divisor for all modulations would leave most bits of
a noiseless 64QAM cell at 0, and 64QAM 7/8 would not decode at the C/N of its
BER target.

For 16QAM and 64QAM, Δ is piecewise linear in v. With w = \|v\| and a and b
the nearest levels carrying a 1 and a 0, Δ = (b - a) G (2 v - (a + b) G),
which the hardware forms as 4 G k (w - t G) from a small k and t chosen by
comparing w with 2 G, 4 G and 6 G, negated for the first bit when v < 0.

DQPSK
-----

A DQPSK cell is detected against the cell that held the same position of the
layer one symbol earlier. Position p of a layer is its cell count since the
start modulo N, and it is set to 0 at every cell with ``frame_start``. The
layer's N = nc x S cells of a symbol occupy the entries base to base + N - 1
of the previous-symbol RAM, with nc = 96, 192 or 384 data carriers per
segment from ``i_mode``, S the layer's own segment count and base = nc times
the segment counts of the lower layers (A before B before C), all from the
published set of the start cell's epoch. The RAM holds SEGMENTS x 384 entries
of 20 bits (4,992 in the large build, 384 in the small build), each a whole
cell (I, Q and CSI). A DQPSK cell reads the entry at base + p, which holds the
previous cell (Ip, Qp, cp), and writes itself there, with CSI 0 when its tag
has ``valid`` low.

The product with the previous cell and its two diagonal sums are exact
integers:

.. code-block:: text

    zI = I Ip + Q Qp        zQ = Q Ip - I Qp
    a  = zI + zQ            b  = zI - zQ

Index k = 2 b0 + b1 of ``TABLE_DQPSK_MAP`` holds the transmitted phase step
e_k in units of pi/4, an odd number. The candidate point of index k lies in
quadrant e_k[2:1] (0 for pi/4, 1 for 3 pi/4, 2 for 5 pi/4, 3 for 7 pi/4), and
its correlation with z is u_k = a, -b, -a or b for quadrant 0, 1, 2 or 3. The
max-log differences of the two bits are

.. code-block:: text

    D0 = max(u_0, u_1) - max(u_2, u_3)
    D1 = max(u_0, u_2) - max(u_1, u_3)

and each LLR follows the rule of `Soft demapping`_ with Δk replaced by Dk and
the weight c = min(c, cp), the smaller CSI of the two cells. With the map
(1, 7, 3, 5) for (00, 01, 10, 11), D0 = 2 zI and D1 = 2 zQ. A cell on the
differential grid of doc/chest.rst (RMS amplitude about 90.5) and its
reference give \|Dk\| of about 11,585. Every DQPSK cell carries CSI 12, 3 dB
below the coherent average, which gives an LLR of 3 (R = 18).

The weight is 0, so every LLR of the cell is 0, when the cell's tag has
``valid`` low, when either CSI is 0, and for every cell of a start up to
and including its first cell at position N - 1, whose RAM entries belong to
no earlier symbol of this start. In a correct stream those are the first N
cells. A restart therefore restarts the differential reference with the delay
lines. The RAM is never cleared.

Bit deinterleaving
------------------

The transmitter delays bit b of each cell by d_b cells: d = (0, 120) for
QPSK and DQPSK, (0, 40, 80, 120) for 16QAM and the six entries of
``TABLE_QAM64_DELAY`` for 64QAM. zk_demap delays bit b by 120 - d_b cells of
the same layer, so every coded bit leaves exactly 120 cells after its cell
position. Branch b of a layer owns a line of L_b = 120 - d_b entries in the
layer's line RAM, starting at the sum of the lengths of branches 0 to b - 1.
A branch with L_b = 0 bypasses the RAM.

============  ==============================  ===========
modulation    line lengths L_0 .. L_(m-1)      line total
============  ==============================  ===========
QPSK, DQPSK   120, 0                           120
16QAM         120, 80, 40, 0                   240
64QAM         120 - d_0, ..., 120 - d_5        at most 360
============  ==============================  ===========

Every branch keeps a pointer p_b that starts at 0 and steps to p_b + 1, or to
0 when that equals L_b, after each cell of the layer. Cell n of a running
layer (n counted from its start) reads the entry at p_b, which holds bit b of
cell n - L_b, and writes its own bit b there. A layer counts its cells up to
120. While the count is below L_b the entry read is an erasure (LLR 0)
whatever the RAM holds, so the lines need no clearing and stale contents
never leave.

The deinterleaved bits of cell n are emitted in the order b0, b1, ..., b(m-1),
and they form the layer's coded bit stream.

Depuncturing
------------

The coded stream of a layer is cut into puncture periods. A period carries
the bits below, in this order, for P trellis steps. X is the G1 bit and Y the
G2 bit of a step, numbered from 1 within the period.

=====  ===  ==================================
rate   P    transmitted order
=====  ===  ==================================
1/2    1    X1 Y1
2/3    2    X1 Y1 Y2
3/4    3    X1 Y1 Y2 X3
5/6    5    X1 Y1 Y2 X3 Y4 X5
7/8    7    X1 Y1 Y2 Y3 Y4 X5 Y6 X7
=====  ===  ==================================

The layer's puncture phase is the position of the next bit in this order. A
step is emitted with its last transmitted bit. X1 is the only bit that is
held for a later Y, and every other bit completes a step, so a bit emits at
most one step. The missing bit of a step is 0 (erasure). Each emitted step
is one ``zk_llr_pair_t``, with ``g1`` the X and ``g2`` the Y LLR.

The phase is set to 0 at the first bit (b0) of every cell that carries
``frame_start``. Because the interleavers and their adjustments delay by whole
frames, b0 of that cell is the first bit of a period in a correct stream, and
the reset only matters after a restart or an error. A held X1 is dropped when
the phase is reset.

Layer contexts
--------------

Every layer has a context with these fields: running flag, modulation and
rate, cell count (0 to 120), one pointer per delayed branch (one for QPSK,
three for 16QAM, up to six for 64QAM), the DQPSK base, N, position and
reference flag, the puncture phase and the held X1. A context is waiting
after ``i_rst_n``, ``i_dp_rst_n`` or an ``i_layer_restart`` pulse for its
layer. A waiting layer drops its cells without output.

A cell with ``frame_start`` and ``valid`` high starts a waiting layer when
the layer's entry in ``i_param_sets[epoch[0]]`` (the tag's epoch) has one of
the five code rates and a modulation that can start:

* QPSK and 16QAM always;
* 64QAM when the line total of ``TABLE_QAM64_DELAY`` is at most 360;
* DQPSK when the layer has at least one segment and the segment counts of
  layers A up to this layer sum to at most SEGMENTS (13 in the large build,
  1 in the small build).

The start loads the modulation and rate, and for DQPSK the base and N of
`DQPSK`_. It clears the count, pointers and position, and the cell is
processed as cell 0. Its frame start sets the puncture phase to 0. At every
later ``frame_start`` cell of a running layer the published modulation and
rate, and for a DQPSK layer also base and N, are compared with the loaded
ones. When they are equal the layer streams on. When they differ the layer
starts again with the new parameters at this cell if it could start a
waiting layer, and goes waiting otherwise.

A layer that goes waiting at a frame start sends that cell on as its end
marker, one step with ``valid`` low, ``frame_start`` high, both LLRs 0 and
the cell's layer, epoch and frame. The marker leaves behind every step of
the layer's earlier cells, and it changes neither the lines nor the
puncture state. It is how zk_vit learns that a layer's stream ended at a
parameter switch when the new set cannot start at once. This is the usual
case at a switch of a time-interleaved layer, because zk_tdi restarts the
layer's segments there and their first frame-start cell leaves invalid
(doc/tdi.rst).

A cell of a running layer with ``valid`` low keeps its place in the stream.
Its bits enter the lines and the depuncturer as erasures, so the trellis
steps stay aligned and zk_vit sees erasures where the delay lines upstream
have not refilled.

A restart pulse takes effect at the end of its cycle. Cells of that layer
already accepted are dropped (those issued before the pulse leave no step),
and steps of the layer waiting in the output buffer are marked with ``valid``
low, which zk_vit discards. A step already presented on ``o_llr_data`` stays
there until it is accepted, as every stream requires. Other layers are not
affected.

Output tag
----------

Every step carries the tag of the cell whose bit completed it (layer,
``frame``, ``epoch``) with ``valid`` high, except the end marker and steps
invalidated by a restart. ``frame_start`` is high on the
first step emitted from a cell with ``frame_start``, which is the step
completed by its b1 and holds the first two bits of that cell's
deinterleaved stream, and low on every other step. The epoch of a layer's steps therefore changes on its frame
start step, as zk_vit expects.

Tables
------

Both tables are held in flops. A request is answered in the cycle after it
is seen, with two exceptions for writes. A write waits while the input
register holds a cell whose layer has, or may start with, the table's
modulation, so it follows that cell's start decision. A write to a table
that is not in use also waits for cells of that modulation still on their
way to the stage that reads the table, while a write to a table in use is
refused without waiting for them. A write therefore acts between two cells:
the cells taken before it have made their start decisions and used the old
table, and the later ones see the new table. The input register is empty
for at least one clock in every cell interval unless zk_vit stalls the
output, so a streaming layer never holds a write for longer than its cell
interval plus the drain of the cells of a layer that has just stopped.

=====================  =====  ============================================================
table                  index  entry
=====================  =====  ============================================================
``TABLE_QAM64_DELAY``  0-5    [6:0] transmit delay d_b of 64QAM bit b in cells, 0 to 120
``TABLE_DQPSK_MAP``    0-3    [2:0] phase step in units of pi/4 for (b0, b1) = index
                              (b0 in index bit 1), as transmitted, an odd number
=====================  =====  ============================================================

==========================================================  ========================
request                                                     response
==========================================================  ========================
read of an index in range                                   ack, rdata = entry
write of an index in range, table not in use                ack, entry replaced
write of a delay above 120                                  ack with err, no change
write of an even phase step ([0] clear)                     ack with err, no change
write while a running layer uses the table                  ack with err, no change
index 6-15 (QAM64) or 4-15 (DQPSK), or above 15             ack with err, no change
==========================================================  ========================

``TABLE_QAM64_DELAY`` is in use while a running layer has 64QAM, and
``TABLE_DQPSK_MAP`` while a running layer has DQPSK. The limits apply to the
entry field, so a delay write is refused when wdata[6:0] exceeds 120 and a
phase write when wdata[0] is 0, whatever the upper bits hold. ``i_rst_n``
clears both tables to 0, and ``i_dp_rst_n`` leaves them. A cleared phase map
puts all four points in quadrant 0, so every DQPSK LLR is 0 until the map is
loaded.

Microarchitecture
-----------------

A cell passes an input register, the start decision, the soft-bit pipeline,
the line stage and the depuncturer. Every stage register is enabled only by
the cell that moves into it, and stages hand over with valid and ready, so a
stall anywhere stops the input and never loses a cell.

=========  ==============================================================================
stage      work
=========  ==============================================================================
input      cell and tag, the published modulation and rate, DQPSK base and last entry
decision   context read and update (start, stop, position), previous-symbol RAM read
1          previous cell registered, previous-symbol RAM write of the cell
2          DQPSK products of the cell and the previous cell
3          DQPSK zI and zQ
4          DQPSK diagonals a, b, -a, -b
5          DQPSK maxima per bit, 16QAM and 64QAM terms k and w - t G per axis bit
6          magnitude and sign of Δ or D for every bit
7          weighting, rounding and saturation to six LLRs
line       line context read and update, then a read and a write per delayed branch
serialize  depuncturer, one bit per clock, into the eight-entry output buffer
=========  ==============================================================================

The input register takes a cell only while it is empty, so
``o_cell_ready`` comes from a flop and the unit takes at most one cell every
two clocks, which no modulation can exceed anyway. Cells of a waiting layer
are dropped at the decision and touch no RAM. A DQPSK cell holds stage 1 for one extra clock, in which the
previous-symbol RAM is written, so DQPSK cells take at least two clocks each.

The line stage reads the entry of each delayed branch and writes the new bit
at the same address in the next clock, one branch after another, and the RAM
output of a read is taken in the clock of its write. A cell with B delayed
branches holds its layer's line RAM for 2 B clocks, and the serializer takes
m clocks, so a layer's cells follow each other every max(2 B, m) clocks: 2 for
QPSK and DQPSK, 6 for 16QAM and 10 for 64QAM with the standard branch delays,
and at most 12 for any 64QAM table that starts. The line RAMs are one
``zk_spram`` of 360 x 4 per layer (3 x 360 x 4 in the large build, one in the
small build). The previous-symbol RAM is one ``zk_spram`` of SEGMENTS x 384 x
20 (4,992 x 20 in the large build and 384 x 20 in the small build), read and
written once per DQPSK cell.

The output buffer holds eight steps. A cell is loaded into the serializer
only when the buffer's fill, the bits still in the serializer and the m bits
of the cell fit in it, because every bit completes at most one step. Backpressure
from zk_vit therefore holds the line stage and the pipeline behind it.

The start decision, the line stage and the depuncturer each keep their own
per-layer context. The decision passes a start flag with the cell, which the
line stage uses to clear the layer's count and pointers, so the contexts stay
consistent while several cells of one layer are in flight.

Resets
------

``i_rst_n`` resets everything and clears both tables. ``i_dp_rst_n`` resets
the datapath only: the input and pipeline registers, the output buffer and
every context (all waiting). While either reset is low ``o_cell_ready`` and
``o_llr_valid`` are low and no line or previous-symbol RAM is enabled, and
cells in flight are dropped. The table bus is served during ``i_dp_rst_n``
and not during ``i_rst_n``.

Verification
------------

The testbench ``dv/tb/zk_demap`` drives cells built by
``dv/tb/zk_demap/gen.py``. The generator encodes random bits with the K = 7
(171, 133) code, punctures them at the layer's rate, interleaves the bits as
the transmitter does, maps them on the grid of doc/chest.rst (QPSK, 16QAM,
64QAM) or modulates them differentially at the amplitude of the differential
grid with the model's phase map (DQPSK), and adds Gaussian noise and random
CSI. The tables are loaded with the model's values. The generator's own
implementation of this chapter gives the expected steps, which the bench
compares bit for bit, layer by layer, including erasures and tags (layer,
``frame_start``, ``frame`` and ``epoch``). In the
high-C/N tests the bench also checks that the sign of every non-zero LLR of a
filled step equals the coded bit and that punctured places are 0.

The generator also replays every test through the bit-true model
(``dv/model/zkmodel/bittrue/demap.py``) and stops on any difference.

The runner starts every flop and RAM from random contents. The bench
``dv/tb/zk_demap`` runs the large build with three layer contexts and
``dv/tb/zk_demap_small`` the small build with one.

======================  ==========================================================================
test                    what is checked
======================  ==========================================================================
rate12_high to          QPSK, one layer per code rate at high C/N, 3,000 cells, every step
rate78_high             bit-exact and every non-zero LLR against the coded bit
16qam_r12 to 16qam_r78  the same for 16QAM, 64QAM and DQPSK, 1,600 cells each
64qam_r12 to 64qam_r78
dqpsk_r12 to dqpsk_r78
dqpsk_mode3,            DQPSK in mode 3 (N = 384) and on layer B behind a two-segment layer A in
dqpsk_mode2_b           mode 2 (base 384)
dqpsk_oversize          a DQPSK layer whose segments pass 13 never starts, while A streams
64qam_six_lines         64QAM with every branch delay at 60, six delayed lines of 60 entries
64qam_oversize          a 64QAM layer whose delay table needs lines of 696 entries never starts,
                        while A streams
layers3_high,           three QPSK layers in random runs, random valid and ready, at high C/N and
layers3_random          with noise, CSI 0 to 15 with 5 % at 0 and 3 % of cells with ``valid`` low
mixed3_high,            three layers of mixed modulation (16QAM, 64QAM, QPSK, and QPSK, DQPSK,
mixed3_dqpsk,           64QAM at high C/N, and 64QAM, 16QAM, DQPSK with noise and erasures)
mixed3_random
mixed3_groups           QPSK 2/3, 16QAM 3/4 and 64QAM 7/8 on 1, 6 and 6 segments, one mixed
                        coherent group, each layer's cells on its own scale
restart,                restarts of single layers in mid-traffic, each layer waiting for its next
restart_dqpsk           frame start, steps of the restarted layer invalidated in the buffer
dp_reset                two datapath resets and one full reset in mid-traffic (64QAM, DQPSK and
                        QPSK layers), a cell offered in the first cycle after each
param_change            new epochs change B from 16QAM 3/4 to 16QAM 1/2 and C from QPSK to 64QAM
                        and then to DQPSK, while A streams on
param_stop              the same with the first frame start of B and C under each new epoch
                        ``valid`` low, so each stops with its end marker and starts at its next
                        frame start, three markers seen
out_stall               sink ready in 5 % of clocks, backpressure reaches the input
throughput_1,           valid and ready held high, clocks per accepted cell of running layers
throughput_3,           for QPSK (one and three layers), 16QAM, 64QAM (five and six delayed
throughput_16qam,       branches) and DQPSK
throughput_64qam,
throughput_64qam_six,
throughput_dqpsk
table                   reads, writes and refused requests of both tables, writes refused while a
                        64QAM and a DQPSK layer run, the tables cleared by a full reset
table_streaming         64QAM table writes while a 64QAM layer streams at full rate, each refused
                        within 16 clocks
======================  ==========================================================================

The small-build bench runs QPSK at three rates, 16QAM, 64QAM, DQPSK in mode
3, restarts of a QPSK and a 64QAM layer, resets, the QPSK and 64QAM
throughput and the table test with one 64QAM layer.

The checker keeps one expected queue per layer. Where a restart or reset may
remove steps still inside the unit, the generator marks the steps of the
layer's last 16 cells before it as steps that may vanish or arrive with
``valid`` low, and places restarts where those cells hold no frame start.

==============================  ==============  =====================================
figure                          value           source
==============================  ==============  =====================================
clocks per QPSK cell            2.00            ``zk_demap`` ``throughput_1``
clocks per 16QAM cell           5.98            ``zk_demap`` ``throughput_16qam``
clocks per 64QAM cell           9.97            ``zk_demap`` ``throughput_64qam``
64QAM, six delayed branches     11.96           ``zk_demap`` ``throughput_64qam_six``
clocks per DQPSK cell           2.00            ``zk_demap`` ``throughput_dqpsk``
clocks per 64QAM cell, small    9.97            ``zk_demap_small`` ``throughput_64qam``
specification, 64QAM cell       at most 12
==============================  ==============  =====================================

The figures come from ``python3 dv/run_tests.py zk_demap zk_demap_small``
(``make test BENCH=zk_demap``), where all 44 and 12 tests pass. The clocks per
cell are measured from the first accepted cell of a running layer to the last
and are a little under the interval because the pipeline fills at the start.
