import numpy as np

from . import params as P

# mode 1 coherent positions, listed in SEGMENT_ORDER (seminar example table)
_M1_COHERENT = {
    "ac1": ((10, 53, 61, 11, 20, 74, 35, 76, 4, 40, 8, 7, 98),
            (28, 83, 100, 101, 40, 100, 79, 97, 89, 89, 64, 89, 101)),
    "tmcc": ((70, 25, 17, 86, 44, 47, 49, 31, 83, 61, 85, 101, 23),),
}

# mode 1 differential positions, listed in SEGMENT_ORDER (not in the
# reference documents, see doc/model.rst)
_M1_DIFFERENTIAL = {
    "ac1": _M1_COHERENT["ac1"],
    "ac2": ((3, 3, 29, 28, 23, 30, 3, 5, 13, 72, 36, 25, 10),
            (45, 15, 41, 45, 63, 81, 72, 18, 93, 95, 48, 30, 30),
            (59, 40, 84, 81, 85, 92, 85, 57, 98, 100, 52, 42, 55),
            (77, 58, 93, 91, 105, 103, 89, 92, 102, 105, 74, 104, 81)),
    "tmcc": ((13, 25, 4, 36, 10, 7, 49, 31, 16, 5, 78, 34, 23),
             (50, 63, 7, 48, 28, 25, 61, 39, 30, 10, 82, 48, 37),
             (70, 73, 17, 55, 44, 47, 96, 47, 37, 21, 85, 54, 51),
             (83, 80, 51, 59, 47, 60, 99, 65, 74, 44, 98, 70, 68),
             (87, 93, 71, 86, 54, 87, 104, 72, 83, 61, 102, 101, 105)),
}

# mode 1 intra-segment randomization: position after randomization of the
# cell at position i before it
_M1_RANDOM = (
    80, 93, 63, 92, 94, 55, 17, 81, 6, 51, 9, 85, 89, 65, 52, 15,
    73, 66, 46, 71, 12, 70, 18, 13, 95, 34, 1, 38, 78, 59, 91, 64,
    0, 28, 11, 4, 45, 35, 16, 7, 48, 22, 23, 77, 56, 19, 8, 36,
    39, 61, 21, 3, 26, 69, 67, 20, 74, 86, 72, 25, 31, 5, 49, 42,
    54, 87, 43, 60, 29, 2, 76, 84, 83, 40, 14, 79, 27, 57, 44, 37,
    30, 68, 47, 88, 75, 41, 90, 10, 33, 32, 62, 50, 58, 82, 53, 24,
)

QAM64_DELAYS = (0, 24, 48, 72, 96, 120)
QAM16_DELAYS = (0, 40, 80, 120)
QPSK_DELAYS = (0, 120)

# DQPSK phase step in units of pi/4 for (b0, b1) = 00, 01, 10, 11
DQPSK_STEPS = (1, -1, 3, -3)

ED_SEED = 0b100101010000000


def _m1_column(table, segment):
    return [row[P.SEGMENT_ORDER.index(segment)] for row in table]


def pilot_positions(mode, segment, coherent):
    """Carrier positions in a segment: dict with tmcc, ac1, ac2, cp lists."""
    source = _M1_COHERENT if coherent else _M1_DIFFERENTIAL
    out = {"tmcc": [], "ac1": [], "ac2": [], "cp": []}
    if not coherent:
        out["cp"].append(0)
    blocks = 1 << (mode - 1)
    for block in range(blocks):
        base = block * 108
        donor = (segment + 5 * block) % P.SEGMENTS
        for kind in ("tmcc", "ac1", "ac2"):
            if kind in source:
                out[kind] += [base + k for k in _m1_column(source[kind], donor)]
        if block and not coherent:
            out["ac2"].append(base)
    for kind in out:
        out[kind].sort()
    return out


def carrier_kinds(mode, segment, coherent, symbol):
    """Kind code per carrier of one segment for one symbol (zk_kind_e codes)."""
    nc = P.seg_carriers(mode)
    kinds = np.zeros(nc, np.uint8)
    if coherent:
        kinds[np.arange(3 * (symbol % 4), nc, 12)] = 1
    pos = pilot_positions(mode, segment, coherent)
    kinds[pos["cp"]] = 2
    kinds[pos["tmcc"]] = 3
    kinds[pos["ac1"] + pos["ac2"]] = 4
    return kinds


