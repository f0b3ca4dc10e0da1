#!/usr/bin/env python3
"""SP phase search of the bit-true zk_pilot model in AWGN with the layouts unknown (doc/model.rst)."""

import argparse
import math
import os
import pathlib
import sys
import time

os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import make_case  # noqa: E402
from offset_search import PRUNE_MARGIN, pilot_model, run_pool  # noqa: E402
from zkmodel import ofdm  # noqa: E402
from zkmodel import params as P  # noqa: E402

CN_DB = (3.0, 6.0, 9.0, 13.0, 20.0, 30.0, None)
# symbols of a run: the rare false lock needs long runs, the decisions of the coherent
# segment fewer
SYMBOLS = {"dqpsk13": 8000, "coherent1": 2000}
# carrier value of a data cell of unit power
AMPLITUDE = 3000.0
# largest phase step per symbol, radians
DRIFT = 0.06

BUILDS = {
    "large_m1": ("large", 1), "large_m2": ("large", 2), "large_m3": ("large", 3),
    "small_m1": ("small", 1), "small_m2": ("small", 2), "small_m3": ("small", 3),
}

# thirteen differential segments, or one coherent segment beside twelve (segment 12 on the
# large build, the center segment on the small build)
SIGNALS = {
    "dqpsk13": {"large": [("dqpsk", 13)], "small": [("dqpsk", 13)]},
    "coherent1": {"large": [("dqpsk", 12), ("qpsk", 1)], "small": [("qpsk", 1), ("dqpsk", 12)]},
}


def run_one(name, signal, cn_db, symbols, seed):
    build, mode = BUILDS[name]
    small = build == "small"
    spec = {"layers": [{"modulation": m, "rate": "1/2", "segments": n}
                       for m, n in SIGNALS[signal][build]]}
    cfg = make_case.make_config(spec, mode, 3)
    geometry = ofdm.Geometry(cfg)
    rng = np.random.default_rng(seed)
    S = P.seg_carriers(mode)
    K = P.total_carriers(mode)
    c0 = 6 * S - PRUNE_MARGIN if small else 0
    c1 = 13 * S - 1 - c0 if small else K - 1

    # no parameter set is published, so every segment layout stays unknown
    pilot = pilot_model(cfg, small)

    sigma = 0.0 if cn_db is None else math.sqrt(10 ** (-cn_db / 10) / 2)
    first = int(rng.integers(0, P.SYMBOLS_PER_FRAME))
    phase = rng.uniform(0, 2 * math.pi)
    step = rng.uniform(-DRIFT, DRIFT)
    count = dict(symbols=0, searched=0, found=0, right=0, wrong=0, rises=0, falls=0)
    first_lock = None
    offset_at = None
    sp_lock = False
    chunk = 64
    for start in range(0, symbols, chunk):
        rows = min(chunk, symbols - start)
        steps = rng.integers(0, 4, (rows, 13 * P.seg_data_carriers(mode)))
        cells = np.exp(1j * (math.pi / 4 + math.pi / 2 * steps))
        x = ofdm.assemble(cfg, geometry, cells, first + start)
        for row in range(rows):
            n = start + row
            y = x[row, c0:c1 + 1] * np.exp(1j * phase)
            y = y + (rng.normal(size=y.size) + 1j * rng.normal(size=y.size)) * sigma
            phase += step
            values = np.stack([np.clip(np.round(y.real * AMPLITUDE), -32768, 32767),
                               np.clip(np.round(y.imag * AMPLITUDE), -32768, 32767)], axis=1)
            result = pilot.symbol(mode, c0, values.astype(np.int64), 0, False, 0)
            count["symbols"] += 1
            if pilot.offset_lock and offset_at is None:
                offset_at = n
            if pilot.offset_lock:
                count["searched"] += 1
                if result["sp_found"]:
                    count["found"] += 1
                    right = result["j_star"] == (first + n) % 4
                    count["right"] += right
                    count["wrong"] += not right
            if pilot.sp_lock and not sp_lock:
                count["rises"] += 1
                if first_lock is None:
                    first_lock = n - offset_at
            count["falls"] += sp_lock and not pilot.sp_lock
            sp_lock = pilot.sp_lock
    return dict(config=name, signal=signal, cn_db=cn_db, seed=seed, offset_lock=offset_at,
                first_sp_lock=first_lock, **count)


def passed(run):
    return run["signal"] != "dqpsk13" or run["rises"] == 0


def summary(run):
    cn = "no noise" if run["cn_db"] is None else f"C/N {run['cn_db']:g} dB"
    searched = max(run["searched"], 1)
    return (f"{run['config']} {run['signal']} {cn}: {run['symbols']} symbols, offset lock at "
            f"{run['offset_lock']}, {run['searched']} searched, decisions {run['found']} "
            f"({run['found'] / searched:.2%}), right {run['right']}, wrong {run['wrong']}, "
            f"SP lock rises {run['rises']}, falls {run['falls']}, first SP lock "
            f"{run['first_sp_lock']} symbols after the offset lock")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/sp_search")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--config", action="append", choices=sorted(BUILDS))
    parser.add_argument("--signal", action="append", choices=sorted(SIGNALS))
    parser.add_argument("--symbols", type=int, help="symbols of every run")
    parser.add_argument("--seed", type=int, default=820000)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    every = [(name, signal, cn) for name in BUILDS for signal in SIGNALS for cn in CN_DB]
    runs = [run for run in every if run[0] in (args.config or BUILDS)
            and run[1] in (args.signal or SIGNALS)]
    start = time.time()
    results = run_pool(args.jobs, out, [(run_one, (*run, args.symbols or SYMBOLS[run[1]],
                                                   args.seed + 1000 * every.index(run)))
                                        for run in runs])

    text = [f"{len(results)} runs, {time.time() - start:.0f} s"]
    text += [summary(r) for r in results]
    (out / "sp_search.txt").write_text("\n".join(text) + "\n")
    print("\n".join(text))
    sys.exit(0 if all(passed(r) for r in results) else 1)


if __name__ == "__main__":
    main()
