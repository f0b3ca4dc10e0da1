Outer decoder (zk_rs)
=====================

zk_rs takes the decoded bytes of up to three hierarchical layers from zk_vit
and delivers MPEG-2 transport packets to zk_ts. For each layer it finds the
sync bytes, undoes the byte interleaver and the energy dispersal, and sends
every 204-byte codeword through one RS(204,188) decoder shared by the layers.
A packet leaves only after it has been decoded, so its error flag is known on
its first byte.

.. code-block:: text

    i_byte -> input register -> sync lock, position (per layer)
           -> delay line RAM (per layer) -> energy-dispersal removal (per layer)
           -> syndromes (per layer) -> Berlekamp-Massey -> Chien root count
           -> packet ring (per layer) -> error values (Chien and Forney) -> o_pkt

The unit is split into ``zk_rs`` (wiring, seed table, events),
``zk_rs_deint`` (input, sync lock, frame start, delay lines),
``zk_rs_descramble``, ``zk_rs_syndrome``, ``zk_rs_bm``, ``zk_rs_chien``,
``zk_rs_forney`` and ``zk_rs_pktbuf`` (packet rings and output). Constants,
types and the GF(256) functions are in ``zk_rs_pkg``.

The byte interleaver, the energy-dispersal generator and the outer code are
those of "ISDB-T technical seminar (2007), Section 3: Transmission system".
This chapter defines the chain bit-exactly, so a model that follows it lists
the same packets, bytes and flags as the RTL for any input.

Ports
-----

=====================  ===  ==================  ===============================================
port                   dir  type or width       meaning
=====================  ===  ==================  ===============================================
``i_clk``              in   1                   clock
``i_rst_n``            in   1                   synchronous reset, active low
``i_dp_rst_n``         in   1                   datapath reset, active low
``i_byte_valid``       in   1                   input byte valid
``o_byte_ready``       out  1                   input byte accepted when high with valid
``i_byte_data``        in   8                   byte from zk_vit, earliest bit in bit 7
``i_byte_tag``         in   ``zk_btag_t``       layer, frame start, frame number, epoch, valid
``o_pkt_valid``        out  1                   packet byte valid
``i_pkt_ready``        in   1                   packet byte accepted when high with valid
``o_pkt_data``         out  8                   packet byte, sync byte first
``o_pkt_tag``          out  ``zk_pkt_tag_t``    layer, packet start and end, frame start,
                                                frame number, skip count, epoch, error
``i_restart``          in   ``LAYERS``          per-layer restart pulse
``i_switch``           in   ``LAYERS``          per-layer parameter switch, ends the stream in-band
``o_locked``           out  ``LAYERS``          per layer, sync lock held
``o_corrected``        out  ``LAYERS``          pulse, a packet was corrected
``o_uncorrectable``    out  ``LAYERS``          pulse, a packet was uncorrectable
``i_tbus_req``         in   ``zk_tbus_req_t``   table bus request
``o_tbus_rsp``         out  ``zk_tbus_rsp_t``   table bus response
=====================  ===  ==================  ===============================================

``LAYERS`` is ``zk_build_pkg::LAYERS``, 3 in the large build and 1 in the
small build. A byte whose tag has ``valid`` low, or whose layer the build does
not have, is accepted and discarded with no other effect.

Sync lock
---------

Each layer has its own lock state, which moves between three states on the
bytes of that layer only.

* Hunt. A byte equal to 0x47 is taken as a sync byte (position 0) and the
  layer goes to verify. A byte whose tag has ``frame_start`` is taken as a
  sync byte whatever its value, and the layer goes to held at once. Every
  other byte is discarded.
* Verify. Every 204th byte after the first sync byte is a sync position. A
  byte at a sync position must equal 0x47 exactly. The third sync byte in a
  row that matches (counting the first) moves the layer to held. A byte that
  does not match sends the layer back to hunt, and that byte is discarded.
* Held. A byte at a sync position is good when it differs from 0x47 in at most
  one bit. A good byte clears the miss count, and any other byte adds one. The
  fourth bad sync byte in a row sends the layer back to hunt and is discarded.

A byte's position is its distance from the last sync position, 0 to 203, and
it counts only bytes of the same layer. Positions are kept in verify and held.
``o_locked`` is high in held.

