Time deinterleaver (zk_tdi)
===========================

zk_tdi delays every data carrier by its own number of symbols, D = I x k, where
I is the interleaving length of the carrier's layer and k is the carrier's
delay factor from the table ``TABLE_TDI_DELAY``. Each carrier owns a delay line
of D cells in a banked cell store. A per-carrier pointer walks the line, and
the cell under the pointer is read and then overwritten with the arriving cell,
so a cell leaves exactly D symbols after it arrived. A carrier with D = 0
bypasses the store. Every input cell produces exactly one output cell, in input
order, so the output stream keeps the symbol structure of the input.

The store holds ``TDI_BANKS`` banks of 65,536 cells (16 in the large build, 2 in
the small build). Each cell is a 20-bit ``zk_cell_t``. The module is
``rtl/tdi/zk_tdi.sv``, with the table in ``zk_tdi_table.sv`` and the parameter
handling in ``zk_tdi_config.sv``.

Ports
-----

==========================  ====  ==========================  =====================================================
port                        dir   type                        meaning
==========================  ====  ==========================  =====================================================
``i_clk``                   in    1                           clock
``i_rst_n``                 in    1                           reset of everything, synchronous, active low
``i_dp_rst_n``              in    1                           datapath reset, synchronous, active low
``i_in_valid``              in    1                           cell stream from zk_fdi
``o_in_ready``              out   1
``i_in_data``               in    ``zk_cell_t``
``i_in_tag``                in    ``zk_tag_t``
``o_out_valid``             out   1                           cell stream to zk_demap
``i_out_ready``             in    1
``o_out_data``              out   ``zk_cell_t``
``o_out_tag``               out   ``zk_btag_t``
``i_mode``                  in    ``zk_mode_e``               transmission mode, sampled with a configuration load
``i_param_sets``            in    ``zk_param_set_t [2]``      published parameter sets, indexed by the epoch's low bit
``i_layer_restart``         in    3                           one-cycle pulse per layer, restarts its segments
``i_tbus_req``              in    ``zk_tbus_req_t``           table bus
``o_tbus_rsp``              out   ``zk_tbus_rsp_t``
``o_segment_error``         out   ``SEGMENTS``                configuration error per segment (region overflow)
``o_bank_sleep``            out   ``TDI_BANKS``               sleep input of each cell bank
``o_access_count``          out   32                          RAM chip enables counted since ``i_rst_n``
==========================  ====  ==========================  =====================================================

The module parameters ``SEGMENTS``, ``LAYERS``, ``BANKS`` and ``BANK_CELLS``
default to the build package. ``REGION``, ``CARRIERS_MODE1`` and ``STRIDE``
exist only so that the formal harness can build a reduced store, and keep their
defaults (72,960, 96 and 512) in both builds.

Input stream
------------

zk_fdi delivers data cells only, in deinterleaved order. The tag fields used
are ``carrier`` (the data-cell index within the symbol), ``segment``,
``layer``, ``frame_start``, ``epoch`` and ``valid``. The data carrier within
the segment is j = carrier - segment x N, with N = 96, 192 or 384 data
carriers per segment in modes 1, 2 and 3. Within a symbol, the cells of one
segment must arrive in increasing j starting at 0, with no other cell between
them. Segments may come in any order, and a segment that belongs to no active
layer may be left out of the stream. An assertion checks the order.

Delay rule
----------

The interleaving length follows from the layer's code in the parameter set and
from the mode:

======  ======  ======  ======  ======
mode    code 0  code 1  code 2  code 3
======  ======  ======  ======  ======
1       0       4       8       16
2       0       2       4       8
3       0       1       2       4
======  ======  ======  ======  ======

Because I is a power of two, D = k << log2(I). The delay factor is taken from
the table entry of the current mode and carrier j, so D is at most 127 x 16 =
2,032 symbols.

Store layout
------------

