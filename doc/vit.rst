Viterbi decoder (zk_vit)
========================

zk_vit is one soft-decision Viterbi decoder for the K = 7 convolutional code
with generators G1 = 171 and G2 = 133 (octal), shared by the hierarchical
layers. It takes depunctured LLR pairs from zk_demap, one pair per trellis
step, keeps them in a ring per layer, and decodes each layer in blocks of
1,024 steps. The decoded bits leave as bytes to zk_rs, in order within each
layer. The add-compare-select (ACS) datapath has ``VIT_BUTTERFLIES`` radix-2
butterflies, 4 in the large build and 1 in the small build, so one trellis step
takes 8 or 32 clocks. Traceback of one block runs on one survivor bank while
the ACS of the next block writes the other.

This chapter defines the decoder bit-exactly. A model that follows it
produces the same bytes and tags as the RTL for any input.

Ports
-----

================  ===  =====================  =================================================
port              dir  type or width          meaning
================  ===  =====================  =================================================
``i_clk``         in   1                      clock
``i_rst_n``       in   1                      synchronous reset, active low
``i_dp_rst_n``    in   1                      datapath reset, active low
``i_llr_valid``   in   1                      input step valid
``o_llr_ready``   out  1                      input step accepted when high with valid
``i_llr_data``    in   ``zk_llr_pair_t``      soft bits of the step (``g1`` for G1, ``g2`` for G2)
``i_llr_tag``     in   ``zk_btag_t``          layer, frame start, epoch, valid
``i_restart``     in   ``LAYERS``             per-layer restart, one bit per layer
``i_switch``      in   ``LAYERS``             per-layer parameter switch, ends the stream in-band
``o_byte_valid``  out  1                      output byte valid
``i_byte_ready``  in   1                      output byte accepted when high with valid
``o_byte_data``   out  8                      decoded byte, earliest bit in bit 7
``o_byte_tag``    out  ``zk_btag_t``          layer, frame start, epoch, valid of the byte
``o_busy``        out  1                      ACS engine holds a block (occupancy)
================  ===  =====================  =================================================

Both resets clear every piece of control state in zk_vit, which has no
registers or tables. While either is low, ``o_llr_ready`` and ``o_byte_valid``
are low. The output register is reset as well, so ``o_byte_data`` and
``o_byte_tag`` are 0 from a reset until the first byte, and afterwards hold
the last byte presented while ``o_byte_valid`` is low. In the small build
``LAYERS`` is 1 and the tag's layer must be 0.

Code and trellis
----------------

Let u(t) be the information bit that enters the encoder at step t. The encoder
outputs for step t are

* x(t) = u(t) + u(t-1) + u(t-2) + u(t-3) + u(t-6) (G1 = 171)
* y(t) = u(t) + u(t-2) + u(t-3) + u(t-5) + u(t-6) (G2 = 133)

modulo 2, and the step's LLR pair carries ``g1`` for x(t) and ``g2`` for y(t).
The state after step t is the 6-bit number
S(t) = 32·u(t) + 16·u(t-1) + 8·u(t-2) + 4·u(t-3) + 2·u(t-4) + u(t-5), so the
newest bit is bit 5. A branch from state p with input bit b enters state
S' = 32·b + floor(p / 2). Its outputs are the parities of r AND 171 (octal) and
r AND 133 (octal), where r = 64·b + p is the 7-bit encoder register.

Each state S' has two predecessors, p0 = (2·S') mod 64 and p1 = p0 + 1. The
decision bit d of S' names the predecessor taken: 0 for p0, 1 for p1.

Branch metric
-------------

LLRs follow doc/architecture.rst (positive means the coded bit is more likely
0, 0 is an erasure). The cost of a coded bit c under an LLR L is

* cost(L, 0) = max(0, -L)
* cost(L, 1) = max(0, L)

and the branch metric of a branch with outputs (x, y) is
cost(g1, x) + cost(g2, y), from 0 to 14. An erasure costs 0 for either bit.
The metrics are costs, so the smallest path metric is the best.

