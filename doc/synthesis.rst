Synthesis
=========

Every unit and the top ``zk_demod`` are synthesized for ASAP7 by
the synthesis step of the OpenROAD flow and then timed at the slow corner with
OpenSTA. ``make synth`` runs both for the large build. The results below are
from the gate netlist straight out of Yosys, before floorplan, placement and
buffering.

Flow
----

``syn/synth.sh`` runs ``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk
UNIT=<module> synth`` for each unit, two at a time, with every job held to
5 GB. A unit takes 1 to 10 minutes and the top about 34 minutes on a shared
8-core machine. The one config takes the unit as ``UNIT`` and the build as ``BUILD``
(``large`` by default), reads the file list ``rtl/zk_demod_<build>.f`` through
``read_slang`` with ``SYNTHESIS`` defined, and maps with ``SYNTH_ARGS =
-noabc`` and an empty ``ADDER_MAP_FILE`` at the WC corner. Under ``SYNTHESIS``
``zk_spram`` tiles every array over 4,096 bits onto ``fakeram7_2048x39``,
``fakeram7_256x32`` or ``fakeram7_64x256``, whose Liberty views from the
platform are read as black boxes and timing models. Smaller arrays become
flops.

The flow refuses any inferred memory over ``SYNTH_MEMORY_MAX_BITS``. Yosys
turns the FFT twiddle table into a read-only memory of 2,048 x 29 bits, which
maps to logic, so the limit is raised to 65,536 bits in ``syn/config.mk``.
``syn/summary.py`` then fails any unit whose netlist still holds a writable
memory over 4,096 bits, which would be a RAM that bypassed ``zk_spram``.

``syn/sta.tcl`` reads the WC Liberty files of the flow and the three macros,
the netlist and ``syn/constraints.sdc``. It writes the worst setup path, the
failing endpoints grouped by register, and ``check_setup``. ``syn/summary.py``
collects cells and area from the Yosys statistics and prints the table.
``make synth`` fails when a unit does not synthesize, cannot be timed, keeps a
large writable memory or has negative setup slack. ``make synth
UNITS="zk_fft zk_vit"`` runs some units, ``BUILD=small`` the small build, and
``RETIME=1`` times the existing netlists again after a constraint change.
Netlists and reports are written under ``build/synth/``.

Constraints
-----------

==================  =========================  ==========================================
item                value                      applies to
==================  =========================  ==========================================
clock               2,563 ps (390.1 MHz)       ``i_clk``, ideal, no uncertainty
input delay         513 ps max, 0 ps min       every input but the clock and the resets
output delay        513 ps max, 0 ps min       every output
resets              untimed                    ``i_rst_n``, ``i_dp_rst_n``
corner              WC (SS Liberty, RVT)       setup only
==================  =========================  ==========================================

The resets are left untimed because they are unbuffered until placement. The
netlist has no wire parasitics, and no net has been buffered for fanout yet,
so a net that drives hundreds of pins shows a delay that the flow's repair
after placement will mostly remove. The column "largest stage" gives the slowest
single cell of the worst path with the fanout of the net it drives, to tell
such a net from deep logic.

Results
-------

Large build, measured by ``make synth``. Area is the Yosys cell area including
the macros.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - macros
     - WC slack (ps)
     - largest stage (ps / fanout)
     - worst path
   * - zk_sync
     - 41,519
     - 21,896
     - 5
     - 646
     - 65 / 6
     - ``i_impulse_threshold`` to ``u_impulse.limit_r``
   * - zk_fft
     - 22,873
     - 43,052
     - 12
     - 1,087
     - 74 / 4
     - ``u_engine.u_twiddle.o_im`` to ``u_engine.u_butterfly.ii_r``
   * - zk_pilot
     - 78,608
     - 40,252
     - 9
     - 894
     - 70 / 5
     - ``u_in.y_r`` to ``u_in.power_im_r``
   * - zk_tmcc
     - 13,148
     - 8,534
     - 2
     - 1,219
     - 68 / 7
     - ``u_detect.s3_previous_r`` to ``u_detect.s4_real_r``
   * - zk_chest
     - 74,756
     - 56,568
     - 14
     - 959
     - 67 / 5
     - ``u_equalize.n_r`` to ``u_equalize.rounded_im_r``
   * - zk_fdi
     - 7,729
     - 24,567
     - 7
     - 1,454
     - 64 / 1
     - ``i_mode`` to ``half_meta_r``
   * - zk_tdi
     - 35,172
     - 1,304,765
     - 388
     - -10,116
     - 12,290 / 384
     - ``delay_r`` to the ``addr_in`` pins of every cell macro
   * - zk_demap
     - 11,128
     - 1,546
     - 0
     - 971
     - 62 / 3
     - ``i_param_sets`` to ``o_cell_ready``
   * - zk_vit
     - 22,976
     - 36,642
     - 10
     - 1,336
     - 59 / 10
     - ``i_restart`` to ``u_out.u_buffer.o_rdata``
   * - zk_rs
     - 76,777
     - 20,524
     - 3
     - 1,331
     - 77 / 2
     - ``u_deint.in_tag_r`` to ``o_byte_ready``
   * - zk_ts
     - 46,190
     - 39,747
     - 10
     - 1,197
     - 68 / 5
     - ``i_output_delay`` to ``u_timer.backlog_r``
   * - zk_regs
     - 10,043
     - 1,326
     - 0
     - 1,434
     - 92 / 7
     - ``i_apb_psel`` to ``u_counters.o_count``
   * - zk_demod
     - 385,924
     - 1,592,092
     - 460
     - -10,232
     - 12,278 / 384
     - ``u_regs.o_dp_rst_n`` to the ``addr_in`` pins of every zk_tdi cell macro

zk_tdi is synthesized with its full store of 16 banks. Every one of its 4,224
failing endpoints, and every failing endpoint of the top, is an address pin of
a zk_tdi cell macro. The word address is
selected between the read and the write address by ``cell_write``, which
depends on ``delay_r[9] != 0``, and the one multiplexer output per address bit
drives all 384 cell macros. The logic ahead of that net takes 338 ps, and the
rest of the arrival is the unbuffered net. Buffering will remove most of it,
but the 4,224 address pins are spread over about 1.3 mm2 of macros, so the
address should be registered once per bank, one stage ahead of the access,
with the write flag carried as a register rather than decoded from
``delay_r``. In the small build (``BUILD=small make synth UNITS=zk_tdi``) the
same net drives 48 macros, takes 1,565 ps and leaves 548 ps of slack.

zk_ts fails the memory check. Its queue list (``u_queue.list_r``, 7,680 bits
over the three layers) is a writable array over 4,096 bits, read without a
clock, so it is built from flops instead of going through ``zk_spram``.

The top was synthesized from an earlier zk_pilot and zk_ts than the two rows
above, in which the queue list was not yet over the limit.

zk_sync reports one unconstrained endpoint (``u_search.tolerance_r[1]``),
which is reached from the reset alone.

Not run
-------

Hold timing and the BC corner were not timed, and of the small build only
zk_tdi was synthesized. Floorplan,
placement, routing and the gate-level simulation of the netlist were not run,
and ``make pnr`` is not set up.
