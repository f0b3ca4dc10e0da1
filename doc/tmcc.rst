TMCC decoder (zk_tmcc)
======================

zk_tmcc turns the TMCC and AC carriers that zk_pilot copies out of every
symbol into frame timing and parameter sets. It detects one DBPSK bit per
symbol from the TMCC carriers, finds the sync word and locks to the frame,
parses the transmission parameters, and owns the parameter set in use, the
epoch that counts its switches and the published sets that the other units
load. AC carriers are detected the same way and offered to zk_regs symbol by
symbol, and each whole frame is offered raw.

.. code-block:: text

    o_tm (zk_pilot) -> previous-value RAM -> products -> sum over carriers -> bit per symbol
                                                 \                              |
                                                  +-> AC bits -> zk_regs        v
                       frame timing to zk_pilot <- sync word, lock, index -> frame bits -> zk_regs (raw)
                                                                                |
                  o_force, o_commit (zk_regs) -> switch control <- parse, flywheel, checks
                                                     |
                                     epoch, published sets, sources, restarts

The modules are in ``rtl/tmcc``: ``zk_tmcc`` (top), ``zk_tmcc_detect``
(DBPSK detection and AC bits), ``zk_tmcc_frame`` (sync word, lock, index,
frame bits), ``zk_tmcc_params`` (code table, parsing, flywheel, checks and
switching) and the package ``zk_tmcc_pkg``. The unit works once per symbol
and is idle between items.

Ports
-----

==========================  ====  =============================  =====================================================
port                        dir   type / width                   meaning
==========================  ====  =============================  =====================================================
``i_clk``                   in    1                              clock
``i_rst_n``                 in    1                              reset of everything, synchronous, active low
``i_dp_rst_n``              in    1                              datapath reset, synchronous, active low
``i_gi_lock``               in    1                              ``STATUS.GI_LOCK`` (zk_sync)
``i_tm_valid``              in    1                              TMCC and AC stream from zk_pilot
``o_tm_ready``              out   1
``i_tm_item``               in    ``zk_pilot_tm_t``
``i_force``                 in    ``zk_force_t``                 committed force set (zk_regs)
``i_commit``                in    1                              pulse, ``i_force`` has just been committed
``i_sync_tolerance``        in    4                              ``SYNC_TOLERANCE[3:0]``
``i_hyst_frame``            in    4                              ``LOCK_HYSTERESIS[15:12]``
``o_frame_valid``           out   1                              frame timing known, to zk_pilot
``o_frame_load``            out   1                              pulse, symbol ``o_frame_seq`` has index ``o_frame_symbol``
``o_frame_force``           out   1                              pulse, the next symbol started gets ``o_frame_symbol``
``o_frame_seq``             out   8                              sequence number named by a load
``o_frame_symbol``          out   8                              symbol index of a load or force
``o_epoch``                 out   ``zk_epoch_t``                 newest epoch
``o_param_sets``            out   ``zk_param_set_t [2]``         published sets, indexed by the epoch's low bit
``o_switch_source``         out   2                              per epoch low bit, the source of the switch that
                                                                 opened that epoch (0 countdown, 1 commit)
``o_layer_restart``         out   ``LAYERS_MAX``                 pulse per layer, see `Switching`_
``o_layer_switch``          out   ``LAYERS_MAX``                 pulse per layer, see `Switching`_
``o_frame_lock``            out   1                              ``STATUS.FRAME_LOCK``
``o_param_switch``          out   1                              pulse, ``IRQ_STATUS.PARAM_SWITCH``
``o_param_mismatch``        out   1                              pulse, ``IRQ_STATUS.PARAM_MISMATCH``
``o_cfg_tmcc_code``         out   1                              pulse, ``IRQ_STATUS.CFG_TMCC_CODE``
``o_info``                  out   ``zk_tmcc_info_t``             ``TMCC_INFO``, ``TMCC_CURRENT``, ``TMCC_NEXT``
``o_tmcc_frame_valid``      out   1                              pulse, raw frame offered to zk_regs
``o_tmcc_frame``            out   204                            B0 to B203, Bn in bit n
``o_ac_valid``              out   1                              pulse, AC bits offered to zk_regs
``o_ac_symbol``             out   ``zk_symbol_t``                symbol index of the AC bits
``o_ac_count``              out   ``AC_COUNT_W``                 number of AC bits
``o_ac_bits``               out   ``AC_BITS``                    AC bit i in bit i
``i_tbus_req``              in    ``zk_tbus_req_t``              table bus
``o_tbus_rsp``              out   ``zk_tbus_rsp_t``
==========================  ====  =============================  =====================================================

