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

QPSK is built. 16QAM, 64QAM and DQPSK are defined below and the datapath is
laid out for them (six bits per cell, five delayed branches, the slot
schedule and both tables), but their demapping is not built yet. A layer
with one of these modulations never starts, so its cells are dropped (see
`Layer contexts`_).

The module is ``rtl/demap/zk_demap.sv``. The soft-bit arithmetic is in
``zk_demap_llr.sv``, the depuncturer and output buffer in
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

which is an exact integer. With the cell's CSI c (0 to 15) the LLR is

.. code-block:: text

    m   = min(7, (|Δk| × 2^c + 2^19) >> 20)
    LLR = m for Δk > 0,  -m for Δk < 0,  0 for Δk = 0

so a positive LLR means the bit is more likely 0. CSI 0 gives LLR 0 for every
bit, and so does a cell whose tag has ``valid`` low. The rounding is
symmetric, so the LLR of -v is minus the LLR of v, and -8 never occurs.

For QPSK (G = 64) Δ = 256 v, and the rule becomes

.. code-block:: text

    m = min(7, (|v| × 2^c + 2^11) >> 12)

A noiseless point (\|v\| = 64) gives 4 at CSI 8, 2 at CSI 7 and saturates at
CSI 9. The weight 2^c follows \|H\|², which sets the noise variance of the
equalized cell, and the fixed divisor puts the usual CSI of 7 or 8 in the
middle of the LLR range. For 16QAM and 64QAM, Δ is piecewise linear in v, of
the form (b - a)(2 v - a - b) with a and b the nearest levels carrying a 1 and
a 0, and b - a a multiple of 2 G.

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
differential grid of doc/chest.rst (RMS amplitude about 90.5, CSI 8) and its
reference give \|Dk\| of about 11,585 and an LLR of 3.

The weight is 0, so every LLR of the cell is 0, when the cell's tag has
``valid`` low, when either CSI is 0, and for every cell of a start up to
and including its first cell at position N - 1, whose RAM entries belong to
no earlier symbol of this start. In a correct stream those are the first N
cells.
A restart therefore restarts the differential reference with the delay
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
five for 64QAM), the puncture phase and the held X1. A context is waiting after ``i_rst_n``,
``i_dp_rst_n`` or an ``i_layer_restart`` pulse for its layer. A waiting
layer drops its cells without output.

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
waiting layer, and goes waiting otherwise, dropping the cell.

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

Every step carries the layer and epoch of the cell whose bit completed it
and ``valid`` high. ``frame_start`` is high on the first step emitted from a
cell with ``frame_start``, which is the step completed by its b1 and holds
the first two bits of that cell's deinterleaved stream, and low on every
other step. The epoch of a layer's steps therefore changes on its frame
start step, as zk_vit expects.

Tables
------

Both tables are held in flops. A request is answered in the cycle after it
is seen, except that a write to a table waits while a cell that may start a
layer with that table's modulation, or a cell of such a layer, is inside the
unit ahead of the stage that reads the table. A write therefore acts between
two cells: the cells taken before it have made their start decisions and used
the old table, and the later ones see the new table.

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

A cell is taken into an input register, and its LLRs are formed in the next
stage. It is then issued into a fixed pipeline when the line RAM of its layer
is free and the output buffer has room for every bit in flight.

=====  =====================================================================
stage  work
=====  =====================================================================
0      input register
1      LLR register (shift, round and saturate of both axes)
2      issue: context read and update, line read at the branch pointer
3      line write of the new bit at the same address
4      line data registered, erasure mask applied
5+     depuncturer, one bit per clock, into the eight-entry output buffer
=====  =====================================================================

Each delayed branch costs one read and one write of the layer's
single-port line RAM, so a cell with B delayed branches holds the port for
2 B clocks and the issue interval is max(2 B, m) clocks. That is 2 clocks for
QPSK, 6 for 16QAM and 10 for 64QAM with every access counted, within the
specification's 12 clocks per 64QAM cell. The line RAMs are one
``zk_spram`` of 360 x 4 per layer (``LAYERS`` of them, so 3 x 360 x 4 in the
large build and one in the small build). A layer's RAM and context flops are
enabled only by its own cells, so an unselected layer is idle. Cells that are
dropped take one clock and touch no RAM.

The output buffer holds eight steps. A cell is issued only when the buffer's
fill plus the bits already in flight plus the m bits of the cell fit in it,
so backpressure from zk_vit stops the input and never the pipeline.

Resets
------

``i_rst_n`` resets everything and clears both tables. ``i_dp_rst_n`` resets
the datapath only: the input and pipeline registers, the output buffer and
every context (all waiting). While either reset is low ``o_cell_ready`` and
``o_llr_valid`` are low and no line RAM is enabled, and cells in flight are
dropped. The table bus is served during ``i_dp_rst_n`` and not during
``i_rst_n``.

Verification
------------

The testbench ``dv/tb/zk_demap`` drives cells built by
``dv/tb/zk_demap/gen.py``. The generator encodes random bits with the K = 7
(171, 133) code, punctures them at the layer's rate, interleaves the bits as
the transmitter does (b1 delayed 120 cells), maps them to QPSK on the grid of
doc/chest.rst, and adds Gaussian noise and random CSI. Its own
implementation of this chapter gives the expected steps, which the bench
compares bit for bit, layer by layer, including erasures and tags. In the
high-C/N tests the bench also checks that the sign of every non-zero LLR of
a filled step equals the coded bit and that punctured places are 0.

The runner starts every flop and RAM from random contents. All tests run on
the large build with three layer contexts.

==================  ==========================================================================
test                what is checked
==================  ==========================================================================
rate12_high to      one layer per code rate at high C/N, 3,000 cells, every step bit-exact and
rate78_high         every non-zero LLR against the coded bit
layers3_high        three layers at 2/3, 5/6 and 1/2 in random runs, random valid and ready,
                    hard decisions as above
layers3_random      three layers at 1/2, 3/4 and 7/8, noisy cells, CSI 0 to 15 with 5 % at 0,
                    3 % of cells with ``valid`` low
restart             restarts of single layers in mid-traffic, each layer waiting for its next
                    frame start, steps of the restarted layer invalidated in the buffer
dp_reset            two datapath resets and one full reset in mid-traffic, a cell offered in
                    the first cycle after each
param_change        a new epoch changes the rate of a running layer and moves another to 16QAM
                    (its cells dropped) and back, while the third layer streams on
out_stall           sink ready in 5 % of clocks, backpressure reaches the input
throughput_1,       valid and ready held high, clocks per accepted cell of running layers
throughput_3
table               reads, writes and refused requests of both tables between cells, and the
                    tables cleared by a full reset
==================  ==========================================================================

The checker keeps one expected queue per layer. Where a restart or reset may
remove steps still inside the unit, the generator marks the steps of the
layer's last 16 cells before it as steps that may vanish or arrive with
``valid`` low, and places restarts where those cells hold no frame start.

==============================  ==============  ===========================
figure                          value           source
==============================  ==============  ===========================
clocks per QPSK cell            2.00            ``throughput_1`` test
specification, 64QAM cell       12 clocks       not measured, not built
==============================  ==============  ===========================

The figures come from ``python3 dv/run_tests.py zk_demap``, where all 14 tests
pass. The small build is linted and elaborated but not simulated. 16QAM,
64QAM and DQPSK demapping are not built, so the refusal of a table write
while the table is in use cannot occur and is not tested.
