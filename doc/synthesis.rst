Synthesis
=========

Every unit and the top ``zk_demod`` are synthesized for ASAP7 by
the synthesis step of the OpenROAD flow and then timed at the slow corner with
OpenSTA. ``make synth`` runs both for the large build. Its results are
from the gate netlist straight out of Yosys, before floorplan, placement and
buffering. ``make pnr`` takes one unit through floorplan, placement, clock
tree, routing and sign-off timing at both corners, and ``make gate`` simulates
a synthesized netlist against the RTL.

Flow
----

``syn/synth.sh`` runs ``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk
UNIT=<module> synth`` for each unit, two at a time unless ``JOBS`` says
otherwise, with every job held to 5 GB. Run one at a time (``JOBS=1``) on the
shared 8-core machine, a unit of this release's tree takes 40 seconds to 11 minutes for
synthesis and timing together. A top took 42 to 92 minutes on earlier trees.
The one config takes the unit as ``UNIT`` and the build as ``BUILD``
(``large`` by default), reads the file list ``rtl/zk_demod_<build>.f`` through
``read_slang`` with ``SYNTHESIS`` defined, and maps with ``SYNTH_ARGS =
-noabc`` and an empty ``ADDER_MAP_FILE`` at the WC corner. Under ``SYNTHESIS``
``zk_spram`` tiles every array over 4,096 bits onto ``fakeram7_2048x39``,
``fakeram7_256x32`` or ``fakeram7_64x256``, whose Liberty views from the
platform are read as black boxes and timing models. Smaller arrays become
flops.

The flow refuses any inferred memory over ``SYNTH_MEMORY_MAX_BITS``. Yosys
turns the FFT twiddle table into a read-only memory of 2,048 x 29 bits, which
maps to logic, so the limit is raised in ``syn/config.mk``, and it was raised
again for zk_chest's filter taps (Results).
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

The rows of the large build give the run that measured them. A row measured
on this release's tree names its ``make synth`` command, and the syntheses
were run one at a time. A row marked as from an earlier tree has not been run
again on this tree. Area is the Yosys cell area including the macros. Each
unit's ``zk_cg`` instances map to ``ICGx1_ASAP7_75t_R`` (18 in zk_sync, 6 in
zk_vit). A unit passes the memory check when ``syn/summary.py`` finds no
writable memory over 4,096 bits left outside the macros. Every unit of both
builds meets 2,563 ps at WC before placement with no failing endpoint and
passes the memory check. Neither top was synthesized on this tree, because a
top needs more memory than the machine had free beside a layout run.

