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
shared 8-core machine, a unit of this release's tree takes 20 seconds to 11 minutes for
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
failing endpoints grouped by register, ``check_setup`` and the port figures:
the latest arrival at an output, the worst slack from an input to a register
and the worst path from an input straight to an output. ``syn/summary.py``
collects cells and area from the Yosys statistics and prints the table.
``make synth`` fails when a unit does not synthesize, cannot be timed, keeps a
large writable memory, has negative setup slack or lacks a port figure. ``make synth
UNITS="zk_fft zk_vit"`` runs some units, ``BUILD=small`` the small build, and
``RETIME=1`` times the existing netlists again after a constraint change.
Netlists and reports are written under ``build/synth/``.

Constraints
-----------

The block is laid out unit by unit, so a path from one unit to another is
timed in two parts, each against a port delay. The port budget splits the
period at the port. The driving unit must bring its output out within 800 ps
of the clock (an output delay of 2,563 - 800 = 1,763 ps), and the receiving
unit takes its input as arriving at 800 ps, so the two parts of every path
between units add up to the period. The split lies at 800 ps because the unit
outputs leave a flop or a few gates, at most 767 ps after the clock before
placement (zk_rs's ``o_byte_ready``) and 537 ps in every other unit, while an
input of zk_sync or zk_chest feeds up to 1.5 ns of logic to a register.

Two ready outputs depend on the valid or tag offered in the same cycle:
zk_vit's ``o_llr_ready`` selects the ring of the layer in ``i_llr_tag``, and
zk_chest's ``o_fd_ready`` follows ``i_fd_valid``. Such a path enters at 800 ps
and leaves for a unit that takes its input at 800 ps, so it would have no time
at all. The ready outputs of these two names, and the inputs that they drive
at the top (``i_llr_ready`` of zk_demap, ``i_fd_ready`` of zk_pilot and
zk_fft), are split at 1,400 ps instead. zk_pilot's ``o_fd_ready`` is a flop
and gets the later output with its name, and zk_fft the later input to match.
A path through two such ready ports would again have no time, and none exists.

The resets leave flops (the integrator's reset synchronizer and zk_regs's
``DP_RESET`` register on ``o_dp_rst_n``) and reach outputs of several units
through one or two gates, for example zk_fdi's ``o_tbus_rsp`` and zk_rs's
``o_byte_ready``. In ``make pnr`` they arrive at 300 ps, which leaves 450 ps
to the reset net's buffers and those gates under the output's 750 ps. zk_fdi
needed 471 ps there after global routing (Layout).
Every input but the clock is driven by a ``BUFx2_ASAP7_75t_R``, as by a
neighbouring unit's output buffer, and every output drives 5 fF, about one
input pin and 25 um of wire at the platform's 0.17 fF/um. The wires between
units at the top have no share of the period beyond that load.

=================  ==================================  ==============================================
item               value                               applies to
=================  ==================================  ==============================================
clock              2,563 ps (390.1 MHz)                ``i_clk``, ideal, no uncertainty
input delay        800 ps max, 0 ps min                every input but the clock, the resets and
                                                       the ready inputs
output delay       1,763 ps max, 0 ps min              every output but the ready outputs and
                                                       ``o_dp_rst_n``
ready inputs       1,400 ps max                        ``i_llr_ready``, ``i_fd_ready``
ready outputs      1,163 ps max                        ``o_llr_ready``, ``o_fd_ready``
reset output       2,263 ps max                        ``o_dp_rst_n`` (zk_regs)
resets             untimed, 300 ps in ``make pnr``     ``i_rst_n``, ``i_dp_rst_n``
driving cell       ``BUFx2_ASAP7_75t_R``               every input but the clock, and but the resets
                                                       in ``make synth``
load               5 fF                                every output
corner             WC (SS Liberty, RVT)                setup only
=================  ==================================  ==============================================

The resets are left untimed because they are unbuffered until placement. The
netlist has no wire parasitics, and no net has been buffered for fanout yet,
so a net that drives hundreds of pins shows a delay that the flow's repair
after placement will mostly remove. The column "largest stage" gives the slowest
single cell of the worst path with the fanout of the net it drives, to tell
such a net from deep logic.

Results
-------

Every unit row of both builds was measured with the constraints above, by
``make synth`` for the large build and ``BUILD=small make synth`` for the
small one, on the shared machine. zk_regs, zk_ts, zk_demap and zk_vit were
run one unit at a time (``JOBS=1``) at commit 72bc7bb, zk_pilot the same way
at commit 3ea37eb and zk_tmcc at commit b03f889. The rows
of the other units were recorded at commit 1b4731a with ``JOBS=3`` and
``JOBS=2``, and their RTL, the packages and ``syn/constraints.sdc`` have not
changed since. Area is the Yosys cell area including the macros. Each unit's
``zk_cg`` instances map to ``ICGx1_ASAP7_75t_R`` (18 in zk_sync, 6 in zk_vit).
A unit passes the memory check when ``syn/summary.py`` finds no writable
memory over 4,096 bits left outside the macros. Every unit of both builds
meets 2,563 ps at WC before placement with no failing endpoint and passes the
memory check. The worst path of most units now ends at an output port. Neither
top was synthesized on this tree, because a top needs more memory than the
machine had free beside a layout run, and its rows come from earlier trees
with the earlier port delays of 513 ps on each side.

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
   * - zk_regs
     - 10,073
     - 1,329
     - 0
     - 184
     - --
     - register ``o_dp_rst_n`` to its port
     - ``make synth`` at 72bc7bb
   * - zk_fdi
     - 14,229
     - 25,405
     - 7
     - 347
     - 58 / 1
     - a register to ``o_out_tag``
     - ``make synth``
   * - zk_ts
     - 33,186
     - 37,496
     - 10
     - 648
     - 47 / 0
     - ``u_slot_map.ack_r`` to ``o_tbus_rsp``
     - ``make synth`` at 72bc7bb
   * - zk_demap
     - 39,475
     - 15,421
     - 3
     - 433
     - 55 / 10
     - a register to ``o_llr_tag``
     - ``make synth`` at 72bc7bb
   * - zk_tmcc
     - 18,298
     - 9,255
     - 2
     - 495
     - 47 / 4
     - ``u_frame.state_r`` to ``o_frame_valid``
     - ``make synth`` at b03f889
   * - zk_vit
     - 25,161
     - 36,885
     - 10
     - 211
     - 57 / 1
     - ``i_llr_tag`` to ``o_llr_ready``
     - ``make synth`` at 72bc7bb
   * - zk_fft
     - 24,396
     - 43,249
     - 12
     - 419
     - 63 / 10
     - a register to ``o_fd_data``
     - ``make synth``
   * - zk_rs
     - 77,967
     - 20,700
     - 3
     - 33
     - 55 / 0
     - ``u_deint.in_tag_r`` to ``o_byte_ready``
     - ``make synth``
   * - zk_sync
     - 43,391
     - 22,134
     - 5
     - 226
     - 71 / 4
     - ``i_impulse_threshold`` to ``u_impulse.limit_r``
     - ``make synth``
   * - zk_tdi
     - 36,396
     - 1,304,947
     - 388
     - 439
     - 65 / 9
     - ``u_table.state_r`` to ``o_in_ready``
     - ``make synth``
   * - zk_pilot
     - 115,983
     - 44,827
     - 9
     - 642
     - 46 / 0
     - ``u_estimate.o_cfo_valid`` to ``o_sfo_valid``
     - ``make synth`` at 3ea37eb
   * - zk_chest
     - 52,149
     - 56,824
     - 15
     - 282
     - 80 / 3
     - ``i_path_threshold`` to ``u_profile.limit_low_r``
     - ``make synth``

   * - zk_demod
     - 427,288
     - 1,597,681
     - 460
     - 777
     - 73 / 2
     - ``u_sync.u_cordic.step_r`` to ``u_sync.u_cordic.x_r``
     - earlier tree and port delays, not run again

The port figures of each unit below come from the same runs. The output
column gives the latest arrival at any output after the clock, from a register
or macro, and its port. The input column gives the worst slack from an input to
a register or macro, and the last column the slack of the worst path straight
from an input to an output, both against the budgets of Constraints. The
output of zk_vit and zk_chest with the latest arrival is a ready output held
to 1,400 ps. Every other output is held to 800 ps, and only zk_rs's
``o_byte_ready`` comes within 50 ps of it. That path is over the 750 ps that
``make pnr`` allows with its setup uncertainty (Known issues of the README).

.. list-table::
   :header-rows: 1

   * - unit (large build)
     - latest output (ps)
     - worst input slack (ps)
     - input to output slack (ps)
   * - zk_regs
     - 151 (``o_apb_pready``)
     - 1,193 (``i_apb_psel``)
     - --
   * - zk_fdi
     - 453 (``o_out_tag``)
     - 1,007 (``i_mode``)
     - --
   * - zk_ts
     - 152 (``o_tbus_rsp``)
     - 930 (``i_output_delay``)
     - --
   * - zk_demap
     - 367 (``o_llr_tag``)
     - 862 (``i_tbus_req``)
     - --
   * - zk_tmcc
     - 305 (``o_frame_valid``)
     - 951 (``i_sync_tolerance``)
     - --
   * - zk_vit
     - 528 (``o_llr_ready``)
     - 931 (``i_llr_tag``)
     - 211 (``i_llr_tag`` to ``o_llr_ready``)
   * - zk_fft
     - 381 (``o_fd_data``)
     - 906 (``i_fd_ready``)
     - --
   * - zk_rs
     - 767 (``o_byte_ready``)
     - 1,344 (``i_tbus_req``)
     - --
   * - zk_sync
     - 246 (``o_gi``)
     - 226 (``i_impulse_threshold``)
     - --
   * - zk_tdi
     - 361 (``o_in_ready``)
     - 911 (``i_param_sets``)
     - --
   * - zk_pilot
     - 158 (``o_sfo_valid``)
     - 721 (``i_fd_ready``)
     - --
   * - zk_chest
     - 535 (``o_fd_ready``)
     - 282 (``i_path_threshold``)
     - 407 (``i_fd_valid`` to ``o_fd_ready``)

.. list-table::
   :header-rows: 1

   * - unit (small build)
     - latest output (ps)
     - worst input slack (ps)
     - input to output slack (ps)
   * - zk_regs
     - 151 (``o_apb_pready``)
     - 1,193 (``i_apb_psel``)
     - --
   * - zk_fdi
     - 453 (``o_out_data``)
     - 1,111 (``i_mode``)
     - --
   * - zk_ts
     - 151 (``o_tbus_rsp``)
     - 1,070 (``i_output_delay``)
     - --
   * - zk_demap
     - 397 (``o_llr_tag``)
     - 843 (``i_tbus_req``)
     - --
   * - zk_tmcc
     - 283 (``o_frame_valid``)
     - 1,037 (``i_sync_tolerance``)
     - --
   * - zk_vit
     - 440 (``o_llr_ready``)
     - 993 (``i_llr_tag``)
     - 494 (``i_llr_tag`` to ``o_llr_ready``)
   * - zk_fft
     - 381 (``o_fd_data``)
     - 880 (``i_fd_ready``)
     - --
   * - zk_rs
     - 664 (``o_byte_ready``)
     - 1,365 (``i_tbus_req``)
     - --
   * - zk_sync
     - 215 (``o_gi``)
     - 321 (``i_impulse_threshold``)
     - --
   * - zk_tdi
     - 337 (``o_out_data``)
     - 1,109 (``i_mode``)
     - --
   * - zk_pilot
     - 158 (``o_sfo_valid``)
     - 672 (``i_fd_ready``)
     - --
   * - zk_chest
     - 537 (``o_fd_ready``)
     - 304 (``i_path_threshold``)
     - 407 (``i_fd_valid`` to ``o_fd_ready``)

``o_byte_ready`` of zk_rs is combinational from the deinterleaver's input
register and the per-layer lock, position and codeword state that it selects
by the byte's layer (``rtl/rs/zk_rs_deint.sv``). Before placement about 300 ps
of its 767 ps is a chain of buffers on the layer select, which drives every
per-layer mux of the unit, and the flow's buffering after placement may
shorten it. A registered ready would change the cycle behaviour of the
handshake, and selecting the state by a one-hot copy of the layer did not
shorten the path before placement (771 ps), so the port is listed as a miss.

zk_tdi is synthesized with its full store of 16 banks and has no failing
endpoint. Before the cell bank addressing was changed, every failing endpoint
was an address pin of a cell macro, because one read or write address select,
decoded from ``delay_r``, drove all 384 macros (a slack of -10,116 ps). Every
bank now has its own word address and enable registers, loaded one cycle ahead
of the access, so each address flop drives only the 24 macros of its bank. The
slowest internal path is the merge of the write word, whose start,
``word_new_r``, drives the write data pins of 128 macros plus its own feedback
(a fanout of 129) through one unbuffered net. The largest stage column misses
such a start, because ``syn/sta.tcl`` does not count the start flop's own
stage.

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

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - macros
     - WC slack (ps)
     - worst path
     - measured by
   * - zk_regs
     - 6,417
     - 850
     - 0
     - 185
     - register ``o_dp_rst_n`` to its port
     - ``BUILD=small make synth`` at 72bc7bb
   * - zk_fdi
     - 13,504
     - 11,900
     - 3
     - 347
     - a register to ``o_out_data``
     - ``BUILD=small make synth``
   * - zk_ts
     - 4,018
     - 7,230
     - 2
     - 649
     - ``u_slot_map.ack_r`` to ``o_tbus_rsp``
     - ``BUILD=small make synth`` at 72bc7bb
   * - zk_demap
     - 22,157
     - 6,246
     - 1
     - 404
     - a register to ``o_llr_tag``
     - ``BUILD=small make synth`` at 72bc7bb
   * - zk_tmcc
     - 13,681
     - 2,557
     - 2
     - 517
     - ``u_frame.state_r`` to ``o_frame_valid``
     - ``BUILD=small make synth`` at b03f889
   * - zk_vit
     - 20,372
     - 22,992
     - 6
     - 494
     - ``i_llr_tag`` to ``o_llr_ready``
     - ``BUILD=small make synth`` at 72bc7bb
   * - zk_fft
     - 22,784
     - 12,898
     - 3
     - 419
     - a register to ``o_fd_data``
     - ``BUILD=small make synth``
   * - zk_rs
     - 37,936
     - 8,476
     - 1
     - 136
     - ``u_deint.g_layer.layer_pos_r`` to ``o_byte_ready``
     - ``BUILD=small make synth``
   * - zk_sync
     - 44,001
     - 12,493
     - 3
     - 321
     - ``i_impulse_threshold`` to ``u_impulse.limit_r``
     - ``BUILD=small make synth``
   * - zk_tdi
     - 9,058
     - 168,828
     - 50
     - 463
     - a register to ``o_out_data``
     - ``BUILD=small make synth``
   * - zk_pilot
     - 114,916
     - 31,259
     - 5
     - 642
     - ``u_estimate.o_cfo_valid`` to ``o_sfo_valid``
     - ``BUILD=small make synth`` at 3ea37eb
   * - zk_chest
     - 46,301
     - 20,221
     - 7
     - 304
     - ``i_path_threshold`` to ``u_profile.limit_low_r``
     - ``BUILD=small make synth``

   * - zk_demod
     - 368,652
     - 307,937
     - 83
     - 624
     - ``u_chest.u_equalize.n_r`` to ``u_chest.u_equalize.rounded_im_r``
     - earlier tree and port delays, not run again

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
``HOLD_SLACK_MARGIN``       15 ps       hold repair ends before detailed routing
``GDS_ALLOW_EMPTY``         ``fake.*``  the fakeram macros have no layout
==========================  ==========  ==============================================

zk_ts of the small build is given 20 %, because at 40 % its core is lower than
its ``fakeram7_2048x39`` macros (Results). zk_tmcc of the large build is given
50 % at an aspect ratio of 2 (a core of 93 by 185 um, just taller than those
macros) and zk_vit 60 % at 0.65 (309 by 200 um, over one row of ten macros),
because the router's work follows the core rather than the logic (Flow
findings).

