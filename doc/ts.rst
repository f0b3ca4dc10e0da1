TS output stage (zk_ts)
=======================

zk_ts takes the decoded packets of up to three layers from zk_rs, holds them
in one pool of packet places shared by the layers, and sends them on the
AXI4-Stream output in the order of the multiplex frame. The order comes from a slot map loaded by firmware, and
the pace comes from the recovered sample strobe, so the output rate follows
the transmitter. Slots without a packet are filled with null packets.

.. code-block:: text

                                        +-- list A --+
    i_pkt --> input (pairing, drop) --> pool --- list B --+--> sender --> o_ts
                                        +-- list C --+      ^
    i_sample_strobe, i_frame_start --> slot timer --------+
    i_tbus_req <--> slot map (two banks) -----------------+

The unit is split into ``zk_ts`` (input side and wiring), ``zk_ts_queue`` (the
pool with its free list and layer lists), ``zk_ts_timer``, ``zk_ts_slot_map``
and ``zk_ts_sender``.

Ports
-----

=======================  ===  =================  ==============================================
port                     dir  type or width      meaning
=======================  ===  =================  ==============================================
``i_clk``                in   1                  clock
``i_rst_n``              in   1                  reset, synchronous, active low
``i_dp_rst_n``           in   1                  datapath reset, low while either reset is active
``i_pkt_valid``          in   1                  packet byte stream from zk_rs
``o_pkt_ready``          out  1
``i_pkt_data``           in   8
``i_pkt_tag``            in   ``zk_pkt_tag_t``
``i_sample_strobe``      in   1                  one recovered sample (from zk_sync)
``i_frame_start``        in   1                  pulse, the strobe with it or the next one is
                                                 the first sample of a received frame
``i_frame``              in   ``zk_frame_t``     number of that frame, with ``i_frame_start``
``i_epoch``              in   ``zk_epoch_t``     epoch of that frame, with ``i_frame_start``
``i_mode``               in   ``zk_mode_e``      transmission mode
``i_gi``                 in   ``zk_gi_e``        guard interval
``i_output_delay``       in   8                  output delay in symbols, 0 to 203 (register)
``i_switch_source``      in   2                  source of the switch that opened the epoch
                                                 whose low bit is the index (0 countdown,
                                                 1 register commit)
``i_bank_active``        in   1                  active slot-map bank (zk_regs)
``i_bank_ready``         in   2                  per bank, marked ready by firmware
``i_bank_source``        in   2                  per bank, the source it is ready for
``o_bank_switch``        out  1                  pulse, the output changed banks
``o_bank_new``           out  1                  the new active bank, with the pulse
``o_bank_error``         out  1                  pulse, a switch found no bank ready for it
``o_drop``               out  3                  pulse per layer, a packet was dropped at the
                                                 queue input
``o_late``               out  3                  pulse per layer, a late packet was discarded
``i_tbus_req``           in   ``zk_tbus_req_t``
``o_tbus_rsp``           out  ``zk_tbus_rsp_t``
``o_ts_tvalid``          out  1                  AXI4-Stream output
``i_ts_tready``          in   1
``o_ts_tdata``           out  8                  sync byte first
``o_ts_tlast``           out  1                  byte 188 of a packet
``o_ts_tuser``           out  3                  [1:0] layer or 3 for a null, [2] error
=======================  ===  =================  ==============================================

zk_regs counts the ``o_drop``, ``o_late`` and ``o_bank_error`` pulses and
turns them into status bits and the interrupt. It applies ``o_bank_switch`` to
the bank state (new active bank, ready mark of that bank cleared) in the cycle
after the pulse.

Queue pool
----------

