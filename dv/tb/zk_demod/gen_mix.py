"""Inputs and expected outputs of the zk_demod acquisition tests on mixed
segment layouts, made by the hierarchical flow of gen_hier.py. Run as a
script, it runs a model script with drawn pilot positions in place of the
model's own:

    gen_mix.py POSITIONS.json SCRIPT [ARGS...]
"""

import json
import pathlib
import runpy
import subprocess
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
MODEL = ROOT / "dv" / "model"
sys.path.insert(0, str(MODEL))

from zkmodel import params, tmcc  # noqa: E402

# the hier options of gen_hier.py, and:
#   drawn_seed  TABLE_PILOT_POS and the transmitted TMCC and AC carriers at
#               positions drawn with this seed, with the counts of the standard
#               in mode 1
# Nothing is forced, so the set from the TMCC switches in at the end of the
# lock frame and decoding starts with the multiplex frame of that OFDM frame
# (first_decoded), which each layer delivers from its packet 11.
TESTS = {
    "hier_acquire_mixed": dict(case="mode1_dqpsk_a3_16qam_b10", first=150, symbols=920,
                               from_frame=2, frames=2, first_decoded=2, drawn_seed=4711),
    "hier_acquire_partial_mode2": dict(case="mode2_qpsk_a_dqpsk_b12", first=150, symbols=720,
                                       from_frame=2, frames=1, first_decoded=2),
}

# carriers of a mode-1 segment by layout: TMCC, AC1 and AC2, with the CP on
# carrier 0 of the differential layout
COHERENT_COUNTS = (1, 2, 0)
DIFFERENTIAL_COUNTS = (5, 2, 4)
TMCC_BITS = 204
# B17 to B19 give the segment type, which the two layouts send with opposite
# values, so a sum over both layouts leaves them to the majority
SEGMENT_TYPE_BITS = (17, 18, 19)


def draw_positions(seed):
    """Positions off the SP grid (k mod 3 != 0) in every segment of mode 1.
    The differential layout shares AC1 with the coherent one, as in the
    standard, and its other positions avoid the coherent ones."""
    rng = np.random.default_rng(seed)
    size = params.seg_carriers(1)
    grid = [k for k in range(1, size) if k % 3]
    drawn = {"coherent": {}, "differential": {}}
    for segment in range(params.SEGMENTS):
        coherent = [int(k) for k in rng.choice(grid, sum(COHERENT_COUNTS), replace=False)]
        rest = [k for k in grid if k not in coherent]
        tmcc_count, ac1_count, ac2_count = DIFFERENTIAL_COUNTS
        other = [int(k) for k in rng.choice(rest, tmcc_count + ac2_count, replace=False)]
        drawn["coherent"][segment] = dict(tmcc=sorted(coherent[:1]), ac1=sorted(coherent[1:]),
                                          ac2=[], cp=[])
        drawn["differential"][segment] = dict(tmcc=sorted(other[:tmcc_count]),
                                              ac1=sorted(coherent[1:]),
                                              ac2=sorted(other[tmcc_count:]), cp=[0])
    return drawn


def run_drawn(positions, script, args):
    """Run a model script with tables.pilot_positions giving the drawn
    positions in mode 1."""
    from zkmodel import tables
    drawn = json.loads(pathlib.Path(positions).read_text())
    model = tables.pilot_positions

    def pilot_positions(mode, segment, coherent):
        if mode != 1:
            return model(mode, segment, coherent)
        layout = drawn["coherent" if coherent else "differential"][str(segment)]
        return {kind: list(values) for kind, values in layout.items()}

    tables.pilot_positions = pilot_positions
    sys.argv = [script, *args]
    sys.path.insert(0, str(pathlib.Path(script).parent))
    runpy.run_path(script, run_name="__main__")


def drawn_command(positions, script, args):
    return [sys.executable, __file__, str(positions), str(MODEL / script), *map(str, args)]


def raw_words(bits):
    words = [0] * 7
    for n, bit in enumerate(bits):
        words[n // 32] |= int(bit) << (n % 32)
    return words


def generate(test, out, helpers):
    import gen_hier
    spec = TESTS[test]
    gen_hier.TESTS[test] = spec
    case_path = out / f"{spec['case']}.json"
    if "drawn_seed" not in spec:
        gen_hier.generate(test, out, helpers)
    else:
        positions = out / "pilot_positions.json"
        positions.write_text(json.dumps(draw_positions(spec["drawn_seed"])))

        def make_case(path, where, erase_frame):
            assert erase_frame is None
            subprocess.run(drawn_command(positions, "make_case.py",
                                         ["--case", path, "--out", where]),
                           cwd=ROOT, check=True)

        model_make_case = gen_hier.make_case
        gen_hier.make_case = make_case
        try:
            gen_hier.generate(test, out, helpers)
        finally:
            gen_hier.make_case = model_make_case

        # the load file again, with the drawn TABLE_PILOT_POS
        model_load = (out / "tables.apb").read_text().splitlines()
        subprocess.run(drawn_command(positions, "write_tables.py",
                                     ["--out", out / "tables_model.txt", "--case", case_path]),
                       cwd=ROOT, check=True)
        load = helpers.strip_load_file(out / "tables_model.txt", out / "tables.apb")
        changed = sum(a != b for a, b in zip(model_load, load))
        if len(load) != len(model_load) or changed == 0:
            raise SystemExit(f"{test}: the drawn load file has {len(load)} writes, "
                             f"{changed} changed from the model's {len(model_load)}")
        with open(out / "readback.txt", "w") as f:
            for window, index, data in helpers.readback_sample(helpers.table_entries(load), 96):
                f.write(f"{window:04x} {index:04x} {data:08x}\n")
        print(f"{test}: TABLE_PILOT_POS drawn with seed {spec['drawn_seed']}, "
              f"{changed} load lines changed")

    # the sent TMCC frame of an even and an odd frame, and the bits compared
    sys.path.insert(0, str(MODEL))
    from make_case import load_case
    _, cfg = load_case(case_path)
    even = raw_words(tmcc.frame_bits(cfg, 0, True))
    odd = raw_words(tmcc.frame_bits(cfg, 1, True))
    mask = raw_words([int(n not in SEGMENT_TYPE_BITS) for n in range(TMCC_BITS)])
    values = [spec["first_decoded"], *(f"{w:08x}" for w in even + odd + mask)]
    (out / "mix.txt").write_text(" ".join(str(v) for v in values) + "\n")


if __name__ == "__main__":
    if len(sys.argv) < 3:
        raise SystemExit("usage: gen_mix.py POSITIONS.json SCRIPT [ARGS...]")
    run_drawn(sys.argv[1], sys.argv[2], sys.argv[3:])
