Reference model
===============

The reference model is a Python package, ``dv/model/zkmodel``, built on NumPy
and SciPy. It holds the whole ISDB-T transmit chain, the channels used by the
tests and a double-precision receiver that works with known mode, guard
interval, frame timing and layer parameters. Testbenches get their inputs and
expected outputs from it through the file formats below. The bit-true unit
models live in ``dv/model/zkmodel/bittrue`` and are described with their units.

The model follows "ISDB-T technical seminar (2007), Section 3: Transmission
system" for frame, segment, coding, interleaving and TMCC structure, "Methods
of data transmission in digital television, part 4: the ISDB-T system" for the
same system, and "OFDM channel estimation and data detection for DVB-T" for
channel estimation, the SDR measure and the channel profiles. Where these are
silent the model takes the value from the public structure of ARIB STD-B31 or
makes its own choice. Every such value is listed in `Values not in the
reference documents`_. The RTL loads all of them from tables except where that
section says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - module
     - contents
   * - ``params``
     - modes, guard intervals, layer and configuration classes, TSP counts,
       interleaving lengths and delay adjustments
   * - ``tables``
     - carrier positions, pilot reference bits, carrier randomization, delay
       factors, bit-interleave delays, DQPSK map, energy-dispersal seed, slot map
   * - ``rs``
     - RS(204,188) encoder and Berlekamp-Massey, Chien and Forney decoder
   * - ``coding``
     - energy dispersal, byte-interleaver branch rule, convolutional code,
       puncturing, depuncturing and a block-parallel soft Viterbi decoder
   * - ``mapping``
     - bit interleaving, mapping, max-log demapping, DQPSK
   * - ``interleave``
     - time and frequency interleaving and their inverses
   * - ``tmcc``
     - TMCC frame, parity, majority-logic correction, parsing, DBPSK
   * - ``ofdm``
     - carrier layout, frame assembly, IFFT with guard interval, FFT
   * - ``transmitter``, ``receiver``
     - the two chains
   * - ``chest``
     - SP time and frequency interpolation, delay profile, path selection, SDR
   * - ``channel``
     - AWGN, multipath, fading, carrier offset, resampling, impulse bursts
   * - ``files``, ``apb``
     - file writers and readers, table windows and APB load files

Transmit chain
--------------

The transmitter takes a configuration (mode, GI, one to three layers with
modulation, code rate, interleaving length code and segment count, and the
partial-reception flag) and produces complex baseband at the FFT sample rate.
Global symbol 0 is symbol 0 of multiplex frame 0. Packet frames before frame 0
are encoded too (warm start), so every delay line holds real data from the
first emitted symbol.

Re-multiplexing
~~~~~~~~~~~~~~~

A multiplex frame has as many TSP slots as the OFDM frame has 408-sample
periods (1,280, 1,152, 1,088 and 1,056 in mode 1 for GI 1/4 to 1/32, twice
that in mode 2 and four times in mode 3). A layer carries its TSPs per frame
(the seminar's per-segment counts, times the segment count, times 2 in mode 2
and 4 in mode 3) in the slots that the slot map gives it. The rest are null
packets (0x47, 0x1F, 0xFF, 0x10 and 184 bytes of 0xFF). The test source gives
each layer its own PID (0x100 + layer) with running continuity counters and
random payload.

The slot map is built earliest deadline first. Packet j of a layer with N
packets in S slots may go out from slot j S / N on and is due by slot
(j + 1) S / N, and each slot takes the released packet with the earliest
deadline. The map is loaded into the RTL, which does not depend on this rule.

Outer code, dispersal and byte interleaving
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each layer's packets are RS(204,188) encoded (field polynomial
x^8 + x^4 + x^3 + x^2 + 1, generator roots 2^0 to 2^15, shortened from
RS(255,239)). The energy-dispersal PRBS 1 + x^14 + x^15 starts from
100101010000000 (cell 1 first) at the first packet of each multiplex frame of
the layer, is XORed MSB first into every byte except the sync bytes, and
advances only on the bytes it scrambles. Its first bytes are 0x03, 0xF6, 0x08.

The byte interleaver has 12 branches with 17 x j bytes of FIFO on branch j.
The byte after a sync byte takes branch 0, so the byte at offset o of a packet
takes branch (o - 1) mod 12, and the sync byte takes branch 11. A byte on branch
j is delayed 204 j bytes at the transmitter and 204 (11 - j) at the receiver.

Delay adjustment
~~~~~~~~~~~~~~~~

The model sets the transmitter's delay adjustments so that each interleaver
pair with its adjustment delays the data by a whole number of frames. The
time interleaver uses the adjustment symbols of the standard (mode 1: 0, 28,
56, 112; mode 2: 0, 14, 28, 56; mode 3: 0, 109, 14, 28 for codes 0 to 3), so
95 I plus the adjustment is 0, 1, 2, 4 or 8 frames. The bit interleaver plus
its adjustment of 2 C - 120 cells delays every branch by two symbols, where C
is the layer's cells per symbol. The byte adjustment is F - 11 x 204 - B2
bytes, where F is the layer's bytes per frame and B2 the bytes carried in two
symbols (24 m R x segments x 2^(mode-1) for m bits per cell and rate R), so
byte and bit interleaving with their adjustments make exactly one frame.

A layer's time interleaver then delays it by D frames (95 I plus the
adjustment, over 204). The layers of one multiplex frame must leave the
receiver together, so the packets of a layer wait Dmax - D whole frames at the
transmitter before they are encoded, where Dmax is the largest D of the
configuration. Multiplex frame g is then received in frame g + 1 + Dmax.

Inner code, bit interleaving and mapping
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The convolutional code is K = 7, G1 = 171 (X) and G2 = 133 (Y) octal, MSB as
the current input, started from the zero state at the warm start. Puncturing
follows the seminar's table of transmitted sequences (1/2: X1 Y1, 2/3: X1 Y1
Y2, 3/4: X1 Y1 Y2 X3, 5/6: X1 Y1 Y2 X3 Y4 X5, 7/8: X1 Y1 Y2 Y3 Y4 X5 Y6 X7).
The coded bits of a frame are a whole number of puncture periods.

Coded bits form cells of m bits, b0 first. Bit b of each cell is delayed by
d_b cells: 0 and 120 for QPSK and DQPSK, 0, 40, 80 and 120 for 16QAM, and 0,
24, 48, 72, 96 and 120 for 64QAM. Mapping is Gray with b0 (and b2, b4) on I
and b1 (and b3, b5) on Q. A 0 sign bit gives the positive level, and the
second and third bits select the level from the outside in (16QAM: ``|I|`` is 3
for 0 and 1 for 1; 64QAM: 7, 5, 3 and 1 for 00, 01, 11 and 10). Levels are
divided by sqrt(2), sqrt(10) and sqrt(42).