The packets of every layer are held in one pool of ``TS_QUEUE_PACKETS`` x
``LAYERS`` places (192 in the large build, 16 in the small build). The places
are in one ``zk_spram`` of 16-bit words, two bytes to a word and 94 words to a
place, so place p starts at word 94 x p. A free list holds the free places, and each
layer has a list of the places it holds, oldest first. The lists are linked
lists. Every place is in exactly one list, so one link per place (the next
place of its list) serves them all, and each list is kept as a head, a tail and
a count. Beside the link, each place holds its packet's flags: the error flag,
the frame number and the skip count. Links and flags are 192 x 8 and 192 x 7
bits of flops in the large build, both below the 4,096-bit limit for flops.

A packet's first byte takes the place at the head of the free list and appends
it to its layer's list. A place returns to the tail of the free list when the
last word of its packet has been read for the output, or when the sender
discards it as late. A packet counts as present for its layer once its last
word has been written, and only whole packets are read. Every place is thus
either free or held by exactly one layer, and the free count plus the places
held by all layers is always the pool size. A place taken and a place
released in the same clock write two different links, those of the layer's
tail and of the free list's tail. A reset or DP reset links every place in
order into the free list, leaving out the place of a packet in flight.

The input accepts a byte in every cycle, except the second byte of a word
while the word before it still waits for the RAM port. The output's reads have
priority on the port, and the sender reads at most one word per two clocks
over a packet, so the input can sustain one byte per two clocks under any
output load, which is the zk_rs rate.

The place-to-address product is formed in a register stage of its own. For
writes it is formed the clock after a place is taken, which is before the
packet's first word can be written. For reads each layer keeps the base
address of its head place, updated the clock after the head moves, and a read
can start no earlier than the clock after that.

The pool is first come, first served, with no share reserved for any layer.
In steady operation the pool holds about the sum of R x L over the layers
(see Pacing and stalls), at most 123 places at the worst configuration, so
places are left over. A layer cannot be starved while the output runs,
because the sender drains every layer at its own slot rate whatever the
others hold. The pool only fills during a sink stall longer than it absorbs,
and then the packets of every layer that arrive while it is full are dropped
alike, in proportion to the layers' rates.

Drop rule
---------

A packet whose first byte finds no free place in the pool is dropped whole.
Its 188 bytes are accepted and discarded, and ``o_drop`` pulses once for its
layer in the cycle after its first byte. A place released in the same cycle
as the first byte is not yet free for it. A packet for a layer the build does
not have is dropped the same way. Nothing else drops a packet at the input.

Slot timer
----------

A received frame starts at the first strobe of ``i_sample_strobe`` at or after
an ``i_frame_start`` pulse.
At the top, the pulse is the frame-start carrier leaving zk_pilot. The output
frame starts ``i_output_delay`` symbols after each received frame start,
counted in strobes, with a symbol of N + N x GI samples for the FFT size N of
``i_mode`` in the build and the guard fraction of ``i_gi``. The delay must
cover the latency of the slowest layer, so every layer's first packet of the
frame has arrived when the frame starts. The output frame takes the number
``i_frame`` and the epoch ``i_epoch`` of the received frame whose start began
its delay. Slot 0 falls
due at the strobe that starts the output frame, and each further
slot ``SLOT_SAMPLES`` strobes after the one before (408 in the large build, 51
in the small build), up to the number of slots in a multiplex frame.

====  =======  =======  ========  ========
mode  GI 1/4   GI 1/8   GI 1/16   GI 1/32
====  =======  =======  ========  ========
1     1,280    1,152    1,088     1,056
2     2,560    2,304    2,176     2,112
3     5,120    4,608    4,352     4,224
====  =======  =======  ========  ========

When the timer has made every slot of a frame due, it waits for the next
output frame start. If an output frame starts before every slot of the
previous frame has fallen due, the remaining slots of that frame fall due at
once, so the sender always works through whole frames. Mode and GI are taken
at each output frame start and must only change across a DP reset.

Slot rule
---------

The sender works through the slots that have fallen due, in order, one at a
time. For each slot it reads the entry of the slot map in the bank in use for
the frame, at the slot's index in the frame. The entry names a layer, and the
slot is filled as follows.