Every output is driven from a flop. The event pulses last one cycle and the
raw frame and AC words are stable in the cycle of their valid pulse, which is
the only cycle in which zk_regs reads them.

DBPSK detection
---------------

``o_tm_ready`` accepts one item every second clock, because each item reads
the previous symbol's value of its position from a single-port RAM and then
writes its own. The RAM is addressed by the item's position n in the symbol
(0 for the first item after a closing item) and holds the carrier number and
the value. It has 1,024 words on the large build and 256 on the small build,
and items past that are neither stored nor used. A closing item (``last``)
holds ``o_tm_ready`` low for four clocks, so the frame logic gets at most one
symbol per five clocks.

For item n of symbol k with value y, the stored word x of item n of symbol
k - 1 is usable when all of these hold:

* symbol k - 1 closed with sequence number ``seq`` - 1 (modulo 256) and had
  more than n items, and no reset came between;
* the stored carrier equals the item's ``carrier``;
* neither symbol has the impulse flag.

The product of a usable pair is, exactly,

.. code-block:: text

    p = (y.re * x.re + y.im * x.im) >>> 12      (21 bits, arithmetic shift)

and its sign is the detected bit of that carrier (1 for p < 0). The shift
cannot change the sign, and the block exponent of the symbol is a positive
scale common to every carrier, so it is ignored.

Combining
~~~~~~~~~

An item is an AC item when ``code_coh`` or ``code_dif`` is 2. Whether it is a
TMCC item depends on the layout in use for its segment: it is one when
``code_coh`` is 1 under the coherent layout and when ``code_dif`` is 1 under
the differential layout. The layout in use is the one that the set in use
gives the segment, by the rule of doc/pilot.rst (Segment layout and layer),
and for a segment that the set gives no layout, the layout chosen from the
segment's own TMCC (see `Segment layouts`_). A segment with neither has no
TMCC items. The soft products p of every usable TMCC item of a symbol are
summed in a 32-bit accumulator S over all segments. The symbol's bit is 1
when S < 0 and 0 otherwise. The bit is erased when the symbol or the one
before it has the impulse flag, or when no TMCC item of the symbol was
usable, which is the case in every symbol before any segment has a layout.
An impulse on symbol k therefore erases bits k and k + 1.

Segment layouts
~~~~~~~~~~~~~~~

While zk_pilot does not know a segment's layout it sends the positions of
both layouts, and the positions of the other layout carry data at full power.
A segment has more TMCC carriers in the differential layout (five per 108
carriers) than in the coherent layout (one), so its data carriers can
outweigh its TMCC carriers. The layout is therefore taken from the segment's
own TMCC, whose B17 to B19 give the segment type (000 coherent, 111
differential).

Segments 0 to C - 1 take part, with C = 13 on the large build and 3 on the
small build, which receives segment 0 and parts of segments 1 and 2. Items
of higher segments are never TMCC items. Each segment is summed under both
layouts, over its usable items with ``code_coh`` = 1 and over those with
``code_dif`` = 1. zk_pilot sends the items of a segment together in carrier
order, so both sums close at the first item of another segment or at the
closing item. The sign of each sum is the segment's bit under that layout,
erased when no item entered the sum.

For every segment and layout the frame logic keeps a head, the last 19 of
these bits, and the count of unerased bits in a row. A head is exact for
polarity P when its 19 bits are unerased and equal the sync word of P
followed by the segment type of the layout (B1 to B19). Only heads of
segments to which the set in use gives no layout are exact. Layouts are
chosen at two kinds of symbol:

