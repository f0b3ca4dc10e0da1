#!/usr/bin/env python3
"""Write the input and expected files of one case from dv/tests/cases."""

import argparse
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from zkmodel import channel, chest, files, receiver, tables, transmitter  # noqa: E402
from zkmodel import params as P  # noqa: E402


def make_config(spec, mode, gi):
    layers = [P.Layer(l["modulation"], l["rate"], l.get("interleave", 0), l["segments"])
              for l in spec["layers"]]
    return P.Config(mode, gi, layers, spec.get("partial", False))


def load_case(path):
    case = json.loads(pathlib.Path(path).read_text())
    return case, make_config(case, case["mode"], case["gi"])


def switch_config(case):
    if "switch" not in case:
        return None, None
    return case["switch"]["frame"], make_config(case["switch"], case["mode"], case["gi"])


def changed_layers(old, new):
    return [i for i in range(3)
            if i >= len(old.layers) or i >= len(new.layers) or old.layers[i] != new.layers[i]
            or old.layer_segments(i) != new.layer_segments(i)]


def delivered(cfg, start, end):
    """Per layer, the first and last multiplex frame delivered whole from
    received symbols start to end: the delay lines fill first, then received
    frame r delivers multiplex frame r - 1 - the largest interleaving delay."""
    last_rx_frame = end // P.SYMBOLS_PER_FRAME - 1
    out = []
    for i in range(len(cfg.layers)):
        fill = 95 * cfg.ti_length(i) + int(np.ceil((12 * P.RS_BYTES + 64) / cfg.tsp_per_frame(i)
                                                   * P.SYMBOLS_PER_FRAME / P.RS_BYTES)) + 1
        rx_frame = -(-(start + fill) // P.SYMBOLS_PER_FRAME)
        out.append((rx_frame - 1 - cfg.max_ti_frames(), last_rx_frame - 1 - cfg.max_ti_frames()))
    return out


def compare(got, frames, slot_map_of, layers):
    """Packets compared and wrong, over the given layers of a receiver run."""
    compared = wrong = 0
    for index in layers:
        for (g, k), (data, _) in got.layers[index].items():
            compared += 1
            wrong += not np.array_equal(data, frames[g][slot_map_of(g) == index][k])
    return compared, wrong


def apply_channel(case, cfg, samples, rng):
    """Channel of the case. Returns the samples, the unfaded signal power and
    the true response per symbol and carrier (None without multipath)."""
    spec = case.get("channel", {})
    power = float(np.mean(np.abs(samples) ** 2))
    x = samples
    response = None
    if "profile" in spec or "paths" in spec:
        if "profile" in spec:
            powers, delays = channel.PROFILES[spec["profile"]]
        else:
            powers, delays = zip(*spec["paths"])
        gains = channel.path_gains(powers, spec.get("phases"))
        fading = None
        if spec.get("doppler_hz", 0):
            fading = channel.Fading(spec["doppler_hz"], len(powers), rng)
        x = channel.multipath(x, gains, delays, fading)
        response = channel.symbol_response(cfg, gains, delays, fading, case["symbols"])
    if "handover" in spec:
        step = spec["handover"]
        length = P.symbol_samples(cfg.mode, cfg.gi)
        x = channel.delay_step(x, (step["symbol"] - case.get("first_symbol", 0)) * length,
                               step["delay"])
    if spec.get("ppm", 0):
        x = channel.resample(x, spec["ppm"])
    if spec.get("cfo_hz", 0):
        x = channel.carrier_offset(x, spec["cfo_hz"])
    if "impulse" in spec:
        imp = spec["impulse"]
        length = P.symbol_samples(cfg.mode, cfg.gi)
        start = (imp["symbol"] - case.get("first_symbol", 0)) * length
        x = channel.impulse_burst(x, start, imp.get("symbols", 2) * length,
                                  imp.get("power_db", 20.0), rng, power)
    if "fade" in spec:
        fade = spec["fade"]
        length = P.symbol_samples(cfg.mode, cfg.gi)
        start = (fade["symbol"] - case.get("first_symbol", 0)) * length
        x = x.copy()
        x[start:start + fade.get("symbols", 1) * length] *= 10.0 ** (fade["db"] / 20)
    if "cn_db" in spec:
        x, _ = channel.awgn(x, spec["cn_db"], cfg.mode, rng, power)
    return x, power, response


def model_handles(case):
    spec = case.get("channel", {})
    return not spec.get("ppm", 0) and not spec.get("cfo_hz", 0)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--cells", action="store_true", help="also write equalized cells")
    parser.add_argument("--channel", action="store_true", help="also write the true channel")
    parser.add_argument("--sent", action="store_true",
                        help="also write every multiplex frame sent, whole or not, to sent.ts")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    case, cfg = load_case(args.case)
    rng = np.random.default_rng(case.get("seed", 1))
    first = case.get("first_symbol", 0)
    nsym = case["symbols"]

    switch_frame, new = switch_config(case)
    seed = case.get("seed", 1)
    if new is None:
        sent = transmitter.Transmitter(cfg, seed=seed).run(nsym, first)
        slot_map_of = lambda g: sent.slot_map
        maps = [sent.slot_map]
    else:
        sent = transmitter.transmit_with_switch(cfg, new, switch_frame, nsym, first, seed)
        slot_map_of = lambda g: sent.slot_maps["new" if g >= sent.first_new_frame else "old"]
        maps = [sent.slot_maps["old"], sent.slot_maps["new"]]
    samples, power, response = apply_channel(case, cfg, sent.samples, rng)
    if args.channel and response is not None:
        files.write_channel(out / "channel.txt", response, first)
    meta = {"mode": cfg.mode, "gi": cfg.gi, "first_symbol": first, "symbols": nsym,
            "case": pathlib.Path(args.case).name}
    clipped = files.write_samples(out / "samples.txt", samples, meta, reference_power=power)

    # expected frames, and layers left unchecked while they restart
    end = first + nsym
    unchecked = {}
    if new is None:
        spans = delivered(cfg, first, end)
    else:
        edge = switch_frame * P.SYMBOLS_PER_FRAME
        spans = [(lo, None) for lo, _ in delivered(cfg, first, edge)]
        after = delivered(new, edge, end)
        spans = [(spans[i][0] if i < len(spans) else after[i][0], after[i][1])
                 for i in range(len(after))]
        for i in changed_layers(cfg, new):
            if i < len(after):
                for g in range(sent.first_new_frame, after[i][0]):
                    unchecked.setdefault(g, []).append(i)
    frames = [f for f in sorted(sent.frames)
              if max(lo for lo, _ in spans) <= f <= min(hi for _, hi in spans)]
    if frames:
        user = [np.where(slot_map_of(f) == 3, 3, slot_map_of(f)) for f in frames]
        files.write_ts(out / "expected.ts", np.concatenate([sent.frames[f] for f in frames]),
                       np.concatenate(user))
    sent_frames = sorted(sent.frames)
    if args.sent:
        user = [np.where(slot_map_of(f) == 3, 3, slot_map_of(f)) for f in sent_frames]
        files.write_ts(out / "sent.ts", np.concatenate([sent.frames[f] for f in sent_frames]),
                       np.concatenate(user))
    with open(out / "tables.txt", "w") as f:
        for name, entries in tables.table_contents(cfg).items():
            if name == "TABLE_SLOT_MAP":
                entries = [(8192 * bank + s, int(v)) for bank, m in enumerate(maps)
                           for s, v in enumerate(m)]
            for index, data in entries:
                f.write(f"{name} {index:04x} {data:08x}\n")

    summary = {"clipped_samples": clipped, "expected_frames": frames,
               "unchecked_layers": {str(g): v for g, v in unchecked.items() if g in frames},
               "slots_per_frame": int(maps[0].size), "model_receiver": "not run"}
    if args.sent:
        summary["sent_frames"] = sent_frames
    if model_handles(case):
        ratio = 4.0 if "impulse" in case.get("channel", {}) else None
        rx = receiver.Receiver(cfg, impulse_ratio=ratio)
        if new is None:
            got = rx.run(samples, nsym, 0, first)
            compared, wrong = compare(got, sent.frames, slot_map_of, range(len(cfg.layers)))
        else:
            # unchanged layers across the switch with the old set, the others
            # before and after it with their own sets
            keep = [i for i in range(len(cfg.layers)) if i not in changed_layers(cfg, new)]
            length = P.symbol_samples(cfg.mode, cfg.gi)
            split = edge - first
            compared, wrong = compare(rx.run(samples, nsym, 0, first, layers=keep),
                                      sent.frames, slot_map_of, keep)
            moved = changed_layers(cfg, new)
            c1, w1 = compare(rx.run(samples[:split * length], split, 0, first, layers=moved),
                             sent.frames, slot_map_of, [i for i in moved if i < len(cfg.layers)])
            rx_new = receiver.Receiver(new, impulse_ratio=ratio)
            c2, w2 = compare(rx_new.run(samples, nsym - split, split * length, edge, layers=moved),
                             sent.frames, slot_map_of, [i for i in moved if i < len(new.layers)])
            compared, wrong = compared + c1 + c2, wrong + w1 + w2
        summary["model_receiver"] = {"packets": compared, "wrong": wrong}
        if response is not None:
            y = rx.front_end(samples, nsym, 0, first)[0]
            mask = np.zeros(y.shape, bool)
            for row in range(4, nsym - 4):
                mask[row, rx.geometry.data_index[(first + row) % 4].reshape(-1)] = True
            summary["model_sdr_db"] = {
                method: round(float(chest.sdr_db(
                    response, chest.estimate(y, rx.geometry, first, method, skip=rx.flags), mask)), 2)
                for method in ("paths", "sinc8")}
        if args.cells:
            y, _, z, wts = rx.front_end(samples, nsym, 0, first)
            cells, weights = rx.data_cells(y, z, wts, first)
            files.write_cells(out / "cells.txt", [(first + n, cells[n], weights[n])
                                                  for n in range(nsym)])
    (out / "case.json").write_text(json.dumps(summary, indent=1))
    print(json.dumps(summary))
    if case.get("model_decodes", False):
        result = summary["model_receiver"]
        if not isinstance(result, dict) or result["wrong"] or not result["packets"]:
            print("model receiver did not decode the case")
            sys.exit(1)


if __name__ == "__main__":
    main()
