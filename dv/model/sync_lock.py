#!/usr/bin/env python3
"""GI lock of the bit-true zk_sync model over a long AWGN run at low C/N.

The transmitter sends 13 segments of QPSK 1/2 in chunks of one frame, each
with its own seed, and the chunks are joined at symbol boundaries. The 12-bit
samples go through the bit-true correlator, power average and lock monitor
of zk_sync with the reset values. The loops stay open as in the bit-true
chain, so the recovered stream is the input delayed by the resampler's two
samples. Neither frame nor SP lock is given to the monitor, so every loss
takes the lower limit.
"""

import argparse
import concurrent.futures
import json
import os
import pathlib
import sys

os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from zkmodel.bittrue import chain  # noqa: E402
from zkmodel.bittrue import sync as bt_sync  # noqa: E402

# 1 dB below the double-precision QPSK 1/2 crossing of make ber (4.77 dB)
CN_DB = 3.77
LOCK_HYSTERESIS_RESET = 4
CHUNK_SYMBOLS = 204
# symbols that the search is given to find the lock
ACQUIRE_SYMBOLS = 40
# periods evaluated per slice of the stream
SLICE_PERIODS = 256

CONFIGS = {
    "m1_gi4": (1, 0), "m1_gi8": (1, 1), "m1_gi16": (1, 2), "m1_gi32": (1, 3),
    "m3_gi32": (3, 3),
}