=====================================  ===============================================
symbol                                 choice
=====================================  ===============================================
a head starts a confirmation (`Frame   every choice is cleared, then each segment with
synchronization`_)                     an exact head of the polarity taken under one
                                       layout only gets that layout
index 19 while the frame timing is     each segment with an exact head of the frame's
tracked (confirm or lock state, or     polarity under one layout only gets that layout,
forced timing)                         and other segments keep theirs. Under forced
                                       timing either polarity counts
=====================================  ===============================================

A choice is used from the next symbol on and only while the frame timing is
tracked. It is cleared whenever the search is in the search state with no
forced timing, at the start of every confirmation, and by either reset. A
layout that the set in use gives takes precedence, so from the acquisition
on the segments follow the set, as zk_pilot does, and a parameter switch
needs no choice. A segment that the set leaves without a layout is chosen
again at every index 19, so a change of its type takes effect at index 19 of
the frame that brings it.

On a clean signal the TMCC carriers of a segment's own layout all carry its
bit, so their sum has the sign of the bit. Data carriers enter the sum S only
through a wrong choice, which needs 19 bits decided by data that equal a
head (about 2^-18 per segment, layout and symbol), and that choice is
replaced at the next index 19 of the frame.

AC bits
~~~~~~~

AC items are taken in arrival order, which is ascending carrier order. The
bit of AC item i is 1 when its p < 0 and 0 when it is not usable, and bits
past ``AC_BITS`` are dropped. After the closing item the unit offers the
bits with ``o_ac_valid`` when at least one AC item was usable and neither the
symbol nor its predecessor has the impulse flag. ``o_ac_symbol`` is the
``symbol`` of the closing item and ``o_ac_count`` the number of AC items
(at most ``AC_BITS``). Bits above the count are 0. Every symbol is offered,
so zk_regs keeps the first one after firmware clears ``AC_STATUS.VALID``.

Frame synchronization
---------------------

Each detected bit is shifted into a 16-bit history, newest bit in bit 0,
with an erasure history beside it. At every symbol the history is compared
with w0 = 0x35EE (B1 in bit 15) and w1 = ~w0, and an erased bit counts as an
error. A word matches when its errors are at most ``i_sync_tolerance``. When
both match, the one with fewer errors is taken, and w0 on a tie. Only the
word taken counts as a match, which matters from a tolerance of 8 on, where
both words can be within tolerance. A match means that the symbol just
detected is index 16 of a frame, and the word gives the polarity of that
frame. Polarity alternates from frame to frame.

================  ==================================================================================
state             at every symbol
================  ==================================================================================
search            a match moves to confirm, with index 16 and the matched polarity. Else an
                  exact head of a segment (`Segment layouts`_) moves to confirm, with index 19
                  and the head's polarity (w0 when heads of both polarities are exact)
confirm           the index counts on (203 wraps to 0). At index 16 a match of the opposite polarity
                  locks the frame and sends ``o_frame_load`` with the symbol's ``seq`` and index 16.
                  Anything else returns to search from the next symbol on. A false match in
                  the fixed fields recurs with the same polarity every frame, so it fails here
                  and costs one frame of search. Several such candidates can come one after
                  another before the true sync word (two in ``sync_tie``).
lock              the index counts on. At index 16 a match of the expected polarity clears the
                  failure count, anything else raises it, and when it reaches ``i_hyst_frame``
                  (0 acts as 1) the lock is lost and the state returns to search.
================  ==================================================================================

The expected polarity flips at every index 16. ``o_frame_lock`` is high in
the lock state. Only the symbol at index 16 is checked once the frame is
found, so an impulse over the sync word costs one failure and not the lock.

