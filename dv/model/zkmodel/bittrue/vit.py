"""Bit-true model of zk_vit (doc/vit.rst)."""

from dataclasses import dataclass, field

import numpy as np

STATES = 64
WARMUP = 64
DECODED = 1024
TAIL = 64
BLOCK_STEPS = WARMUP + DECODED + TAIL
BYTES_PER_BLOCK = DECODED // 8
METRIC_MASK = 0xFF
LLR_MIN = -7
LLR_MAX = 7
SPREAD_LIMIT = 6 * 14
G1 = 0o171
G2 = 0o133


def _parity(v):
    v = v ^ (v >> 4)
    v = v ^ (v >> 2)
    v = v ^ (v >> 1)
    return v & 1


def _branch_outputs():
    # outputs of the branch from p0 (column 0) and p1 (column 1) into each state
    state = np.arange(STATES)
    bit = state >> 5
    pred = np.stack([(2 * state) % STATES, (2 * state) % STATES + 1], axis=1)
    register = 64 * bit[:, None] + pred
    return pred, _parity(register & G1), _parity(register & G2)


PRED, OUT_X, OUT_Y = _branch_outputs()


def costs(llr):
    """cost(L, 0) and cost(L, 1) of every LLR, stacked on a new last axis."""
    llr = np.asarray(llr, dtype=np.int64)
    return np.stack([np.maximum(0, -llr), np.maximum(0, llr)], axis=-1)


# -8 is refused because the stream never carries it
def _check_llrs(g1, g2):
    for llr in (g1, g2):
        if np.any((llr < LLR_MIN) | (llr > LLR_MAX)):
            raise ValueError("LLR outside -7 to +7")


def run_blocks(g1, g2, decoded=DECODED):
    """ACS and traceback of independent blocks in parallel.

    g1 and g2 have shape (blocks, 1152), or fewer columns for the last block
    of an ended stream. Every block starts from all-zero metrics at its
    column 0 and traces back from the best state after its last column.
    Returns the decoded bits of each block (columns 64 to 64 + decoded - 1)
    and the per-step decision words for inspection.
    """
    g1 = np.asarray(g1, dtype=np.int64)
    g2 = np.asarray(g2, dtype=np.int64)
    _check_llrs(g1, g2)
    blocks, steps = g1.shape
    assert WARMUP + decoded <= steps <= BLOCK_STEPS
    cost1 = costs(g1)
    cost2 = costs(g2)

    # the four branch metrics of each step, indexed by 2x + y of a branch
    table = (cost1[:, :, :, None] + cost2[:, :, None, :]).reshape(blocks, steps, 4)
    code = 2 * OUT_X + OUT_Y

    # metrics are held modulo 256 as the hardware does
    metric = np.zeros((blocks, STATES), dtype=np.int64)
    decision = np.zeros((blocks, steps, STATES), dtype=np.uint8)
    rows = np.arange(blocks)
    for t in range(steps):
        bm = table[:, t][:, code]
        cand = (metric[:, PRED] + bm) & METRIC_MASK
        less = ((cand[:, :, 1] - cand[:, :, 0]) & METRIC_MASK) >= 128
        decision[:, t] = less
        metric = np.where(less, cand[:, :, 1], cand[:, :, 0])

        # spread bound that makes the modulo compare exact
        relative = ((metric - metric[:, :1] + 128) & METRIC_MASK) - 128
        spread = relative.max(axis=1) - relative.min(axis=1)
        if np.any(spread > SPREAD_LIMIT):
            raise AssertionError("path metric spread above 84")

    # smallest metric, lowest state on a tie. The document does not say how
    # the search compares wrapped metrics; the modulo compare is used, which
    # equals a compare of unbounded metrics while the spread stays below 128.
    relative = ((metric - metric[:, :1] + 128) & METRIC_MASK) - 128
    state = np.argmin(relative, axis=1)

    bits = np.zeros((blocks, decoded), dtype=np.uint8)
    for t in range(steps - 1, WARMUP - 1, -1):
        if t < WARMUP + decoded:
            bits[:, t - WARMUP] = state >> 5
        d = decision[rows, t, state]
        state = (2 * state) % STATES + d
    return bits, decision


def pack_bytes(bits):
    """Earliest bit in bit 7."""
    bits = np.asarray(bits, dtype=np.uint8).reshape(-1, 8)
    weights = np.array([128, 64, 32, 16, 8, 4, 2, 1], dtype=np.uint16)
    return (bits * weights).sum(axis=1).astype(np.uint8)


