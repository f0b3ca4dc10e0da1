Interface
=========

zelkova-demod has four port groups on one clock: the baseband input, the
transport-stream output on AXI4-Stream, an APB4 completer for the registers
and table windows, and one interrupt line. The register block zk_regs serves
APB, keeps every register, and reaches the table RAMs in the units over the
table bus. This chapter gives everything visible at these ports and in the
register map. The RTL names used below are in ``rtl/pkg/zk_regs_pkg.sv``, and
software uses ``sw/zk_demod_regs.h``.

Top-level ports
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - port
     - dir
     - width
     - meaning
   * - ``i_clk``
     - in
     - 1
     - clock, 390.1 MHz
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_test_mode``
     - in
     - 1
     - test mode for scan: opens every clock gate. It must be held low in
       operation. Functional outputs are the same while it is high, because
       every gated register still has its own enable, but the gated flops are
       clocked on every cycle.
   * - ``i_bb_valid``
     - in
     - 1
     - baseband sample strobe
   * - ``i_bb_i``, ``i_bb_q``
     - in
     - 12
     - baseband sample, two's complement
   * - ``o_ts_tvalid``
     - out
     - 1
     - AXI4-Stream valid
   * - ``i_ts_tready``
     - in
     - 1
     - AXI4-Stream ready
   * - ``o_ts_tdata``
     - out
     - 8
     - transport-stream byte, sync byte first
   * - ``o_ts_tlast``
     - out
     - 1
     - 188th byte of a packet
   * - ``o_ts_tuser``
     - out
     - 3
     - [1:0] layer (0 A, 1 B, 2 C, 3 inserted null), [2] transport error
   * - ``i_apb_psel``
     - in
     - 1
     - APB select
   * - ``i_apb_penable``
     - in
     - 1
     - APB enable
   * - ``i_apb_pwrite``
     - in
     - 1
     - APB write
   * - ``i_apb_paddr``
     - in
     - 16
     - APB byte address
   * - ``i_apb_pwdata``
     - in
     - 32
     - APB write data
   * - ``i_apb_pstrb``
     - in
     - 4
     - APB write strobes, one per byte lane
   * - ``i_apb_pprot``
     - in
     - 3
     - APB protection, ignored
   * - ``o_apb_prdata``
     - out
     - 32
     - APB read data
   * - ``o_apb_pready``
     - out
     - 1
     - APB ready
   * - ``o_apb_pslverr``
     - out
     - 1
     - APB error response
   * - ``o_irq``
     - out
     - 1
     - interrupt, level, active high

Every input is sampled on the rising edge of ``i_clk``, and every output is
driven from a flop. ``o_apb_pready`` and ``o_ts_tvalid`` are flops gated by
``i_rst_n``, so both fall in the first cycle of a reset.

Baseband input
--------------

A sample is taken in every cycle where ``i_bb_valid`` is high. ``i_bb_i`` and
``i_bb_q`` are read only in those cycles. The nominal spacing is one sample
every 48 clocks on the large build and every 384 clocks on the small build
(the mode-1 FFT sample rate of 512/63 MHz and one eighth of it). There is no
backpressure, and the design counts strobes rather than clocks. Spacing closer
than nominal by more than the sampling offset of 100 ppm is outside the
specification, and the block may then drop symbols (``SYMBOL_OVERRUN``).
Samples are ignored while ``i_rst_n`` is low or ``CTRL.DP_RESET`` is set.

Transport-stream output
-----------------------

The output follows AXI4-Stream. A byte is transferred in a cycle where
``o_ts_tvalid`` and ``i_ts_tready`` are both high. ``o_ts_tvalid`` never
waits for ``i_ts_tready``, and once it is high, ``o_ts_tvalid``,
``o_ts_tdata``, ``o_ts_tlast`` and ``o_ts_tuser`` hold until the transfer. A
packet is 188 transfers, starting with the sync byte 0x47 and ending with
``o_ts_tlast`` high. ``o_ts_tuser`` is the same on every byte of a packet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - ``o_ts_tuser``
     - packet
   * - layer 0 to 2, error 0
     - packet of that layer, decoded without an uncorrectable error
   * - layer 0 to 2, error 1
     - packet of that layer with an uncorrectable RS error, delivered with the
       transport error indicator set in its header
   * - 3, error 0
     - null packet inserted in a slot of no layer
   * - 3, error 1
     - null packet in place of a packet that was not decoded by its slot

Packets leave in transmission order at the multiplex rate. After a sink stall
the slots that fell due are sent back to back until the output is back on its
slot timer.

APB transfers
-------------

zk_regs is an APB4 completer on ``i_clk``. Register accesses have no wait
state: ``o_apb_pready`` is high in the first cycle of the access phase. Only a
data access to a table window waits, while the request travels to the owning
unit and back (see `Table windows`_). A setup phase may follow the completing
cycle of the previous transfer directly.

