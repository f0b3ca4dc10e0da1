"""Inputs and expected outputs of the zk_demod path-selection tests."""

import json
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
MODEL = ROOT / "dv" / "model"
CASES = ROOT / "dv" / "tests" / "cases"
sys.path.insert(0, str(MODEL))

from zkmodel.bittrue import chain  # noqa: E402

# case, first symbol and symbols of the run, the multiplex frame compared, the
# symbol from which packets are compared (0: from the first one out), and the
# symbols the bit-true chain runs for its window moves. Decoding starts at
# symbol 204, and frame 1 is the first that zk_rs delivers (DR-23).
TESTS = {
    "path_echo500": dict(case="mode1_gi4_echo500_qpsk", first=180, symbols=432, frame=1,
                         compare_from=0, chain_symbols=40),
    "path_handover": dict(case="mode1_gi32_handover", first=180, symbols=432, frame=1,
                          compare_from=466, chain_symbols=280),
    "path_echo813": dict(case="mode3_gi8_echo813", first=188, symbols=424, frame=1,
                         compare_from=0, chain_symbols=30),
}

MOD_CODE = {"qpsk": 1}
RATE_CODE = {"1/2": 0, "2/3": 1, "3/4": 2, "5/6": 3, "7/8": 4}


def layer_word(layer):
    return (MOD_CODE[layer["modulation"]] | RATE_CODE[layer["rate"]] << 4
            | layer.get("interleave", 0) << 8 | layer["segments"] << 12)


def generate(test, out, helpers):
    spec = TESTS[test]
    case = json.loads((CASES / f"{spec['case']}.json").read_text())
    if len(case["layers"]) != 1 or case["layers"][0]["segments"] != 13:
        raise SystemExit(f"{test}: the path tests force one 13-segment layer")
    case.update(first_symbol=spec["first"], symbols=spec["symbols"], name=spec["case"])
    case_path = out / f"{spec['case']}.json"
    case_path.write_text(json.dumps(case, indent=1))
    subprocess.run([sys.executable, str(MODEL / "make_case.py"), "--case", str(case_path),
                    "--out", str(out)], cwd=ROOT, check=True)
    subprocess.run([sys.executable, str(MODEL / "write_tables.py"), "--out",
                    str(out / "tables_model.txt"), "--case", str(case_path)], cwd=ROOT, check=True)
    summary = json.loads((out / "case.json").read_text())
    load = helpers.strip_load_file(out / "tables_model.txt", out / "tables.apb")
    slot_map = [int(line.split()[2], 16) for line in (out / "tables.txt").read_text().splitlines()
                if line.startswith("TABLE_SLOT_MAP") and int(line.split()[1], 16) < 8192]
    slots = summary["slots_per_frame"]
    assert len(slot_map) == slots
    (out / "slotmap.txt").write_text("".join(f"{v}\n" for v in slot_map))
    with open(out / "readback.txt", "w") as f:
        for window, index, data in helpers.readback_sample(helpers.table_entries(load), 96):
            f.write(f"{window:04x} {index:04x} {data:08x}\n")

    frames = summary["expected_frames"]
    if spec["frame"] not in frames:
        raise SystemExit(f"{test}: the model expects frames {frames}, not {spec['frame']}")
    rows = (out / "expected.ts").read_text().splitlines()
    per_frame = slots * 188
    start = frames.index(spec["frame"]) * per_frame
    (out / "check.ts").write_text("\n".join(rows[start:start + per_frame]) + "\n")
    (out / "known.ts").write_text("\n".join(rows) + "\n")

    # window moves of the bit-true chain with path selection over the first
    # symbols of the same samples; without a lock there the bench fails the
    # comparison rather than skipping it
    try:
        model = chain.run(case, out / "chain", run_symbols=spec["chain_symbols"])["summary"]
        moves = model["window_moves"]
        reports = [(r["symbol"], r["first"], r["last"], r["q"]) for r in model["path_reports"][:4]]
        if model["sync_losses"]:
            raise SystemExit(f"{test}: the bit-true chain lost lock at {model['sync_losses']}")
        offset, count = sum(m for _, m in moves), len(moves)
    except RuntimeError as error:
        moves, reports = str(error), []
        offset, count = 0, -1
    handover = case["channel"].get("handover", {}).get("symbol", -1)
    settings = [layer_word(case["layers"][0]), handover, spec["compare_from"], offset, count]
    (out / "path.txt").write_text(" ".join(str(v) for v in settings) + "\n")

    meta = json.loads((out / "samples.txt.json").read_text())
    mode = case["mode"]
    symbol_samples = (1024 << mode) + (1024 << mode) // (4 << case["gi"])
    values = [spec["first"], symbol_samples, meta["samples"], mode, case["gi"], slots, slots,
              len(rows) // 188]
    (out / "stim.txt").write_text(" ".join(str(v) for v in values) + "\n")
    print(f"{test}: {spec['case']}, symbols {spec['first']} to {spec['first'] + spec['symbols']}, "
          f"expected frames {frames}, frame {spec['frame']} compared, bit-true chain: window moves "
          f"{moves}, first reports {reports}")
