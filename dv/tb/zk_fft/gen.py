#!/usr/bin/env python3
"""Write the windows, jobs and double-precision references of one zk_fft test."""

import argparse
import pathlib
import zlib

import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
from zkmodel.bittrue import fft as bittrue  # noqa: E402

SEGMENT_CARRIERS = {1: 108, 2: 216, 3: 432}
LOG2 = {"large": {1: 11, 2: 12, 3: 13}, "small": {1: 8, 2: 9, 3: 10}}

# test name: build, window modes, window levels in dB below nominal, scenario keys
TESTS = {
    "mode1": ("large", [1] * 4, [0, 0, 6, 20], {"ready_pct": 70}),
    "mode2": ("large", [2] * 3, [0, 0, 20], {"ready_pct": 70}),
    "mode3": ("large", [3] * 3, [0, 6, 0], {"ready_pct": 70}),
    "busy": ("large", [1, 1, 2, 2, 3, 3], [0] * 6, {"ready_pct": 100, "check_busy": 1}),
    "prune": ("large", [1, 2, 3], [0, 0, 0], {"ready_pct": 80, "prune": 1, "margin": 37}),
    "prune_narrowest": ("large", [1, 2, 3], [0, 6, 0], {"ready_pct": 90, "prune": 1, "margin": 0}),
    "prune_widest": ("large", [1, 2, 3], [0, 6, 0], {"ready_pct": 90, "prune": 1, "margin": 63}),
    "busy_pruned": ("large", [1, 1, 2, 2, 3, 3], [0] * 6,
                    {"ready_pct": 100, "prune": 1, "margin": 32, "check_busy": 1}),
    "prune_switch": ("large", [1, 1, 1, 1, 2, 2, 3, 3, 3], [0, 20, 0, 6, 0, 0, 0, 6, 0],
                     {"ready_pct": 85, "prune": 2, "margin": 45, "scramble_prune": 1}),
    "prune_dp_reset": ("large", [1] * 6, [0] * 6,
                       {"ready_pct": 80, "prune": 1, "margin": 32, "reset_at": 3 * 21120 + 9000,
                        "reset_len": 7, "reset_kind": 0}),
    "prune_rst_reset": ("large", [2] * 4, [0] * 4,
                        {"ready_pct": 80, "prune": 1, "margin": 32, "reset_at": 103600, "reset_len": 3,
                         "reset_kind": 1}),
    "mode_switch": ("large", [3, 1, 2, 1, 3], [0] * 5, {"ready_pct": 90, "spacing": 8, "equal_windows": 1}),
    "job": ("large", [1, 1, 1, 2, 2, 2, 3, 3], [0] * 8,
            {"ready_pct": 100, "jobs": 8, "job_valid_pct": 100, "check_busy": 1, "spacing": 12,
             "job_after_readout": 1}),
    "job_narrow": ("large", [1, 1, 1, 2, 2, 2, 3, 3], [0] * 8,
                   {"ready_pct": 100, "prune": 1, "margin": 32, "jobs": 8, "job_narrow": 1,
                    "job_valid_pct": 100, "check_busy": 1, "spacing": 12, "job_after_readout": 1}),
    # each job allocated 0 or 1 clock before the last sample of the next window
    "job_late": ("large", [1, 1, 1, 2, 2, 2, 3, 3], [0] * 8,
                 {"ready_pct": 100, "jobs": 7, "job_valid_pct": 100, "spacing": 12, "job_lead": 1}),
    "job_late_narrow": ("large", [1, 1, 1, 2, 2, 2, 3, 3], [0] * 8,
                        {"ready_pct": 100, "prune": 1, "margin": 32, "jobs": 7, "job_narrow": 1,
                         "job_valid_pct": 100, "spacing": 12, "job_lead": 1}),
    "idle": ("large", [1, 1, 2], [0] * 3, {"ready_pct": 90, "prune": 2, "margin": 32, "jobs": 2, "idle_check": 1}),
    "job_backpressure": ("large", [1, 1, 1, 2], [0] * 4,
                         {"ready_pct": 60, "jobs": 4, "job_valid_pct": 70, "prof_ready_pct": 60}),
    "overrun": ("large", [1] * 6, [0] * 6,
                {"ready_pct": 100, "stall_symbol": 1, "stall_clocks": 31680, "expect_overruns": 1}),
    "dp_reset": ("large", [1] * 6, [0] * 6,
                 {"ready_pct": 80, "reset_at": 3 * 21120 + 9000, "reset_len": 7, "reset_kind": 0}),
    "rst_reset": ("large", [2] * 4, [0] * 4,
                  {"ready_pct": 80, "reset_at": 67000, "reset_len": 3, "reset_kind": 1}),
    "disable": ("large", [1] * 5, [0] * 5,
                {"ready_pct": 90, "disable_at": 2 * 21120 + 7000, "disable_len": 30000}),
    "small_modes": ("small", [1, 1, 2, 2, 3, 3], [0, 20, 0, 6, 0, 0],
                    {"ready_pct": 70, "margin": 63, "spacing": 8}),
    "small_busy": ("small", [1, 1, 2, 2, 3, 3], [0] * 6,
                   {"ready_pct": 100, "margin": 32, "spacing": 8, "check_busy": 1}),
    "small_job": ("small", [1, 1, 2, 2, 3, 3], [0] * 6,
                  {"ready_pct": 80, "margin": 10, "spacing": 8, "jobs": 6, "job_valid_pct": 80,
                   "prof_ready_pct": 80}),
    "small_idle": ("small", [1, 2, 3], [0] * 3,
                   {"ready_pct": 90, "margin": 32, "spacing": 8, "jobs": 2, "idle_check": 1}),
    "small_job_busy": ("small", [1, 1, 1, 2, 2, 2, 3, 3], [0] * 8,
                       {"ready_pct": 100, "margin": 32, "spacing": 8, "jobs": 8, "job_valid_pct": 100,
                        "check_busy": 1, "job_after_readout": 1}),
    "small_job_late": ("small", [1, 1, 1, 2, 2, 2, 3, 3], [0] * 8,
                       {"ready_pct": 100, "margin": 32, "spacing": 8, "jobs": 7, "job_valid_pct": 100,
                        "job_lead": 1}),
    "small_overrun": ("small", [2] * 6, [0] * 6,
                      {"ready_pct": 100, "margin": 30, "spacing": 8, "stall_symbol": 1, "stall_clocks": 6900,
                       "expect_overruns": 1}),
    "small_dp_reset": ("small", [3] * 5, [0] * 5,
                       {"ready_pct": 70, "margin": 5, "spacing": 8, "reset_at": 2 * 8704 + 1500, "reset_len": 4,
                        "reset_kind": 0}),
}

