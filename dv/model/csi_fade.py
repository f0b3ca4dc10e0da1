#!/usr/bin/env python3
"""BER after Viterbi of the bit-true chain with zk_chest's averaged CSI
reference against the per-symbol reference it replaced, on the same
transmitted bits and noise.

The fade case is QPSK 1/2 on 13 segments in mode 1, GI 1/8, with time
interleaving I = 4 and a flat fade of 10 dB over eight symbols. The AWGN case
is that of ber.py, without time interleaving. The per-symbol rule is the
model's average with CSI_REF_SHIFT = 0, under which every qualifying symbol
replaces the reference.
"""

import argparse
import concurrent.futures
import json
import pathlib
import sys
import tempfile

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import ber  # noqa: E402
import make_case  # noqa: E402
from zkmodel import params as P  # noqa: E402
from zkmodel import transmitter  # noqa: E402
from zkmodel.bittrue import chain  # noqa: E402
from zkmodel.bittrue import chest as bt_chest  # noqa: E402

RULES = {"per-symbol": 0, "average": bt_chest.CSI_REF_SHIFT}
FADE_SYMBOL = 820
FADE_SYMBOLS = 8
FADE_DB = -10.0
# the fade's cells leave the deinterleaver up to 95 I + 28 = 408 symbols after they arrive,
# and errors are counted in spans of 50 symbols' bits to show where they fall
CASES = {
    "fade": dict(interleave=1, symbols=1060),
    "awgn": dict(interleave=0, symbols=ber.BITTRUE_SYMBOLS),
}


def spec_of(kind, cn_db, seed):
    spec = ber.case("qpsk12", cn_db, seed, CASES[kind]["symbols"])
    spec["layers"][0]["interleave"] = CASES[kind]["interleave"]
    spec["name"] = f"csi_{kind}"
    if kind == "fade":
        spec["channel"]["fade"] = {"symbol": FADE_SYMBOL, "symbols": FADE_SYMBOLS, "db": FADE_DB}
    return spec


def run_one(kind, rule, cn_db, seed):
    """Bit errors of the chain over every defined decoded bit past its first two symbols."""
    bt_chest.CSI_REF_SHIFT = RULES[rule]
    chain.Writer = ber.NoFile
    spec = spec_of(kind, cn_db, seed)
    cfg = make_case.make_config(spec, spec["mode"], spec["gi"])
    tx = transmitter.Transmitter(cfg, seed=seed)
    first_frame, last_frame, frames = tx.frame_range(spec["symbols"], ber.FIRST_SYMBOL)
    sent = np.unpackbits(tx.layer_bytes(0, frames, first_frame, last_frame))
    per_symbol = int(cfg.cells_per_symbol(0) * cfg.layers[0].bits()
                     * P.RATE_FRACTION[cfg.layers[0].rate])
    with tempfile.TemporaryDirectory() as folder:
        result = chain.run(spec, folder)
    # after a loss of lock only the first lock's bytes are scored, and the loss is reported
    data, _, defined = result["decoded"][0]
    decoded = np.unpackbits(np.asarray(data, np.uint8))
    known = np.nonzero(np.repeat(np.asarray(defined, bool), 8))[0]
    if known.size == 0:
        raise RuntimeError(f"{kind} {rule} seed {seed}: no defined bits")
    lo = known[0] + 2 * per_symbol
    hi = known[-1] - per_symbol
    shift = ber.offset_of(decoded[lo:lo + 20000], sent) - lo
    if not np.repeat(np.asarray(defined, bool), 8)[lo:hi].all():
        raise RuntimeError(f"{kind} {rule} seed {seed}: undefined bits inside the scored span")
    if hi + shift > sent.size:
        hi = sent.size - shift
    wrong = decoded[lo:hi] != sent[lo + shift:hi + shift]
    span = 50 * per_symbol
    spans = [int(np.count_nonzero(wrong[k:k + span])) for k in range(0, wrong.size, span)]
    return dict(kind=kind, rule=rule, cn_db=cn_db, seed=seed, bits=int(hi - lo),
                errors=int(np.count_nonzero(wrong)), spans=spans,
                sync_losses=len(result["summary"]["sync_losses"]), model=ber.BITTRUE_MODEL)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/csi_fade")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--cn", type=float, default=4.9, help="C/N in dB of both cases")
    parser.add_argument("--seeds", type=int, nargs="+", default=[1])
    parser.add_argument("--cases", nargs="+", default=list(CASES), choices=list(CASES))
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    work = [(kind, rule, args.cn, seed) for kind in args.cases for seed in args.seeds
            for rule in RULES]
    results = []
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, *item) for item in work]
        for done in concurrent.futures.as_completed(futures):
            results.append(done.result())
            with open(out / "runs.jsonl", "a") as f:
                f.write(json.dumps(results[-1]) + "\n")

    lines = [f"C/N {args.cn} dB, seeds {args.seeds}, flat fade of {-FADE_DB:g} dB on symbols "
             f"{FADE_SYMBOL} to {FADE_SYMBOL + FADE_SYMBOLS - 1} in the fade case"]
    for kind in args.cases:
        for rule in RULES:
            picked = [r for r in results if r["kind"] == kind and r["rule"] == rule]
            bits = sum(r["bits"] for r in picked)
            errors = sum(r["errors"] for r in picked)
            losses = sum(r["sync_losses"] for r in picked)
            lines.append(f"{kind:5s} {rule:10s} {errors:7d} errors in {bits:9d} bits, "
                         f"BER {errors / bits:.3e}, sync losses {losses}")
            for r in picked:
                lines.append(f"      seed {r['seed']}, errors per 50 symbols: {r['spans']}")
    text = "\n".join(lines) + "\n"
    (out / "csi_fade.txt").write_text(text)
    print(text, end="")


if __name__ == "__main__":
    main()