def decode_many(streams, ended=None):
    """decode_steps for several independent (g1, g2) streams in one run."""
    starts = []
    pads = []
    ended = [False] * len(streams) if ended is None else ended
    for g1, g2 in streams:
        g1 = np.asarray(g1, dtype=np.int64)
        g2 = np.asarray(g2, dtype=np.int64)
        blocks = 0 if g1.size < DECODED + TAIL else (g1.size - TAIL) // DECODED
        starts.append(blocks)

        # block 0 runs from step 0 with zero metrics, which equals 64 erased
        # warm-up steps because an erasure costs 0 on every branch
        pad1 = np.concatenate([np.zeros(WARMUP, np.int64), g1])
        pad2 = np.concatenate([np.zeros(WARMUP, np.int64), g2])
        index = DECODED * np.arange(blocks)[:, None] + np.arange(BLOCK_STEPS)[None, :]
        pads.append((pad1[index], pad2[index]))
    out = [np.zeros(0, dtype=np.uint8) for _ in streams]
    if sum(starts) != 0:
        bits, _ = run_blocks(np.concatenate([p[0] for p in pads]),
                             np.concatenate([p[1] for p in pads]))
        first = 0
        for k, blocks in enumerate(starts):
            out[k] = bits[first:first + blocks].reshape(-1)
            first += blocks
    for k, (g1, g2) in enumerate(streams):
        if ended[k]:
            out[k] = np.concatenate([out[k], _end_blocks(g1, g2, starts[k])])
    return out