DQPSK is pi/4-shift: the cell is the cell at the same position one symbol
earlier (in the layer's cell stream before time interleaving) rotated by
pi/4, -pi/4, 3 pi/4 or -3 pi/4 for (b0, b1) = 00, 01, 10, 11. The stream
starts from the phase 0.

Layers, time and frequency interleaving
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Layer A takes segments 0 to NA - 1, B the next NB and C the rest. A layer's
cells of one symbol fill its segments in segment order, nc data carriers each
(96, 192 and 384 in modes 1 to 3). Data carrier i of every segment is delayed
by I x mi + adjustment symbols, with mi = (5 i) mod 96 for i from 0 to nc - 1
in every mode.

Frequency interleaving works on one symbol. The segments other than the
partial-reception segment form a differential group and a coherent group.
Inside a group of n segments (in segment order), output cell q of the group
takes input cell q div n of the group's segment q mod n. Each segment s is
then rotated (cell i takes cell (i + s) mod nc) and randomized (the cell at
position i goes to position R[i]). The partial-reception segment is only
rotated and randomized.

OFDM frame
~~~~~~~~~~

Segments sit from the lowest frequency in the order 11, 9, 7, 5, 3, 1, 0, 2,
4, 6, 8, 10, 12, followed by one continual pilot, and carrier c of the band is
the signed frequency bin c - 13 S / 2 for S carriers per segment. In a
coherent segment carrier k is an SP in symbol n when k mod 12 = 3 (n mod 4).
A differential segment has a continual pilot on carrier 0. TMCC, AC1 and AC2
carriers follow the position tables. The remaining carriers carry the
segment's data cells in increasing carrier order.

SP, CP and the upper band-edge pilot carry 4/3 (1 - 2 Wi), where Wi is the
pilot PRBS at carrier c of the band. TMCC and AC carriers use DBPSK with the
same amplitude: the transmitted bit is B'0 = Wi in symbol 0 of each frame and
B'n = B'(n-1) xor Bn after it. AC bits are all 1 unless a test gives its own.
The IFFT output is scaled by N / sqrt(K) for K carriers, which gives about
unit power, and the last GI samples are copied in front of each symbol.

Parameter switch
~~~~~~~~~~~~~~~~

A transmission can switch from one parameter set to another at the start of
OFDM frame Fs. The 15 frames before Fs carry the countdown 14 down to 0 and
the new set as the next set, and frame Fs carries 1111 and the new set as the
current one. Multiplex frames from Fs - 1 - Dmax on use the new slot map. The
two sets are transmitted by two warm-started chains spliced at Fs. A layer
whose parameters and segments are the same in both sets has the same packets
in every multiplex frame, so its stream is continuous across the switch. This
needs the same Dmax in both sets.

TMCC
----

The 204 bits of a frame are B0 (reference, replaced by Wi at modulation), the
sync word in B1 to B16 (w0 = 0011010111101110 in even frames of the model,
w1 = 1100101000010001 in odd frames), the segment type in B17 to B19 (000
coherent, 111 differential), the information B20 to B121 and the parity
B122 to B203.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - bits
     - contents
   * - B20-B21
     - system, 00
   * - B22-B25
     - countdown, 1111 when no switch is announced
   * - B26
     - emergency alarm flag
   * - B27-B66
     - current set: partial-reception flag, then for layers A, B and C the
       modulation (3 bits), code rate (3), interleaving length code (3) and
       segment count (4). An unused layer is all ones.
   * - B67-B106
     - next set, same layout
   * - B107-B121
     - all ones

Modulation codes are 000 DQPSK, 001 QPSK, 010 16QAM and 011 64QAM, rate codes
000 to 100 for 1/2 to 7/8, and length codes 000 to 011. These are the
``zk_mod_e`` and ``zk_rate_e`` codes.

The parity is the difference-set cyclic code (273,191) shortened to
(184,102), with generator x^82 + x^77 + x^76 + x^71 + x^67 + x^66 + x^56 +
x^52 + x^48 + x^40 + x^36 + x^34 + x^24 + x^22 + x^18 + x^10 + x^4 + 1. B20 is
the highest coefficient of the information polynomial and B122 the highest
coefficient of the remainder of its product with x^82. The model decodes it by
one-step majority logic over 17 orthogonal checks, the cyclic shifts of the
difference set {5, 10, 20, 39, 40, 47, 78, 80, 91, 94, 103, 139, 156, 160,
182, 188, 206} modulo 273, which corrects up to 8 errors. test_tmcc checks
that the generator divides x^273 + 1 and that every check is orthogonal to
the code.

Channels
--------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - channel
     - definition
   * - AWGN
     - C/N is the signal power over the noise power in the occupied band, K
       carriers wide, so the noise variance at the sample rate is
       P / (C/N) x N / K.
   * - multipath
     - paths at whole-sample delays with power ratios normalized to a sum of
       1. The profiles are 1:1 at 0/50 and 0/500 samples and 5:3:2 at
       0/250/500 samples. Ratios are power ratios.
   * - fading
     - each path is multiplied by its own sum of 32 sinusoids with Doppler
       shifts fd cos(a), angles evenly spread with a random offset and random
       phases, unit average power (39.5 Hz in the tests)
   * - carrier offset
     - multiplication by exp(j 2 pi f n / fs)
   * - sampling offset
     - output k is the input at time k (1 + ppm x 1e-6) samples, by 64-tap
       Kaiser-windowed (beta 8) sinc interpolation, error below -60 dB
   * - impulse burst
     - complex Gaussian noise a given number of dB above the signal power over
       two symbols

Receiver
--------

The receiver starts at a frame boundary or at a given symbol index, with the
FFT window ending at the end of each symbol (or ``advance`` samples earlier,
with the phase ramp removed). Symbols whose total power exceeds a set ratio
times the median are flagged as impulse-hit when the ratio is given.

Channel estimation divides each SP and CP by its reference value and
interpolates linearly in time between the pilots four symbols apart on every
third carrier, leaving out flagged symbols. Frequency interpolation uses the
delay profile, the mean power over the symbols of the IFFT of the Hann-windowed
comb. Bins within the threshold (default -13 dB) of the peak are kept, and
their delays are read from -N/48 up because the comb aliases delays modulo
N/3 and the window sits on the first path. The comb is shifted to the centre
of the kept span and interpolated by a 24-tap Hann-windowed sinc whose pass
band is the span plus 8 samples on each side plus the window's transition
band. Kernels are renormalized at the edges of each run of coherent segments.
Two other frequency interpolators are available: ``sinc8``, the fixed
eight-column filter of doc/chest.rst with its edge variants in double
precision (the floating-point reference for the RTL's SDR while zk_chest has
no profile-selected filter), and a linear one.

Equalization is ``Z = Y conj(H) / |H|^2`` with ``|H|^2`` as the weight, and cells of
flagged symbols get weight 0. Differential segments are not equalized, and
DQPSK is detected from the product with the same deinterleaved position one
symbol earlier. Demapping is max-log per axis, scaled by the weight, with a
positive LLR for a 0. After frequency and time deinterleaving, bit
deinterleaving (branch b delayed 120 - d_b cells), depuncturing with 0 as
erasure and Viterbi decoding (blocks of 2,048 steps decoded together, each
with 96 steps of overlap on both sides), the bytes are deinterleaved, the
dispersal is removed and RS decodes every packet. The FFT and the Viterbi
decoder can be replaced by callables, so that the bit-true unit models run
inside this receiver.

SDR is the mean of ``|H|^2`` over the mean of ``|H - H_est|^2`` on the data carriers of
the symbols with pilots on both sides. For a faded channel the true H of a
symbol uses the path gains averaged over its FFT window.

Frame alignment at the receiver
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Because every interleaver pair with its adjustment delays by whole frames, the
receive chain keeps the frame tag on the element at the same stream position
in every stage. For a layer:

* after time deinterleaving, the first cell of symbol 0 of received frame r
  carries the tag, and the packets that follow it belong to multiplex frame
  r - 1 - Dmax, the same frame for every layer;
* after bit deinterleaving the tag stays on that cell position, and its b0 is
  the first coded bit of a puncture period;
* the tagged Viterbi output byte is the first byte of the frame, and the
  receiver's byte-deinterleaver branch of the byte v bytes after it is
  (v - 1) mod 12, so the tagged byte takes branch 11 without delay and is the
  sync byte of the layer's first packet of the multiplex frame;
* the energy-dispersal PRBS restarts on the byte after that sync byte.

The first 95 I symbols after the receiver starts, and then the byte
deinterleaver's first 2,244 bytes, hold unfilled data, so the model reports
only packets whose every byte came from filled delay lines.

Files
-----

All files are text. Testbenches read them with ``$fscanf``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - file
     - format
   * - ``samples.txt``
     - one sample per line, I and Q as three hex digits of 12-bit two's
       complement separated by a space (``0a3 f5c``). The signal is scaled to
       400 RMS per component for its unfaded power, rounded and clipped to
       -2,048 and 2,047. ``samples.txt.json`` gives mode, GI, first symbol,
       symbol count, RMS and the number of clipped samples.
   * - ``expected.ts``
     - one byte per line: data, ``tuser`` and ``tlast`` in hex
       (``47 1 0``). ``tuser`` is the layer or 3 for a null packet, with the
       error bit clear. It holds whole multiplex frames, listed in
       ``case.json``.
   * - ``cells.txt``
     - one equalized cell per line after frequency deinterleaving: symbol,
       cell index (segment x nc + carrier), I, Q and weight, in decimal. DQPSK
       segments give the raw FFT output with weight 1.
   * - ``channel.txt``
     - one carrier per line: symbol, carrier of the band, real and imaginary
       part of the true channel, in decimal (cases with multipath, on
       request)
   * - ``tables.txt``
     - one table entry per line: table name, index and entry in hex
   * - APB load file
     - one APB write per line: address (4 hex digits) and data (8 hex
       digits), then an optional ``#`` comment. Each table is written through
       its window at 0x200 + 16 T: ``TABLE_INDEX`` once, then ``TABLE_DATA``
       for consecutive entries, and ``TABLE_INDEX`` again only where the
       index jumps.

Table entries
~~~~~~~~~~~~~

Index spaces are those of doc/interface.rst and entry formats those of the
owning unit's chapter: ``CARRIER_RAND`` in doc/fdi.rst (R[i] at index
512 mode + i), ``PILOT_POS`` and ``PILOT_REF`` in doc/pilot.rst (2-bit codes
of 16 carriers per entry, and Wi in bit 0), ``QAM64_DELAY`` and
``DQPSK_MAP`` in doc/demap.rst, ``TDI_DELAY`` in doc/tdi.rst, ``ED_SEED`` in
doc/rs.rst (0x4A80) and ``SLOT_MAP`` in doc/interface.rst. No chapter gives
the ``TMCC_CODES`` format yet, so the model writes its own: at index
64 field + code (fields 0 modulation, 1 rate, 2 length code, 3 segment
count), bit 7 is set for a valid code and bits [3:0] repeat the code. That
section of the load file must follow the zk_tmcc chapter once it exists.

