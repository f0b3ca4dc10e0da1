#!/usr/bin/env python3
"""zk_demap and zk_vit at the top level against their bit-true models.

The bench logs the cells accepted by zk_demap, the steps it hands to zk_vit
and the bytes zk_vit delivers. zk_demap's model is run on the logged cells
and zk_vit's on the logged steps, so each unit is checked on exactly the
input it saw. Only the section after the last reset is checked.
"""

import argparse
import json
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import make_case  # noqa: E402
from zkmodel import apb  # noqa: E402
from zkmodel import params as P  # noqa: E402
from zkmodel.bittrue import demap as bt_demap  # noqa: E402
from zkmodel.bittrue import vit as bt_vit  # noqa: E402

# steps that may still be inside zk_demap when the logs close
IN_FLIGHT_STEPS = 64

# DR-01 allowance of doc/demap.rst: LLRs changed by the +-127 cell limit
CELL_LIMIT = 127
LIMIT_SHARE = 0.01


def last_section(path):
    rows = []
    for line in pathlib.Path(path).read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "d":
            rows = []
        else:
            rows.append((fields[0], [int(v) for v in fields[1:]]))
    return rows


def replay_demap(rows, cfg):
    model = bt_demap.Demap(3, mode=cfg.mode - 1)
    table = apb.all_tables(cfg)
    for index, data in table["TABLE_QAM64_DELAY"]:
        model.table(True, bt_demap.TABLE_QAM64_DELAY, index, data)
    for index, data in table["TABLE_DQPSK_MAP"]:
        model.table(True, bt_demap.TABLE_DQPSK_MAP, index, data)
    steps = [[] for _ in range(3)]
    restarts = 0
    started = False
    for kind, v in rows:
        if kind == "r":
            # the pulses that come with the release are expected
            restarts += started
            for layer in range(3):
                if v[0] >> layer & 1:
                    model.restart(layer)
            continue
        started = True
        layer, frame_start, epoch, valid, i, q, csi = v[:7]
        for index in range(3):
            model.set_param(epoch & 1, index, *v[7 + 3 * index:10 + 3 * index])
        for step in model.cell(layer, frame_start, epoch, valid, i, q, csi):
            steps[step[0]].append(tuple(step[1:5]))
    return steps, restarts


