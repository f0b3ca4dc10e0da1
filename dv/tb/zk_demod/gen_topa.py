"""Extra inputs of the zk_demod unit-boundary, stall, reset and recovery tests,
written beside what gen.py writes for every test."""

import json
import pathlib
import sys

import numpy as np

from zkmodel import params as P
from zkmodel.bittrue import sync as bt_sync

HERE = pathlib.Path(__file__).resolve().parent
UNUSED_LAYER = 0x77

# case, first symbol, symbols
TESTS = {
    "boundary_qpsk12": ("mode1_qpsk12_awgn", 180, 250),
    "boundary_qpsk23_offsets": ("mode1_qpsk23_offsets", 180, 250),
    "boundary_mode2": ("mode2_three_layers_ti", 186, 260),
    "ts_stall_2ms": ("mode1_qpsk12_awgn", 180, 460),
    "ts_stall_drop": ("mode1_qpsk78", 180, 720),
    "rst_three_layers": ("mode1_three_layers_qpsk", 180, 720),
    "dp_reset_three_layers": ("mode1_three_layers_qpsk", 180, 720),
    "lock_loss": ("mode1_three_layers_qpsk", 180, 720),
    "overrun": ("mode1_64qam78_gi32", 180, 560),
}

CHECK_FRAME = {}


def case_flags(test):
    """make_case.py options: the tests that follow packets across restarts
    compare with every frame sent."""
    return ["--sent"] if test in TESTS and not test.startswith("boundary_") else []


def layer_words(case):
    """FORCE_LAYER_A..C of the case's parameter set (doc/interface.rst)."""
    words = []
    for index in range(3):
        if index < len(case["layers"]):
            layer = case["layers"][index]
            words.append(P.MOD_CODE[layer["modulation"]] | P.RATE_CODE[layer["rate"]] << 4
                         | layer.get("interleave", 0) << 8 | layer["segments"] << 12)
        else:
            words.append(UNUSED_LAYER)
    return words


def first_window_index(out, case, skip=0):
    """Frame index of the first FFT window, which zk_sync places before any
    loop word is nonzero, so the zero-word model finds the same window. With
    skip, zk_sync takes its first sample that many symbols into the file."""
    length = P.symbol_samples(case["mode"], case["gi"])
    lines = (out / "samples.txt").read_text().split("\n", (skip + 40) * length)
    lines = lines[skip * length:(skip + 40) * length]
    values = np.array([[int(v, 16) for v in line.split()] for line in lines if line.strip()])
    values = np.where(values >= 2048, values - 4096, values)
    sync = bt_sync.Sync(force_mode=case["mode"] - 1, force_gi=case["gi"])
    result = sync.run(values[:, 0], values[:, 1])
    locked = np.nonzero(result.lock)[0]
    starts = locked[result.symbol_start[locked]]
    if starts.size == 0:
        raise SystemExit("gen_topa: the zk_sync model places no window in the first 40 symbols")
    position = int(result.input_index[starts[0]]) - 2
    return (case["first_symbol"] + skip + position // length) % P.SYMBOLS_PER_FRAME


def extra(test, out, case_path):
    if test not in TESTS:
        return
    case = json.loads(pathlib.Path(case_path).read_text())
    (out / "layers.txt").write_text(" ".join(f"{w:x}" for w in layer_words(case)) + "\n")
    summary = json.loads((out / "case.json").read_text())
    if "sent_frames" in summary:
        frames = summary["sent_frames"]
        if frames != list(range(frames[0], frames[-1] + 1)):
            raise SystemExit(f"gen_topa: sent frames {frames} are not consecutive")
        (out / "order.txt").write_text(f"{frames[0]} {len(frames)}\n")
    if test.startswith("boundary_"):
        index = first_window_index(out, case)
        (out / "boundary.txt").write_text(f"{index}\n")
        (out / "boundary_cmd.txt").write_text(
            f"{sys.executable} {HERE / 'boundary.py'} --work {out} --case {case_path}\n")
        print(f"{test}: first window has frame index {index}")
