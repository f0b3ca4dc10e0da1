#!/usr/bin/env python3
"""Carrier stimulus and expected cells for the zk_chest bench.

Symbols are built in the frequency domain with the ISDB-T scattered pilot
pattern and passed through a two-path channel. For every output cell the
expected file holds its tag, the transmitted point on the cell grid, the true
channel, the double-precision result of the same estimator (both in the units
of the unit's channel estimate) and the bit-true cell of doc/chest.rst."""

import argparse
import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "rtl" / "chest"))
sys.path.insert(0, str(ROOT / "dv" / "model"))
import gen_chest_rom as rom  # noqa: E402
from zkmodel import channel  # noqa: E402
from zkmodel import chest as fchest  # noqa: E402
from zkmodel.bittrue import fft as btfft  # noqa: E402

LAG_SYMBOLS = 3
ORDER = [11, 9, 7, 5, 3, 1, 0, 2, 4, 6, 8, 10, 12]
BETA = 4096.0
KIND_DATA, KIND_SP, KIND_CP, KIND_TMCC, KIND_AC = 0, 1, 2, 3, 4
MOD_CODE = {"dqpsk": 0, "qpsk": 1, "16qam": 2, "64qam": 3}
GRID = {"qpsk": (32, 1), "16qam": (32, 3), "64qam": (16, 7)}
NORM = {"qpsk": math.sqrt(2), "16qam": math.sqrt(10), "64qam": math.sqrt(42)}
KQ = {"qpsk": 7723, "16qam": 17270, "64qam": 17697}
COHERENT_OTHER = [10, 49, 53]
DIFF_OTHER = [0, 7, 17, 29, 38, 47, 58, 66, 79, 88, 97, 105]
# CSI 0 below 6.75 bits under the reference, checked with one bit of margin
FADE_BELOW_LOG2 = 7.75
CSI_AVERAGE = 14
CSI_BASE_OFFSET = 4 * CSI_AVERAGE + 2 - 16
CSI_REF_SHIFT = 5
CSI_REF_FRAC = 5
DQPSK_CSI = 12
NEAR_MEAN_LOG2 = 0.5
THRESHOLD_13DB = 3285
THRESHOLD_7DB = 13045


def test(seed, nsym, cn_db, paths, layers, tol, doppler=0.0, exps="flat", impulse=(), mode=1,
         guard=None, reset=None, seg_gain=None, profile=None, ramp=None, thresholds=None, gi=3, offset=0, fixed=False,
         levels=None, switch=None, mod_switch=None):
    return dict(seed=seed, nsym=nsym, cn_db=cn_db, paths=paths, doppler=doppler, layers=layers,
                exps=exps, impulse=list(impulse), tol=tol, mode=mode, guard=guard, reset=reset, switch=switch,
                mod_switch=mod_switch,
                seg_gain=seg_gain, profile=profile, ramp=ramp,
                thresholds=thresholds or [(0, THRESHOLD_13DB)], gi=gi, offset=offset, fixed=fixed,
                levels=levels or [(0, 0.0, 0)])


