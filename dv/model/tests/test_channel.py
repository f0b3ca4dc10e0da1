#!/usr/bin/env python3
"""Channel models, channel-estimation SDR on the reference profiles, and a
two-symbol impulse burst recovered through time interleaving.

The SDR floors below are sanity limits of this model, not the project's SDR
target, which compares the RTL against this estimator. Faded runs get 4 dB
less because one short realization of the fading can sit in a fade, and SDR
is taken against the unfaded C/N."""

import numpy as np
from scipy import special

from common import Checker

from zkmodel import channel, chest, ofdm, receiver, transmitter
from zkmodel import params as P

SDR_FLOOR_DB = {"1:1/50": 24.0, "1:1/500": 20.0, "5:3:2": 20.0}
FADED_ALLOWANCE_DB = 4.0
# the fixed eight-tap filter only reaches about 240 samples, so only the 0/50
# profile has a floor for it
FIXED_FLOOR_DB = 22.0


def true_channel(cfg, gains, delays, fading, nsym):
    return channel.symbol_response(cfg, gains, delays, fading, nsym)


def main():
    chk = Checker("test_channel")
    rng = np.random.default_rng(31)

    # AWGN calibration: MER of data carriers with the true channel
    cfg = P.Config(1, 0, [P.Layer("qpsk", "1/2", 0, 13)])
    nsym = 40
    tx = transmitter.Transmitter(cfg, seed=2)
    sent = tx.run(nsym)
    geo = ofdm.Geometry(cfg)
    noisy, _ = channel.awgn(sent.samples, 20.0, 1, rng)
    y = ofdm.demodulate(cfg, noisy, nsym)
    err = y - sent.carriers
    data = np.zeros_like(y, bool)
    for row in range(nsym):
        data[row, geo.data_index[row % 4].reshape(-1)] = True
    mer = 10 * np.log10(np.mean(np.abs(sent.carriers[data]) ** 2) / np.mean(np.abs(err[data]) ** 2))
    total = np.mean(np.abs(sent.carriers) ** 2) / np.mean(np.abs(sent.carriers[data]) ** 2)
    expect = 20.0 - 10 * np.log10(total)
    print(f"AWGN 20 dB: data-carrier MER {mer:.2f} dB, expected {expect:.2f} dB")
    chk.check(abs(mer - expect) < 0.3, "AWGN level")

    # static multipath against the analytic response
    gains = channel.path_gains((5, 3, 2), (0, 1.0, 2.0))
    delays = (0, 250, 500)
    faded = channel.multipath(sent.samples, gains, delays)
    y = ofdm.demodulate(cfg, faded, nsym)
    h = channel.frequency_response(gains, delays, 1)
    resp = y[1:] / np.where(sent.carriers[1:] == 0, 1, sent.carriers[1:])
    used = sent.carriers[1:] != 0
    chk.check(np.max(np.abs(resp[used] - np.broadcast_to(h, resp.shape)[used])) < 1e-9,
              "multipath response differs from the analytic response")

    # SDR on the profiles, static and at 39.5 Hz, mode 1, GI 1/4, 20 dB
    nsym = 64
    sent = tx.run(nsym)
    rx = receiver.Receiver(cfg)
    for name, (powers, delays) in channel.PROFILES.items():
        for doppler in (0.0, 39.5):
            gains = channel.path_gains(powers, rng.uniform(0, 2 * np.pi, len(powers)))
            fading = channel.Fading(doppler, len(powers), rng) if doppler else None
            faded = channel.multipath(sent.samples, gains, delays, fading)
            noisy, _ = channel.awgn(faded, 20.0, 1, rng, signal_power=np.mean(np.abs(sent.samples) ** 2))
            y = ofdm.demodulate(cfg, noisy, nsym)
            est = chest.estimate(y, geo, 0)
            truth = true_channel(cfg, gains, delays, fading, nsym)
            mask = np.zeros((nsym, geo.ncar), bool)
            for row in range(4, nsym - 4):
                mask[row, geo.data_index[row % 4].reshape(-1)] = True
            sdr = chest.sdr_db(truth, est, mask)
            lin = chest.sdr_db(truth, chest.estimate(y, geo, 0, method="linear"), mask)
            fixed = chest.sdr_db(truth, chest.estimate(y, geo, 0, method="sinc8"), mask)
            print(f"SDR {name} at {doppler} Hz: path-selected {sdr:.1f} dB, fixed eight-tap "
                  f"{fixed:.1f} dB, linear {lin:.1f} dB")
            if name == "1:1/50":
                chk.check(fixed >= FIXED_FLOOR_DB - (FADED_ALLOWANCE_DB if doppler else 0.0),
                          f"fixed-filter SDR {name} {doppler} Hz: {fixed:.1f} dB")
            floor = SDR_FLOOR_DB[name] - (FADED_ALLOWANCE_DB if doppler else 0.0)
            chk.check(sdr >= floor, f"SDR {name} {doppler} Hz: {sdr:.1f} dB")

    # 0/500 1:1 at GI 1/4 decodes error-free at high C/N
    cfg2 = P.Config(1, 0, [P.Layer("qpsk", "1/2", 0, 1), P.Layer("16qam", "1/2", 0, 12)], True)
    nsym = 110
    tx2 = transmitter.Transmitter(cfg2, seed=3)
    sent2 = tx2.run(nsym)
    gains = channel.path_gains((1, 1), (0, 2.0))
    faded = channel.multipath(sent2.samples, gains, (0, 500))
    noisy, _ = channel.awgn(faded, 30.0, 1, rng, signal_power=np.mean(np.abs(sent2.samples) ** 2))
    got = receiver.Receiver(cfg2).run(noisy, nsym)
    ref = tx2.layer_packets(sent2.frames, 1)
    wrong = sum(1 for k, (d, _) in got.layers[1].items() if not np.array_equal(d, ref[k]))
    print(f"1:1/500 at GI 1/4, 16QAM 1/2: {len(got.layers[1])} packets, {wrong} wrong")
    chk.check(len(got.layers[1]) > 50 and wrong == 0, "0/500 profile decoding")

    # Doppler process statistics
    fad = channel.Fading(39.5, 1, rng)
    g = fad.gains(np.arange(0, int(4 * P.SAMPLE_RATE_HZ), 400), P.SAMPLE_RATE_HZ)[0]
    chk.check(abs(np.mean(np.abs(g) ** 2) - 1) < 0.25, "fading power")
    lag = int(round(0.25 / 39.5 * P.SAMPLE_RATE_HZ / 400))
    corr = np.mean(g[lag:] * np.conj(g[:-lag])).real / np.mean(np.abs(g) ** 2)
    expect = special.j0(2 * np.pi * 0.25)
    print(f"fading autocorrelation at fd*t = 0.25: {corr:.2f} (J0 gives {expect:.2f})")
    chk.check(abs(corr - expect) < 0.1, "fading autocorrelation")

    # carrier offset and resampling
    n = np.arange(20000)
    tone = np.exp(2j * np.pi * 0.0123 * n)
    back = channel.carrier_offset(channel.carrier_offset(tone, 1000.0), -1000.0)
    chk.check(np.max(np.abs(back - tone)) < 1e-9, "carrier offset inverse")
    for ppm in (100.0, -100.0):
        out = channel.resample(tone, ppm)
        k = np.arange(out.size)
        ideal = np.exp(2j * np.pi * 0.0123 * k * (1 + ppm * 1e-6))
        inner = slice(64, out.size - 64)
        err_db = 10 * np.log10(np.mean(np.abs(out[inner] - ideal[inner]) ** 2))
        print(f"resampling at {ppm:+.0f} ppm: error {err_db:.1f} dB")
        chk.check(err_db < -60, f"resampling error at {ppm} ppm")

    # two-symbol impulse burst with I = 4
    cfg3 = P.Config(1, 1, [P.Layer("qpsk", "1/2", 1, 1), P.Layer("64qam", "7/8", 1, 12)], True)
    nsym = 4 * P.SYMBOLS_PER_FRAME + 6
    tx3 = transmitter.Transmitter(cfg3, seed=8)
    sent3 = tx3.run(nsym)
    length = P.symbol_samples(1, 1)
    hit = channel.impulse_burst(sent3.samples, 430 * length, 2 * length, 20.0, rng)
    noisy, _ = channel.awgn(hit, 32.0, 1, rng, signal_power=np.mean(np.abs(sent3.samples) ** 2))
    rx3 = receiver.Receiver(cfg3, impulse_ratio=4.0)
    got = rx3.run(noisy, nsym)
    chk.check(list(np.nonzero(rx3.flags)[0]) == [430, 431], f"impulse flags {np.nonzero(rx3.flags)[0]}")
    for index in range(2):
        ref = tx3.layer_packets(sent3.frames, index)
        dec = got.layers[index]
        wrong = sum(1 for k, (d, _) in dec.items() if not np.array_equal(d, ref[k]))
        fixed = sum(1 for _, c in dec.values() if c > 0)
        print(f"impulse, layer {'AB'[index]}: {len(dec)} packets, {wrong} wrong, "
              f"{fixed} with RS corrections")
        chk.check(len(dec) >= 10 and wrong == 0, f"impulse layer {'AB'[index]}")

    # handover: from the step on, every sample is the one sent 40 earlier
    x = np.arange(1000) + 0j
    y = channel.delay_step(x, 600, 40)
    chk.check(y.size == x.size and np.array_equal(y[:600], x[:600]) and
              np.array_equal(y[600:], x[560:960]), "delay step")
    chk.finish()


if __name__ == "__main__":
    main()