The constraints differ from those of ``make synth`` in three ways. The clock
has 50 ps of uncertainty for setup, which stands for source jitter and for the
skew between this block's clock tree and a neighbour's, and 10 ps for hold,
which stands for on-chip variation between two branches of the tree. Jitter
does not enter a hold check, which launches and captures on one edge, and the
propagated clock gives the skew inside the block. The skew to a neighbour
(40 ps) is taken off the minimum port delays instead. The minimum input delay
is 10 ps, about the fastest clock-to-output of an ASAP7 flop at BC plus a
short wire (50 ps) less that skew, and the minimum output delay is -40 ps, a
receiving flop with zero hold clocked 40 ps late. Every port therefore has the
same hold check as with 50 ps of uncertainty and delays of 50 and 0 ps. Both
resets are timed as data inputs at 300 ps (Constraints), because ``i_rst_n``
comes from the integrator's reset synchronizer on ``i_clk`` and
``i_dp_rst_n`` from a zk_regs flop, and the flow buffers them after
placement. The maximum port delays, the driving cell and the load are those of
``make synth``, so with the 50 ps of setup uncertainty a unit output must
arrive by 750 ps.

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
counts signal nets without wires. The same run reports at WC the worst path
from a data input, the worst path to a data output and a path through each
reset and ready port of the block (``build/pnr/reports/<unit>_<build>.ports.rpt``),
and the report lists the input and output delays that these paths carry,
read back from the tool, with the clock period. The script fails when a file
or a report section is missing or cannot be parsed, when any slack at either
corner is negative, when the corner timing and the flow's worst slack differ
by more than 1 ps, when a DRC violation remains, when a net is unrouted or
when the data input and output delays do not add up to the period. ``make
pnr-report UNIT=<unit> PNR_WORK=<dir>`` runs the same checks on a flow run in
another directory. The power is with the flow's default switching activity.