* Entry 3 sends a null packet with ``tuser`` 3.
* A layer whose queue holds a packet of the current output frame sends that
  packet, with ``tuser[1:0]`` the layer and ``tuser[2]`` its error flag.
* Otherwise the slot sends a null packet with ``tuser`` 7 (the packet is late).

A null packet is 0x47, 0x1F, 0xFF, 0x10 followed by 184 bytes of 0xFF
(PID 0x1FFF). ``tuser`` is constant over the 188 bytes of every packet.

Which packet belongs to the current frame is decided per layer from the frame
number of the packet (``frame`` of its tag) and that of the output frame. When
the sender reaches slot 0 of a frame, it takes the number of the newest output
frame the timer has started. At a slot of a layer, the head packet of the
layer is compared with it modulo 4.

* A head packet 1 or 2 frames behind (difference 3 or 2) belongs to an earlier
  frame. It is discarded, with an ``o_late`` pulse, one per clock, until the
  head is of the current or the next frame or the queue is empty.
* A head packet of the current frame is sent, unless its skip count is larger
  than the number of slots the layer has had in this frame before this one.
* Otherwise the slot gives a late null (``tuser`` 7). That covers an empty
  queue, a head packet of the next frame (difference 1), which is kept, and a
  packet that waits for its own slot.

The skip count is nonzero only on the first packet of a frame that zk_rs
entered part way, when decoding starts or restarts (doc/rs.rst). Its packet k
then leaves in the layer's slot k of the frame, and each earlier slot of the
layer gives a late null. The layer's slot count saturates at 15, above the
largest skip count of 11.

A packet that misses its slot is therefore sent in the layer's next slot, the
layer's later packets of that frame each move one slot later, and whatever is
left of the frame when the layer's first slot of the next frame comes is
discarded and counted. This holds for the frame's first packet too, so a late
frame-start packet delays its own frame by one slot and never moves the layer
to the next output frame. Every frame starts aligned again at its layer's first
slot. Packets dropped at the input leave nothing in the pool, so the later
packets of their frame take the slots of the dropped ones and leave early,
until the layer is aligned again at the next frame.
The output delay must still cover the slowest layer's latency, or every frame
of that layer starts late.

Note that after a stall longer than a whole frame, the sender reaches a frame
after the timer has started the next one and takes the newer number, as it
does for the epoch. That frame then sends the next frame's packets in its
slots, and the output is aligned again from the first frame the sender reaches
in time.

Pacing and stalls
-----------------

The sender starts a packet only for a slot that has fallen due. With the sink
ready it sends one byte per clock, and it finishes each packet before it reads
the map for the next slot, so back to back packets start about 196 clocks
apart, eight clocks of slot handling after each packet. A slot lasts 19,584
clocks at the nominal sample spacing, so the output is idle for most of each
slot.

While the sink holds ``i_ts_tready`` low, due slots accumulate. When the sink
resumes, the sender sends them back to back until it has caught up with the
slot timer, and then follows the timer again. The order of the output never
depends on a stall.

During a stall the pool fills at the sum of the layers' packet rates. A layer
whose packets arrive a time L ahead of their slots holds about R x L packets
at its rate R before the stall, and one more packet is being written, so a
stall of T is absorbed without loss while the sum of R x (L + T) over the
layers, plus one, is at most the pool size. L is about the output delay less
the layer's own decoding latency.

.. list-table::
   :header-rows: 1
   :widths: 44 14 10 14 12

   * - configuration (GI 1/32, nominal spacing)
     - R (pkt/s)
     - delay
     - R x L
     - stall
   * - one layer, 13 segments 64QAM 7/8, large build
     - 15,449
     - 2 sym
     - 8 pkt
     - 11.8 ms
   * - A 1 segment QPSK 1/2 and B 12 segments 64QAM 7/8
     - 226 and 14,260
     - 33 sym
     - 0.27 and 122.3 pkt
     - 4.7 ms
   * - one layer, 1 segment 64QAM 7/8, small build
     - 1,188
     - 3 sym
     - 0.9 pkt
     - 11.8 ms