A multiplex frame holds a whole number of packets, and zk_vit starts a stream
only on a frame start (doc/demap.rst), so its ``frame_start`` byte always
falls on a sync position of the stream. Its value need not be 0x47. At the
start of a stream the bit-deinterleaver fill of zk_demap, and at DQPSK its
first symbol, are erasures, and the byte decoded from them is usually wrong.
The next sync bytes can be wrong as well. After acquisition the symbols
before the first frame carry no parameter set, so zk_chest keeps no pilots
from them and interpolates the first symbols of the frame in time from one
pilot per column (doc/chest.rst), which follows the channel less closely. A
layer of many segments decodes its first codewords from those symbols. The tag therefore places the lock without verify, and a
wrong placement is left through the held rule.

Byte deinterleaver
------------------

The transmitter sends the byte at position p of each 204-byte codeword
through branch (p - 1) mod 12 for p of 1 or more, and the sync byte through
branch 11, and it delays branch j by 17·j bytes of that branch. The receiver
delays branch j by 17·(11 - j) bytes of that branch, so every byte leaves
11·17·12 = 2,244 bytes (11 codewords) after it entered the transmitter's
interleaver. The sync byte on branch 11 passes straight through, so the sync
bytes keep their place in the stream and each sync position starts a
deinterleaved codeword.

Branches 0 to 10 of a layer share one RAM of 1,122 bytes. Branch j holds
addresses B(j) to B(j) + 17·(11 - j) - 1, with B(j) = 17·(11·j - j·(j - 1)/2),
and has its own pointer. A byte of branch j reads the address B(j) plus the
pointer, writes itself to the same address in the next clock, and advances the
pointer, which wraps after 17·(11 - j) bytes. The byte read is the
deinterleaved byte at the same position. Branch 11 has no storage. The RAM is
written in verify and held, and it sleeps in hunt, so its contents are
undefined after hunting. The frame rule below keeps such contents out of every
packet.

Frames
------

zk_vit marks with ``frame_start`` the first byte of a layer's multiplex frame.
The transmitter's delay adjustment makes the byte interleaver pair, with the
rest of the chain, delay each layer by whole frames, so that byte is at a sync
position and the codeword that leaves the deinterleaver there is the first
codeword of the frame. A ``frame_start`` counts when it is on a sync position
and the layer is in verify or held after the lock rule has taken that byte, so
the byte that ends hunting counts too. A counted ``frame_start`` makes its
codeword codeword 0 of a frame, numbers the codewords at the following sync
positions 1, 2 and so on, and gives the layer the tag's epoch and frame number
until the next counted one. A ``frame_start`` on any other byte is ignored.

The delay line is full from the eleventh sync position after the first sync
byte of the lock (the one found in hunt) onwards, because every branch then
holds only bytes written since the lock began. The layer starts to run at the
first sync position where the delay line is full and a frame start has been
counted since the lock began. Its first codeword there is codeword k of that
frame, and its packet carries ``frame_start`` with the skip count k. When
decoding starts at a frame boundary, the lock begins on the frame-start byte
and k is 11, so packets 11 onwards of the first frame are delivered. A frame
start counted on the full line gives k = 0. While the layer runs, every
counted frame start begins a frame with a skip count of 0.

The first bits of a started stream are decoded from the fill erasures of
zk_demap's bit deinterleaver (doc/demap.rst), so they are lost at every rate but
QPSK 1/2. Bytes of those bits on branch 0 leave in packet 11 of the first
frame, which is therefore usually corrected even on a clean signal (seven
bytes at 64QAM 7/8).

The layer runs until it returns to hunt, is restarted, or its stream ends at
a parameter switch. Every codeword whose
sync position falls while the layer runs is decoded and delivered, and no other
codeword is.

Energy dispersal
----------------

The generator is 1 + x^14 + x^15, a 15-stage register r1 to r15 whose output
r14 XOR r15 is also fed back into r1 as the register shifts one stage. The seed
is ``TABLE_ED_SEED`` index 0, bits [14:0], with bit 14 loaded into r1 and bit 0
into r15. The standard value 100101010000000 is 0x4A80, and with it the
register gives the bytes 0x03, 0xF6, 0x08, 0x34 first.

The register of a layer is loaded with the seed at byte 1 of codeword 0 of a
frame. Every byte at positions 1 to 203 of a codeword of the frame then takes
the next 8 output bits, the first in bit 7, and a decoded codeword's byte is
XORed with them. The codewords of a frame before the layer runs are not
decoded, but their bytes still advance the register. The sync
byte is sent as received and does not shift the register. Byte k of the c-th
codeword of a frame (c = 0 for the first, k of 1 to 203) is therefore XORed
with byte 203·c + k - 1 of the sequence. Parity bytes are descrambled like
data bytes.

Decoding
--------

