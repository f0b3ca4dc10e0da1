#!/usr/bin/env python3
import argparse
import json
import math
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from zkmodel.bittrue import vit  # noqa: E402

# puncture patterns of the inner code (X row, Y row), one column per step
PUNCTURE = {
    "1/2": ("1", "1"),
    "2/3": ("10", "11"),
    "3/4": ("101", "110"),
    "5/6": ("10101", "11010"),
    "7/8": ("1000101", "1111010"),
}
RATE = {"1/2": 0.5, "2/3": 2 / 3, "3/4": 0.75, "5/6": 5 / 6, "7/8": 7 / 8}

# moderate-SNR points (Eb/N0, dB) and the implementation-loss budget
BER_POINTS = {"1/2": 2.5, "3/4": 3.75, "7/8": 4.75}
LOSS_BUDGET_DB = 0.5
BER_BLOCKS = 200
BER_STREAMS = 20

failures = []


def check(condition, message):
    if not condition:
        failures.append(message)
        print(f"FAIL {message}")
    return condition


# encoder written from the tap lists of the two generators
X_TAPS = (0, 1, 2, 3, 6)
Y_TAPS = (0, 2, 3, 5, 6)


def encode(bits):
    bits = np.asarray(bits, dtype=np.int64)
    padded = np.concatenate([np.zeros(6, np.int64), bits])
    n = bits.size
    x = np.zeros(n, np.int64)
    y = np.zeros(n, np.int64)
    for d in X_TAPS:
        x ^= padded[6 - d:6 - d + n]
    for d in Y_TAPS:
        y ^= padded[6 - d:6 - d + n]
    return x, y