Add-compare-select
------------------

Every path metric M(s) is 8 bits wide and held modulo 256. For each state S'
at step t the candidates are

* c0 = M(p0) + bm(p0 to S')
* c1 = M(p1) + bm(p1 to S')

computed modulo 256. The decision is d = 1 exactly when c1 is less than c0,
and the new metric is the chosen candidate. On a tie d is 0 (the even
predecessor). "a is less than b" means that (a - b) mod 256, read as an 8-bit
two's complement number, is negative.

No metric is ever normalized or subtracted. Starting from equal metrics, the
spread of the 64 metrics stays at most 6 × 14 = 84, so the modulo comparison
always agrees with a comparison of unbounded integers. A model can therefore
use unbounded integer metrics and reach the same decisions.

The decision word of step t is 64 bits, with bit s holding the decision of
state s.

Blocks
------

The steps of a layer are numbered from 0, starting with the first valid step
accepted after a reset or a restart of the layer. Steps whose tag has
``valid`` low are accepted and discarded; they take no step number, produce no
output, and a frame start on such a step is lost with it. The one effect of
such a step is to end a stream at a parameter switch (`Parameter switch`_).

Block n of a layer (n = 0, 1, 2, ...) decodes steps 1024·n to 1024·n + 1023.
For n of 1 or more the block runs the trellis over 1,152 steps:

=========  ======================================  ==========================
part       steps                                   use
=========  ======================================  ==========================
warm-up    1024·n - 64 to 1024·n - 1               metrics only
decoded    1024·n to 1024·n + 1023                 bits delivered
tail       1024·n + 1024 to 1024·n + 1087          traceback start only
=========  ======================================  ==========================

The warm-up of block n is the last 64 decoded steps of block n - 1, and the
tail of block n - 1 is the first 64 decoded steps of block n. These steps are
run through the trellis twice, once in each block. Block 0 has no warm-up and
runs over steps 0 to 1087.

All 64 path metrics are 0 before the first step that a block runs (the first
warm-up step, or step 0 for block 0). Nothing else is carried from one block
to the next. Because an erasure costs 0 on every branch, block 0 gives the
same result as a block whose warm-up is 64 erasures.

A block runs only when all of its steps are in the ring, that is when the
layer holds 1,152 steps from the first warm-up step on (1,088 for block 0).
Steps past the last complete block wait in the ring until more steps come.
A restart discards them. A stream ended by a parameter switch is decoded to
its end instead (see `Parameter switch`_).

Traceback
---------

Traceback starts from the state with the smallest metric after the last step
the block runs (the last tail step, except at the end of an ended stream),
taking the lowest state number among equal metrics. The search compares
metrics with the same modulo-256 rule as the add-compare-select, so it agrees
with a comparison of unbounded metrics. It follows the
decision words backwards from that step to the first decoded step:

* the decoded bit of step t is bit 5 of S(t), used only when t is a decoded
  step;
* S(t-1) = (2·S(t) mod 64) + d, where d is bit S(t) of the decision word of
  step t.

Output bytes
------------

The decoded bits of a layer form one bit stream in step order. Byte k of the
layer holds the bits of steps 8·k to 8·k + 7, with step 8·k in bit 7 (the most
significant bit) and step 8·k + 7 in bit 0. Block n delivers bytes 128·n to
128·n + 127 in order.

Bytes of one layer leave in order. The bytes of different layers interleave by
whole blocks, in the order the blocks were decoded.

The output tag of every byte has the byte's layer and ``valid`` high. Its
``frame_start`` is high on the byte that holds the decoded bit of the step
that carried ``frame_start`` (byte floor(t / 8) for a frame start on step t),
and low on every other byte. Its ``epoch`` and ``frame`` are those of the step
with the latest frame start at or before that byte, or, before the layer's
first frame start, those of the layer's step 0. A layer carries at most one frame
start per 4,096 steps.

Scheduling and throughput
-------------------------

The ACS engine decodes one block at a time. When it is free, it takes the
next layer in round-robin order, starting after the layer it served last,
that holds a complete block. An eligible layer therefore waits for at most two
blocks of other layers. The engine is held (``o_busy`` high) from the start of
a block until the block's traceback has been handed over. That is 8 clocks
per step in the large build and 32 in the small build, plus 69 clocks per
block: three to start the block and fetch its first LLR pair, one to drain the
ACS pipeline, 64 to find the best final state (one metric per clock) and one
to hand over. The engine also waits, still busy, when the traceback of the
block before the previous one has not finished, which happens only while the
output is held by ``i_byte_ready``.

At 13 segments of 64QAM 7/8 with GI 1/32 the decoder must deliver 25.21
Mbit/s, one step every 15.47 clocks. The specification's limit for the
occupancy (fraction of clocks with ``o_busy`` high) at that rate is 65%.
The ``occupancy`` test of ``make test BENCH=zk_vit`` feeds one layer at
exactly that rate and measures the busy clocks of twelve steady-state blocks
against the interval between their starts.

==============================  ==============  ===================
figure                          large build     source
==============================  ==============  ===================
ACS clocks per block            9,216           design
overhead clocks per block       69              ``occupancy`` test
occupancy at 25.21 Mbit/s       58.60%          ``occupancy`` test
==============================  ==============  ===================

Traceback takes about 1,090 clocks per block and the output delivers at most one
byte every three clocks, so both finish well inside the next block's ACS.

Restart
-------

A pulse on ``i_restart`` for a layer takes effect at the end of its cycle. The
layer's ring becomes empty, its step numbering starts again at 0 with block 0,
and its pending frame start and epoch are cleared. A step of that layer
accepted in the same cycle is discarded, and so is a step of that layer that
was presented in that cycle without being accepted, when it is accepted later.
Such a step was issued before the restart, and taken as step 0 it would move
every later byte of the layer by one bit. A block of the layer that is in the
ACS engine runs to its end and is then dropped, a traceback of the layer is
abandoned, and bytes of the layer that wait in the output buffer are
discarded. A byte of the layer already presented on ``o_byte_data`` is
withdrawn as well, which is the one exception to the stream rules. zk_rs would
otherwise take it as the first byte of the new stream, and a 0x47 there starts
a lock off the packet grid that misses the next frame start. Other layers are
not affected.

Parameter switch
----------------

A pulse on ``i_switch`` for a layer marks its stream as ending. The stream
ends before the next step of that layer that carries ``frame_start``, and
when that step is valid it is step 0 of a new stream, as after a restart. An
invalid step with ``frame_start`` is zk_demap's end marker of a layer that
stopped at the frame start (doc/demap.rst). It ends the stream in the same
way and takes no step number, and the new stream starts with the layer's
next valid step. Without it, a layer at I > 0 would keep its old stream's
last block until zk_tdi's lines refilled, a frame or more after the switch. Steps of the
layer accepted between the pulse and that step, including one held at the
input, still belong to the old stream. The steps of the old stream already in
the ring stay there, and the new stream is written behind them.

Let L be the number of steps of the ended stream. Its blocks are decoded as
above as long as they are complete. Every further block n with
1024·n < 8·floor(L / 8) is then run with what the stream has:

=========  =========================================================
part       steps
=========  =========================================================
warm-up    1024·n - 64 to 1024·n - 1, none for block 0
decoded    1024·n to min(1024·n + 1023, 8·floor(L / 8) - 1)
tail       the decoded part's end + 1 to min(1024·n + 1087, L - 1)
=========  =========================================================

Traceback starts from the best state after step min(1024·n + 1087, L - 1).
The ended stream delivers bytes 0 to floor(L / 8) - 1, and the bits of its
last L mod 8 steps are dropped, with a frame start on one of them. A multiplex frame holds whole packets, so a
stream that ends at a frame boundary loses nothing. The new stream's blocks
wait until the ended stream's last block has run, and its steps share the
ring's 4,096 places with the ended stream's.

A restart of the layer in the same cycle as the pulse, or before the frame
start, cancels the switch, and a restart while the ended stream is being
decoded discards what is left of it. At most one ended stream can wait per
layer. The source of ``i_switch`` must therefore send it at most once per
frame, and before the layer's first step of the new frame, which the
countdown switch of zk_tmcc does (doc/tmcc.rst).

Backpressure
------------

``o_llr_ready`` is low when the ring of the layer named by the input tag holds
4,096 steps, and in the cycles where the ACS engine reads that layer's ring
(one cycle per step). It depends combinationally on ``i_llr_tag.layer`` and
otherwise only on registered state. An assertion checks that no step
is ever written to a full ring. A layer whose ring is full always holds a
complete block, so the stall ends.

Memories
--------

================  ================================  ==================================
RAM               size (large build)                 use
================  ================================  ==================================
LLR ring          ``LAYERS`` × 4,096 × 8             one ``zk_llr_pair_t`` per step
survivors         2 × 1,088 × 64                    decisions of the decoded and tail
                                                    steps, one bank per block
output buffer     256 × 8                           two blocks of 128 bytes
================  ================================  ==================================

The path metrics are two arrays of 64 × 8 flops. A step reads one array and
writes the other, and the next step reads what was written. With B
butterflies, slot k of a step (0 to 32/B - 1) reads states 2·B·k to
2·B·k + 2·B - 1 and writes states B·k to B·k + B - 1 and 32 + B·k to
32 + B·k + B - 1, one clock later. Every state a slot reads was written at
least one clock before, so the two arrays need no bypass. The ring is read
once per step for the next step's LLRs, and each survivor bank is written once
per step by the ACS or read once per clock by traceback, never both.

Verification
------------

The ``zk_vit`` bench (``make test BENCH=zk_vit``) runs the large build. Its
generator encodes random bits, punctures them with the reference documents'
patterns for the rate, adds Gaussian noise and quantizes to 4-bit LLRs, then
depunctures with erasures. The tests below all pass.

=====================  ===================================================================
test                   checks
=====================  ===================================================================
``rate12_high`` to     one layer per code rate at high C/N, with 2% of the LLRs erased
``rate78_high``        above 1/2, decoded bytes equal to the transmitted bits
``layers2_random``,    two and three interleaved layers with invalid steps, frame starts
``layers3_random``     and random valid and ready on both ports, each layer in order
``ring_full``          input at one step per clock until a ring fills, no step lost
``out_stall``          sink ready 3% of clocks, backpressure reaches the input
``restart``,           a restart after a layer's output drained and one in mid-traffic,
``restart_stalled``    the second also with decoded blocks of the layer still buffered
``restart_held``       the same, each mid-traffic restart meeting a held step of its layer
``restart_sync``       the same, each mid-traffic restart meeting a presented 0x47 of its
                       layer, which must not leave
``restart_trace``      each mid-traffic restart held until a traceback of its layer reads
                       survivors, the traceback abandoned and the next stream exact
``switch``             per layer, a stream ended by a switch sent 300 steps before its
                       end and decoded to its last byte (one ending 503 steps into a
                       block, one ending 5 steps past a block whose tail is cut to 5),
                       then a stream ended by a restart, whose partial block is dropped,
                       against the bit-true model
``switch_marker``      per layer, a stream ended by a switch and then zk_demap's end
                       marker, decoded to its last byte, A with no stream after it and B
                       with one that starts later, against the bit-true model
``dp_reset``,          ``i_dp_rst_n`` or ``i_rst_n`` low for three clocks in mid-traffic,
``full_reset``         input offered in the first clock after the reset
``occupancy``          the throughput figure above
``bitexact_model``     three layers at moderate C/N with restarts, against the bit-true
                       model (``dv/model/zkmodel/bittrue/vit.py``)
``moderate_ref``       moderate C/N against the bench's own decoder written from this page
``tie_break``          erased block ends and tails with G1 alone, so the traceback start
                       decides the last bits of each block
=====================  ===================================================================

The bench ``zk_vit_small`` runs the same testbench on the small build with
one butterfly and one layer: three rates at high C/N, a restart, the
bit-exact comparison with the bit-true model and a DP reset under traffic.

Formal proofs
~~~~~~~~~~~~~

``formal/vit/vit.sby`` (``make formal``, or ``sby -f vit.sby <task>`` in that
folder) proves the separation of the layers on a short build of zk_vit. The
block sizes and the ring length come from the build package
(``VIT_WARMUP_STEPS``, ``VIT_DECODED_STEPS``, ``VIT_TAIL_STEPS`` and
``VIT_RING_STEPS``). Both product builds use the values of this chapter, and
the formal build package ``formal/common/zk_build_formal_pkg.sv`` shortens them
to a warm-up of 8, 16 decoded steps, a tail of 8 and a ring of 64 steps, with
three layers and 4 butterflies. The clock gates are left open in every proof
(``formal/common/zk_cg_open.sv``), so gating is checked in simulation only.

The harness drives every input freely: steps of any layer with free data,
frame starts and ``valid``, held until accepted, ``i_restart``, ``i_switch``,
``i_byte_ready`` and ``i_dp_rst_n``. It assumes only what the sources
guarantee, that is no step for layer 3 and no switch pulse while the layer
still has a switch armed or an ended stream in its ring. The LLR data are
abstracted: instead of following the values, the harness numbers every block
launched into the ACS engine (the job) and records its layer and the layer's
restart count. A free watched survivor address and a free watched output
buffer byte carry the number of the job that wrote them.

==========  ==================================================================  =======================
task        property                                                            depth
==========  ==================================================================  =======================
``layers``  every LLR pair read by the ACS engine comes from the ring of the    unbounded (abc pdr)
            job's layer; path metrics are read only after the running job
            wrote them; traceback starts from its job's best state and runs
            with its job's layer; a buffered byte is drained only after it
            was written, by the job whose block its half holds, with that
            job's layer in the tag, and leaves ``o_byte_tag`` with it; a
            launched block ends inside the survivor bank
``owners``  a survivor word is read only by the traceback of the job that       unbounded (k-induction,
            wrote it; no half is drained whose block comes from a stream        smtbmc with yices,
            ended by a restart of its layer since its launch, nor in the        depth 4)
            cycle of such a restart
``wait``    a layer with a complete block sees at most two blocks of other      unbounded (k-induction,
            layers launched before its own (the counter of                      depth 4)
            ``a_wait_bound``)
``reach``   as ``owners``, a drained byte asserted never to occur               fails at step 86
``tight``   as ``owners``, at most one other block asserted                     fails at step 81
``sanity``  as ``layers``, no LLR read of the watched layer asserted            fails at step 14
==========  ==================================================================  =======================

The ``owners``, ``reach`` and ``tight`` tasks cut the rings' block-side
outputs (complete block, first block, full, hand-over and the launch
descriptor) to free values, which covers any arrival of steps, restarts and
switches. They assume that a launched block ends inside the survivor bank,
which the ``layers`` task proves of the real rings. The k-induction tasks
state the scheduler, ACS, traceback and buffer relations they need as
further assertions, which are proved with them. Together the ``layers`` and
``owners`` tasks show that a byte leaves with the layer of the job that read
its LLRs, and that a layer's path metrics, survivor half and traceback state
are used only by that layer's own jobs, across restarts and planned switches.
The ``reach``, ``tight`` and ``sanity`` tasks must fail, which shows that the
checked events stay reachable under the assumptions and that the wait bound of
two blocks is reached. In ``make formal`` the ``layers``, ``owners`` and
``wait`` tasks took 50 s, 9 s and 6 s of process time.

The same properties stand as concurrent assertions at the end of
``zk_vit`` (``a_llr_own_layer`` to ``a_commit_same_stream``, with the job
numbers kept in simulation only), ``zk_vit_acs`` (``a_metric_own_block``,
``a_scan_own_block``) and ``zk_vit_out`` (``a_commit_layer`` to
``a_out_layer``), and the benches run them.
