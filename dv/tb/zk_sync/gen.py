#!/usr/bin/env python3
"""Write the input samples and expected results of one zk_sync test.

The signal is OFDM-like: random QPSK on the active carriers of each symbol, a
cyclic prefix of the guard length, then a carrier offset, a sampling-rate
offset and AWGN, quantized to 12 bits. cfg.txt holds the expected mode, GI and
timing and the events of the test for tb_zk_sync.sv.
"""

import argparse
import pathlib
import zlib

import numpy as np

RMS = 2047 / 5
SEG_CARRIERS = 108
# windows after lock before slips are counted, as in tb_zk_sync.sv
SETTLE_WINDOWS = 12
# lock monitor at the bench's LOCK_HYSTERESIS of 4: score limits without and with frame or SP
# lock
LOCK_HYSTERESIS = 4
SCORE_LIMIT = 4
SCORE_LIMIT_HELD = 16


def sizes(build, mode):
    log2 = (11 if build == "large" else 8) + mode
    return 1 << log2, log2


def guard(n, gi):
    return n >> (2 + gi)


def ofdm(rng, build, mode, gi, nsym):
    """Symbols with cyclic prefix, unit power."""
    n, _ = sizes(build, mode)
    g = guard(n, gi)
    if build == "large":
        half = (13 * SEG_CARRIERS << mode) // 2
    else:
        half = (SEG_CARRIERS << mode) // 2
    bins = np.arange(-half, half + 1) % n
    out = []
    for _ in range(nsym):
        spec = np.zeros(n, np.complex128)
        spec[bins] = (rng.choice([-1, 1], bins.size) + 1j * rng.choice([-1, 1], bins.size))
        x = np.fft.ifft(spec) * n / np.sqrt(2 * bins.size)
        out.append(np.concatenate([x[-g:], x]))
    return np.concatenate(out)


def resample(x, ppm, taps=32, beta=7.0):
    """Output k is the input at time k (1 + ppm 1e-6), windowed sinc."""
    ratio = 1.0 + ppm * 1e-6
    count = int(np.floor((x.size - taps) / ratio))
    half = taps // 2
    out = np.zeros(count, np.complex128)
    grid = np.linspace(-half, half, taps)
    window = np.kaiser(taps, beta)
    for start in range(0, count, 1 << 15):
        k = np.arange(start, min(start + (1 << 15), count))
        t = k * ratio
        base = np.floor(t).astype(np.int64)
        idx = base[:, None] + np.arange(-half + 1, half + 1)[None, :]
        dist = idx - t[:, None]
        kern = np.sinc(dist) * np.interp(dist, grid, window)
        ok = (idx >= 0) & (idx < x.size)
        out[k] = (np.where(ok, x[np.clip(idx, 0, x.size - 1)], 0) * kern).sum(axis=1)
    return out


def periods_per_block(build, g):
    """Periods summed per decision in zk_sync_search."""
    if build == "large":
        return 1
    return 8 if g <= 16 else 4


def loss_samples(build, mode, gi, held):
    """Bound on the samples from a real loss to the fall of the GI lock."""
    n, _ = sizes(build, mode)
    g = guard(n, gi)
    limit = LOCK_HYSTERESIS * (SCORE_LIMIT_HELD if held else SCORE_LIMIT)
    return (limit + 1) * periods_per_block(build, g) * (n + g)


def search_samples(build, mode, gi, forced_mode=None, forced_gi=None):
    """Samples the search may take before it accepts (mode, gi), with margin."""
    total = 0
    for m in range(3):
        for g in (3, 2, 1, 0):
            if forced_mode is not None and m != forced_mode:
                continue
            if forced_gi is not None and g != forced_gi:
                continue
            n, _ = sizes(build, m)
            length = n + guard(n, g)
            block = periods_per_block(build, guard(n, g))
            if (m, g) == (mode, gi):
                return total + guard(n, g) + (4 * block + 2) * length
            # a rejected hypothesis normally ends on its second block
            total += guard(n, g) + (2 * block if block > 1 else 3) * length
    raise ValueError("hypothesis not searched")


# C/N at the sample rate and symbols after lock of noisy_lock
NOISY_CN = {"large": -2.0, "small": -2.0}
NOISY_SYMBOLS = {"large": 300, "small": 300}

TESTS = {}
for _m in range(3):
    for _g in range(4):
        TESTS[f"detect_m{_m + 1}_g{4 << _g}"] = dict(mode=_m, gi=_g)