The second row is the worst configuration. The first packet of a frame of
the slowest layer A is whole one packet of decoded bits after the frame start
(17 mode-1 symbols for one QPSK or DQPSK 1/2 segment) and leaves zk_vit one
Viterbi block fill later (about 11 symbols). With four symbols for zk_rs and
scheduling this forces a delay of 33 symbols, which the fast layer B spends
in the pool. The pool of 192 places absorbs 4.7 ms there, against the 2 ms
required, and 11.8 ms at the highest TS rate (first row). The figures come from the formula above with a
slot rate of 19,919 per second. The ``zk_ts`` bench of ``make test`` checks a
2 ms stall at both configurations with no loss, B holding more than 128
places while A streams (``pool_shared``), and the drop rule once the pool is
full (``pool_full`` and ``stall_long``). Each test prints the most places
each layer held. In ``stall_2ms_mixed`` B holds at most 152, more than a
private 64-packet queue could, and in ``pool_shared`` at most 163.

Change of receive choice
------------------------

The frame-start carrier leaves zk_pilot after zk_fft has transformed and read
out the frame's first symbol. While the receive choice stays, this latency is
fixed in clocks, and the slot grid keeps a fixed distance from the received
samples. A pruned symbol takes zk_fft fewer clocks than a whole one
(doc/fft.rst), so a change of ``PARTIAL_RX`` that takes effect
(doc/interface.rst, Partial reception) moves the received frame start, and
the slot grid steps once. zk_ts does not pad its latency to hide the step.

Into partial reception the grid steps earlier, and out of it later. The step
falls at slot 0 of the first output frame whose frame-start symbol zk_fft
transformed with the new choice. zk_fft takes the choice when it starts to
collect a window, before that symbol reaches zk_tmcc and opens the new epoch,
so zk_demod_control drives pruning as follows:

* Out of partial reception, pruning stops as soon as whole-band reception is
  committed. Symbol 0 of the new frame is transformed whole, and the step
  falls at slot 0 of the first output frame of the new epoch, the frame that
  also takes the new slot-map bank.
* Into partial reception, pruning starts with the first window collected
  after the switch, because the symbols of the old frame still carry B and C.
  Symbol 0 of the new frame is transformed whole, and the step falls at slot
  0 of the next output frame.

This holds while the commit is written as doc/interface.rst (Partial
reception) requires. From the step on every slot falls due the same number
of samples earlier or later than on the old grid, and no slot before it
moves. The sender still takes the slots in order, so the step
loses, repeats or reorders no packet. A step earlier by more than one slot
(``SLOT_SAMPLES``) makes the slots of the old frame still to come fall due at
once, as under `Slot timer`_.

With T clocks between input samples, the step is at most

.. code-block:: text

    B = ceil(D / T) + 1  samples

where D is the difference of zk_fft's clocks for a whole and a pruned symbol
at the top's prune margin of 32 carriers. D is the reads saved by the pruned
passes plus the carriers not read out (K against S + 64), both from
doc/fft.rst (Pruning), and equals the difference of the busy clocks measured
there. The added sample is the strobe on which each received frame start is
taken.

The FFT window does not add to the step. zk_chest's delay profile changes
between the whole-band and the narrow job with the receive choice, and the
first report of the other width only sets a new reference for zk_sync's
window placement (doc/sync.rst, Window generation). A move of the paths
themselves near the switch moves the window as at any other time, and that
move adds to the step.

====  ==========  ==============  ==============
mode  D (clocks)  B at T = 48     B at T = 24
====  ==========  ==============  ==============
1     3,609       77              152
2     5,505       116             231
3     16,545      346             691
====  ==========  ==============  ==============

Samples here are strobes of ``i_sample_strobe``, which differ from the input
samples only by the sampling offset. The small build prunes every symbol, so
its grid never steps. Pruning lifted below lock (doc/acquisition.rst) moves
the grid in the same way, but the loss of lock restarts every layer.