Every data segment s owns a fixed region of 72,960 cells starting at cell
address s x 72,960. This is the most one segment can need: mode 1 with I = 16,
mode 2 with I = 8 and mode 3 with I = 4 with the standard factors all fill it
exactly. Inside the region the carriers take consecutive lines in carrier
order. The line of carrier j starts at the running sum of the delays of
carriers 0 to j - 1 of the same segment. The sum is formed in the datapath as
the carriers of a segment pass, and it restarts with carrier 0. The cell
address of carrier j is therefore

  address = s x 72,960 + (D(0) + ... + D(j-1)) + pointer(j)

Because regions are fixed per segment, a change of one layer never moves the
cells of another. In the large build the 13 regions end at cell 948,479, so
bank 15 is never used and always sleeps.

Pointer rule
------------

Each segment keeps an age, the number of symbols since its last restart,
saturating at 2,047. The age is 0 during the first symbol after a restart and
steps at carrier 0 of each later symbol. While the age is 0 the segment is
fresh: its pointers are taken as 0 and the pointer RAM is not read, so stale or
random pointer RAM contents are never used. After each cell the pointer steps
to pointer + 1, or to 0 when that equals D, and is written back. The pointer
of a carrier is therefore always age mod D, and the cell read at age t is the
one written at age t - D. An assertion checks that every pointer read from the
RAM is below its D.

Packing and banks
-----------------

Four cells share an 80-bit word. The two low address bits select the lane, the
next 14 bits the word and the bits above them the bank. A bank is one
``zk_spram`` of 16,384 x 80 bits. Since the RAM has no write mask, each cell is
a read-modify-write of its word: the word is read, the old cell is taken from
its lane for the output, the new cell is merged into the lane and the word is
written back. Regions start on word boundaries, so a word never holds cells of
two segments, and a word shared by the lines of two carriers of one segment is
kept intact by the merge.

Schedule
--------

A cell is accepted into an input register and its j is formed in the next
cycle. It is then issued, at most once every four clocks, into a fixed
nine-stage pipeline:

=====  ==========================================================================
stage  work
=====  ==========================================================================
0      issue: segment state updated, delay table read at mode x 512 + j
1      delay factor registered
2      D formed, pointer RAM read unless the segment is fresh or D = 0
3      pointer registered, line start from the running sum
4      pointer step and offset in the region
5      cell address formed, pointer RAM write, bank address registered
6      cell bank read
7      word registered
8      lane merged, old cell registered
9      cell bank write, output cell into the four-entry output buffer
=====  ==========================================================================

With the four-clock spacing the two accesses of each RAM never meet, and the
next cell's word read comes after the previous cell's write. Each cell costs
one table read and, when it uses the store, a pointer read (not when fresh), a
pointer write, a word read and a word write, so the rate is one cell per four
clocks with every single-port access counted. A cell is issued only while the
output buffer has room for it and every cell in flight, so backpressure never
stops the pipeline.

Every bank has its own word address, chip enable and write enable registers,
which drive only that bank's RAM. They are loaded one cycle ahead of the
access, in stage 8 with the write address of a cell and otherwise in stage 5
with the read address of a cell. Whether a cell uses the store (running and D
not 0) is registered together with D at the end of stage 2 and carried along
the pipeline, so no decode of D sits in front of the RAM pins.

Valid flag
----------

The output tag carries the layer, frame start and epoch of the input cell. Its
valid flag is set when the segment is running, not flagged for overflow, and
its age is at least D, so the first D outputs of a carrier after a restart are
invalid. For D = 0 the flag also requires the input cell's own valid flag.
Cells of a segment that belongs to no active layer, or that waits for its
restart, leave invalid, and their data is the input cell.

An input cell with valid false restarts its segment at the segment's next
carrier 0. The delay line keeps no valid bit per cell, and the restart makes
sure that such a cell never leaves as valid.

Restarts and parameter epochs
-----------------------------