Read data is the register's value in the cycle of the setup phase. A write
takes effect at the clock edge that completes the access phase, so a read
that follows it sees the new value.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - case
     - response
   * - unmapped address
     - ``o_apb_pslverr`` high, read data 0, no effect
   * - write to a read-only register or field
     - ignored, no error
   * - reserved bits
     - read as 0, writes ignored
   * - ``i_apb_paddr[1:0]``
     - ignored, the access goes to the word
   * - ``i_apb_pprot``
     - ignored, every access is allowed
   * - ``i_apb_pstrb`` on a register write
     - only the byte lanes with their strobe set are written
   * - ``i_apb_pstrb`` of 0000 on a register write
     - no effect, no error
   * - ``i_apb_pstrb`` on a read
     - ignored
   * - table data write with ``i_apb_pstrb`` other than 1111
     - ``o_apb_pslverr`` high, no table request, no effect on the table
   * - table data access refused by the owner
     - ``o_apb_pslverr`` high, no effect, read data 0

Byte lanes apply field by field. A field that spans two lanes
(``PATH_THRESHOLD[15:0]``, ``TABLE_INDEX[15:0]``) takes the bytes whose
strobe is set and keeps the others. A W1C write clears only the bits that are 1
in strobed lanes. ``CTRL`` acts only when lane 0 is strobed. A counter clears
on a write with any strobe set.

Resets
------

``i_rst_n`` resets the whole block. ``CTRL.DP_RESET`` resets the datapath only
and keeps everything firmware has set up, so acquisition can restart without
reloading tables. zk_regs drives the datapath reset ``dp_rst_n`` from a flop.
It is low in the cycle after any cycle with ``i_rst_n`` low, and otherwise it
is the inverse of ``CTRL.DP_RESET`` and changes at the same clock edge.
``STATUS.DP_RUNNING`` shows it. ``CTRL.DP_RESET`` is 1 after ``i_rst_n``, so
the datapath stays held until firmware has loaded the tables and cleared it.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - state
     - ``i_rst_n``
     - ``CTRL.DP_RESET``
   * - registers, interrupt status and enables, counters, capture buffers
     - reset
     - kept
   * - slot-map bank state (active bank, ready marks)
     - reset
     - kept
   * - table RAM contents
     - kept, undefined after power-up, except ``TDI_DELAY``, which is cleared
       to 0 in 1,536 cycles while table requests wait
     - kept
   * - tables held in flops (``ED_SEED``, ``QAM64_DELAY``, ``DQPSK_MAP``)
     - reset, so firmware loads every table again
     - kept
   * - table windows and table bus
     - reset (indices 0)
     - kept, accesses complete
   * - datapath control state, locks, TMCC parameters
     - reset
     - reset
   * - baseband input
     - ignored
     - ignored
   * - TS output
     - idle, ``o_ts_tvalid`` low
     - packet in flight completes, then idle
   * - APB
     - ``o_apb_pready`` low, no transfer accepted
     - transfers complete normally
   * - ``o_irq``
     - low
     - follows the kept status

A transfer can start in the first cycle after ``i_rst_n`` rises. zk_regs takes
the first cycle in which ``i_apb_psel`` is high and no transfer is in progress
as the setup phase, so a transfer that held ``i_apb_psel`` through the reset is
served from the start once the reset ends. Reads in that first transfer
return reset values. The first cycle after ``CTRL.DP_RESET`` is cleared is an
ordinary cycle for APB. From that cycle the datapath runs, so table writes are
refused as described in `Table windows`_.

Lock-loss events are not raised by the datapath reset itself. While
``dp_rst_n`` is low, falling lock inputs set no interrupt status.

TS port under DP_RESET
~~~~~~~~~~~~~~~~~~~~~~

The packet already started on the output (its first byte presented with
``o_ts_tvalid`` high) finishes with its real bytes and flags. Its queue entry, read pointer and
``o_ts_tuser`` are not reset by ``CTRL.DP_RESET``. Packets not yet started are
discarded. ``o_ts_tvalid`` stays high through every handshake of the packet in
flight, and after its last byte the port goes idle until the datapath runs
again. While ``i_rst_n`` is low no transfer is accepted at the port and
``o_ts_tvalid`` is low. The TS sink must be reset with ``i_rst_n``.

Register map
------------