The top-level tests ``hier_partial_switch`` and ``hier_partial_leave`` check
at T = 24 that the grid steps exactly once, at the slot given above (slot 0 of
the second output frame of the new epoch into partial reception, of the first
out of it), in the direction above and by at most B, and that every packet of
layer A equals the model's across the step.

Bank switching
--------------

The slot map has two banks. The bank state (active bank, and per bank a ready
mark and the switch source it is ready for) is in zk_regs and survives DP
reset. The epoch of an output frame is that of its received frame (see
`Slot timer`_). At the top it is the epoch of zk_pilot's frame-start carrier,
under which every unit decodes the frame, so it does not depend on when the
frame's first packet arrives. When the sender reaches slot 0 of a frame, it
compares the frame's epoch with that of the frame it reached before.

* The first frame after a reset or DP reset keeps the active bank.
* An unchanged epoch keeps the bank in use.
* A changed epoch is a switch whose source is ``i_switch_source`` at the
  epoch's low bit. If the inactive bank is marked ready for that source, the
  frame uses it from slot 0 and ``o_bank_switch`` pulses with ``o_bank_new``.
* If the inactive bank is not marked ready, or is ready for the other source,
  the frame keeps the old bank, the prepared bank keeps its mark, and
  ``o_bank_error`` pulses. A bank prepared for a countdown switch is therefore
  never taken by a register commit, and the reverse.

Slot-map table
--------------

The table ``TABLE_SLOT_MAP`` has index bank x 8,192 + slot and holds the
layer in data bits [1:0] (0 A, 1 B, 2 C, 3 null). The RAM packs 16 entries
into a 32-bit word, so a write is a read followed by a write. Reads return
the entry in bits [1:0] with the other bits zero.

=====================================================  ==============================
request                                                answer
=====================================================  ==============================
read of either bank                                    ``ack`` with the entry
write while the output is not running                  ``ack``, entry written
write to the bank not in use while running             ``ack``, entry written
write to the bank in use while running                 ``ack`` and ``err``, no change
index 16,384 or above                                  ``ack`` and ``err``, no change
=====================================================  ==============================

The output is running from its first output frame after a reset or DP reset
until the next reset or DP reset. The sender has priority on the RAM port,
which it uses for one read per slot, so a request waits at most a few
clocks. The table bus is served under DP reset and not under ``i_rst_n``.

Resets
------

``i_rst_n`` resets every control flop. ``o_ts_tvalid`` is low while it is
low, so no transfer takes place on the output during reset, and ``o_pkt_ready``
is low too.

``i_dp_rst_n`` resets the timer, the sender's slot state, the input side and
the pool, and discards every packet not yet started on the output. The
packet already started on the AXI port is exempt. Its place stays at the head
of its layer's list, and its read position, remaining bytes and ``tuser`` are
kept, while every other place returns to the free list. The packet finishes
with its real bytes and flags, and ``o_ts_tvalid`` is held through every remaining
handshake. The port then goes idle. A packet counts as started once its first
byte has been presented on ``o_ts_tdata``. The input accepts nothing while
``i_dp_rst_n`` is low. The slot-map contents and the table bus are kept.

Outcomes
--------

=========================================  ================================================
event                                      outcome
=========================================  ================================================
uncorrectable packet (error flag)          sent in its slot with ``tuser[2]`` set
packet not complete by its slot            late null (``tuser`` 7), packet sent one slot
                                           later, frame realigned at the next frame with
                                           ``o_late`` per discarded packet
no free place at a packet's first byte     whole packet dropped, ``o_drop``
sink stall                                 due slots sent back to back on resume
epoch change, bank ready for its source    bank switch at that output frame, ``o_bank_switch``
epoch change, bank not ready for it        old bank kept, ``o_bank_error``
write to the bank in use while running     ``err``, no change
DP reset                                   packet in flight completes, port idle
=========================================  ================================================

