#!/usr/bin/env python3
"""Integer offset search of the bit-true zk_pilot model at low C/N (doc/model.rst)."""

import argparse
import concurrent.futures
import json
import math
import os
import pathlib
import sys
import time

os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import make_case  # noqa: E402
from zkmodel import apb, files, mapping, ofdm  # noqa: E402
from zkmodel import params as P  # noqa: E402
from zkmodel.bittrue import fft as bt_fft  # noqa: E402
from zkmodel.bittrue import pilot as bt_pilot  # noqa: E402

# the bit-true QPSK 1/2 crossing of make ber, and 1 dB below it
CN_DB = (4.9, 3.9)
GUARDS = {"1/32": 3, "1/4": 0}
PRUNE_MARGIN = 32
LOCK_HYSTERESIS_RESET = 4
# symbols an acquisition is given to reach offset lock
ACQUIRE_LIMIT = 200
# largest phase step per symbol, radians
DRIFT = 0.06

BUILDS = {
    "small_m1": ("small", 1), "small_m2": ("small", 2), "small_m3": ("small", 3),
    "large_m1": ("large", 1),
}


def config(build, mode):
    if build == "small":
        layers = [{"modulation": "qpsk", "rate": "1/2", "segments": 1},
                  {"modulation": "16qam", "rate": "3/4", "segments": 12}]
        spec = {"layers": layers, "partial": True}
    else:
        spec = {"layers": [{"modulation": "qpsk", "rate": "1/2", "segments": 13}]}
    return make_case.make_config(spec, mode, 1)


class Source:
    """Consecutive transmitted symbols, one frame of carriers at a time."""

    def __init__(self, cfg, rng):
        self.cfg = cfg
        self.rng = rng
        self.geometry = ofdm.Geometry(cfg)
        self.frame = []
        self.at = 0

    def next(self):
        if self.at == len(self.frame):
            cfg = self.cfg
            nc = P.seg_data_carriers(cfg.mode)
            data = np.zeros((P.SYMBOLS_PER_FRAME, P.SEGMENTS * nc), np.complex128)
            for index, layer in enumerate(cfg.layers):
                segs = cfg.layer_segments(index)
                bits = 2 if layer.modulation == "qpsk" else 4 if layer.modulation == "16qam" else 6
                count = P.SYMBOLS_PER_FRAME * len(segs) * nc
                cells = mapping.map_cells(self.rng.integers(0, 2, (count, bits)), layer.modulation)
                data[:, segs[0] * nc:(segs[-1] + 1) * nc] = cells.reshape(P.SYMBOLS_PER_FRAME, -1)
            self.frame = ofdm.assemble(cfg, self.geometry, data, 0)
            self.at = 0
        self.at += 1
        return self.frame[self.at - 1]


def pilot_model(cfg, small):
    """The bit-true zk_pilot with the configuration's tables and the reset hysteresis."""
    table = apb.all_tables(cfg)
    tables = bt_pilot.Tables()
    for index, data in table["TABLE_PILOT_POS"]:
        tables.write(bt_pilot.TABLE_PILOT_POS, index, data)
    for index, data in table["TABLE_PILOT_REF"]:
        tables.write(bt_pilot.TABLE_PILOT_REF, index, data)
    return bt_pilot.Pilot(tables, bt_pilot.SMALL_LOG2_MIN if small else bt_pilot.LARGE_LOG2_MIN,
                          hyst_offset=LOCK_HYSTERESIS_RESET, hyst_sp=LOCK_HYSTERESIS_RESET)


def run_pool(jobs, out, calls):
    """Run (function, arguments) pairs on a process pool, each result also appended to
    runs.jsonl as it comes."""
    results = []
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(function, *arguments) for function, arguments in calls]
        for future in futures:
            results.append(future.result())
            with (out / "runs.jsonl").open("a") as f:
                f.write(json.dumps(results[-1]) + "\n")
    return results


