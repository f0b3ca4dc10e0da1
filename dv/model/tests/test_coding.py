#!/usr/bin/env python3
"""Energy dispersal, byte interleaving, convolutional code, puncturing,
Viterbi, bit interleaving and mapping against bit-serial reimplementations."""

import numpy as np

from common import Checker

from zkmodel import coding, mapping
from zkmodel import params as P


def serial_encoder(bits, g1, g2):
    reg = [0] * 6
    xs, ys = [], []
    for u in bits:
        state = [u] + reg
        xs.append(sum(b for b, t in zip(state, format(g1, "07b")) if t == "1") & 1)
        ys.append(sum(b for b, t in zip(state, format(g2, "07b")) if t == "1") & 1)
        reg = state[:6]
    return np.array(xs, np.uint8), np.array(ys, np.uint8)


def serial_byte_interleaver(stream):
    fifos = [[0] * (17 * j) for j in range(12)]
    out = []
    for n, byte in enumerate(stream):
        j = coding.byte_branch(n % 204)
        if j == 0:
            out.append(byte)
        else:
            fifos[j].append(byte)
            out.append(fifos[j].pop(0))
    return np.array(out, np.uint8)


def main():
    chk = Checker("test_coding")
    rng = np.random.default_rng(7)

    # energy dispersal
    seq = coding.energy_prbs_bits(2 * 32767 + 100)
    chk.check(np.array_equal(seq[:32767 + 100][32767:], seq[:100]), "PRBS period is not 32767")
    chk.check(not np.array_equal(seq[:100], seq[1000:1100]), "PRBS is trivially periodic")
    chk.check(list(coding.energy_prbs_bytes(3)) == [0x03, 0xF6, 0x08], "PRBS first bytes")
    pkts = rng.integers(0, 256, (10, 204), dtype=np.uint8)
    pkts[:, 0] = 0x47
    scr = coding.energy_dispersal(pkts)
    chk.check(np.array_equal(scr[:, 0], pkts[:, 0]), "sync bytes were scrambled")
    chk.check(np.array_equal(coding.energy_dispersal(scr), pkts), "dispersal is not an involution")

    # byte interleaver: vectorized transmit rule against FIFOs, and the
    # receive rule restores every byte 11 packets later
    stream = rng.integers(0, 256, 204 * 30, dtype=np.uint8)
    ser = serial_byte_interleaver(stream)
    n = np.arange(stream.size)
    dest = n + 204 * coding.byte_branch(n % 204)
    vec = np.zeros_like(stream)
    keep = dest < stream.size
    vec[dest[keep]] = stream[keep]
    first = 204 * 11
    chk.check(np.array_equal(ser[first:], vec[first:]), "byte interleaver differs from FIFO model")
    back = np.zeros(stream.size + first, np.uint8)
    back[n + 204 * (11 - (n - 1) % 12)] = vec
    chk.check(np.array_equal(back[first:stream.size], stream[:stream.size - first]),
              "byte deinterleaving does not restore the stream")

    # convolutional code and puncturing
    bits = rng.integers(0, 2, 840, dtype=np.uint8)
    x, y = coding.conv_encode(bits)
    sx, sy = serial_encoder(bits, coding.G1, coding.G2)
    chk.check(np.array_equal(x, sx) and np.array_equal(y, sy), "encoder differs from shift register")
    expected_len = {"1/2": 1680, "2/3": 1260, "3/4": 1120, "5/6": 1008, "7/8": 960}
    for rate in P.RATES:
        c = coding.puncture(x, y, rate)
        chk.check(c.size == expected_len[rate], f"{rate}: punctured length {c.size}")
        dx, dy = coding.depuncture(1.0 - 2.0 * c, rate)
        kept_x = dx != 0
        kept_y = dy != 0
        chk.check(np.array_equal(dx[kept_x] < 0, x[kept_x].astype(bool))
                  and np.array_equal(dy[kept_y] < 0, y[kept_y].astype(bool)),
                  f"{rate}: depuncturing misplaces bits")
        chk.check(kept_x.sum() + kept_y.sum() == c.size, f"{rate}: erasure count")

    # Viterbi with noise for every rate
    for rate in P.RATES:
        period = coding.PUNCTURE[rate][0]
        u = rng.integers(0, 2, period * 6000, dtype=np.uint8)
        x, y = coding.conv_encode(u)
        c = coding.puncture(x, y, rate)
        llr = (1.0 - 2.0 * c) + rng.normal(0, 0.35, c.size)
        dx, dy = coding.depuncture(llr, rate)
        dec = coding.viterbi(dx, dy, block=1000)
        errs = int((dec[100:-100] != u[100:-100]).sum())
        chk.check(errs == 0, f"{rate}: {errs} Viterbi errors at high SNR")

    # bit interleaving and mapping
    for mod in ("qpsk", "16qam", "64qam"):
        m = P.MOD_BITS[mod]
        b = rng.integers(0, 2, (2000, m), dtype=np.uint8)
        delays = mapping.BIT_DELAYS[mod]
        tx = mapping.delay_columns(b, delays)
        rx = mapping.delay_columns(tx, [120 - d for d in delays])
        chk.check(np.array_equal(rx[120:], b[:-120]), f"{mod}: bit interleave total delay")
        cells = mapping.map_cells(b, mod)
        chk.check(abs(np.mean(np.abs(cells) ** 2) - 1) < 0.05, f"{mod}: power not normalized")
        soft = mapping.demap_cells(cells, np.ones(cells.size), mod)
        chk.check(np.array_equal(soft < 0, b.astype(bool)), f"{mod}: demapping")
    qpsk = mapping.map_cells(np.array([[0, 0], [1, 0], [1, 1], [0, 1]]), "qpsk") * np.sqrt(2)
    chk.check(np.allclose(qpsk, [1 + 1j, -1 + 1j, -1 - 1j, 1 - 1j]), "QPSK points")
    q16 = mapping.map_cells(np.array([[0, 0, 0, 0], [1, 1, 1, 1], [0, 1, 1, 0]]), "16qam")
    chk.check(np.allclose(q16 * np.sqrt(10), [3 + 3j, -1 - 1j, 1 - 3j]), "16QAM points")
    q64 = mapping.map_cells(np.array([[0, 0, 0, 0, 0, 0], [1, 1, 1, 1, 1, 1], [0, 0, 1, 0, 1, 1]]),
                            "64qam")
    chk.check(np.allclose(q64 * np.sqrt(42), [7 + 7j, -3 - 3j, 3 + 5j]), "64QAM points")

    # DQPSK: differential against the previous symbol's cell
    width = 50
    b = rng.integers(0, 2, (width * 20, 2), dtype=np.uint8)
    steps = mapping.map_cells(b, "dqpsk")
    cells, _ = mapping.dqpsk_modulate(steps, width)
    soft = mapping.dqpsk_demodulate(cells, width)
    chk.check(np.array_equal(soft[width:] < 0, b[width:].astype(bool)), "DQPSK round trip")
    chk.finish()


if __name__ == "__main__":
    main()
