#!/usr/bin/env python3
"""Checks at the end of the zk_demod lock and MER tests.

--mer: every MER_A..C reading the bench logged in mer_read.txt against the
MER of the double-precision receiver on the same 12-bit samples, over the
symbols before the reading. --ts: the layer-A packets on the TS port, in
order and with their error flags, against zk_rs's model fed with the bytes
that zk_vit delivered (vit_out.txt), so that the packets RS cannot correct
at a low C/N are predicted and not excused.
"""

import argparse
import json
import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import make_case  # noqa: E402
from zkmodel import apb, files, mapping, receiver  # noqa: E402
from zkmodel import params as P  # noqa: E402
from zkmodel.bittrue import chain  # noqa: E402
from check_mod import last_section  # noqa: E402

MER_TOLERANCE_DB = 0.5
MER_CELLS = 4096
# symbols from a reading back to the last cells it can hold, for the FFT,
# the time interpolation of zk_chest and frequency deinterleaving
MER_LATENCY_SYMBOLS = 5
# symbols on each side of a model window, where its channel estimate lacks pilots
EDGE_SYMBOLS = 8


def mer_check(folder, case, cfg, errors):
    readings = []
    for line in (folder / "mer_read.txt").read_text().splitlines():
        fields = line.split()
        if fields:
            readings.append((int(fields[0]), [int(v, 16) for v in fields[1:4]]))
    if not readings:
        errors.append("mer: no MER reading logged")
        return
    first = case["first_symbol"]
    length = P.symbol_samples(cfg.mode, cfg.gi)
    samples = files.read_samples(folder / "samples.txt")
    total = samples.size // length
    rx = receiver.Receiver(cfg)
    for symbol, values in readings:
        for index, layer in enumerate(cfg.layers):
            if not layer.coherent():
                continue
            span = math.ceil(MER_CELLS / cfg.cells_per_symbol(index)) + 1
            end = symbol - MER_LATENCY_SYMBOLS
            start = end - span
            lo = start - EDGE_SYMBOLS - first
            hi = end + EDGE_SYMBOLS - first
            if lo < 0 or hi > total:
                errors.append(f"mer: reading at symbol {symbol} needs symbols {start} to {end} "
                              f"with {EDGE_SYMBOLS} on each side, outside the samples")
                continue
            y, _, z, weight = rx.front_end(samples, hi - lo, lo * length, first + lo)
            cells, weights = rx.data_cells(y, z, weight, first + lo)
            segments = cfg.layer_segments(index)
            width = P.seg_data_carriers(cfg.mode)
            columns = slice(segments[0] * width, (segments[-1] + 1) * width)
            rows = slice(EDGE_SYMBOLS, EDGE_SYMBOLS + span)
            model = mapping.mer_db(cells[rows, columns], weights[rows, columns], layer.modulation)
            seen = values[index] / 256
            verdict = "ok" if abs(seen - model) <= MER_TOLERANCE_DB else "OFF"
            print(f"mer: symbol {symbol} layer {'ABC'[index]} {layer.modulation}: MER register "
                  f"0x{values[index]:04x} = {seen:.2f} dB, model {model:.2f} dB over symbols "
                  f"{start} to {end - 1}, {verdict}")
            if verdict != "ok":
                errors.append(f"mer: layer {'ABC'[index]} reads {seen:.2f} dB at symbol {symbol}, "
                              f"model {model:.2f} dB, more than {MER_TOLERANCE_DB} dB apart")
        for index in range(len(cfg.layers), 3):
            if values[index] != 0:
                errors.append(f"mer: unused layer {'ABC'[index]} reads 0x{values[index]:04x}")


def ts_packets(path):
    """(bytes, tuser) of every packet on the port."""
    out = []
    data = []
    for line in pathlib.Path(path).read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        data.append(int(fields[0], 16))
        if int(fields[2]):
            if len(data) != P.TSP_BYTES:
                raise SystemExit(f"ts: a packet of {len(data)} bytes on the port")
            out.append((bytes(data), int(fields[1])))
            data = []
    return out


def ts_check(folder, cfg, errors):
    table = apb.all_tables(cfg)
    unit = chain.RsLayer(int(table["TABLE_ED_SEED"][0][1]))
    for kind, (layer, frame_start, epoch, _, byte) in last_section(folder / "vit_out.txt"):
        if kind == "b" and layer == 0:
            unit.byte(byte, frame_start, epoch)
    model = [(bytes(int(v) for v in word["packet"]), int(word["error"])) for word in unit.codewords]
    print(f"ts: zk_rs model gives {len(model)} packets of layer A from the zk_vit bytes, "
          f"{sum(e for _, e in model)} uncorrectable")

    packets = ts_packets(folder / "ts_out.txt")
    layer_a = [(data, user >> 2 & 1) for data, user in packets if user & 3 == 0]
    started = next((n for n, (_, user) in enumerate(packets) if user & 3 == 0), None)
    late = sum(1 for _, user in packets[started or 0:] if user == 7) if started is not None else 0
    clean = next((n for n, (_, error) in enumerate(layer_a) if not error), None)
    if clean is None:
        errors.append("ts: no error-free packet of layer A on the port")
        return
    found = [k for k, word in enumerate(model) if word == layer_a[clean]]
    if not found:
        errors.append(f"ts: layer-A packet {clean} is error-free but not among the model's packets")
        return
    offset = found[0] - clean
    compared = wrong = 0
    for n, packet in enumerate(layer_a):
        k = n + offset
        if k < 0:
            errors.append(f"ts: layer-A packet {n} comes before the model's first packet")
            continue
        if k >= len(model):
            errors.append(f"ts: layer-A packet {n} is past the model's {len(model)} packets")
            break
        compared += 1
        if packet != model[k]:
            wrong += 1
            if wrong <= 5:
                first = next(b for b in range(P.TSP_BYTES) if packet[0][b] != model[k][0][b]) \
                    if packet[0] != model[k][0] else None
                errors.append(f"ts: layer-A packet {n} (model packet {k}) error flag "
                              f"{packet[1]}, model {model[k][1]}, first wrong byte {first}")
    flagged = sum(e for _, e in layer_a)
    print(f"ts: {len(packets)} packets on the port, {len(layer_a)} of layer A from model packet "
          f"{offset}, {compared} compared, {wrong} differ, {flagged} flagged uncorrectable, "
          f"{late} late nulls after the first")
    if late:
        errors.append(f"ts: {late} late nulls after layer A's first packet")
    if compared < cfg.tsp_per_frame(0):
        errors.append(f"ts: {compared} packets compared, fewer than a frame "
                      f"({cfg.tsp_per_frame(0)})")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--case", required=True)
    parser.add_argument("--mer", action="store_true")
    parser.add_argument("--ts", action="store_true")
    args = parser.parse_args()
    folder = pathlib.Path(args.dir)
    case = json.loads(pathlib.Path(args.case).read_text())
    cfg = make_case.make_config(case, case["mode"], case["gi"])
    errors = []
    if args.mer:
        mer_check(folder, case, cfg, errors)
    if args.ts:
        ts_check(folder, cfg, errors)
    for line in errors:
        print("level check:", line)
    if errors or not (args.mer or args.ts):
        sys.exit(1)
    print("level check: passed")


if __name__ == "__main__":
    main()