def _end_blocks(g1, g2, first_block):
    """Blocks of an ended stream of L steps past its complete ones.

    Block n runs the trellis up to step min(1024 n + 1087, L - 1), decodes
    steps 1024 n up to min(1024 n + 1023, 8 floor(L / 8) - 1) and is run
    when it has at least one byte to deliver.
    """
    g1 = np.concatenate([np.zeros(WARMUP, np.int64), np.asarray(g1, np.int64)])
    g2 = np.concatenate([np.zeros(WARMUP, np.int64), np.asarray(g2, np.int64)])
    length = g1.size - WARMUP
    end = 8 * (length // 8)
    out = []
    block = first_block
    while DECODED * block < end:
        lo = DECODED * block
        hi = min(lo + DECODED + TAIL, length)
        decoded = min(DECODED, end - lo)
        bits, _ = run_blocks(g1[None, lo:hi + WARMUP], g2[None, lo:hi + WARMUP], decoded)
        out.append(bits[0])
        block += 1
    return np.concatenate(out) if out else np.zeros(0, dtype=np.uint8)


def decode_steps(g1, g2, ended=False):
    """Decode one layer's valid steps, numbered from 0.

    Returns the decoded bits of the complete blocks. Steps past the last
    complete block are left undecoded unless the stream ended at a parameter
    switch, when they are decoded to the last whole byte.
    """
    return decode_many([(g1, g2)], [ended])[0]


@dataclass
class ByteTag:
    layer: int
    frame_start: bool
    epoch: int
    valid: bool = True


@dataclass
class Context:
    """Steps of one layer between restarts."""
    g1: list = field(default_factory=list)
    g2: list = field(default_factory=list)
    frame_steps: list = field(default_factory=list)
    frame_epochs: list = field(default_factory=list)
    first_epoch: int = None
    restarted: bool = False
    switched: bool = False


class VitModel:
    """Per-layer contexts of zk_vit.

    Feed steps in acceptance order with step(), and restart() a layer at the
    point of its pulse (after any step accepted in the same cycle, which the
    hardware discards, so leave that step out). switch() at the point of a
    switch pulse ends the layer's stream before its next frame-start step,
    valid or not (an invalid one is zk_demap's marker of a stopped layer),
    and the context so ended is decoded to its last whole byte. result()
    gives, per layer, one entry per context: the bytes and tags of its
    blocks and whether a restart or a switch ended it.

    Block interleaving between layers and which blocks of a context ended by a
    restart still leave are set by cycle timing, not by the data, so the model
    gives per-layer streams; check_output() checks an observed stream against
    them.
    """

    def __init__(self, layers=3):
        self.layers = layers
        self.contexts = [[Context()] for _ in range(layers)]
        self.armed = [False] * layers

    def step(self, layer, g1, g2, frame_start=False, epoch=0, valid=True):
        if not 0 <= layer < self.layers:
            raise ValueError("layer out of range")
        if frame_start and self.armed[layer]:
            self.armed[layer] = False
            self.contexts[layer][-1].switched = True
            self.contexts[layer].append(Context())
        if not valid:
            return
        ctx = self.contexts[layer][-1]
        if ctx.first_epoch is None:
            ctx.first_epoch = int(epoch)
        if frame_start:
            ctx.frame_steps.append(len(ctx.g1))
            ctx.frame_epochs.append(int(epoch))
        ctx.g1.append(int(g1))
        ctx.g2.append(int(g2))

    def restart(self, layer):
        self.armed[layer] = False
        self.contexts[layer][-1].restarted = True
        self.contexts[layer].append(Context())

    def switch(self, layer):
        self.armed[layer] = True

    def _decode_context(self, layer, ctx):
        bits = decode_steps(ctx.g1, ctx.g2, ctx.switched)
        data = pack_bytes(bits)
        tags = []
        frame_byte = [t // 8 for t in ctx.frame_steps]
        for k in range(data.size):
            epoch = ctx.first_epoch
            for fb, fe in zip(frame_byte, ctx.frame_epochs):
                if fb <= k:
                    epoch = fe
            tags.append(ByteTag(layer, k in frame_byte, epoch))
        return data, tags

    def result(self):
        out = []
        for layer in range(self.layers):
            entries = []
            for ctx in self.contexts[layer]:
                data, tags = self._decode_context(layer, ctx)
                entries.append({"bytes": data, "tags": tags, "restarted": ctx.restarted,
                                "switched": ctx.switched})
            out.append(entries)
        return out


def decode_layer(g1, g2, frame_start=None, epoch=None, valid=None, layer=0):
    """Bytes and tags of one layer's accepted steps, with no restart."""
    count = len(g1)
    frame_start = np.zeros(count, bool) if frame_start is None else np.asarray(frame_start, bool)
    epoch = np.zeros(count, np.int64) if epoch is None else np.asarray(epoch, np.int64)
    valid = np.ones(count, bool) if valid is None else np.asarray(valid, bool)
    model = VitModel(layer + 1)
    for t in range(count):
        model.step(layer, g1[t], g2[t], bool(frame_start[t]), int(epoch[t]), bool(valid[t]))
    entry = model.result()[layer][0]
    return entry["bytes"], entry["tags"]


def check_output(expected, observed):
    """Check an observed byte stream against VitModel.result().

    observed is a list of (byte, ByteTag) in output order, and each restart of
    a layer is marked in it by a ("restart", layer) item placed at the pulse.
    A byte of that layer presented then is withdrawn and is not in the
    stream. A context ended by a restart may deliver any
    prefix of its bytes, one ended by a switch delivers all of them with no
    marker, and the last context must deliver exactly its complete blocks. Layers may only change at a block boundary of the layer
    being left. Returns a list of error strings, empty when the stream is
    correct.
    """
    errors = []
    layers = len(expected)
    position = [0] * layers
    context = [0] * layers
    current = None
    for item in observed:
        if item[0] == "restart":
            layer = item[1]
            context[layer] += 1
            position[layer] = 0
            if current == layer:
                current = None
            continue
        byte, tag = item
        layer = tag.layer
        if current is not None and layer != current and position[current] % BYTES_PER_BLOCK:
            done = expected[current][min(context[current], len(expected[current]) - 1)]
            if not (done["switched"] and position[current] == done["bytes"].size):
                errors.append(f"layer {current} left mid-block at byte {position[current]}")
        current = layer
        while (context[layer] < len(expected[layer]) - 1
               and expected[layer][context[layer]]["switched"]
               and position[layer] == expected[layer][context[layer]]["bytes"].size):
            context[layer] += 1
            position[layer] = 0
        if context[layer] >= len(expected[layer]):
            errors.append(f"layer {layer}: bytes after the last context")
            continue
        entry = expected[layer][context[layer]]
        k = position[layer]
        if k >= entry["bytes"].size:
            errors.append(f"layer {layer}: extra byte {k}")
        else:
            want = entry["tags"][k]
            if byte != entry["bytes"][k] or tag.frame_start != want.frame_start \
                    or tag.epoch != want.epoch or not tag.valid:
                errors.append(f"layer {layer} byte {k}: got {byte:#04x} {tag}, "
                              f"expected {int(entry['bytes'][k]):#04x} {want}")
        position[layer] += 1
    for layer in range(layers):
        while (context[layer] < len(expected[layer]) - 1
               and expected[layer][context[layer]]["switched"]
               and position[layer] == expected[layer][context[layer]]["bytes"].size):
            context[layer] += 1
            position[layer] = 0
        if context[layer] != len(expected[layer]) - 1:
            errors.append(f"layer {layer}: {context[layer]} contexts ended, "
                          f"{len(expected[layer]) - 1} expected")
            continue
        final = expected[layer][-1]["bytes"].size
        if position[layer] != final:
            errors.append(f"layer {layer}: {position[layer]} bytes, expected {final}")
    return errors