The zk_chest and zk_pilot rows were measured before the zk_pilot fix for an
abandoned symbol and the three zk_chest fixes (doc/verification.rst). After
them, ``make synth UNITS=zk_pilot`` gave 78,828 cells, 40,269 um2 and 842 ps
(``u_in.o_high_re`` to ``u_estimate.u_cordic.x_r``), and ``make synth
UNITS=zk_chest`` 55,341 cells, 57,246 um2 and 620 ps on the same worst path,
both with no failing endpoint. Their small builds were not synthesized again.
These zk_chest figures still include the MER, which has since moved to
zk_fdi, and zk_chest was not synthesized after the move. The zk_fdi row is
from after it, on the large build only.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - macros
     - WC slack (ps)
     - largest stage (ps / fanout)
     - worst path
     - measured by
   * - zk_chest
     - 55,134
     - 57,237
     - 15
     - 501
     - 66 / 6
     - ``i_path_threshold`` to ``u_profile.limit_low_r``
     - ``make synth UNITS=zk_chest``
   * - zk_pilot
     - 78,418
     - 40,237
     - 9
     - 795
     - 62 / 3
     - ``u_in.o_low_im`` to ``u_estimate.u_cordic.y_r``
     - ``make synth UNITS=zk_pilot``
   * - zk_rs
     - 77,503
     - 20,680
     - 3
     - 1,308
     - 66 / 5
     - ``u_deint.in_tag_r`` to ``o_byte_ready``
     - ``make synth UNITS=zk_rs``
   * - zk_sync
     - 43,030
     - 22,107
     - 5
     - 656
     - 65 / 6
     - ``i_impulse_threshold`` to ``u_impulse.limit_r``
     - ``make synth UNITS=zk_sync``
   * - zk_tdi
     - 36,272
     - 1,304,936
     - 388
     - 1,141
     - 234 / 1
     - ``word_new_r`` to ``word_new_r``
     - ``make synth UNITS=zk_tdi``
   * - zk_vit
     - 23,759
     - 36,800
     - 10
     - 1,244
     - 78 / 1
     - ``i_llr_tag`` to ``g_layer[2].u_ring.count_r``
     - ``make synth UNITS=zk_vit``
   * - zk_fft
     - 24,210
     - 43,236
     - 12
     - 1,010
     - 63 / 3
     - ``u_engine.u_twiddle.o_im`` to ``u_engine.u_butterfly.ri_r``
     - ``make synth UNITS=zk_fft``
   * - zk_demap
     - 40,685
     - 15,563
     - 3
     - 1,071
     - 75 / 10
     - ``i_cell_tag`` to ``in_last_r``
     - ``make synth UNITS=zk_demap``
   * - zk_tmcc
     - 13,086
     - 8,540
     - 2
     - 1,287
     - 66 / 4
     - ``u_detect.s3_previous_r`` to ``u_detect.s4_real_r``
     - ``make synth UNITS=zk_tmcc``
   * - zk_regs
     - 10,120
     - 1,340
     - 0
     - 1,486
     - 68 / 8
     - ``i_apb_psel`` to ``u_counters.o_count``
     - ``make synth UNITS=zk_regs``
   * - zk_fdi
     - 14,356
     - 25,417
     - 7
     - 1,325
     - 64 / 10
     - ``i_mode`` to ``half_config_r``
     - ``make synth UNITS=zk_fdi``, with the cell scale and the MER
   * - zk_ts
     - 31,928
     - 37,442
     - 10
     - 1,053
     - 94 / 5
     - ``i_frame_start`` to ``u_timer.backlog_r``
     - ``make synth UNITS=zk_ts``

   * - zk_demod
     - 427,288
     - 1,597,681
     - 460
     - 777
     - 73 / 2
     - ``u_sync.u_cordic.step_r`` to ``u_sync.u_cordic.x_r``
     - earlier tree, not run again

zk_tdi is synthesized with its full store of 16 banks and has no failing
endpoint. Before the cell bank addressing was changed, every failing endpoint
was an address pin of a cell macro, because one read or write address select,
decoded from ``delay_r``, drove all 384 macros (a slack of -10,116 ps). Every
bank now has its own word address and enable registers, loaded one cycle ahead
of the access, so each address flop drives only the 24 macros of its bank. The
worst path is now the merge of the write word. Its start, ``word_new_r``,
drives the write data pins of 128 macros plus its own feedback (a fanout of
129), and 1,131 ps of the 1,403 ps arrival is that flop's clock-to-output into
the unbuffered net. The largest stage column misses it, because ``syn/sta.tcl``
does not count the start flop's own stage.

The zk_demod row comes from an earlier tree, after the zk_tdi bank
addressing and the zk_ts linked lists but before path selection, and took
about 42 minutes.

zk_ts passes the memory check because the largest writable arrays left for
Yosys are the pool's links (``u_queue.link_r``, 2,048 bits as mapped) and
packet flags (``u_queue.flags_r``, 1,792 bits), both built from flops below
the 4,096-bit limit. zk_chest's shifted filter taps form a constant table of
43,008 bits, which maps to logic. ``SYNTH_MEMORY_MAX_BITS`` is 131,072 in
``syn/config.mk``, set when that table held 86,016 bits, and ``syn/summary.py``
still holds every writable memory to 4,096 bits.

``check_setup`` reports one to three unconstrained endpoints in each unit,
each reached from the untimed resets alone. In every unit one is the data pin
of a clock gate's reset flop (``dp_rst_n_r``). zk_sync adds the reset flop of
its second gate and one search register (``u_search.tolerance_r[1]`` in the
large build, ``u_search.block_end_r[1]`` in the small one), zk_rs the reset
flop of its deinterleaver gate, and zk_chest its ``o_prof_ready`` output,
which is ``i_rst_n``.

Small build
-----------

