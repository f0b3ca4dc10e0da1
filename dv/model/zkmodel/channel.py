import numpy as np

from . import params as P

# power ratios and delays in mode-1 samples of the channel-estimation profiles
PROFILES = {
    "1:1/50": ((1.0, 1.0), (0, 50)),
    "1:1/500": ((1.0, 1.0), (0, 500)),
    "5:3:2": ((5.0, 3.0, 2.0), (0, 250, 500)),
}


def awgn(samples, cn_db, mode, rng, signal_power=None):
    """Add complex noise for a C/N in dB measured over the occupied band
    (total carriers times the carrier spacing)."""
    x = np.asarray(samples)
    power = np.mean(np.abs(x) ** 2) if signal_power is None else signal_power
    occupied = P.total_carriers(mode) / P.fft_size(mode)
    variance = power / 10 ** (cn_db / 10) / occupied
    noise = rng.normal(size=x.size) + 1j * rng.normal(size=x.size)
    return x + noise * np.sqrt(variance / 2), variance


def path_gains(powers, phases=None):
    powers = np.asarray(powers, np.float64)
    amps = np.sqrt(powers / powers.sum())
    if phases is None:
        phases = np.zeros(powers.size)
    return amps * np.exp(1j * np.asarray(phases))


class Fading:
    """Sum-of-sinusoids Rayleigh process per path, normalized to unit power."""

    def __init__(self, doppler_hz, paths, rng, sinusoids=32):
        self.fd = doppler_hz
        self.angles = 2 * np.pi * (np.arange(sinusoids)[None, :] + rng.random((paths, 1))) / sinusoids
        self.phases = 2 * np.pi * rng.random((paths, sinusoids))
        self.sinusoids = sinusoids

    def gains(self, n, fs):
        """(paths, samples) gains at sample times n / fs."""
        t = np.asarray(n, np.float64) / fs
        out = np.zeros((self.angles.shape[0], t.size), np.complex128)
        for k in range(self.sinusoids):
            arg = (2 * np.pi * self.fd * np.cos(self.angles[:, k:k + 1]) * t[None, :]
                   + self.phases[:, k:k + 1])
            out += np.exp(1j * arg)
        return out / np.sqrt(self.sinusoids)


def multipath(samples, gains, delays, fading=None, fs=P.SAMPLE_RATE_HZ, first_sample=0):
    """Sum of delayed copies. Gains are constants or scale a fading process."""
    x = np.asarray(samples)
    out = np.zeros_like(x, dtype=np.complex128)
    n = first_sample + np.arange(x.size)
    proc = fading.gains(n, fs) if fading is not None else None
    for p, (g, d) in enumerate(zip(gains, delays)):
        shifted = np.zeros_like(out)
        shifted[d:] = x[:x.size - d]
        out += shifted * (g if proc is None else g * proc[p])
    return out


def frequency_response(gains, delays, mode, fading_gains=None):
    """Channel per carrier (carriers,) or (symbols, carriers) for static or
    per-symbol path gains."""
    nfft = P.fft_size(mode)
    ncar = P.total_carriers(mode)
    k = np.arange(ncar) - (ncar - 1) // 2
    phase = np.exp(-2j * np.pi * np.outer(np.asarray(delays), k) / nfft)
    g = np.asarray(gains)[:, None] if fading_gains is None else (
        np.asarray(gains)[None, :, None] * fading_gains[:, :, None])
    if fading_gains is None:
        return (g * phase).sum(axis=0)
    return (g * phase[None, :, :]).sum(axis=1)


def delay_step(samples, start, delay):
    """Handover to a farther transmitter: from sample `start` on, the signal
    arrives `delay` samples later, so the `delay` samples before `start` are
    received again."""
    x = np.asarray(samples)
    if not 0 < delay <= start < x.size:
        raise ValueError("the step must fall inside the signal, after `delay` samples")
    return np.concatenate((x[:start], x[start - delay:x.size - delay]))


def carrier_offset(samples, offset_hz, fs=P.SAMPLE_RATE_HZ, first_sample=0):
    n = first_sample + np.arange(len(samples))
    return np.asarray(samples) * np.exp(2j * np.pi * offset_hz * n / fs)


def resample(samples, ppm, taps=64, beta=8.0):
    """Sampling-rate offset: output k is the input at time k (1 + ppm 1e-6),
    by Kaiser-windowed sinc interpolation."""
    x = np.asarray(samples)
    ratio = 1.0 + ppm * 1e-6
    count = int(np.floor((x.size - taps) / ratio))
    out = np.zeros(count, np.complex128)
    half = taps // 2
    window = np.kaiser(taps, beta)
    grid = np.linspace(-half, half, taps)
    chunk = 1 << 16
    for start in range(0, count, chunk):
        k = np.arange(start, min(start + chunk, count))
        t = k * ratio
        base = np.floor(t).astype(np.int64)
        idx = base[:, None] + np.arange(-half + 1, half + 1)[None, :]
        dist = idx - t[:, None]
        kern = np.sinc(dist) * np.interp(dist, grid, window)
        valid = (idx >= 0) & (idx < x.size)
        vals = np.where(valid, x[np.clip(idx, 0, x.size - 1)], 0)
        out[k] = (vals * kern).sum(axis=1)
    return out


def impulse_burst(samples, start, length, power_db, rng, signal_power=None):
    """Gaussian noise burst `power_db` above the signal power."""
    x = np.array(samples, np.complex128)
    power = np.mean(np.abs(x) ** 2) if signal_power is None else signal_power
    amp = np.sqrt(power * 10 ** (power_db / 10) / 2)
    end = min(start + length, x.size)
    x[start:end] += amp * (rng.normal(size=end - start) + 1j * rng.normal(size=end - start))
    return x


def symbol_response(cfg, gains, delays, fading=None, nsym=1, first_sample=0):
    """True channel per symbol and carrier, with faded path gains averaged
    over each FFT window."""
    if fading is None:
        return np.tile(frequency_response(gains, delays, cfg.mode), (nsym, 1))
    nfft = P.fft_size(cfg.mode)
    length = P.symbol_samples(cfg.mode, cfg.gi)
    gi = P.gi_samples(cfg.mode, cfg.gi)
    per_symbol = np.zeros((nsym, len(gains)), np.complex128)
    for n in range(nsym):
        t = first_sample + n * length + gi + np.arange(0, nfft, 16)
        per_symbol[n] = fading.gains(t, P.SAMPLE_RATE_HZ).mean(axis=1)
    return frequency_response(gains, delays, cfg.mode, per_symbol)