Cases and scripts
-----------------

A case in ``dv/tests/cases`` is a JSON file with ``mode``, ``gi``,
``layers`` (modulation, rate, interleave, segments), ``partial``,
``first_symbol``, ``symbols``, ``seed`` and ``channel`` (``cn_db``,
``profile`` or ``paths`` as [power, delay] pairs, ``phases``, ``doppler_hz``,
``cfo_hz``, ``ppm``, ``impulse`` with ``symbol``, ``symbols`` and
``power_db``, ``fade`` with ``symbol``, ``symbols`` and ``db``, a flat gain
applied to those symbols before the noise, whose C/N stays that of the
unfaded signal). A ``switch`` holds ``frame`` (Fs), ``layers`` and
``partial`` of the new set. ``model_decodes`` true makes the case fail when
the double-precision receiver does not decode it.

``python3 dv/model/make_case.py --case <case> --out <dir> [--cells]
[--channel] [--sent]`` writes the samples, expected TS, table list and
``case.json``. With ``--sent`` it also writes ``sent.ts``, every multiplex
frame the transmitter sent whether or not the input delivers it whole, and
lists those frames in the summary as ``sent_frames``.
The summary holds the expected frames, the model receiver's packet and error
counts (or "not run" for cases with a carrier or sampling offset, which it
does not track) and, for multipath cases, the model's SDR for the
path-selected and ``sinc8`` estimators. Expected frames are the multiplex
frames that every layer delivers whole from the given input, after its delay
lines have filled. In a switch case, ``unchecked_layers`` names for each frame
the layers that are still refilling after a restart, whose packets are not
expected. The table list then holds the first set's slot map in bank 0 and the
new one in bank 1. For a switch, the model receiver decodes the unchanged
layers across the switch with the first set and the others before and after
it with their own sets. ``python3
dv/model/write_tables.py --out <file> [--case <case>] [--bank <b>]`` writes
the APB load file of every table, with the case's slot map in bank b and, for
a switch, the new map in the other bank.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - case
     - contents
   * - ``mode1_qpsk12_awgn``
     - mode 1, GI 1/8, 13 segments of QPSK 1/2, 20 dB, from 8 symbols before
       frame 1
   * - ``mode1_qpsk23_offsets``
     - the same at QPSK 2/3 with 1.5 kHz carrier offset and +20 ppm
   * - ``mode1_ppm100``
     - mode 1, GI 1/16, QPSK 1/2 at +100 ppm, so the window must slip
   * - ``mode1_gi4_echo500``
     - 1:1 echo at 500 samples, GI 1/4, partial reception plus 16QAM 3/4
   * - ``mode3_gi8_echo813``
     - mode 3, GI 1/8, an echo at 813 samples 3 dB down
   * - ``mode1_64qam_2path_noiseless``
     - 64QAM 7/8 through a two-path channel without noise
   * - ``mode1_impulse_i4``
     - two-symbol impulse 20 dB up at I = 4 on QPSK 1/2 and 64QAM 7/8
   * - ``mode3_partial_three_layers``
     - mode 3 partial reception at I = 1 with 16QAM and 64QAM layers
   * - ``mode1_switch_b``
     - countdown switch at frame 3 of B from 16QAM 3/4 on 6 segments to QPSK
       2/3 on 8 (C from 6 to 4) while A streams, all at I = 4
   * - ``mode1_qpsk78``
     - mode 1, GI 1/8, 13 segments of QPSK 7/8, 30 dB
   * - ``mode1_three_layers_qpsk``
     - mode 1, GI 1/8, three QPSK layers of 3, 5 and 5 segments at 1/2, 2/3
       and 3/4, 25 dB
   * - ``mode1_64qam78_gi32``
     - mode 1, GI 1/32, 13 segments of 64QAM 7/8, 35 dB, the highest
       decoder load
   * - ``sdr_*``
     - the three profiles, static and at 39.5 Hz, mode 1, GI 1/4, 20 dB
       (64 symbols each)
   * - ``mode1_16qam34_awgn``, ``mode1_64qam78_awgn``
     - mode 1, GI 1/8, 13 segments of 16QAM 3/4 at 20 dB and of 64QAM 7/8 at
       26 dB
   * - ``mode1_64qam78_gi32``
     - 13 segments of 64QAM 7/8 at GI 1/32 and 26 dB, the throughput case
   * - ``mode1_dqpsk13_awgn``
     - 13 segments of DQPSK 2/3 at 20 dB, a signal without SP
   * - ``mode1_dqpsk_a_qpsk_b``
     - partial reception with a DQPSK 1/2 center segment and 12 segments of
       QPSK 2/3 at 20 dB

