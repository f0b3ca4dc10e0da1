Acquisition, tracking and parameter switching
=============================================

This chapter gives the rules that zk_sync, zk_pilot, zk_chest and zk_tmcc
follow together. The units' own chapters give their arithmetic.

Acquisition stages
------------------

Acquisition runs in the stages below. A stage starts when the stages it depends
on are locked, and a register force skips the stage it names.

=====  ===============================  ==========================  ===============================
stage  what is found                    unit                        starts after
=====  ===============================  ==========================  ===============================
1      mode, GI, coarse timing,         zk_sync                     reset or loss of stage 1
       fractional carrier offset
2      integer carrier offset           zk_pilot, applied by        stage 1
       (within +-32 carriers)           zk_sync
3      SP phase (one of four)           zk_pilot                    stage 2
4      TMCC sync word, frame and        zk_tmcc                     stage 2
       symbol index
5      parameters, decoding starts      zk_tmcc                     stage 4, at the next frame
                                                                    boundary
=====  ===============================  ==========================  ===============================

Stage 2 compares the fixed pilots of each symbol with those of the symbol
before. An integer offset of d carriers turns every carrier by d G / N cycles
from one symbol to the next (G the guard length, N the FFT size), so zk_pilot
scores each candidate offset with a measure that this common turn does not
change (doc/pilot.rst, Offset metric). The search needs neither the guard
interval nor an estimate of the turn, and the offset found is the same at
every guard interval. Each candidate sums the positions of both segment
layouts, because the layouts may not be known yet, and the positions that
carry a pilot in both count four times to keep the data carriers of a
coherent segment from burying its pilots.

TMCC detection does not wait for the SP phase. TMCC carriers are DBPSK
modulated across symbols and their positions are known per segment from the
pilot position table for both the coherent and the differential segment
layout, so stage 4 needs only the integer offset. Stage 3 runs beside it.
Until the parameters are known, zk_tmcc combines each segment's TMCC
carriers under the layout that the segment-type bits of its own TMCC name,
and the data carriers at the other layout's positions take no part
(doc/tmcc.rst, Segment layouts).

SP lock is required only while at least one received segment is coherent.
Until the TMCC segment-type bits are known, a failed SP search does not hold
back stage 4. Once they are known, a signal whose received segments are all
differential (13 DQPSK segments, or a DQPSK center segment received alone in
partial reception or on the small build) clears the SP requirement. Its timing
and window position are then tracked from the GI correlation and the CP, TMCC
and AC carriers, and the SP lock is not needed (Loss of lock).

Loss of lock
------------

Each lock detector counts consecutive failures and declares a loss only after
the programmed number, except the GI lock. Its monitor keeps a failure score
that failed blocks raise and good blocks lower, and a loss needs four times
the score while frame or SP lock holds (doc/sync.rst, Lock monitor). A loss
restarts every later stage. Pruning is lifted
while any required stage is below lock.

A loss of stage 1 reaches the later stages through ``STATUS.GI_LOCK``.
zk_sync clears its frequency integrator, which drops the integer offset
applied earlier, and zk_fft stops. zk_pilot clears the offset and SP locks
with their counts and forgets the stored symbol while the GI lock is low, so
stages 2 and 3 start again from the first symbol after the relock
(doc/pilot.rst, Loss of GI lock). zk_tmcc holds its sync search while the GI
lock is low, because the symbols missed during the loss would leave its
frame index wrong, so stage 4 is found again from the sync word and stage 5
follows at the next frame boundary with the set in use kept. Forced frame
timing is kept through a loss and must be committed again by firmware.

zk_demod_control restarts every layer when the GI, offset or SP lock falls or
zk_tmcc's frame timing (``o_frame_valid``) ends. The SP lock counts only while
it is required. Its fall while it is not required restarts nothing and does
not lift pruning, as when pruning to a differential center segment removes the
last SPs, so layer A streams on. The interrupt still reports it, because
``LOCK_LOST`` follows the ``STATUS`` lock bits and not the restarts
(doc/interface.rst, IRQ_STATUS). Firmware that re-acquires on ``LOCK_LOST``
need not do so in this case, which it can tell from ``STATUS``, where only
``SP_LOCK`` has fallen, and from the set in use, which has no coherent segment
among those received. An SP lock that becomes required while it is low, as
when partial reception on a differential center segment ends, is not a fall
either. It restarts nothing, so layer A streams on and B and C start with the
switch as usual.

Window position
---------------

zk_sync places the FFT window from the first path of zk_chest's delay profile,
bounded by its last path (doc/chest.rst, Path selection). Path positions are
reported on the fixed recovered-sample grid, which is the window position with
no move applied. zk_sync keeps the accumulated window offset, which is the
same value that zk_pilot derotates by, and computes a move as the wanted
position on that grid minus the accumulated offset (doc/sync.rst, Window
generation). A report that already reflects a move therefore asks for no
further move. The wanted position starts the window G/8 samples before the
first path, later if the last path would otherwise reach into the previous
symbol, and never outside the guard interval found by the correlation. Moves
are in whole samples and are tagged on the first symbol they affect. They are
rare by construction, because a move is made only when the wanted position
differs from the present target by more than the move margin, 2 samples
after reset.

Before the first report the window sits where the GI correlation put it,
and zk_chest filters with its unshifted filter. zk_sync times the window from
the leading edge of the correlation rather than its peak, so the first path
sits near G/8 on the fixed grid even for a long echo at the same level, whose
correlation is flat over the echo span. zk_chest reads the ambiguous delay
profile of such an echo with its first path near that position. Because
zk_chest's choice and zk_sync's move both come from the same report, and the
move is derotated by zk_pilot, a move never changes the profile that zk_chest
measures.

When the first path jumps later in mid-stream, as at a transmitter handover,
the GI correlation jumps with it. The lock monitor compares each block's
position with the previous passing block's, so the jump costs one failed
block, which the failure score absorbs. zk_chest's next report after the time interpolation
has flushed the old pilots (four symbols) gives the new first path, and the
window moves once. At GI 1/32 in mode 1 (G = 64) a path that moves 40 samples
late asks for want = 40 - 8 = 32, which the upper bound limits to 8, so the
window moves 8 samples later and then starts 40 samples before the new
first path, still inside its guard interval.

Countdown flywheel
------------------

zk_tmcc predicts the countdown field of every frame as the previous prediction
minus one. A received field confirms the prediction when it equals it. The
flywheel is trusted once two consecutive received fields have confirmed it.
When the prediction of a trusted flywheel reaches 0000, the switch is armed
for the wrap at the end of that frame whatever that frame's own field reads,
so one erased or corrupted field in the last frame neither misses nor delays
the switch. A field that disagrees with the prediction in two consecutive
frames resynchronizes the flywheel to the received value. A 1111 field with no
switch pending is the idle state. The field is complete at symbol 25, so arming
never races the frame boundary.

Current-set check
-----------------

The received current parameter set is compared every frame with the set in
use. A mismatch confirmed in two consecutive frames restarts the affected
layers, with a status bit and an interrupt. A single frame's mismatch changes
nothing.

Switches and epochs
-------------------

A switch is made by the countdown wrap or by a register commit, and each
raises an interrupt and increments the epoch. zk_tmcc publishes the source of
each epoch change (countdown or commit) with the set. The slot-map bank that
firmware marks ready names the source it is ready for, and zk_ts changes banks
only when a switch from that source reaches its output frame. A commit made
while a countdown switch is pending (for example a change to partial
reception) therefore keeps the prepared bank for the countdown wrap. The bank
state and the ready marks are in the register domain and survive DP reset.
