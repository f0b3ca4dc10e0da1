Frequency deinterleaver (zk_fdi)
================================

zk_fdi undoes the frequency interleaving of one symbol at a time. Cells from
zk_chest are written into one half of a ping-pong symbol RAM at their received
position, and the symbol held in the other half is read out in transmitted
order, so the output is the data cells of each layer in segment and carrier
order. Writing and reading use different halves, so each runs at one cell per
clock. Because every output cell belongs to a known layer, the unit also
returns the cells of a group that mixes modulations to the scale of their own
layer and measures the MER of every layer.

The module is ``rtl/fdi/zk_fdi.sv``. The table is in ``zk_fdi_table.sv``, the
read address sequence in ``zk_fdi_order.sv``, the group layout in
``zk_fdi_layout.sv``, the MER in ``zk_fdi_mer.sv`` and the types and
constants in ``zk_fdi_pkg.sv``.

Ports
-----

==================  ====  ==========================  ==============================================
port                dir   type                        meaning
==================  ====  ==========================  ==============================================
``i_clk``           in    1                           clock
``i_rst_n``         in    1                           reset of everything, synchronous, active low
``i_dp_rst_n``      in    1                           datapath reset, synchronous, active low
``i_in_valid``      in    1                           cell stream from zk_chest
``o_in_ready``      out   1
``i_in_data``       in    ``zk_cell_t``
``i_in_tag``        in    ``zk_tag_t``
``o_out_valid``     out   1                           cell stream to zk_tdi
``i_out_ready``     in    1
``o_out_data``      out   ``zk_cell_t``
``o_out_tag``       out   ``zk_tag_t``
``o_mer``           out   16 x 3                      MER of layers A, B and C, unsigned 8.8 dB
``i_mode``          in    ``zk_mode_e``               transmission mode, sampled with a configuration load
``i_param_sets``    in    ``zk_param_set_t [2]``      published parameter sets, indexed by the epoch's low bit
``i_tbus_req``      in    ``zk_tbus_req_t``           table bus
``o_tbus_rsp``      out   ``zk_tbus_rsp_t``
==================  ====  ==========================  ==============================================

The parameter ``SEGMENTS`` defaults to the build package (13 or 1) and sets
the depth of each half of the symbol RAM to ``SEGMENTS`` x 384 cells
(4,992 x 20 bits in the large build, 384 x 20 bits in the small build).

Notation
--------

nc is the number of data carriers per segment (96, 192 and 384 in modes 1, 2
and 3). A cell is named by its segment number s (0 to 12, 0 is the center
segment) and its position within the segment. R is the intra-segment
randomization of the mode: the cell at position i before randomization is
transmitted at position R[i].

Segments and groups
-------------------

The layers take consecutive segments from segment 0 in the order A, B, C,
with the segment counts of the parameter set. Layer A owns segments 0 to
NA - 1, B the next NB and C the next NC. A segment past segment 12 is dropped,
and a segment past the sum belongs to no layer. A layer is differential when
its modulation is DQPSK and coherent otherwise.

With the partial-reception flag of the parameter set (``partial``, the flag
of the broadcast), segment 0 forms a group of its own. The receive choice
``partial_rx`` plays no part here, because the grouping is that of the
transmitter whether or not B and C are received. The other segments of the layers form two groups: the
differential group and the coherent group, each holding its segments in
increasing segment number. A group of n segments lists its segments as
G[0] to G[n - 1]. For example, with partial reception and layers of 1, 5 and
7 segments, where B is DQPSK and C is 64QAM, segment 0 is alone, the
differential group is segments 1 to 5 and the coherent group is segments 6 to
12. Groups need not be contiguous. With A and C coherent and B differential
and no partial reception, the coherent group lists A's segments followed by
C's.

Interleaving rule
-----------------