TESTS = {
    # one flat path and no noise, every cell on its grid point
    "mer_exact": test(49, 14, None, [(0, 1.0)], [("qpsk", 13)], 6),
    "static_high": test(1, 14, 45.0, [(0, 1.0), (12, 0.5)], [("64qam", 5), ("16qam", 4), ("qpsk", 4)], 6),
    "exponent": test(2, 14, 45.0, [(0, 1.0), (20, 0.4)], [("64qam", 13)], 6, exps="vary"),
    "fade": test(3, 12, 45.0, [(0, 1.0), (30, 0.98)], [("16qam", 7), ("qpsk", 6)], 12),
    "impulse": test(4, 16, 45.0, [(0, 1.0), (12, 0.5)], [("64qam", 13)], 6, impulse=[9]),
    "doppler_sdr": test(5, 24, 20.0, [(0, 1.0), (40, 0.7)], [("64qam", 13)], None, doppler=39.5),
    "static_sdr": test(6, 20, 20.0, [(0, 1.0), (50, 1.0)], [("qpsk", 13)], None),
    "dqpsk": test(7, 14, 45.0, [(0, 1.0), (12, 0.5)], [("dqpsk", 2), ("64qam", 11)], 6),
    "mode2": test(8, 12, 45.0, [(0, 1.0), (40, 0.5)], [("dqpsk", 1), ("16qam", 6), ("64qam", 6)], 6,
                  mode=2, exps="vary"),
    "mode3": test(9, 11, 45.0, [(0, 1.0), (90, 0.5)], [("qpsk", 1), ("64qam", 12)], 6, mode=3),
    "pruned": test(10, 50, 45.0, [(0, 1.0), (12, 0.5)], [("64qam", 1), ("16qam", 12)], 6, guard=30),
    "pruned_dqpsk": test(11, 14, 45.0, [(0, 1.0), (12, 0.5)], [("dqpsk", 1), ("qpsk", 12)], 6,
                         guard=63, mode=2),
    "reset_mid": test(12, 20, 45.0, [(0, 1.0), (12, 0.5)], [("64qam", 13)], 6, reset=("rst", 8.4)),
    "dp_reset_mid": test(13, 18, 45.0, [(0, 1.0), (12, 0.5)], [("dqpsk", 2), ("qpsk", 11)], 6,
                         reset=("dp", 6.7)),
    # datapath reset between symbols 6 and 7 with the unit idle, then six impulse symbols, so the
    # power of differential segment 12 for output symbol 10 comes from symbol 6 (four times the
    # amplitude of symbol 5)
    "dp_reset_gap": test(14, 20, 45.0, [(0, 1.0), (12, 0.5)], [("dqpsk", 13)], 6,
                         impulse=range(7, 13), reset=("dp_idle", 7), seg_gain=(6, 12, 4.0)),
    # the requirement's SDR conditions: mode 1, GI 1/4, C/N 20 dB, static and 39.5 Hz Doppler
    # paths placed on the fixed grid where zk_sync's leading edge puts them (offset "sync")
    "sdr_11_50_static": test(31, 24, 20.0, None, [("qpsk", 13)], None, profile="1:1/50", gi=0,
                             offset="sync"),
    "sdr_11_50_doppler": test(32, 24, 20.0, None, [("qpsk", 13)], None, profile="1:1/50",
                              doppler=39.5, gi=0, offset="sync"),
    "sdr_11_500_static": test(33, 24, 20.0, None, [("qpsk", 13)], None, profile="1:1/500", gi=0,
                              offset="sync"),
    "sdr_11_500_doppler": test(34, 24, 20.0, None, [("qpsk", 13)], None, profile="1:1/500",
                               doppler=39.5, gi=0, offset="sync"),
    "sdr_532_static": test(35, 24, 20.0, None, [("qpsk", 13)], None, profile="5:3:2", gi=0,
                           offset="sync"),
    "sdr_532_doppler": test(36, 24, 20.0, None, [("qpsk", 13)], None, profile="5:3:2",
                            doppler=39.5, gi=0, offset="sync"),
    # the fixed filter on the long profiles: the bench's zk_fft returns empty profiles
    "fixed_11_500_static": test(33, 24, 20.0, None, [("qpsk", 13)], None, profile="1:1/500", gi=0,
                                offset="sync", fixed=True),
    "fixed_532_static": test(35, 24, 20.0, None, [("qpsk", 13)], None, profile="5:3:2", gi=0,
                             offset="sync", fixed=True),
    # an echo at 300 samples that rises from -19 to -7 dB and crosses the -13 dB threshold
    "path_cross": test(37, 30, 35.0, [(0, 1.0), (300, 0.11)], [("64qam", 13)], None,
                       ramp=(1, -19.0, -7.0)),
    # threshold register moved from -13 to -7 dB and back with a -10 dB echo
    "threshold": test(38, 26, 35.0, [(0, 1.0), (300, 0.316)], [("16qam", 13)], None,
                      thresholds=[(0, THRESHOLD_13DB), (12, THRESHOLD_7DB), (19, THRESHOLD_13DB)]),
    # long echo in mode 3 at GI 1/8, the pruned job and a reset while a job runs
    "echo_mode3": test(39, 14, 35.0, [(0, 1.0), (813, 0.7)], [("qpsk", 13)], None, mode=3, gi=1),
    "echo_pruned": test(40, 24, 35.0, [(0, 1.0), (250, 0.6)], [("64qam", 1), ("qpsk", 12)], None,
                        guard=30),
    "reset_job": test(41, 22, 35.0, [(0, 1.0), (300, 0.8)], [("qpsk", 13)], None,
                      reset=("dp", 10.95)),
    # the same with i_dp_rst_n while the job of symbol 10 is sent (+reset_job_point)
    "reset_send": test(41, 22, 35.0, [(0, 1.0), (300, 0.8)], [("qpsk", 13)], None,
                       reset=("dp_send", 10.5)),
    # input level 12 dB above and below the usual one at a fixed block exponent
    "level_up": test(42, 14, 45.0, [(0, 1.0), (12, 0.3)], [("16qam", 7), ("qpsk", 6)], 6,
                     levels=[(0, 12.0, 0)]),
    "level_down": test(43, 11, 45.0, [(0, 1.0), (90, 0.5)], [("qpsk", 1), ("64qam", 12)], 6, mode=3,
                       levels=[(0, -12.0, 0)]),
    # a 12 dB dip of symbol 8 taken by the block exponent, so the other pilots aligned to it give
    # |H|^2 of 2^25 and more, then a 12 dB step down at a fixed exponent
    "level_step": test(44, 28, 45.0, [(0, 1.0), (12, 0.3)], [("16qam", 7), ("qpsk", 6)], None,
                       levels=[(0, 12.0, 0), (8, 0.0, -2), (9, 12.0, 0), (16, 0.0, 0)]),
    # coherent layers of three modulations whose cells are spread over the coherent segments as
    # inter-segment interleaving spreads them (doc/fdi.rst), each point checked on the 64QAM scale
    # that the mixed group takes
    "spread_layers": test(45, 14, 45.0, [(0, 1.0), (12, 0.5)], [("qpsk", 1), ("16qam", 6), ("64qam", 6)],
                          6),
    # a mixed group in mode 2 with 64QAM on segment 0 and changing block exponents
    "mixed_groups": test(46, 12, 45.0, [(0, 1.0), (40, 0.5)], [("64qam", 1), ("qpsk", 4), ("16qam", 8)], 6,
                         mode=2, exps="vary"),
    # full to partial reception while streaming: symbols from 14 on carry the pruned range
    # at GI 1/4 with the first path 64 samples late, so the last whole-band job's first path lies
    # outside the window of the first narrow job
    "switch_pruned": test(45, 28, 45.0, [(64, 1.0), (76, 0.5)], [("64qam", 1), ("qpsk", 6), ("16qam", 6)],
                          6, switch=(14, 30), gi=0),
    # partial to full reception while streaming: the carriers outside the pruned range have no
    # stored pilot in the symbols before the first whole one, so those pilots are left out and
    # columns with neither pilot stored are absent
    "leave_pruned": test(48, 28, 45.0, [(0, 1.0), (12, 0.5)], [("qpsk", 13)], 6, guard=30,
                         switch=(14, None)),
    # layer A changes from DQPSK to 64QAM at the epoch of symbol 9 while B stays coherent: the
    # three output symbols before it take jobs with A's columns absent, and the three after it
    # interpolate A's columns from the pilots of the new epoch alone
    "dqpsk_to_coherent": test(49, 18, 45.0, [(0, 1.0), (12, 0.5)], [("dqpsk", 4), ("64qam", 9)], 6,
                              mod_switch=(9, 0, "64qam")),
    # the same change with A on twelve segments and B on one: the jobs of symbols 9 to 11 hold a
    # quarter to three quarters of A's columns, whose gaps alias the paths by a quarter of the job,
    # and the false last path shifts the filter of the next output symbols
    "dqpsk_to_coherent_wide": test(51, 18, 45.0, [(0, 1.0), (12, 0.5)], [("dqpsk", 12), ("64qam", 1)],
                                   6, mod_switch=(9, 0, "64qam")),
    # layer A changes from 64QAM to DQPSK at the epoch of symbol 9: A's columns are absent for
    # the last three 64QAM output symbols, so their estimate holds only what the present columns
    # give
    "coherent_to_dqpsk": test(50, 18, 45.0, [(0, 1.0), (12, 0.5)], [("64qam", 4), ("64qam", 9)], 6,
                              mod_switch=(9, 0, "dqpsk")),
    # static_high over ten symbols, run with o_busy checked after every symbol start
    "busy_start": test(1, 10, 45.0, [(0, 1.0), (12, 0.5)], [("64qam", 5), ("16qam", 4), ("qpsk", 4)], 6),
    "small_m1": test(21, 50, 45.0, [(0, 1.0), (12, 0.5)], [("16qam", 1), ("qpsk", 12)], 6, guard=63),
    "small_m2": test(22, 50, 45.0, [(0, 1.0), (24, 0.5)], [("64qam", 1), ("qpsk", 12)], 6, guard=20,
                     mode=2, exps="vary"),
    "small_m3": test(23, 20, 45.0, [(0, 1.0), (48, 0.5)], [("dqpsk", 1), ("qpsk", 12)], 6, guard=63,
                     mode=3),
    "small_reset": test(24, 60, 45.0, [(0, 1.0), (12, 0.5)], [("qpsk", 1), ("qpsk", 12)], 6, guard=40,
                        reset=("dp", 9.3)),
    "small_echo": test(25, 30, 35.0, [(0, 1.0), (60, 0.7)], [("qpsk", 1), ("qpsk", 12)], None,
                       guard=63),
    "ref_fade": test(47, 30, 30.0, [(0, 1.0), (12, 0.5)], [("qpsk", 13)], None,
                     levels=[(0, 0.0, 0), (12, -10.0, 0), (20, 0.0, 0)]),
    "small_level": test(26, 40, 45.0, [(0, 1.0), (48, 0.5)], [("qpsk", 1), ("16qam", 12)], None, guard=63,
                        mode=3, levels=[(0, -12.0, 0), (20, 0.0, 2)]),
}