BER after Viterbi
~~~~~~~~~~~~~~~~~

``python3 dv/model/ber.py`` (``make ber``) measures the BER after Viterbi
against C/N for 13 segments of QPSK 1/2, 16QAM 3/4 and 64QAM 7/8 in mode 1,
GI 1/8 and AWGN, without time interleaving. Each run transmits one case and
scores three receivers on the same transmitted bits: the double-precision
receiver with the path-selected estimator on the channel output, the same
receiver with the unshifted ``sinc8`` estimator, and the bit-true chain on the
12-bit samples. Runs for the double-precision crossing leave the bit-true
chain out and are 600 symbols long. The bit-true runs are 1,400 symbols long
unless ``--bittrue-symbols`` gives another length, and are scored from the
second frame boundary, where the chain's decoding starts, to the end. Every
run of a C/N point has its own seed.

The C/N grid of each receiver was placed around its crossing by a coarse
scan. The two points around a crossing are run again until each holds 500 bit
errors or 8 million bits. The crossing is interpolated in log BER between
them, and it counts only when both hold 500 errors. The target point is the
double-precision crossing plus 0.5 dB, rounded down to 0.1 dB. The bit-true
chain always runs there, which gives its BER at the target and the DR-01
figures.

=====================  ==================================================================
DR-01 figure           meaning
=====================  ==================================================================
at +-127               share of cell axis values (I and Q) at the 8-bit limit
cell RMS               RMS of the axis values
CSI                    most common CSI and its share
CSI 15                 share of cells at CSI 15, where the CSI clamps
LLR 0, LLR +-7         shares of the LLRs of every coded bit
changed by the limit   share of LLRs that differ from those of the same cells computed
                       without the +-127 limit, at the same CSI
=====================  ==================================================================

The figures are taken over the valid cells of zk_chest under the forced
parameter set, 24 symbols per run. Every result records a fingerprint of the
model sources that made it (``zkmodel`` for the double-precision receiver,
``zkmodel`` and ``zkmodel/bittrue`` for the chain), and only results whose
fingerprint matches the sources as they are enter the summary. Results are
kept in ``build/ber/runs.jsonl`` and summarized in ``build/ber/ber.txt``.

Each bit-true run also records how often the zk_sync model lost GI lock.
After a loss the chain starts again at the next lock (see `Bit-true chain`_),
and the run is scored over the decoded span of every lock, the
double-precision receiver over the same bits. The summary lists every
bit-true run that lost lock or whose BER is above 10^-2.

The results of ``make ber`` on this tree are below (model fingerprints
d5aae0afa09c and 413354769d45). Two ``ber.py`` processes of one job each ran
on the same folder, the second with ``--seed-base 900000``, and were stopped
once every crossing held 500 errors on each side. The summary was then
written with ``--rounds 0``. The requirement is a bit-true crossing of
BER 2x10^-4 at most 0.5 dB above the double-precision one. The unshifted
``sinc8`` estimator gave the same errors as the path-selected one in every
run. None of the 16 bit-true runs lost GI lock.

.. list-table::
   :header-rows: 1
   :widths: 12 14 12 36 26

   * - configuration
     - receiver
     - crossing
     - points around it (C/N, bit errors)
     - BER at the target point
   * - QPSK 1/2
     - double precision
     - 4.74 dB
     - 4.6 dB (769), 4.8 dB (1,039)
     -
   * - QPSK 1/2
     - bit-true
     - 4.90 dB, 0.15 dB above
     - 4.8 dB (1,160), 5.0 dB (1,087)
     - 8.98x10^-5 at 5.2 dB (263 in 2,930,304 bits)
   * - 16QAM 3/4
     - double precision
     - 13.77 dB
     - 13.75 dB (1,425), 13.8 dB (739)
     -
   * - 16QAM 3/4
     - bit-true
     - 13.93 dB, 0.16 dB above
     - 13.8 dB (1,236), 14.2 dB (866)
     - 9.85x10^-5 at 14.2 dB (866 in 8,790,912 bits)
   * - 64QAM 7/8
     - double precision
     - 21.47 dB
     - 21.0 dB (2,978), 21.5 dB (4,150)
     -
   * - 64QAM 7/8
     - bit-true
     - 21.65 dB, 0.18 dB above
     - 21.5 dB (4,635), 21.9 dB (778)
     - 1.01x10^-4 at 21.9 dB (778 in 7,692,048 bits)

Before the lock monitor decided on a failure score, three of the four
bit-true QPSK 1/2 runs lost GI lock at 4.8 to 5.2 dB and the QPSK 1/2
bit-true BER had no crossing (DR-38).

Viterbi errors come in events, so the error counts overstate the number of
independent outcomes. One 600-symbol double-precision run per configuration,
with seeds that ``make ber`` does not use, gave 5.1, 6.2 and 13.7 bit errors
per event for QPSK 1/2 at 4.8 dB, 16QAM 3/4 at 13.8 dB and 64QAM 7/8 at
21.5 dB (events split at gaps of more than 32 error-free bits). The bracket
point with the fewest events (778 errors at 21.9 dB, about 57 events) thus
has a relative error of about 13% in its BER. Each crossing above is therefore good to
about 0.05 dB, which is small against the 0.3 dB or more by which every
configuration stays inside the margin.

DR-01 figures at the target points are below. doc/demap.rst allows 1% of the
LLRs to be changed by the limit.

=============  =======  ========  =========  ========  ======  ======  =======  ==========
configuration  C/N      cells     at +-127   cell RMS  CSI 15  LLR 0   LLR +-7  changed
=============  =======  ========  =========  ========  ======  ======  =======  ==========
QPSK 1/2       5.2 dB   59,904    0.28%      39.1      26.7%   5.7%    8.9%     0.10%
16QAM 3/4      14.2 dB  59,904    2.50%      73.2      13.3%   2.1%    33.3%    0.30%
64QAM 7/8      21.9 dB  29,952    0.85%      73.7      0.3%    0.8%    46.5%    0.03%
=============  =======  ========  =========  ========  ======  ======  =======  ==========

Self-tests
----------

Each test runs as ``python3 dv/model/tests/test_<name>.py --out <dir>``,
prints ``TEST PASSED`` only when every check held and exits with 1
otherwise. Times were taken on one core (``taskset`` with one BLAS thread).

.. list-table::
   :header-rows: 1
   :widths: 18 66 16

   * - test
     - checks
     - time
   * - ``test_chain``
     - every mode with every GI and every modulation and rate, three layers
       per run and seven runs per mode (part of a frame each, no time
       interleaving), at 35 dB C/N with 12-bit samples: every packet past
       the fill is error-free before RS. A last run replaces the FFT and
       the Viterbi decoder by their bit-true models (12-bit samples, 4-bit
       LLRs).
     - 64 s
   * - ``test_interleave``
     - time interleaving is a whole-frame delay per carrier for every mode
       and code and fills 72,960 cells at the longest length, frequency
       interleaving inverts and keeps groups apart, mode 1 with layers at
       I = 4 and 0 reassembled into a whole multiplex frame equal to the sent
       TS, mode 3 at I = 1, sample and TS file round trips
     - 20 s
   * - ``test_switch``
     - countdown switch of B's modulation and segment count: A decoded across
       it without loss, B and C before and after it, the first whole frame
       after it equal to the sent TS, TMCC countdown and sets
     - 9 s
   * - ``test_rs``
     - encoder equal to reedsolo, 0 to 8 errors corrected, 9 to 16 errors
       flagged or decoded as reedsolo does
     - 7 s
   * - ``test_tmcc``
     - parity, field round trip, correction of up to 8 errors, DBPSK over two
       frames at 8 dB C/N
     - 2 s
   * - ``test_coding``
     - PRBS, byte interleaver against FIFOs, encoder against a shift
       register, puncturing, Viterbi per rate, bit interleaving, mapping,
       DQPSK
     - 1 s
   * - ``test_channel``
     - AWGN level, multipath response, SDR of the three profiles static and
       at 39.5 Hz (mode 1, GI 1/4, 20 dB), 0/500 decoding, fading statistics,
       resampling at +-100 ppm, a two-symbol impulse at I = 4 decoded
       error-free
     - 30 s
   * - ``test_tables``
     - position counts and SP avoidance, permutations, Wi, slot maps, bit
       rates against the seminar's figures, APB load file replayed through a
       window model
     - 1 s

