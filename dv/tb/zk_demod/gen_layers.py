"""Inputs and expected outputs of the top tests of layer switches and of the
broadcast configuration, built on the hierarchical generator."""

import json
import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
MODEL = ROOT / "dv" / "model"
sys.path.insert(0, str(MODEL))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from zkmodel import files, mapping, receiver  # noqa: E402
from zkmodel import params as P  # noqa: E402
import gen_hier  # noqa: E402
from make_case import make_config  # noqa: E402

# options as in gen_hier, and:
#   layer_packets  compare until every layer has this many packets compared
#                  from its first delivered one, every earlier slot included
#   mer_symbols    model symbols (from the run's first) over which the MER of
#                  every layer is measured
# The model receiver decodes a layer that a switch keeps with the old set
# throughout, so it loses B once A's segments turn differential or coherent.
# The two DQPSK cases are therefore not gated on the model decoding them. Run
# on its own for each set, the model decodes A on both sides of the switch
# and B before it without error.
TESTS = {
    "hier_switch_a_dqpsk": dict(case="mode1_switch_a_dqpsk", first=184, symbols=1250,
                                from_frame=3, frames=3, packets=2 * 1056 + 200, first_decoded=2),
    "hier_switch_a_coherent": dict(case="mode1_switch_a_coherent", first=184, symbols=1250,
                                   from_frame=3, frames=3, packets=2 * 1056 + 200,
                                   first_decoded=2),
    "hier_switch_mixed_i2": dict(case="mode2_switch_mixed_i2", first=184, symbols=1250,
                                 from_frame=3, frames=2, packets=2112 + 300, first_decoded=2),
    "hier_broadcast": dict(case="mode3_broadcast", first=180, symbols=1250, from_frame=0,
                           frames=4, layer_packets=200, mer_symbols=(20, 84)),
}

MER_FIXED = 256


def read_settings(out):
    return [int(v) for v in (out / "hier.txt").read_text().split()]


def write_settings(out, settings):
    (out / "hier.txt").write_text(" ".join(str(v) for v in settings) + "\n")


def packet_users(out):
    rows = (out / "hier.ts").read_text().splitlines()
    return [int(rows[k].split()[1], 16) for k in range(0, len(rows), 188)]