Offsets are byte addresses on ``i_apb_paddr``. Every address not listed is
unmapped. The map is the same on both builds. On the small build, which has
layer A only, ``MER_B``, ``MER_C`` and the layer-B and layer-C counters read as
0 and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 14 24 10 14 38

   * - offset
     - register
     - access
     - reset
     - contents
   * - 0x000
     - ``ID``
     - RO
     - see below
     - block identity and build
   * - 0x004
     - ``CTRL``
     - RW
     - 0x0000_0001
     - datapath reset, commit
   * - 0x008
     - ``STATUS``
     - RO
     - live
     - locks, detected mode and GI
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - interrupt status
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - interrupt enables
   * - 0x014
     - ``SLOT_BANK``
     - RW
     - 0
     - slot-map bank state
   * - 0x020
     - ``FORCE_CTRL``
     - RW
     - 0
     - shadow: forces, frame symbol, partial reception
   * - 0x030 to 0x038
     - ``FORCE_LAYER_A..C``
     - RW
     - 0
     - shadow: forced layer parameters
   * - 0x040
     - ``IMPULSE_THRESHOLD``
     - RW
     - 0x0000_0080
     - impulse detector threshold
   * - 0x044
     - ``SYNC_TOLERANCE``
     - RW
     - 0x0000_0002
     - TMCC sync-word bit errors accepted
   * - 0x048
     - ``LOCK_HYSTERESIS``
     - RW
     - 0x0000_4444
     - failures before each lock is lost
   * - 0x04C
     - ``PATH_THRESHOLD``
     - RW
     - 0x0000_0CD5
     - delay-profile path threshold
   * - 0x050
     - ``TS_START_DELAY``
     - RW
     - 0x0000_0010
     - output frame start, symbols
   * - 0x060
     - ``CFO``
     - RO
     - live
     - carrier frequency offset
   * - 0x064
     - ``SFO``
     - RO
     - live
     - sampling frequency offset
   * - 0x070 to 0x078
     - ``MER_A..C``
     - RO
     - live
     - MER per layer
   * - 0x080
     - ``TMCC_INFO``
     - RO
     - live
     - countdown, flags, epoch
   * - 0x084
     - ``TMCC_RAW_STATUS``
     - W1C
     - 0
     - raw TMCC capture state
   * - 0x088
     - ``AC_STATUS``
     - W1C, RO
     - 0
     - AC capture state
   * - 0x090 to 0x098
     - ``TMCC_CURRENT_A..C``
     - RO
     - live
     - current layer parameters
   * - 0x0A0 to 0x0A8
     - ``TMCC_NEXT_A..C``
     - RO
     - live
     - next layer parameters
   * - 0x0C0 to 0x0D8
     - ``TMCC_RAW_0..6``
     - RO
     - 0
     - captured TMCC frame, 204 bits
   * - 0x100 to 0x12C
     - ``COUNT_<layer>_<kind>``
     - RW
     - 0
     - per-layer packet counters
   * - 0x180 to 0x1A4
     - ``AC_BITS_0..9``
     - RO
     - 0
     - captured AC bits
   * - 0x200 to 0x284
     - table windows
     - RW
     - 0
     - ``TABLE_INDEX`` and ``TABLE_DATA`` per table

Access types: RO is read-only, RW is read and write, W1C clears each bit
written as 1 and ignores 0, and WO fields act on a write and read as 0. A
live register shows a unit output, and its value after reset is whatever the
unit presents in reset (locks and parameters are 0).

ID (0x000)
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 10 16 44

   * - bits
     - field
     - access
     - reset
     - meaning
   * - 31:16
     - ``BLOCK``
     - RO
     - 0x5A4B
     - block identity
   * - 15:8
     - ``VERSION``
     - RO
     - 0x10
     - register map version 1.0
   * - 7:4
     - ``LAYERS``
     - RO
     - 3 or 1
     - layers of the build
   * - 0
     - ``SMALL``
     - RO
     - 0 or 1
     - 1 on the small build

CTRL (0x004)
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 10 16 44

   * - bits
     - field
     - access
     - reset
     - meaning
   * - 0
     - ``DP_RESET``
     - RW
     - 1
     - holds the datapath in reset while 1
   * - 1
     - ``COMMIT``
     - WO
     - 0
     - writing 1 copies the shadow registers to the committed set

STATUS (0x008)
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 10 16 44

   * - bits
     - field
     - access
     - reset
     - meaning
   * - 0
     - ``GI_LOCK``
     - RO
     - 0
     - mode and GI found (zk_sync)
   * - 1
     - ``OFFSET_LOCK``
     - RO
     - 0
     - integer carrier offset found (zk_pilot)
   * - 2
     - ``SP_LOCK``
     - RO
     - 0
     - SP phase found (zk_pilot)
   * - 3
     - ``FRAME_LOCK``
     - RO
     - 0
     - TMCC frame found (zk_tmcc)
   * - 5:4
     - ``MODE``
     - RO
     - 0
     - mode (0 mode 1, 1 mode 2, 2 mode 3), see below
   * - 7:6
     - ``GI``
     - RO
     - 3
     - GI (0 1/4, 1 1/8, 2 1/16, 3 1/32), see below
   * - 8
     - ``DP_RUNNING``
     - RO
     - 0
     - the datapath reset is released

While ``GI_LOCK`` is 0, ``MODE`` and ``GI`` show the hypothesis the search is
testing, which starts at mode 1 and GI 1/32 after either reset, so ``STATUS``
reads 0x0000_00C0 after reset. Once ``GI_LOCK`` is 1 they show the detected or
forced values.

IRQ_STATUS (0x00C) and IRQ_ENABLE (0x010)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each status bit is set by its event and stays set until firmware writes 1 to
it. ``IRQ_ENABLE`` has the same layout, and ``o_irq`` is high while any bit is
set in both. ``o_irq`` is a flop loaded from the next status and enable
values, so it changes at the same clock edge as they do. Both registers reset
to 0.

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - bit
     - field
     - set by
   * - 0
     - ``FRAME_LOCK``
     - ``STATUS.FRAME_LOCK`` rising while the datapath runs
   * - 1
     - ``LOCK_LOST``
     - any ``STATUS`` lock bit falling while the datapath runs, including a
       fall that restarts nothing (doc/acquisition.rst, Loss of lock)
   * - 2
     - ``PARAM_SWITCH``
     - a parameter switch taking effect, from the countdown or a commit (zk_tmcc)
   * - 3
     - ``PARAM_MISMATCH``
     - the received current set disagreeing in two consecutive frames, layers
       restarted (zk_tmcc)
   * - 4
     - ``SYMBOL_OVERRUN``
     - an FFT symbol dropped because the output RAM was still draining (zk_fft)
   * - 5
     - ``TMCC_FRAME``
     - a TMCC frame captured into ``TMCC_RAW``
   * - 6
     - ``AC_CAPTURE``
     - AC bits captured into ``AC_BITS``
   * - 7
     - ``TS_DROP``
     - packets dropped at a queue input after a long sink stall, any layer (zk_ts)
   * - 8
     - ``CFG_TMCC_CODE``
     - a reserved TMCC code, layer disabled (zk_tmcc)
   * - 9
     - ``CFG_TDI_REGION``
     - delays of a segment summing past its region (zk_tdi)
   * - 10
     - ``CFG_SLOT_BANK``
     - a switch that found no slot-map bank ready for its source (zk_ts)
   * - 11
     - ``SLOT_SWITCH``
     - zk_ts changing the active slot-map bank