The SDR measured by ``test_channel`` at 20 dB C/N (static) is below.

=========  ===============  ==========
profile    path-selected    ``sinc8``
=========  ===============  ==========
1:1/50     29.8 dB          24.3 dB
1:1/500    24.0 dB          -0.4 dB
5:3:2      24.2 dB          3.6 dB
=========  ===============  ==========

The fixed filter passes delays up to about 240 samples only, so the 0/500 and
5:3:2 profiles need the profile-selected filter.

Values not in the reference documents
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - model value
   * - pilot PRBS
     - 11-bit register started from all ones at carrier 0 of the band, output
       from cell 11, feedback cell 9 xor cell 11 (1 + x^2 + x^11 written as
       in DVB-T), running over the whole band. The per-segment initial values
       are the register contents at each segment's first carrier
       (``tables.pilot_segment_seeds``). Loaded (``PILOT_REF``).
   * - TMCC and AC positions
     - mode 1 coherent: the seminar's example table. Mode 1 differential:
       values recalled from ARIB STD-B31, not checked against its text. Modes
       2 and 3: block b (carriers 108 b to 108 b + 107) of segment s takes
       the mode 1 positions of segment (s + 5 b) mod 13, and in differential
       segments carrier 108 b (b > 0) is an AC2 carrier. This gives the
       standard's counts but not its positions. Loaded (``PILOT_POS``).
   * - carrier randomization
     - mode 1: the 96-entry table recalled from ARIB STD-B31
       (``tables._M1_RANDOM``). Modes 2 and 3: a Fisher-Yates shuffle driven
       by a 32-bit xorshift (13, 17, 5) seeded 0x2545F491 + mode. Loaded
       (``CARRIER_RAND``).
   * - 64QAM bit delays
     - 0, 24, 48, 72, 96, 120. Loaded (``QAM64_DELAY``).
   * - DQPSK phase steps
     - pi/4, -pi/4, 3 pi/4, -3 pi/4 for 00, 01, 10, 11. Loaded
       (``DQPSK_MAP``).
   * - 16QAM and 64QAM labels
     - as in `Inner code, bit interleaving and mapping`_, the 16QAM labels
       from the seminar's figure. Hardwired in the RTL.
   * - intra-segment rotation
     - cell i takes cell (i + s) mod nc of segment number s. Hardwired.
   * - inter-segment order
     - as in `Layers, time and frequency interleaving`_. Hardwired.
   * - TMCC parity code, info layout
     - as in `TMCC`_. The generator is verified to divide x^273 + 1.
   * - sync word of frame 0
     - w0 in even model frames. The receiver must accept either.
   * - energy dispersal
     - PRBS advances only on scrambled bytes, restarts per multiplex frame.
       The seed is loaded (``ED_SEED``), the rest is hardwired.
   * - delay adjustments
     - bit and byte adjustments as in `Delay adjustment`_, chosen so that the
       receive frame tag stays on one stream position. The time-interleave
       adjustment symbols are the standard's.
   * - slot map
     - earliest-deadline rule. Loaded (``SLOT_MAP``).
   * - AC content
     - all ones

Lock monitor at low C/N
~~~~~~~~~~~~~~~~~~~~~~~

``python3 dv/model/sync_lock.py`` runs the zk_sync model alone over long
AWGN runs: the transmitter (13 segments of QPSK 1/2, one frame per seed), the
channel, the 12-bit samples, the model's own search with mode and GI forced,
and then the bit-true correlator, power average and lock monitor at the reset
values. The loops stay open as in the chain. Neither frame nor SP lock is
given to the monitor, so the lower limit of 16 blocks applies. The default C/N
of 3.77 dB is 1 dB below the double-precision QPSK 1/2 crossing of ``make
ber``. The results below come from ``make sync-lock`` (``python3
dv/model/sync_lock.py --out build/sync_lock``, 20,000 locked symbols per run).

=================  ============  =============  ===============  ======
mode and GI        symbols       failed blocks  highest score    losses
=================  ============  =============  ===============  ======
mode 1, GI 1/4     20,000        343            3 of 16          0
mode 1, GI 1/8     20,000        1,733          6 of 16          0
mode 1, GI 1/16    20,000        45             2 of 16          0
mode 1, GI 1/32    20,000        773            5 of 16          0
mode 3, GI 1/32    20,000        1,209          4 of 16          0
=================  ============  =============  ===============  ======

The guards of 256 samples or more are timed from the leading edge of the
correlation, which moves more than the peak, so GI 1/8 in mode 1 and GI 1/32
in mode 3 fail the most blocks. Under the former rule, four failed blocks in
a row ended the lock, and such runs came every few hundred symbols at GI 1/8.

Offset search at low C/N
~~~~~~~~~~~~~~~~~~~~~~~~

``python3 dv/model/offset_search.py`` runs the integer offset search of the
bit-true zk_pilot model (``zkmodel/bittrue/pilot.py``, which
``test_bittrue_pilot.py`` compares with the expected files of every
``zk_pilot`` and ``zk_pilot_small`` test) over many acquisitions in AWGN.
Symbols are built in the frequency domain. Pilots, TMCC and AC carriers come
from the transmitter's assembly, and data cells are random, QPSK on all 13
segments for the large build, and QPSK on the center segment with 16QAM on
the others for the small build in partial reception. Each symbol is moved by
the signal's offset, cut to the band that reaches the FFT (the 1/8-rate band
of an ideal tuner filter on the small build), given noise at the C/N over the
occupied band, and moved back by the correction of zk_sync, whose integrator
saturates at half the sample rate. It then passes as 12-bit samples through
the bit-true zk_fft, with the top's prune margin of 32 carriers on the small
build, into zk_pilot at the reset hysteresis of 4. A report is applied two
symbols after it, and a residual offset d turns each symbol by d G / N cycles.

Every acquisition starts as after a loss of GI lock, with the next offset of
-32 to +32 in turn, a random common phase and a random phase step of up to
0.06 rad per symbol. It ends at offset lock, or after 200 symbols without it.
A run of 8,160 symbols from offset 0 then counts, from its first offset lock,
the decisions that differ from the residual offset and the losses of the
lock. The C/N points are the bit-true QPSK 1/2 crossing of ``make ber``
(4.9 dB) and 1 dB below it. The symbols carry no residual fractional
offset, sampling offset, window move or impulse.