Flow findings
~~~~~~~~~~~~~

The hold figures below were measured on the placed zk_fft of a ``make pnr
UNIT=zk_fft`` run at commit 3a5512f, by an OpenROAD script run by hand
(not a make target) that repeats the flow's clock tree synthesis and its hold
repair with an 8 ps margin. The routing figures come from the logs of the same
run.

With 50 ps of hold uncertainty, 1,223 endpoints failed hold after clock tree
synthesis. Most were register paths of one or two gates (FIFO entries, the
butterfly registers, a register that feeds itself), and the repair inserted
1,361 buffers. With the hold constraints above, 71 endpoints failed, all of
them macro data and address pins and input ports, and the repair inserted 95
buffers. zk_vit, under the earlier constraints, had 2,590 failing endpoints
and took 2,971 buffers at this step, and zk_tmcc ran into the flow's buffer
limit at 3,314. With the new constraints and a 15 ps margin, zk_tmcc had 454
failing endpoints and took 737 buffers (Results). Its worst endpoint there, a
data pin of the same ``u_detect.u_previous`` macro, stayed at -25.2 ps for
over 100 buffers while the repair worked through other endpoints, and was then
repaired. The earlier stall at -6.0 ps fits the same order of work cut off by
the buffer limit. At global routing only 23 endpoints of zk_tmcc were below
the margin, the worst at 13.9 ps of slack, and took one buffer each.

