#!/usr/bin/env python3
"""Carrier layout, loaded tables, slot maps, bit rates and the APB writer."""

import numpy as np

from common import Checker

from zkmodel import apb, files, ofdm, tables
from zkmodel import params as P

COUNTS = {  # per segment: tmcc, ac1, ac2, cp
    (1, True): (1, 2, 0, 0), (2, True): (2, 4, 0, 0), (3, True): (4, 8, 0, 0),
    (1, False): (5, 2, 4, 1), (2, False): (10, 4, 9, 1), (3, False): (20, 8, 19, 1),
}


def bit_rate(cfg, index):
    frame_seconds = P.frame_samples(cfg.mode, cfg.gi) / P.SAMPLE_RATE_HZ
    return cfg.tsp_per_frame(index) * P.TSP_BYTES * 8 / frame_seconds


def main():
    chk = Checker("test_tables")

    for mode in (1, 2, 3):
        nc = P.seg_carriers(mode)
        for coherent in (True, False):
            for seg in range(P.SEGMENTS):
                pos = tables.pilot_positions(mode, seg, coherent)
                got = tuple(len(pos[k]) for k in ("tmcc", "ac1", "ac2", "cp"))
                chk.check(got == COUNTS[(mode, coherent)], f"mode {mode} seg {seg}: counts {got}")
                allpos = pos["tmcc"] + pos["ac1"] + pos["ac2"] + pos["cp"]
                chk.check(len(set(allpos)) == len(allpos), f"mode {mode} seg {seg}: duplicates")
                chk.check(min(allpos) >= 0 and max(allpos) < nc, f"mode {mode} seg {seg}: range")
                if coherent:
                    chk.check(all(p % 3 for p in allpos), f"mode {mode} seg {seg}: on an SP column")
                for phase in range(4):
                    kinds = tables.carrier_kinds(mode, seg, coherent, phase)
                    chk.check((kinds == 0).sum() == P.seg_data_carriers(mode),
                              f"mode {mode} seg {seg} phase {phase}: data carriers")
        rand = tables.carrier_randomization(mode)
        chk.check(np.array_equal(np.sort(rand), np.arange(P.seg_data_carriers(mode))),
                  f"mode {mode}: randomization is not a permutation")
        chk.check(not np.array_equal(rand, np.arange(rand.size)), f"mode {mode}: identity")
        wi = tables.pilot_reference(mode)
        chk.check(wi.size == P.total_carriers(mode) and wi[:11].all() and not wi[11],
                  f"mode {mode}: Wi start")
        seeds = tables.pilot_segment_seeds(mode)
        chk.check(seeds[11] == "1" * 11 and len(seeds) == 13, f"mode {mode}: segment seeds")
    seq = tables.pilot_prbs(2 * 2047 + 10)
    chk.check(np.array_equal(seq[2047:2057], seq[:10]) and seq[:2047].sum() == 1024, "Wi PRBS")

    # geometry: pilots and data cover the band once per symbol
    cfg = P.Config(2, 0, [P.Layer("dqpsk", "1/2", 0, 5), P.Layer("64qam", "3/4", 0, 8)])
    geo = ofdm.Geometry(cfg)
    for phase in range(4):
        idx = geo.data_index[phase].reshape(-1)
        chk.check(np.unique(idx).size == idx.size, f"phase {phase}: data carriers repeat")
        chk.check(np.all(geo.kinds[phase][idx] == ofdm.KIND_DATA), f"phase {phase}: kinds")

    # multiplex frames, slot maps and bit rates
    table = {1: (1280, 1152, 1088, 1056), 2: (2560, 2304, 2176, 2112), 3: (5120, 4608, 4352, 4224)}
    for mode in (1, 2, 3):
        for gi in range(4):
            chk.check(P.slots_per_frame(mode, gi) == table[mode][gi], f"slots mode {mode} gi {gi}")
    rng = np.random.default_rng(1)
    for trial in range(40):
        cuts = np.sort(rng.choice(np.arange(1, 13), 2, replace=False))
        segs = [int(cuts[0]), int(cuts[1] - cuts[0]), int(13 - cuts[1])]
        layers = [P.Layer(P.MODULATIONS[rng.integers(4)], P.RATES[rng.integers(5)], 0, s)
                  for s in segs]
        cfg = P.Config(int(rng.integers(1, 4)), int(rng.integers(4)), layers)
        smap = tables.slot_map(cfg)
        counts = [int((smap == i).sum()) for i in range(3)]
        chk.check(counts == [cfg.tsp_per_frame(i) for i in range(3)], f"trial {trial}: slot map")
    rates = {
        "mode 3 gi 1/16 64QAM 3/4": (P.Config(3, 2, [P.Layer("64qam", "3/4", 0, 13)]), 19.329e6),
        "64QAM 7/8 gi 1/32": (P.Config(1, 3, [P.Layer("64qam", "7/8", 0, 13)]), 23.234e6),
        "DQPSK 1/2 gi 1/4": (P.Config(2, 0, [P.Layer("dqpsk", "1/2", 0, 13)]), 3.651e6),
    }
    for name, (cfg, want) in rates.items():
        got = bit_rate(cfg, 0)
        chk.check(abs(got - want) < 0.002e6, f"{name}: {got / 1e6:.3f} Mbit/s")
    for mode in (1, 2, 3):
        for code in range(4):
            chk.check((95 * P.TI_LENGTH[mode][code] + P.TI_ADJUST[mode][code]) % 204 == 0,
                      f"mode {mode} code {code}: interleaving delay")

    # APB load file replayed through a model of the table windows
    cfg = P.Config(1, 1, [P.Layer("qpsk", "1/2", 0, 1), P.Layer("64qam", "3/4", 0, 12)], True)
    contents = apb.all_tables(cfg, slot_bank=1)
    tdi = dict(contents["TABLE_TDI_DELAY"])
    chk.check(tdi[0] == 95 and tdi[1] == 90 and tdi[512 + 100] == 95 - (500 % 96), "TDI table")
    chk.check(contents["TABLE_ED_SEED"] == [(0, 0x4A80)], "ED seed")
    chk.check(min(i for i, _ in contents["TABLE_SLOT_MAP"]) == 8192, "slot map bank 1")
    path = chk.out / "tables.apb"
    apb.write_load_file(path, contents, "test")
    index = {}
    loaded = {}
    names = {v: k for k, v in apb.TABLE_IDS.items()}
    for addr, data in files.read_apb(path):
        table = names.get((addr - 0x200) // 16)
        chk.check(table is not None and addr % 16 in (0, 4), f"address {addr:#x} outside the windows")
        if addr % 16 == 0:
            index[table] = data
        else:
            loaded.setdefault(table, {})[index[table]] = data
            index[table] = (index[table] + 1) & 0xFFFF
    for table, entries in contents.items():
        chk.check(loaded.get(table) == dict(entries), f"{table}: load file does not replay")
    pos = dict(contents["TABLE_PILOT_POS"])
    code = lambda index, k: (pos[index + k // 16] >> (2 * (k % 16))) & 3
    chk.check(code(0, 35) == apb.POS_AC and code(0, 49) == apb.POS_TMCC
              and code(0, 79) == apb.POS_AC and sum(code(0, k) != 0 for k in range(108)) == 3,
              "segment 0 codes in mode 1")
    chk.check(code(2048, 0) == apb.POS_CP and sum(code(2048, k) != 0 for k in range(108)) == 12,
              "segment 0 differential codes in mode 1")
    chk.check(len([i for i in pos if 8192 <= i < 8192 + 128]) == 27, "mode 3 entries per segment")
    rand = dict(contents["TABLE_CARRIER_RAND"])
    chk.check(rand[0] == 80 and rand[1] == 93, "mode 1 randomization entries")
    chk.finish()


if __name__ == "__main__":
    main()