Before any segment has a layout every combined bit is erased, so only a head
can start the search, and ``i_sync_tolerance`` applies from the confirmation
on. A head needs B1 to B19 of one segment unerased and exact. On a clean
signal the confirmation starts at index 19 of the first frame whose B1 to
B19 were all detected, the lock follows at index 16 of the next frame, and
the set is switched in at the end of that lock frame. That is at most 609
symbols after the first symbol detected (when it is the symbol of index 2),
which is 173 ms in mode 1 at GI 1/8 and 767 ms in mode 3 at GI 1/4. An
impulse or a wrong bit in B1 to B19 of every segment delays it by a frame.

Forced frame timing
~~~~~~~~~~~~~~~~~~~

A commit with ``FRAME_EN`` set sends ``o_frame_force`` with ``FRAME_SYMBOL``
in the cycle after ``i_commit``, and while the committed ``FRAME_EN`` is set
the sync search is held in the search state and the index of every symbol is
the ``symbol`` field of its closing item, which zk_pilot has set from the
force. A later commit with ``FRAME_EN`` clear resumes the search.

``o_frame_valid`` is high in the lock state and while ``FRAME_EN`` is
committed. The raw frame and the frame boundaries below need it. Frame bits
and parsing run in the confirm state as well, so the frame of the first
match gives a reading.

Frame bits
~~~~~~~~~~

Bit Bi of the frame is the bit detected at index i, kept in a 204-bit
register. An erased bit is stored as 0. B0 is the reference and is stored as
0. A frame is complete when every symbol from its index 0 on was taken in the
confirm or lock state or under forced timing, so the frame in which the lock
is found is complete. After index 203 of a complete frame the register is offered with
``o_tmcc_frame_valid``, parity B122 to B203 undecoded. Erasures are kept per
field: system (B20 and B21), countdown (B22 to B25), alarm (B26), current set
(B27 to B66) and next set (B67 to B106). They are cleared at index 0 and at
the symbol that starts a confirmation. In a frame with segments of both
types, B17 to B19 hold the sign of their mixed sum.

Parsing
-------

After index 121 of a readable frame the fields are parsed. A frame is
readable when every symbol from its index 16 on, or from the symbol that
started the confirmation, was taken in the confirm or lock state or under
forced timing. Every field follows the segment type, so the
frame of the first match is readable, and with the lock frame it gives the
two readings that acquire a set at the end of the lock frame. The system bits
B20 and B21, the countdown B22 to B25 (B22 most significant) and the alarm
B26 are taken as they are. Each parameter set is a partial-reception flag
followed by 13 bits per layer A, B, C: modulation (3 bits), code rate (3),
interleaving length code (3) and segment count (4), most significant bit
first. Each field code goes through ``TABLE_TMCC_CODES``.

=================  ==========================================================
layer field bits   layer parameters
=================  ==========================================================
all 13 bits 1      unused layer: ``MOD_NONE``, ``RATE_NONE``, interleave 0,
                   segments 0
every code valid   the four table values
some code invalid  the layer is disabled: ``MOD_NONE``, ``RATE_NONE``,
                   interleave 0, and the segment value when its own code is
                   valid (else 0), so later layers keep their segments
=================  ==========================================================

A set with a disabled layer carries a mark for that layer, which raises
``o_cfg_tmcc_code`` when the set is switched in.

TABLE_TMCC_CODES
~~~~~~~~~~~~~~~~

The index is 64 f + code, with field f = 0 modulation, 1 code rate,
2 interleaving length code and 3 segment count, and code below 8 (f = 0 to
2) or below 16 (f = 3). The other indices of 0 to 255 are outside the table
and are answered with ``err``.

======  ==================================================================
bits    entry
======  ==================================================================
7       the code is valid
3:0     value placed in the set: the ``zk_mod_e`` or ``zk_rate_e`` code,
        the 2-bit interleave code (bits 3:2 ignored), or the segment count
======  ==================================================================

The table is a 64 x 5 RAM (``zk_spram``, flops) at address {f, code}. A
request is answered in the cycle after it is taken. A request is taken in a
cycle in which the parser does not read the RAM. Reads are served at any
time. The table is in use while ``i_dp_rst_n`` is high, so a write then
completes with ``err`` and changes nothing. Other bits read as 0.