The rows of the small build give their runs in the same way, each by
``BUILD=small make synth UNITS=<unit>`` on this release's tree unless marked as
from an earlier tree.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - macros
     - WC slack (ps)
     - worst path
     - measured by
   * - zk_pilot
     - 77,566
     - 26,726
     - 5
     - 826
     - ``u_estimate.u_cordic.step_r`` to ``u_estimate.u_cordic.x_r``
     - ``BUILD=small make synth UNITS=zk_pilot``
   * - zk_chest
     - 49,864
     - 20,699
     - 7
     - 584
     - ``i_path_threshold`` to ``u_profile.limit_high_r``
     - ``BUILD=small make synth UNITS=zk_chest``
   * - zk_sync
     - 43,225
     - 12,410
     - 3
     - 451
     - ``i_gi_threshold`` to ``u_search.threshold_r``
     - ``BUILD=small make synth UNITS=zk_sync``
   * - zk_rs
     - 38,301
     - 8,498
     - 1
     - 1,459
     - ``u_deint.g_layer[0].layer_pos_r`` to ``o_byte_ready``
     - ``BUILD=small make synth UNITS=zk_rs``
   * - zk_tdi
     - 9,073
     - 168,830
     - 50
     - 1,429
     - ``i_mode`` to ``u_table.o_factor_sum``
     - ``BUILD=small make synth UNITS=zk_tdi``
   * - zk_vit
     - 20,508
     - 22,997
     - 6
     - 1,316
     - ``i_restart`` to ``g_layer[0].u_ring.count_r``
     - ``BUILD=small make synth UNITS=zk_vit``
   * - zk_fft
     - 22,698
     - 12,891
     - 3
     - 921
     - ``u_engine.u_twiddle.o_re`` to ``u_engine.u_butterfly.rr_r``
     - ``BUILD=small make synth UNITS=zk_fft``
   * - zk_tmcc
     - 11,587
     - 2,293
     - 2
     - 1,400
     - ``u_detect.s3_value_r`` to ``u_detect.s4_imag_r``
     - ``BUILD=small make synth UNITS=zk_tmcc``
   * - zk_demap
     - 23,964
     - 6,445
     - 1
     - 1,089
     - ``i_tbus_req`` to ``u_table.o_qam64_fits``
     - ``BUILD=small make synth UNITS=zk_demap``
   * - zk_regs
     - 6,280
     - 835
     - 0
     - 1,522
     - ``i_apb_psel`` to ``u_tmcc_capture.o_data``
     - ``BUILD=small make synth UNITS=zk_regs``
   * - zk_fdi
     - 7,335
     - 11,107
     - 3
     - 1,466
     - ``i_mode`` to ``half_config_r``
     - ``BUILD=small make synth UNITS=zk_fdi``
   * - zk_ts
     - 4,057
     - 7,235
     - 2
     - 1,322
     - ``i_output_delay`` to ``u_timer.backlog_r``
     - ``BUILD=small make synth UNITS=zk_ts``

   * - zk_demod
     - 368,652
     - 307,937
     - 83
     - 624
     - ``u_chest.u_equalize.n_r`` to ``u_chest.u_equalize.rounded_im_r``
     - earlier tree, not run again

The small top was synthesized by ``BUILD=small make synth UNITS=zk_demod`` on
an earlier tree, with zk_chest from before its multipliers were shared. It
took 5,503 s on the loaded machine, meets 2,563 ps at WC with no failing
endpoint and passes the memory check.

Layout
------

``make pnr UNIT=<unit>`` takes one unit through the whole OpenROAD flow, from
synthesis to the routed and filled block, with the config ``syn/pnr.mk`` and
the constraints ``syn/pnr.sdc``, into ``build/pnr/<unit>_<build>/``.
``BUILD=small`` selects the small build and ``NUM_CORES`` the threads
(default ``nproc``). The config includes ``syn/config.mk``, so synthesis, the
macros, both corners and the memory limit are the same as for ``make synth``,
and adds the floorplan and placement settings below.

==========================  ==========  ==============================================
setting                     value       reason
==========================  ==========  ==============================================
``CORE_UTILIZATION``        40 %        macros take most of a block's area
``CORE_ASPECT_RATIO``       1
``CORE_MARGIN``             2 um
``PLACE_DENSITY``           0.60        placement is kept open around the macros
``MACRO_PLACE_HALO``        2 um, 2 um  from ``syn/config.mk``
``CORNERS``                 WC BC       slow and fast corner in every timing step
``TNS_END_PERCENT``         100         every failing endpoint is repaired
``SKIP_LAST_GASP``          1           saves run time, every unit has setup slack
``HOLD_SLACK_MARGIN``       8 ps        hold repair ends before detailed routing
``GDS_ALLOW_EMPTY``         ``fake.*``  the fakeram macros have no layout
==========================  ==========  ==============================================

