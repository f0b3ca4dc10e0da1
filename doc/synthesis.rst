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
5 GB. A unit takes 1 to 41 minutes (zk_chest) and the top about 42 minutes on a shared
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

Large build, measured by ``make synth`` on this release's tree with the clock
gates, before the zk_vit ring gates took the handover of an ended stream into
their enable. Each unit's ``zk_cg`` instances map to ``ICGx1_ASAP7_75t_R``
(18 in zk_sync, 6 in zk_vit). Area is the Yosys cell area including the
macros. Every unit meets 2,563 ps at WC before placement and passes the
memory check. The zk_demod row is older, from the tree before path selection,
and the top was not synthesized again.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - macros
     - WC slack (ps)
     - largest stage (ps / fanout)
     - worst path
   * - zk_chest
     - 128,615
     - 66,442
     - 15
     - 648
     - 65 / 4
     - ``i_path_threshold`` to ``u_profile.limit_low_r``
   * - zk_pilot
     - 78,731
     - 40,260
     - 9
     - 809
     - 70 / 10
     - ``u_in.y_r`` to ``u_in.power_re_r``
   * - zk_rs
     - 76,848
     - 20,594
     - 3
     - 1,364
     - 64 / 5
     - ``u_deint.in_tag_r`` to ``o_byte_ready``
   * - zk_sync
     - 42,839
     - 22,074
     - 5
     - 476
     - 66 / 4
     - ``i_gi_threshold`` to ``u_search.threshold_r``
   * - zk_tdi
     - 36,272
     - 1,304,936
     - 388
     - 1,141
     - 234 / 1
     - ``word_new_r`` to ``word_new_r``
   * - zk_vit
     - 23,366
     - 36,773
     - 10
     - 1,197
     - 54 / 3
     - ``i_llr_tag`` to ``o_llr_ready``
   * - zk_fft
     - 24,210
     - 43,236
     - 12
     - 1,010
     - 63 / 3
     - ``u_engine.u_twiddle.o_im`` to ``u_engine.u_butterfly.ri_r``
   * - zk_demap
     - 41,414
     - 15,553
     - 3
     - 1,114
     - 72 / 9
     - ``i_cell_tag`` to ``in_last_r``
   * - zk_tmcc
     - 13,282
     - 8,558
     - 2
     - 1,223
     - 73 / 4
     - ``u_detect.s3_previous_r`` to ``u_detect.s4_real_r``
   * - zk_regs
     - 10,121
     - 1,340
     - 0
     - 1,486
     - 68 / 8
     - ``i_apb_psel`` to ``u_counters.o_count``
   * - zk_fdi
     - 7,930
     - 24,598
     - 7
     - 1,427
     - 61 / 4
     - ``i_mode`` to ``half_meta_r``
   * - zk_ts
     - 31,928
     - 37,442
     - 10
     - 1,053
     - 94 / 5
     - ``i_frame_start`` to ``u_timer.backlog_r``

   * - zk_demod
     - 427,288
     - 1,597,681
     - 460
     - 777
     - 73 / 2
     - ``u_sync.u_cordic.step_r`` to ``u_sync.u_cordic.x_r``

zk_tdi is synthesized with its full store of 16 banks. Its row was measured
again with ``make synth UNITS=zk_tdi`` after the cell bank addressing was
changed, and has no failing endpoint. Before the change every failing endpoint
was an address pin of a cell macro, because one read or write address select,
decoded from ``delay_r``, drove all 384 macros (a slack of -10,116 ps). Every
bank now has its own word address and enable registers, loaded one cycle ahead
of the access, so each address flop drives only the 24 macros of its bank. The
worst path is now the merge of the write word. Its start, ``word_new_r``,
drives the write data pins of 128 macros plus its own feedback (a fanout of
129), and 1,131 ps of the 1,403 ps arrival is that flop's clock-to-output into
the unbuffered net. The largest stage column misses it, because ``syn/sta.tcl``
does not count the start flop's own stage. The small build (``BUILD=small
make synth UNITS=zk_tdi``), also run again after the change, leaves 1,451 ps of
slack, with ``i_mode`` to ``access_count_r`` as its worst path.

The zk_demod row comes from an earlier tree, after the zk_tdi bank
addressing and the zk_ts linked lists but before path selection, and took
about 42 minutes.

zk_ts passes the memory check because the largest writable arrays left for
Yosys are the pool's links (``u_queue.link_r``, 2,048 bits as mapped) and
packet flags (``u_queue.flags_r``, 1,792 bits), both built from flops below
the 4,096-bit limit. zk_chest's shifted filter taps form a constant table of
86,016 bits, which maps to logic, so ``SYNTH_MEMORY_MAX_BITS`` is 131,072 in
``syn/config.mk``, and ``syn/summary.py`` still holds every writable memory to
4,096 bits.

zk_sync reports one unconstrained endpoint (``u_search.tolerance_r[1]``),
which is reached from the reset alone.

Small build
-----------

Every unit of the small build was synthesized again by ``BUILD=small make
synth`` on the RTL at the start of this release, before the clock gates, the
mixed-group scale and the planned-switch flush, so the rows predate those
changes. Every unit meets 2,563 ps at WC before placement and passes the
memory check. The top ``zk_demod`` of the small build was not run again. Its
last attempt ran past the script's limit of 3,600 s on the loaded machine.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - macros
     - WC slack (ps)
     - worst path
   * - zk_pilot
     - 78,150
     - 26,766
     - 5
     - 899
     - ``u_in.y_r`` to ``u_in.power_re_r``
   * - zk_chest
     - 122,330
     - 29,785
     - 7
     - 583
     - ``i_path_threshold`` to ``u_profile.limit_high_r``
   * - zk_sync
     - 42,733
     - 12,351
     - 3
     - 450
     - ``i_gi_threshold`` to ``u_search.threshold_r``
   * - zk_rs
     - 36,860
     - 8,358
     - 1
     - 1,478
     - ``u_deint.in_data_r`` to ``o_byte_ready``
   * - zk_tdi
     - 9,136
     - 168,833
     - 50
     - 1,423
     - ``i_mode`` to ``o_access_count``
   * - zk_vit
     - 21,767
     - 23,034
     - 6
     - 1,351
     - ``i_restart`` to ``u_out.u_buffer.o_rdata``
   * - zk_fft
     - 22,684
     - 12,894
     - 3
     - 1,092
     - ``u_engine.u_butterfly.y_re_r`` to ``u_engine.u_butterfly.ri_r``
   * - zk_tmcc
     - 11,429
     - 2,273
     - 2
     - 1,227
     - ``u_detect.s3_value_r`` to ``u_detect.s4_real_r``
   * - zk_demap
     - 22,243
     - 6,261
     - 1
     - 1,104
     - ``i_tbus_req`` to ``u_table.o_qam64_layout``
   * - zk_regs
     - 6,423
     - 843
     - 0
     - 1,415
     - ``i_apb_psel`` to ``table_index_r``
   * - zk_fdi
     - 7,284
     - 11,099
     - 3
     - 1,456
     - ``i_mode`` to ``half_meta_r``
   * - zk_ts
     - 4,054
     - 7,235
     - 2
     - 1,347
     - ``i_output_delay`` to ``u_timer.backlog_r``

Not run
-------

Hold timing and the BC corner were not timed. Neither top was synthesized on
this release's tree, and the small build's units were not synthesized again
after the clock gates. Floorplan, placement, routing and the gate-level
simulation of the netlist were not run, and ``make pnr`` is not set up.