An event in the same cycle as the W1C write that clears its bit (the cycle
that completes the write) leaves the bit set. An event one cycle earlier is
cleared by that write.

SLOT_BANK (0x014)
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 10 16 44

   * - bits
     - field
     - access
     - reset
     - meaning
   * - 0
     - ``ACTIVE``
     - RO
     - 0
     - bank used by zk_ts
   * - 4
     - ``READY_0``
     - RW
     - 0
     - bank 0 is loaded and waits for a switch
   * - 5
     - ``SOURCE_0``
     - RW
     - 0
     - switch that bank 0 waits for (0 countdown, 1 commit)
   * - 8
     - ``READY_1``
     - RW
     - 0
     - bank 1 is loaded and waits for a switch
   * - 9
     - ``SOURCE_1``
     - RW
     - 0
     - switch that bank 1 waits for (0 countdown, 1 commit)

See `Slot-map banks`_ for the rules.

FORCE_CTRL (0x020)
~~~~~~~~~~~~~~~~~~

A shadow register. Its value reaches the datapath only through ``CTRL.COMMIT``.

.. list-table::
   :header-rows: 1
   :widths: 12 18 10 16 44

   * - bits
     - field
     - access
     - reset
     - meaning
   * - 0
     - ``MODE_EN``
     - RW
     - 0
     - force the mode, skipping mode detection
   * - 1
     - ``GI_EN``
     - RW
     - 0
     - force the GI, skipping GI detection
   * - 2
     - ``FRAME_EN``
     - RW
     - 0
     - force frame timing, skipping the TMCC frame search
   * - 3
     - ``PARAMS_EN``
     - RW
     - 0
     - force the parameter set instead of the TMCC parameters
   * - 5:4
     - ``MODE``
     - RW
     - 0
     - forced mode, coded as ``STATUS.MODE``
   * - 7:6
     - ``GI``
     - RW
     - 0
     - forced GI, coded as ``STATUS.GI``
   * - 15:8
     - ``FRAME_SYMBOL``
     - RW
     - 0
     - symbol index (0 to 203) given to the first symbol after a forced frame
       timing takes effect
   * - 16
     - ``PARTIAL_FLAG``
     - RW
     - 0
     - forced partial-reception flag of the parameter set
   * - 17
     - ``PARTIAL_RX``
     - RW
     - 0
     - receive layer A on the partial-reception segment only (large build),
       applied only while the set in use has the partial-reception flag

FORCE_LAYER_A..C (0x030, 0x034, 0x038), TMCC_CURRENT_A..C and TMCC_NEXT_A..C
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The three register groups share one layout per layer. ``FORCE_LAYER`` words
are RW shadows that reset to 0. ``TMCC_CURRENT`` (0x090 to 0x098) and
``TMCC_NEXT`` (0x0A0 to 0x0A8) are read-only and show the current and next
sets held by zk_tmcc. The codes are the TMCC codes.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - bits
     - field
     - meaning
   * - 2:0
     - ``MOD``
     - 0 DQPSK, 1 QPSK, 2 16QAM, 3 64QAM, 7 unused layer
   * - 6:4
     - ``RATE``
     - 0 1/2, 1 2/3, 2 3/4, 3 5/6, 4 7/8, 7 unused layer
   * - 9:8
     - ``INTERLEAVE``
     - time-interleave length code, I = 0, 4, 8, 16 in mode 1 (halved in
       mode 2, quartered in mode 3)
   * - 15:12
     - ``SEGMENTS``
     - segments of the layer, 1 to 13, 0 or 15 for an unused layer. zk_tmcc
       parses an unused layer as 0, and the current-set check of doc/tmcc.rst
       compares the field as written, so a forced set with 15 differs from
       the received one. Handing such a set back to the TMCC then makes a
       switch of source countdown.

Tuning registers (0x040 to 0x050)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These go straight to the units and take effect at once.

.. list-table::
   :header-rows: 1
   :widths: 24 10 12 54

   * - register, bits
     - access
     - reset
     - meaning
   * - ``IMPULSE_THRESHOLD[7:0]``
     - RW
     - 0x80
     - a symbol is flagged as impulse-hit when its short-window power exceeds
       this multiple of the running average, unsigned 4.4 format (8.0)
   * - ``SYNC_TOLERANCE[3:0]``
     - RW
     - 2
     - bit errors accepted in the 16-bit TMCC sync word
   * - ``LOCK_HYSTERESIS[3:0]``
     - RW
     - 4
     - h of the GI lock monitor. GI lock is lost when its failure score
       reaches 4 h, or 16 h while frame or SP lock is held
       (doc/sync.rst, Lock monitor)
   * - ``LOCK_HYSTERESIS[7:4]``
     - RW
     - 4
     - the same for integer-offset lock
   * - ``LOCK_HYSTERESIS[11:8]``
     - RW
     - 4
     - the same for SP lock
   * - ``LOCK_HYSTERESIS[15:12]``
     - RW
     - 4
     - the same for TMCC frame lock
   * - ``PATH_THRESHOLD[15:0]``
     - RW
     - 3285
     - delay-profile paths weaker than this fraction of the strongest path's
       power are dropped, unsigned 0.16 format (3285 is -13.0 dB)
   * - ``TS_START_DELAY[7:0]``
     - RW
     - 16
     - symbols from a frame boundary to the start of its output frame

