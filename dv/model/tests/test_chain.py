#!/usr/bin/env python3
"""Transmit, add noise at high C/N, quantize to 12 bits and receive.

Every mode is run with every guard interval and with every modulation and code
rate, three layers at a time, so the 20 modulation and rate pairs spread over
seven runs per mode and the guard intervals rotate over those runs. Each run
covers only part of a frame (enough symbols for at least 12 packets of the
slowest layer past the delay-line fill) with no time interleaving, to stay
within the time limit. Time interleaving is run through the whole chain in
test_interleave.py. A last run replaces the FFT and the Viterbi decoder by
their bit-true models, on 12-bit samples and 4-bit LLRs."""

import numpy as np

from common import Checker

from zkmodel import channel, files, transmitter, receiver
from zkmodel import params as P
from zkmodel.bittrue import fft as bittrue_fft
from zkmodel.bittrue import vit as bittrue_vit

CN_DB = 35.0
MIN_PACKETS = 12


def runs_for_mode(mode):
    coherent = [(m, r) for m in ("qpsk", "16qam", "64qam") for r in P.RATES]
    differential = [("dqpsk", r) for r in P.RATES]
    runs = []
    for j in range(7):
        if j < 5:
            a = P.Layer(*differential[j], 0, 3)
            partial = False
        else:
            a = P.Layer(*coherent.pop(), 0, 1 if j == 5 else 3)
            partial = j == 5
        b = P.Layer(*coherent.pop(), 0, 6 if partial else 5)
        c = P.Layer(*(coherent.pop() if coherent else ("64qam", "7/8")), 0, 6 if partial else 5)
        runs.append(P.Config(mode, j % 4, [a, b, c], partial))
    assert not coherent
    return runs


def symbols_needed(cfg):
    slowest = min(cfg.tsp_per_frame(i) for i in range(len(cfg.layers)))
    fill_packets = 14
    return int(np.ceil((fill_packets + MIN_PACKETS) * P.SYMBOLS_PER_FRAME / slowest)) + 2


def quantized_viterbi(llr_x, llr_y):
    """Bit-true decoder on LLRs scaled to a mean magnitude of 3 and clipped."""
    scale = 3.0 / max(np.mean(np.abs(np.concatenate([llr_x, llr_y]))), 1e-12)
    q = lambda v: np.clip(np.rint(v * scale), -7, 7).astype(np.int64)
    return bittrue_vit.decode_steps(q(llr_x), q(llr_y))


def bittrue_fft_rows(windows):
    """Bit-true FFT of each window of integer samples, block exponent applied."""
    out = np.empty(windows.shape, np.complex128)
    for row, w in enumerate(windows):
        re, im, exponent = bittrue_fft.zk_fft(np.rint(w.real), np.rint(w.imag), w.size)
        out[row] = (re + 1j * im) * 2.0 ** exponent
    return out


def main():
    chk = Checker("test_chain")
    rng = np.random.default_rng(11)
    seen = set()
    for mode in (1, 2, 3):
        for cfg in runs_for_mode(mode):
            nsym = symbols_needed(cfg)
            tx = transmitter.Transmitter(cfg, seed=mode * 100 + cfg.gi)
            sent = tx.run(nsym)
            noisy, _ = channel.awgn(sent.samples, CN_DB, mode, rng)
            i, q, clipped = files.quantize(noisy)
            chk.check(clipped < 1e-4 * i.size, f"mode {mode}: {clipped} samples clipped")
            rx = receiver.Receiver(cfg)
            got = rx.run(i + 1j * q, nsym)
            for index, layer in enumerate(cfg.layers):
                ref = tx.layer_packets(sent.frames, index)
                decoded = got.layers[index]
                wrong = [k for k, (d, _) in decoded.items() if not np.array_equal(d, ref[k])]
                corrected = sum(1 for _, c in decoded.values() if c != 0)
                name = (f"mode {mode} gi {cfg.gi} layer {'ABC'[index]} {layer.modulation} "
                        f"{layer.rate} x{layer.segments}{' partial' if cfg.partial and index == 0 else ''}")
                print(f"{name}: {nsym} symbols, {len(decoded)} packets, {len(wrong)} wrong, "
                      f"{corrected} with RS corrections")
                chk.check(len(decoded) >= MIN_PACKETS,
                          f"{name}: only {len(decoded)} packets compared")
                chk.check(not wrong, f"{name}: packets differ")
                chk.check(corrected == 0, f"{name}: Viterbi output had errors")
                seen.add((mode, cfg.gi))
                seen.add((mode, layer.modulation, layer.rate))
    cfg = P.Config(1, 1, [P.Layer("64qam", "7/8", 0, 1), P.Layer("qpsk", "1/2", 0, 12)], True)
    nsym = 120
    tx = transmitter.Transmitter(cfg, seed=77)
    sent = tx.run(nsym)
    noisy, _ = channel.awgn(sent.samples, CN_DB, 1, rng)
    i, q, _ = files.quantize(noisy)
    rx = receiver.Receiver(cfg, fft=bittrue_fft_rows, viterbi=quantized_viterbi)
    got = rx.run(i + 1j * q, nsym)
    for index in range(2):
        ref = tx.layer_packets(sent.frames, index)
        decoded = got.layers[index]
        wrong = sum(1 for k, (d, _) in decoded.items() if not np.array_equal(d, ref[k]))
        print(f"bit-true FFT and Viterbi, layer {'AB'[index]}: {len(decoded)} packets, "
              f"{wrong} wrong")
        chk.check(len(decoded) >= MIN_PACKETS and wrong == 0, f"bit-true units, layer {'AB'[index]}")

    for mode in (1, 2, 3):
        for gi in range(4):
            chk.check((mode, gi) in seen, f"mode {mode} gi {gi} not run")
        for m in P.MODULATIONS:
            for r in P.RATES:
                chk.check((mode, m, r) in seen, f"mode {mode} {m} {r} not run")
    chk.finish()


if __name__ == "__main__":
    main()