Parameter sets
--------------

The unit keeps the set in use (``o_info.current``), the confirmed next set
(``o_info.next``), the alarm and system bits, and a flywheel. Nothing changes
state from one frame's reading. A field erased in a frame is no reading, and
it neither confirms nor breaks anything.

Next set, alarm and system
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each is replaced by a reading that equals the reading of the frame before,
so a value is taken after two consecutive equal readings.

Countdown flywheel
~~~~~~~~~~~~~~~~~~

The prediction P of a frame is 15 when the previous prediction was 0 or 15 and
otherwise the previous prediction minus 1. A received countdown R confirms P
when R = P. Two confirmations in consecutive readings make the flywheel
trusted. A disagreeing reading between them breaks the run, and an erased field
does not. R != P in two consecutive readings sets P to the second R, clears the
confirmations and the trust. A single R != P leaves the trust as it was. When
the flywheel is trusted and P = 0, the countdown switch is armed for the end of
that frame, whatever R was. ``o_info.countdown`` shows P, and P is 15 after
reset. A prediction of 0 is set to 15 at the boundary of its frame, so the
countdown reads 15 from the wrap on, whether a switch was made or not.

A countdown that starts at 14 from the idle state is resynchronized at 13
and trusted from 11 on, so it arms at 0 even when the field of the last frame
is erased or corrupted. Armed with no confirmed next set, the switch is
dropped, and the current-set check repairs the set two frames later.

Current-set check
~~~~~~~~~~~~~~~~~

Every received current set is compared with the set in use (the four fields
of each layer, disabled layers as parsed, and the partial flag). When it
differs and equals the previous reading, which also differed, the received
set is queued for the next frame boundary. Before the first set is known this
is how parameters are acquired, with no mismatch. After that it is a
mismatch, which raises ``o_param_mismatch`` at the switch. A reading equal to
the set in use clears the candidate and the queue. The check is off while
forced parameters are in use.

The readings, the flywheel and any armed switch are cleared whenever the sync
search is in the search state and no frame timing is forced. A reading taken
in the confirm state of a false candidate is therefore dropped when the
candidate fails.

Switching
---------

A frame boundary is the processing of index 203. A switch changes the set in
use, adds 1 to the epoch, writes the new set to ``o_param_sets[epoch[0]]``
of the new epoch and its source to ``o_switch_source[epoch[0]]``, and two
cycles later raises ``o_param_switch``. At most one switch is made per frame,
taken in this order:

#. an armed countdown switch with a confirmed next set: the next set,
   source countdown, also while no set has been acquired;
#. a pending commit: the committed ``FORCE_LAYER`` set when ``PARAMS_EN`` is
   set, and the set in use otherwise, source commit;
#. a queued current set: that set, source countdown.

TMCC switches (1 and 3) are not made while forced parameters are in use. A
commit that meets a countdown switch waits one frame. A commit is made at
once, two cycles after ``i_commit``, when ``o_frame_valid`` is low then. A
commit with ``FRAME_EN`` set raises ``o_frame_valid`` itself, so its set
waits for the first boundary of the forced timing. With two
commits before a boundary, the committed set at the boundary is the one
used. A commit with ``PARAMS_EN`` clear after forced parameters hands the
set back to the TMCC, which acquires it as at start.

A published set carries the set in use with two partial-reception bits.
``partial`` is the flag of the broadcast, taken from the TMCC or from the
forced ``PARTIAL_FLAG``, and describes how the segments are laid out.
``partial_rx`` is the receive choice, the committed ``PARTIAL_RX`` at the
switch, and is set only when ``partial`` is also set, because without a
partial-reception segment there is nothing to receive alone. The set in use
and ``o_info`` hold ``partial_rx`` at 0. The units take the bits as follows.

============================  ===============  ==========================================
unit                          bit              use
============================  ===============  ==========================================
zk_fdi                        ``partial``      segment 0 forms a group of its own
zk_demod_control (to zk_fft,  ``partial_rx``   pruning to the center segment, which also
zk_chest)                                      selects zk_chest's narrow profile job, and
                                               the SP lock requirement (a commit that
                                               clears ``PARTIAL_RX`` stops pruning at
                                               once, doc/ts.rst)