The outer code is the RS(255,239) code over GF(256) with field polynomial
x^8 + x^4 + x^3 + x^2 + 1 and generator polynomial
(x - a^0)(x - a^1)···(x - a^15), a = 0x02, shortened to 204 bytes by 51 leading
zero bytes. The descrambled codeword, sync byte included as received, is the
polynomial r(x) = r_0·x^203 + r_1·x^202 + ... + r_203, where r_k is the byte at
position k.

The decoder is a bounded-distance decoder with t = 8. A received word within
eight byte errors of a codeword of the code is corrected to that codeword, and
every other received word is uncorrectable. A word with more than eight errors
that lands within eight of a different codeword is therefore corrected to that
one (a miscorrection that no decoder can detect).

The RTL computes the syndromes S_i = r(a^i), i = 0 to 15, by Horner steps as
the bytes arrive. The reformulated inversion-free Berlekamp-Massey algorithm
(25 cells, 16 iterations, one per clock) gives the locator Lambda of degree at
most 8, the evaluator Omega and the locator length L. A Chien search with 17
positions per clock counts the distinct roots of Lambda at x = a^(k + 52),
which is the root of an error at position k, over k = 0 to 203. The codeword
is correctable when L is at most 8 and the count equals L. The error value at
a root is x^16·Omega(x) / (x·Lambda'(x)), where x·Lambda'(x) is the sum of the
odd-degree terms of Lambda(x), and it is computed by a second, sequential
Chien search while the packet is sent. A GF(256) inverse table replaces the
divide.

Packet output
-------------

A decoded packet is 188 bytes long. Byte 0 is always 0x47. Bytes 1 to 187 of
a correctable codeword are its corrected bytes. Bytes 1 to 187 of an
uncorrectable codeword are the descrambled bytes as received, with bit 7 of
byte 1 (the transport error indicator) set. No packet is dropped.

=================  ==============================================================
tag field          value
=================  ==============================================================
``layer``          the packet's layer, on every byte
``packet_start``   byte 0
``packet_end``     byte 187
``frame_start``    every byte of the first packet delivered of a frame
``frame``          the frame number of the frame's ``frame_start`` byte
``skip``           with ``frame_start``, the packets of the frame before this one
                   that were not delivered (0 to 11), otherwise 0
``epoch``          the frame's epoch (the epoch of its ``frame_start`` byte)
``error``          every byte of an uncorrectable packet
=================  ==============================================================

The bytes of one packet are sent together. A layer's packets leave in order.
When several layers have a decoded packet waiting, the next one sent is that
of the first such layer after the layer sent last, in the order A, B, C.

``o_corrected`` pulses for a layer when a correctable codeword had at least one
error (in any of its 204 bytes), and ``o_uncorrectable`` pulses when a codeword
is uncorrectable. The pulse comes with the decoder's verdict, before the
packet is sent.

Restart and resets
------------------

``i_restart`` is taken one clock after it is seen. From then on the layer is
in hunt and is not running. A byte of the layer still waiting in the input
register then was sent before the restart and is dropped, including one
accepted in the clock of the pulse. The layer's codeword in
progress is discarded and its places in the packet ring are freed. A codeword
whose last byte had already left the input register is decoded and delivered.
Other layers are not affected. A layer that returns to hunt through the lock
rule stops in the same way, which can happen only at a sync position, so no
codeword is in progress then.

A pulse on ``i_switch`` marks the layer's stream as ending. The next byte of
the layer that carries ``frame_start`` is the first byte of a new stream: it
waits in the input register while the layer restarts as above, and is then
taken in hunt. Bytes of the layer before it, including those that arrive
after the pulse, belong to the old stream. zk_vit decodes a stream ended by a
switch to its end, and the old frame ends right before that byte, so the last
codeword of the old frame is complete and is delivered. A restart before the
frame-start byte cancels the switch.

``i_dp_rst_n`` low clears every piece of control state except the seed table.
It also clears the working registers of the Berlekamp-Massey, Chien and
Forney stages. Every codeword loads these before it uses them, so the reset
changes no result, but a netlist simulated from an unknown state then leaves
reset with them known (doc/synthesis.rst, Gate-level simulation).
While it or ``i_rst_n`` is low, ``o_byte_ready`` and ``o_pkt_valid`` are low,
and a packet that was being sent is cut off. ``i_rst_n`` also clears the seed
to 0 and the table bus response.

Seed table
----------

``TABLE_ED_SEED`` has one entry, index 0. A read returns the seed in bits
[14:0] and zeros above. A write stores bits [14:0] of the write data. The unit
is running while any layer is in verify or held, and a write while it runs is
answered with ``err`` and changes nothing. An index other than 0 is answered
with ``err``. Every request is answered in the clock after it appears, with
``ack`` high for one clock.

Rate and latency
----------------

Each byte of a layer in verify or held reads and then writes its delay line,
so the input takes one such byte every two clocks. Bytes discarded in hunt are
taken one per clock. The packet ring of a layer holds two packets (374 bytes,
without the sync and parity bytes). This covers the decoding time and a wait
behind another layer's packet on the output, so the input sustains one byte
per two clocks for one layer and for several layers, with no backpressure from
the output. The latency below runs from the clock in which the last byte of a
codeword leaves the input register to the transfer of its packet's first byte.

==============================================  ================  ===================  ===============
measurement (``make test``)                     test              rate                 latency
==============================================  ================  ===================  ===============
one layer, input and output always ready        ``throughput``    0.5000 bytes/clock   38 clocks
three layers in bursts of 1 to 199 bytes        ``throughput3``   0.5000 bytes/clock   38 to 271 clocks
==============================================  ================  ===================  ===============

The rate is counted from the first packet out to the last byte in, so it
excludes the hunt at the start. The longer latencies with three layers are
waits behind other layers' packets on the output.

Memories
--------

===================  ==========================  ======================================
RAM                  size                        use
===================  ==========================  ======================================
delay lines          ``LAYERS`` × 1,122 × 8      branches 0 to 10, asleep in hunt
packet rings         ``LAYERS`` × 374 × 8        bytes 1 to 187 of two codewords
===================  ==========================  ======================================

Both are ``zk_spram`` instances. The packet rings are below 4,096 bits and so
are built from flops. An output FIFO of 8 bytes in flops takes the packet bytes.
A ring read is issued only when its byte has a place reserved in the FIFO, so
the read pipeline never stalls.

Verification
------------

The testbench ``dv/tb/zk_rs`` runs on the large build. Its generator builds
188-byte packets with random payload, encodes them with reedsolo
(``RSCodec(16, fcr=0, prim=0x11d, generator=2)``, whose shortened codewords are
those of the code above), applies energy dispersal and byte interleaving per
layer, injects byte errors, and starts each layer's stream at an arbitrary
byte. Its receive side follows this chapter and decodes with reedsolo. The
testbench drives the layers interleaved in random bursts, with random valid
and ready unless measuring the rate, and checks every byte and flag of every
packet, the event counts and the table answers.

========================  ==============================================================
test                      case
========================  ==============================================================
``single``                one layer, 0 to 12 errors per codeword
``three``                 three layers
``errors``                two layers, mostly 7 to 30 errors per codeword
``miscorrect``            codewords 9 errors from the sent one and 8 from another, and
                          codewords whose locator length is 16
``lock``                  one-bit errors in sync bytes while held, five in a row once
``lock_loss``             four bad sync bytes in a row (lock lost and found again), and
                          three in a row (lock kept)
``fill``                  first frame start one codeword before the delay line is full
                          (delivered from codeword 1 with skip count 1) and when it is
                          just full (skip count 0)
``first_frame``           the lock begins on a frame-start byte, packets 11 onwards of
                          the first frame delivered
``first_frame_erased``    the same with the frame-start byte received as 0x00
``first_frame_syncs``     the same with the next two sync bytes also received as 0x00
``restart``               restart of one layer in mid-traffic
``restart_held``          a restart 40 bytes before a frame start, with a 0x47 of the old
                          stream accepted in the clock of the pulse, the frame delivered
``restart_wrap``          a restart at parity byte 195 of a codeword whose bytes 1 to 187
                          fill the second half of the ring, so the freed places wrap
                          back past the ring's end
``switch``                a stream of one layer ended by a switch at a frame end, the
                          pulse 500 bytes ahead, its last codeword delivered, then a new
                          stream from a 0x00 frame-start byte, packets 11 onwards
``table``                 seed writes while running (refused) and reads
``dp_reset``              datapath reset in mid-traffic, a byte in the first clock after
``reset``                 reset in mid-traffic, seed reloaded after it
``reset_byte_first``      reset between two bytes of three layers, a byte in the first clock
                          after it, the seed reloaded after that byte
``backpressure``          three layers with the output ready 12% of clocks
``discard``               bytes with the tag's valid low or of no layer mixed into three
                          layers (about 8% of offers, at least 100), none of them delivered
``throughput``            rate, one layer
``throughput3``           rate, three layers
========================  ==============================================================

The bench ``dv/tb/zk_rs_small`` runs the same testbench on the small build
(one layer) in ``make test``, with the one-layer tests ``single``,
``single_errors``, ``miscorrect``, ``single_lock``, ``single_dp_reset``,
``single_reset``, ``throughput`` and ``single_first_frame``.
