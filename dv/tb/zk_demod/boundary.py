#!/usr/bin/env python3
"""Compare the unit boundaries written by a zk_demod run (rtl_*.txt) with the
bit-true chain run on the same samples with the RTL's loop words, path
reports and open zk_vit bytes replayed (doc/model.rst, Bit-true chain).
Prints one line per boundary and exits 1 on any difference, on an RTL item
the model does not have, or on a boundary with nothing compared."""

import argparse
import json
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from zkmodel.bittrue import chain  # noqa: E402

SHOWN = 3


def rows(path):
    with open(path) as f:
        return [line.split() for line in f if line.strip() and not line.startswith("#")]


def number(text):
    return text if text == "x" else int(text)


def model_td(r):
    return [int(v) for v in r[2:7]]


def model_fft(r):
    return [int(v) for v in r[1:7]]


def model_cells(r):
    return [number(v) for v in r]


def model_tdi(r):
    return [number(v) for v in r[2:]]


def rtl_ints(r):
    return [int(v) for v in r]


class Boundary:
    def __init__(self, name):
        self.name = name
        self.compared = 0
        self.skipped = 0
        self.wrong = 0
        self.extra = 0
        self.notes = []

    def item(self, index, got, want, open_columns=()):
        """Compare one item; columns in open_columns or marked x are not
        compared."""
        differs = False
        for k, (a, b) in enumerate(zip(got, want)):
            if b == "x" or k in open_columns:
                continue
            if a != b:
                differs = True
        if open_columns or "x" in want:
            self.skipped += 1
        self.compared += 1
        if differs:
            self.wrong += 1
            if len(self.notes) < SHOWN:
                self.notes.append(f"item {index}: rtl {got}, model {want}")

    def stream(self, got, want, open_of=lambda w: ()):
        for k, g in enumerate(got):
            if k >= len(want):
                self.extra = len(got) - len(want)
                break
            self.item(k, g, want[k][0], open_of(want[k][1]))

    def line(self):
        state = "equal" if self.wrong == 0 and self.extra == 0 and self.compared else "DIFFERS"
        if not self.compared:
            state = "NOTHING COMPARED"
        text = (f"{self.name:14s} {state:16s} {self.compared:9d} items, {self.skipped} with open "
                f"values, {self.wrong} differ, {self.extra} beyond the model")
        return "\n".join([text] + ["    " + n for n in self.notes])

    def failed(self):
        return self.wrong != 0 or self.extra != 0 or self.compared == 0


def per_layer(items, layer_of):
    split = {}
    for item in items:
        split.setdefault(layer_of(item), []).append(item)
    return split


def compare(work, model):
    results = []

    # time domain and frequency domain, one stream each
    single = (("zk_sync>fft", "td", "sync.txt", model_td),
              ("zk_fft>pilot", "fft", "fft.txt", model_fft),
              ("zk_pilot>chest", "pilot", "pilot.txt", model_cells),
              ("zk_chest>fdi", "chest", "chest.txt", model_cells),
              ("zk_fdi>tdi", "fdi", "fdi.txt", model_cells))
    for name, rtl_name, model_name, convert in single:
        b = Boundary(name)
        got = [rtl_ints(r) for r in rows(work / f"rtl_{rtl_name}.txt")]
        want = [(convert(r), None) for r in rows(model / model_name)]
        b.stream(got, want)
        results.append(b)

    # per layer from zk_tdi on; the model's defined flag opens the values
    layered = (
        ("zk_tdi>demap", "tdi", lambda r: rtl_ints(r),
         [(model_tdi(r), None) for r in rows(model / "tdi.txt")], lambda w: ()),
        ("zk_demap>vit", "llr", lambda r: rtl_ints(r)[:3] + rtl_ints(r)[4:],
         [([int(r[0]), int(r[2]), int(r[3]), int(r[4]), int(r[5])], r[6] == "1")
          for r in rows(model / "llr.txt")], lambda d: () if d else (3, 4)),
        ("zk_vit>rs", "vit", lambda r: rtl_ints(r)[:4],
         [([int(r[0]), int(r[2], 16), int(r[3]), int(r[4])], r[5] == "1")
          for r in rows(model / "vit.txt")], lambda d: () if d else (1,)),
        ("zk_rs>ts", "rs", lambda r: rtl_ints(r),
         [([int(r[0]), int(r[3], 16), int(r[4]), int(r[5]), int(r[6]), int(r[7]), int(r[8])],
           r[9] == "1") for r in rows(model / "rs_out.txt")], lambda d: () if d else (1, 6)),
    )
    for name, rtl_name, convert, want, open_of in layered:
        got = [convert(r) for r in rows(work / f"rtl_{rtl_name}.txt")]
        got_layers = per_layer(got, lambda g: g[0])
        want_layers = per_layer(want, lambda w: w[0][0])
        for layer in sorted(set(got_layers) | set(want_layers)):
            b = Boundary(f"{name} {'ABC-'[layer]}")
            b.stream(got_layers.get(layer, []), want_layers.get(layer, []), open_of)
            if layer in want_layers or layer in got_layers:
                results.append(b)
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True)
    parser.add_argument("--case", required=True)
    parser.add_argument("--hysteresis", type=int, default=4)
    parser.add_argument("--optional", nargs="*", default=[],
                        help="boundaries that may have nothing to compare")
    args = parser.parse_args()
    work = pathlib.Path(args.work)
    model = work / "model"

    spec = json.loads(pathlib.Path(args.case).read_text())
    count = json.loads((work / "samples.txt.json").read_text())["samples"]
    words = np.loadtxt(work / "rtl_words.txt", dtype=np.int64, ndmin=2)
    if words.shape[0] == 0:
        raise SystemExit("boundary: no loop words written")
    # samples after the end of the run keep the last words
    words = np.concatenate((words[:count], np.repeat(words[-1:], max(0, count - len(words)), 0)))
    reports = [tuple(int(v) for v in r) for r in rows(work / "rtl_paths.txt")]
    print(f"boundary: {len(words)} words replayed, {len(reports)} path reports, "
          f"loop words from {words[:, 0].min()} to {words[:, 0].max()} (frequency), "
          f"{words[:, 1].min()} to {words[:, 1].max()} (ratio)", flush=True)
    vit_bytes = [[], [], []]
    for r in rows(work / "rtl_vit.txt"):
        vit_bytes[int(r[0])].append(int(r[1]))
    chain.run(spec, model, cfo_words=words[:, 0], sfo_words=words[:, 1], path_reports=reports,
              lock_hysteresis=args.hysteresis, vit_replay=vit_bytes)

    failed = False
    for b in compare(work, model):
        print(b.line())
        if b.failed() and not (b.compared == 0 and b.name.split()[0] in args.optional):
            failed = True
    sys.stdout.flush()
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