zk_tdi                        ``partial_rx``   segments of B and C inactive
zk_demap, zk_vit, zk_rs       neither          layer parameters only
============================  ===============  ==========================================

A change of the receive choice alone is made by a commit with ``PARAMS_EN``
clear, which switches to the set in use with the new ``partial_rx``. The
epoch changes, so every unit takes the choice from symbol 0 of the same
frame.

A layer changes at a switch when its four fields or its first segment (the
sum of the segment counts of the layers before it) differ between the old and
the new set. Each changed layer gets one pulse, in the cycle of
``o_param_switch``, on one of two outputs:

* ``o_layer_switch`` when the switch is a countdown switch or a commit made
  at a frame boundary. The old stream of the layer ends at the frame boundary,
  so zk_vit and zk_rs finish it before they take the new frame, while zk_tdi
  and zk_demap take the new set in band at the layer's first frame start.
* ``o_layer_restart`` when the switch is a queued current set (acquisition or
  mismatch) or a commit made at once while ``o_frame_valid`` is low. The
  layer's stream in flight is discarded.

Layers B and C also get ``o_layer_restart`` (and not ``o_layer_switch``)
when ``partial_rx`` falls, so their decoding starts afresh when partial
reception ends. A switch into partial reception pulses neither output, so
layer A streams on without loss. ``o_cfg_tmcc_code`` pulses with
``o_param_switch`` when a switch from the TMCC brings in a disabled layer.

The switch is made when the closing item of index 203 has been detected,
which is before zk_pilot decides symbol 0 of the next frame as long as
zk_pilot's input phase of a symbol is longer than 40 clocks.

Resets
------

``i_rst_n`` resets everything, including the table bus logic.
``i_dp_rst_n`` resets every other flop of control state: the detection
state, the lock, the index, the frame bits and erasures, the parser, the
flywheel, the sets, the epoch (0), the published sets (0) and sources (0),
the pending commit, the segment heads and the layout choices. Table contents
and the previous-value RAM are kept, the RAM is not trusted until a symbol
has closed after the reset, and no item is accepted while ``i_dp_rst_n`` is
low. A loss of lock keeps the set in use
and the epoch and restarts the flywheel, the readings and any armed switch.

While ``i_gi_lock`` is low and the frame timing is not forced, the sync
search is held in the search state. zk_pilot passes no symbols while zk_sync
is unlocked, so the index of a held frame would be wrong after the loss, and
the frame is found again from the sync word.

Verification
------------

The ``zk_tmcc`` bench (large build, ``python3 dv/run_tests.py zk_tmcc``)
drives item streams built by ``dv/tb/zk_tmcc/gen.py``. The generator encodes
TMCC frames from the frame layout above, with the parity of the model's
encoder, and sends them on 13 TMCC and 26 AC carriers of segment 0 with the
coherent code only, with DBPSK, a random gain and phase per carrier and
Gaussian noise (amplitude 2,000, noise 250 per component). The layout tests
instead send every segment named with both codes while the layout is unknown
to zk_pilot, and only the codes of the set's layout from the frame start after
the switch, as zk_pilot does. Each segment has the standard's counts of TMCC
and AC positions per layout, drawn off the SP grid, with the coherent AC1
positions shared. Pilots have amplitude 4,000 and a random gain (0.7 to 1.3)
and phase per carrier, data carriers 3/4 of that with points of their own
modulation (DQPSK, QPSK, 16QAM or 64QAM), and there is no noise. The
generator checks that every decided bit equals the sent bit (B17 to B19
aside where the layouts are mixed), that every raw frame is the sent frame,
and that the sent set is acquired with no mismatch and no code event. Impulse symbols carry large random values and the impulse flag.
Items arrive with random gaps. The testbench gives every item the symbol
index that zk_pilot's rules give it from the unit's own load and force
pulses, loads ``TABLE_TMCC_CODES`` in the format above, reads entries back,
and checks indices outside the table and a write while the datapath runs.