A restart marks the segment pending. The restart takes effect at the
segment's next carrier 0, which sets the age to 0, and until then the
segment's cells leave invalid and do not touch the store. Segments restart on:

- ``i_rst_n`` or ``i_dp_rst_n`` (every segment);
- an ``i_layer_restart`` pulse, for every active segment of that layer;
- a configuration load that changes the segment's layer, the first segment of
  that layer or any field of that layer's parameters, or that becomes active;
- a configuration load with a new mode (every segment);
- an input cell with valid false.

A configuration is loaded for the first cell after a reset and for every cell
with ``frame_start`` whose epoch or mode differs from the loaded one. The load
waits until the pipeline is empty, copies ``i_param_sets[epoch[0]]`` and
``i_mode``, and takes three cycles before the cell is issued. A segment is
active when it is assigned to a layer whose modulation is not ``MOD_NONE``
and, with the receive choice ``partial_rx`` set, only when that layer is A. Layers
take consecutive segments from segment 0 in the order A, B, C. The partial flag
is not part of a segment's comparison, so layer A streams on through a switch
into partial reception.

Bank sleep
----------

For each layer the used length of a segment's region is L = I x (sum of the
mode's delay factors). A bank is awake when an active segment without a
configuration error has cells of [s x 72,960, s x 72,960 + L) in it, and
sleeps otherwise. The sleep inputs are set during a configuration load, while
the pipeline is empty. A bank can only wake for a segment that restarts in the
same load, because the used range of an unchanged segment does not change and
its banks were already awake. The random contents of a woken bank are
therefore only ever read while invalid. The pointer and table RAMs never
sleep.

Sleep is not a power-down. ``zk_spram`` uses ``i_sleep`` only to block the chip
enable, and the ASAP7 fakeram macros have no power-down or retention pin, so
the requirement that banks holding no active carrier are powered down is not
met. In the netlist of ``make synth UNITS=zk_tdi`` each bank's sleep flop
(``u_config.o_bank_sleep[b]``, net ``g_bank[b].u_cells.i_sleep``) drives
only the logic of the ``ce_in`` pins of that bank's 24 macros and of its row
select register, its own next state and the output ``o_bank_sleep[b]``. The
contents lost in sleep, and the random data of a woken bank, exist in the
simulation model only.

Configuration error
-------------------

If L exceeds 72,960 for a layer, every active segment of that layer is flagged
in ``o_segment_error``. Its cells leave invalid and do not touch the store, and
its banks sleep. The flag is recomputed at every configuration load. The sum of
factors per mode is kept beside the table and updated on every accepted table
write, so the check needs no pass over the table.

Delay table
-----------

``TABLE_TDI_DELAY`` holds one entry per mode and data carrier at index
mode x 512 + j (mode 0, 1 or 2 for modes 1, 2 and 3, j below 96, 192 or 384).
Write data bits [6:0] are the factor k and the other bits are ignored. A read
returns k in bits [6:0] and zeros above. The RAM is 1,536 x 7 bits.

After ``i_rst_n`` the table writes zero to every entry, which takes 1,536
cycles. Table requests and input cells wait until it is done. A write is a
read of the old entry followed by the write, so that the factor sum can be
updated. The datapath has priority on the RAM port, and table accesses use the
cycles between its reads.

==============================================================  ========================
request                                                         response
==============================================================  ========================
read of a valid index                                           ack, rdata = k
write of a valid index to a mode that is not in use             ack, entry and sum updated
write to the mode in use (a configuration is loaded in it)      ack with err, no change
index past the mode's carriers, mode 3 or bits above bit 10     ack with err, no change
==============================================================  ========================

A mode is in use from its configuration load until ``i_dp_rst_n`` or
``i_rst_n``, or until a load of another mode. ``i_dp_rst_n`` leaves the table
and the sums untouched.

Resets
------

