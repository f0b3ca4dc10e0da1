import numpy as np

from .tables import ED_SEED

G1 = 0o171
G2 = 0o133

# transmitted order per puncture period: (branch, step), branch 0 is X
PUNCTURE = {
    "1/2": (1, [(0, 0), (1, 0)]),
    "2/3": (2, [(0, 0), (1, 0), (1, 1)]),
    "3/4": (3, [(0, 0), (1, 0), (1, 1), (0, 2)]),
    "5/6": (5, [(0, 0), (1, 0), (1, 1), (0, 2), (1, 3), (0, 4)]),
    "7/8": (7, [(0, 0), (1, 0), (1, 1), (1, 2), (1, 3), (0, 4), (1, 5), (0, 6)]),
}


def energy_prbs_bits(count, seed=ED_SEED):
    """PRBS 1 + x^14 + x^15. The seed lists cells 1..15, cell 1 as its MSB."""
    reg = [(seed >> (14 - i)) & 1 for i in range(15)]
    out = np.zeros(count, np.uint8)
    for n in range(count):
        bit = reg[13] ^ reg[14]
        out[n] = bit
        reg = [bit] + reg[:14]
    return out


_PRBS_PERIOD = {}


def energy_prbs_bytes(count, seed=ED_SEED):
    """PRBS bytes, MSB first, from one cached period of the sequence."""
    if seed not in _PRBS_PERIOD:
        _PRBS_PERIOD[seed] = energy_prbs_bits(32767, seed)
    period = _PRBS_PERIOD[seed]
    return np.packbits(np.resize(period, 8 * count))


def energy_dispersal(frame_packets, seed=ED_SEED):
    """XOR every byte but the sync bytes of one frame of 204-byte packets.

    The PRBS restarts at the first packet of the frame and advances only on
    the bytes it scrambles."""
    packets = np.array(frame_packets, np.uint8)
    body = packets[:, 1:].reshape(-1)
    body ^= energy_prbs_bytes(body.size, seed)
    packets[:, 1:] = body.reshape(packets.shape[0], -1)
    return packets


def byte_branch(offsets):
    """Byte-interleaver branch of a byte from its offset in the packet."""
    return (np.asarray(offsets) - 1) % 12


def _taps(g):
    return np.array([(g >> (6 - k)) & 1 for k in range(7)], np.uint8)


def conv_encode(bits, state_bits=None):
    """Mother code outputs X, Y for a bit array. state_bits holds the six
    previous inputs, oldest first."""
    bits = np.asarray(bits, np.uint8)
    prev = np.zeros(6, np.uint8) if state_bits is None else np.asarray(state_bits, np.uint8)
    ext = np.concatenate([prev, bits]).astype(np.int64)
    x = np.convolve(ext, _taps(G1))[6:6 + bits.size] & 1
    y = np.convolve(ext, _taps(G2))[6:6 + bits.size] & 1
    return x.astype(np.uint8), y.astype(np.uint8)


def puncture(x, y, rate):
    period, order = PUNCTURE[rate]
    assert x.size % period == 0
    xs = x.reshape(-1, period)
    ys = y.reshape(-1, period)
    cols = [xs[:, step] if branch == 0 else ys[:, step] for branch, step in order]
    return np.stack(cols, axis=1).reshape(-1)


def depuncture(soft, rate):
    """Soft coded bits to (X, Y) soft pairs with zero as the erasure."""
    period, order = PUNCTURE[rate]
    soft = np.asarray(soft, np.float64)
    assert soft.size % len(order) == 0
    blocks = soft.reshape(-1, len(order))
    sx = np.zeros((blocks.shape[0], period))
    sy = np.zeros((blocks.shape[0], period))
    for col, (branch, step) in enumerate(order):
        (sx if branch == 0 else sy)[:, step] = blocks[:, col]
    return sx.reshape(-1), sy.reshape(-1)


def _trellis():
    states = np.arange(64)
    pred = np.zeros((64, 2), np.int64)
    sx = np.zeros((64, 2))
    sy = np.zeros((64, 2))
    for nxt in states:
        u = nxt >> 5
        for b in range(2):
            s = ((nxt & 31) << 1) | b
            pred[nxt, b] = s
            reg = (u << 6) | s
            sx[nxt, b] = 1 - 2 * (bin(reg & G1).count("1") & 1)
            sy[nxt, b] = 1 - 2 * (bin(reg & G2).count("1") & 1)
    return pred, sx, sy


_PRED, _SX, _SY = _trellis()


def viterbi(llr_x, llr_y, block=2048, overlap=96):
    """Soft-decision Viterbi decoding of a whole stream.

    LLRs are positive for a 0. The stream is cut into blocks that overlap
    their neighbours by `overlap` steps on each side and are decoded together,
    so the first `overlap` and last `overlap` decoded bits are less reliable."""
    llr_x = np.asarray(llr_x, np.float64)
    llr_y = np.asarray(llr_y, np.float64)
    n = llr_x.size
    starts = np.arange(0, n, block)
    span = block + 2 * overlap
    pad_x = np.zeros(n + 2 * overlap + block)
    pad_y = np.zeros_like(pad_x)
    pad_x[overlap:overlap + n] = llr_x
    pad_y[overlap:overlap + n] = llr_y
    idx = starts[:, None] + np.arange(span)[None, :]
    bx = pad_x[idx]
    by = pad_y[idx]
    nb = starts.size
    metric = np.zeros((nb, 64))
    decisions = np.zeros((span, nb, 64), np.uint8)
    for t in range(span):
        cand = metric[:, _PRED] + bx[:, t, None, None] * _SX + by[:, t, None, None] * _SY
        choice = cand[:, :, 1] > cand[:, :, 0]
        decisions[t] = choice
        metric = np.where(choice, cand[:, :, 1], cand[:, :, 0])
        metric -= metric.max(axis=1, keepdims=True)
    state = metric.argmax(axis=1)
    bits = np.zeros((nb, span), np.uint8)
    rows = np.arange(nb)
    for t in range(span - 1, -1, -1):
        bits[:, t] = state >> 5
        b = decisions[t, rows, state]
        state = ((state & 31) << 1) | b
    out = bits[:, overlap:overlap + block].reshape(-1)
    return out[:n]
