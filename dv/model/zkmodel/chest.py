import numpy as np

from . import ofdm
from . import params as P


def pilot_grid(geometry, first_symbol, nsym):
    """Mask (symbols, carriers) of SP and CP cells usable for estimation, and
    the transmitted value of every carrier position."""
    g = geometry
    mask = np.zeros((nsym, g.ncar), bool)
    coherent_car = np.zeros(g.ncar, bool)
    for s in range(P.SEGMENTS):
        if g.coherent[s]:
            coherent_car[g.base[s]:g.base[s] + g.nseg] = True
    coherent_car[-1] = True
    for row in range(nsym):
        kinds = g.kinds[(first_symbol + row) % 4]
        mask[row] = ((kinds == ofdm.KIND_SP) | (kinds == ofdm.KIND_CP)) & coherent_car
    return mask, coherent_car, g.pilot_value(np.arange(g.ncar))


def time_interpolate(y, geometry, first_symbol, skip=None):
    """LS estimates on every third carrier of coherent segments for every
    symbol, linear in time between the SPs four symbols apart. Symbols
    flagged in `skip` give no pilots, so their neighbours bridge them."""
    g = geometry
    nsym = y.shape[0]
    mask, coherent_car, ref = pilot_grid(g, first_symbol, nsym)
    if skip is not None:
        mask[np.asarray(skip, bool)] = False
    cols = np.nonzero((np.arange(g.ncar) % 3 == 0) & coherent_car)[0]
    h = np.zeros((nsym, cols.size), np.complex128)
    rows = np.arange(nsym)
    for j, c in enumerate(cols):
        have = np.nonzero(mask[:, c])[0]
        if have.size == 0:
            continue
        ls = y[have, c] / ref[c]
        if have.size == 1:
            h[:, j] = ls[0]
            continue
        h[:, j] = (np.interp(rows, have, ls.real) + 1j * np.interp(rows, have, ls.imag))
    return cols, h


def _spans(cols):
    breaks = np.nonzero(np.diff(cols) != 3)[0] + 1
    return np.split(np.arange(cols.size), breaks)


def frequency_linear(cols, h, ncar):
    out = np.zeros((h.shape[0], ncar), np.complex128)
    for span in _spans(cols):
        c = cols[span]
        lo, hi = c[0], c[-1] + 1
        car = np.arange(lo, min(hi + 2, ncar))
        for row in range(h.shape[0]):
            out[row, car] = (np.interp(car, c, h[row, span].real)
                             + 1j * np.interp(car, c, h[row, span].imag))
    return out


def delay_profile(cols, h, nfft, size=None):
    """Power delay profile of the time-interpolated comb, averaged over
    symbols, on a circular grid of `size` bins spanning nfft / 3 samples."""
    m = cols.size
    size = size or 1 << int(np.ceil(np.log2(4 * m)))
    win = np.hanning(m + 2)[1:-1]
    spec = np.fft.ifft(h * win[None, :], n=size, axis=1)
    power = (np.abs(spec) ** 2).mean(axis=0)
    return np.arange(size) * (nfft / 3) / size, power


def select_paths(delays, power, threshold_db=-13.0, pre_echo=None):
    """Span (first, last) in samples of the profile bins above the threshold.

    The comb aliases delays modulo nfft / 3, so delays are read in the range
    from -pre_echo up, which assumes the window sits on the first path."""
    period = delays[1] * delays.size
    if pre_echo is None:
        pre_echo = period / 16
    signed = np.where(delays >= period - pre_echo, delays - period, delays)
    kept = power >= power.max() * 10 ** (threshold_db / 10)
    return signed[kept].min(), signed[kept].max()


def frequency_paths(cols, h, ncar, nfft, threshold_db=-13.0, margin=8.0, taps=24):
    """Frequency interpolation with a filter matched to the selected paths.

    The comb is shifted to the centre of the kept delay span, interpolated by
    a Hann-windowed sinc low pass, and shifted back. The pass band covers the
    span plus a margin and the window's transition band, so the span is not
    attenuated. Kernels are renormalized at span edges."""
    delays, power = delay_profile(cols, h, nfft)
    lo, hi = select_paths(delays, power, threshold_db)
    centre = 0.5 * (lo + hi)
    width = (hi - lo + 2 * margin) / (nfft / 3)
    cutoff = min(1.0, width + 3.2 / (taps + 1))
    out = np.zeros((h.shape[0], ncar), np.complex128)
    ramp = lambda c: np.exp(-2j * np.pi * c * centre / nfft)
    reach = taps / 2
    for span in _spans(cols):
        c = cols[span]
        hs = h[:, span] / ramp(c)[None, :]
        car = np.arange(c[0], min(c[-1] + 3, ncar))
        pos = (car[:, None] - c[None, :]) / 3.0
        near = np.abs(pos) <= reach
        kern = np.where(near, cutoff * np.sinc(cutoff * pos)
                        * (0.5 + 0.5 * np.cos(np.pi * pos / (reach + 1))), 0.0)
        kern /= kern.sum(axis=1, keepdims=True)
        out[:, car] = (hs @ kern.T) * ramp(car)[None, :]
    return out, (lo, hi)


def sinc8_taps(p):
    """Eight Hann-windowed sinc taps for an output p / 3 past column 3."""
    x = p / 3.0 - (np.arange(8) - 3)
    g = np.sinc(x) * (0.5 + 0.5 * np.cos(np.pi * x / 5))
    return g / g.sum()


def frequency_sinc8(cols, h, ncar):
    """Fixed eight-column interpolator of doc/chest.rst in double precision,
    with its linear, extrapolating and hold variants where columns are
    missing."""
    ncol = (ncar - 1) // 3 + 1
    full = np.zeros((h.shape[0], ncol + 8), np.complex128)
    present = np.zeros(ncol + 8, bool)
    full[:, cols // 3 + 3] = h
    present[cols // 3 + 3] = True
    out = np.zeros((h.shape[0], ncar), np.complex128)
    taps = {1: sinc8_taps(1), 2: sinc8_taps(2)}
    for c in range(ncar):
        j0, p = divmod(c, 3)
        base = j0 + 3
        if p == 0:
            out[:, c] = full[:, base]
            continue
        win = present[base - 3:base + 5]
        lin = p / 3.0
        if win.all():
            out[:, c] = full[:, base - 3:base + 5] @ taps[p]
        elif present[base] and present[base + 1]:
            out[:, c] = (1 - lin) * full[:, base] + lin * full[:, base + 1]
        elif present[base - 1]:
            out[:, c] = (1 + lin) * full[:, base] - lin * full[:, base - 1]
        else:
            out[:, c] = full[:, base]
    return out


def estimate(y, geometry, first_symbol, method="paths", threshold_db=-13.0, skip=None):
    """Channel estimate for every carrier of every symbol. Methods: paths
    (profile-selected filter), sinc8 (the fixed filter of doc/chest.rst) and
    linear."""
    cols, h = time_interpolate(y, geometry, first_symbol, skip)
    if method == "linear":
        return frequency_linear(cols, h, geometry.ncar)
    if method == "sinc8":
        return frequency_sinc8(cols, h, geometry.ncar)
    est, _ = frequency_paths(cols, h, geometry.ncar, geometry.nfft, threshold_db)
    return est


def sdr_db(h_true, h_est, mask=None):
    """Average channel power over average estimation error power."""
    if mask is not None:
        h_true = h_true[mask]
        h_est = h_est[mask]
    return 10 * np.log10(np.mean(np.abs(h_true) ** 2) / np.mean(np.abs(h_est - h_true) ** 2))