``i_rst_n`` resets everything, clears the table and the access counter.
``i_dp_rst_n`` resets the datapath only: the input register, pipeline,
output buffer, segment states, loaded configuration and bank sleep state (all
banks sleep). While either reset is low, ``o_in_ready`` and ``o_out_valid``
are low and no cell RAM is enabled. Cells in flight are dropped. The first
cell after the reset loads a configuration, and the segments restart at their
next carrier 0.

Access counter
--------------

``o_access_count`` adds the number of RAM chip enables in every cycle: the
table RAM, the pointer RAM and the enabled cell bank. It counts from
``i_rst_n`` and includes the table clear and table bus accesses. The
testbench measures zk_tdi accesses for the partial-reception power target from
its differences.

Outcomes
--------

==================================================  ==============================================
event                                               outcome
==================================================  ==============================================
delays of a layer sum past 72,960                   ``o_segment_error`` set for its segments, cells invalid
table write to the mode in use                      err, no change
table index out of range                            err, no change
input cell with valid false                         its segment restarts at the next carrier 0
layer restart, layer change, mode change            segment restarts, cells invalid until each line refills
``i_dp_rst_n``                                      cells in flight dropped, every segment restarts
==================================================  ==============================================

Verification
------------

The testbench ``dv/tb/zk_tdi`` drives cells whose data is a hash of symbol and
carrier, so the expected output of a delayed carrier is recomputed from the
model's delay, restart and valid rules. Every output cell is compared for
valid flag, layer, frame start and epoch, and for data when it is valid or
bypassed. At the first cell of each symbol the sleep and error outputs are
compared with the model. The tables are loaded with the standard factors
k = (5 j) mod 96 in all three modes. The runner starts every RAM and flop
from random contents, so the pointer RAM starts random in every test. The
small-build sizes (one segment, one layer, two banks) run as a second instance
in the same testbench.

==================  ===========================================================================
test                what is checked
==================  ===========================================================================
full_m1             mode 1, segment 0 at I = 16 and segment 12 at I = 8, 1,528 symbols: every
                    carrier seen valid, exact access count, exactly three banks awake
full_m2             the same in mode 2 (I = 8 and 4, 768 symbols), random valid and ready
full_m3             the same in mode 3 (I = 4 and 2, 388 symbols)
mix_m1 to mix_m3    codes 1, 0 and 3 on 1, 2 and 2 segments (I = 4, 0, 16 in mode 1, 2, 0, 8
                    in mode 2, 1, 0, 4 in mode 3), every carrier of the shorter two valid
all_segments        all 13 segments in modes 1 and 3, carriers whose delay fits the short run
restart             layer restarts, B from I = 8 to I = 2, a segment move and a switch into
                    partial reception while A streams without a restart, then a mode change
overflow            a sum one past the region flagged, the exactly full region not flagged,
                    a write to the running mode's table refused
table               request in the first cycle after reset, refused and accepted writes and
                    reads while streaming, rewritten mode 3 table used after the next load
dp_reset            datapath resets mid-symbol, one with the output stalled, the next cell
                    offered in the first cycle after reset, then a full reset and table reload
full_reset          ``i_rst_n`` mid-symbol with a cell offered through it and in the first
                    cycle after it, the stream continued on the cleared table, then a reload
random              random modes, layer sizes, codes, partial flag, restarts, invalid input
                    cells and flow control
small_*             full_m1, restart, overflow, dp_reset, full_reset and random at the small-build
                    sizes
==================  ===========================================================================

Every configuration of I per mode (0, 4, 8 and 16 in mode 1, 0, 2, 4 and 8 in
mode 2, 0, 1, 2 and 4 in mode 3) has every carrier checked in at least one
test. The longest interleave is checked on one segment at a time, because
checking every carrier of 13 segments at I = 16 would take 1,520 symbols of
1,248 cells. Where a test runs shorter than a carrier's delay, it checks that
the carrier leaves invalid throughout. The exact access count is compared in
the full and mix tests, where no table bus traffic runs. With valid and ready
held high, the full, mix and all_segments tests measure 4.000 clocks per cell
over the whole run and fail above 4.05 (``make test BENCH=zk_tdi``).

