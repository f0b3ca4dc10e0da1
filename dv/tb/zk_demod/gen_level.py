"""Inputs of the zk_demod tests of GI lock at the QPSK 1/2 crossing and of
MER per layer, and the commands that check them once the simulation ends."""

import pathlib
import shlex
import sys

HERE = pathlib.Path(__file__).resolve().parent

import gen_hier  # noqa: E402

# case, first symbol, symbols. The lock case is a make ber point of QPSK 1/2
# (4.8 dB, seed 148006), whose samples depend on the run length, so all of
# its 1,400 symbols are made and the bench plays the first part.
TESTS = {
    "lock_qpsk12_cn48": ("mode1_qpsk12_cn48", 196, 1400),
    "mer_qpsk": ("mode1_qpsk12_awgn", 180, 70),
    "mer_16qam": ("mode1_16qam34_awgn", 180, 70),
    "mer_64qam": ("mode1_64qam78_awgn", 180, 70),
}

MER_TESTS = ("mer_qpsk", "mer_16qam", "mer_64qam", "hier_three_layers_mixed")
TS_TESTS = ("lock_qpsk12_cn48",)


def case_name(test):
    return gen_hier.TESTS[test]["case"] if test in gen_hier.TESTS else TESTS[test][0]


def prepare(test, out):
    """mer_check.sh and ts_check.sh, run by the bench at the end of the test."""
    for kind, tests in (("mer", MER_TESTS), ("ts", TS_TESTS)):
        if test not in tests:
            continue
        command = [sys.executable, HERE / "check_level.py", f"--{kind}", "--dir", out,
                   "--case", out / f"{case_name(test)}.json"]
        (out / f"{kind}_check.sh").write_text(" ".join(shlex.quote(str(v)) for v in command)
                                              + "\n")