A ``LOCK_HYSTERESIS`` count of 0 acts as 1.

Measurements (0x060 to 0x078)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - register, bits
     - meaning
   * - ``CFO[31:0]``
     - NCO frequency word of zk_sync, signed, in cycles per FFT sample times
       2^24, sign-extended from 24 bits
   * - ``SFO[31:0]``
     - resampler ratio minus 1, signed, times 2^32, sign-extended from 24 bits
   * - ``MER_A..C[15:0]``
     - MER of the layer in dB, unsigned 8.8 format, measured by zk_fdi (`MER`_)

Each of these is one word, so a read never mixes two updates.

MER
~~~

The MER of a layer is measured on its equalized data cells (the 20-bit cells
of doc/chest.rst, 8-bit I and Q and 4-bit CSI) after frequency
deinterleaving, where every cell is on the scale of its own layer's
modulation (doc/fdi.rst, Cell scale). A cell counts when its layer's
modulation in the parameter set of its symbol is QPSK, 16QAM or 64QAM, its
valid flag is set and its CSI is above 0. The valid flag is clear in the
first three symbols after a reset and on a cell whose source segment was not
received. DQPSK layers are not measured. The reference points are the
layer's own grid, the odd levels l G on each axis with G = 32 and \|l\| up
to 1 for QPSK, G = 32 and \|l\| up to 3 for 16QAM, and G = 16 and \|l\| up
to 7 for 64QAM. Each axis is taken as a value u in sixteenths of the grid
unit: u = 16 v for the cell's value v, and for a cell that zk_fdi rescales u
is formed from the value before the rescaling rounds it, u = (w M + 32) >> 6
(a floor shift) for the value w on the 64QAM scale and the factor M of
doc/fdi.rst (Cell scale). Then

.. code-block:: text

    l = clamp(2 floor(u / (32 G)) + 1, -lmax, lmax)
    e = u - 16 l G

and the cells of a layer are taken in groups of 4,096 in the order in which
they leave zk_fdi (layer A, B, C within each symbol, each layer's cells in
transmitted order), with

.. code-block:: text

    Σe = sum of e_I^2 + e_Q^2 over the 4,096 cells

At the end of each group the register of the layer is replaced with

.. code-block:: text

    n   = floor(log2 Σe)
    f   = floor(Σe 2^(6 - n)) - 64                              (0 to 63)
    Lg  = 256 n + round(256 log2(1 + (f + 0.5) / 64))
    MER = clamp(((C - Lg) 771 + 128) >> 8, 0, 65535)            (>> is a floor shift)

or with 65535 when Σe = 0. C = round(256 log2(4096 Pref)) + 2048 for the
mean power Pref of the grid, where 2048 = 256 log2(256) accounts for the
sixteenths: 7936 for QPSK (Pref = 2,048), 8530 for 16QAM (10,240) and 8548
for 64QAM (10,752), taken for the modulation of the group's last cell. 771 is
256 x 10 log10(2) rounded. The register therefore holds
10 log10(4096 x 256 Pref / Σe), the ratio of the grid's mean power to the
mean error power, in dB times 256, to within 0.03 dB. ``i_rst_n`` and
``CTRL.DP_RESET`` clear the accumulation and set every register to 0, and a
register stays 0 until its layer's first 4,096 counted cells. A parameter
change does not restart the accumulation. The 8-bit cell limits the
measurable MER to about 48 dB for 64QAM.

TMCC_INFO (0x080)
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - bits
     - field
     - meaning
   * - 3:0
     - ``COUNTDOWN``
     - countdown of the flywheel, 15 when no switch is pending
   * - 4
     - ``ALARM``
     - emergency alarm broadcast flag
   * - 5
     - ``PARTIAL``
     - partial-reception flag of the current set
   * - 6
     - ``NEXT_PARTIAL``
     - partial-reception flag of the next set
   * - 9:8
     - ``SYSTEM``
     - system identification
   * - 15:12
     - ``EPOCH``
     - parameter epoch, incremented by every switch

The parameter words are read one at a time. To read a consistent set, read
``EPOCH`` before and after the parameter words and repeat if it changed.

Raw TMCC frame and AC bits
~~~~~~~~~~~~~~~~~~~~~~~~~~

Two capture buffers give firmware the raw TMCC frame and the AC bits. Each
holds one item and has two W1C bits in its status register: ``VALID`` (bit 0)
and ``MISSED`` (bit 1).

A buffer loads an item offered by zk_tmcc only while ``VALID`` is 0, and then
sets ``VALID``. While ``VALID`` is 1 the words do not change, so a reader
never sees two items mixed. An item offered while ``VALID`` is 1 is dropped
and sets ``MISSED``. An item offered in the cycle that completes the write
clearing ``VALID`` is loaded, and ``VALID`` stays 1. Firmware reads the words
and then writes 1 to ``VALID``. Every load raises ``TMCC_FRAME`` or
``AC_CAPTURE`` in ``IRQ_STATUS``.