zk_tmcc of the large build is given 25 %, because at 40 % its core is lower
than its ``fakeram7_2048x39`` macros, as for zk_ts of the small build (Results). zk_regs of the large build has a hold margin of
20 ps (Results).

The constraints differ from those of ``make synth`` in three ways. The clock
has 50 ps of uncertainty for setup and hold, which stands for source jitter
and the skew between this block's clock tree and a neighbour's. The minimum
input delay is 50 ps, about the fastest clock-to-output of an ASAP7 flop at
BC plus a short wire. Both resets are timed as data inputs with the same
delays as every other input, because ``i_rst_n`` comes from the integrator's
reset synchronizer on ``i_clk`` and ``i_dp_rst_n`` from a zk_regs flop, and the
flow buffers them after placement. The maximum delays stay at 513 ps on each
side, so paths between units are budgeted the same way as in synthesis.

The port delays are taken from the clock at one of the block's own flop clock
pins (``-reference_pin``, the first register clock pin by name), because the
neighbouring units hang on the same clock tree. Before clock tree synthesis
that pin sees the ideal clock, and afterwards its propagated clock at each
corner, so an input launched by a neighbour's flop arrives as late as the
block's own clock does. With the delays taken from the ideal clock at
``i_clk``, as in an earlier version of these constraints, every input path had
to be delayed by the whole insertion delay (600 to 670 ps at WC in zk_vit) to
meet hold, and the flow inserted 1,730 hold buffers on the inputs of zk_vit
and could not close hold on the small build's zk_ts at all.

The fakeram Liberty views exist for one corner only, so the same macro timing
is read for WC and BC.

``syn/pnr_report.py`` checks a finished run. It reads the area, the
utilization, the cell and macro counts and the flow's worst slack from
``6_report.json``, the DRC count after detailed routing from
``5_2_route.json`` (and checks it against ``5_route_drc.rpt`` when the flow
wrote one), and the total power at each corner from ``6_finish.rpt``. Because
the flow's reports give the worst slack over both corners together,
``syn/pnr_sta.tcl`` loads ``6_final.odb`` with the extracted parasitics
through the flow's own loader (``make run``) and reports the worst setup and
hold slack and the TNS at WC and at BC, with the worst path of each, and
counts signal nets without wires. The script fails when a file or a report
section is missing or cannot be parsed, when any slack at either corner is
negative, when the corner timing and the flow's worst slack differ by more
than 1 ps, when a DRC violation remains or when a net is unrouted. ``make
pnr-report UNIT=<unit> PNR_WORK=<dir>`` runs the same checks on a flow run in
another directory. The power is with the flow's default switching activity.

Results
~~~~~~~

zk_tmcc of the large build was laid out with ``make pnr UNIT=zk_tmcc`` on a
copy of this release's tree before zk_chest's change, with the constraints
above but without ``HOLD_SLACK_MARGIN``, on 4 threads of the shared machine
(about 3 hours, most of it in detailed routing). It routed with no DRC
violation and meets setup at both corners, but ``syn/pnr_report.py`` fails it
on hold: -2.6 ps at WC (an input port, ``i_force[40]``, to
``u_frame.o_frame_symbol[1]``) and -1.8 ps at BC (``u_params.entries_r`` to
``u_params.received_r``), with a TNS of -10.4 and -26.9 ps. Hold was met after
clock tree synthesis (+0.03 ps, 470 buffers, mostly on the fakeram data pins)
and is not repaired after detailed routing, so the routed wires took the last
picoseconds.

The second attempt ran on a copy of the tree of this release with
``HOLD_SLACK_MARGIN`` at 20 ps and stopped in clock tree synthesis. The hold
repair inserted 3,314 buffers, reached the flow's buffer limit and ended with
the error RSZ-0060, while the worst hold endpoint, the data input
``wd_in[1]`` of the ``u_detect.u_previous`` macro, stayed at -6.0 ps (TNS
-23.5 ps) from the first buffer to the last. After two attempts zk_tmcc is
listed with the first attempt's figures. The margin is now 8 ps, untried on
zk_tmcc.

