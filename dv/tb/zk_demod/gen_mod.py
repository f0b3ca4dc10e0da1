"""Tests of the other modulations at the top level, and the unit-boundary
check that runs at the end of their simulation."""

import json
import pathlib
import shlex
import sys

HERE = pathlib.Path(__file__).resolve().parent

# case, first symbol, symbols
MOD_TESTS = {
    "main_16qam34": ("mode1_16qam34_awgn", 180, 460),
    "main_64qam78": ("mode1_64qam78_awgn", 180, 460),
    "acquire_dqpsk13": ("mode1_dqpsk13_awgn", 180, 850),
    "acquire_dqpsk_a": ("mode1_dqpsk_a_qpsk_b", 180, 850),
    "throughput_64qam78": ("mode1_64qam78_gi32_nominal", 180, 460),
    "acquire_offset_m4": ("mode1_offset_m4_16qam23", 180, 660),
}

# frame timing comes from TMCC, so the first delivered multiplex frame is
# not known in advance and every whole expected frame is searched
ANY_FRAME = {"acquire_dqpsk13", "acquire_dqpsk_a", "acquire_offset_m4"}

# the whole-carrier offset that the first integer-offset decision must find
OFFSET_TESTS = {"acquire_offset_m4"}
SAMPLE_RATE_HZ = 512e6 / 63


def prepare(out, case_path):
    """The command the bench runs once its logs are closed, in tests that
    log the zk_demap and zk_vit boundaries (+unit_check)."""
    command = [sys.executable, HERE / "check_mod.py", "--dir", out, "--case", case_path]
    (out / "unit_check.sh").write_text(" ".join(shlex.quote(str(v)) for v in command) + "\n")


def finish(test, out):
    if test in OFFSET_TESTS:
        case = json.loads((out / f"{MOD_TESTS[test][0]}.json").read_text())
        spacing = SAMPLE_RATE_HZ / (1024 << case["mode"])
        carriers = case["channel"]["cfo_hz"] / spacing
        if abs(carriers - round(carriers)) > 1e-9:
            raise SystemExit(f"{test}: offset of {carriers} carriers is not whole")
        (out / "offset.txt").write_text(f"{round(carriers)}\n")
    if test not in ANY_FRAME or not (out / "known.ts").exists():
        return
    (out / "check.ts").write_text((out / "known.ts").read_text())
    values = (out / "stim.txt").read_text().split()
    values[6] = values[7]
    (out / "stim.txt").write_text(" ".join(values) + "\n")
