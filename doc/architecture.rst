Architecture
============

zelkova-demod takes 12-bit baseband samples from the tuner's decimator and
delivers the MPEG-2 transport stream of up to three hierarchical layers of an
ISDB-T signal. It runs on one clock, ``i_clk``, at 390.1 MHz. The datapath is a
chain of twelve units joined by valid/ready streams, with zk_regs serving APB4
and a table bus beside it.

.. code-block:: text

    i_bb -> zk_sync -> zk_fft -> zk_pilot -> zk_chest -> zk_fdi -> zk_tdi
                ^         ^ |       |  \         |
                |         +-IFFT-+  |   +-> zk_tmcc (frame, parameters, epoch)
                +-- CFO, SFO, offset, first path, impulse --+
    zk_tdi -> zk_demap -> zk_vit -> zk_rs -> zk_ts -> o_ts
    APB <-> zk_regs (registers, interrupts, table bus to every unit)

Builds
------

The build is chosen by the file list. ``rtl/zk_demod_large.f`` and
``rtl/zk_demod_small.f`` differ only in the package ``zk_build_pkg`` they read
(``rtl/pkg/zk_build_large_pkg.sv`` or ``rtl/pkg/zk_build_small_pkg.sv``), which
holds the build constants below. Every other type lives in ``zk_pkg``.

=======================  ==================  ================
constant                 large               small
=======================  ==================  ================
``SEGMENTS``             13                  1
``LAYERS``               3                   1
``FFT_LOG2_MAX``         13                  10
``CLOCKS_PER_SAMPLE``    48                  384
``TDI_BANKS``            16                  2
``VIT_BUTTERFLIES``      4                   1
``TS_QUEUE_PACKETS``     64                  16
``SLOT_SAMPLES``         408                 51
=======================  ==================  ================

Resets
------

``i_rst_n`` is synchronous and active low and resets every flop that holds
control state. ``CTRL.DP_RESET`` resets the datapath only. zk_regs registers
the two into ``dp_rst_n``, which is low while either is active, and every
datapath unit receives both ``i_rst_n`` and ``i_dp_rst_n``. Registers, table
RAM contents, the logic that serves the table bus and the slot-map bank state
are reset by ``i_rst_n`` alone. Everything else in a datapath unit is reset by
``i_dp_rst_n``. While ``i_dp_rst_n`` is low a unit accepts no stream transfer
and presents none, except zk_ts, which completes the packet in flight on the
output port (doc/interface.rst).

Streams
-------

Units pass data on valid/ready streams. A transfer happens in a cycle where
both valid and ready are high. Valid never depends on ready in the same cycle,
and once valid is asserted, valid, data and tag hold until the transfer. The
one exception is a byte that zk_vit presents to zk_rs, which a restart of its
layer withdraws (doc/vit.rst). Ports
are named ``o_<stream>_valid``, ``i_<stream>_ready``, ``o_<stream>_data`` and
``o_<stream>_tag`` on the sending side, and the mirror names on the receiving
side. The input has no backpressure, so the time-domain stream from zk_sync to
zk_fft carries valid only, and the FFT readout is the first point where
backpressure can stop the chain.

============================  ====================  =====================  ==========================
stream                        data                  tag                    flow control
============================  ====================  =====================  ==========================
zk_sync to zk_fft             ``zk_sample_t``       ``zk_td_tag_t``        valid only
zk_fft to zk_pilot            ``zk_cplx_t``         ``zk_tag_t``           valid/ready
zk_pilot to zk_chest          ``zk_cplx_t``         ``zk_tag_t``           valid/ready
zk_chest to zk_fdi            ``zk_cell_t``         ``zk_tag_t``           valid/ready
zk_fdi to zk_tdi              ``zk_cell_t``         ``zk_tag_t``           valid/ready
zk_tdi to zk_demap            ``zk_cell_t``         ``zk_btag_t``          valid/ready
zk_demap to zk_vit            ``zk_llr_pair_t``     ``zk_btag_t``          valid/ready
zk_vit to zk_rs               byte                  ``zk_btag_t``          valid/ready
zk_rs to zk_ts                byte                  ``zk_pkt_tag_t``       valid/ready
============================  ====================  =====================  ==========================

Stream tag
----------

The frequency-domain tag ``zk_tag_t`` travels with every carrier or cell. Its
fields are filled by the unit that first knows them: zk_fft sets the carrier
index, symbol start and impulse flag, zk_pilot sets the carrier kind, the
symbol index, frame start, segment, layer and epoch from the frame timing of
zk_tmcc (or the forced frame timing), and every later unit passes them on.

================  =====  ==============================================================
field             bits   meaning
================  =====  ==============================================================
``symbol_start``  1      first element of a symbol
``frame_start``   1      first element of symbol 0 of a frame, per layer after zk_fdi
``frame``         2      frame number modulo 4, counted by zk_pilot at each frame start
``symbol``        8      symbol index in the frame, 0 to 203
``carrier``       13     carrier index (0 to 5,616) or, after zk_chest, cell index
``segment``       4      segment index in transmission order, 0 is the center segment
``kind``          3      data, SP, CP, TMCC, AC or null
``layer``         2      A, B, C, or 3 for a carrier of no layer
``epoch``         4      parameter epoch, which counts parameter switches
``impulse``       1      the symbol was flagged by the impulse detector
``valid``         1      false for cells of an unfilled delay line or a restarted layer
================  =====  ==============================================================

