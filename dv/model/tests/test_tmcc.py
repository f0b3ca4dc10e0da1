#!/usr/bin/env python3
"""TMCC encoding, parity, majority-logic correction and a DBPSK round trip
over two frames of mode 1 with coherent and differential segments."""

import numpy as np

from common import Checker

from zkmodel import channel, receiver, transmitter
from zkmodel import params as P
from zkmodel import tmcc as T


def poly_mod(a, b):
    db = b.bit_length() - 1
    while a and a.bit_length() - 1 >= db:
        a ^= b << (a.bit_length() - 1 - db)
    return a


def main():
    chk = Checker("test_tmcc")
    rng = np.random.default_rng(3)

    g = sum(1 << e for e in T.GENERATOR)
    chk.check(poly_mod((1 << 273) | 1, g) == 0, "g(x) does not divide x^273 + 1")
    diffs = sorted((a - b) % 273 for a in T.CHECK_SET for b in T.CHECK_SET if a != b)
    chk.check(diffs == list(range(1, 273)), "check set is not a perfect difference set")
    gvec = np.zeros(273, np.int64)
    gvec[list(T.GENERATOR)] = 1
    rows = np.array([np.roll(gvec, shift) for shift in range(191)])
    chk.check(not (rows[:, list(T.CHECK_SET)].sum(axis=1) % 2).any(),
              "check set not orthogonal to every x^j g(x)")

    configs = [
        P.Config(1, 1, [P.Layer("qpsk", "1/2", 2, 1), P.Layer("64qam", "3/4", 1, 12)], True),
        P.Config(2, 0, [P.Layer("dqpsk", "2/3", 3, 4), P.Layer("16qam", "5/6", 0, 9)]),
        P.Config(3, 3, [P.Layer("qpsk", "7/8", 1, 2), P.Layer("16qam", "1/2", 2, 4),
                        P.Layer("64qam", "2/3", 3, 7)]),
    ]
    for k, cfg in enumerate(configs):
        nxt = configs[(k + 1) % len(configs)]
        for frame in (0, 1):
            bits = T.frame_bits(cfg, frame, True, next_cfg=nxt, countdown=frame + 3)
            chk.check(bits.size == 204, "frame length")
            chk.check(not T.check_syndromes(bits).any(), f"config {k}: parity checks fail")
            fields = T.parse(bits)
            chk.check(fields["sync"] == frame % 2, f"config {k}: sync word of frame {frame}")
            chk.check(fields["countdown"] == frame + 3 and fields["segment_type"] == 0,
                      f"config {k}: countdown or segment type")
            back = T.config_from_parameters(fields["current"], cfg.mode, cfg.gi)
            chk.check(back == cfg, f"config {k}: current set does not round trip")
            back = T.config_from_parameters(fields["next"], nxt.mode, nxt.gi)
            chk.check(back == nxt, f"config {k}: next set does not round trip")
            chk.check(fields["reserved"] == 0x7FFF and fields["system"] == 0, "fixed fields")

    ref = T.frame_bits(configs[0], 0, False)
    chk.check(T.parse(ref)["segment_type"] == 7, "differential segment type")
    corrected = 0
    for trial in range(300):
        errors = trial % 9
        word = ref.copy()
        word[rng.choice(np.arange(20, 204), errors, replace=False)] ^= 1
        fixed, ok = T.correct(word)
        chk.check(ok and np.array_equal(fixed, ref), f"trial {trial}: {errors} errors not corrected")
        corrected += errors > 0
    beyond = 0
    for trial in range(50):
        word = ref.copy()
        word[rng.choice(np.arange(20, 204), 9 + trial % 8, replace=False)] ^= 1
        fixed, ok = T.correct(word)
        beyond += not ok
    print(f"{corrected} words with 1 to 8 errors corrected; {beyond} of 50 words with 9 to 16 "
          f"errors flagged (not a requirement)")

    # DBPSK over the air, two frames, a parameter change announced
    cfg = P.Config(1, 2, [P.Layer("dqpsk", "1/2", 0, 4), P.Layer("qpsk", "2/3", 0, 9)])
    nxt = P.Config(1, 2, [P.Layer("dqpsk", "1/2", 0, 2), P.Layer("16qam", "2/3", 0, 11)])
    sent_bits = {}

    def tmcc_bits(frame, coherent):
        bits = T.frame_bits(cfg, frame, coherent, next_cfg=nxt, countdown=14 - frame)
        sent_bits[(frame, coherent)] = bits
        return bits

    tx = transmitter.Transmitter(cfg, seed=9, tmcc_bits=tmcc_bits)
    nsym = 2 * P.SYMBOLS_PER_FRAME
    sent = tx.run(nsym)
    noisy, _ = channel.awgn(sent.samples, 8.0, cfg.mode, rng)
    rx = receiver.Receiver(cfg)
    y, _, _, _ = rx.front_end(noisy, nsym)
    decoded = rx.tmcc(y)
    chk.check(sorted(decoded) == [0, 1], "TMCC frames not decoded")
    for frame, result in decoded.items():
        for coherent, (bits, ok, fields) in result.items():
            want = sent_bits[(frame, coherent)]
            chk.check(ok and np.array_equal(bits[1:], want[1:]),
                      f"frame {frame} {'coherent' if coherent else 'differential'}: TMCC differs")
            chk.check(fields["sync"] == frame % 2 and fields["countdown"] == 14 - frame,
                      f"frame {frame}: sync or countdown")
            chk.check(T.config_from_parameters(fields["next"], 1, 2) == nxt, "next set over the air")
    chk.finish()


if __name__ == "__main__":
    main()
