import numpy as np

from .tables import QAM64_DELAYS, QAM16_DELAYS, QPSK_DELAYS, DQPSK_STEPS

BIT_DELAYS = {"dqpsk": QPSK_DELAYS, "qpsk": QPSK_DELAYS, "16qam": QAM16_DELAYS,
              "64qam": QAM64_DELAYS}

NORM = {"qpsk": np.sqrt(2.0), "16qam": np.sqrt(10.0), "64qam": np.sqrt(42.0)}

def delay_columns(arr, delays, fill=0):
    """Delay column b of a (rows, m) array by delays[b] rows."""
    out = np.full_like(arr, fill)
    for b, d in enumerate(delays):
        if d == 0:
            out[:, b] = arr[:, b]
        elif d < arr.shape[0]:
            out[d:, b] = arr[:-d, b]
    return out


def axis_levels(bits_on_axis):
    """PAM level from the bits of one axis, sign bit first."""
    b = np.asarray(bits_on_axis, np.int64)
    sign = 1 - 2 * b[..., 0]
    if b.shape[-1] == 1:
        return sign.astype(np.float64)
    if b.shape[-1] == 2:
        return sign * (3.0 - 2 * b[..., 1])
    return sign * (4.0 + (1 - 2 * b[..., 1]) * (2 + (1 - 2 * b[..., 2])))


def map_cells(bits, modulation):
    """Map (cells, m) bits to complex cells of unit average power.

    For DQPSK this returns the phase steps in units of pi/4 instead."""
    bits = np.asarray(bits, np.uint8)
    if modulation == "dqpsk":
        steps = np.array(DQPSK_STEPS)
        return steps[2 * bits[:, 0] + bits[:, 1]]
    i = axis_levels(bits[:, 0::2])
    q = axis_levels(bits[:, 1::2])
    return (i + 1j * q) / NORM[modulation]


def dqpsk_modulate(steps, cells_per_symbol, start_phase=None):
    """Differential modulation against the same cell of the previous symbol."""
    steps = np.asarray(steps).reshape(-1, cells_per_symbol)
    phase = np.cumsum(steps, axis=0)
    if start_phase is not None:
        phase = phase + np.asarray(start_phase)[None, :]
    return np.exp(1j * np.pi / 4 * (phase % 8)).reshape(-1), phase[-1] % 8


def _pam_points(nbits):
    pts = []
    for v in range(1 << nbits):
        b = [(v >> (nbits - 1 - k)) & 1 for k in range(nbits)]
        pts.append((axis_levels(np.array(b)), b))
    return pts


def demap_axis(x, nbits):
    """Max-log LLRs (positive for 0) of the bits of one PAM axis."""
    pts = _pam_points(nbits)
    levels = np.array([p[0] for p in pts])
    labels = np.array([p[1] for p in pts])
    d = (x[:, None] - levels[None, :]) ** 2
    out = np.zeros((x.size, nbits))
    for k in range(nbits):
        one = labels[:, k] == 1
        out[:, k] = d[:, one].min(axis=1) - d[:, ~one].min(axis=1)
    return out


def demap_cells(cells, weight, modulation):
    """Soft bits (cells, m) from equalized cells with a per-cell weight."""
    cells = np.asarray(cells)
    m = {"qpsk": 2, "16qam": 4, "64qam": 6}[modulation]
    scaled = cells * NORM[modulation]
    li = demap_axis(scaled.real, m // 2)
    lq = demap_axis(scaled.imag, m // 2)
    out = np.zeros((cells.size, m))
    out[:, 0::2] = li
    out[:, 1::2] = lq
    return out * np.asarray(weight)[:, None] / NORM[modulation] ** 2


def dqpsk_demodulate(cells, cells_per_symbol):
    """Soft bits from the product with the previous symbol's cell."""
    y = np.asarray(cells).reshape(-1, cells_per_symbol)
    z = np.zeros_like(y)
    z[1:] = y[1:] * np.conj(y[:-1])
    z = z.reshape(-1)
    return np.stack([z.real, z.imag], axis=1)


def nearest_points(cells, modulation):
    """Nearest constellation point of every cell, at unit average power."""
    levels = {"qpsk": 1, "16qam": 3, "64qam": 7}[modulation]
    scaled = np.asarray(cells) * NORM[modulation]

    def axis(v):
        return np.clip(2 * np.floor(v / 2) + 1, -levels, levels)

    return (axis(scaled.real) + 1j * axis(scaled.imag)) / NORM[modulation]


def mer_db(cells, weight, modulation):
    """MER in dB of equalized cells against the nearest point of their own
    constellation, as doc/interface.rst defines MER_A..C. Cells whose weight
    is below 2^-7 of the mean weight would have CSI 0 (doc/chest.rst, CSI) and
    are left out, as are cells of weight 0."""
    cells = np.asarray(cells).reshape(-1)
    weight = np.asarray(weight, np.float64).reshape(-1)
    kept = (weight > 0) & (weight >= np.mean(weight) / 128)
    error = np.abs(cells[kept] - nearest_points(cells[kept], modulation)) ** 2
    if not error.size:
        raise ValueError("no cell to measure")
    return float(10 * np.log10(1.0 / np.mean(error)))
