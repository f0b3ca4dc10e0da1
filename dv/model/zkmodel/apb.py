import numpy as np

from . import params as P
from . import tables

TABLE_IDS = {
    "TABLE_CARRIER_RAND": 0, "TABLE_PILOT_POS": 1, "TABLE_PILOT_REF": 2,
    "TABLE_TDI_DELAY": 3, "TABLE_QAM64_DELAY": 4, "TABLE_DQPSK_MAP": 5,
    "TABLE_TMCC_CODES": 6, "TABLE_ED_SEED": 7, "TABLE_SLOT_MAP": 8,
}

POS_NONE, POS_TMCC, POS_AC, POS_CP = range(4)

# TMCC field codes: field index and the number of codes it has
TMCC_FIELDS = (("modulation", 8), ("rate", 8), ("interleave", 8), ("segments", 16))


def window(table):
    return 0x200 + 16 * TABLE_IDS[table]


def pilot_pos_entries():
    """2-bit carrier codes, 16 carriers of a segment per entry, carrier 16 e + j
    in bits 2 j + 1 and 2 j of entry e."""
    out = []
    for mode in (1, 2, 3):
        nseg = P.seg_carriers(mode)
        words = -(-nseg // 16)
        for differential in (0, 1):
            for seg in range(P.SEGMENTS):
                pos = tables.pilot_positions(mode, seg, not differential)
                codes = np.zeros(16 * words, np.int64)
                codes[pos["tmcc"]] = POS_TMCC
                codes[pos["ac1"] + pos["ac2"]] = POS_AC
                codes[pos["cp"]] = POS_CP
                base = 4096 * (mode - 1) + 2048 * differential + 128 * seg
                for e in range(words):
                    word = sum(int(codes[16 * e + j]) << (2 * j) for j in range(16))
                    out.append((base + e, word))
    return out


def tmcc_code_entries():
    out = []
    for field, (name, count) in enumerate(TMCC_FIELDS):
        for code in range(count):
            if name == "modulation":
                valid = code <= 3
            elif name == "rate":
                valid = code <= 4
            elif name == "interleave":
                valid = code <= 3
            else:
                valid = 1 <= code <= 13
            out.append((64 * field + code, (int(valid) << 7) | (code if valid else 0)))
    return out


def all_tables(cfg=None, slot_bank=0):
    """Every table in its interface.rst index space."""
    contents = tables.table_contents(cfg)
    contents["TABLE_PILOT_POS"] = pilot_pos_entries()
    contents["TABLE_TMCC_CODES"] = tmcc_code_entries()
    if "TABLE_SLOT_MAP" in contents:
        contents["TABLE_SLOT_MAP"] = [(8192 * slot_bank + i, d)
                                      for i, d in contents["TABLE_SLOT_MAP"]]
    return contents


def writes(contents, order=None):
    """APB writes as (address, data, comment). TABLE_INDEX is written only
    where the index does not follow on from the previous data write."""
    out = []
    for table in order or sorted(contents, key=lambda t: TABLE_IDS[t]):
        base = window(table)
        expect = None
        for k, (index, data) in enumerate(sorted(contents[table])):
            comment = f"{table} index {index}" if k == 0 else ""
            if index != expect:
                out.append((base, index, comment or f"{table} index {index}"))
                comment = ""
            out.append((base + 4, data, comment))
            expect = (index + 1) & 0xFFFF
    return out


def write_load_file(path, contents, title=None):
    with open(path, "w") as f:
        if title:
            f.write(f"# {title}\n")
        for addr, data, comment in writes(contents):
            line = f"{addr:04x} {data & 0xFFFFFFFF:08x}"
            f.write(f"{line}  # {comment}\n" if comment else line + "\n")
