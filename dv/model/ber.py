#!/usr/bin/env python3
"""BER after Viterbi against C/N for the double-precision receiver and the
bit-true chain, and the C/N at which each crosses the target BER.

Every run is a case of 13 segments in mode 1, GI 1/8, AWGN, time interleaving
off. The double-precision receiver takes the channel output before the 12-bit
quantization, the bit-true chain takes the 12-bit samples of the same run, and
both are scored on the same transmitted bits. Results are kept per run in the
output folder, so a second call adds runs instead of repeating them.
"""

import argparse
import concurrent.futures
import hashlib
import json
import os
import pathlib
import sys
import tempfile

# one BLAS thread per worker, set before NumPy loads OpenBLAS, which reads it
# only then
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from zkmodel import coding, receiver, transmitter  # noqa: E402
from zkmodel import params as P  # noqa: E402
from zkmodel.bittrue import chain  # noqa: E402
from zkmodel.bittrue import chest as bt_chest  # noqa: E402
from zkmodel.bittrue import demap as bt_demap  # noqa: E402

TARGET = 2e-4
MARGIN_DB = 0.5
MIN_ERRORS = 500
FIRST_SYMBOL = 196
# symbols left out at both ends, where the channel estimate lacks pilots
EDGE_SYMBOLS = 12
# the chain's first frame boundary changes the epoch and its cells are not
# valid, so decoding starts one frame later
DECODE_SYMBOL = 408

CONFIGS = {
    "qpsk12": ("qpsk", "1/2"),
    "16qam34": ("16qam", "3/4"),
    "64qam78": ("64qam", "7/8"),
}

# C/N points in dB around the crossings of the double-precision receiver and
# of the bit-true chain, placed from a coarse scan
GRID = {
    "qpsk12": ((4.4, 4.6, 4.8, 5.0), (4.8, 5.0)),
    "16qam34": ((13.5, 13.75, 14.0, 14.25), (13.8,)),
    "64qam78": ((21.0, 21.5), (21.5,)),
}
# run lengths in symbols, from FIRST_SYMBOL
DOUBLE_SYMBOLS = 600
BITTRUE_SYMBOLS = 1400
# a point counts as a possible bracket within this factor of the target, and
# runs stop there at this many bits
BRACKET = 8.0
MAX_BITS = 8e6
# a bit-true run above this BER is listed as a failed decode
FAILED = 1e-2

# cells of this many symbols are kept for the range figures
RANGE_SYMBOLS = 24

MODEL_DIR = pathlib.Path(__file__).resolve().parent / "zkmodel"


class NoFile:
    """Stands in for the chain's boundary files."""

    def __init__(self, folder, name, header):
        pass

    def row(self, *values):
        pass

    def close(self):
        pass


class RangeCells:
    """Valid cells of zk_chest under the forced set (epoch 1), up to
    RANGE_SYMBOLS symbols, each with its I and Q also computed without the
    8-bit limit."""

    def __init__(self):
        self.cells = []
        self.raw = []

    def full(self):
        return len(self.cells) >= RANGE_SYMBOLS * 1248

    def equalize(self, *args):
        cell = EQUALIZE(*args)
        if not self.full():
            # the same rule with only the clamp of I and Q to +-127 lifted
            limit = bt_chest.clamp
            bt_chest.clamp = lambda value, low, high: \
                value if (low, high) == (-127, 127) else limit(value, low, high)
            try:
                self.raw.append(EQUALIZE(*args)[:2])
            finally:
                bt_chest.clamp = limit
        return cell

    def output(self, chest):
        if self.full():
            return OUTPUT(chest)
        self.raw = []
        cells = OUTPUT(chest)
        equalized = [c for c in cells if c.i is not None and c.csi is not None]
        if len(equalized) != len(self.raw):
            raise RuntimeError("zk_chest cells and equalizer calls do not pair up")
        for c, (raw_i, raw_q) in zip(equalized, self.raw):
            if c.valid and c.epoch == 1 and not self.full():
                self.cells.append((c.i, c.q, c.csi, raw_i, raw_q))
        return cells


EQUALIZE = bt_chest.equalize
OUTPUT = bt_chest.Chest.output


def fingerprint(*folders):
    digest = hashlib.sha1()
    for folder in folders:
        for path in sorted(folder.glob("*.py")):
            digest.update(path.name.encode() + path.read_bytes())
    return digest.hexdigest()[:12]