def restart_care(spec, case, care, users, slots, first_listed):
    """A layer restarted by the switch starts again at the first frame-start
    cell that leaves zk_tdi valid, 95 I symbols after the switch for carrier 0
    (doc/tdi.rst), and delivers the frame that cell carries from its packet 11
    (doc/rs.rst). Its packets before are free."""
    switch = case["switch"]
    old, new = case["layers"], switch["layers"]
    lag = max(P.ti_frames(case["mode"], l.get("interleave", 0)) for l in new)
    first_new = switch["frame"] - 1 - lag
    for index, layer in enumerate(new):
        if index < len(old) and old[index] == layer:
            continue
        delay = 95 * P.TI_LENGTH[case["mode"]][layer.get("interleave", 0)]
        restart = switch["frame"] + -(-delay // P.SYMBOLS_PER_FRAME) - 1 - lag
        sent = 0
        for k, user in enumerate(users):
            frame = first_listed + k // slots
            if k % slots == 0:
                sent = 0
            if user != index:
                continue
            if first_new <= frame < restart or (frame == restart and sent < 11):
                care[k] = 0
            sent += 1


def first_care(spec, case, care, users, slots, first_listed):
    """Every layer compared from its packet 11 in the frame it starts with
    (gen_hier gives the frames of the list ahead of the model's first whole
    frame as free), the nulls of the slot map in every listed frame, and the
    limit where every layer has its packets compared."""
    start_frame = -(-spec["first"] // P.SYMBOLS_PER_FRAME)
    lag = max(P.ti_frames(case["mode"], l.get("interleave", 0)) for l in case["layers"])
    starts = []
    for layer in case["layers"]:
        delay = 95 * P.TI_LENGTH[case["mode"]][layer.get("interleave", 0)]
        starts.append(start_frame + -(-delay // P.SYMBOLS_PER_FRAME) - 1 - lag)
    counted = [0] * len(starts)
    sent = [0] * len(starts)
    limit = None
    for k, user in enumerate(users):
        frame = first_listed + k // slots
        if k % slots == 0:
            sent = [0] * len(starts)
        if user == 3:
            care[k] = 1
            continue
        if frame > starts[user] or (frame == starts[user] and sent[user] >= 11):
            care[k] = 1
            counted[user] += 1
        else:
            care[k] = 0
        sent[user] += 1
        if limit is None and min(counted) >= spec["layer_packets"]:
            limit = k + 1
    if limit is None:
        raise SystemExit(f"layer packets compared {counted}, {spec['layer_packets']} wanted")
    # the first compared data packet, which the output must reach first
    must_from = min(k for k, user in enumerate(users) if user < 3 and care[k] == 1)
    return must_from, limit, starts


def layer_mer(case, out, window):
    """MER of every layer from the double-precision receiver's equalized
    cells, as doc/chest.rst defines it: coherent cells of nonzero weight
    against the nearest point of the layer's own constellation, over the
    constellation's mean power."""
    cfg = make_config(case, case["mode"], case["gi"])
    samples = files.read_samples(out / "samples.txt")
    rx = receiver.Receiver(cfg)
    start, stop = window
    length = P.symbol_samples(cfg.mode, cfg.gi)
    nsym = stop - start
    first = case["first_symbol"] + start
    y, _, z, weight = rx.front_end(samples, nsym, start * length, first)
    cells, weights = rx.data_cells(y, z, weight, first)
    nc = P.seg_data_carriers(cfg.mode)
    result = []
    # the estimate at the window's edges has no pilots on one side
    inner = slice(4, nsym - 4)
    for index, layer in enumerate(cfg.layers):
        segs = cfg.layer_segments(index)
        c = cells[inner, segs[0] * nc:(segs[-1] + 1) * nc].reshape(-1)
        w = weights[inner, segs[0] * nc:(segs[-1] + 1) * nc].reshape(-1)
        c = c[w > 0] * mapping.NORM[layer.modulation]
        top = {"qpsk": 1, "16qam": 3, "64qam": 7}[layer.modulation]

        def nearest(v):
            return np.clip(2 * np.floor(v / 2) + 1, -top, top)

        e = c - (nearest(c.real) + 1j * nearest(c.imag))
        power = {"qpsk": 2.0, "16qam": 10.0, "64qam": 42.0}[layer.modulation]
        result.append(10 * math.log10(power / float(np.mean(np.abs(e) ** 2))))
    return result


def generate(test, out, helpers):
    spec = TESTS[test]
    gen_hier.TESTS[test] = {k: v for k, v in spec.items()
                            if k not in ("layer_packets", "mer_symbols")}
    if "layer_packets" in spec:
        gen_hier.TESTS[test]["packets"] = 1
    gen_hier.generate(test, out, helpers)

    case = json.loads((out / f"{spec['case']}.json").read_text())
    settings = read_settings(out)
    care = [int(v) for v in (out / "hier_care.txt").read_text().split()]
    users = packet_users(out)
    slots = json.loads((out / "case.json").read_text())["slots_per_frame"]
    count = len(users) // slots
    frames = json.loads((out / "case.json").read_text())["expected_frames"]
    taken = [f for f in frames if f >= spec["from_frame"]][:spec["frames"]]
    first_listed = taken[-1] + 1 - count

    if "switch" in case:
        restart_care(spec, case, care, users, slots, first_listed)
    if "layer_packets" in spec:
        must_from, limit, starts = first_care(spec, case, care, users, slots, first_listed)
        settings[8], settings[9] = must_from, limit
        print(f"{test}: layers start with multiplex frames {starts}, compared from packet "
              f"{must_from} to {limit - 1} of the list that starts with frame {first_listed}")
    write_settings(out, settings)
    (out / "hier_care.txt").write_text("".join(f"{c}\n" for c in care))

    if "mer_symbols" in spec:
        mer = layer_mer(case, out, spec["mer_symbols"])
        (out / "mer.txt").write_text(" ".join(str(round(m * MER_FIXED)) for m in mer) + "\n")
        print(f"{test}: model MER " + ", ".join(f"{m:.2f} dB" for m in mer))
