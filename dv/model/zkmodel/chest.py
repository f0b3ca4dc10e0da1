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


SHIFTS = 32


def path_span(survive, ref_bin):
    """First bin and span of the channel in the circle of surviving bins.

    Every gap between survivors is a candidate outside of the channel. The
    first bin of the channel it leaves is placed at its alias nearest to
    ref_bin, where the GI correlation's leading edge puts the first path, and
    scored 8 d + s (d that distance, s the span). The lowest score wins (ties:
    the lowest gap, the wrap gap last)."""
    size = survive.size
    bins = [int(b) for b in np.nonzero(survive)[0]]
    gaps = [(bins[i + 1], bins[i]) for i in range(len(bins) - 1)] + [(bins[0], bins[-1])]
    best = None
    for first, last in gaps:
        span = (last - first) % size
        offset = (ref_bin - first) % size
        if offset > size // 2:
            pos, dist = ref_bin - offset + size, size - offset
        else:
            pos, dist = ref_bin - offset, offset
        score = 8 * dist + span
        if best is None or score < best[0]:
            best = (score, pos, span)
    return best[1], best[2]


def reference_bin(size, gi):
    """Bin of G / 8 samples, gi = 0 to 3 for GI 1/4 to 1/32."""
    return (3 * size) >> (gi + 5)


def shift_of(first, span, size):
    """Filter shift: the span's centre in 32nds of the alias period."""
    return ((2 * first + span + size // 32) >> (size.bit_length() - 5)) % SHIFTS


def select_shift(x, threshold, ref_bin):
    """Delay-profile path selection of doc/chest.rst in double precision.

    x holds the time-interpolated pilots of the job's columns, zero filled to
    the job size M. Returns (first bin, span, filter shift q) or None when the
    profile is empty; bins are N / (3 M) samples wide."""
    size = x.size
    power = np.abs(np.fft.ifft(x) * size) ** 2
    peak = power.max()
    if peak == 0:
        return None
    first, span = path_span(power >= threshold * peak, ref_bin)
    return first, span, shift_of(first, span, size)


def shifted_taps(taps, phase, q):
    """Complex taps of a prototype moved in delay by q / 32 of the alias period."""
    dc = phase - 3 * (np.arange(8) - 3)
    return np.asarray(taps, np.complex128) * np.exp(-2j * np.pi * dc * q / (3 * SHIFTS))


def sinc8_taps(p):
    """Eight Hann-windowed sinc taps for an output p / 3 past column 3."""
    x = p / 3.0 - (np.arange(8) - 3)
    g = np.sinc(x) * (0.5 + 0.5 * np.cos(np.pi * x / 5))
    return g / g.sum()


def frequency_sinc8(cols, h, ncar, shifts=None):
    """Eight-column interpolator of doc/chest.rst in double precision, with its
    linear, extrapolating and hold variants where columns are missing, each
    row moved in delay by its filter shift (0 for the fixed filter)."""
    ncol = (ncar - 1) // 3 + 1
    full = np.zeros((h.shape[0], ncol + 8), np.complex128)
    present = np.zeros(ncol + 8, bool)
    full[:, cols // 3 + 3] = h
    present[cols // 3 + 3] = True
    out = np.zeros((h.shape[0], ncar), np.complex128)
    taps = {1: sinc8_taps(1), 2: sinc8_taps(2)}
    shifts = np.zeros(h.shape[0], int) if shifts is None else np.asarray(shifts)
    for c in range(ncar):
        j0, p = divmod(c, 3)
        base = j0 + 3
        if p == 0:
            out[:, c] = full[:, base]
            continue
        win = present[base - 3:base + 5]
        lin = p / 3.0
        proto = np.zeros(8)
        if win.all():
            proto = taps[p]
        elif present[base] and present[base + 1]:
            proto[3], proto[4] = 1 - lin, lin
        elif present[base - 1]:
            proto[2], proto[3] = -lin, 1 + lin
        else:
            proto[3] = 1.0
        for q in np.unique(shifts):
            rows = shifts == q
            out[rows, c] = full[rows, base - 3:base + 5] @ shifted_taps(proto, p, q)
    return out


def profile_shifts(cols, h, geometry, threshold, first_path):
    """Filter shift of every symbol: each symbol's profile chooses the shift of
    the next one, and the first symbol takes its own. first_path is where the
    receiver's window puts the first path, in samples."""
    ncol = (geometry.ncar - 1) // 3 + 1
    size = geometry.nfft // 4
    ref_bin = int(round(3 * first_path * size / geometry.nfft))
    chosen = []
    for row in range(h.shape[0]):
        x = np.zeros(max(size, ncol), np.complex128)
        x[cols // 3] = h[row]
        chosen.append(select_shift(x[:size], threshold, ref_bin))
    shifts = np.zeros(h.shape[0], int)
    q = next((c[2] for c in chosen if c is not None), 0)
    for row in range(h.shape[0]):
        shifts[row] = q
        if chosen[row] is not None:
            q = chosen[row][2]
    return shifts


def estimate(y, geometry, first_symbol, method="paths", threshold_db=-13.0, skip=None,
             first_path=0):
    """Channel estimate for every carrier of every symbol. Methods: paths
    (profile-selected filter shift), sinc8 (the fixed filter of doc/chest.rst)
    and linear. first_path is where the window puts the first path."""
    cols, h = time_interpolate(y, geometry, first_symbol, skip)
    if method == "linear":
        return frequency_linear(cols, h, geometry.ncar)
    if method == "sinc8":
        return frequency_sinc8(cols, h, geometry.ncar)
    shifts = profile_shifts(cols, h, geometry, 10 ** (threshold_db / 10), first_path)
    return frequency_sinc8(cols, h, geometry.ncar, shifts)


def sdr_db(h_true, h_est, mask=None):
    """Average channel power over average estimation error power."""
    if mask is not None:
        h_true = h_true[mask]
        h_est = h_est[mask]
    return 10 * np.log10(np.mean(np.abs(h_true) ** 2) / np.mean(np.abs(h_est - h_true) ** 2))