# results are tagged with the model sources that made them
DOUBLE_MODEL = fingerprint(MODEL_DIR)
BITTRUE_MODEL = fingerprint(MODEL_DIR, MODEL_DIR / "bittrue")


def modulation_code(modulation):
    return {"qpsk": bt_demap.MOD_QPSK, "16qam": bt_demap.MOD_16QAM,
            "64qam": bt_demap.MOD_64QAM}[modulation]


def ranges(cells, modulation):
    """Use of the cell and LLR ranges (DR-01): axis values at the 8-bit limit,
    cell RMS, CSI counts, LLR counts from -7 to 7 over every coded bit, and
    LLRs that the limit changed."""
    cells = np.asarray(cells, np.int64)
    if not cells.size:
        raise RuntimeError("no valid zk_chest cells under the forced set")
    axes = cells[:, :2]
    at_limit = int(np.count_nonzero(np.abs(axes) >= 127))
    if at_limit >= 10 and not np.any(np.abs(cells[:, 3:]) > 127):
        raise RuntimeError("the +-127 limit of zk_chest's cells could not be lifted")
    code = modulation_code(modulation)
    llrs = np.zeros(15, np.int64)
    changed = 0
    for i, q, csi, raw_i, raw_q in cells:
        kept = bt_demap.cell_llrs(int(i), int(q), int(csi), 1, code)
        unlimited = bt_demap.cell_llrs(int(raw_i), int(raw_q), int(csi), 1, code)
        changed += sum(a != b for a, b in zip(kept, unlimited))
        for value in kept:
            llrs[value + 7] += 1
    return dict(cells=int(cells.shape[0]), at_limit=at_limit,
                rms=float(np.sqrt(np.mean(axes.astype(float) ** 2))),
                csi=np.bincount(cells[:, 2], minlength=16).tolist(),
                llr=llrs.tolist(), clip_changed=int(changed))


def case(name, cn_db, seed, symbols):
    modulation, rate = CONFIGS[name]
    return {"mode": 1, "gi": 1, "seed": seed, "first_symbol": FIRST_SYMBOL, "symbols": symbols,
            "layers": [{"modulation": modulation, "rate": rate, "interleave": 0,
                        "segments": 13}],
            "channel": {"cn_db": cn_db}, "name": f"ber_{name}"}


def offset_of(decoded, sent, required=True):
    """Shift of a decoded bit stream in the sent one, by cross-correlation."""
    a = 1.0 - 2.0 * decoded
    b = 1.0 - 2.0 * sent
    size = 1 << int(np.ceil(np.log2(a.size + b.size)))
    corr = np.fft.irfft(np.fft.rfft(b, size) * np.conj(np.fft.rfft(a, size)), size)
    shift = int(np.argmax(corr[:b.size]))
    if corr[shift] < 0.3 * a.size:
        if required:
            raise RuntimeError("decoded stream not found in the sent stream")
        return None
    return shift


def double_precision_bits(spec, cfg, samples, estimator="paths"):
    rx = receiver.Receiver(cfg, estimator=estimator)
    symbols = spec["symbols"]
    y, _, z, power = rx.front_end(samples, symbols, 0, FIRST_SYMBOL)
    cells, weights = rx.data_cells(y, z, power, FIRST_SYMBOL)
    soft = rx.layer_soft_bits(0, cells, weights)
    sx, sy = coding.depuncture(soft, cfg.layers[0].rate)
    return coding.viterbi(sx, sy, overlap=receiver.VITERBI_OVERLAP).astype(np.uint8)


def run_one(name, cn_db, seed, symbols, bittrue):
    """Bit errors of the receivers over the same sent bits. The bit-true
    chain is left out of runs for the double-precision crossing."""
    spec = case(name, cn_db, seed, symbols)
    cfg, _, samples, _, _, _ = chain.case_samples(spec)
    tx = transmitter.Transmitter(cfg, seed=seed)
    first_frame, last_frame, frames = tx.frame_range(symbols, FIRST_SYMBOL)
    sent = np.unpackbits(tx.layer_bytes(0, frames, first_frame, last_frame))
    per_symbol = int(cfg.cells_per_symbol(0) * cfg.layers[0].bits()
                     * P.RATE_FRACTION[cfg.layers[0].rate])

    # double precision, edges left out; sinc8 is the unshifted filter
    dp = double_precision_bits(spec, cfg, samples)
    dp8 = double_precision_bits(spec, cfg, samples, "sinc8")
    dp_shift = offset_of(dp[EDGE_SYMBOLS * per_symbol:][:20000], sent) - EDGE_SYMBOLS * per_symbol
    lo = dp_shift + EDGE_SYMBOLS * per_symbol
    hi = dp_shift + dp.size - EDGE_SYMBOLS * per_symbol
    out = dict(config=name, cn_db=cn_db, seed=seed, symbols=symbols, bits=0, dp_errors=0,
               sinc8_errors=0, bt_bits=0, bt_errors=0, double_model=DOUBLE_MODEL)
    spans = [(lo, hi)]
    if bittrue:
        spans = bittrue_errors(out, spec, cfg, sent, first_frame, per_symbol, lo, hi)
    bits = sum(b - a for a, b in spans)
    if bits < per_symbol * 20:
        raise RuntimeError(f"{name} {cn_db} dB seed {seed}: common span of {bits} bits")
    out["bits"] = int(bits)
    for key, decoded in (("dp_errors", dp), ("sinc8_errors", dp8)):
        out[key] = int(sum(np.count_nonzero(decoded[a - dp_shift:b - dp_shift] != sent[a:b])
                           for a, b in spans))
    return out