``TMCC_RAW_0..6`` hold the 204 bits B0 to B203 of one frame as detected
(after DBPSK detection, before any decoding). Bit B\ *n* is bit *n* mod 32 of
word *n* / 32, and bits 12 to 31 of word 6 read as 0. B122 to B203 are the 82
parity bits, which the block does not decode.

``AC_STATUS`` also shows the symbol index (bits 15:8) and the number of AC
bits (bits 24:16) of the captured symbol. These fields are read-only and
hold with the words. ``AC_BITS_0..9`` hold the AC bits of one symbol in
ascending carrier order, bit *i* in bit *i* mod 32 of word *i* / 32. The large
build captures up to 312 bits and the small build up to 24, and bits above
that read as 0.

Per-layer counters (0x100 to 0x12C)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The counter of layer *L* (0 A, 1 B, 2 C) and kind *K* is at
0x100 + 16 *L* + 4 *K*. Each is 32 bits wide and stops at 0xFFFF_FFFF.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - K
     - counter
     - counts
   * - 0
     - ``RS_CORRECTED``
     - packets in which zk_rs corrected at least one byte
   * - 1
     - ``RS_UNCORRECTABLE``
     - packets delivered with the transport error flag by zk_rs
   * - 2
     - ``TS_DROPPED``
     - packets dropped at the zk_ts queue input after a long sink stall
   * - 3
     - ``TS_LATE``
     - late packets discarded when the layer is realigned at its next frame
       (the ``o_late`` pulses of doc/ts.rst). The late nulls sent in their
       slots are not counted.

A write to a counter with any strobe set clears it, whatever the data. An
event in the cycle that completes the clearing write is counted, so the
counter then reads 1. Counters are kept through ``CTRL.DP_RESET``.

Table windows
-------------

Each table has a 16-byte window at 0x200 + 16 *T*, where *T* is the table
identifier. ``TABLE_INDEX`` (offset 0, bits 15:0, RW, reset 0) holds the
entry index and ``TABLE_DATA`` (offset 4) reaches the entry. Offsets 8 and 12
of a window are unmapped.

A read of ``TABLE_DATA`` returns the entry at ``TABLE_INDEX`` and a write
replaces it. Every completed ``TABLE_DATA`` access adds 1 to
``TABLE_INDEX`` (modulo 2^16), whether it ends with an error or not, so a
table is loaded by writing the index once and then writing the data words in
order. zk_regs holds ``o_apb_pready`` low until the owning unit answers.
Register accesses never wait.

The owner serves the request only in a cycle in which its datapath does not
use the table RAM port, so the datapath always goes first and APB waits. An
owner answers every request within 65,536 clocks, and zk_regs checks this
bound with an assertion. There is no time-out. The shortest table access takes
three cycles (setup, one wait state, completion).

A write to a table that the running datapath is using completes with
``o_apb_pslverr`` and changes nothing. No table is in use while
``CTRL.DP_RESET`` is 1, so tables are loaded then. While the datapath runs,
the owner decides what is in use and says so in its chapter. For example, a
``TDI_DELAY`` mode is in use from its configuration load, and the active
slot-map bank from the first output frame after the release. The inactive
slot-map bank is never in use and can be written at any time. Reads are
served whether the datapath runs or not. An index
outside a table's index space is answered with an error. Bits of an entry
above its format are ignored on write and read as 0.

.. list-table::
   :header-rows: 1
   :widths: 6 22 12 24 36

   * - T
     - table
     - owner
     - index
     - entry
   * - 0
     - ``CARRIER_RAND``
     - zk_fdi
     - 512 *mode* + data carrier in the segment (0 to 383)
     - intra-segment carrier randomization, format given with zk_fdi
   * - 1
     - ``PILOT_POS``
     - zk_pilot
     - 4096 *mode* + 2048 *differential* + 128 *segment* + entry (0 to 127)
     - TMCC and AC carrier positions, format given with zk_pilot
   * - 2
     - ``PILOT_REF``
     - zk_pilot
     - 8192 *mode* + entry (0 to 8191)
     - pilot reference bits, format given with zk_pilot
   * - 3
     - ``TDI_DELAY``
     - zk_tdi
     - 512 *mode* + data carrier in the segment (0 to 383)
     - [6:0] delay factor *k*, the carrier is delayed by *I* x *k* symbols
   * - 4
     - ``QAM64_DELAY``
     - zk_demap
     - 0 to 15
     - 64QAM bit-interleave branch delays, format given with zk_demap
   * - 5
     - ``DQPSK_MAP``
     - zk_demap
     - 0 to 15
     - DQPSK phase map, format given with zk_demap
   * - 6
     - ``TMCC_CODES``
     - zk_tmcc
     - 0 to 255
     - TMCC field codes, format given with zk_tmcc
   * - 7
     - ``ED_SEED``
     - zk_rs
     - 0
     - [14:0] seed of the 15-bit energy-dispersal PRBS
   * - 8
     - ``SLOT_MAP``
     - zk_ts
     - 8192 *bank* + slot (0 to 8191)
     - [1:0] layer of the slot (0 A, 1 B, 2 C, 3 null)