def puncture_masks(rate, n):
    row_x, row_y = PUNCTURE[rate]
    period = len(row_x)
    keep_x = np.array([int(c) for c in row_x] * (n // period + 1))[:n].astype(bool)
    keep_y = np.array([int(c) for c in row_y] * (n // period + 1))[:n].astype(bool)
    return keep_x, keep_y


def channel(rng, x, y, rate, ebn0_db):
    """BPSK over AWGN on the transmitted bits; punctured bits come back as 0."""
    keep_x, keep_y = puncture_masks(rate, x.size)
    esn0 = 10 ** (ebn0_db / 10) * RATE[rate]
    sigma = math.sqrt(1 / (2 * esn0))
    rx = (1.0 - 2.0 * x) + rng.normal(0, sigma, x.size)
    ry = (1.0 - 2.0 * y) + rng.normal(0, sigma, y.size)
    rx[~keep_x] = 0.0
    ry[~keep_y] = 0.0
    return rx, ry, sigma


def quantize(r, sigma):
    # step of half a noise sigma, 0 kept for erasures
    return np.clip(np.round(r / (0.5 * sigma)), -7, 7).astype(np.int64)


def float_viterbi(rx, ry):
    """Plain maximum-likelihood Viterbi over whole streams from state 0.

    rx and ry have shape (streams, steps); the streams are independent.
    """
    rx = np.atleast_2d(rx)
    ry = np.atleast_2d(ry)
    streams, n = rx.shape
    state = np.arange(64)
    bit = state >> 5
    pred0 = (state & 31) << 1
    pred1 = pred0 | 1
    sign = {}
    for name, pred in (("0", pred0), ("1", pred1)):
        register = (bit << 6) | pred
        xs = np.zeros(64, np.int64)
        ys = np.zeros(64, np.int64)
        for d in X_TAPS:
            xs ^= (register >> (6 - d)) & 1
        for d in Y_TAPS:
            ys ^= (register >> (6 - d)) & 1
        sign[name] = (1.0 - 2.0 * xs, 1.0 - 2.0 * ys)
    metric = np.full((streams, 64), -1e300)
    metric[:, 0] = 0.0
    choice = np.zeros((n, streams, 64), np.uint8)
    for t in range(n):
        mx = rx[:, t, None]
        my = ry[:, t, None]
        a = metric[:, pred0] + sign["0"][0] * mx + sign["0"][1] * my
        b = metric[:, pred1] + sign["1"][0] * mx + sign["1"][1] * my
        take = b > a
        choice[t] = take
        metric = np.where(take, b, a)
        metric -= metric.max(axis=1, keepdims=True)
    s = np.argmax(metric, axis=1)
    rows = np.arange(streams)
    out = np.zeros((streams, n), np.uint8)
    for t in range(n - 1, -1, -1):
        out[:, t] = s >> 5
        s = ((s & 31) << 1) | choice[t, rows, s]
    return out


def reference_block(g1, g2, first, last_decoded, last_tail):
    """Scalar reading of doc/vit.rst with unbounded integer metrics.

    Runs steps first..last_tail from zero metrics and returns the bits of
    steps last_decoded-1023..last_decoded.
    """
    metric = [0] * 64
    decisions = {}
    for t in range(first, last_tail + 1):
        new = [0] * 64
        word = [0] * 64
        for target in range(64):
            b = target >> 5
            cand = []
            for p in ((2 * target) % 64, (2 * target) % 64 + 1):
                r = 64 * b + p
                ox = bin(r & 0o171).count("1") & 1
                oy = bin(r & 0o133).count("1") & 1
                bm = (max(0, -g1[t]) if ox == 0 else max(0, g1[t])) + (max(0, -g2[t]) if oy == 0 else max(0, g2[t]))
                cand.append(metric[p] + bm)
            word[target] = 1 if cand[1] < cand[0] else 0
            new[target] = cand[word[target]]
        metric = new
        decisions[t] = word
    best = min(metric)
    s = metric.index(best)
    bits = {}
    for t in range(last_tail, last_decoded - 1023 - 1, -1):
        bits[t] = s >> 5
        s = (2 * s) % 64 + decisions[t][s]
    return [bits[t] for t in range(last_decoded - 1023, last_decoded + 1)]


def reference_decode(g1, g2, blocks):
    g1 = [int(v) for v in g1]
    g2 = [int(v) for v in g2]
    out = []
    for n in blocks:
        first = 0 if n == 0 else 1024 * n - 64
        out.extend(reference_block(g1, g2, first, 1024 * n + 1023, 1024 * n + 1087))
    return np.array(out, dtype=np.uint8)


def test_error_free(rng, report):
    rows = []
    blocks = 24
    for rate in PUNCTURE:
        bits = rng.integers(0, 2, 1024 * blocks + 64)
        x, y = encode(bits)
        keep_x, keep_y = puncture_masks(rate, x.size)

        # noiseless, full-confidence and weak LLRs
        for magnitude in (7, 1):
            g1 = np.where(x == 0, magnitude, -magnitude) * keep_x
            g2 = np.where(y == 0, magnitude, -magnitude) * keep_y
            out = vit.decode_steps(g1, g2)
            errors = int(np.count_nonzero(out != bits[:out.size]))
            check(out.size == 1024 * blocks and errors == 0,
                  f"rate {rate}, noiseless |LLR| {magnitude}: {errors} errors in {out.size} bits")

        # high SNR with noise
        ebn0 = 8.0
        rx, ry, sigma = channel(rng, x, y, rate, ebn0)
        out = vit.decode_steps(quantize(rx, sigma), quantize(ry, sigma))
        errors = int(np.count_nonzero(out != bits[:out.size]))
        erased = int(np.count_nonzero(~keep_x) + np.count_nonzero(~keep_y))
        rows.append({"rate": rate, "ebn0_db": ebn0, "bits": int(out.size), "errors": errors, "erased": erased})
        print(f"rate {rate} Eb/N0 {ebn0} dB: {errors} errors in {out.size} bits, {erased} erasures")
        check(errors == 0, f"rate {rate} at {ebn0} dB: {errors} errors")
    report["error_free"] = rows


def test_bit_exact(rng, report):
    # independent scalar reading against the vectorized model, blocks 0 to 2
    cases = []
    steps = 3 * 1024 + 64
    bits = rng.integers(0, 2, steps)
    x, y = encode(bits)
    rx, ry, sigma = channel(rng, x, y, "3/4", 2.0)
    cases.append(("3/4 at 2 dB", quantize(rx, sigma), quantize(ry, sigma)))
    cases.append(("random LLRs", rng.integers(-7, 8, steps), rng.integers(-7, 8, steps)))
    erased = rng.integers(-7, 8, (2, steps))
    erased[:, 500:1300] = 0
    erased[:, 2000:2010] = 0
    cases.append(("erasure runs", erased[0], erased[1]))
    extreme = np.where(rng.integers(0, 2, (2, steps)) == 1, 7, -7)
    cases.append(("extreme LLRs", extreme[0], extreme[1]))
    for name, g1, g2 in cases:
        model = vit.decode_steps(g1, g2)
        reference = reference_decode(g1, g2, range(3))
        same = model.size == reference.size and np.array_equal(model, reference)
        check(same, f"model equals scalar reading of the spec ({name})")
        print(f"bit-exact against scalar reading, {name}: {'yes' if same else 'NO'}")
    report["bit_exact_cases"] = [c[0] for c in cases]


def test_ber(rng, report):
    # independent streams decoded side by side to keep the float decoder fast
    rows = []
    for rate, ebn0 in BER_POINTS.items():
        streams = BER_STREAMS
        n = 1024 * (BER_BLOCKS // streams) + 64
        bits = rng.integers(0, 2, (streams, n))
        coded = [encode(b) for b in bits]
        x = np.array([c[0] for c in coded])
        y = np.array([c[1] for c in coded])
        received = [channel(rng, x[k], y[k], rate, ebn0) for k in range(streams)]
        rx = np.array([r[0] for r in received])
        ry = np.array([r[1] for r in received])
        sigma = received[0][2]
        qx = quantize(rx, sigma)
        qy = quantize(ry, sigma)
        model = np.array(vit.decode_many([(qx[k], qy[k]) for k in range(streams)]))
        count = model.shape[1]
        total = model.size

        def ber(decoded):
            return np.count_nonzero(decoded[:, :count] != bits[:, :count]) / total

        ber_model = ber(model)
        ber_float = ber(float_viterbi(rx, ry))
        ber_float_q = ber(float_viterbi(qx.astype(float), qy.astype(float)))

        # the float decoder 0.5 dB lower, on its own noise draw
        low = [channel(rng, x[k], y[k], rate, ebn0 - LOSS_BUDGET_DB) for k in range(streams)]
        ber_float_low = ber(float_viterbi(np.array([r[0] for r in low]), np.array([r[1] for r in low])))
        row = {"rate": rate, "ebn0_db": ebn0, "bits": total, "ber_bittrue": ber_model,
               "ber_float_ml": ber_float, "ber_float_ml_same_4bit_llrs": ber_float_q,
               f"ber_float_ml_at_minus_{LOSS_BUDGET_DB}_db": ber_float_low}
        rows.append(row)
        print(f"rate {rate} Eb/N0 {ebn0} dB, {total} bits: bit-true {ber_model:.2e}, float ML {ber_float:.2e}, "
              f"float ML on the 4-bit LLRs {ber_float_q:.2e}, float ML at {ebn0 - LOSS_BUDGET_DB} dB "
              f"{ber_float_low:.2e}")
        check(ber_model > 0 and ber_float > 0, f"rate {rate}: the operating point must produce errors")
        check(ber_model <= ber_float_low,
              f"rate {rate}: bit-true BER {ber_model:.2e} above float ML 0.5 dB lower ({ber_float_low:.2e})")
    report["ber"] = rows


def test_blocks(rng):
    bits = rng.integers(0, 2, 5000)
    x, y = encode(bits)
    g1 = np.where(x == 0, 5, -5)
    g2 = np.where(y == 0, 5, -5)
    for steps, want in ((1087, 0), (1088, 1024), (2111, 1024), (2112, 2048), (3136, 3072)):
        out = vit.decode_steps(g1[:steps], g2[:steps])
        check(out.size == want, f"{steps} steps give {out.size} decoded bits, expected {want}")

    # a block decodes the same whatever follows its tail
    a = vit.decode_steps(g1[:2112], g2[:2112])
    b = vit.decode_steps(g1[:3136], g2[:3136])
    check(np.array_equal(a, b[:2048]), "a block depends on its own 1,152 steps only")

    # block 1 of a stream equals a stream whose first 960 steps are replaced
    g1b = g1[:2112].copy()
    g2b = g2[:2112].copy()
    g1b[:960] = rng.integers(-7, 8, 960)
    g2b[:960] = rng.integers(-7, 8, 960)
    c = vit.decode_steps(g1b, g2b)
    check(np.array_equal(c[1024:], a[1024:]), "block 1 sees nothing before its warm-up")

    # bytes leave earliest bit first
    out_bits = np.zeros(1024, np.uint8)
    out_bits[0] = 1
    out_bits[15] = 1
    packed = vit.pack_bytes(out_bits)
    check(packed[0] == 0x80 and packed[1] == 0x01 and packed.size == 128, "byte order, step 8k in bit 7")


def test_contexts(rng):
    layers = 3
    streams = []
    for layer in range(layers):
        n = 1024 * (2 + layer) + 64 + int(rng.integers(0, 900))
        bits = rng.integers(0, 2, n)
        x, y = encode(bits)
        streams.append((bits, np.where(x == 0, 6, -6), np.where(y == 0, 6, -6)))

    # interleave the layers at random, with invalid steps between
    model = vit.VitModel(layers)
    position = [0] * layers
    frame_at = {0: (1000, 9), 1: (17, 3), 2: (2500, 12)}
    first_epoch = {0: 8, 1: 2, 2: 11}
    while any(position[k] < streams[k][0].size for k in range(layers)):
        layer = int(rng.integers(0, layers))
        if position[layer] >= streams[layer][0].size:
            continue
        if rng.random() < 0.05:
            model.step(layer, int(rng.integers(-7, 8)), int(rng.integers(-7, 8)), True, 15, valid=False)
            continue
        t = position[layer]
        frame, epoch = (True, frame_at[layer][1]) if t == frame_at[layer][0] else (False, first_epoch[layer])
        model.step(layer, streams[layer][1][t], streams[layer][2][t], frame, epoch)
        position[layer] += 1
    result = model.result()
    for layer in range(layers):
        entry = result[layer][0]
        bits = streams[layer][0]
        want = vit.pack_bytes(bits[:entry["bytes"].size * 8])
        check(entry["bytes"].size == 128 * ((bits.size - 64) // 1024), f"layer {layer} byte count")
        check(np.array_equal(entry["bytes"], want), f"layer {layer} decoded alone despite interleaving")
        frame_byte = frame_at[layer][0] // 8
        ok = all(tag.frame_start == (k == frame_byte) and tag.layer == layer and tag.valid
                 and tag.epoch == (frame_at[layer][1] if k >= frame_byte else first_epoch[layer])
                 for k, tag in enumerate(entry["tags"]))
        check(ok, f"layer {layer} frame start and epoch tags")

    # one-call form for a single layer, with invalid steps inserted
    bits, g1, g2 = streams[1]
    insert = rng.random(bits.size) < 0.1
    count = bits.size + int(insert.sum())
    valid = np.ones(count, bool)
    valid[np.flatnonzero(insert) + np.arange(int(insert.sum()))] = False
    all1 = rng.integers(-7, 8, count)
    all2 = rng.integers(-7, 8, count)
    all1[valid] = g1
    all2[valid] = g2
    frame = np.zeros(count, bool)
    frame[np.flatnonzero(valid)[17]] = True
    data, tags = vit.decode_layer(all1, all2, frame, np.where(frame, 4, 1), valid, layer=1)
    want = vit.pack_bytes(bits[:1024 * ((bits.size - 64) // 1024)])
    check(np.array_equal(data, want), "decode_layer drops invalid steps")
    check(tags[2].frame_start and tags[2].epoch == 4 and tags[1].epoch == 1 and tags[0].layer == 1,
          "decode_layer frame start on byte 2")

    # observed stream in whole blocks passes, faults are caught
    observed = []
    cursor = [0] * layers
    order = [0, 1, 2, 2, 1, 0, 2, 1, 2]
    for layer in order:
        entry = result[layer][0]
        for k in range(cursor[layer], min(cursor[layer] + 128, entry["bytes"].size)):
            observed.append((int(entry["bytes"][k]), entry["tags"][k]))
        cursor[layer] += 128
    check(vit.check_output(result, observed) == [], "block-interleaved output accepted")
    bad = list(observed)
    bad[5] = (bad[5][0] ^ 1, bad[5][1])
    check(len(vit.check_output(result, bad)) > 0, "a flipped byte is caught")
    swapped = observed[:130] + observed[256:300] + observed[130:256] + observed[300:]
    check(len(vit.check_output(result, swapped)) > 0, "a mid-block layer change is caught")
    check(len(vit.check_output(result, observed[:-1])) > 0, "a missing byte is caught")

    # restart: the old context may stop anywhere, the new one starts at step 0
    model = vit.VitModel(1)
    bits, g1, g2 = streams[2]
    for t in range(1500):
        model.step(0, g1[t], g2[t])
    model.restart(0)
    for t in range(1500, bits.size):
        model.step(0, g1[t], g2[t])
    result = model.result()[0]
    check(len(result) == 2 and result[0]["restarted"] and not result[1]["restarted"], "restart splits contexts")
    check(result[0]["bytes"].size == 128, "first context holds its one complete block")
    fresh = vit.decode_steps(g1[1500:], g2[1500:])
    check(np.array_equal(result[1]["bytes"], vit.pack_bytes(fresh)), "after a restart steps count from 0")
    observed = [(int(result[0]["bytes"][k]), result[0]["tags"][k]) for k in range(40)] + [("restart", 0)]
    observed += [(int(b), t) for b, t in zip(result[1]["bytes"], result[1]["tags"])]
    check(vit.check_output([result], observed) == [], "partial old context then new context accepted")

    # switch: zk_demap's invalid frame-start marker ends the stream, an unarmed one does not
    model = vit.VitModel(1)
    bits, g1, g2 = streams[2]
    for t in range(1500):
        model.step(0, g1[t], g2[t])
    model.step(0, 0, 0, True, 3, valid=False)
    model.switch(0)
    model.step(0, 0, 0, True, 3, valid=False)
    result = model.result()[0]
    check(len(result) == 2 and result[0]["switched"] and result[1]["bytes"].size == 0,
          "an invalid frame start after a switch ends the stream")
    ended = vit.pack_bytes(vit.decode_steps(g1[:1500], g2[:1500], ended=True))
    check(result[0]["bytes"].size == 187 and np.array_equal(result[0]["bytes"], ended)
          and np.array_equal(ended, vit.pack_bytes(bits[:1496])),
          "a stream ended by the marker is decoded to its last whole byte")


def test_modulo(rng):
    # worst-case spread: random full-scale LLRs never break the 8-bit compare
    g1 = rng.integers(-7, 8, (8, vit.BLOCK_STEPS))
    g2 = rng.integers(-7, 8, (8, vit.BLOCK_STEPS))
    try:
        vit.run_blocks(g1, g2)
    except AssertionError as err:
        check(False, f"metric spread: {err}")

    # block 0 run directly over 1,088 steps equals the padded form
    steps = 1088
    g1 = rng.integers(-7, 8, steps)
    g2 = rng.integers(-7, 8, steps)
    direct = reference_block([int(v) for v in g1], [int(v) for v in g2], 0, 1023, 1087)
    check(np.array_equal(vit.decode_steps(g1, g2), np.array(direct, np.uint8)),
          "block 0 without warm-up equals 64 erased warm-up steps")

    try:
        vit.decode_steps(np.full(1088, -8), np.zeros(1088, np.int64))
        check(False, "LLR -8 must be refused")
    except ValueError:
        pass


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(1971)
    report = {}
    start = time.time()
    test_blocks(rng)
    test_modulo(rng)
    test_bit_exact(rng, report)
    test_contexts(rng)
    test_error_free(rng, report)
    test_ber(rng, report)
    report["failures"] = failures
    report["seconds"] = round(time.time() - start, 1)
    (out / "bittrue_vit.json").write_text(json.dumps(report, indent=1))
    print(f"{len(failures)} failures in {report['seconds']} s")
    if failures:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
