#!/usr/bin/env python3
"""Replay one RTL bench test on the synthesized netlist of its unit in Icarus Verilog."""

import argparse
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

import run_tests  # noqa: E402

CELL_MODELS = [
    "asap7sc7p5t_AO_RVT_TT_201020.v",
    "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
    "asap7sc7p5t_OA_RVT_TT_201020.v",
    "asap7sc7p5t_SIMPLE_RVT_TT_201020.v",
    "asap7sc7p5t_SEQ_RVT_TT_220101.v",
]
# the test replayed when none is given, per unit and build
DEFAULT_TESTS = {
    ("zk_vit", "large"): "rate12_high",
    ("zk_vit", "small"): "rate12_high",
    ("zk_rs", "large"): "three",
    ("zk_rs", "small"): "single",
}
# the cell models carry specify blocks that Icarus cannot take, which it reports and skips
ICARUS_NOTES = ("sorry: ifnone with an edge-sensitive path is not supported.",)


def run(cmd, log, **kwargs):
    with log.open("w") as fh:
        return subprocess.run(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT, **kwargs).returncode


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", default="zk_vit", choices=["zk_vit", "zk_rs"])
    parser.add_argument("--build", default="large", choices=["large", "small"])
    parser.add_argument("--test", help="default: one test per unit and build")
    parser.add_argument("--netlist", type=pathlib.Path, help="default: the unit's make synth netlist")
    parser.add_argument("--timeout", type=int, default=14400)
    args = parser.parse_args()

    name = f"{args.unit}_{args.build}"
    test = args.test or DEFAULT_TESTS[(args.unit, args.build)]
    synth = ROOT / "build" / "synth" / name / "results" / "asap7" / name / "base" / "1_2_yosys.v"
    netlist = (args.netlist or synth).resolve()
    if not netlist.exists():
        sys.exit(f"gate: no netlist {netlist}, run "
                 f"'BUILD={args.build} make synth UNITS={args.unit}' first")
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        sys.exit("gate: FLOW_HOME is not set")
    models = [pathlib.Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell" / m for m in CELL_MODELS]
    for model in models:
        if not model.exists():
            sys.exit(f"gate: no cell model {model}")

    work = ROOT / "build" / "gate" / name
    work.mkdir(parents=True, exist_ok=True)

    # RTL run of the bench test, recording the ports
    bench = args.unit if args.build == "large" else f"{args.unit}_small"
    tests = {entry: (seed, plusargs) for entry, seed, plusargs in run_tests.read_tests(bench, long=True)}
    if test not in tests:
        sys.exit(f"gate: {bench} has no test {test}")
    seed, plusargs = tests[test]
    ok, log = run_tests.build(bench)
    if not ok:
        sys.exit(f"gate: bench build failed, see {log}")
    if run([sys.executable, str(run_tests.BENCHES / bench / "gen.py"), "--test", test, "--out", str(work)],
           work / "gen.log") != 0:
        sys.exit(f"gate: stimulus generation failed, see {work / 'gen.log'}")
    trace = work / "trace.txt"
    rtl_log = work / "rtl.log"
    with rtl_log.open("w") as fh:
        rc = subprocess.run([str(run_tests.BUILD / bench / f"sim_{bench}"), f"+verilator+seed+{seed}",
                             "+verilator+rand+reset+2", f"+seed={seed}", *plusargs, f"+record={trace}"],
                            cwd=work, stdout=fh, stderr=subprocess.STDOUT, timeout=args.timeout).returncode
    if rc != 0 or "TEST PASSED" not in rtl_log.read_text(errors="replace"):
        sys.exit(f"gate: RTL test {bench}:{test} failed, see {rtl_log}")

    # netlist from all-X, with the project's macro models; the build sets the layer count
    ports = re.search(r"^\s*input\s+(?:\[(\d+):0\]\s+)?i_restart;", netlist.read_text(), re.M)
    if not ports:
        sys.exit(f"gate: no i_restart port in {netlist}")
    layers = int(ports.group(1) or 0) + 1
    macros = [ROOT / line for line in (ROOT / "rtl" / "sim_macros.f").read_text().split()]
    compile_log = work / "compile.log"
    image = work / "gate.vvp"
    rc = run(["iverilog", "-g2012", "-o", str(image), "-s", f"tb_gate_{args.unit}",
              "-P", f"tb_gate_{args.unit}.LAYERS={layers}", str(ROOT / "dv" / "gate" / f"tb_gate_{args.unit}.sv"), str(netlist), *map(str, macros),
              *map(str, models)], compile_log)
    notes = [line for line in compile_log.read_text(errors="replace").splitlines()
             if line.strip() and not line.endswith(ICARUS_NOTES)]
    if rc != 0 or notes:
        sys.exit(f"gate: Icarus compile failed or warned, see {compile_log}")

    gate_log = work / "gate.log"
    try:
        rc = run(["vvp", "-n", str(image), f"+trace={trace}"], gate_log, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        sys.exit(f"gate: wall-clock time-out after {args.timeout} s")
    text = gate_log.read_text(errors="replace")
    print(text.strip())
    if rc != 0 or "GATE PASSED" not in text or "GATE FAILED" in text:
        sys.exit(f"gate: {name} {test} failed, see {gate_log}")


if __name__ == "__main__":
    main()