def samples(mode, gi, cn_db, symbols, seed):
    """12-bit I and Q of at least `symbols` symbols, as int16."""
    length = bt_sync.sizes(mode - 1, gi)[2]
    chunks = -(-symbols // CHUNK_SYMBOLS)
    i = np.zeros(chunks * CHUNK_SYMBOLS * length, np.int16)
    q = np.zeros_like(i)
    for k in range(chunks):
        spec = {"mode": mode, "gi": gi, "seed": seed + k, "first_symbol": 0,
                "symbols": CHUNK_SYMBOLS,
                "layers": [{"modulation": "qpsk", "rate": "1/2", "interleave": 0,
                            "segments": 13}],
                "channel": {"cn_db": cn_db}, "name": "sync_lock"}
        _, _, _, _, ci, cq = chain.case_samples(spec)
        at = k * CHUNK_SYMBOLS * length
        i[at:at + ci.size] = ci
        q[at:at + cq.size] = cq
    return i, q


def run_one(name, cn_db, symbols, seed):
    mode, gi = CONFIGS[name]
    size, guard, length, _, g = bt_sync.sizes(mode - 1, gi)
    in_i, in_q = samples(mode, gi, cn_db, symbols + ACQUIRE_SYMBOLS, seed)

    # the resampler's delay of two at ratio 0, and the correlator's 8-bit samples
    rec_i = np.concatenate((np.zeros(2, np.int16), in_i[:-2]))
    rec_q = np.concatenate((np.zeros(2, np.int16), in_q[:-2]))
    q_i = np.zeros_like(rec_i)
    q_q = np.zeros_like(rec_q)
    for k in range(0, rec_i.size, 1 << 20):
        q_i[k:k + (1 << 20)] = bt_sync.quantize(rec_i[k:k + (1 << 20)])
        q_q[k:k + (1 << 20)] = bt_sync.quantize(rec_q[k:k + (1 << 20)])
    energy = np.concatenate([bt_sync.block_energy(q_i[k:k + (1 << 20)].astype(np.int64),
                                                  q_q[k:k + (1 << 20)].astype(np.int64))
                             for k in range(0, q_i.size, 1 << 20)])
    average, _, _ = bt_sync.energy_average(energy, bt_sync.IMPULSE_THRESHOLD_RESET)

    # acquisition by the model's own search, with mode and GI forced as in the chain
    sync = bt_sync.Sync(force_mode=mode - 1, force_gi=gi, lock_hysteresis=LOCK_HYSTERESIS_RESET)
    head = sync.delay_line + ACQUIRE_SYMBOLS * length
    probe = sync.run(in_i[:head].astype(np.int64), in_q[:head].astype(np.int64))
    if not probe.locks:
        return dict(config=name, cn_db=cn_db, seed=seed, locked=False)
    if not (np.array_equal(probe.i, rec_i[:head]) and np.array_equal(probe.q, rec_q[:head])):
        raise RuntimeError("the model's datapath at zero words is not a delay of two")
    lock = probe.locks[0]
    monitor = bt_sync.LockMonitor(guard, length, LOCK_HYSTERESIS_RESET, lock["pk"])
    edge = (lock["pk"], lock["peak"])
    first = lock["sample"]
    periods = (q_i.size - first) // length
    periods = min(periods, symbols)

    failed = 0
    worst = 0
    losses = []
    done = 0
    while done < periods:
        count = min(SLICE_PERIODS, periods - done)
        lo = first + done * length
        hi = lo + count * length
        # products from G samples before the slice, for the moving sum
        s = np.arange(lo - guard, hi)
        a_i, a_q = q_i[s].astype(np.int64), q_q[s].astype(np.int64)
        e_i, e_q = q_i[s - size].astype(np.int64), q_q[s - size].astype(np.int64)
        p_re = bt_sync.sat(a_i * e_i + a_q * e_q, 16)
        p_im = bt_sync.sat(a_q * e_i - a_i * e_q, 16)
        pre_re = np.concatenate(([0], np.cumsum(p_re)))
        pre_im = np.concatenate(([0], np.cumsum(p_im)))
        c_re = bt_sync.wrap(pre_re[guard + 1:] - pre_re[1:-guard], 28)
        c_im = bt_sync.wrap(pre_im[guard + 1:] - pre_im[1:-guard], 28)
        m = bt_sync.magnitude(c_re, c_im).reshape(count, length)
        for k in range(count):
            last = lo + (k + 1) * length - 1
            ended = (last - (bt_sync.BLOCK - 1) + bt_sync.BLOCK - 1) // bt_sync.BLOCK
            thr = (bt_sync.GI_THRESHOLD_RESET * int(average[ended - 1])) >> (14 - g)
            pk, passed, _, peak = bt_sync.period_result(m[k], thr, guard, length, edge)
            edge = (pk, peak)
            good, lost = monitor.block(pk, passed)
            failed += not good
            worst = max(worst, monitor.score)
            if lost:
                losses.append(done + k)
                break
        if losses:
            break
        done += count
    return dict(config=name, cn_db=cn_db, seed=seed, locked=True, lock_sample=first,
                symbols=done if not losses else losses[0] + 1, failed_blocks=failed,
                highest_score=worst, limit=bt_sync.SCORE_LIMIT * LOCK_HYSTERESIS_RESET,
                losses=losses)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/sync_lock")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--config", action="append", choices=sorted(CONFIGS))
    parser.add_argument("--cn", type=float, default=CN_DB)
    parser.add_argument("--symbols", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=700000)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    names = args.config or list(CONFIGS)
    results = []
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, name, args.cn, args.symbols, args.seed + 1000 * k)
                   for k, name in enumerate(names)]
        for future in futures:
            results.append(future.result())
            with (out / "runs.jsonl").open("a") as f:
                f.write(json.dumps(results[-1]) + "\n")
            print(json.dumps(results[-1]), flush=True)
    ok = True
    lines = [f"C/N {args.cn} dB, {args.symbols} locked symbols asked per run"]
    for r in results:
        if not r["locked"]:
            lines.append(f"{r['config']}: no lock, FAIL")
            ok = False
            continue
        held = not r["losses"] and r["symbols"] >= args.symbols
        ok &= held
        lines.append(f"{r['config']}: {r['symbols']} symbols locked, {r['failed_blocks']} failed "
                     f"blocks, highest score {r['highest_score']} of {r['limit']}, "
                     f"losses {len(r['losses'])}, {'holds' if held else 'FAIL'}")
    (out / "sync_lock.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