Verification
------------

The ``zk_ts`` bench (``python3 dv/run_tests.py zk_ts``, large build) drives
packet streams from a slot-level model of the multiplex in
``dv/tb/zk_ts/gen.py``. The model places each layer's packets evenly in the
frame, lets every packet arrive a fixed lead ahead of its slot, and writes the
expected output slot by slot from the rules above. Every test runs in mode 1
with one sample strobe per clock, 48 times the nominal
rate, so a slot lasts 408 clocks and a stall is stated in slots (2 ms is 39.8
slots, rounded up to 40). All but ``gi_quarter`` run at GI 1/32 (1,056 slots). The model numbers the received frames from 3, so the
2-bit frame number wraps in every test. Every test drives a random ``i_ts_tready`` and
checks each packet's 188 bytes, ``tuser`` and ``tlast``, the order against
the model, that no slot leaves before it falls due and that the output keeps
up with the slot timer outside stalls, and the AXI4-Stream rules by
assertion. It also checks at every first byte that ``o_drop`` pulses exactly
when the pool has no free place, and records the most places each layer
holds.

============================  ===========================================================
test                          case
============================  ===========================================================
one_layer                     13 segments 64QAM 7/8 (819 packets per frame)
two_layers                    A 1 segment QPSK 1/2, B 12 segments 64QAM 7/8
three_layers                  A 1 segment QPSK 1/2, B 7 segments 16QAM 3/4, C 5 segments
                              64QAM 7/8, sink ready half the time
errors_flagged                30% uncorrectable packets, ``tuser[2]`` on each
stall_2ms                     40-slot stall at the highest TS rate, no loss
stall_2ms_mixed               40-slot stall at the worst configuration (33-symbol delay),
                              no loss
stall_long                    330-slot stall at the highest TS rate, which fills the
                              pool, whole packets dropped and counted, every packet
                              accounted for, exact output from the next frame
pool_shared                   A 1 segment 64QAM 7/8 and B 12 segments 64QAM 7/8 at a
                              12-symbol delay, 165-slot stall, B holds at least 128
                              places while A streams, no loss
pool_full                     the same layers with a 300-slot stall, the pool fills and
                              both layers drop whole packets, every packet accounted
                              for, exact output from the next frame
late_packet                   a packet 30 slots late, late null, one packet discarded at
                              the next frame
frame_early                   a frame boundary five slots early
late_frame_start              layer A's frame-start packet 30 slots late, sent in the
                              layer's next slot, the frame one slot late and aligned
                              again at the next frame
part_frame                    frame 0 of layer A starts at its packet 11 (skip count
                              11), late nulls in the layer's first 11 slots
first_frame_missing           nothing of frame 0 for layer A, whose frame-1 packets
                              arrive during output frame 0 and wait for their frame
bank_switch                   bank 1 loaded while running and marked for a countdown,
                              switch at the frame of the new epoch, refused write to the
                              bank in use
bank_unrelated                register commit with bank 1 marked for a countdown (error,
                              bank kept), then the countdown takes it
bank_not_ready                epoch change with no bank ready (error, bank kept)
bank_dp_reset                 DP reset after a switch, the switched bank stays in use
first_epoch_late              layer A alone, its frame 0 delivered from packet 11
                              (skip count 11), which arrives after output frame 0 has
                              started, then an epoch change at frame 1 with bank 1
                              ready, switch at frame 1
first_epoch_late_not_ready    the same with no bank ready, ``o_bank_error`` at
                              frame 1 and bank 0 kept
first_epoch_late_dp_reset     the same after a DP reset, frame 3 from packet 11
                              and the switch at frame 4
restart_switch                a countdown switch at frame 2 changes layer A from 12 to
                              24 packets a frame in bank 1, its new stream from packet
                              11 arrives after output frame 2 has started, switch at
                              frame 2 with no late or dropped packet
