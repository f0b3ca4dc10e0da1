"""Inputs and expected outputs of the top tests of the SP phase search with
the segment layouts unknown, built on the hierarchical generator."""

import subprocess
import sys

import numpy as np

import gen_hier

MODEL = gen_hier.MODEL

# options as in gen_hier, and:
#   draw  seed of the mode 1 TMCC and AC positions drawn in place of the
#         model's, with the standard's counts per segment and layout
TESTS = {
    "hier_sp_unknown_one_coherent": dict(case="mode1_dqpsk_a12_qpsk_b", first=180, symbols=880,
                                         from_frame=2, frames=2, first_decoded=2, offset=0),
    "hier_sp_unknown_dqpsk13": dict(case="mode1_dqpsk13_gi32_cn153", first=180, symbols=660,
                                    from_frame=2, frames=1, packets=600, first_decoded=2,
                                    offset=0, draw=5),
}

CARRIERS = 108


def drawn_positions(seed):
    """Mode 1 position tables in the layout of zkmodel.tables. Every segment
    keeps two AC1 carriers common to both layouts and one TMCC carrier in the
    coherent layout, off the SP carriers (k mod 3 = 0), and five TMCC and four
    AC2 carriers in the differential layout, beside its CP on carrier 0."""
    rng = np.random.default_rng(seed)
    ac1, tmcc_coherent, ac2, tmcc_differential = [], [], [], []
    off_sp = [k for k in range(1, CARRIERS) if k % 3]
    for _ in range(gen_hier.SEGMENTS):
        coherent = [int(k) for k in rng.choice(off_sp, 3, replace=False)]
        rest = [k for k in range(1, CARRIERS) if k not in coherent[:2]]
        differential = [int(k) for k in rng.choice(rest, 9, replace=False)]
        ac1.append(coherent[:2])
        tmcc_coherent.append(coherent[2:])
        tmcc_differential.append(differential[:5])
        ac2.append(differential[5:])

    def rows(columns):
        return tuple(tuple(column[r] for column in columns) for r in range(len(columns[0])))

    coherent = {"ac1": rows(ac1), "tmcc": rows(tmcc_coherent)}
    differential = {"ac1": coherent["ac1"], "ac2": rows(ac2), "tmcc": rows(tmcc_differential)}
    return coherent, differential


def run_drawn(script, argv, seed):
    """A model script run with the drawn positions in place of the model's."""
    coherent, differential = drawn_positions(seed)
    code = f"""
import runpy
import sys
sys.path.insert(0, {str(MODEL)!r})
from zkmodel import tables
tables._M1_COHERENT = {coherent!r}
tables._M1_DIFFERENTIAL = {differential!r}
sys.argv = {[str(script), *map(str, argv)]!r}
runpy.run_path({str(script)!r}, run_name="__main__")
"""
    subprocess.run([sys.executable, "-c", code], cwd=gen_hier.ROOT, check=True)


def generate(test, out, helpers):
    spec = TESTS[test]
    gen_hier.TESTS[test] = {k: v for k, v in spec.items() if k != "draw"}
    if "draw" not in spec:
        return gen_hier.generate(test, out, helpers)

    # the samples and the load file from the drawn positions, the expected TS
    # unchanged because the positions carry no TS bits
    seed = spec["draw"]
    plain = gen_hier.make_case
    gen_hier.make_case = lambda case_path, where, erase_frame: run_drawn(
        MODEL / "make_case.py", ["--case", case_path, "--out", where], seed)
    try:
        gen_hier.generate(test, out, helpers)
    finally:
        gen_hier.make_case = plain
    case_path = out / f"{spec['case']}.json"
    run_drawn(MODEL / "write_tables.py", ["--out", out / "tables_model.txt", "--case", case_path],
              seed)
    load = helpers.strip_load_file(out / "tables_model.txt", out / "tables.apb")
    with open(out / "readback.txt", "w") as f:
        for window, index, data in helpers.readback_sample(helpers.table_entries(load), 96):
            f.write(f"{window:04x} {index:04x} {data:08x}\n")
    coherent, differential = drawn_positions(seed)
    print(f"{test}: drawn positions (seed {seed}), coherent {coherent}, differential "
          f"{differential}")