*mode* is 0, 1 or 2 for modes 1, 2 and 3, and *differential* is 1 for the
layout of a differential (DQPSK) segment. Window offsets 0x290 and above are
unmapped.

Parameter forcing and commit
----------------------------

Mode, GI, frame timing, the layer parameters and the partial-reception choice
are written to the shadow registers ``FORCE_CTRL`` and ``FORCE_LAYER_A..C``.
Shadow writes do nothing by themselves. Writing 1 to ``CTRL.COMMIT`` copies
every shadow register to the committed set at the clock edge that completes
the write, and zk_regs gives zk_tmcc a one-cycle commit pulse together with
the new set in the next cycle in which the datapath runs. zk_tmcc hands the
set to the datapath as a parameter switch, which takes effect at the next
frame boundary and raises ``PARAM_SWITCH``. If firmware commits twice before a frame boundary, the set
of the second commit is the one applied. A force enable skips the acquisition
stage it names. With ``FRAME_EN`` set, the index ``FRAME_SYMBOL`` goes to the
first symbol whose first carrier passes from zk_fft to zk_pilot two or more
cycles after the cycle that completes the commit write, so a test can start a
few symbols before a frame boundary. The symbols after it count on from there
(doc/pilot.rst, Frame timing and epoch).

zk_fft offers the first carrier of a symbol a number of clocks after the last
sample of the symbol's FFT window reaches it from zk_sync, and zk_pilot takes
it at once unless it is still busy with the previous symbol. The least
figure below is that of a symbol that finds zk_fft idle. The most is that of a
window that ends just after zk_fft has taken a delay-profile job from zk_chest
(the N/4 job, or the narrow job in partial reception), because zk_fft finishes
the job first. A commit write that completes at least the most figure after
the last sample of one window enters zk_fft, and less than the least figure
after that of the next window, therefore names the next window's symbol. The
figures do not depend on the GI and do not include zk_sync's pipeline from
``i_bb_valid``.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - build and reception
     - mode 1
     - mode 2
     - mode 3
   * - large, every layer
     - 12,383 to 18,585
     - 24,671 to 37,017
     - 57,454 to 86,195
   * - large, partial reception
     - 10,007 to 10,555
     - 21,695 to 23,022
     - 46,030 to 48,637
   * - small
     - 1,089 to 1,637
     - 2,640 to 3,967
     - 5,200 to 7,807

The figures are clocks from the edge that takes the window's last sample into
zk_fft to the edge that raises its first carrier, with the margin of 32
carriers used when pruned, with zk_chest sending and taking one job point per
clock, and with the symbol ahead already out of zk_fft. They were measured by
the ``zk_fft`` tests busy, busy_pruned, job_late and job_late_narrow and the
``zk_fft_small`` tests small_busy and small_job_late
(``python3 dv/run_tests.py zk_fft zk_fft_small``), which also bound them
(doc/fft.rst, Verification).

Forces are usually written and committed while ``CTRL.DP_RESET`` is 1. One
write of 0x2 to ``CTRL`` then commits them and releases the datapath in the
same cycle. A commit can also be written with ``DP_RESET`` kept at 1 (0x3) and
the datapath released by a later write of 0. The set is committed at the
write, and zk_regs keeps the pulse while zk_tmcc is held in reset, so it
comes in the first cycle after the releasing write, as for 0x2. The set is
then applied whole. Without ``FRAME_EN`` the switch is made at once, with
``PARAM_SWITCH`` and ``EPOCH`` 1. With ``FRAME_EN`` the forced timing is
handed to zk_pilot at the release, and the switch follows at its first frame
boundary. Several commits under ``DP_RESET`` give one pulse with the last set,
and ``i_rst_n`` drops a kept commit.

Setting ``DP_RESET`` resets zk_tmcc, so the forced parameters and frame
timing in use and a commit still waiting for a frame boundary are dropped.
The committed ``MODE`` and ``GI`` stay in force on zk_sync. To force the
parameters or the frame timing again, firmware commits once more before or
with the release.

Partial reception
-----------------

A broadcast with the partial-reception flag carries layer A alone on the
center segment. ``PARTIAL_RX`` chooses whether the block receives every layer
or that segment only, and the flag itself (from the TMCC or
``PARTIAL_FLAG``) only describes the layout. With ``PARTIAL_RX`` set and the
flag set, zk_fft computes the center segment and a margin, zk_chest runs its
narrow profile job, zk_tdi takes no cells of B and C, and only layer A is
decoded. With the flag clear, ``PARTIAL_RX`` has no effect.

The choice can be changed while the layers decode. Firmware writes
``FORCE_CTRL`` with the new ``PARTIAL_RX`` and the other fields as committed
(with forced frame timing, ``FRAME_SYMBOL`` is the index of the symbol that
the commit names, placed with the figures of `Parameter forcing and commit`_,
whose partial-reception row applies while symbols are pruned), and commits.
The commit is a parameter switch at the next frame boundary, with
``PARAM_SWITCH`` and a new epoch, and every unit applies the choice from
symbol 0 of the new frame. zk_fft is the
exception, because it collects a symbol before the switch reaches it. A
commit that clears ``PARTIAL_RX`` stops pruning at once, and a commit that
sets it lets pruning start with the first window collected after the switch.
The commit must be written while symbols 1 to 203 of the frame before the
switch enter the block, after the window of its symbol 0 and before the
window of symbol 0 of the new frame. Symbol 0 of the frame before is then
transformed with the old choice, and symbol 0 of the new frame whole, in
either direction.