def cell_ranges(rows, layers):
    """Per layer, valid coherent cells, axis values at the cell limit, coded
    bits, and the LLRs that the limit may have changed. The cell before the
    limit is not seen at the top, but beyond the limit an LLR only grows in
    magnitude up to 7, so an LLR can have changed only where the limit value
    and a value far beyond it give different LLRs. The count is a bound."""
    far = 16 * CELL_LIMIT
    out = {}
    for kind, v in rows:
        if kind != "c":
            continue
        layer, _, _, valid, i, q, csi = v[:7]
        modulation = v[7 + 3 * layer]
        if layer >= layers or not valid or modulation not in bt_demap.AXIS \
                or modulation == bt_demap.MOD_DQPSK:
            continue
        stats = out.setdefault(layer, [0, 0, 0, 0])
        stats[0] += 1
        bits = bt_demap.BITS[modulation] // 2
        for value in (i, q):
            stats[2] += bits
            if abs(value) < CELL_LIMIT:
                continue
            stats[1] += 1
            beyond = far if value > 0 else -far
            stats[3] += sum(bt_demap.llr(value, k, modulation, csi, 1)
                            != bt_demap.llr(beyond, k, modulation, csi, 1) for k in range(bits))
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--case", required=True)
    args = parser.parse_args()
    folder = pathlib.Path(args.dir)
    case = json.loads(pathlib.Path(args.case).read_text())
    cfg = make_case.make_config(case, case["mode"], case["gi"])
    errors = []

    # zk_demap: every step of a layer in order; a few may not have left yet
    expected, restarts = replay_demap(last_section(folder / "demap_in.txt"), cfg)
    out_rows = last_section(folder / "demap_out.txt")
    seen = [[] for _ in range(3)]
    vit_restarts = 0
    for kind, v in out_rows:
        if kind == "r":
            vit_restarts += any(seen)
            continue
        layer, frame_start, epoch, valid, g1, g2 = v
        if not valid:
            errors.append(f"zk_demap: layer {layer} step {len(seen[layer])} has valid low")
        seen[layer].append((frame_start, epoch, g1, g2))
    if restarts or vit_restarts:
        errors.append(f"{restarts} zk_demap and {vit_restarts} zk_vit restart pulses, none expected")
    for layer in range(len(cfg.layers)):
        want = expected[layer]
        got = seen[layer]
        frame_steps = cfg.tsp_per_frame(layer) * P.RS_BYTES * 8
        wrong = [n for n, (a, b) in enumerate(zip(got, want)) if a != b]
        for n in wrong[:5]:
            errors.append(f"zk_demap layer {layer} step {n}: (frame_start, epoch, g1, g2) "
                          f"{got[n]}, model {want[n]}")
        if len(got) > len(want) or len(want) - len(got) > IN_FLIGHT_STEPS:
            errors.append(f"zk_demap layer {layer}: {len(got)} steps, model {len(want)}")
        if len(got) < frame_steps:
            errors.append(f"zk_demap layer {layer}: {len(got)} steps, fewer than a frame "
                          f"({frame_steps})")
        print(f"zk_demap layer {layer}: {len(got)} steps compared, {len(wrong)} differ, "
              f"model {len(want)}")

        # zk_vit on the steps it was given
        g1 = [s[2] for s in got]
        g2 = [s[3] for s in got]
        data, tags = bt_vit.decode_layer(g1, g2, [s[0] for s in got], [s[1] for s in got],
                                         layer=layer)
        bytes_seen = [v for kind, v in last_section(folder / "vit_out.txt")
                      if kind == "b" and v[0] == layer]
        frame_bytes = cfg.tsp_per_frame(layer) * P.RS_BYTES
        bad = 0
        for n, (_, frame_start, epoch, valid, byte) in enumerate(bytes_seen):
            if n >= data.size:
                errors.append(f"zk_vit layer {layer}: byte {n} beyond the model's "
                              f"{data.size}")
                break
            tag = tags[n]
            if (byte, bool(frame_start), epoch, valid) != (int(data[n]), tag.frame_start,
                                                            tag.epoch, 1):
                bad += 1
                if bad <= 5:
                    errors.append(f"zk_vit layer {layer} byte {n}: {byte:#04x} frame_start "
                                  f"{frame_start} epoch {epoch} valid {valid}, model "
                                  f"{int(data[n]):#04x} {int(tag.frame_start)} {tag.epoch}")
        if len(bytes_seen) < frame_bytes:
            errors.append(f"zk_vit layer {layer}: {len(bytes_seen)} bytes, fewer than a frame "
                          f"({frame_bytes})")
        if data.size - len(bytes_seen) > 4 * bt_vit.BYTES_PER_BLOCK:
            errors.append(f"zk_vit layer {layer}: {len(bytes_seen)} bytes out, the model "
                          f"decodes {data.size} from the same steps")
        print(f"zk_vit layer {layer}: {len(bytes_seen)} bytes compared, {bad} differ, "
              f"model {data.size}")

    # DR-01 range of the cells zk_demap took
    ranges = cell_ranges(last_section(folder / "demap_in.txt"), len(cfg.layers))
    for layer, spec in enumerate(cfg.layers):
        if spec.modulation != "dqpsk" and layer not in ranges:
            errors.append(f"DR-01 layer {layer}: no valid coherent cell logged")
    for layer, (cells, at_limit, bits, changed) in sorted(ranges.items()):
        share = changed / bits
        print(f"DR-01 layer {layer}: {cells} cells, {at_limit / (2 * cells):.3%} of axis values "
              f"at +-{CELL_LIMIT}, at most {share:.3%} of {bits} LLRs changed by the limit "
              f"(allowed {LIMIT_SHARE:.0%})")
        if share > LIMIT_SHARE:
            errors.append(f"DR-01 layer {layer}: up to {share:.3%} of the LLRs changed by the "
                          f"cell limit, more than {LIMIT_SHARE:.0%}")

    for line in errors:
        print("unit check:", line)
    if errors:
        sys.exit(1)
    print("unit check: zk_demap and zk_vit equal to the bit-true models")


if __name__ == "__main__":
    main()