The macros sit late on the clock tree. The flow builds their clock as a tree
of its own, with up to four macros on one leaf buffer within a cluster
diameter of up to 333 um, and then balances it against the gated branches
with delay buffers. At BC the register clock pins of zk_fft see 457 ps and
the macro clock pins up to 614 ps, so a path from a register into a macro
must take up to the 157 ps of skew plus the 50 ps hold window of the fakeram
Liberty view. That leaf net is long, so its delay changes most between the placement
estimate and global routing. Under the earlier constraints the macro data
pins, repaired to +8 ps after clock tree synthesis, stood at -64 ps with the global-route parasitics, and
the repair there took 403 more buffers before it met the margin. One macro per
leaf buffer (``-macro_clustering_size 1``) made clock tree synthesis crash
with a segmentation fault, and two per leaf within 50 um left the skew at
159 ps, so the macro clock keeps the flow's clustering.

Detailed routing is slow for the amount of logic, not for congestion. Global
routing of zk_fft used 2.6 % of the routing resources with no overflow on any
layer. Pin access took 4 minutes on four threads in global routing and 19
minutes in detailed routing, where it kept to one thread. The first tenth of the router's
first iteration took 10 minutes on four threads and ended with no violation,
and the run reached 40 % after 57 minutes with 2,279 violations and 11 GB of
memory. The core is 330 um square for 3,300 um2 of standard cells, and every
router tile carries the power grid and the rows of that core, mostly empty
(6.1 million V1 shapes of the M1 and M2 rails, 7,493 tap cells). The cores of
zk_tmcc and zk_vit were therefore made smaller, each just large enough for its
macros, rather than the halo widened or the placement density lowered. How
much that shortens detailed routing was not measured on a finished run.