def _sinc(phase):
    if phase == 0:
        t = np.zeros(8)
        t[3] = 1.0
        return t
    x = phase / 3 - (np.arange(8) - 3)
    g = np.sinc(x) * (0.5 + 0.5 * np.cos(np.pi * x / 5))
    return g / g.sum()


def variant_of(present):
    if all(present):
        return 0
    if present[3] and present[4]:
        return 1
    if present[2]:
        return 2
    return 3


def layout(layers):
    seg_layer, seg_mod = {}, {}
    s = 0
    for index, (mod, count) in enumerate(layers):
        for _ in range(count):
            seg_layer[s] = index
            seg_mod[s] = mod
            s += 1
    return seg_layer, seg_mod


def floor_log2(value):
    return int(value).bit_length() - 1


def log8(value):
    if value <= 0:
        return 0
    n = floor_log2(value)
    return 8 * n + ((value << 3 >> n) - 8)


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return np.clip(value, -top - 1, top)


def sync_offset(powers, delays, guard):
    """Position of the first path on the fixed grid: zk_sync takes the leading edge of the GI
    correlation (half its peak) G/2 later as its timing, and the grid puts that at G/8."""
    x = np.arange(-2 * guard, max(delays) + 2 * guard)
    corr = sum(p * np.clip(1 - np.abs(x - d) / guard, 0, None) for p, d in zip(powers, delays))
    edge = int(x[np.argmax(corr >= corr.max() / 2)])
    return guard // 8 - (edge + guard // 2)