DEFAULTS = {
    "spacing": 10, "gap": 64, "ready_pct": 100, "prune": 0, "margin": 0, "scramble_prune": 0, "idle_check": 0, "job_after_readout": 0,
    "check_busy": 0,
    "stall_symbol": -1, "stall_clocks": 0, "expect_overruns": 0, "reset_at": 0, "reset_len": 0,
    "reset_kind": 0, "equal_windows": 0, "disable_at": 0, "disable_len": 0, "jobs": 0, "job_narrow": 0, "job_valid_pct": 100,
    "prof_ready_pct": 100, "job_lead": -1,
}


def carrier_range(build, mode, prune, margin):
    seg = SEGMENT_CARRIERS[mode]
    if build == "small" or prune:
        return 6 * seg - margin, 7 * seg - 1 + margin
    return 0, 13 * seg


def ofdm_window(rng, build, mode, level_db):
    n = 1 << LOG2[build][mode]
    seg = SEGMENT_CARRIERS[mode]
    center = 13 * seg // 2
    if build == "large":
        carriers = np.arange(13 * seg + 1)
    else:
        carriers = np.arange(center - n // 2 + 8, center + n // 2 - 8)
    spectrum = np.zeros(n, complex)
    levels = np.array([-3, -1, 1, 3])
    spectrum[(carriers - center) % n] = rng.choice(levels, carriers.size) + 1j * rng.choice(levels, carriers.size)
    time = np.fft.ifft(spectrum)
    time *= (2047 / 3.5) * 10 ** (-level_db / 20) / np.sqrt(np.mean(np.abs(time) ** 2))
    i = np.clip(np.round(time.real), -2048, 2047).astype(int)
    q = np.clip(np.round(time.imag), -2048, 2047).astype(int)
    return i, q


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    build, modes, levels, keys = TESTS[args.test]
    scenario = dict(DEFAULTS)
    scenario.update(keys)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(zlib.crc32(args.test.encode()))

    with open(out / "scenario.txt", "w") as fh:
        fh.write(f"windows {len(modes)}\n")
        for key, value in scenario.items():
            fh.write(f"{key} {value}\n")
        fh.write("end 0\n")

    small = build == "small"
    with open(out / "windows.txt", "w") as win, open(out / "expect.txt", "w") as exp, \
            open(out / "bittrue.txt", "w") as bit:
        for index, (mode, level) in enumerate(zip(modes, levels)):
            i, q = ofdm_window(rng, build, mode, level)
            impulse = int(index % 3 == 2)
            move = int(rng.integers(-4096, 4096))
            # prune 2 prunes every other window
            prune = bool(index % 2) if scenario["prune"] == 2 else bool(scenario["prune"])
            win.write(f"{mode} {impulse} {move} {int(prune)}\n")
            win.write("".join(f"{a} {b}\n" for a, b in zip(i, q)))
            spectrum = np.fft.fft(i + 1j * q)
            first, last = carrier_range(build, mode, prune, scenario["margin"])
            seg = SEGMENT_CARRIERS[mode]
            bins = (np.arange(first, last + 1) - 13 * seg // 2) % i.size
            # SQNR on the same carriers of the whole, unpruned transform
            whole_re, whole_im, whole_exp = bittrue.zk_fft(i, q, i.size, "fft")
            whole = (whole_re[bins] + 1j * whole_im[bins]) * 2.0 ** whole_exp
            whole_sqnr = 10 * np.log10(np.sum(np.abs(spectrum[bins]) ** 2)
                                       / np.sum(np.abs(whole - spectrum[bins]) ** 2))
            exp.write(f"{first} {last - first + 1} {whole_sqnr:.4f}\n")
            exp.write("".join(f"{v.real:.6f} {v.imag:.6f}\n" for v in spectrum[bins]))
            carrier, re, im, exponent = bittrue.symbol(i, q, mode, small, prune, scenario["margin"])
            assert carrier[0] == first and carrier[-1] == last
            bit.write(f"{exponent}\n")
            bit.write("".join(f"{a} {b}\n" for a, b in zip(re, im)))

    with open(out / "jobs.txt", "w") as job, open(out / "jobs_expect.txt", "w") as exp, \
            open(out / "jobs_bittrue.txt", "w") as bit:
        for index in range(scenario["jobs"]):
            # the job of symbol j is loaded while window j + 1 is collected
            mode = modes[min(index + 1, len(modes) - 1)]
            narrow = build == "large" and bool(scenario["job_narrow"])
            size = bittrue.job_size(mode, small, narrow)
            scale = [12000, 3000, 300][index % 3]
            values = rng.standard_normal(size) + 1j * rng.standard_normal(size)
            values[rng.random(size) < 0.5] *= 0.05
            values *= scale
            re = np.clip(np.round(values.real), -32768, 32767).astype(int)
            im = np.clip(np.round(values.imag), -32768, 32767).astype(int)
            job.write(f"{mode} {size} {int(narrow)}\n")
            job.write("".join(f"{a} {b}\n" for a, b in zip(re, im)))
            profile = np.fft.ifft(re + 1j * im) * size
            exp.write(f"{size}\n")
            exp.write("".join(f"{v.real:.6f} {v.imag:.6f}\n" for v in profile))
            bit_re, bit_im, exponent = bittrue.zk_fft(re, im, size, "ifft")
            bit.write(f"{exponent}\n")
            bit.write("".join(f"{a} {b}\n" for a, b in zip(bit_re, bit_im)))
    print(f"{args.test}: {len(modes)} windows, {scenario['jobs']} jobs written to {out}")


if __name__ == "__main__":
    main()