After every symbol the testbench compares the lock, ``o_frame_valid``, the
epoch, both published sets, the sources, ``o_info`` (current, next, countdown),
the counts of switch, mismatch and code events and of restart and switch
pulses per layer, and
the last raw frame with the expected file. Every AC capture of a symbol that is
not erased is compared bit for bit, with its symbol index. The expected file of
every test is computed twice, by the generator's own symbol-level model and by
the bit-true model ``dv/model/zkmodel/bittrue/tmcc.py``, which was written from
this chapter apart from the RTL and the generator, and the generator stops when
the two differ anywhere. The tests marked (m) below take their expected file
from the bit-true model. The generator also checks that the expected results
show the point of each test (for example, that the epoch changes at index 203
of the 0000 frame).

=====================  ==========================================================
test                   contents
=====================  ==========================================================
acquire                lock from index 77 of a frame, the set acquired at the end
                       of the lock frame from two readings, raw frames
countdown_switch       layer B from 16QAM 3/4 on 8 segments to 64QAM 7/8 on 12
                       at the wrap after countdown 14 to 0, source countdown,
                       ``o_layer_switch`` for B and C (moved), no restart
last_frame_erased      impulse over symbols 22 to 25 of the 0000 frame
last_frame_corrupt     countdown of the 0000 frame sent as 0100
sync_impulse           impulse over symbols 3 to 14, lock kept
mismatch_one           wrong current set in one frame, no switch
mismatch_two           wrong current set from the next frame on, mismatch, restart
                       of layer C
commit_switch          forced parameters with the partial flag and ``PARTIAL_RX``,
                       both bits published, then forced timing with the
                       parameters handed back and ``PARTIAL_RX`` clear, which
                       restarts B and C, source commit
reserved_code          modulation code 5 in layer B, layer disabled
dp_reset               ``i_dp_rst_n`` in the middle of a symbol, reacquisition
rst_table              ``i_rst_n`` after the table load with a table read offered
                       through it, the table kept
countdown_trust (m)    countdowns 15, 15, 15, 3, 3, 2, 7, 0 with the lock in the
                       frame of the third 15: confirm, disagree and confirm leave
                       the flywheel untrusted, so the 0000 frame is not armed and
                       the current-set check switches two frames later as a
                       mismatch
countdown_unknown (m)  countdowns 15, 15, 4 to 0 with an impulse at index 40 of
                       every read frame up to the 0000 frame, so no set is ever
                       acquired, countdown switch at the wrap
sync_tie (m)           tolerance 8 and hysteresis 1 while locked, sync words sent
                       with 8 wrong bits in two frames: the tie takes w0, which
                       keeps the lock on a w0 frame and loses it on a w1 frame,
                       then reacquisition at tolerance 2
rst_mid (m)            ``i_rst_n`` in the middle of a symbol, reacquisition with
                       the table kept
gi_loss                ``i_gi_lock`` low from index 100 of a locked frame to
                       index 31 of the next, symbols still arriving with the
                       next sync word among them and ten symbols missed: lock
                       lost at the fall, no confirm on the sync word seen
                       while low, lock again from later sync words, set in
                       use and epoch kept
commit_unforced        a commit with nothing forced after the set was acquired,
                       the set still known, so a wrong current set two frames
                       later switches as a mismatch
fields_erased          system 2, alarm 1 and a new next set sent from frame 4,
                       impulses at indices 20 and 80 of frame 5 erase the system
                       and next-set fields, so the alarm is taken in frame 5
                       and the system and next set in frame 6, with the alarm
                       and system compared after every symbol
layout_dqpsk12         layouts unknown, mode 1, 12 DQPSK segments and a QPSK
                       segment 12, seven frames
layout_coherent11      layouts unknown, mode 1, 2 DQPSK segments and 11 64QAM
                       segments, seven frames