The fakeram7 pins are squares of 24 nm on M4 along one edge, and in zk_fft
and zk_vit the macro placer put every pin on an M4 track. The LEFs block M1
to M4 only, so the router may run M5 to M7 across the macros, where the M5 and
M6 straps of the grid land on the macros' M4 rails. A pin escapes on M4 into
the 4 um channel beside its macro and rises to M5, and the channels need not
carry the wires out along the macro. Where the 1,707 violations of zk_vit
sat was not found, because its earlier run was stopped before the router
wrote a report, and a zk_vit run at commit 991e9f9 (the same flow) was
stopped in global routing to free its threads.

Results
~~~~~~~

Every run before those of zk_fdi and zk_demap used the earlier port delays of
513 ps on each side, with no driving cell and no load, and would have to run
again on the present budget.

zk_tmcc of the large build was laid out with ``make pnr UNIT=zk_tmcc`` on a
copy of this release's tree before zk_chest's change, with 50 ps of hold
uncertainty and port delays of 50 and 0 ps and without ``HOLD_SLACK_MARGIN``,
on 4 threads of the shared machine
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
listed with the first attempt's figures until a run after the flow changes
above. Both attempts predate the per-segment layout choice of b03f889, which
added about 5,200 cells and 930 flops, so no layout of the present zk_tmcc has
been run.

zk_regs of the large build, with no macros, was laid out with ``make pnr
UNIT=zk_regs``, the hold constraints of zk_tmcc and an 8 ps margin on a copy
of this release's tree before the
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

zk_fft of the large build ran with ``make pnr UNIT=zk_fft NUM_CORES=4`` on
commit 3a5512f, with the earlier hold constraints (50 ps of uncertainty) and
an 8 ps margin, and gave the figures of the flow findings above. After global
routing it had 33,170 instances (7,493 of them tap cells), 44,058 um2 at 40 %
utilization, and a worst slack of 627 ps for setup and 6.4 ps for hold over
both corners, by the flow's own report. Its detailed routing was stopped by
hand after 57 minutes of the first iteration, 40 % through with 2,279
violations and 11 GB of memory, because the machine had under 3 GB left and
the run could not have finished in the time available. It has no routed
result and counts as its first attempt.

The third zk_tmcc run, the first after the flow changes, ran with ``make pnr
UNIT=zk_tmcc NUM_CORES=1`` at commit e7caa8d, on a core of 93 by 185 um
(17,173 um2). Clock tree synthesis left
454 endpoints below the 15 ps margin and took 737 hold buffers, and global
routing 23 more, with no overflow on any layer (7.3 % of the resources used).
After global routing it had 15,810 instances and a worst slack of 1,043 ps for
setup and 15.2 ps for hold over both corners, by the flow's own report.
Its detailed routing did not finish. The first iteration was 50 % through
after 21 minutes on one thread, with 517 violations and 5.5 GB of memory, and
had not moved past 50 % some 50 minutes later, when the run was stopped by
hand. It has no routed result and is not checked by ``syn/pnr_report.py``.

zk_vit ran with ``make pnr UNIT=zk_vit NUM_CORES=4`` at commit 4893ca8, on a
core of 309 by 200 um (61,805 um2, against 92,700 um2 at 40 %), where the
macro placer set its ten macros in one row along the lower edge. Clock tree
synthesis left 105 endpoints below the margin and took 182 hold buffers, and
global routing 7 more, with no overflow (4.1 % of the resources used). After
global routing it had 25,886 instances and a worst slack of 606 ps for setup
and 15.9 ps for hold over both corners, by the flow's own report. Its detailed
routing did not finish. The first iteration was 50 % through after 15
minutes on four threads, with 1,168 violations and 11 GB of memory, and had not
moved past 50 % some 45 minutes later, when the run was stopped by hand. zk_fft had needed 36 minutes for 30 % of that
iteration on a 76 % larger core, but on a more heavily loaded machine, so the
two times are not a clean measure of the smaller core.