The results below come from ``make offset-search`` (``python3
dv/model/offset_search.py --out build/offset_search --jobs 2``, 1,300
acquisitions per row, 20 for each offset, seed 810000 + 1000 k for row k of
the table counted from 0). The run took 31 minutes on two processes of a
loaded machine. A row fails when an acquisition locks on a wrong offset or
the held lock is lost, and the target then exits with an error.

.. list-table::
   :header-rows: 1
   :widths: 14 7 7 13 10 10 10 16 9

   * - build and mode
     - GI
     - C/N (dB)
     - first decisions wrong
     - locks on a wrong offset
     - no lock in 200 symbols
     - mean symbols to lock
     - held run, decisions wrong
     - held lock losses
   * - small, mode 1
     - 1/32
     - 4.9
     - 114 (8.8%)
     - 1
     - 19
     - 21.2
     - 239 of 2,034
     - 0
   * - small, mode 1
     - 1/32
     - 3.9
     - 204 (15.7%)
     - 0
     - 47
     - 28.7
     - 402 of 2,035
     - 2
   * - small, mode 1
     - 1/4
     - 4.9
     - 166 (12.8%)
     - 0
     - 23
     - 21.2
     - 165 of 2,034
     - 1
   * - small, mode 1
     - 1/4
     - 3.9
     - 320 (24.6%)
     - 2
     - 61
     - 29.6
     - 401 of 2,025
     - 8
   * - small, mode 2
     - 1/32
     - 4.9
     - 17 (1.3%)
     - 0
     - 2
     - 16.2
     - 24 of 2,038
     - 0
   * - small, mode 2
     - 1/32
     - 3.9
     - 43 (3.3%)
     - 0
     - 5
     - 18.3
     - 104 of 2,038
     - 0
   * - small, mode 2
     - 1/4
     - 4.9
     - 23 (1.8%)
     - 0
     - 4
     - 16.2
     - 24 of 2,038
     - 0
   * - small, mode 2
     - 1/4
     - 3.9
     - 102 (7.8%)
     - 0
     - 13
     - 18.3
     - 67 of 2,038
     - 0
   * - small, mode 3
     - 1/32
     - 4.9
     - 0 (0.0%)
     - 0
     - 0
     - 15.9
     - 1 of 2,038
     - 0
   * - small, mode 3
     - 1/32
     - 3.9
     - 4 (0.3%)
     - 0
     - 0
     - 16.1
     - 7 of 2,038
     - 0
   * - small, mode 3
     - 1/4
     - 4.9
     - 0 (0.0%)
     - 0
     - 0
     - 15.9
     - 0 of 2,038
     - 0
   * - small, mode 3
     - 1/4
     - 3.9
     - 11 (0.8%)
     - 0
     - 1
     - 16.0
     - 4 of 2,038
     - 0
   * - large, mode 1
     - 1/32
     - 4.9
     - 0 (0.0%)
     - 0
     - 0
     - 15.9
     - 0 of 2,038
     - 0
   * - large, mode 1
     - 1/32
     - 3.9
     - 0 (0.0%)
     - 0
     - 0
     - 15.9
     - 0 of 2,038
     - 0
   * - large, mode 1
     - 1/4
     - 4.9
     - 0 (0.0%)
     - 0
     - 0
     - 15.9
     - 0 of 2,038
     - 0
   * - large, mode 1
     - 1/4
     - 3.9
     - 0 (0.0%)
     - 0
     - 0
     - 15.9
     - 0 of 2,038
     - 0

The large build in mode 1 made no wrong decision, and the small build in mode
3 lost no lock. The small build in mode 1, one coherent segment with three
fixed pilots, fails at both C/N points. Its first decision is wrong in 8.8
to 24.6% of acquisitions, most often at offsets below -16, 1.5 to 4.7% of
its acquisitions take more than 200 symbols, and the offset lock was set on
a wrong offset in 3 of 5,200. In each of these, wrong reports had taken the
residual offset outside the search range (-83, -56 and -43 carriers), where
no candidate can be right, and two decisions of 0 in a row set the lock. In
its held runs 8 to 20% of the decisions are wrong, and the lock fell 11
times in 32,533 symbols after the first lock, once at 4.9 dB. Each fall is a
loss of lock that restarts every layer (doc/acquisition.rst, Loss of lock),
and a wrong report after it can move the signal off its offset, as for 35
symbols of the held run at 3.9 dB and GI 1/4. The small build in mode 2 held
its lock, but 1.3 to 7.8% of its first decisions are wrong and up to 1.0% of
its acquisitions take more than 200 symbols.

SP search with the layouts unknown
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``python3 dv/model/sp_search.py`` runs the SP search of the bit-true zk_pilot
model with no parameter set, so every segment layout stays unknown. Symbols
are built in the frequency domain by the transmitter's assembly, with the
pilots, TMCC and AC carriers of the configuration and data cells of unit
power and random QPSK phase (a DQPSK cell has the same power). The signal has
thirteen DQPSK segments, or one QPSK segment beside twelve DQPSK segments
(segment 12 on the large build, the center segment on the small build). Each
symbol is turned by a random common phase that steps by up to 0.06 rad per
symbol, given noise at the C/N against the data power, scaled to 3,000 per
unit of amplitude, rounded, and passed into zk_pilot without zk_fft: the whole
band on the large build, and the center segment with the top's prune margin
of 32 carriers on the small build. The hysteresis counts are the reset value
of 4. The symbols carry no offset, window move or impulse, so the offset lock
is set at symbol 8 in every run, and the counts below start there.

The results below come from ``make sp-search`` (``python3
dv/model/sp_search.py --out build/sp_search --jobs 2``, 8,000 symbols per run
of the DQPSK signal and 2,000 of the coherent one, seed 820000 + 1000 k for
run k). The run took 59 minutes on two processes of a loaded machine. The
target exits with an error when the DQPSK signal sets the SP lock. A right
decision is an SP decision equal to the transmitted SP phase.

