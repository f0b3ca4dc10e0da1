Verification
============

Verification rests on one reference model and on self-checking SystemVerilog
testbenches. The Python model (``dv/model``, described in doc/model.rst) holds
the transmit chain of the reference documents, the channels and a
double-precision receiver. Its bit-true part follows the fixed-point chapters
of doc/ and is written from them alone. Expected values come from the model or
from an independent implementation (reedsolo for RS), never from the RTL.

Running the tests
-----------------

``make test`` builds every bench under ``dv/tb`` with Verilator and runs the
tests listed in each bench's ``tests`` file in parallel, then runs the model's
self-tests under ``dv/model/tests``. ``make test BENCH=zk_rs`` runs one bench,
and ``python3 dv/run_tests.py zk_rs:<test>`` runs one test. Every test is
built with assertions on, ``--x-assign unique`` and ``--x-initial unique``,
and runs with random initial state from the seed in its ``tests`` line. A test
passes only if the simulation exits cleanly and prints ``TEST PASSED``. Every
bench has a cycle watchdog that ends the test with ``$fatal``. The runner
prints one line per test and a closing ``N passed, N failed`` line. A test in
the known-issues list below is reported on its own line and is not counted.

``make lint`` runs ``verilator --lint-only -Wall`` and slang on each build,
with the waivers in ``rtl/lint.vlt`` (each has its reason beside it).
``make elab`` reads each build into Yosys with ``read_slang`` and fails on any
latch, combinational loop, undriven or multiply driven net. ``make mutants``
runs the mutant table (below).

Test plan
---------

Each row gives the bench, what it checks and its clock budget. The budget is
the most simulated clocks a test of the bench may use, so that ``make test``
stays near ten minutes on eight cores.

.. list-table::
   :header-rows: 1
   :widths: 14 60 12 14

   * - bench
     - checks
     - budget (clocks)
     - state
   * - ``zk_spram``
     - random reads and writes against an array model for a deep, a wide and
       a flop array, and sleep followed by rewrite
     - 0.2 M
     - passes
   * - ``zk_spram_tiled``
     - the same through the ASAP7 macro tiling and the project's macro models
     - 0.2 M
     - passes
   * - ``zk_regs``
     - see doc/interface.rst and the bench's tests file
     - 1 M
     - see below
   * - ``zk_fft``
     - SQNR against double precision per size and for the IFFT, bit-exact
       against the bit-true model, busy clocks per mode (DR-13), overrun
     - 20 M
     - see below
   * - ``zk_vit``
     - error-free decoding for every rate with erasures, layer contexts,
       ring-full backpressure, occupancy, bit-exact against the bit-true model
     - 20 M
     - see below
   * - ``zk_rs``
     - against reedsolo with 0 to 8 and 9 or more symbol errors, sync lock,
       byte deinterleaving, energy dispersal, restart, table write refused
     - 10 M
     - see below
   * - ``zk_tdi``
     - exact delay per carrier for every mode and interleaving length, random
       pointer RAM, restart of one segment while others stream, overflow
     - 40 M
     - see below
   * - ``zk_ts``
     - order and nulls, random tready, 2 ms stall without loss, longer stall
       with counted drops (DR-09), DP reset with the sink stalled (DR-08,
       DR-18), bank switching (DR-04, DR-16)
     - 40 M
     - see below
   * - model self-tests
     - transmit then receive error-free at high C/N, RS against reedsolo,
       interleaver inverses, TMCC round trip, bit-true FFT SQNR
     - 3 min each
     - see below

Planned tests
-------------

These tests belong to units that are not built yet. They are listed so that
each design-review finding has its test named before its unit lands.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - checks
   * - DQPSK-only acquisition (DR-14)
     - 13 DQPSK segments on the large build, and a DQPSK center segment on the
       small build, acquire with no frame timing forced and deliver TS. A
       DQPSK layer A with a coherent layer B switched to partial reception
       stays locked.
   * - window move once (DR-15)
     - mode 1, GI 1/32, the first path steps from 0 to 40 samples late. The
       window moves once by 40 and stays, and lock is kept.
   * - countdown last-frame corruption (DR-17)
     - an impulse over symbols 22 to 25 of the 0000 frame, and a field read as
       0100 in that frame. The switch happens at the wrap with no restart.
   * - TMCC robustness (DR-06)
     - impulse over the sync word, and a wrong current set for one frame (no
       restart) and for two (restart)
   * - integer offset (DR-03)
     - small build, mode 3, +6 carriers, and mode 1, -20 carriers, acquire
   * - first path (DR-02)
     - 0/500 profile at GI 1/4 in mode 1, and an 813-sample echo at GI 1/8 in
       mode 3, error-free at high C/N
   * - impulse (DR-05)
     - two-symbol impulse at I = 4 on 64QAM 7/8 and QPSK 1/2, error-free
   * - cell scale (DR-01)
     - noiseless two-path 64QAM chain error-free, and the BER targets
   * - end-to-end path
     - large build, mode 1, GI 1/8, 13 segments in layer A, QPSK 1/2 and 2/3,
       AWGN, small carrier offset and +20 ppm. TS equals the transmitted TS.

Cover points
------------

Each bench reports its cover points in its log. The points that the plan
requires are: every mode and GI for the FFT sizes, each code rate with
erasures, 0 to 8 and 9 or more RS symbol errors, each interleaving length per
mode, a stall past the absorbed length, DP reset with the sink stalled
mid-packet, each slot-map bank switch outcome (switched, kept with error,
unrelated switch), and each reset alone in mid-traffic followed by an access
in the first cycle after it ends. Coverage collection (``make coverage``) is
not set up yet.

Mutants
-------

The mutant table ``dv/mutants/table.tsv`` holds deliberate test bugs. Each row
is one line of RTL, its original text, the faulty text and the test that must
catch it. ``dv/mutants/draw.py`` draws a unit's lines with ``shuf`` from a
fixed random source, half of them in control logic, and picks each fault from
a fixed list of operators. A unit's rows are drawn and committed in the
landing where its own tests first pass, before any mutant run. The shares are
three rows each for zk_fft, zk_vit, zk_rs, zk_tdi, zk_ts and zk_chest and two
each for zk_sync, zk_pilot, zk_tmcc, zk_fdi, zk_demap and zk_regs, 30 in all.
``dv/mutants/run.py`` applies each row to a copy of the tree and runs its
test. A row counts as killed only when the test fails or its watchdog fires.
A build error or a wall-clock time-out is not a kill.

Known issues
------------

Each entry is a failing test, a missed target or a feature not built yet.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - item
     - reason
   * - units not built
     - zk_sync, zk_pilot, zk_tmcc, zk_chest, zk_fdi and zk_demap have no RTL
       yet, so the top level zk_demod is not wired and no chain test runs.
   * - coverage, formal and mutant targets
     - ``make coverage`` and ``make formal`` are not set up. They join CI once
       every unit runs at the top level.
   * - layout
     - ``make synth`` and ``make pnr`` are not set up, so no timing figure
       exists for the 390.1 MHz clock.