zk_fdi of the large build ran with ``make pnr UNIT=zk_fdi NUM_CORES=2`` at
commit 4b51800, on the port budget of Constraints but with the resets at
400 ps. After clock tree synthesis 22 endpoints, all of them bits of
``o_tbus_rsp``, failed setup by up to 58.5 ps (TNS -552 ps, worst of both
corners), and the repair could not improve them. ``i_rst_n`` reaches them
through the input buffer, two AND3 gates and a placement buffer, 410 ps in all
against the 350 ps that the reset budget left. Hold was met with 15.5 ps after
652 hold buffers (14,635 cells). The run was stopped in global routing and
counts as the first attempt, and the resets now arrive at 300 ps.

The second zk_fdi attempt ran with the same command at commit b29873b, with
the resets at 300 ps, on a core of 253 um square (64,031 um2). The same
outputs still fail setup, by 29.4 ps after clock tree synthesis (TNS
-184.5 ps, 645 hold buffers) and by 21.3 ps after global routing (TNS
-28.4 ps), at WC as the worst of both corners, with 15.1 ps of hold slack
at BC and 19,028 instances. The worst path, ``i_rst_n`` to ``o_tbus_rsp[32]``, takes 471 ps
from port to port against the 450 ps left to it, about 140 ps of it in the
wires from the input buffer across the block to the output pin. Detailed
routing was stopped 80 % through its first iteration, with 1,427 violations
and 10.7 GB of memory after 13 minutes, because the machine's used memory
had passed 20 GB beside the zk_demap router. It has no routed result. The
reset budget would have to be at most 279 ps for this path, or the table-bus
response gated by a registered reset.

zk_demap of the large build ran with ``make pnr UNIT=zk_demap NUM_CORES=2`` at
commit b29873b, beside the second zk_fdi attempt, on a core of 197 um square
(38,700 um2). Clock tree synthesis took 16 hold buffers. After global routing
it had 41,148 instances and 15,667 um2 of cells and macros, and a worst slack
over both corners of 152.1 ps for setup at WC and 26.1 ps for hold at BC, by
the flow's own report. Its worst setup path is also a reset to an output
(``i_rst_n`` to ``o_llr_valid``). The first iteration of detailed routing
ended after 23.5 minutes with 8,608 violations and the router at 15.1 GB
(15.4 GB at its peak). The run was stopped 20 % into the next iteration,
when the machine's used memory passed 21 GB, and has no routed result.

The second attempt, at commit d78e7f1 with the same zk_demap RTL, failed in
clock tree synthesis. The macro placer had set two macros 4 um apart, which
with the halo of 2 um leaves no row between them, and the detailed placement
after CTS could not legalize a latency buffer that CTS had put in that channel
(DPL-0036). ``syn/pnr.mk`` now sets a halo of 5 um for this block, so the
channels between its macros hold rows. The third run, at fd50a3e, passes
``make pnr``: 44,335 cells on a core at 40.8 % utilization, every one of
37,387 signal nets routed, no DRC violation, setup slack 169.8 ps at WC and
321.3 ps at BC, hold slack 33.8 ps at WC and 0.9 ps at BC, with the port
delays of the budget read back. Detailed routing took 2 hours 1 minute with
the router at up to 15.7 GB, and the whole run about 2 hours 20 minutes on
two threads. A router of another unit was stopped by the kernel for lack of
memory beside it (zk_sync, below).

zk_sync of the large build ran with ``make pnr UNIT=zk_sync NUM_CORES=2`` at
fd50a3e beside the zk_demap run. After global routing it had a worst setup
slack of 4.85 ps at WC (``i_impulse_threshold`` to ``u_impulse.limit_r``), by
the flow's own report. Its router was stopped by the kernel 60 % into the
first iteration of detailed routing at 14.8 GB, when the two routers together
exhausted the machine's memory, and it has no routed result. The second
attempt, ``make pnr UNIT=zk_sync NUM_CORES=3`` at commit 3ab75da with the same
zk_sync RTL and no other router, again had 4.85 ps of setup slack after
global routing on 22,506 um2 of core at 40 % utilization. Its router was
stopped by the kernel for lack of memory 90 % into the second iteration of
detailed routing (2,533 violations after the first), at 17.1 GB and a peak
of 17.8 GB, beside the top-level simulations and their builds. zk_sync is
therefore listed with its figure after global routing.

