#!/usr/bin/env python3
"""Stimulus and expected bytes for the zk_vit bench.

Each layer carries random bits through the K=7 (171, 133) encoder, the
puncturing of its code rate, BPSK with Gaussian noise and 4-bit LLR
quantization, then depuncturing with erasures. The bench reads input.txt (one
command per line) and expect.txt (one expected byte per line).
"""

import argparse
import pathlib
import sys
import zlib

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]

G1 = 0o171
G2 = 0o133
WARMUP = 64
DECODED = 1024
TAIL = 64
RING_STEPS = 4096

# puncture patterns per rate: (X row, Y row), 1 = transmitted
PATTERNS = {
    "1/2": ("1", "1"),
    "2/3": ("10", "11"),
    "3/4": ("101", "110"),
    "5/6": ("10101", "11010"),
    "7/8": ("1000101", "1111010"),
}

CMD_STEP = 0
CMD_RESTART_QUIET = 1
CMD_RESTART_NOW = 2
CMD_RESET = 3
# with CMD_RESTART_NOW: a switch pulse in place of the restart
SWITCH_FLAG = 1 << 15
# old steps still sent after the switch pulse
SWITCH_LEAD = 300

# clock and rate of the occupancy measurement
CLOCK_MHZ = 390.1
OCCUPANCY_MBPS = 23.234 * 204 / 188


def parity(value):
    return bin(value).count("1") & 1


def encode(bits):
    state = 0
    out = np.zeros((len(bits), 2), dtype=np.int64)
    for t, bit in enumerate(bits):
        reg = (int(bit) << 6) | state
        out[t, 0] = parity(reg & G1)
        out[t, 1] = parity(reg & G2)
        state = reg >> 1
    return out


def channel(coded, rate, sigma, scale, erase_prob, rng):
    """Puncture, add noise, quantize and depuncture to an (N, 2) LLR array."""
    x_row, y_row = PATTERNS[rate]
    period = len(x_row)
    llr = np.zeros(coded.shape, dtype=np.int64)
    for t in range(coded.shape[0]):
        phase = t % period
        for k, row in ((0, x_row), (1, y_row)):
            if row[phase] == "1":
                symbol = 1.0 - 2.0 * coded[t, k] + rng.normal(0.0, sigma)
                value = int(np.clip(np.rint(symbol * scale), -7, 7))
                if rng.random() < erase_prob:
                    value = 0
                llr[t, k] = value
    return llr


def cost(llr, coded):
    return np.maximum(0, llr) if coded else np.maximum(0, -llr)


# trellis tables: predecessors and branch outputs per new state
NEW = np.arange(64)
PRED0 = (2 * NEW) & 63
PRED1 = PRED0 | 1
INPUT = NEW >> 5
OUT0 = [(parity(((b << 6) | p) & G1), parity(((b << 6) | p) & G2)) for b, p in zip(INPUT, PRED0)]
OUT1 = [(parity(((b << 6) | p) & G1), parity(((b << 6) | p) & G2)) for b, p in zip(INPUT, PRED1)]
OUT0_X = np.array([o[0] for o in OUT0])
OUT0_Y = np.array([o[1] for o in OUT0])
OUT1_X = np.array([o[0] for o in OUT1])
OUT1_Y = np.array([o[1] for o in OUT1])


def branch(g1, g2, out_x, out_y):
    c1 = np.where(out_x == 1, max(0, g1), max(0, -g1))
    c2 = np.where(out_y == 1, max(0, g2), max(0, -g2))
    return c1 + c2


def reference_decode(llr):
    """Decoder of doc/vit.rst with unbounded integer metrics."""
    steps = llr.shape[0]
    blocks = 0 if steps < DECODED + TAIL else (steps - DECODED - TAIL) // DECODED + 1
    bits = []
    for n in range(blocks):
        first = n * DECODED - (0 if n == 0 else WARMUP)
        last = n * DECODED + DECODED + TAIL
        metric = np.zeros(64, dtype=np.int64)
        words = {}
        for t in range(first, last):
            g1, g2 = int(llr[t, 0]), int(llr[t, 1])
            c0 = metric[PRED0] + branch(g1, g2, OUT0_X, OUT0_Y)
            c1 = metric[PRED1] + branch(g1, g2, OUT1_X, OUT1_Y)
            decision = (c1 < c0).astype(np.int64)
            metric = np.where(decision == 1, c1, c0)
            if t >= n * DECODED:
                words[t] = decision
        state = int(np.argmin(metric))
        block_bits = np.zeros(DECODED, dtype=np.int64)
        for t in range(last - 1, n * DECODED - 1, -1):
            if t < n * DECODED + DECODED:
                block_bits[t - n * DECODED] = state >> 5
            state = ((state << 1) & 63) | int(words[t][state])
        bits.append(block_bits)
    return np.concatenate(bits) if bits else np.zeros(0, dtype=np.int64)