The transmitter applies three steps to each symbol. Their order and the
grouping (differential and coherent segments apart, the partial-reception
segment outside inter-segment interleaving) follow "ISDB-T technical seminar
(2007), Section 3: Transmission system" (configuration of the frequency
interleaving section) and "Methods of data transmission in digital
television, part 4: the ISDB-T system" (time and frequency interleaving). The
index rules below are those of the project's reference model (doc/model.rst),
which zk_fdi inverts:

1. Inter-segment interleaving, within each group. With the cells of the group
   numbered q = k x nc + i (cell i of segment G[k]), output cell q of the group
   takes input cell q div n of segment G[q mod n]. Equivalently, cell j of
   segment G[k] goes to group position q = j x n + k. A group of one segment
   is unchanged.
2. Intra-segment rotation, in every segment s after step 1. Position i
   takes the cell at position (i + s) mod nc.
3. Intra-segment randomization, in every segment. The cell at position i goes
   to position R[i].

Deinterleaving rule
-------------------

zk_fdi produces each output cell (s, j) by locating it in the received
symbol. With k the index of s in its group and n the size of the group:

1. q = j x n + k, the received segment is s' = G[q div nc] and the position
   after step 1 is a = q mod nc;
2. the position before randomization is i = (a - s') mod nc;
3. the received position is p = R[i], and the cell is read at s' x nc + p.

No division is formed. Over the cells of one output segment, q grows by n at
each step, so q div nc and q mod nc are kept as a pair of counters. The
position counter adds n and, when the sum reaches nc, subtracts nc while the
segment counter steps by one. Because s' is below nc, step 2 is a subtraction
with nc added back when it goes negative. The group lookup G[x] compares x
with the group's running segment counts per layer and adds the matching
layer's offset. The partial-reception segment has n = 1 and k = 0, so it is
only rotated back and derandomized.

Randomization table
-------------------

``TABLE_CARRIER_RAND`` holds R for the three modes. The entry at index
512 x *mode* + i (*mode* 0, 1 or 2 for modes 1, 2 and 3, i below nc) holds
R[i], the position in the received segment of the cell at position i before
randomization, in bits [8:0]. Write data bits above bit 8 are ignored and a
read returns zeros above bit 8. The table is a ``zk_spram`` of 1,536 x 9
bits, addressed by the index bits [10:0]. Its contents are not cleared by
either reset and are undefined after power-up.

The datapath reads the table once for every output cell and has priority on
the RAM port. A table request is served in the first cycle in which the
datapath does not read. A write is acknowledged in the cycle after it is
served, a read in the second cycle, with the entry in ``rdata``.

===============================================================  ==========================
request                                                          response
===============================================================  ==========================
read of a valid index                                            ack, rdata = R[i]
write of a valid index to a mode that is not in use              ack, entry written
write to a mode in use                                           ack with err, no change
i not below nc, *mode* field 3, or index bits above bit 10        ack with err, no change
===============================================================  ==========================

A mode is in use while it is the loaded mode (from its configuration load
until ``i_rst_n``, ``i_dp_rst_n`` or a load of another mode) or while a symbol
of that mode is held in either half of the symbol RAM. Reads are served at
any time. Every entry i below nc of a mode in use must hold a position below
nc, which an assertion checks when the entry is read. R must be a
permutation, or output cells are repeated and others lost.

Input stream
------------

The input carries data cells only. The tag fields used are ``symbol_start``,
``frame_start``, ``symbol``, ``carrier``, ``epoch``, ``impulse`` and
``valid``. ``carrier`` is the cell index s x nc + p of the received cell, and
the cell is written at that address of the filling half, so cells may arrive
in any order. zk_chest sends the segments in frequency order
(11, 9, 7, 5, 3, 1, 0, 2, 4, 6, 8, 10, 12) and each segment in increasing p.
An assertion checks that ``carrier`` is below ``SEGMENTS`` x nc.

A cell with ``symbol_start`` opens the free half, which then fills. The half
closes, and its symbol waits for readout, when either of these happens:

- the cell at index ``SEGMENTS`` x nc - 1 is written, which is the last cell
  of segment 12 in the large build and of segment 0 in the small build, so a
  complete symbol closes on its last cell;
- a cell with ``symbol_start`` arrives while a half is filling. The half
  closes in that cycle and the cell waits one cycle for the other half.

The second case covers a symbol that arrives without its highest segment, as
when zk_chest sends only segment 0 in partial reception on the large build.
Such a symbol is read out only when the next symbol begins.

A cell without ``symbol_start`` that arrives while no half is filling (after
a reset, for example) is accepted and dropped. ``o_in_ready`` is low while
the cell in the input register waits for a free half.

For every half the unit keeps the symbol's tag fields and the set of segments
of which at least one cell was written. ``symbol``, ``frame_start`` and
``epoch`` come from the opening cell, ``valid`` is the AND and ``impulse``
the OR over the symbol's cells.

Output stream
-------------

The output holds the cells of every segment s that belongs to a layer, is
below ``SEGMENTS`` and was received in the symbol, in increasing s and, within
a segment, in increasing j from 0 to nc - 1. Since layers take consecutive
segments, this is the layer order A, B, C, each layer's cells in transmitted
order.

==================  ==========================================================================
tag field           value
==================  ==========================================================================
``symbol_start``    set on the first output cell of the symbol
``frame_start``     set on the first output cell of each layer if the opening cell had it
``symbol``          symbol index of the opening cell
``carrier``         cell index within the symbol, s x nc + j
``segment``         s
``kind``            ``KIND_DATA``
``layer``           layer of s from the set loaded for the symbol
``epoch``           epoch of the opening cell
``impulse``         OR of the input cells' impulse flags
``valid``           AND of the input cells' valid flags, cleared for a cell whose source
                    segment s' was not received or is not below ``SEGMENTS``
==================  ==========================================================================

zk_demap starts each layer on a ``frame_start`` cell of that layer, so in a
symbol that opened with ``frame_start`` the first output cell of every layer
carries it. That cell is j = 0 of the layer's lowest received segment, and a
layer with no received segment has none. ``symbol_start`` stays on the first
output cell of the symbol only.

This is the input order zk_tdi expects: the cells of each segment in
increasing j from 0, j = carrier - s x nc, with no other cell between them. A
cell whose source segment is missing is output with invalid tag and data 0,
and a symbol with no segment to output produces no output. In the small build a set without partial reception spreads
the layer over segments that the build never receives, so every output cell
whose source lies outside segment 0 leaves invalid.

Cell scale
----------

zk_chest puts every coherent cell of a group that mixes modulations on the
64QAM scale of doc/chest.rst, because it cannot tell the layers of the group
apart. zk_fdi brings such a cell back to the scale of its own layer. An output
cell is rescaled when all of these hold for the configuration loaded for its
symbol:

* its layer is QPSK or 16QAM;
* the coherent group mixes modulations (``coherent_group_mixed`` of
  ``zk_pkg``, the rule of doc/chest.rst);
* it is not in segment 0 under the ``partial`` flag.

Both axes v of such a cell become

.. code-block:: text

    v' = (v M + 512) >> 10        M = 447 (QPSK), 999 (16QAM)

with an arithmetic shift. M = round(1024 KQ / 17697) for the KQ of the
layer's modulation in doc/chest.rst, so the QPSK points at ±73.33 go to ±32
and the 16QAM levels at l x 32.79 to l x 32. No tie occurs, because M is odd
and \|v\| is below 512, and \|v'\| is at most 125, so no saturation is needed.
The CSI is kept. Every other cell, an invalid one included, leaves
unchanged. After zk_fdi a cell's scale therefore depends only on its own
layer's modulation, and zk_demap needs no group rule.

MER
---

The unit computes the ``MER_A..C`` registers by the rule of doc/interface.rst
(MER) over its own output cells in output order. A rescaled cell enters it
with four bits more than the output cell, (v M + 32) >> 6, and every other
cell as 16 v. The second rounding of `Cell scale`_ is thus kept out of the
MER. Its noise of 1/6 per cell would take 0.37 dB off a QPSK layer at a MER
of 30 dB, where the mean error power is 1.9 per cell. A cell enters the
measurement in stage 8 of `Timing`_, and its error passes a
pipeline of input register, axis errors, squares, sum, accumulation, leading
one, mantissa, logarithm, difference and dB product, so the register of a
layer takes its new value 11 clocks after the layer's 4,096th cell is
written to the output buffer. The pipeline and the accumulators run on the
unit clock, which the pipeline keeps enabled while it holds a cell. The MER
state is reset by either reset.

Parameter epochs
----------------

A configuration (``i_mode`` and ``i_param_sets[epoch[0]]``) is loaded when
the opening cell of a symbol is written, one cycle after it was accepted, if
no configuration has been loaded since a reset, or if the cell has
``frame_start`` and its epoch or ``i_mode`` differs from the loaded one.
``i_mode`` and the published set must therefore be stable from the transfer
of a frame's first cell until the cycle after it. A change of ``i_mode``
without a new frame start has no effect. The loaded configuration travels
with the symbol into its half, so the readout of the previous symbol keeps its
own set and a new set applies from symbol 0 of the frame that carries it.

Timing
------

Each accepted cell is written to the RAM in the cycle after it is accepted,
and with valid held high the input takes one cell per clock. The readout of a
symbol starts in the cycle after its half closes. Two cycles set up the
groups, each segment then takes one set-up cycle (a skipped segment too), and
its cells are issued one per clock. An issued cell passes through eight
registered stages:

=====  ==================================================================
stage  work
=====  ==================================================================
1      q div nc and q mod nc registered, source segment s' = G[q div nc]
2      rotation undone, i = (q mod nc - s') mod nc
3      table read at 512 x *mode* + i, base s' x nc formed
4      table data arrives
5      position p registered
6      address s' x nc + p, symbol RAM read when the source was received
7      cell data arrives and is registered
8      cell scale brought back (`Cell scale`_), cell written to the output
       buffer and to the MER pipeline
=====  ==================================================================

The output buffer holds 12 cells. A cell is issued only while the buffer has
room for it and every cell in flight, so the pipeline never stalls and
backpressure only holds the issue. A half is freed for writing when the last
read of its symbol has been issued. With valid and ready held high, four
13-segment mode-3 symbols (19,968 cells) leave in 20,046 clocks, and four
small-build mode-3 symbols (1,536 cells) in 1,566 clocks (tests ``one13_m3``
and ``small_partial_m3`` of ``make test BENCH=zk_fdi``). This is about one
cell per clock against the 81 clocks per cell of the specification's budget.

Resets
------

``i_rst_n`` resets everything except the table contents. ``i_dp_rst_n``
resets the datapath: the input register, both halves' states and tags, the
loaded configuration, the readout and the output buffer. Cells held in the
symbol RAM and in flight are dropped, and the modes stop being in use. The
table bus logic is reset by ``i_rst_n`` only, so a table request is served
through ``i_dp_rst_n``. While either reset is low, ``o_in_ready`` and
``o_out_valid`` are low. After the reset the first cell with
``symbol_start`` opens a half and loads a configuration.

Outcomes
--------

=========================================================  ==============================================
event                                                      outcome
=========================================================  ==============================================
symbol without its last segment                            closed by the next ``symbol_start``
segment of a layer not received in the symbol              left out of the output
source segment of a group not received                     output cell invalid
cell before the first ``symbol_start`` after a reset       dropped
table write to a mode in use                               err, no change
table index out of range                                   err, no change
``i_dp_rst_n`` mid-symbol                                  both halves and cells in flight dropped
=========================================================  ==============================================

Verification
------------

The testbench ``dv/tb/zk_fdi`` (``make test BENCH=zk_fdi``) loads the table
through the table bus while ``i_dp_rst_n`` is low, with the first request in
the first cycle after ``i_rst_n``, and then streams symbols of random cells.
The generator ``gen.py`` interleaves each symbol with the Python model
(``zkmodel.interleave.frequency_interleave`` with the model's randomization
R, loaded into the table from ``zkmodel.tables.table_contents``) and sends the received cells in the
order zk_chest uses. The expected file holds the un-interleaved cells of every
received segment in segment and carrier order, with the cells of a QPSK or
16QAM layer of a mixed group rescaled by the bit-true model
(``zkmodel.bittrue.fdi``). Every output cell is compared for data and for
every tag field, and no further output may appear after the last expected
cell. At the end of every test the MER registers are compared with those of
the bit-true model over the same stream. Input valid and output ready are random unless noted.
Every published set with the partial flag carries a random receive choice,
which must not change the output.
The small build's size (``SEGMENTS`` = 1) runs as a second instance in the
same testbench.

=====================  ======================================================================
test                   what is checked
=====================  ======================================================================
one13_m1 to one13_m3   one layer of 13 segments in each mode, one symbol with an invalid cell
                       and one with an impulse flag, rate with valid and ready held high
                       (mode 3)
three_m1 to three_m3   partial reception with layers of 1 QPSK, 5 DQPSK and 7 16QAM segments
split_m1, split_m3     3 64QAM, 4 DQPSK and 6 QPSK segments, so the coherent group is split
diff_m2                a differential group over two layers of 4 and 9 segments
switch                 epoch switches with mode changes 1, 3, 2, 1 at frame starts, a frame
                       start with an unchanged epoch whose published set was changed (the
                       loaded set stays)
layers3                partial reception with three layers, frame starts on the first cell of
                       every layer, also with layer A and the first segments of B or C missing,
                       and after a switch to three other layers in mode 3
missing                symbols without some segments, including segment 12, so a symbol is
                       closed by the next symbol start and cells of missing sources leave
                       invalid with data 0
center_m1, center_m3   only segment 0 received, as in partial reception on the large build
table                  refused writes to the mode in use and out-of-range indices, accepted
                       writes and reads of mode 3 while streaming, write bits above bit 8
                       ignored, an accepted write after ``i_dp_rst_n``
dp_reset               two datapath resets mid-symbol, the next cell offered in the first
                       cycle after the reset, stray cells without ``symbol_start`` dropped
full_reset             ``i_rst_n`` mid-symbol with the output stalled, table reads and a write
                       from the first cycle after it (contents kept), then streaming again
full_reset_mid         ``i_rst_n`` right after a cell in mid-symbol, a table read in the first
                       cycle after it, then streaming again
random                 random modes, layer shapes, epochs, missing segments and flags
mer_mixed              mode 1, 64QAM, 16QAM and QPSK layers of 4, 4 and 5 segments in one
                       mixed group, noisy points on the 64QAM scale at 31, 24 and 15 dB,
                       CSI 0 on one cell in 16, one invalid symbol
mer_partial            mode 2, partial reception with QPSK on segment 0 (own scale) and a
                       mixed group of 16QAM and 64QAM, at 14, 21 and 28 dB
mer_single             mode 3, one coherent group of two 16QAM layers, at 19 and 26 dB
small_*                the same at the small-build size: partial reception in each mode, a
                       13-segment set whose cells from other segments leave invalid, table,
                       datapath and full resets, random, and the MER of a 16QAM layer at
                       22 dB (``small_mer``)
=====================  ======================================================================

In the mer tests the generator also checks that the model's register of every
layer lies within 0.5 dB of the MER of the unquantized noise. The model gives
30.94, 24.12 and 14.95 dB in ``mer_mixed``, 13.91, 20.94 and 27.99 dB in
``mer_partial``, 19.05 and 26.07 dB in ``mer_single`` and 22.09 dB in
``small_mer``, and the RTL registers equal the model's in every test (``make
test BENCH=zk_fdi``).

A datapath reset drops the symbols not yet read out, so the bench accepts
any prefix of the cells expected before a reset and requires every cell after
it. Table responses are compared for ``err`` and read data. The unit has no
formal proof, and the bench does not count enabled flop cycles.