zk_regs of the large build, with no macros, was laid out with ``make pnr
UNIT=zk_regs`` and the 8 ps margin on a copy of this release's tree before the
zk_pilot and zk_chest fixes, which do not touch it, in about an hour on 4
threads of the shared machine. It routed with no DRC violation and meets
setup with 862 ps at WC, and the global-route repair found no hold endpoint
below the margin. After detailed routing ``syn/pnr_report.py`` fails it on
hold at BC by -2.3 ps, on the path from ``u_ac_capture.o_captured`` to
``irq_status_r[6]``, which starts on the gated ``ac_capture`` clock and ends
on the ungated one, so the routed clock wires took about 10 ps of that
margin. The second attempt, with a margin of 20 ps for zk_regs and
otherwise the same tree and settings, passes ``make pnr``. It routed with no
DRC violation, with 847 ps of setup slack at WC and 15.4 ps of hold slack at
BC (38.5 ps at WC), 12,946 cells (1,619 more than the first attempt, most of
them hold buffers), 46.9 % utilization and 1.31 mW at WC with the flow's
default activity, in about an hour.

The zk_vit layout ran with the flow, config and constraints of ``make pnr
UNIT=zk_vit`` from a copy of this release's tree, with its work directory
outside the worktree. It was stopped in the first iteration of detailed
routing, 80 % through with 1,707 violations left and 12.8 GB of memory, after
2.5 hours there on the shared machine, so it has no routed result. Its figures
are the flow's own, after global routing, over both corners together, and
``syn/pnr_report.py`` has not checked it.

.. list-table::
   :header-rows: 1

   * - block
     - build
     - cells
     - macros
     - WC setup slack (ps)
     - BC hold slack (ps)
     - area (um2)
     - utilization
     - DRC
     - result
   * - zk_tmcc
     - large
     - 17,033
     - 2
     - 960
     - -1.8 (WC -2.6)
     - 32,819
     - 25.7 %
     - 0
     - fails on hold (first of two attempts)
   * - zk_regs
     - large
     - 12,946
     - 0
     - 847
     - 15.4 (WC 38.5)
     - 3,326
     - 46.9 %
     - 0
     - passes (second attempt)
   * - zk_vit
     - large
     - 30,606 after global routing
     - 10
     - 158 (worst of both corners)
     - -2 (worst of both corners)
     - 37,530
     - 40.5 %
     - not routed
     - stopped in detailed routing
   * - zk_ts
     - small
     - 7,228 after placement
     - 2
     - --
     - --
     - --
     - --
     - --
     - fails in clock tree synthesis

zk_ts of the small build was run twice with ``make pnr UNIT=zk_ts
BUILD=small``. At 40 % utilization the core (135 um square) was lower than
its ``fakeram7_2048x39`` macros (166.6 um), and the floorplan failed, so
``syn/pnr.mk`` sets 20 % for this block. The second run failed in the hold
repair after clock tree synthesis. The repair inserted 1,470 hold buffers for
567 endpoints and stopped at the flow's buffer limit with -88 ps of hold
slack left on a macro address pin, because every input of this small block
needs a chain of buffers several hundred picoseconds long to meet hold
against the propagated clock, with the port delays of the earlier
constraints. The zk_vit and zk_ts runs used those constraints and were not
run again with the port delays taken from the block's clock tree.

Gate-level simulation
---------------------

``make gate`` simulates the netlist of ``make synth UNITS=<unit>``
(``build/synth/<unit>_<build>/``) in Icarus Verilog 13 from an all-X state.
``UNIT`` is ``zk_vit`` (the default) or ``zk_rs``, and ``BUILD=small`` selects
the small build, whose netlist must be synthesized with the same ``BUILD``
first. ``dv/gate/run.py`` runs one test of the unit's RTL bench under Verilator
with ``+record``, which writes the bench's inputs and the DUT's outputs at
every clock edge to a trace. The test is ``rate12_high`` for zk_vit, ``three``
for zk_rs and ``single`` for the small build's zk_rs, and ``--test`` selects
another. ``dv/gate/tb_gate_<unit>.sv`` drives the netlist with the recorded
inputs, including the five reset clocks of ``i_rst_n``. In every clock from
the first one with ``i_rst_n`` high, every bit of every output must be 0 or 1
and equal to the RTL's, whether or not the valid of its port is high. The
netlist uses the ASAP7 cell models of the platform (RVT, TT, functional only,
since Icarus skips their specify blocks) and the project's own fakeram models
in ``rtl/sim``. A run fails when the netlist or a cell model is missing, the
RTL test fails, Icarus warns, or the trace has no output byte after reset.

