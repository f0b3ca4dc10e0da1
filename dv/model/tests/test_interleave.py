#!/usr/bin/env python3
"""Time and frequency interleavers against their inverses, and two chain runs
with time interleaving: mode 1 with layers of different interleaving lengths
reassembled into a whole multiplex frame, and mode 3 with I = 1."""

import numpy as np

from common import Checker

from zkmodel import channel, files, interleave, receiver, tables, transmitter
from zkmodel import params as P


def main():
    chk = Checker("test_interleave")
    rng = np.random.default_rng(21)

    # time interleaving: every carrier sees exactly a whole number of frames
    for mode in (1, 2, 3):
        nc = P.seg_data_carriers(mode)
        factors = tables.ti_factor(mode)
        chk.check(np.array_equal(np.bincount(factors[:96], minlength=96), np.ones(96)),
                  f"mode {mode}: mi is not a permutation of 0..95 per 96 carriers")
        for code in range(4):
            cfg = P.Config(mode, 0, [P.Layer("qpsk", "1/2", code, 2), P.Layer("qpsk", "1/2", 0, 11)])
            length = cfg.ti_length(0)
            total = cfg.ti_frames(0) * P.SYMBOLS_PER_FRAME
            nsym = total + 8
            cells = rng.normal(size=(nsym, 2 * nc)) + 1j * rng.normal(size=(nsym, 2 * nc))
            tx = interleave.time_interleave(cells, cfg, 0)
            rx = interleave.time_deinterleave(tx, cfg, 0)
            chk.check(np.array_equal(rx[total:], cells[:nsym - total]),
                      f"mode {mode} code {code}: deinterleaving is not a {total}-symbol delay")
            region = length * tables.tdi_factor(mode).sum()
            chk.check(region <= 72960, f"mode {mode} code {code}: delay cells {region} per segment")
            if code == 3:
                chk.check(region == 72960, f"mode {mode}: longest interleaving uses {region} cells")
            if length:
                impulse = np.zeros((nsym, 2 * nc))
                impulse[0] = 1
                out = interleave.time_interleave(impulse, cfg, 0)
                delays = out.argmax(axis=0)
                expect = np.tile(length * factors + cfg.ti_adjust(0), 2)
                chk.check(np.array_equal(delays, expect), f"mode {mode} code {code}: carrier delays")

    # frequency interleaving
    layouts = [
        [P.Layer("qpsk", "1/2", 0, 13)],
        [P.Layer("qpsk", "1/2", 0, 1), P.Layer("64qam", "3/4", 0, 12)],
        [P.Layer("dqpsk", "1/2", 0, 3), P.Layer("16qam", "3/4", 0, 5), P.Layer("64qam", "3/4", 0, 5)],
        [P.Layer("dqpsk", "1/2", 0, 1), P.Layer("dqpsk", "3/4", 0, 4), P.Layer("qpsk", "3/4", 0, 8)],
    ]
    for mode in (1, 2, 3):
        nc = P.seg_data_carriers(mode)
        for k, layers in enumerate(layouts):
            cfg = P.Config(mode, 0, layers, partial=layers[0].segments == 1)
            perm = interleave.frequency_permutation(cfg)
            chk.check(np.array_equal(np.sort(perm), np.arange(13 * nc)),
                      f"mode {mode} layout {k}: not a permutation")
            sym = rng.normal(size=(3, 13 * nc)) + 1j * rng.normal(size=(3, 13 * nc))
            back = interleave.frequency_deinterleave(interleave.frequency_interleave(sym, cfg), cfg)
            chk.check(np.array_equal(back, sym), f"mode {mode} layout {k}: inverse")
            src_seg = perm // nc
            coherent = np.array(cfg.segment_coherent())
            dst_seg = np.arange(13 * nc) // nc
            chk.check(np.array_equal(coherent[src_seg], coherent[dst_seg]),
                      f"mode {mode} layout {k}: cells cross between coherent and differential")
            if cfg.partial:
                chk.check(np.all((src_seg == 0) == (dst_seg == 0)),
                          f"mode {mode} layout {k}: partial-reception segment mixed")
            seg1 = src_seg[nc:2 * nc]
            if cfg.partial or not coherent[1] == coherent[2]:
                continue
            chk.check(np.unique(seg1).size > 1, f"mode {mode} layout {k}: no inter-segment mixing")

    # chain: layer A at I = 4 (two frames), layer B without, a whole frame
    cfg = P.Config(1, 1, [P.Layer("qpsk", "1/2", 1, 1), P.Layer("16qam", "1/2", 0, 12)], True)
    nsym = 4 * P.SYMBOLS_PER_FRAME + 6
    tx = transmitter.Transmitter(cfg, seed=4)
    sent = tx.run(nsym)
    noisy, _ = channel.awgn(sent.samples, 30.0, cfg.mode, rng)
    got = receiver.Receiver(cfg).run(noisy, nsym)
    for index in range(2):
        ref = tx.layer_packets(sent.frames, index)
        wrong = [k for k, (d, _) in got.layers[index].items() if not np.array_equal(d, ref[k])]
        chk.check(not wrong, f"mode 1 layer {'AB'[index]}: {len(wrong)} packets differ")
        print(f"mode 1 layer {'AB'[index]}: {len(got.layers[index])} packets compared")
    ts, errors = receiver.reassemble(cfg, sent.slot_map, got.layers, 0)
    chk.check(ts is not None, "multiplex frame 0 incomplete")
    if ts is not None:
        chk.check(np.array_equal(ts, sent.frames[0]), "multiplex frame 0 differs from the sent TS")
        chk.check(not errors.any(), "multiplex frame 0 has error flags")
        user = np.where(sent.slot_map == 3, 3, sent.slot_map)
        files.write_ts(chk.out / "frame0.ts", ts, user)
        data, back_user = files.read_ts(chk.out / "frame0.ts")
        chk.check(np.array_equal(data, ts) and np.array_equal(back_user, user), "TS file round trip")

    # sample file round trip on the end of the received signal
    tail = noisy[-5000:]
    files.write_samples(chk.out / "samples.txt", tail, reference_power=np.mean(np.abs(tail) ** 2))
    back = files.read_samples(chk.out / "samples.txt")
    i, q, _ = files.quantize(tail, reference_power=np.mean(np.abs(tail) ** 2))
    chk.check(np.array_equal(back, i + 1j * q), "sample file round trip")

    # chain: mode 3 with I = 1 (109 adjustment symbols)
    cfg = P.Config(3, 3, [P.Layer("qpsk", "1/2", 1, 13)])
    nsym = P.SYMBOLS_PER_FRAME + 24
    tx = transmitter.Transmitter(cfg, seed=5)
    sent = tx.run(nsym)
    noisy, _ = channel.awgn(sent.samples, 30.0, cfg.mode, rng)
    got = receiver.Receiver(cfg).run(noisy, nsym)
    ref = tx.layer_packets(sent.frames, 0)
    wrong = [k for k, (d, _) in got.layers[0].items() if not np.array_equal(d, ref[k])]
    print(f"mode 3 I = 1: {len(got.layers[0])} packets compared")
    chk.check(len(got.layers[0]) >= 50, "mode 3 I = 1: too few packets")
    chk.check(not wrong, f"mode 3 I = 1: {len(wrong)} packets differ")
    chk.finish()


if __name__ == "__main__":
    main()