.. list-table::
   :header-rows: 1
   :widths: 14 8 16 10 16 10 14 12

   * - build and mode
     - C/N (dB)
     - DQPSK, SP decisions
     - DQPSK, SP locks
     - one coherent, right decisions
     - one coherent, wrong decisions
     - one coherent, SP lock (symbols after the offset lock)
     - one coherent, lock losses
   * - large, mode 1
     - 3
     - 284 (3.6%)
     - 0
     - 37 (1.9%)
     - 44
     - --
     - 0
   * - large, mode 1
     - 6
     - 325 (4.1%)
     - 0
     - 41 (2.1%)
     - 31
     - --
     - 0
   * - large, mode 1
     - 9
     - 275 (3.4%)
     - 0
     - 78 (3.9%)
     - 14
     - 1,071
     - 1
   * - large, mode 1
     - 13
     - 250 (3.1%)
     - 0
     - 118 (5.9%)
     - 5
     - 1,042
     - 1
   * - large, mode 1
     - 20
     - 64 (0.8%)
     - 0
     - 444 (22.3%)
     - 0
     - 180
     - 0
   * - large, mode 1
     - 30
     - 0 (0.0%)
     - 0
     - 1,777 (89.2%)
     - 0
     - 3
     - 0
   * - large, mode 1
     - none
     - 0 (0.0%)
     - 0
     - 1,992 (100.0%)
     - 0
     - 2
     - 0
   * - large, mode 2
     - 3
     - 260 (3.3%)
     - 0
     - 43 (2.2%)
     - 35
     - --
     - 0
   * - large, mode 2
     - 6
     - 280 (3.5%)
     - 0
     - 64 (3.2%)
     - 16
     - --
     - 0
   * - large, mode 2
     - 9
     - 232 (2.9%)
     - 0
     - 90 (4.5%)
     - 9
     - --
     - 0
   * - large, mode 2
     - 13
     - 156 (2.0%)
     - 0
     - 187 (9.4%)
     - 2
     - --
     - 0
   * - large, mode 2
     - 20
     - 9 (0.1%)
     - 0
     - 765 (38.4%)
     - 0
     - 9
     - 0
   * - large, mode 2
     - 30
     - 0 (0.0%)
     - 0
     - 1,978 (99.3%)
     - 0
     - 2
     - 0
   * - large, mode 2
     - none
     - 0 (0.0%)
     - 0
     - 1,992 (100.0%)
     - 0
     - 2
     - 0
   * - large, mode 3
     - 3
     - 262 (3.3%)
     - 0
     - 55 (2.8%)
     - 20
     - --
     - 0
   * - large, mode 3
     - 6
     - 268 (3.4%)
     - 0
     - 109 (5.5%)
     - 7
     - --
     - 0
   * - large, mode 3
     - 9
     - 179 (2.2%)
     - 0
     - 181 (9.1%)
     - 4
     - 1,629
     - 1
   * - large, mode 3
     - 13
     - 88 (1.1%)
     - 0
     - 365 (18.3%)
     - 0
     - 74
     - 0
   * - large, mode 3
     - 20
     - 0 (0.0%)
     - 0
     - 1,232 (61.8%)
     - 0
     - 4
     - 0
   * - large, mode 3
     - 30
     - 0 (0.0%)
     - 0
     - 1,992 (100.0%)
     - 0
     - 2
     - 0
   * - large, mode 3
     - none
     - 0 (0.0%)
     - 0
     - 1,992 (100.0%)
     - 0
     - 2
     - 0
   * - small, mode 1
     - 3
     - 348 (4.4%)
     - 0
     - 116 (5.8%)
     - 19
     - 1,333
     - 1
   * - small, mode 1
     - 6
     - 326 (4.1%)
     - 0
     - 187 (9.4%)
     - 4
     - 17
     - 5
   * - small, mode 1
     - 9
     - 326 (4.1%)
     - 0
     - 304 (15.3%)
     - 0
     - 474
     - 0
   * - small, mode 1
     - 13
     - 296 (3.7%)
     - 0
     - 670 (33.6%)
     - 0
     - 180
     - 0
   * - small, mode 1
     - 20
     - 261 (3.3%)
     - 0
     - 1,690 (84.8%)
     - 0
     - 6
     - 0
   * - small, mode 1
     - 30
     - 40 (0.5%)
     - 0
     - 1,992 (100.0%)
     - 0
     - 2
     - 0
   * - small, mode 1
     - none
     - 0 (0.0%)
     - 0
     - 1,992 (100.0%)
     - 0
     - 2
     - 0
   * - small, mode 2
     - 3
     - 354 (4.4%)
     - 0
     - 193 (9.7%)
     - 12
     - --
     - 0
   * - small, mode 2
     - 6
     - 305 (3.8%)
     - 0
     - 366 (18.4%)
     - 1
     - 53
     - 0
   * - small, mode 2
     - 9
     - 298 (3.7%)
     - 0
     - 612 (30.7%)
     - 0
     - 85
     - 0
   * - small, mode 2
     - 13
     - 284 (3.6%)
     - 0
     - 1,195 (60.0%)
     - 0
     - 16
     - 0
   * - small, mode 2
     - 20
     - 276 (3.5%)
     - 0
     - 1,965 (98.6%)
     - 0
     - 2
     - 0
   * - small, mode 2
     - 30
     - 16 (0.2%)
     - 0
     - 1,992 (100.0%)
     - 0
     - 2
     - 0
   * - small, mode 2
     - none
     - 0 (0.0%)
     - 0
     - 1,992 (100.0%)
     - 0
     - 2
     - 0
   * - small, mode 3
     - 3
     - 309 (3.9%)
     - 0
     - 364 (18.3%)
     - 3
     - 15
     - 1
   * - small, mode 3
     - 6
     - 296 (3.7%)
     - 0
     - 651 (32.7%)
     - 0
     - 32
     - 0
   * - small, mode 3
     - 9
     - 321 (4.0%)
     - 0
     - 1,089 (54.7%)
     - 0
     - 19
     - 0
   * - small, mode 3
     - 13
     - 291 (3.6%)
     - 0
     - 1,719 (86.3%)
     - 0
     - 3
     - 0
   * - small, mode 3
     - 20
     - 204 (2.6%)
     - 0
     - 1,992 (100.0%)
     - 0
     - 2
     - 0
   * - small, mode 3
     - 30
     - 2 (0.0%)
     - 0
     - 1,992 (100.0%)
     - 0
     - 2
     - 0
   * - small, mode 3
     - none
     - 0 (0.0%)
     - 0
     - 1,992 (100.0%)
     - 0
     - 2
     - 0

No run of the DQPSK signal set the SP lock, in 335,664 symbols searched.
From 3 to 13 dB its powers lead by the margin in 1.1 to 4.4% of the symbols,
about the same at every C/N, because the margin follows the spread of the
powers. Above that the floor of 1/32 takes over: at 20 dB the large build
decides in at most 0.8% of the symbols, at 30 dB the small build in at most
0.5%, and without noise no symbol decides. A false lock needs three such decisions in a row
that follow the SP sequence, so at a decision rate p it comes about once in
16 / p^3 symbols if the decisions are independent, once in 190,000 symbols at
4.4%. The layouts stay unknown only until the parameters are known, about two
frames (408 symbols) after the offset lock, so about one acquisition in 450
would see a false SP lock at that rate. With every layout known no position of
a differential segment is counted.

With one coherent segment the decisions are right in every symbol without
noise, and at 30 dB in 89.2% of the symbols in mode 1 and 99.3% in mode 2 on the
large build. Its SPs raise their candidate only a little (doc/pilot.rst, SP
power), so from 13 dB down only 3.6 to 18.3% of the symbols decide on the large build,
and the lock took 74 to 1,629 symbols or did not come in 2,000. At 20 dB it
took 4 to 180 symbols. On the small build the coherent center segment stands
out further, and the lock came within 2 to 180 symbols from 13 dB up. Wrong
decisions appear from 13 dB down, and at 3 to 13 dB a lock set on the
coherent signal was lost in six runs through its hysteresis, when the
largest power fell off the index in four symbols in a row.

Bit-true chain
--------------

``dv/model/zkmodel/bittrue/chain.py`` runs the bit-true unit models in the
order of the receive path on the 12-bit samples of a case and writes the
expected stream at every unit boundary. ``chain.run(case, out)`` takes a case
dict, a case name from ``dv/tests/cases`` or a path, generates the samples
exactly as ``make_case.py`` does, and writes the files below into the folder
``out``. It returns the decoded bytes, the codewords of zk_rs and the TS
frames.

The chain is set up as firmware would force it through ``FORCE_CTRL`` and
``FORCE_LAYER_A..C`` (doc/interface.rst): mode, GI, frame timing and the
parameter set are forced, and the commit is taken at the datapath reset.
Symbol timing is still found by the zk_sync search. The frame timing gives the
first window the index of its symbol in the case (global symbol modulo 204),
and the forced set takes effect at the first frame boundary with epoch 1,
as doc/tmcc.rst gives it for a commit with ``FRAME_EN`` set. Before that
boundary every unit sees the empty set of epoch 0. The frequency and ratio
words stay at 0, because the loops are not closed in the chain. The path
reports of the chain's own zk_chest place the window, each reaching zk_sync
half a symbol after the window of its job ends. A bench can replace the words
and the reports with those the RTL produced (``cfo_words``, ``sfo_words`` and
``path_reports``). It can also give zk_rs the RTL's zk_vit bytes in place
of the chain's bytes decoded from open cells (``vit_replay``).
``run_symbols`` limits the run to the first symbols of the
case's samples, which keep the noise of the whole case. The tables are those
of ``apb.all_tables``.