def complete_blocks(steps):
    return 0 if steps < DECODED + TAIL else (steps - DECODED - TAIL) // DECODED + 1


def tie_tails(llr):
    """Erase the end of every decoded part and the G2 half of every tail.

    All metrics are equal after a few erased steps, and a tail with G1 alone
    gives every start state a path of cost 0, so many final states tie and the
    traceback start decides the last decoded bits of the block.
    """
    for n in range(complete_blocks(llr.shape[0])):
        end = n * DECODED + DECODED
        llr[end - 16:end, :] = 0
        llr[end:end + TAIL, 1] = 0
    return llr


class Layer:
    """One segment of one layer's stream, from a restart to the next."""

    def __init__(self, layer, rate, steps, sigma, scale, erase_prob, rng, frames=(), epoch=0,
                 ties=False, sync_bytes=False):
        self.layer = layer
        self.bits = rng.integers(0, 2, steps)
        if sync_bytes:
            # about half the bytes are 0x47, so a restart soon finds one presented
            for k in range(steps // 8):
                if rng.random() < 0.5:
                    self.bits[8 * k:8 * k + 8] = [0, 1, 0, 0, 0, 1, 1, 1]
        self.llr = channel(encode(self.bits), rate, sigma, scale, erase_prob, rng)
        if ties:
            self.llr = tie_tails(self.llr)
        self.frames = sorted(frames)
        self.epoch0 = epoch

    def step_tags(self):
        epoch = self.epoch0
        tags = []
        for t in range(len(self.bits)):
            start = t in self.frames
            if start:
                epoch = (epoch + 1) & 15
            tags.append((start, epoch))
        return tags

    def expected(self, decoded_bits, ended=False):
        """Bytes of the complete blocks, or of every whole byte when a switch ended the stream."""
        tags = self.step_tags()
        count = 8 * (len(self.bits) // 8) if ended else complete_blocks(len(self.bits)) * DECODED
        out = []
        epoch = tags[0][1] if tags else self.epoch0
        for k in range(count // 8):
            value = 0
            for i in range(8):
                value = (value << 1) | int(decoded_bits[8 * k + i])
            start = any(tags[8 * k + i][0] for i in range(8))
            if start:
                epoch = [tags[8 * k + i][1] for i in range(8) if tags[8 * k + i][0]][0]
            out.append((value, int(start), epoch))
        return out


def pack(cmd, layer, frame_start=0, epoch=0, valid=1, g1=0, g2=0, wait=0):
    if cmd != CMD_STEP:
        return (cmd << 18) | (layer << 16) | wait
    return (cmd << 18) | (layer << 16) | (frame_start << 15) | (epoch << 11) | (valid << 10) \
        | ((g1 & 15) << 4) | (g2 & 15)


def interleave(streams, rng, invalid_prob):
    """Merge per-layer step lists in random order, keeping each layer in order."""
    lists = [list(s) for s in streams]
    index = [0] * len(lists)
    out = []
    while True:
        open_lists = [i for i in range(len(lists)) if index[i] < len(lists[i])]
        if not open_lists:
            break
        i = open_lists[rng.integers(0, len(open_lists))]
        entry = lists[i][index[i]]
        if entry[0] == CMD_STEP and rng.random() < invalid_prob:
            layer = entry[1]
            out.append(pack(CMD_STEP, layer, int(rng.integers(0, 2)), int(rng.integers(0, 16)), 0,
                            int(rng.integers(-7, 8)), int(rng.integers(-7, 8))))
            continue
        out.append(pack(*entry))
        index[i] += 1
    return out


def layer_entries(seg):
    tags = seg.step_tags()
    return [(CMD_STEP, seg.layer, int(tags[t][0]), tags[t][1], 1, int(seg.llr[t, 0]),
             int(seg.llr[t, 1])) for t in range(len(seg.bits))]


# test name: layers as (rate, steps, frame starts), noise, bench options
HIGH = dict(sigma=0.25, scale=5.0)
TESTS = {
    "rate12_high": dict(layers=[("1/2", 7 * 1024 + 300, [2000])], erase=0.0, **HIGH),
    "rate23_high": dict(layers=[("2/3", 7 * 1024 + 300, [3001])], erase=0.02, **HIGH),
    "rate34_high": dict(layers=[("3/4", 7 * 1024 + 300, [4095])], erase=0.02, **HIGH),
    "rate56_high": dict(layers=[("5/6", 7 * 1024 + 300, [1087])], erase=0.02, **HIGH),
    "rate78_high": dict(layers=[("7/8", 7 * 1024 + 300, [1024])], erase=0.02, **HIGH),
    "layers2_random": dict(layers=[("1/2", 5 * 1024 + 700, [1500]), ("7/8", 6 * 1024 + 90, [5000])],
                           erase=0.01, invalid=0.05, **HIGH),
    "layers3_random": dict(layers=[("1/2", 4 * 1024 + 64, [77]), ("3/4", 5 * 1024 + 900, [4100]),
                                   ("7/8", 4 * 1024 + 1000, [1088])],
                           erase=0.01, invalid=0.05, **HIGH),
    "ring_full": dict(layers=[("2/3", 12 * 1024 + 64, []), ("5/6", 3 * 1024 + 64, [])], erase=0.0,
                      **HIGH),
    "out_stall": dict(layers=[("3/4", 8 * 1024 + 64, [600]), ("1/2", 8 * 1024 + 64, [])], erase=0.0,
                      **HIGH),
    "restart": dict(layers=[("1/2", 3 * 1024 + 500, [100]), ("3/4", 6 * 1024 + 64, [2000])],
                    erase=0.0, restart=True, **HIGH),
    "restart_stalled": dict(layers=[("2/3", 4 * 1024 + 500, []), ("5/6", 5 * 1024 + 64, [700])],
                            erase=0.0, restart=True, restart_wait=15000, **HIGH),
    "restart_held": dict(layers=[("2/3", 4 * 1024 + 500, []), ("5/6", 5 * 1024 + 64, [700])],
                         erase=0.0, restart=True, restart_wait=15000, **HIGH),
    "restart_sync": dict(layers=[("2/3", 4 * 1024 + 500, []), ("5/6", 5 * 1024 + 64, [700])],
                         erase=0.0, restart=True, restart_wait=15000, sync_bytes=True, **HIGH),
    "restart_trace": dict(layers=[("1/2", 3 * 1024 + 500, [100]), ("3/4", 6 * 1024 + 64, [2000])],
                          erase=0.0, restart=True, **HIGH),
    "occupancy": dict(layers=[("7/8", 14 * 1024 + 64, [])], erase=0.0, sequential=True, **HIGH),
    "bitexact_model": dict(layers=[("7/8", 5 * 1024 + 500, [1200]), ("2/3", 4 * 1024 + 64, [3000]),
                                   ("1/2", 3 * 1024 + 900, [])],
                           erase=0.02, invalid=0.03, sigma=0.5, scale=3.0, reference=True,
                           restart=True, model=True),
    "dp_reset": dict(layers=[("3/4", 4 * 1024 + 200, [300]), ("1/2", 3 * 1024 + 700, [])],
                     erase=0.0, reset=0, **HIGH),
    "full_reset": dict(layers=[("5/6", 3 * 1024 + 900, []), ("2/3", 4 * 1024 + 100, [2222])],
                       erase=0.0, reset=1, **HIGH),
    "tie_break": dict(layers=[("1/2", 6 * 1024 + 64, [2050]), ("3/4", 5 * 1024 + 64, [])],
                      erase=0.0, reference=True, ties=True, model=True, **HIGH),
    "moderate_ref": dict(layers=[("3/4", 6 * 1024 + 64, [900]), ("5/6", 5 * 1024 + 64, [])],
                         erase=0.0, sigma=0.6, scale=3.0, reference=True),
    # each layer: a stream ended by a switch pulse sent before its last 300 steps (flushed), one
    # ended by a restart once its complete blocks have left (partial block discarded), a last one
    "switch": dict(layers=[("3/4", 5 * 1024 + 503, [700]), ("1/2", 6 * 1024 + 5, [1500])],
                   second=[2 * 1024 + 1050, 1500], erase=0.01, switch=True, model=True,
                   **HIGH),
    # streams ended by a switch pulse and then zk_demap's end marker (an invalid step with a
    # frame start), layer A with no stream after it, layer B with one that starts later
    "switch_marker": dict(layers=[("3/4", 5 * 1024 + 503, [700]), ("1/2", 6 * 1024 + 5, [1500])],
                          second=[0, 2 * 1024 + 1050], erase=0.01, marker=True, model=True,
                          **HIGH),
    # one layer, for the small build
    "single_restart": dict(layers=[("2/3", 5 * 1024 + 500, [1300])], erase=0.0, restart=True, **HIGH),
    "single_bitexact": dict(layers=[("7/8", 6 * 1024 + 500, [1200])], erase=0.02, invalid=0.03,
                            sigma=0.5, scale=3.0, reference=True, restart=True, model=True),
    "single_dp_reset": dict(layers=[("3/4", 5 * 1024 + 200, [300])], erase=0.0, reset=0, **HIGH),
}


def signed4(value):
    return value - 16 if value & 8 else value


def model_expect(words, layers, own):
    """Expected bytes from the bit-true model, cross-checked with the bench's decoder."""
    sys.path.insert(0, str(ROOT / "dv" / "model"))
    try:
        from zkmodel.bittrue import vit as bittrue
    except ImportError as err:
        sys.exit(f"gen.py: bit-true model not available: {err}")
    model = bittrue.VitModel(layers=layers)
    for word in words:
        command = word >> 18
        layer = (word >> 16) & 3
        if command == CMD_STEP:
            model.step(layer, signed4((word >> 4) & 15), signed4(word & 15),
                       frame_start=bool((word >> 15) & 1), epoch=(word >> 11) & 15,
                       valid=bool((word >> 10) & 1))
        elif command == CMD_RESTART_NOW and word & SWITCH_FLAG:
            model.switch(layer)
        else:
            model.restart(layer)
    expect = []
    for layer, contexts in enumerate(model.result()):
        for number, entry in enumerate(contexts):
            for value, tag in zip(entry["bytes"], entry["tags"]):
                expect.append((layer, number, int(value), int(tag.frame_start), int(tag.epoch)))
    mismatches = sum(1 for a, b in zip(expect, own) if a != b)
    if len(expect) != len(own) or mismatches:
        print(f"note: bit-true model and the bench's decoder disagree on {mismatches} of "
              f"{len(expect)} bytes ({len(own)} from the bench's decoder)")
    else:
        print(f"bit-true model and the bench's decoder agree on all {len(expect)} bytes")
    return expect


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.test not in TESTS:
        sys.exit(f"gen.py: unknown test {args.test}")
    spec = TESTS[args.test]
    rng = np.random.default_rng(zlib.crc32(args.test.encode()))
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    streams = []
    expect = []
    total_errors = 0
    for layer, (rate, steps, frames) in enumerate(spec["layers"]):
        epoch = int(rng.integers(0, 16))
        segments = [Layer(layer, rate, steps, spec["sigma"], spec["scale"], spec["erase"], rng,
                          frames, epoch, spec.get("ties", False))]
        entries = []
        ended = [False, False, False]
        if spec.get("marker"):
            first = layer_entries(segments[0])
            marker = (CMD_STEP, layer, 1, (epoch + 1) & 15, 0, 0, 0)
            entries = first[:-SWITCH_LEAD] + [(CMD_RESTART_NOW, layer, 0, 0, 0, 0, 0, SWITCH_FLAG)]
            entries += first[-SWITCH_LEAD:] + [marker]
            ended = [True, False]
            if spec["second"][layer]:
                second = Layer(layer, rate, spec["second"][layer], spec["sigma"], spec["scale"],
                               spec["erase"], rng, [0], epoch)
                segments.append(second)
                entries += layer_entries(second)
        elif spec.get("switch"):
            second = Layer(layer, rate, spec["second"][layer], spec["sigma"], spec["scale"],
                           spec["erase"], rng, [0], epoch)
            third = Layer(layer, rate, 2 * 1024 + 64 + 200, spec["sigma"], spec["scale"],
                          spec["erase"], rng, [0], epoch)
            segments = [segments[0], second, third]
            ended = [True, False, False]
            first = layer_entries(segments[0])
            entries = first[:-SWITCH_LEAD] + [(CMD_RESTART_NOW, layer, 0, 0, 0, 0, 0, SWITCH_FLAG)]
            entries += first[-SWITCH_LEAD:] + layer_entries(second)
            entries += [(CMD_RESTART_QUIET, layer)] + layer_entries(third)
        elif spec.get("restart"):
            # a quiet restart after the first segment, one in mid-traffic after the second
            second = Layer(layer, rate, 2 * 1024 + 64 + 333, spec["sigma"], spec["scale"],
                           spec["erase"], rng, [50], epoch,
                           sync_bytes=spec.get("sync_bytes", False))
            third = Layer(layer, rate, steps, spec["sigma"], spec["scale"], spec["erase"], rng,
                          frames, epoch)
            segments = [segments[0], second, third]
            entries = layer_entries(segments[0]) + [(CMD_RESTART_QUIET, layer)]
            # the wait (in clocks, low bits of the command) lets decoded blocks reach the buffer
            entries += layer_entries(second) + [(CMD_RESTART_NOW, layer, 0, 0, 0, 0, 0,
                                                 spec.get("restart_wait", 0))]
            entries += layer_entries(third)
        else:
            entries = layer_entries(segments[0])
        streams.append([e if e[0] == CMD_STEP or len(e) == 8 else (e[0], e[1], 0, 0, 0, 0, 0)
                        for e in entries])
        for number, seg in enumerate(segments):
            if spec.get("reference"):
                decoded = reference_decode(seg.llr)
                errors = int(np.sum(decoded != seg.bits[:len(decoded)]))
                print(f"layer {layer} segment {number}: reference decoder differs from the "
                      f"transmitted bits in {errors} of {len(decoded)}")
                total_errors += errors
            else:
                decoded = seg.bits
                check = reference_decode(seg.llr)
                errors = int(np.sum(check != seg.bits[:len(check)]))
                if errors:
                    sys.exit(f"gen.py: reference decoder has {errors} bit errors at high SNR")
            for value, start, ep in seg.expected(decoded, ended[number]):
                expect.append((layer, number, value, start, ep))

    if spec.get("reference") and total_errors == 0:
        sys.exit("gen.py: moderate C/N gave no decoding errors, so the test would not show "
                 "bit-exact decisions")

    if spec.get("sequential"):
        words = [pack(*e) for e in streams[0]]
    elif "reset" in spec:
        # every layer restarts at the reset, so it splits the whole stream in two
        words = interleave(streams, rng, spec.get("invalid", 0.0))
        words.append(pack(CMD_RESET, spec["reset"]))
        after = []
        for layer, (rate, steps, frames) in enumerate(spec["layers"]):
            seg = Layer(layer, rate, steps, spec["sigma"], spec["scale"], spec["erase"], rng,
                        frames, int(rng.integers(0, 16)))
            after.append(layer_entries(seg))
            for value, start, ep in seg.expected(seg.bits):
                expect.append((layer, 1, value, start, ep))
        words += interleave(after, rng, spec.get("invalid", 0.0))
    else:
        words = interleave(streams, rng, spec.get("invalid", 0.0))
    if spec.get("model"):
        expect = model_expect(words, len(spec["layers"]), expect)
    (out / "input.txt").write_text("".join(f"{w:05x}\n" for w in words))
    (out / "rates.txt").write_text("".join(f"{list(PATTERNS).index(rate)}\n"
                                           for rate, _, _ in spec["layers"]))
    (out / "expect.txt").write_text("".join(f"{l} {s} {v} {f} {e}\n" for l, s, v, f, e in expect))
    print(f"{args.test}: {len(words)} input words, {len(expect)} expected bytes")


if __name__ == "__main__":
    main()