def bittrue_errors(out, spec, cfg, sent, first_frame, per_symbol, dp_lo, dp_hi):
    """Errors of the bit-true chain over its spans shared with the
    double-precision receiver, one span per lock of zk_sync, which are
    returned."""

    # bit-true chain. The first decoded byte of the first lock carries the
    # frame tag of DECODE_SYMBOL, whose bits were sent two symbols (the bit
    # interleaver) before that frame's place in the sent stream.
    chain.Writer = NoFile
    kept = RangeCells()
    bt_chest.equalize = kept.equalize
    bt_chest.Chest.output = lambda chest: kept.output(chest)
    try:
        with tempfile.TemporaryDirectory() as folder:
            result = chain.run(spec, folder)
    finally:
        bt_chest.equalize = EQUALIZE
        bt_chest.Chest.output = OUTPUT
    frame_bits = cfg.tsp_per_frame(0) * P.RS_BYTES * 8
    spans = []
    bits = errors = 0
    for number, segment in enumerate(result["segments"]):
        if segment["decoded"][0] is None:
            continue
        data, tags, defined = segment["decoded"][0]
        if not tags[0].frame_start:
            raise RuntimeError(f"the bit-true stream of lock {number} does not start on a frame tag")
        # the first lock decodes from DECODE_SYMBOL, a later one whole frames after it
        if result["segments"][0]["first_frame"] is None:
            raise RuntimeError("the first lock of zk_sync decoded nothing")
        frames_later = segment["first_frame"] - result["segments"][0]["first_frame"]
        bt_shift = ((DECODE_SYMBOL // P.SYMBOLS_PER_FRAME + frames_later - first_frame)
                    * frame_bits - 2 * per_symbol)
        bt = np.unpackbits(np.asarray(data, np.uint8))
        bt_defined = np.repeat(np.asarray(defined, bool), 8)
        known = np.nonzero(bt_defined)[0]
        if known.size == 0:
            continue
        start = known[0] + 2 * per_symbol
        found = offset_of(bt[start:start + 20000], sent, required=False)
        if found is not None and found - start != bt_shift:
            raise RuntimeError(f"bit-true stream of lock {number} found at {found - start}, "
                               f"its tag says {bt_shift}")
        lo = max(dp_lo, bt_shift + start)
        hi = min(dp_hi, bt_shift + known[-1] - per_symbol)
        if hi <= lo:
            continue
        if not bt_defined[lo - bt_shift:hi - bt_shift].all():
            raise RuntimeError("undefined bit-true bits inside the scored span")
        spans.append((lo, hi))
        bits += hi - lo
        errors += np.count_nonzero(bt[lo - bt_shift:hi - bt_shift] != sent[lo:hi])
    out["bittrue_model"] = BITTRUE_MODEL
    out["bt_bits"] = int(bits)
    out["bt_errors"] = int(errors)
    out["ranges"] = ranges(kept.cells, cfg.layers[0].modulation)
    out["sync_losses"] = len(result["summary"]["sync_losses"])
    return spans


def load(path):
    if not path.exists():
        return []
    return [json.loads(line) for line in path.read_text().splitlines() if line.strip()]


RECEIVERS = {"double": ("bits", "dp_errors"), "sinc8": ("bits", "sinc8_errors"),
             "bittrue": ("bt_bits", "bt_errors")}


def current(run, receiver_name):
    """A result counts only if it was made with the model sources of its
    receiver as they are now."""
    if receiver_name == "bittrue":
        return run.get("bittrue_model") == BITTRUE_MODEL
    return run.get("double_model") == DOUBLE_MODEL


def totals(runs, name, receiver_name):
    """{C/N: [bits, errors]} of one receiver."""
    bits_key, errors_key = RECEIVERS[receiver_name]
    out = {}
    for r in runs:
        if r["config"] == name and r.get(bits_key, 0) and current(r, receiver_name):
            t = out.setdefault(r["cn_db"], [0, 0])
            t[0] += r[bits_key]
            t[1] += r[errors_key]
    return out


def crossing(points):
    """C/N where BER falls through the target, by log-linear interpolation
    between the last point above it and the first point below it, with the
    error counts of both."""
    points = sorted(points)
    for (c0, b0, e0), (c1, b1, e1) in zip(points, points[1:]):
        if b0 >= TARGET > b1:
            if b1 == 0:
                return None
            cn = c0 + (np.log(b0) - np.log(TARGET)) / (np.log(b0) - np.log(b1)) * (c1 - c0)
            return float(cn), (c0, e0), (c1, e1)
    return None


def receiver_crossing(runs, name, receiver_name):
    table = totals(runs, name, receiver_name)
    return crossing([(cn, e / b, e) for cn, (b, e) in table.items()])


def target_point(runs, name):
    """Double-precision crossing plus MARGIN_DB, rounded down to 0.1 dB, once
    both points of the crossing hold MIN_ERRORS."""
    found = receiver_crossing(runs, name, "double")
    if found is None or min(found[1][1], found[2][1]) < MIN_ERRORS:
        return None
    return float(np.floor((found[0] + MARGIN_DB) * 10 + 1e-6) / 10)


def needed(runs, name, receiver_name):
    """C/N points of a receiver that still want runs: every grid point once,
    then the two points around the crossing (or, before there is one, every
    point near the target BER) until each has MIN_ERRORS, up to MAX_BITS.
    The bit-true chain also runs at the target point."""
    table = totals(runs, name, receiver_name)
    found = crossing([(cn, e / b, e) for cn, (b, e) in table.items()])
    bracket = (found[1][0], found[2][0]) if found else None
    points = set(GRID[name][receiver_name != "double"])
    if receiver_name == "bittrue" and target_point(runs, name) is not None:
        points.add(target_point(runs, name))
    wanted = []
    for cn in sorted(points):
        bits, errors = table.get(cn, [0, 0])
        near = TARGET / BRACKET <= errors / bits <= TARGET * BRACKET if bits else False
        if not bits or (bits < MAX_BITS and errors < MIN_ERRORS
                        and (cn in bracket if bracket else near)):
            wanted.append(cn)
    return wanted


def range_lines(runs):
    """DR-01 figures of the bit-true chain at the target point. No allowance
    is specified for cells at the 8-bit limit or for LLRs at +-7, so these
    are figures, not a check."""
    lines = ["bit-true cell and LLR range at the target point",
             "configuration  C/N dB   cells  at +-127  cell RMS  CSI (most common)  "
             "CSI 15  LLR 0    LLR +-7  changed by the limit"]
    for name in CONFIGS:
        cn = target_point(runs, name)
        picked = [r["ranges"] for r in runs if r["config"] == name and r["cn_db"] == cn
                  and "ranges" in r and current(r, "bittrue")]
        if not picked:
            lines.append(f"{name:<14} not measured")
            continue
        cells = sum(r["cells"] for r in picked)
        at_limit = sum(r["at_limit"] for r in picked)
        rms = np.sqrt(sum(r["rms"] ** 2 * r["cells"] for r in picked) / cells)
        csi = np.sum([r["csi"] for r in picked], axis=0)
        llr = np.sum([r["llr"] for r in picked], axis=0)
        changed = sum(r["clip_changed"] for r in picked)
        lines.append(f"{name:<14} {cn:6.2f}  {cells:>7}  {at_limit / (2 * cells):8.2%}  "
                     f"{rms:8.1f}  {int(np.argmax(csi)):>2} ({csi.max() / cells:.0%})           "
                     f"{csi[15] / cells:6.1%}  {llr[7] / llr.sum():6.1%}  "
                     f"{(llr[0] + llr[14]) / llr.sum():6.1%}  {changed / llr.sum():6.2%}")
    return lines


def report(runs):
    lines = [f"double-precision model {DOUBLE_MODEL}, bit-true model {BITTRUE_MODEL}",
             "configuration  receiver        crossing C/N  bracket (C/N dB, errors)"]
    crossings = {}
    for name in CONFIGS:
        for key in RECEIVERS:
            table = totals(runs, name, key)
            found = crossing([(cn, e / b, e) for cn, (b, e) in table.items()])
            if found is None:
                lines.append(f"{name:<14} {key:<15} not bracketed")
            else:
                cn, low, high = found
                # the two points of the bracket must each hold MIN_ERRORS
                enough = min(low[1], high[1]) >= MIN_ERRORS
                crossings[(name, key)] = cn if enough else None
                lines.append(f"{name:<14} {key:<15} {cn:6.2f} dB     {low[0]} ({low[1]}), "
                             f"{high[0]} ({high[1]}){'' if enough else ', too few errors'}")
            for cn in sorted(table):
                bits, errors = table[cn]
                lines.append(f"    {cn:6.2f} dB  {bits:>10} bits  {errors:>7} errors  "
                             f"BER {errors / bits:.2e}")
    lines += range_lines(runs)
    # a loss of GI lock restarts the chain, so its run is listed with any failed decode
    for r in runs:
        if r.get("bt_bits") and current(r, "bittrue") and (
                r["bt_errors"] > FAILED * r["bt_bits"] or r.get("sync_losses", 1)):
            losses = r.get("sync_losses")
            lines.append(f"{r['config']} {r['cn_db']} dB seed {r['seed']}: bit-true BER "
                         f"{r['bt_errors'] / r['bt_bits']:.2e}, "
                         + ("zk_sync losses of lock not recorded" if losses is None
                            else f"zk_sync losses of lock {losses}"))
    for name in CONFIGS:
        cn = target_point(runs, name)
        bits, errors = totals(runs, name, "bittrue").get(cn, [0, 0])
        if cn is None:
            lines.append(f"{name}: no target point, the double-precision crossing is not measured")
        elif bits:
            lines.append(f"{name}: bit-true BER at the target point {cn} dB: {errors} errors in "
                         f"{bits} bits ({errors / bits:.2e}), "
                         f"{'below' if errors / bits < TARGET else 'above'} {TARGET}")
        else:
            lines.append(f"{name}: no bit-true run at the target point {cn} dB")
    verdict = True
    for name in CONFIGS:
        double, bittrue = crossings.get((name, "double")), crossings.get((name, "bittrue"))
        if double is None or bittrue is None:
            lines.append(f"{name}: crossing not measured, FAIL")
            verdict = False
            continue
        loss = bittrue - double
        ok = loss <= MARGIN_DB
        verdict &= ok
        lines.append(f"{name}: bit-true {bittrue:.2f} dB, double {double:.2f} dB, loss "
                     f"{loss:.2f} dB against {MARGIN_DB} dB, {'meets' if ok else 'FAILS'}")
    return lines, verdict


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/ber")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--config", action="append", choices=sorted(CONFIGS))
    parser.add_argument("--rounds", type=int, default=16,
                        help="passes over the points that still lack errors")
    parser.add_argument("--runs", choices=("all", "double", "bittrue"), default="all",
                        help="which crossings get runs")
    parser.add_argument("--bittrue-symbols", type=int, default=BITTRUE_SYMBOLS,
                        help="length of the bit-true runs")
    parser.add_argument("--seed-base", type=int, default=100000,
                        help="a different base for a second process on the same folder")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    store = out / "runs.jsonl"
    runs = load(store)
    names = args.config or list(CONFIGS)

    for _ in range(args.rounds):
        jobs = []
        for name in names:
            kinds = (("double", False, DOUBLE_SYMBOLS), ("bittrue", True, args.bittrue_symbols))
            for key, bittrue, symbols in kinds:
                if args.runs not in ("all", key):
                    continue
                for cn in needed(runs, name, key):
                    # every run of a point gets its own seed, so no transmission is scored twice
                    done = sum(1 for r in runs if r["config"] == name and r["cn_db"] == cn) \
                        + sum(1 for j in jobs if j[0] == name and j[1] == cn)
                    jobs.append((name, cn, args.seed_base + round(cn * 100) * 100 + done,
                                 symbols, bittrue))
        if not jobs:
            break
        with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
            for result in pool.map(run_one, *zip(*jobs)):
                runs.append(result)
                with store.open("a") as f:
                    f.write(json.dumps(result) + "\n")
                print(json.dumps(result), flush=True)

    lines, verdict = report(runs)
    (out / "ber.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    if not verdict:
        sys.exit(1)


if __name__ == "__main__":
    main()