zk_pilot counts frames from its datapath reset and gives every carrier of a
symbol the number of the frame the symbol belongs to. Every later unit passes
``frame`` along with ``epoch``, element by element, so downstream of a unit
that holds a symbol or a block the number changes exactly where ``epoch``
would. The TS output timing takes the number from the same frame-start carrier
of zk_pilot, so each output frame of zk_ts carries the number of the received
frame it follows, and a packet can be matched to its output frame without
reference to time.

Downstream of zk_tdi the tag shrinks to ``zk_btag_t`` (layer, frame start,
frame number, epoch and valid). The packet tag ``zk_pkt_tag_t`` between zk_rs
and zk_ts marks the first and last byte of each 188-byte packet, the first
packet of a multiplex frame for the layer, the frame number, a skip count, the
epoch, and an uncorrectable packet. The skip count is the number of packets of
the frame that zk_rs did not deliver before the first one (doc/rs.rst). The
error flag is valid on every byte of the packet because zk_rs buffers each
packet until it is decoded.

Soft bits use 4-bit two's complement LLRs from -7 to +7. A positive value
means the coded bit is more likely 0, and 0 is an erasure. The value -8 is
never produced.

Parameter epochs
----------------

A parameter set (``zk_param_set_t``) holds the broadcast's partial-reception
flag (``partial``), the receive choice (``partial_rx``) and, per layer, the modulation, code rate, interleaving length code and segment count.
zk_tmcc owns the current set, whether it came from the TMCC countdown or from a
register commit, and counts every switch in a 4-bit epoch. It publishes the
sets of the two newest epochs, indexed by the epoch's low bit. Every unit up to
the write side of zk_tdi keeps its own copy of the set it is using and loads the
published set for the tag's epoch when a ``frame_start`` arrives whose epoch
differs from its copy, so every unit applies a new set from symbol 0 of the
same frame whatever its latency. At most one switch happens per frame, and no
unit is a frame behind zk_tmcc, so two published sets are enough.

Layer restarts
--------------

A layer is restarted when its data can no longer be trusted: on a loss of
lock, a dropped FFT symbol, a parameter mismatch switch of zk_tmcc, and for B
and C when partial reception ends. The restart pulse reaches zk_tdi,
zk_demap, zk_vit and zk_rs in the same cycle, and each drops what it holds of
the layer, so the layer starts again from its next frame start with the
refill of its delay lines.

A planned switch (the countdown, or a commit taken at a frame boundary) must
lose nothing of the frame before it, whose last symbols are still in zk_chest
and zk_fdi when zk_tmcc switches. It is therefore made in-band at the layer's
first frame start of the new epoch. There zk_tdi restarts the segments whose
layer changed (doc/tdi.rst), and zk_demap starts the layer again when its
modulation or rate changed (doc/demap.rst). With time interleaving that
frame-start cell leaves zk_tdi invalid, so zk_demap stops the layer and
sends an end marker in its place. zk_vit and zk_rs, which hold no parameters, get a switch
pulse from zk_tmcc for each changed layer, which ends the layer's stream at
its next frame start, and in zk_vit also at the end marker. zk_vit decodes the ended stream to its last byte
(doc/vit.rst), zk_rs delivers the frame's last codeword and then hunts on
the new stream (doc/rs.rst), and the new parameters apply from that frame
start on.

Table bus
---------

zk_regs decodes the table windows and drives one request bus
(``zk_tbus_req_t``) to every unit that owns a table. The request holds valid,
write, table identifier, index and write data stable until the owner answers.
The owner answers on its own ``zk_tbus_rsp_t`` with ``ack`` high for exactly
one cycle, with read data and ``err`` valid in that cycle, and only for its own
table identifiers. zk_regs lowers valid for at least one cycle after an ack.
The top ORs the responses. A unit serves the bus only in cycles where its
datapath does not use the table RAM port, so a request can wait. A write to a
table that the running datapath uses is answered with ``err`` and changes
nothing. The table formats are in doc/interface.rst.

========================  ==========  ================================================
table                     owner       contents
========================  ==========  ================================================
``TABLE_CARRIER_RAND``    zk_fdi      intra-segment carrier randomization, per mode
``TABLE_PILOT_POS``       zk_pilot    TMCC and AC carrier positions, per mode
``TABLE_PILOT_REF``       zk_pilot    pilot reference bits, per mode
``TABLE_TDI_DELAY``       zk_tdi      per-carrier time-interleave delay factors, per mode
``TABLE_QAM64_DELAY``     zk_demap    64QAM bit-interleave branch delays
``TABLE_DQPSK_MAP``       zk_demap    DQPSK phase map
``TABLE_TMCC_CODES``      zk_tmcc     TMCC field codes
``TABLE_ED_SEED``         zk_rs       energy-dispersal PRBS seed
``TABLE_SLOT_MAP``        zk_ts       multiplex-frame slot map, two banks of 8,192
========================  ==========  ================================================

Memories
--------

Every buffer is a ``zk_spram`` instance. It has one port, a read latency of one
clock, no write mask and a sleep input. Read data is defined only in the cycle
after a read, and the simulation model drives random data in every other
cycle. Sleep blocks the chip enable. The model also treats it as a loss of
the contents and fills a woken array with random data, which the synthesized
arrays do not do, because the fakeram macros have no power-down pin. Arrays
of 4,096 bits or fewer are flops. Larger arrays are tiled from ASAP7 fakeram
macros chosen by depth: 2,048 x 39 above 256 words, 256 x 32
above 64 words and 64 x 256 otherwise. The tiling is simulated with the
project's own macro models (``rtl/sim``) by the ``zk_spram_tiled`` bench.