zk_regs and zk_ts of the large build were started with ``make pnr UNIT=<unit>
NUM_CORES=2`` at commit bb1f5a1 (logs ``build/pnr/zk_regs_large.log`` and
``build/pnr/zk_ts_large.log``). After global routing zk_regs had 11,332
instances and a worst slack over both corners of 89.0 ps for setup at WC,
on its flop to ``o_dp_rst_n`` against the 250 ps of the reset output, and
15.3 ps for hold at BC, by the flow's own report. Detailed routing took 20
minutes at 3.9 GB, and ``make pnr-report UNIT=zk_regs`` on the finished run
passes: every one of 11,457 signal nets routed, no DRC violation, setup slack
85.3 ps at WC and 173.8 ps at BC, hold slack 25.9 ps at WC and 10.3 ps at BC,
with the port delays read back from the timing run (800 ps in, 1,763 ps out,
300 ps on ``i_rst_n``, 2,263 ps on ``o_dp_rst_n``). zk_ts was stopped 90 %
into its first iteration of detailed routing (7,431 violations, 14.9 GB),
when the machine's used memory passed 20 GB beside the CI run, and has no
routed result.

zk_regs of the small build, run with ``make pnr UNIT=zk_regs BUILD=small
NUM_CORES=2`` at commit d78e7f1, passes in about 20 minutes: every one of
7,247 signal nets routed, no DRC violation, setup slack 73.8 ps at WC and
168.1 ps at BC, hold slack 24.6 ps at WC and 11.3 ps at BC, with the same port
delays read back.

zk_demap of the small build ran with ``make pnr UNIT=zk_demap BUILD=small
NUM_CORES=2`` at commit 3ab75da, whose zk_demap RTL is this tree's. At 40 %
and an aspect ratio of 1 the core (125 um square) was lower than its
``fakeram7_2048x39`` macro and the floorplan failed, so ``syn/pnr.mk`` gives
this block an aspect ratio of 2.5. The run then took 63 minutes at up to 7.5
GB: 23,393 cells, every one of 21,114 signal nets routed, no DRC violation,
setup slack 151.9 ps at WC and 302.3 ps at BC, hold slack 25.9 ps at WC and
-1.8 ps at BC (TNS -12.1 ps), so it fails ``make pnr`` on hold at its first
attempt. A second attempt with a larger hold margin was not run.

.. list-table::
   :header-rows: 1

   * - block
     - build
     - size
     - cells
     - macros
     - WC setup slack (ps)
     - BC hold slack (ps)
     - area (um2)
     - DRC
     - result
     - tree
   * - zk_tmcc
     - large
     - full
     - 17,033
     - 2
     - 960
     - -1.8 (WC -2.6)
     - 32,819
     - 0
     - fails on hold (first attempt)
     - before zk_chest's change, 50 ps hold uncertainty
   * - zk_regs
     - large
     - full
     - 11,332
     - 0
     - 85.3
     - 10.3 (WC 25.9)
     - 3,326
     - 0
     - passes
     - bb1f5a1, before zk_regs keeps a commit under DP reset, the port budget
   * - zk_regs
     - small
     - full
     - 7,220
     - 0
     - 73.8
     - 11.3 (WC 24.6)
     - 2,112
     - 0
     - passes
     - this tree's zk_regs, the port budget
   * - zk_regs
     - large
     - full
     - 12,946
     - 0
     - 847
     - 15.4 (WC 38.5)
     - 3,326
     - 0
     - passes (second attempt)
     - before the zk_pilot and zk_chest fixes, 50 ps hold uncertainty, the earlier port delays
   * - zk_vit
     - large
     - full
     - 30,606 after global routing
     - 10
     - 158 (worst of both corners)
     - -2 (worst of both corners)
     - 37,530
     - not routed
     - stopped in detailed routing (first attempt)
     - earlier port delays from the ideal clock
   * - zk_ts
     - small
     - full
     - 7,228 after placement
     - 2
     - --
     - --
     - --
     - --
     - fails in clock tree synthesis (second attempt)
     - earlier port delays from the ideal clock
   * - zk_fft
     - large
     - full
     - 33,170 after global routing
     - 12
     - 627 (worst of both corners)
     - 6.4 (worst of both corners)
     - 44,058
     - not routed
     - stopped in detailed routing (first attempt)
     - 3a5512f
   * - zk_tmcc
     - large
     - full
     - 15,810 after global routing
     - 2
     - 1,043 (worst of both corners)
     - 15.2 (worst of both corners)
     - 8,789
     - not routed
     - stopped in detailed routing (third run)
     - e7caa8d
   * - zk_vit
     - large
     - full
     - 25,886 after global routing
     - 10
     - 606 (worst of both corners)
     - 15.9 (worst of both corners)
     - 37,312
     - not routed
     - stopped in detailed routing (second attempt)
     - 4893ca8
   * - zk_fdi
     - large
     - full
     - 14,635 after clock tree synthesis
     - 7
     - -58.5 (WC, worst of both corners)
     - 15.5 (BC, worst of both corners)
     - --
     - not routed
     - stopped in global routing (first attempt)
     - 4b51800, resets at 400 ps
   * - zk_fdi
     - large
     - full
     - 19,028 after global routing
     - 7
     - -21.3 (WC, worst of both corners)
     - 15.1 (BC, worst of both corners)
     - 25,868
     - not routed
     - stopped in detailed routing (second attempt)
     - b29873b
   * - zk_demap
     - large
     - full
     - 41,148 after global routing
     - 3
     - 152.1 (WC, worst of both corners)
     - 26.1 (BC, worst of both corners)
     - 15,667
     - not routed
     - stopped in detailed routing (first attempt)
     - b29873b
   * - zk_demap
     - large
     - full
     - 44,335
     - 3
     - 169.8
     - 0.9 (WC 33.8)
     - 36,355
     - 0
     - passes (third run, macro halo 5 um)
     - this tree's zk_demap, the port budget
   * - zk_demap
     - small
     - full
     - 23,393
     - 1
     - 151.9
     - -1.8 (WC 25.9)
     - 14,899
     - 0
     - fails on hold (first attempt)
     - this tree's zk_demap, the port budget
   * - zk_sync
     - large
     - full
     - after global routing
     - 3
     - 4.85 (WC, worst of both corners)
     - --
     - 22,506 (core)
     - not routed
     - router stopped for lack of memory (second attempt)
     - this tree's zk_sync, the port budget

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
the netlists of ``make synth UNITS=zk_vit`` from an earlier tree, before
zk_vit ends a switched stream at zk_demap's end marker. Both pass. On the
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