Into partial reception, layer A is not restarted and its TS continues
without a lost or repeated packet. B and C receive no cells from the new
frame on and are not restarted. Their packets of the last frame before the
switch are delivered as far as they leave zk_vit, and the last Viterbi block
of each waits for steps that never come, so the last few packets of B and C
in that frame give late nulls (``tuser`` 7). To give the slots of B and C a
defined content, firmware loads the inactive slot-map bank with the map in
use and entry 3 in place of B and C, and marks it ready for a commit
(``SOURCE`` 1) before it commits. zk_ts takes that bank at the first output
frame of the new epoch, so the slots of B and C carry nulls (``tuser`` 3)
from that frame on. Without a prepared bank, zk_ts keeps the old map and
raises ``CFG_SLOT_BANK``, and the slots of B and C give late nulls.

Out of partial reception, B and C are restarted at the switch and start
decoding from symbol 0 of the new frame. Their first packets leave after the
refill of zk_rs, as at the start of decoding, so each delivers the multiplex
frame carried by that frame from its packet 11 (doc/rs.rst). Layer A streams
on. Firmware loads the inactive bank with the whole map and marks it ready for
the commit, as above.

The TS keeps the multiplex rate across a change of receive choice in either
direction, but its slot grid steps once, at the first output frame of the
new epoch out of partial reception and at the frame after it into partial
reception. It steps earlier into partial reception and later out of it,
because zk_fft spends fewer clocks on a pruned symbol, and the step is
bounded as given in doc/ts.rst (Change of receive choice). No packet is lost,
repeated or reordered by the step.

Slot-map banks
--------------

The slot map has two banks in zk_ts, and their state lives in ``SLOT_BANK``.
It is reset by ``i_rst_n`` only, so it survives ``CTRL.DP_RESET``. zk_ts
reads the bank it is told is active. To change the map, firmware loads the
inactive bank through the ``SLOT_MAP`` window (index 8192 *bank* + slot),
then sets that bank's ``SOURCE`` to the switch it belongs to (0 the next
countdown switch, 1 the next register commit) and its ``READY`` bit to 1.
Both can be written in one access.

zk_ts changes banks at the first output frame carrying a switch from the
source named by the ready bank. It then reports the change, zk_regs makes
that bank active, clears its ``READY`` bit and raises ``SLOT_SWITCH``. A
switch from the other source leaves the banks and marks as they are. If a
switch arrives and no bank is ready for its source, zk_ts keeps the old bank
and raises ``CFG_SLOT_BANK``.

``READY`` of the active bank reads as 0 and ignores writes. Writing 0 to the
inactive bank's ``READY`` withdraws it. A ``SLOT_BANK`` write that completes
in the cycle in which zk_ts reports a change updates the ``SOURCE`` bits but
no ``READY`` bit, and the change is applied, so a withdrawal that meets the
change comes too late and firmware must read ``SLOT_BANK`` again.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests
     - outcome
   * - APB table access and the owner's datapath on the table RAM port
     - the datapath goes first and APB waits, at most 65,536 clocks
   * - table write to a table in use while the datapath runs
     - ``o_apb_pslverr``, no effect, the inactive slot-map bank is never in
       use
   * - status event and the W1C write clearing its bit, same cycle
     - the bit stays set
   * - counter event and the write clearing the counter, same cycle
     - the counter reads 1
   * - counter event at 0xFFFF_FFFF
     - the counter stays at 0xFFFF_FFFF
   * - capture offer and the write clearing ``VALID``, same cycle
     - the new item is loaded and ``VALID`` stays 1
   * - capture offer and the write clearing ``MISSED``, same cycle, with
       ``VALID`` set
     - ``MISSED`` stays 1
   * - ``SLOT_BANK`` write and a bank change by zk_ts, same cycle
     - the change is applied, the write's ``READY`` bits are ignored
   * - switches from both sources with banks marked for each
     - each switch takes only the bank marked for its source, in the output
       frame that carries it
   * - shadow writes and a commit
     - APB serializes them, and a commit takes every shadow write completed
       before it
   * - two commits before a frame boundary
     - the later committed set is applied
   * - ``CTRL.DP_RESET`` and a packet in flight on the TS port
     - the packet completes with its real bytes, later packets are discarded
   * - ``CTRL.DP_RESET`` and falling lock bits
     - no ``LOCK_LOST``
   * - APB while ``i_rst_n`` is low
     - ``o_apb_pready`` low, no effect

Verification
------------

The zk_regs testbench (``dv/tb/zk_regs``, run with
``python3 dv/run_tests.py zk_regs``) checks this chapter's register map, APB
rules, interrupt, counter, capture, commit, slot-map bank and table-window
behaviour against a model written from this chapter, with a table owner model
that answers after random delays and, when told a table is in use, refuses
writes to it while the datapath runs.
It covers ``i_rst_n`` and ``CTRL.DP_RESET`` each in mid-traffic and an access
in the first cycle after each. The bench is built with the large-build
package only, so the small build's layer-B and layer-C behaviour is checked
by lint and elaboration alone. Counter saturation is checked on a 4-bit
instance of the counter module, because 2^32 events do not fit a test. The
TS port and baseband timing are checked by the zk_ts bench and the top-level
tests.