restart_switch_commit         the same for a register commit that restarts A and B
dp_reset                      DP reset with the sink stalled mid-packet, packet completes,
                              port idle, first byte and frame start in the first cycle
                              after the reset
rst                           ``i_rst_n`` alone mid-traffic, table write in the first
                              cycle after it
dp_reset_traffic              dp_reset with the DP reset while a packet streams in
rst_traffic                   rst with the reset while a packet streams in
idle_enables                  no flop enable, RAM chip enable or clock-gate enable in
                              2,000 idle clocks after reset and table loading, then
                              the layers of two_layers
gi_quarter                    two_layers at GI 1/4, 1,280 slots per frame
delay_zero                    output delay 0, slot 0 due at the received frame start,
                              layer A's 12 slots from slot 8 on
dp_reset_place0               dp_reset stalled on the packet in place 0 of the pool
                              after every place was taken once, exact output from the
                              restart
============================  ===========================================================

``gen.py`` also holds the small-build tests (``small_*``), which the
``zk_ts_small`` bench runs with the small build package and one strobe per
eight clocks (``python3 dv/run_tests.py zk_ts_small``). They cover one layer,
a 2 ms stall, a 300-slot stall that fills the 16 places, a DP reset, an
unrelated bank switch and a restarting switch (``small_restart_switch``, 36
and 63 packets a frame).

The proof ``formal/ts/ts_queue.sby`` (``sby -f ts_queue.sby`` in that folder)
covers the pool at two layers, three places and two words per packet, driven
by a writer and a reader shaped like the input side and the sender, with free
choices of layer, timing, discards and datapath reset. The writer numbers each
layer's packets and writes the layer, number and word index into every word.
It may take a place while the last word of the packet before still waits, as
the input side can. The reader reads or discards one layer's head at a time,
and a packet once read from is exempt from the datapath reset.

===========  ==========================================================  ===================
task         property                                                    depth
===========  ==========================================================  ===================
``lists``    every head packet read or discarded carries the flags of    unbounded (abc pdr)
             the next packet taken on its layer since the last reset,
             each layer's head flag and the full flag match the number
             of packets held
``words``    the same, and every word read is the next word of the next  20 steps (abc bmc3)
             packet taken on its layer
===========  ==========================================================  ===================

The flags carry the two low bits of the packet's number, which tell apart any
four consecutive packets of a layer, one more than a layer can hold. So the
``lists`` task shows without a bound that no packet is lost, duplicated or
reordered within a layer. The word check needs an invariant over the RAM
contents that abc pdr did not find in 15 minutes, so it is bounded. The
writer needs four steps per packet after the two reset steps, so twenty steps
reach a full pool and a released place taken again. The proof does not cover
the sender's slot rules or the input's drop decision, which the bench covers.
With the linked lists of the pool, the ``lists`` task took 12 minutes and the
``words`` task 24 minutes of process time on a shared machine.

The proof ``formal/ts/ts_sender.sby`` covers zk_ts_sender with three layers.
The slot timer, the slot map, the bank state, the sink's ready and
``i_dp_rst_n`` are free. Each layer's queue is modelled as zk_ts_queue
presents it and ``ts_queue.sby`` proves it: whole packets in order, free head
flags held until the head leaves at its last word read or at a purge, and
free arrivals. A DP reset discards every packet of the model except an exempt
head, as the pool does. Every word read carries its layer, its packet's number
and its index in the packet. The harness counts, per layer, the packets
accounted for: sent (first byte taken), counted by an ``o_late`` pulse, or
discarded by a DP reset. A discarded head may have been read from, so its
number is never given to a later packet, and a word of it sent later would
fail the check.