A loss of GI lock restarts every layer, and firmware that forces the frame
timing commits it again once GI lock is back (doc/acquisition.rst, Loss of
lock). The chain therefore starts every unit after zk_sync again from its
state after the commit, at the first window of the next lock, which then
decodes from its second frame boundary as the first lock does. The bytes of
each lock are returned apart (``segments``), and the files hold them one
after the other. The lock monitor of the chain's zk_sync is given the SP lock
of the chain's zk_pilot. Frame lock is low, as in the RTL while the frame
timing is forced.

zk_rs follows the lock and frame rules of doc/rs.rst. Each layer's stream
starts on its frame-start byte, which ends the hunt whatever its value and
places the lock in held, so the first frame the chain receives is delivered
from its packet 11 on, with a skip count of 11. A 0x47 found in hunt without
the tag goes through verify.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - file
     - one line per item, a ``#`` header line first (except in ``ts.txt``),
       decimal unless noted
   * - ``samples.txt``
     - the input samples, in the format of `Files`_
   * - ``sync.txt``
     - every presented sample of zk_sync: recovered sample index s, input
       sample index of the strobe that produced it, I, Q, ``symbol_start``,
       ``impulse`` and ``window_move``
   * - ``fft.txt``
     - every carrier of every window: global symbol, carrier c of the band
       (0 to 13 S), re, im, block exponent, impulse and move of the window
   * - ``pilot.txt``
     - zk_pilot's carrier stream: symbol index (tag), carrier, re, im,
       ``kind``, segment, layer, ``frame_start``, ``impulse``, exponent,
       ``epoch``
   * - ``chest.txt``
     - zk_chest's cells: symbol index, cell (segment x nc + r), segment,
       layer, ``frame_start``, ``epoch``, ``impulse``, ``valid``, I, Q and
       CSI, with ``x`` for a value the chapter leaves open
   * - ``fdi.txt``
     - zk_fdi's output cells, same columns
   * - ``tdi.txt``
     - zk_tdi's output cells: symbol index and cell of the input cell,
       layer, ``frame_start``, ``epoch``, ``valid``, I, Q and CSI
   * - ``llr.txt``
     - zk_demap's steps: layer, step number, ``frame_start``, ``epoch``,
       ``g1``, ``g2`` and 1 when the step's cell and the 120 cells of its
       layer before it, the longest bit-interleave delay, were all defined
   * - ``vit.txt``
     - zk_vit's bytes per layer: layer, byte number, byte in hex,
       ``frame_start``, ``epoch`` and 1 when the whole decoding block
       (with its 64 warm-up and 64 tail steps) had defined steps
   * - ``rs_in.txt``
     - the bytes into zk_rs, per layer in the order of ``vit.txt``
   * - ``rs_out.txt``
     - zk_rs's packets: layer, packet number, byte number, byte in hex,
       ``packet_start``, ``packet_end``, ``frame_start``, ``epoch``,
       ``error`` and 1 when every byte of the codeword was defined
   * - ``ts.txt``
     - the TS of every multiplex frame that every layer delivered whole, in
       slot-map order with null packets, in the format of ``expected.ts``
       (``tuser`` bit 2 is the error flag)
   * - ``chain.json``
     - case, lock sample, mode, GI and T0 of zk_sync, codewords per layer,
       the received frames whose tags were seen, the TS frames written, and
       the ``MER_A..C`` registers of the bit-true zk_fdi at the end
       (``mer``) with every value each register took (``mer_history``),
       ``null`` where an undefined cell entered the measurement

The chain differs from the RTL, or cannot be made exact, in these places.

* zk_sync adds the CORDIC step to the frequency word at lock and takes the
  estimates of zk_pilot, at clocks that doc/sync.rst leaves to the pipeline.
  The chain keeps both words at 0, so ``sync.txt`` and every later file match
  the RTL only when the bench replays the words seen on ``o_cfo`` and
  ``o_sfo`` at each strobe through ``sync.datapath``. The CORDIC step at lock
  is in ``chain.json``.
* Layer interleaving in front of zk_rs and at its output depends on the
  clock, so ``rs_in.txt`` and ``rs_out.txt`` hold one stream per layer.
  ``ts.txt`` holds frame contents only: the pacing by the recovered sample
  strobe, the output delay and null packets sent for late ones are not
  modelled.
* zk_tmcc is not in the chain, since the frame timing and set are forced.
* The chain's zk_pilot decides the SP lock of a symbol at the end of its
  window, and the lock monitor reads it there, earlier than the RTL's, whose
  FFT takes most of a symbol. Only a change of the SP lock near a block's end
  is read differently. After a loss the RTL keeps the symbol index, the
  epoch and the tables until the new commit, while the chain starts new
  units, which is the same only for the data they pass.
* Bytes decoded from open cells are not the RTL's, and on sync positions
  they decide zk_rs's lock. The boundary tests therefore replay the RTL's
  zk_vit bytes at open positions into the chain's zk_rs, and ``rs_in.txt``
  keeps the chain's own bytes.

``dv/model/tests/test_bittrue_chain.py`` runs 450 symbols of
``mode1_qpsk12_awgn`` from symbol 184 at 30 dB C/N. It checks that every
file is written, that the presented samples are the input samples two
samples late at zero words, that window starts are N + G (+ move) apart with
the first one G/8 into the guard, the FFT output against a double-precision
transform (above 40 dB), that no cell is open, also in the first symbols
after the commit whose older pilots were never stored, that the decoded
packets of frame 0 past the fill equal the sent packets, that zk_rs delivers
multiplex frame 0 from its packet 11 (skip count 11) and frames 1 and 2 from
packet 0, with undefined codewords only at the start of frame 0 and every
other codeword equal to the sent packet without errors, and that the TS of
multiplex frame 1 equals the sent frame with the slot map's ``tuser``.
``dv/model/tests/test_bittrue_sync.py`` checks the NCO against a scalar
reading of doc/sync.rst, the resampler's delay at ratio 0, its error on a
cubic and the slip counts at +-100 and 37 ppm, the CORDIC angle, lock,
coarse timing and window spacing for forced and searched mode and GI, the
window moves +6, none and -16 for reports of +6, +6 and -10, an impulse that
flags only its own window, and the fractional frequency step at lock. The
leading-edge timing is checked on a 1:1 echo 500 samples late at GI 1/4 in
mode 1 (lock with the coarse timing on the first path and no failed block,
with a lock hysteresis of 4 and of 1), where timing on the peak alone fails
at least half of the blocks, and on a single path at G = 256 and 128. The
lock monitor is checked on a handover at GI 1/32 (one failed block, no loss
at a hysteresis of 1), on a change from mode 1 GI 1/4 to mode 2 GI 1/8 (the
loss within (Lf + 1) L samples of it, with the lower limit at a hysteresis
of 4 and the held limit at 1) and on 300 symbols at -2 dB SNR at the sample
rate, which fail single blocks and four in a row without a loss.
