#!/usr/bin/env python3
"""Countdown switch of layer B's modulation and segment count (and C's
segment count) while layer A streams. Layer A is received across the switch
with the old parameters, which still describe it, and B and C are received
before and after it with their own sets."""

import numpy as np

from common import Checker

from zkmodel import channel, receiver, tables, transmitter
from zkmodel import params as P
from zkmodel import tmcc as T

SWITCH_FRAME = 1


def main():
    chk = Checker("test_switch")
    rng = np.random.default_rng(41)
    old = P.Config(1, 1, [P.Layer("qpsk", "1/2", 0, 1), P.Layer("16qam", "3/4", 0, 6),
                          P.Layer("64qam", "3/4", 0, 6)], True)
    new = P.Config(1, 1, [P.Layer("qpsk", "1/2", 0, 1), P.Layer("qpsk", "2/3", 0, 8),
                          P.Layer("64qam", "3/4", 0, 4)], True)
    nsym = 3 * P.SYMBOLS_PER_FRAME + 6
    edge = SWITCH_FRAME * P.SYMBOLS_PER_FRAME
    sent = transmitter.transmit_with_switch(old, new, SWITCH_FRAME, nsym, seed=12)
    noisy, _ = channel.awgn(sent.samples, 30.0, 1, rng)
    first_new = sent.first_new_frame
    maps = lambda g: sent.slot_maps["new" if g >= first_new else "old"]

    def expected(layer, key):
        g, k = key
        return sent.frames[g][maps(g) == layer][k]

    # layer A over the whole span with the old set
    rx_old = receiver.Receiver(old)
    got_a = rx_old.run(noisy, nsym, layers=[0]).layers[0]
    wrong = [k for k, (d, _) in got_a.items() if not np.array_equal(d, expected(0, k))]
    per_frame = {g: sum(1 for f, _ in got_a if f == g) for g in (first_new - 1, first_new, first_new + 1)}
    print(f"layer A: {len(got_a)} packets, {len(wrong)} wrong, per frame {per_frame}")
    chk.check(not wrong, "layer A packets differ across the switch")
    chk.check(per_frame[first_new] == per_frame[first_new + 1] == old.tsp_per_frame(0),
              "layer A lost packets across the switch")

    # B and C before the switch with the old set, after it with the new set
    before = rx_old.run(noisy[:edge * P.symbol_samples(1, 1)], edge, layers=[1, 2])
    start = edge * P.symbol_samples(1, 1)
    rx_new = receiver.Receiver(new)
    after = rx_new.run(noisy, nsym - edge, start=start, first_symbol=edge, layers=[1, 2])
    for name, result, cfg in (("before", before, old), ("after", after, new)):
        for index in (1, 2):
            dec = result.layers[index]
            wrong = sum(1 for k, (d, _) in dec.items() if not np.array_equal(d, expected(index, k)))
            print(f"layer {'ABC'[index]} {name} the switch: {len(dec)} packets, {wrong} wrong")
            chk.check(len(dec) > 10 and wrong == 0, f"layer {'ABC'[index]} {name} the switch")
            if name == "after":
                whole = sum(1 for f, _ in dec if f == first_new + 1)
                chk.check(whole == cfg.tsp_per_frame(index),
                          f"layer {'ABC'[index]}: multiplex frame {first_new + 1} incomplete")

    # the first whole multiplex frame after the switch, new slot map
    layers = [got_a, after.layers[1], after.layers[2]]
    ts, errors = receiver.reassemble(new, tables.slot_map(new), layers, first_new + 1)
    chk.check(ts is not None and np.array_equal(ts, sent.frames[first_new + 1]),
              f"multiplex frame {first_new + 1} differs from the sent TS")

    # TMCC: countdown 0 with the next set, then the new current set
    y = rx_old.front_end(noisy, nsym)[0]
    decoded = rx_old.tmcc(y)
    for frame in range(3):
        bits, ok, fields = decoded[frame][True]
        current = T.config_from_parameters(fields["current"], 1, 1)
        nxt = T.config_from_parameters(fields["next"], 1, 1)
        if frame < SWITCH_FRAME:
            good = fields["countdown"] == SWITCH_FRAME - 1 - frame and current == old and nxt == new
        else:
            good = fields["countdown"] == 15 and current == new and nxt == new
        chk.check(ok and good, f"TMCC of frame {frame}: countdown {fields['countdown']}")
    chk.finish()


if __name__ == "__main__":
    main()