.. list-table::
   :header-rows: 1
   :widths: 14 62 24

   * - task
     - property
     - depth
   * - ``prove``
     - Every packet on ``o_ts`` has 188 bytes, ``tlast`` on the last and one
       ``tuser``, and a null packet carries the null bytes. A layer's packet
       carries exactly the words 0 to 93 of one head packet of that layer,
       and that packet is the layer's next one after those sent, counted by
       ``o_late`` or discarded by a DP reset. Only a present packet is read,
       only the packet on the port is exempt, and a purge only hits a present
       head. A beat stalled by the sink stays on the port unchanged, and from
       a packet's first byte taken to its last ``o_ts_tvalid`` stays high. No
       first byte is presented in the clock after DP reset was low. In that
       clock ``o_running``, ``o_late``, ``o_bank_switch`` and
       ``o_bank_error`` are low, and the first map read after a DP reset is
       of slot 0. At the map read of every slot 0 ``o_bank_switch`` or
       ``o_bank_error`` pulses, never both, exactly when the frame's epoch
       differs from that of the frame reached before it since the DP reset
       (`Bank switching`_), and the frame reads the active bank unless it
       switched.
     - unbounded (k-induction, smtbmc with yices, depth 4)
   * - ``sanity``
     - must fail: each layer's packets expected one ahead
     - fails at step 11 (bmc, 20 steps)
   * - ``dp_sanity``
     - must fail: a DP reset also discards the packet whose first byte is
       on the port
     - fails at step 12 (bmc, 24 steps)
   * - ``dp_stall``
     - must fail: no beat is stalled across a DP reset
     - fails at step 10 (bmc, 24 steps)
   * - ``bank_sanity``
     - must fail: the epoch of the last frame reached kept across a DP reset
     - fails at step 8 (bmc, 16 steps)

So no packet of a layer is sent twice, reordered, mixed with another or lost,
except a purged one, which is counted, and those that a DP reset discards
before their first byte is on the port. A packet whose first byte is on the
port when DP reset falls finishes with its own words and ``tuser``, one byte
per clock while the sink is ready, and the port then stays idle until DP
reset rises. The k-induction states the sender's byte, word and read-buffer
relations as further assertions, which are proved with it. Together with the
``lists`` task of ``ts_queue.sby`` this shows the order from the pool to
``o_ts``.

The proof ``formal/ts/ts_input.sby`` covers the input side of the whole zk_ts
at two layers and two places, with the sender, slot timer and slot map cut
and a reader shaped like the sender in their place. The reader may read from
a packet without keeping it, as the sender does before the packet's first
byte is on the port, and a DP reset then discards that packet. Every packet
offered is stored with its own layer and flags when a place is free and its
layer is built, and dropped otherwise. A place released in the same clock is
not free. Each drop pulses ``o_drop`` once and raises the drop count of
``zk_regs_counters`` by exactly one until it saturates, and every word of a
stored packet is written once, in order, in its own place. The ``prove`` task
holds without a bound (k-induction, depth 4), and the ``gated`` task proves
the same with the clock gate's own latch model in place of an open gate
(depth 8 of the global clock). The ``pool_gated`` task adds the read path
with the gate model: every word read is the next word of the packet the
reader takes, and every place a list holds keeps the words written so far of
the packet its flags name. It holds without a bound (k-induction, depth 8 of
the global clock) with the queue's gate in place, and ``pool_miss`` must
fail, a gate that may stay shut while a packet is written. ``words_ahead``
must fail too, every word read expected from the packet one ahead, which
shows that the word check is reached. The queue's gate is open only in the
clocks of its activity (doc/power.rst) and at an edge of DP reset, with no
clock after them, and ``pool_gated`` covers DP reset with a packet kept or
discarded under that gate.
The end-to-end property of the whole unit rests on the three proofs and the
bench. The framing and accounting rules also stand as concurrent assertions at
the end of ``zk_ts_sender`` (``a_packet_length`` to ``a_late_counted``), which
the ``zk_ts`` bench runs, and the stream rules as ``a_tvalid_held`` and
``a_tdata_stable``. The DP reset rules of the sender proof and the word check
of ``pool_gated`` have no concurrent assertion in the RTL (doc/verification.rst,
Known issues). The packet numbers exist only in the harness, so in
simulation the order of the packets is the bench's own comparison.