Formal
------

``formal/tdi/tdi.sby`` checks a reduced zk_tdi with SymbiYosys. The harness
``formal/tdi/tdi_harness.sv`` builds it with two segments of two carriers in
mode 2, regions of 12 cells and three banks of 8 cells. Segment 0 belongs to
an inactive layer, and segment 1 is streamed, so its lines start in bank 1 and
can cross into bank 2. After reset the harness loads two free delay factors
(0 to 127) over the table bus and takes a free interleave code (0 to 3), so
every delay of the reduced store from 0 to 12 symbols occurs, and so does a
region that overflows. Input valid and output ready are free in every cycle.
The pointer and table RAMs start with arbitrary contents.

The cell banks are cut from the proof, and the harness gives their read data
from a model that keeps one watched cell. The solver picks the watched carrier
and, at any time, one cell of that carrier, and only that cell has the trace
bit (bit 0 of the cell) set. The cell data never steers zk_tdi and every bit
of a cell takes the same path, so one bit traces the cells and the other bits
are left out of the proof. The model keeps the trace bit of the watched cell
at the place the address rule gives it (Store layout), and every other cell
read returns the bit clear.

As each cell is taken at the input, the harness forms the output the rules
give for it and queues it, because every input cell gives one output in
order. The output is valid when the region does not overflow and the cell's
symbol has reached its D. Its trace bit is set only for the first later cell
of the watched carrier whose line pointer, counted by the harness, is the
watched cell's again, which is D symbols later. With D = 0 or an overflowing
region the watched cell leaves with its own trace bit. At every output
transfer the harness asserts that the valid flag and the trace bit are the
queued ones. It also asserts that the trace bit is never stored anywhere but
at the watched cell's place, that no bank is enabled while it sleeps, and that
nothing leaves before the stream starts. A cell of another carrier written into
the watched line would clear the trace bit before its read, so together the
checks show that each cell is read once, exactly its delay later, and that no
two carriers share a cell. The proof reads the RTL with ``SYNTHESIS``
defined, so the RTL's own concurrent assertions are checked in simulation
only. The queued outputs have no counterpart in the RTL, so in simulation the
same rules are the bench's own comparison of every output cell, beside
``a_pointer_below_delay`` and ``a_no_access_asleep`` at the end of zk_tdi.

Without stalls the first output leaves at step 41 and one more every four
steps. The tasks are bounded model checks with abc bmc3. Times are wall-clock
times on the shared machine, each task run alone beside one other proof.

=======  =============================================  ========  =====  ============================
task     choices                                        expected  depth  result
=======  =============================================  ========  =====  ============================
steady   no stalls                                      pass      150    pass, 112 s
free     free input valid and output ready              pass      59     pass, 353 s
late     as steady, the watched cell expected one       fail      100    fails at step 58, 26 s
         delay later
reach    as steady, the watched cell asserted never to  fail      150    fails at step 138, 20 s
         leave at delay 12
stall    free stalls, the watched cell asserted never   fail      90     fails at step 58, 34 s
         to leave at a delay of 2 or more after an
         idle input and a stalled output while it
         waited in its line
=======  =============================================  ========  =====  ============================

An output is checked in the step after it leaves. Depth 150 covers outputs
0 to 26 (to symbol 13), so ``steady`` checks the watched cell at every delay
D up to 12 for input symbols 0 to 12 - D. Depth 59 covers the first five
outputs (to carrier 0 of symbol 2) under any stalls, so ``free`` sees a
delayed cell only at delay 2 from symbol 0 and otherwise checks the valid
flags and the undelayed cells. A cell delayed longer under backpressure is
checked by simulation only. No unbounded proof was obtained
(doc/verification.rst, Formal).