Two groups of zk_vit registers are reset for this check. The output register
of ``zk_vit_out`` is reset with ``o_byte_valid``, so ``o_byte_data`` and
``o_byte_tag`` read 0 from reset until the first byte. Each ring resets the
end address and step count of a stream ended by a switch (``end_addr_r``,
``end_count_r``). These are read only while such a stream drains, but
synthesis folds the reset of ``count_r`` into next-state logic that also reads
``end_count_r``, and in the cell models the unknown count then kept
``count_r`` unknown through reset, which made ``o_llr_ready`` unknown in
both builds and ``o_busy`` in the large one. Neither change alters a flop
count of ``make power-flops``.

Both zk_vit builds were run by ``make gate`` and ``make gate BUILD=small`` on
the netlists of ``make synth UNITS=zk_vit`` from this tree. Both pass. On the
shared machine the runs took 24 and 61 minutes.

.. list-table::
   :header-rows: 1

   * - build
     - netlist cells
     - test
     - clocks compared
     - clocks before the first byte
     - bytes
     - result
   * - large
     - 23,759
     - ``rate12_high`` (seed 11)
     - 97,055
     - 10,957
     - 896
     - passes
   * - small
     - 20,508
     - ``rate12_high`` (seed 111)
     - 289,055
     - 37,069
     - 896
     - passes

The small build's zk_rs replay fails. It was run by ``make gate UNIT=zk_rs BUILD=small`` on
the small build's ``single`` test (seed 101) three times. The first run used
the netlist of the tree before ``zk_rs_pktbuf`` presented 0 on ``o_pkt_data``
and ``o_pkt_tag`` while its FIFO is empty (the FIFO entries have no reset).
The second followed that change, and the third followed the reset of the
decoder's working registers described below. In every run no output that was
known in the netlist differed from the RTL.

.. list-table::
   :header-rows: 1

   * - netlist
     - cells
     - clocks compared
     - bytes
     - control output unknown (clocks)
     - data or tag unknown, valid low (clocks)
     - data or tag unknown, valid high (clocks)
     - result
   * - before the FIFO change
     - 36,808
     - 43,582
     - 12,220
     - 1
     - 26,007
     - 17,448
     - fails
   * - after the FIFO change
     - 37,155
     - 43,582
     - 12,220
     - 1
     - 0
     - 17,448
     - fails
   * - with the decoder registers reset
     - 38,301
     - 43,582
     - 12,220
     - 0
     - 0
     - 17,444
     - fails

The unknown values were traced by printing, at chosen clocks, every flop of
the netlist whose output was unknown, in the Icarus run of the same trace.
Two causes were found. Neither is a dependence of the RTL on an
uninitialized value. On the RTL from before the change below, a four-state
Icarus run of the elaborated design (Yosys ``proc`` and ``flatten`` of
``zk_rs`` with the same macro models), started from X on the same trace,
passes the comparison with every output known, and the ``zk_rs_small`` bench
passes with the initial-state seeds 7 and 1234 of ``--reset-seed``. These
runs were made by hand and are not a make target.

The first cause was in the decoder. The Berlekamp-Massey cells
(``u_bm.delta_r``, ``theta_r``, ``gamma_r``, ``k_r``) had no reset, because
the RTL loads every cell from the syndromes when a codeword starts. In the
netlist that load is merged with the iteration logic. At the first start
(clock 13,690), with every syndrome known, two bits of ``delta_r`` became
unknown, and the unknown spread to 104 bits of ``theta_r``, the locator, the
Chien search and the verdict. The Chien terms and the Forney terms are loaded
the same way. All of these registers are now reset by ``i_dp_rst_n``
(doc/rs.rst). On the resynthesized netlist they are known from reset, and
the first verdict on ``o_corrected`` and ``o_uncorrectable`` is known and
equal to the RTL. A second run of that netlist by hand, with a monitor on
``o_pkt_tag``, found the tag (error flag included) known and equal to the RTL
in all 17,533 clocks in which the RTL had ``o_pkt_valid`` high.