def sat_path(value):
    return min(max(value, -4096), 4095)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    cfg = TESTS[args.test]
    small = args.test.startswith("small_")
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(cfg["seed"])
    nsym = cfg["nsym"]
    mu = cfg["mode"] - 1
    S, NC, N_FFT = 108 << mu, 96 << mu, 2048 << mu
    K = 13 * S + 1
    seg_layer, seg_mod0 = layout(cfg["layers"])
    carrier = np.arange(K)
    segment = np.array([ORDER[min(c // S, 12)] for c in carrier])
    # modulation of each segment per symbol, one layer changing at the epoch of mod_switch
    layers_next = list(cfg["layers"])
    epoch = np.zeros(nsym, int)
    if cfg["mod_switch"] is not None:
        switch_symbol, switch_layer, switch_mod = cfg["mod_switch"]
        layers_next[switch_layer] = (switch_mod, layers_next[switch_layer][1])
        epoch[switch_symbol:] = 1
    seg_mod_epoch = [seg_mod0, layout(layers_next)[1]]
    seg_mod_of = [seg_mod_epoch[e] for e in epoch]
    coherent_car = np.array([[seg_mod_of[n][s] != "dqpsk" for s in segment] for n in range(nsym)])
    # carrier range per symbol; a switch (symbol, guard) prunes from that symbol on
    ranges = []
    for n in range(nsym):
        guard = cfg["guard"]
        if cfg["switch"] is not None and n >= cfg["switch"][0]:
            guard = cfg["switch"][1]
        ranges.append((0, K - 1) if guard is None else (6 * S - guard, 7 * S - 1 + guard))
    assert cfg["switch"] is None or cfg["reset"] is None, "a switch and a reset in one test"
    in_range = np.array([(carrier >= a) & (carrier <= b) for a, b in ranges])

    # channel per symbol, symbol period at GI 1/4
    t_sym = 1.25 * N_FFT / (512e6 / 63)
    h = np.zeros((nsym, K), complex)
    if cfg["profile"] is not None:
        # the requirement's profiles, with Rayleigh fading of every path at the Doppler frequency
        powers, delays = channel.PROFILES[cfg["profile"]]
        offset = cfg["offset"]
        if offset == "sync":
            offset = sync_offset(powers, delays, N_FFT >> (cfg["gi"] + 2))
        gains = channel.path_gains(powers, rng.uniform(0, 2 * np.pi, len(powers)))
        fading = channel.Fading(cfg["doppler"], len(powers), rng) if cfg["doppler"] else None
        for n in range(nsym):
            g = gains if fading is None else gains * fading.gains([n * t_sym], 1.0)[:, 0]
            for p, delay in enumerate(delays):
                delay += offset
                h[n] += g[p] * np.exp(-2j * np.pi * carrier * delay / N_FFT)
    else:
        phases = rng.uniform(0, 2 * np.pi, len(cfg["paths"]))
        for n in range(nsym):
            for p, (delay, amp) in enumerate(cfg["paths"]):
                if cfg["ramp"] is not None and cfg["ramp"][0] == p:
                    _, start_db, end_db = cfg["ramp"]
                    amp = 10 ** ((start_db + (end_db - start_db) * n / (nsym - 1)) / 20)
                rot = phases[p] + (2 * np.pi * cfg["doppler"] * t_sym * n * (p > 0))
                h[n] += amp * np.exp(1j * rot) * np.exp(-2j * np.pi * carrier * delay / N_FFT)
        h /= math.sqrt(sum(a * a for _, a in cfg["paths"]))

    exps = np.zeros(nsym, int)
    if cfg["exps"] == "vary":
        exps = np.resize(np.array([0, 0, 1, 0, -1, 0, 1, 1, 0, -1, 0, 0, 1, 0]), nsym)
    for n in cfg["impulse"]:
        exps[n] = 3
    gain_db = np.zeros(nsym)
    exp_offset = np.zeros(nsym, int)
    for start, level_db, exp_step in cfg["levels"]:
        gain_db[start:] = level_db
        exp_offset[start:] = exp_step
    exps = exps + exp_offset
    sigma = 0.0 if cfg["cn_db"] is None else math.sqrt(10 ** (-cfg["cn_db"] / 10) / 2)

    # kinds per symbol
    kinds = np.zeros((nsym, K), int)
    for n in range(nsym):
        seg_mod = seg_mod_of[n]
        for pos, seg in enumerate(ORDER):
            base = pos * S
            if seg_mod[seg] == "dqpsk":
                for block in range(1 << mu):
                    for k in DIFF_OTHER:
                        kinds[n, base + 108 * block + k] = KIND_CP if k == 0 else KIND_TMCC
            else:
                k = np.arange(S)
                kinds[n, base + k[k % 12 == 3 * (n % 4)]] = KIND_SP
                for block in range(1 << mu):
                    for k in COHERENT_OTHER:
                        kinds[n, base + 108 * block + k] = KIND_AC
        kinds[n, K - 1] = KIND_CP

    # inter-segment interleaving spreads the layers of the coherent group over its segments
    # (doc/fdi.rst, without the rotation and randomization inside a segment), and a group of
    # several modulations shares the 64QAM cell scale
    partial = cfg["guard"] is not None or cfg["switch"] is not None

    def group_of(n):
        seg_mod = seg_mod_of[n]
        group = [s for s in range(13) if seg_mod[s] != "dqpsk" and not (partial and s == 0)]
        return group, len({seg_mod[s] for s in group}) > 1

    def scale_mod(n, seg):
        group, mixed = group_of(n)
        return "64qam" if mixed and seg in group else seg_mod_of[n][seg]

    def data_mod(n, seg, rank):
        group, _ = group_of(n)
        if seg not in group:
            return seg_mod_of[n][seg]
        q = group.index(seg) * NC + rank
        return seg_mod_of[n][group[q % len(group)]]

    x = np.zeros((nsym, K), complex)
    grid_pts = np.zeros((nsym, K), complex)
    for n in range(nsym):
        rank = {}
        for c in range(K):
            mod = seg_mod_of[n][segment[c]]
            if kinds[n, c] in (KIND_SP, KIND_CP):
                x[n, c] = 4 / 3
            elif kinds[n, c] == KIND_DATA:
                r = rank.get(segment[c], 0)
                rank[segment[c]] = r + 1
                if mod == "dqpsk":
                    x[n, c] = np.exp(1j * np.pi / 4 * rng.integers(8))
                else:
                    mod = data_mod(n, segment[c], r)
                    lmax = GRID[mod][1]
                    li = 2 * rng.integers(0, (lmax + 1) // 2 * 2) - lmax
                    lq = 2 * rng.integers(0, (lmax + 1) // 2 * 2) - lmax
                    x[n, c] = complex(li, lq) / NORM[mod]
                    # the point on the cell grid, K x / (8 / 3) with K = KQ / 64
                    point = x[n, c] * 3 * KQ[scale_mod(n, segment[c])] / 512
                    grid_pts[n, c] = complex(round(point.real), round(point.imag))
            else:
                x[n, c] = 4 / 3 * (1 if rng.integers(2) else -1)
    y = h * x + sigma * (rng.standard_normal((nsym, K)) + 1j * rng.standard_normal((nsym, K)))
    if cfg["seg_gain"] is not None:
        gain_symbol, gain_segment, gain = cfg["seg_gain"]
        y[gain_symbol, segment == gain_segment] *= gain
    for n in cfg["impulse"]:
        y[n] += 4.0 * (rng.standard_normal(K) + 1j * rng.standard_normal(K))
    v = y * BETA * (10.0 ** (gain_db / 20) * 2.0 ** -exps)[:, None]
    v_re = np.clip(np.round(v.real), -32768, 32767).astype(np.int64)
    v_im = np.clip(np.round(v.imag), -32768, 32767).astype(np.int64)
    impulse = np.zeros(nsym, bool)
    impulse[cfg["impulse"]] = True

    # reset plan: the reset falls inside symbol floor(at), the input restarts at the next symbol,
    # or for dp_idle the input stops before symbol at, the reset waits for the unit to be idle,
    # and the input restarts at symbol at
    restart = 0
    reset_kind = 0
    reset_at = -1
    restart_index = -1
    wait_idle = 0
    cut = set()
    per_symbol = ranges[0][1] - ranges[0][0] + 1
    if cfg["reset"] is not None:
        kind, at = cfg["reset"]
        reset_kind = 1 if kind == "rst" else 2
        reset_at = int(at * per_symbol)
        if kind == "dp_idle":
            wait_idle = 1
            restart = at
        else:
            restart = int(at) + 1
            cut = {int(at)}
        restart_index = restart * per_symbol

    with open(out / "input.txt", "w") as f:
        f.write(f"{sum(b - a + 1 for a, b in ranges)}\n")
        for n in range(nsym):
            c0, c1 = ranges[n]
            for c in range(c0, c1 + 1):
                seg = segment[c]
                f.write(f"{v_re[n, c]} {v_im[n, c]} {c} {int(c == c0)} {int(n == 0 and c == c0)} {n} "
                        f"{seg} {kinds[n, c]} {seg_layer[seg]} {epoch[n]} {int(impulse[n])} 1 {exps[n]}\n")
    counts = " ".join(str(n) for _, n in cfg["layers"]) + " 0" * (3 - len(cfg["layers"]))
    for name, layers in (("params.txt", cfg["layers"]), ("params_next.txt", layers_next)):
        params = " ".join(str(MOD_CODE[m]) for m, _ in layers) + " 7" * (3 - len(layers))
        (out / name).write_text(f"{params} {cfg['mode'] - 1} {cfg['gi']} {counts} {int(partial)}\n")
    threshold = np.zeros(nsym, int)
    for start, value in cfg["thresholds"]:
        threshold[start:] = value
    (out / "threshold.txt").write_text(" ".join(str(v) for v in threshold) + "\n")
    (out / "plan.txt").write_text(f"{reset_kind} {reset_at} {restart_index} {wait_idle}\n")

    # bit-true stored values
    y_re = sat((v_re + 16) >> 5, 11)
    y_im = sat((v_im + 16) >> 5, 11)
    p_re = sat((v_re + 8) >> 4, 12)
    p_im = sat((v_im + 8) >> 4, 12)
    ncol = (K + 2) // 3
    col_car = 3 * np.arange(ncol)
    col_ok = (col_car < K)
    col_car = np.minimum(col_car, K - 1)
    col_present = col_ok & coherent_car[:, col_car] & in_range[:, col_car]
    int_taps = {(var, p): rom.taps(var, p) for var in range(4) for p in range(3)}
    shifted = {(q, var, p): rom.shifted_taps(var, p, q) for q in range(rom.SHIFTS)
               for var in range(4) for p in range(3)}
    recip = [rom.recip(f) for f in range(128)]

    def align(value, shift):
        shift = min(max(shift, -15), 2)
        return value << shift if shift >= 0 else value >> -shift

    def time_columns(d, first_symbol):
        """Bit-true and double-precision time-interpolated columns of symbol d, and the columns
        present for it."""
        m = d + LAG_SYMBOLS
        t_re = np.zeros(ncol, np.int64)
        t_im = np.zeros(ncol, np.int64)
        t_float = np.zeros(ncol, complex)
        present = np.zeros(ncol, bool)
        for j in np.nonzero(col_present[m])[0]:
            c = 3 * j
            a = (d + 3 - j) % 4
            pl, pp = m - a, m - a - 4
            # a pilot never stored is left out like an impulse pilot, and a column with neither
            # pilot stored is absent
            kept_l = pl >= first_symbol and col_present[pl, j]
            kept_p = pp >= first_symbol and col_present[pp, j]
            if not (kept_l or kept_p):
                continue
            present[j] = True
            flag_l = bool(impulse[pl])
            flag_p = pp >= first_symbol and bool(impulse[pp])
            if kept_l != kept_p:
                flag_l, flag_p = not kept_l, not kept_p
            wl, wp = 1 + a, 3 - a
            if flag_l and not flag_p:
                wl, wp = 0, 4
            elif flag_p and not flag_l:
                wl, wp = 4, 0
            if pp < first_symbol:
                assert wp == 0, "a pilot from before the first symbol would be used"
                pp = pl
            t_re[j] = wl * align(int(p_re[pl, c]), exps[pl] - exps[d]) + \
                wp * align(int(p_re[pp, c]), exps[pp] - exps[d])
            t_im[j] = wl * align(int(p_im[pl, c]), exps[pl] - exps[d]) + \
                wp * align(int(p_im[pp, c]), exps[pp] - exps[d])
            al = v[pl, c] / 16 * 2.0 ** (exps[pl] - exps[d])
            ap = v[pp, c] / 16 * 2.0 ** (exps[pp] - exps[d])
            t_float[j] = (wl * al + wp * ap) / 4
        return t_re, t_im, t_float, present

    def output_range(d):
        """Carriers of d that d + 3 covers too."""
        m = d + LAG_SYMBOLS
        return max(ranges[d][0], ranges[m][0]), min(ranges[d][1], ranges[m][1])

    def frequency(d, t_re, t_im, t_float, present, q_bit, q_float):
        """Bit-true filter with shift q_bit and the double-precision one with q_float."""
        h_re = np.zeros(K, np.int64)
        h_im = np.zeros(K, np.int64)
        h_float = np.zeros(K, complex)
        lo, hi = output_range(d)
        for c in range(lo, hi + 1):
            j0, p = c // 3, c % 3
            cols = [j0 - 3 + k for k in range(8)]
            pres = [0 <= jj < ncol and present[jj] for jj in cols]
            var = variant_of(pres)
            taps = shifted[(q_bit, var, p)]
            proto = _sinc(p) if var == 0 else np.array(int_taps[(var, p)], float) / 4096.0
            ftaps = fchest.shifted_taps(proto, p, q_float)
            acc_re = sum(taps[k][0] * int(t_re[cols[k]]) - taps[k][1] * int(t_im[cols[k]])
                         for k in range(8) if pres[k])
            acc_im = sum(taps[k][0] * int(t_im[cols[k]]) + taps[k][1] * int(t_re[cols[k]])
                         for k in range(8) if pres[k])
            h_re[c] = sat((acc_re + (1 << 13)) >> 14, 15)
            h_im[c] = sat((acc_im + (1 << 13)) >> 14, 15)
            h_float[c] = sum(ftaps[k] * t_float[cols[k]] for k in range(8) if pres[k])
        return h_re, h_im, h_float

    # profile job of a symbol, bit-true and in double precision, sized by the range of m
    def profile_job(t_re, t_im, t_float, thr, m):
        if ranges[m][0] == 0 and not small:
            job_size, job_first, job_count = 512 << mu, 0, 13 * S // 3 + 1
        else:
            job_size, job_first, job_count = 64 << mu, 2 * S, S // 3
        narrow = int(ranges[m][0] != 0 and not small)
        job_scale = 32 if narrow else 4
        ref_bin = fchest.reference_bin(job_size, cfg["gi"])
        x_re = np.zeros(job_size, np.int64)
        x_im = np.zeros(job_size, np.int64)
        x_float = np.zeros(job_size, complex)
        x_re[:job_count] = t_re[job_first:job_first + job_count]
        x_im[:job_count] = t_im[job_first:job_first + job_count]
        x_float[:job_count] = t_float[job_first:job_first + job_count]
        assert np.all(np.abs(x_re) <= 32768) and np.all(np.abs(x_im) <= 32768)
        z_re, z_im, z_exp = btfft.ifft_job(x_re, x_im)
        if cfg["fixed"]:
            z_re, z_im = np.zeros_like(z_re), np.zeros_like(z_im)
        power = z_re.astype(np.int64) ** 2 + z_im.astype(np.int64) ** 2
        peak = int(power.max())
        report = None
        if peak > 0:
            survive = power * 65536 >= thr * peak
            first, span = fchest.path_span(survive, ref_bin)
            last = first + span
            report = (sat_path((job_scale * first + 1) // 3), sat_path((job_scale * last + 1) // 3),
                      fchest.shift_of(first, span, job_size))
        chosen = None if cfg["fixed"] else fchest.select_shift(x_float, thr / 65536.0, ref_bin)
        return dict(x_re=x_re, x_im=x_im, z_re=z_re, z_im=z_im, exp=int(z_exp), report=report,
                    q_float=None if chosen is None else chosen[2], size=job_size, narrow=narrow)

    # pilot reference of the CSI per symbol: power and count of the pilot observations
    pilot_power = np.zeros(nsym, np.int64)
    pilot_count = np.zeros(nsym, np.int64)
    for n in range(nsym):
        obs = in_range[n] & coherent_car[n] & ((kinds[n] == KIND_SP) | (kinds[n] == KIND_CP)) & \
            (carrier % 12 == 3 * (n % 4))
        pilot_power[n] = int(np.sum(y_re[n, obs] ** 2 + y_im[n, obs] ** 2))
        pilot_count[n] = int(np.sum(obs))

    def reference(d, first_symbol):
        """CSI base of d and the exact reference in log2, averaged over the whole symbols from the
        restart to d + 2 with the impulse flag clear and a nonzero pilot sum, and the same
        average of the true channel power at the input level."""
        average, seen = 0, 0
        exact = level = 0.0
        for n in range(first_symbol, d + 3):
            if n in cut or impulse[n] or pilot_power[n] == 0:
                continue
            lg = log8(int(pilot_power[n])) - log8(int(pilot_count[n])) + 16 * int(exps[n])
            average += ((lg << CSI_REF_FRAC) - average) >> seen
            gain = 2.0 ** -seen
            exact += gain * (math.log2(4 * pilot_power[n] / pilot_count[n]) + 2 * exps[n] - exact)
            level += gain * (channel_log2[n] - level)
            seen = min(seen + 1, CSI_REF_SHIFT)
        base = ((average + (1 << (CSI_REF_FRAC - 1))) >> CSI_REF_FRAC) - 16 * exps[d] - \
            CSI_BASE_OFFSET
        return base, exact - 2 * exps[d], level

    # log2 of the mean true channel power of each symbol's coherent data carriers at its input level
    channel_log2 = np.zeros(nsym)
    for n in range(nsym):
        sel = in_range[n] & coherent_car[n] & (kinds[n] == KIND_DATA)
        if np.any(sel):
            channel_log2[n] = math.log2(float(np.mean(np.abs(h[n, sel]) ** 2))) + \
                gain_db[n] / (10 * math.log10(2))

    def seg_power(n, seg):
        sel = in_range[n] & (segment == seg) & (kinds[n] == KIND_DATA)
        return int(np.sum(y_re[n, sel] ** 2 + y_im[n, sel] ** 2))

    def coherent_cell(yr, yi, hr, hi, mod, base):
        u = hr * hr + hi * hi
        if u == 0:
            return 0, 0, 0
        zr = yr * hr + yi * hi
        zi = yi * hr - yr * hi
        n = floor_log2(u)
        f = ((u >> (n - 7)) if n >= 7 else (u << (7 - n))) - 128
        w = (recip[f] * KQ[mod] + (1 << 14)) >> 15
        cr = int(np.clip((zr * w + (1 << (n + 6))) >> (n + 7), -127, 127))
        ci = int(np.clip((zi * w + (1 << (n + 6))) >> (n + 7), -127, 127))
        return cr, ci, min(max((log8(u) - base) >> 2, 0), 15)

    def dq_cell(value, t):
        if t > 0:
            return int(np.clip((value + (1 << (t - 1))) >> t, -127, 127))
        return int(np.clip(value << -t, -127, 127))

    def stream_rows(first_symbol):
        rows = []
        fades = 0
        wide = 0
        jobs = []
        q_bit = q_float = 0
        for d in range(first_symbol, nsym - LAG_SYMBOLS):
            valid = d >= first_symbol + 3
            if valid:
                t_re, t_im, t_float, present = time_columns(d, first_symbol)
                h_re, h_im, hest = frequency(d, t_re, t_im, t_float, present, q_bit, q_float)
                # the job of d is taken at the start of d + 3 and reported before d + 4 starts,
                # when the three symbols before d + 3 stored pilots over its range
                m = d + LAG_SYMBOLS
                if all(pilot_count[n] > 0 and ranges[n][0] <= ranges[m][0] for n in range(m - 3, m)):
                    job = profile_job(t_re, t_im, t_float, int(threshold[m]), m)
                    job["symbol"] = m
                    job["shift"] = q_bit
                    jobs.append(job)
                    if job["report"] is not None:
                        q_bit = job["report"][2]
                    if job["q_float"] is not None:
                        q_float = job["q_float"]
            unit = 4 / 3 * BETA * 10.0 ** (gain_db[d] / 20) * 2.0 ** -exps[d] / 16
            if valid:
                base, ref_log2, ref_level = reference(d, first_symbol)
            # cells near the true channel power that the reference averages, on symbols whose
            # pilots all have d's level
            window = range(max(d - 4, 0), d + LAG_SYMBOLS + 1)
            steady = valid and all(gain_db[n] == gain_db[d] for n in window)
            rank = {}
            first = True
            # whole segments of the part of d that d + 3 covers, only segment 0 when either is pruned
            lo, hi = output_range(d)
            whole = ranges[d][0] == 0 and ranges[d + LAG_SYMBOLS][0] == 0
            for c in range(lo, hi + 1):
                if kinds[d, c] != KIND_DATA:
                    continue
                seg = segment[c]
                if not whole and seg != 0:
                    continue
                r = rank.get(seg, 0)
                rank[seg] = r + 1
                mod = seg_mod_of[d][seg] if seg_mod_of[d][seg] == "dqpsk" else scale_mod(d, seg)
                ht = h[d, c] * unit
                fade = int(abs(h[d, c]) ** 2 < 2 ** -9)
                cell = (0, 0, 0)
                est_fade = 0
                near = 0
                hf = 0j
                if valid and mod != "dqpsk":
                    cell = coherent_cell(int(y_re[d, c]), int(y_im[d, c]), int(h_re[c]), int(h_im[c]),
                                         mod, base)
                    hf = hest[c]
                    est_fade = int(abs(hf) ** 2 < 2 ** (ref_log2 - FADE_BELOW_LOG2))
                    fades += est_fade
                    wide += int(int(h_re[c]) ** 2 + int(h_im[c]) ** 2 >= 1 << 25)
                    near = int(steady and not impulse[d] and
                               abs(math.log2(max(abs(h[d, c]) ** 2, 1e-30)) +
                                   gain_db[d] / (10 * math.log10(2)) - ref_level) < NEAR_MEAN_LOG2)
                elif valid:
                    # a reset keeps the sums, so every symbol received whole counts
                    src = max(n for n in range(d + 3) if n not in cut and not impulse[n])
                    total = seg_power(src, seg)
                    if total == 0:
                        cell = (0, 0, DQPSK_CSI)
                    else:
                        hh = floor_log2(total) + 2 * (exps[src] - exps[d]) - mu - 6
                        t = min(max((hh >> 1) - 6, -7), 10)
                        cell = (dq_cell(int(y_re[d, c]), t), dq_cell(int(y_im[d, c]), t), DQPSK_CSI)
                if impulse[d] or not valid:
                    cell = (cell[0], cell[1], 0)
                layer = seg_layer[seg]
                rows.append((int(first), d, seg * NC + r, seg, layer, int(impulse[d]), int(valid),
                             int(mod != "dqpsk"), int(grid_pts[d, c].real), int(grid_pts[d, c].imag),
                             ht.real, ht.imag, hf.real, hf.imag, fade, est_fade,
                             cell[0], cell[1], cell[2], near))
                first = False
        return rows, fades, jobs, wide

    rows0, fades0, jobs0, wide0 = stream_rows(0)
    wide = wide0
    if cfg["reset"] is not None:
        rows1, fades1, jobs1, wide1 = stream_rows(restart)
        wide += wide1
        # a job taken at or after the symbol of the reset is dropped by it
        cut_symbol = cfg["reset"][1] if cfg["reset"][0] == "dp_idle" else int(cfg["reset"][1])
        # a reset while the job of its symbol is sent drops that job, which stays in the list so
        # that the bench checks its points up to the reset
        if cfg["reset"][0] == "dp_send":
            cut_symbol += 1
        jobs = [j for j in jobs0 if j["symbol"] < cut_symbol] + jobs1
    else:
        rows1, fades1, jobs = [], fades0, jobs0
    with open(out / "jobs.txt", "w") as f:
        f.write(f"{len(jobs)}\n")
        for job in jobs:
            reported = job["report"] is not None
            first_path, last_path, shift = job["report"] if reported else (0, 0, 0)
            f.write(f"{job['symbol']} {job['size']} {job['narrow']} {int(reported)} {first_path}"
                    f" {last_path} {shift} {job['exp']}\n")
            for k in range(job['size']):
                f.write(f"{job['x_re'][k]} {job['x_im'][k]} {job['z_re'][k]} {job['z_im'][k]}\n")
    shifts = [j["report"][2] for j in jobs if j["report"] is not None]
    reports = [(j["report"][0], j["report"][1]) for j in jobs if j["report"] is not None]
    with open(out / "expected.txt", "w") as f:
        f.write(f"{len(rows0)} {len(rows1)} {cfg['tol'] if cfg['tol'] is not None else -1} {wide}\n")
        for r in rows0 + rows1:
            f.write(" ".join(f"{v:.6f}" if isinstance(v, float) else str(v) for v in r) + "\n")
    print(f"{args.test}: mode {cfg['mode']}, carriers {ranges[0]} to {ranges[-1]}, "
          f"{len(rows0)} + {len(rows1)} cells, "
          f"estimate fades {fades1 if cfg['reset'] else fades0}, |H|^2 >= 2^25 on {wide} cells")
    print(f"{len(jobs)} profile jobs of {sorted(set(j['size'] for j in jobs))} points, "
          f"{len(reports)} reports, shifts {sorted(set(shifts))}, "
          f"first and last paths {sorted(set(reports))}")


if __name__ == "__main__":
    main()