def run_one(name, guard, cn_db, acquisitions, hold_symbols, seed):
    build, mode = BUILDS[name]
    small = build == "small"
    cfg = config(build, mode)
    rng = np.random.default_rng(seed)
    source = Source(cfg, rng)
    S = P.seg_carriers(mode)
    K = P.total_carriers(mode)
    size = 1 << (bt_fft.SMALL_LOG2 if small else bt_fft.LARGE_LOG2)[mode]
    g_over_n = float(P.GI_FRACTION[GUARDS[guard]])
    # received frequencies that reach the FFT, the whole band or the tuner's 1/8-rate band
    received = np.arange(-size // 2, size // 2)

    pilot = pilot_model(cfg, small)
    c0 = 6 * S - PRUNE_MARGIN if small else 0

    # noise per bin from the C/N over the occupied band, and the 12-bit scale of the
    # signal (large) or of signal and noise (small, as the decimated stream is set)
    carrier_power = float(np.mean(np.abs(source.next()) ** 2))
    sigma = math.sqrt(carrier_power / 10 ** (cn_db / 10))
    reference = (min(K, size) * carrier_power + (size * sigma ** 2 if small else 0)) / size ** 2

    def step_symbol(state):
        """One symbol through the FFT and zk_pilot, and the residual offset it had."""
        x = source.next()
        residual = state["offset"] - state["applied"]
        sent = received - state["offset"] + 13 * S // 2
        inside = (sent >= 0) & (sent < K)
        spectrum = (rng.normal(size=size) + 1j * rng.normal(size=size)) * (sigma / math.sqrt(2))
        spectrum[inside] += x[sent[inside]] * np.exp(1j * state["phase"])
        # the NCO moves the sampled band cyclically
        spectrum = np.roll(spectrum, size // 2 - state["applied"])
        state["phase"] += state["step"] + 2 * math.pi * residual * g_over_n
        i, q, _ = files.quantize(np.fft.ifft(spectrum), reference_power=reference)
        _, re, im, exponent = bt_fft.symbol(i, q, mode, small=small, margin=PRUNE_MARGIN)
        result = pilot.symbol(mode, c0, np.stack([re, im], axis=1), 0, False, exponent)
        decided = result["valid"] and pilot.group == 0
        for kind, value in result["events"]:
            if kind == "offset":
                state["pending"].append((state["symbol"] + 2, value))
        state["symbol"] += 1

        # zk_sync adds a report two symbols after it, and its integrator saturates at
        # half the sample rate
        for at, value in state["pending"]:
            if at == state["symbol"]:
                state["applied"] = min(max(state["applied"] + value, -size // 2), size // 2 - 1)
        state["pending"] = [(at, v) for at, v in state["pending"] if at > state["symbol"]]
        return decided, result["d_star"], residual

    def fresh(offset):
        pilot.gi_loss()
        return dict(offset=offset, applied=0, phase=rng.uniform(0, 2 * math.pi),
                    step=rng.uniform(-DRIFT, DRIFT), pending=[], symbol=0)

    first_wrong = [0] * 65
    wrong_locks = []
    unlocked = 0
    decisions = 0
    wrong_decisions = 0
    lock_symbols = []
    for trial in range(acquisitions):
        offset = trial % 65 - 32
        state = fresh(offset)
        first = None
        while state["symbol"] < ACQUIRE_LIMIT:
            decided, d_star, residual = step_symbol(state)
            if decided:
                decisions += 1
                wrong_decisions += d_star != residual
                if first is None:
                    first = d_star
                    first_wrong[offset + 32] += first != offset
            if pilot.offset_lock:
                lock_symbols.append(state["symbol"])
                if state["applied"] != offset:
                    wrong_locks.append(dict(offset=offset, first=first,
                                            residual=offset - state["applied"]))
                break
        else:
            unlocked += 1

    # a long run from offset 0, counted from its first offset lock
    state = fresh(0)
    hold = dict(symbols=0, decisions=0, wrong=0, losses=0, unlocked=0, off=0)
    locked = None
    while state["symbol"] < hold_symbols:
        decided, d_star, residual = step_symbol(state)
        if locked is None and not pilot.offset_lock:
            continue
        hold["symbols"] += 1
        hold["off"] += residual != 0
        hold["unlocked"] += not pilot.offset_lock
        hold["losses"] += bool(locked) and not pilot.offset_lock
        if decided:
            hold["decisions"] += 1
            hold["wrong"] += d_star != residual
        locked = pilot.offset_lock
    return dict(config=name, guard=guard, cn_db=cn_db, seed=seed, acquisitions=acquisitions,
                first_wrong=sum(first_wrong), first_wrong_by_offset=first_wrong,
                decisions=decisions, wrong_decisions=wrong_decisions, wrong_locks=wrong_locks,
                unlocked=unlocked, lock_symbols=lock_symbols, hold=hold)


def held(run):
    return not run["wrong_locks"] and run["hold"]["losses"] == 0 and run["hold"]["symbols"] > 0


def summary(run):
    hold = run["hold"]
    lock = f"{np.mean(run['lock_symbols']):.1f}" if run["lock_symbols"] else "none"
    return (f"{run['config']} GI {run['guard']} C/N {run['cn_db']} dB: first decision wrong "
            f"{run['first_wrong']} of {run['acquisitions']}, locked on a wrong offset "
            f"{len(run['wrong_locks'])}, no lock in {ACQUIRE_LIMIT} symbols {run['unlocked']}, "
            f"mean symbols to lock {lock}, decisions wrong {run['wrong_decisions']} of "
            f"{run['decisions']}; held run {hold['symbols']} symbols, decisions wrong "
            f"{hold['wrong']} of {hold['decisions']}, lock losses {hold['losses']}, "
            f"{'holds' if held(run) else 'FAIL'}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/offset_search")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--config", action="append", choices=sorted(BUILDS))
    parser.add_argument("--cn", type=float, action="append")
    parser.add_argument("--acquisitions", type=int, default=65 * 20)
    parser.add_argument("--hold", type=int, default=40 * P.SYMBOLS_PER_FRAME)
    parser.add_argument("--seed", type=int, default=810000)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    runs = [(name, guard, cn) for name in (args.config or list(BUILDS)) for guard in GUARDS
            for cn in (args.cn or CN_DB)]
    start = time.time()
    # a run keeps the seed of its place in the whole default set when it is run alone
    every = [(name, guard, cn) for name in BUILDS for guard in GUARDS for cn in CN_DB]
    every += [run for run in runs if run not in every]
    results = run_pool(args.jobs, out, [(run_one, (*run, args.acquisitions, args.hold,
                                                   args.seed + 1000 * every.index(run)))
                                        for run in runs])

    text = [f"{args.acquisitions} acquisitions per run with offsets -32 to +32 in turn, then "
            f"{args.hold} symbols from offset 0, {time.time() - start:.0f} s"]
    text += [summary(r) for r in results]
    (out / "offset_search.txt").write_text("\n".join(text) + "\n")
    print("\n".join(text))
    sys.exit(0 if all(held(r) for r in results) else 1)


if __name__ == "__main__":
    main()