def pilot_prbs(length):
    """Wi bits: 11-bit register from all ones, feedback from cells 9 and 11."""
    reg = [1] * 11
    out = np.zeros(length, np.uint8)
    for i in range(length):
        out[i] = reg[10]
        fb = reg[8] ^ reg[10]
        reg = [fb] + reg[:10]
    return out


def pilot_reference(mode):
    """Wi for every carrier of the band, lowest carrier first."""
    return pilot_prbs(P.total_carriers(mode))


def pilot_segment_seeds(mode):
    """Register contents at the first carrier of each segment (cell 1 first)."""
    reg = [1] * 11
    seeds = {}
    for c in range(P.total_carriers(mode)):
        if c % P.seg_carriers(mode) == 0 and c < P.SEGMENTS * P.seg_carriers(mode):
            seeds[P.SEGMENT_ORDER[c // P.seg_carriers(mode)]] = "".join(map(str, reg))
        fb = reg[8] ^ reg[10]
        reg = [fb] + reg[:10]
    return seeds


def _xorshift_permutation(size, seed):
    state = seed & 0xFFFFFFFF
    perm = list(range(size))
    for i in range(size - 1, 0, -1):
        state ^= (state << 13) & 0xFFFFFFFF
        state ^= state >> 17
        state ^= (state << 5) & 0xFFFFFFFF
        j = state % (i + 1)
        perm[i], perm[j] = perm[j], perm[i]
    return perm


def carrier_randomization(mode):
    """Position after randomization for each position before it."""
    if mode == 1:
        return np.array(_M1_RANDOM)
    return np.array(_xorshift_permutation(P.seg_data_carriers(mode), 0x2545F491 + mode))


def ti_factor(mode):
    """Transmit delay factor mi = (5 i) mod 96 per data carrier."""
    return (5 * np.arange(P.seg_data_carriers(mode))) % 96


def tdi_factor(mode):
    """Receive delay factor k = 95 - mi, so the delay is I * k symbols."""
    return 95 - ti_factor(mode)


def slot_map(cfg):
    """Layer per multiplex-frame slot (3 for a null), earliest deadline first."""
    slots = cfg.slots()
    counts = [cfg.tsp_per_frame(i) for i in range(len(cfg.layers))]
    assert sum(counts) <= slots
    sent = [0] * len(counts)
    out = np.full(slots, 3, np.uint8)
    for slot in range(slots):
        best = None
        for layer, count in enumerate(counts):
            j = sent[layer]
            if j >= count or j * slots > slot * count:
                continue
            deadline = (j + 1) * slots / count
            if best is None or deadline < best[0]:
                best = (deadline, layer)
        if best is not None:
            out[slot] = best[1]
            sent[best[1]] += 1
    assert sent == counts, "slot map could not place every packet"
    return out


def table_contents(cfg=None):
    """Loaded tables as {name: [(index, data), ...]}. apb.all_tables adds the
    pilot positions and TMCC codes."""
    tables = {"TABLE_CARRIER_RAND": [], "TABLE_PILOT_POS": [], "TABLE_PILOT_REF": [],
              "TABLE_TDI_DELAY": [], "TABLE_QAM64_DELAY": [], "TABLE_DQPSK_MAP": [],
              "TABLE_ED_SEED": [(0, ED_SEED)]}
    for mode in (1, 2, 3):
        code = mode - 1
        for before, after in enumerate(carrier_randomization(mode)):
            tables["TABLE_CARRIER_RAND"].append((code * 512 + before, int(after)))
        for i, v in enumerate(tdi_factor(mode)):
            tables["TABLE_TDI_DELAY"].append((code * 512 + i, int(v)))
        for c, w in enumerate(pilot_reference(mode)):
            tables["TABLE_PILOT_REF"].append((code * 8192 + c, int(w)))
    for i, d in enumerate(QAM64_DELAYS):
        tables["TABLE_QAM64_DELAY"].append((i, d))
    for i, s in enumerate(DQPSK_STEPS):
        tables["TABLE_DQPSK_MAP"].append((i, s & 7))
    if cfg is not None:
        tables["TABLE_SLOT_MAP"] = [(s, int(v)) for s, v in enumerate(slot_map(cfg))]
    return tables