TESTS.update({
    "low_cn": dict(mode=1, gi=2, cn=10.0),
    "track_plus100": dict(mode=0, gi=1, ppm=100.0, pilot=1),
    "track_minus100": dict(mode=0, gi=2, ppm=-100.0, pilot=1),
    "track_mode3": dict(mode=2, gi=3, ppm=100.0, pilot=1),
    "force_both": dict(mode=2, gi=2, force_mode=2, force_gi=2),
    "force_mode": dict(mode=1, gi=3, force_mode=1),
    "force_gi": dict(mode=2, gi=0, force_gi=0),
    "dp_reset": dict(mode=0, gi=0, dp_reset=1),
    # the same with i_rst_n
    "reset": dict(mode=0, gi=0, dp_reset=1, full_reset=1),
    "lock_loss": dict(mode=0, gi=0, switch=(1, 1)),
    # the same with frame lock (1) or SP lock (2) held until the GI lock falls
    "lock_loss_held": dict(mode=0, gi=0, switch=(1, 1), held=1),
    "lock_loss_sp": dict(mode=0, gi=0, switch=(1, 1), held=2),
    # noise that fails single blocks of the lock monitor, four in a row among them
    "noisy_lock": dict(mode=0, gi=1, cn=NOISY_CN, force_mode=0, force_gi=1,
                       extra_symbols=NOISY_SYMBOLS),
    "window_move": dict(mode=0, gi=1, path=1, extra_symbols=12),
    # reports alternating between whole-band and narrow profiles, with two real steps
    "width_change": dict(mode=0, gi=1, path=3, extra_symbols=26),
    # 1:1 echo 500 samples late at GI 1/4, whose correlation is flat over the echo
    "echo500": dict(mode=0, gi=0, echo=(500, 1.0), extra_symbols=8),
    # the first path moves 40 samples late in mid-stream, as at a transmitter handover
    "handover": dict(mode=0, gi=3, path=2, handover=40, extra_symbols=24),
    # window moves as in window_move at GI 1/8, from a start that places the accepted peak at
    # the period's last position, so T0 wraps to 0
    "timing_wrap": dict(mode=0, gi=2, path=1, extra_symbols=12, first={"large": 1662}),
    # every other symbol after the lock replaced by noise of the signal's power, so failed and
    # passing blocks alternate and the score never builds up
    "gap_lock": dict(mode=0, gi=2, gaps=20, extra_symbols=46),
    "impulse": dict(mode=0, gi=1, impulse=1, extra_symbols=10),
    "level_step": dict(mode=0, gi=1, level=1, extra_symbols=26),
})


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--build", default="large")
    args = parser.parse_args()
    name = args.test
    if name.startswith("small_"):
        name = name[len("small_"):]
    spec = TESTS[name]
    build = args.build
    # a test may reuse another test's random signal
    rng = np.random.default_rng(zlib.crc32(f"{build}:{spec.get('signal', name)}".encode()))
    mode, gi = spec["mode"], spec["gi"]
    n, log2 = sizes(build, mode)
    g = guard(n, gi)
    length = n + g
    cn = spec.get("cn", 20.0)
    if isinstance(cn, dict):
        cn = cn[build]
    ppm = spec.get("ppm", 0.0)
    forced_mode = spec.get("force_mode")
    forced_gi = spec.get("force_gi")

    # fractional carrier offset within 0.4 of a carrier spacing
    cfo_carriers = rng.uniform(-0.4, 0.4)
    if "switch" in spec:
        # the second signal's spacing may be finer, and the bench models no integer offset
        ratio = sizes(build, spec["switch"][0])[0] / sizes(build, spec["mode"])[0]
        cfo_carriers = float(np.clip(cfo_carriers, -0.45 / ratio, 0.45 / ratio))
    cfo = cfo_carriers / n
    first = int(rng.integers(0, length))
    # a fixed start for the wrap case, drawn all the same so the rest of the signal is unchanged
    first = spec.get("first", {}).get(build, first)
    delay_line = 1 << (13 if build == "large" else 10)
    need = delay_line + search_samples(build, mode, gi, forced_mode, forced_gi)
    if build == "small":
        # the peak position is noisier at the small build's rate, so allow a second pass
        need += search_samples(build, mode, gi, forced_mode, forced_gi)
    if spec.get("pilot"):
        # about seven slips after the loops have settled
        need += SETTLE_WINDOWS * length + int(7e6 / abs(ppm))
    extra = spec.get("extra_symbols", 3)
    nsym = need // length + 2 + (extra[build] if isinstance(extra, dict) else extra)
    cfg = dict(mode=mode, gi=gi, n_log2=log2, guard=g, first=first, pilot=spec.get("pilot", 0),
               force_mode_en=int(forced_mode is not None), force_mode=forced_mode or 0,
               force_gi_en=int(forced_gi is not None), force_gi=forced_gi or 0,
               dp_reset_at=-1, switch_at=-1, mode2=0, gi2=0, impulse_at=-1, impulse_len=0, level_at=-1,
               path=spec.get("path", 0), ppm_x100=int(round(ppm * 100)), handover_at=-1,
               handover=0, full_reset=spec.get("full_reset", 0), held=spec.get("held", 0),
               noisy=int("noisy" in name), wrap=int(build in spec.get("first", {})))

    x = ofdm(rng, build, mode, gi, nsym)
    x = np.concatenate([x[length - first:length], x])
    if "switch" in spec:
        mode2, gi2 = spec["switch"]
        n2, _ = sizes(build, mode2)
        l2 = n2 + guard(n2, gi2)
        cfg["switch_at"] = x.size
        cfg.update(mode2=mode2, gi2=gi2)
        nsym2 = ((2 if build == "small" else 1) * search_samples(build, mode2, gi2) + 8 * length
                 + loss_samples(build, mode, gi, spec.get("held", 0))) // l2 + 4
        x = np.concatenate([x, ofdm(rng, build, mode2, gi2, nsym2)])
    if spec.get("dp_reset"):
        cfg["dp_reset_at"] = x.size
        x = np.concatenate([x, ofdm(rng, build, mode, gi, nsym)[:nsym * length]])
    if spec.get("echo"):
        late, gain = spec["echo"]
        x = (x + gain * np.concatenate([np.zeros(late), x[:-late]])) / np.sqrt(1 + gain * gain)
    if spec.get("handover"):
        # from this sample on the signal arrives later, its last samples repeated
        at = x.size - 20 * length + length // 2
        late = spec["handover"]
        cfg.update(handover_at=at, handover=late)
        x = np.concatenate([x[:at], x[at - late:]])
    if spec.get("impulse"):
        # a burst inside the useful part of a symbol late in the signal
        sym = (x.size - first) // length - 4
        start = first + sym * length + g + n // 3
        cfg["impulse_at"] = start
        cfg["impulse_len"] = 256 if build == "large" else 64

    if spec.get("gaps"):
        power = np.sqrt(np.mean(np.abs(x) ** 2) / 2)
        for sym in range(need // length + 3, need // length + 3 + 2 * spec["gaps"], 2):
            at = first + sym * length
            x[at:at + length] = power * (rng.standard_normal(length) + 1j * rng.standard_normal(length))

    if ppm != 0.0:
        x = resample(np.concatenate([x, np.zeros(64)]), ppm)
    k = np.arange(x.size)
    x = x * np.exp(2j * np.pi * cfo * k)
    noise = 10 ** (-cn / 20) * (rng.standard_normal(x.size) + 1j * rng.standard_normal(x.size))
    x = x + noise / np.sqrt(2)
    if cfg["impulse_at"] >= 0:
        at, size = cfg["impulse_at"], cfg["impulse_len"]
        burst = rng.standard_normal(size) + 1j * rng.standard_normal(size)
        x[at:at + size] += burst * np.sqrt(10 ** 2.0 / 2)
    if spec.get("level"):
        # a 12 dB step up, 22 symbols before the end, from a quieter start
        at = x.size - 22 * length
        cfg["level_at"] = at
        x = x / 4
        x[at:] *= 4
    x = x * RMS
    iq = np.clip(np.round(np.stack([x.real, x.imag], 1)), -2048, 2047).astype(np.int64)

    cfg["samples"] = iq.shape[0]
    cfg["cfo_word"] = int(round(cfo * (1 << 24)))
    cfg["sfo_word"] = int(round((1.0 / (1.0 + ppm * 1e-6) - 1.0) * (1 << 32)))
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "samples.txt", "w") as fh:
        for i, q in iq:
            fh.write(f"{i & 0xfff:03x} {q & 0xfff:03x}\n")
    with open(out / "cfg.txt", "w") as fh:
        for key, value in cfg.items():
            fh.write(f"{key} {value}\n")
    print(f"{name} {build}: {iq.shape[0]} samples, mode {mode + 1}, G {g}, first {first}, "
          f"cfo {cfo_carriers:+.3f} carriers, ppm {ppm:+.1f}, C/N {cn} dB")


if __name__ == "__main__":
    main()