layout_mode3           layouts unknown, mode 3, a DQPSK segment 0 and 12 16QAM
                       segments (663 items a symbol), seven frames
=====================  ==========================================================

The ``zk_tmcc_small`` bench (``python3 dv/run_tests.py zk_tmcc_small``) runs
the same testbench on the small build with 24 AC carriers (the tests acquire,
countdown_switch, countdown_unknown and rst_mid), and the layout tests
small_layout_center (mode 1, a QPSK segment 0 with the 16QAM segments 1 and 2,
whose pilots lie in the 32 carriers nearest segment 0, in partial reception)
and small_layout_center3 (the same in mode 3 with 16QAM and 64QAM, 128
carriers). Every test of both benches
passes. Only ``gi_loss`` drives
``i_gi_lock`` low. The benches do not cover a false sync candidate
beside a lock, a sync search at tolerances other than 2 (``sync_tie`` raises the tolerance only
while locked), a loss of lock by hysteresis above 1, the system and alarm
outputs of ``o_info`` outside ``fields_erased``, ``i_tm_valid`` held against a slow ready beyond random
gaps, noise in the layout tests, or a layout choice made under forced frame timing or
changed at index 19.
Note that an erased countdown field is stored as 0000, so in the
``last_frame_erased`` test the erased 0000 frame would also arm a flywheel
that required a confirmation.

Formal proof
~~~~~~~~~~~~

``formal/tmcc/tmcc_switch.sby`` proves the switching rules on
``zk_tmcc_params`` (``make formal``, or ``sby -f tmcc_switch.sby`` in that
folder). Every input is free: frame validity and tracking, the parse and
boundary pulses, the frame bits and field erasures, the committed force set
and ``i_commit``, the table bus and ``i_dp_rst_n``. The one assumption is the
spacing that zk_tmcc_frame guarantees: a parse is not started while one runs,
and no boundary falls inside a parse, since indices 121 and 203 are 82 symbols
apart. In every cycle after reset the harness asserts that:

- the published set of the newest epoch, with ``partial_rx`` cleared, equals
  ``o_info.current``;
- the epoch moves by at most one, and the published sets, the sources and the
  set in use change only in a cycle in which it moves;
- at a switch, the set and source of the old epoch stay as they were for the
  units still on it;
- the epoch moves only after a frame boundary, or after a pending commit while
  ``i_frame_valid`` is low, and an epoch with source countdown only after a
  boundary;
- the countdown switch is made only at a boundary where the countdown reads 0,
  it brings in the confirmed next set, and the countdown reads 15 after it;
  every boundary at countdown 0 leaves 15;
- when a frame's decision found the flywheel trusted with a prediction of 0,
  and the frame's countdown field was erased, read 0 or was the first
  disagreement, the next boundary makes the countdown switch whenever a next
  set is confirmed and the parameters are not forced, also with a commit
  pending (DR-17);
- a commit pending at the countdown switch is still pending after it.

The harness reads the flywheel state (``trusted_r``, ``disagree_r``,
``prediction``), ``decide_r``, ``commit_pending_r``, ``next_known_r``,
``forced_r`` and ``take_countdown`` of the unit by hierarchical reference.
The same properties stand as concurrent assertions at the end of
``zk_tmcc_params`` (``a_view_in_use`` to ``a_commit_waits``), which the
``zk_tmcc`` bench runs.

=========  ========  ===================  ==================================================
task       expected  engine               result
=========  ========  ===================  ==================================================
prove      pass      abc pdr, unbounded   pass, 18 s of process time (``make formal``)
reach      fail      abc pdr              fails, a countdown switch at the wrap of a frame
                                          whose countdown field was erased, with a commit
                                          pending, found at step 143 in ``make formal`` and
                                          at step 227 in an earlier run (abc pdr does not look
                                          for the shortest trace)
=========  ========  ===================  ==================================================

The ``reach`` task shows that the DR-17 case with a pending commit is reachable
under the assumption, so the ``prove`` task does not pass vacuously. Its abc
trace is not replayed, because ``yosys-witness`` stops on the harness's
witness map.