The second cause remains. A few bits of the packet-ring counters of
``zk_rs_pktbuf`` stay unknown through reset although the RTL resets them
(``write_ptr_r`` bits 0 and 7 and ``read_ptr_r`` bit 1 in the first
netlists, ``write_ptr_r`` bit 0, ``read_ptr_r`` bit 1 and ``written_r`` bit 1
in the third). ABC maps the next state of such a bit as (~q | a) & (q | b),
a select on the bit's own value q. In reset both a and b are 0, but the cell
models give an unknown result for an unknown q, so the bit never leaves X.
The first write of the ring then makes the whole write pointer unknown, and
from the first packet on the bytes after the sync byte are read from unknown
addresses. The RTL cannot rule out this mapping. In a trial synthesis of
``zk_rs_pktbuf`` alone with the same ABC script, clocking the pointers only
when they move, or masking their next state with the reset, left other bits
unknown. Two ways remain untried: keeping the synchronous reset of these
flops out of the logic that ABC restructures, which is a change to the flow,
and addressing the ring from the byte positions that the deinterleaver
already knows instead of from counters.

The third run took 15 minutes. Its four fewer unknown clocks are the sync
byte of the first packet, whose tag is now known.

The large build's zk_rs replay fails too. It was run once by
``make gate UNIT=zk_rs`` on the netlist of ``make synth UNITS=zk_rs`` from this
release's tree (77,503 cells), with the ``three`` test, and took 80 minutes on
the shared machine. An earlier run, on the netlist from before the FIFO
change, had been stopped a third of the way through.

.. list-table::
   :header-rows: 1

   * - netlist
     - cells
     - clocks compared
     - clocks before the first byte
     - bytes
     - control output unknown (clocks)
     - data or tag unknown (clocks)
     - known output differs (clocks)
     - result
   * - large build, this tree
     - 77,503
     - 100,700
     - 27,896
     - 30,456
     - 73,594
     - 0
     - 0
     - fails

Every output was known and equal to the RTL up to trace clock 27,110, after
all three layers had locked and 785 clocks before the first output byte. At
clock 27,111 ``o_byte_ready`` became unknown, and in the next two clocks two of
the three ``o_locked`` bits did too. They stayed unknown to the end of the
trace, so every one of the last 73,594 clocks is counted as a control output
unknown, and the data and tag counts cover only the clocks before.

The cause is the one left in the small build. Two short Icarus runs of the same
netlist and trace, made by hand with a VCD dump of the netlist (not a make
target), show that ten clocks after reset ends the ring counters of
``zk_rs_pktbuf`` already hold unknown bits: ``write_ptr_r`` bit 0 of layer 0
and bits 0 and 1 of layer 1, ``read_ptr_r`` bit 1 of layer 1, ``written_r``
bit 1 of layer 0, and ``reserved_r`` bit 9 of layer 0 and bit 1 of layer 1.
By trace clock 27,100 all of layer 1's write pointer is unknown. The unknown
bits of layer 1's ``reserved_r`` then move upward, bits 6, 7 and 8 in the ten
clocks up to 27,110, until the ring's room flag (``reserved_r`` against the
ring depth) and with it ``o_byte_ready`` become unknown at 27,111. From there
the deinterleaver's registers (``u_deint``) and ``o_locked`` follow.

Not run
-------

The layouts of zk_sync and zk_tdi were not run. On the shared machine the
detailed routing of zk_vit alone took hours, and one layout runs at a time to
stay within memory (zk_vit's router held 9 GB). The flow's synthesis of zk_sync
for its layout has run (42,839 cells, 5 macros), so ``make pnr UNIT=zk_sync``
continues from the floorplan. No other unit and neither top was laid out.

The gate-level simulation covers zk_vit with one bench test per build, which
pass, and zk_rs with one test of each build, which fail. No other
unit's netlist and no top-level test was simulated at gate level, and timing
was not annotated.

Neither top was synthesized on this tree, so both zk_demod rows are from
earlier trees. Every unit of both builds was synthesized and timed on it.
