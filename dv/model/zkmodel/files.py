import json

import numpy as np

SAMPLE_RMS = 400.0


def quantize(samples, rms=SAMPLE_RMS, reference_power=1.0):
    """12-bit two's complement I and Q. `rms` is the per-component RMS of a
    signal of `reference_power`."""
    scale = rms / np.sqrt(reference_power / 2)
    x = np.asarray(samples) * scale
    i = np.clip(np.rint(x.real), -2048, 2047).astype(np.int64)
    q = np.clip(np.rint(x.imag), -2048, 2047).astype(np.int64)
    clipped = int(np.count_nonzero((np.abs(x.real) > 2047.5) | (np.abs(x.imag) > 2047.5)))
    return i, q, clipped


def write_samples(path, samples, meta=None, rms=SAMPLE_RMS, reference_power=1.0):
    """One sample per line: I and Q as three hex digits each."""
    i, q, clipped = quantize(samples, rms, reference_power)
    with open(path, "w") as f:
        for a, b in zip(i & 0xFFF, q & 0xFFF):
            f.write(f"{a:03x} {b:03x}\n")
    info = dict(meta or {})
    info.update({"samples": int(i.size), "rms": rms, "clipped": clipped})
    with open(str(path) + ".json", "w") as f:
        json.dump(info, f, indent=1, sort_keys=True)
    return clipped


def read_samples(path):
    raw = np.loadtxt(path, dtype=str, ndmin=2)
    i = np.array([int(v, 16) for v in raw[:, 0]])
    q = np.array([int(v, 16) for v in raw[:, 1]])
    i = np.where(i >= 2048, i - 4096, i)
    q = np.where(q >= 2048, q - 4096, q)
    return i + 1j * q


def write_ts(path, packets, tuser):
    """One byte per line: data, tuser and tlast, all hex."""
    packets = np.asarray(packets, np.uint8)
    with open(path, "w") as f:
        for pkt, user in zip(packets, tuser):
            for k, byte in enumerate(pkt):
                f.write(f"{byte:02x} {int(user):x} {int(k == len(pkt) - 1):x}\n")


def read_ts(path):
    rows = np.loadtxt(path, dtype=str, ndmin=2)
    data = np.array([int(v, 16) for v in rows[:, 0]], np.uint8).reshape(-1, 188)
    user = np.array([int(v, 16) for v in rows[::188, 1]])
    return data, user


def write_cells(path, cells):
    """One cell per line: symbol, cell index, I, Q and weight, decimal.

    `cells` is a list of (symbol, (cells,) complex array, (cells,) weights)."""
    with open(path, "w") as f:
        for symbol, values, weights in cells:
            for k, (v, w) in enumerate(zip(values, weights)):
                f.write(f"{symbol} {k} {v.real:.6f} {v.imag:.6f} {w:.6f}\n")


def write_channel(path, response, first_symbol=0):
    """One carrier per line: symbol, carrier of the band, real and imaginary
    part of the true channel, decimal."""
    with open(path, "w") as f:
        for row, values in enumerate(response):
            for c, v in enumerate(values):
                f.write(f"{first_symbol + row} {c} {v.real:.6f} {v.imag:.6f}\n")


def read_apb(path):
    out = []
    for line in open(path):
        line = line.split("#")[0].strip()
        if line:
            a, d = line.split()
            out.append((int(a, 16), int(d, 16)))
    return out