Two groups of zk_rs registers are reset for this check. The decoder's working
registers (the Berlekamp-Massey cells ``u_bm.delta_r``, ``theta_r``,
``gamma_r`` and ``k_r``, and the Chien and Forney terms) are reset by
``i_dp_rst_n`` (doc/rs.rst). The RTL loads them from the syndromes when a
codeword starts, but in the netlist that load is merged with the iteration
logic, and at the first start two bits of ``delta_r`` became unknown and the
unknown spread to the verdict. The packet-ring counters of ``zk_rs_pktbuf``
(``write_ptr_r``, ``read_ptr_r``, ``written_r`` and ``reserved_r``) take their
synchronous reset through ``zk_reset_mask``, which under ``SYNTHESIS`` puts
one ``AND2x2_ASAP7_75t_R`` cell per bit behind the next state. ABC had mapped
the reset of such a bit into its next-state logic as (~q | a) & (q | b), a
select on the bit's own value q. In reset both a and b are 0, but the cell
models give an unknown result for an unknown q, so a few counter bits stayed
unknown through reset, the first write made the whole write pointer unknown,
and the bytes after each sync byte were read from unknown addresses. Masking
the next state with the reset in plain RTL, or clocking the pointers only
when they move, left other bits unknown in a trial synthesis, because ABC
restructures such a mask with the rest of the cone. A library cell is kept
as it is. Neither cause is a dependence of the RTL on an uninitialized value,
since a four-state Icarus run of the elaborated RTL from X, made by hand
before these changes, passed the comparison with every output known.

Both zk_rs netlists were synthesized by ``make synth UNITS=zk_rs`` and
``BUILD=small make synth UNITS=zk_rs`` at commit 51031a7 and replayed by
``make gate UNIT=zk_rs`` (``three``, seed 2) and ``make gate UNIT=zk_rs
BUILD=small`` (``single``, seed 101). Both pass, with every output known and
equal to the RTL in every clock after reset. The run times are on the shared
machine.

.. list-table::
   :header-rows: 1

   * - build
     - netlist cells
     - clocks compared
     - clocks before the first byte
     - bytes
     - control output unknown (clocks)
     - data or tag unknown (clocks)
     - known output differs (clocks)
     - run time
     - result
   * - small
     - 37,936
     - 43,582
     - 13,721
     - 12,220
     - 0
     - 0
     - 0
     - 27 min
     - passes
   * - large
     - 77,967
     - 100,700
     - 27,896
     - 30,456
     - 0
     - 0
     - 0
     - 52 min
     - passes

Before the ring counters were reset this way, the small build's replay had
17,444 clocks with packet data or tag unknown while ``o_pkt_valid`` was high,
and the large build's had ``o_byte_ready`` and two ``o_locked`` bits unknown
from trace clock 27,111, through the ring's room flag, to the end (73,594
clocks). In every earlier run no output that was known in the netlist
differed from the RTL.

Not run
-------

zk_chest, zk_ts, zk_rs, zk_tdi, zk_pilot and both tops were not laid out on
this tree, nor was any unit of the small build but zk_regs and zk_demap.
zk_tmcc was not laid out again after its segment layout choice, nor zk_pilot
after its SP decision pipeline. zk_fdi, zk_sync and zk_ts have no routed
result (Results). The detailed routing of one macro-heavy block takes hours
on the shared machine and its router holds 10 to 18 GB, so only one such
router fits the machine's 24 GB at a time, and then only with little else
running.
zk_tdi (388 macros) and zk_pilot (past 40,000 cells, to be laid out at a
reduced size) were not started. zk_vit was not run again with its new core.

The gate-level simulation covers zk_vit with one bench test per build and
zk_rs with one test per build. No other unit's netlist and no top netlist was
simulated at gate level, and timing was not annotated. The small top was not
synthesized for a gate-level run, because its synthesis took 92 minutes on an
earlier tree and could not run beside two layouts within the machine's
memory.

Neither top was synthesized on this tree, so both zk_demod rows are from
earlier trees. Every unit of both builds was synthesized and timed on it.
