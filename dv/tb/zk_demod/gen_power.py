"""Inputs of the zk_demod power test: the full 13-segment 64QAM case and the
partial-reception case, each in its own folder."""

import json
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
MODEL = ROOT / "dv" / "model"
CASES = ROOT / "dv" / "tests" / "cases"

import gen_hier  # noqa: E402

# folder, case, first symbol, symbols, interleaving code of every layer (None
# keeps the case's). The locks take about 17 symbols, so decoding starts at
# the frame boundary of symbol 204. zk_rs delivers no data of the first
# multiplex frame after the start, so packets of the 64QAM and the partial
# case leave from frame 1 on, about symbol 410. zk_tdi accesses need time
# interleaving, whose delay lines take up to 380 symbols to fill, so they are
# counted on copies of the two cases with I = 4 from the frame boundary on,
# without waiting for decoded packets.
TESTS = {
    "power_partial": [("full", "mode1_64qam78_awgn", 180, 290, None),
                      ("partial", "mode1_three_layers_partial_qpsk", 180, 290, None),
                      ("full_ti", "mode1_64qam78_awgn", 180, 48, 1),
                      ("partial_ti", "mode1_three_layers_partial_qpsk", 180, 48, 1)],
    # the same against 13-segment QPSK 1/2 full decoding, whose first packets
    # leave zk_rs about symbol 235
    "power_partial_qpsk12": [("full", "mode1_qpsk12_awgn", 180, 90, None),
                             ("partial", "mode1_three_layers_partial_qpsk", 180, 290, None),
                             ("full_ti", "mode1_64qam78_awgn", 180, 48, 1),
                             ("partial_ti", "mode1_three_layers_partial_qpsk", 180, 48, 1)],
}


def generate(test, out, helpers):
    for folder, name, first, symbols, interleave in TESTS[test]:
        work = out / folder
        work.mkdir(parents=True, exist_ok=True)
        case = json.loads((CASES / f"{name}.json").read_text())
        case["first_symbol"] = first
        case["symbols"] = symbols
        case["model_decodes"] = False
        if interleave is not None:
            for layer in case["layers"]:
                layer["interleave"] = interleave
        case_path = work / f"{name}.json"
        case_path.write_text(json.dumps(case, indent=1))
        subprocess.run([sys.executable, str(MODEL / "make_case.py"), "--case", str(case_path),
                        "--out", str(work)], cwd=ROOT, check=True)
        subprocess.run([sys.executable, str(MODEL / "write_tables.py"), "--out",
                        str(work / "tables_model.txt"), "--case", str(case_path)], cwd=ROOT,
                       check=True)
        helpers.strip_load_file(work / "tables_model.txt", work / "tables.apb")
        mode = case["mode"]
        symbol_samples = (1024 << mode) + (1024 << mode) // (4 << case["gi"])
        words = gen_hier.layer_words(case["layers"])
        values = [first, symbol_samples, mode, case["gi"], int(case.get("partial", False)),
                  *words, gen_hier.output_delay(case)]
        (work / "power.txt").write_text(" ".join(str(v) for v in values) + "\n")
        print(f"{test}: {folder} {name}, symbols {first} to {first + symbols}, layer words "
              f"{' '.join(f'{w:04x}' for w in words)}")
    (out / "stim.txt").write_text("0 0 0 0 0 0 0 0\n")
