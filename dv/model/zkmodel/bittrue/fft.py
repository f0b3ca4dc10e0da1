"""Bit-true model of zk_fft (doc/fft.rst)."""

import numpy as np

TWIDDLE_BITS = 13
TWIDDLE_SIZE = 1 << TWIDDLE_BITS
TWIDDLE_ONE = 16384
OCTANT = TWIDDLE_SIZE // 8
SAMPLE_BITS = 12
WORD_MIN = -32768
WORD_MAX = 32767

# carriers per segment by mode
SEGMENT_CARRIERS = {1: 108, 2: 216, 3: 432}
LARGE_LOG2 = {1: 11, 2: 12, 3: 13}
SMALL_LOG2 = {1: 8, 2: 9, 3: 10}


def twiddle_octant():
    index = np.arange(OCTANT + 1, dtype=np.float64)
    angle = 2.0 * np.pi * index / TWIDDLE_SIZE
    table_cos = np.floor(TWIDDLE_ONE * np.cos(angle) + 0.5).astype(np.int64)
    table_sin = np.floor(TWIDDLE_ONE * np.sin(angle) + 0.5).astype(np.int64)
    return table_cos, table_sin


_TC, _TS = twiddle_octant()


def twiddle(u):
    """Return (w.re, w.im) for twiddle indices u, folded from the octant table."""
    u = np.asarray(u, dtype=np.int64)
    if np.any((u < 0) | (u >= TWIDDLE_SIZE)):
        raise ValueError("twiddle index out of range")
    octant = u >> 10
    rest = u & (OCTANT - 1)
    index = np.where(octant & 1, OCTANT - rest, rest)
    c = _TC[index]
    s = _TS[index]
    cos_by_octant = [c, s, -s, -c, -c, -s, s, c]
    sin_by_octant = [s, c, c, s, -s, -c, -c, -s]
    cos = np.select([octant == k for k in range(8)], cos_by_octant)
    sin = np.select([octant == k for k in range(8)], sin_by_octant)
    return cos, -sin


def block_bits(re, im):
    """B: bit length of the OR of (v ^ (v >> 15)) & 0x7fff over both parts."""
    folded = np.bitwise_or.reduce(((re ^ (re >> 15)) & 0x7FFF).ravel(), initial=0)
    folded |= np.bitwise_or.reduce(((im ^ (im >> 15)) & 0x7FFF).ravel(), initial=0)
    return int(folded).bit_length()


def _round_shift(v, shift):
    if shift > 0:
        v = (v + (1 << (shift - 1))) >> shift
    return np.clip(v, WORD_MIN, WORD_MAX)


def _twiddle_round(y_re, y_im, w_re, w_im, shift):
    p_re = y_re * w_re - y_im * w_im
    p_im = y_re * w_im + y_im * w_re
    return _round_shift(p_re, shift), _round_shift(p_im, shift)


def _check_words(re, im):
    if np.any((re < WORD_MIN) | (re > WORD_MAX) | (im < WORD_MIN) | (im > WORD_MAX)):
        raise ValueError("buffer word outside 16 bits")


def address_residue(size, digits, last_bit=False):
    """Bin residue fixed at each address once `digits` radix-4 digits (and the
    radix-2 digit when last_bit) are done: the low digits of the bins the
    address can still become."""
    log2 = size.bit_length() - 1
    address = np.arange(size, dtype=np.int64)
    residue = np.zeros(size, dtype=np.int64)
    for digit in range(digits):
        residue |= ((address >> (log2 - 2 - 2 * digit)) & 3) << (2 * digit)
    if last_bit:
        residue |= (address & 1) << (2 * digits)
    return residue


def kept_outputs(size, digits, last_bit, first, width):
    """Outputs a pruned pass writes: those whose residue some bin of the kept
    range first, first + 1, ..., first + width - 1 (mod M) shares."""
    modulus = 1 << (2 * digits + int(last_bit))
    offset = (address_residue(size, digits, last_bit) - first) % modulus
    return offset < width


def engine(re, im, first=0, width=None):
    """Run the passes in place on a buffer of M = 2**m points.

    With width set (a pruned symbol), only the outputs that can reach the bins
    first to first + width - 1 (mod M) are written, and B is measured over
    them. Unwritten values are returned as zero.

    Returns the buffer in digit-reversed order, the block exponent and the
    per-pass (B, t) pairs.
    """
    a_re = np.array(re, dtype=np.int64)
    a_im = np.array(im, dtype=np.int64)
    size = a_re.size
    log2 = size.bit_length() - 1
    if size != 1 << log2 or log2 < 2 or size > TWIDDLE_SIZE:
        raise ValueError("transform size must be a power of two from 4 to 8192")
    _check_words(a_re, a_im)

    passes = []
    exponent = 0
    for p in range(log2 // 2):
        quarter = size >> (2 * p + 2)
        bits = block_bits(a_re, a_im)
        shift = bits + 2

        # blocks of 4Q as (block, k, j)
        x_re = a_re.reshape(-1, 4, quarter)
        x_im = a_im.reshape(-1, 4, quarter)
        sum02_re = x_re[:, 0] + x_re[:, 2]
        sum02_im = x_im[:, 0] + x_im[:, 2]
        dif02_re = x_re[:, 0] - x_re[:, 2]
        dif02_im = x_im[:, 0] - x_im[:, 2]
        sum13_re = x_re[:, 1] + x_re[:, 3]
        sum13_im = x_im[:, 1] + x_im[:, 3]
        dif13_re = x_re[:, 1] - x_re[:, 3]
        dif13_im = x_im[:, 1] - x_im[:, 3]
        y_re = [sum02_re + sum13_re, dif02_re + dif13_im, sum02_re - sum13_re, dif02_re - dif13_im]
        y_im = [sum02_im + sum13_im, dif02_im - dif13_re, sum02_im - sum13_im, dif02_im + dif13_re]

        # every output, k = 0 included, goes through the multiplier
        j = np.arange(quarter, dtype=np.int64)
        step = TWIDDLE_SIZE // (4 * quarter)
        out_re = np.empty_like(x_re)
        out_im = np.empty_like(x_im)
        for k in range(4):
            w_re, w_im = twiddle(j * k * step)
            out_re[:, k], out_im[:, k] = _twiddle_round(y_re[k], y_im[k], w_re, w_im, shift)
        a_re = out_re.reshape(size)
        a_im = out_im.reshape(size)
        if width is not None:
            kept = kept_outputs(size, p + 1, False, first, width)
            a_re = np.where(kept, a_re, 0)
            a_im = np.where(kept, a_im, 0)
        passes.append((bits, shift))
        exponent += shift - 14

    if log2 & 1:
        bits = block_bits(a_re, a_im)
        shift = bits
        x_re = a_re.reshape(-1, 2)
        x_im = a_im.reshape(-1, 2)
        out_re = np.empty_like(x_re)
        out_im = np.empty_like(x_im)
        for k, sign in ((0, 1), (1, -1)):
            y_re = x_re[:, 0] + sign * x_re[:, 1]
            y_im = x_im[:, 0] + sign * x_im[:, 1]
            out_re[:, k], out_im[:, k] = _twiddle_round(y_re, y_im, TWIDDLE_ONE, 0, shift)
        a_re = out_re.reshape(size)
        a_im = out_im.reshape(size)
        if width is not None:
            kept = kept_outputs(size, log2 // 2, True, first, width)
            a_re = np.where(kept, a_re, 0)
            a_im = np.where(kept, a_im, 0)
        passes.append((bits, shift))
        exponent += shift - 14

    return a_re, a_im, exponent, passes


def bin_address(size):
    """Address at which each bin (0 to M-1) is left by the engine."""
    log2 = size.bit_length() - 1
    bins = np.arange(size, dtype=np.int64)
    address = np.zeros(size, dtype=np.int64)
    rest = bins
    position = log2
    for _ in range(log2 // 2):
        position -= 2
        address |= (rest & 3) << position
        rest = rest >> 2
    if log2 & 1:
        position -= 1
        address |= (rest & 1) << position
    assert position == 0
    return address


def fft(re, im, first=0, width=None):
    """Forward transform of a collected window or any 16-bit buffer.

    Returns (re, im, exponent) in natural bin order, with
    z * 2**exponent ~ sum x[n] exp(-2 pi i n f / M). With width set, only
    bins first to first + width - 1 (mod M) hold transform values.
    """
    a_re, a_im, exponent, _ = engine(re, im, first, width)
    address = bin_address(a_re.size)
    return a_re[address], a_im[address], exponent


def ifft_job(re, im):
    """IFFT job: parts swapped on the way in and out, no 1/M factor."""
    a_re, a_im, exponent, _ = engine(np.asarray(im), np.asarray(re))
    address = bin_address(a_re.size)
    return a_im[address], a_re[address], exponent


def zk_fft(re, im, size, job="fft", first=0, width=None):
    """Integer I/Q of one window ("fft", 12-bit) or one job ("ifft", 16-bit).

    first and width give the kept bins of a pruned window."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    if re.shape != (size,) or im.shape != (size,):
        raise ValueError("input length must equal the transform size")
    if job == "fft":
        limit = 1 << (SAMPLE_BITS - 1)
        if np.any((re < -limit) | (re >= limit) | (im < -limit) | (im >= limit)):
            raise ValueError("window sample outside 12 bits")
        return fft(re, im, first, width)
    if job == "ifft":
        return ifft_job(re, im)
    raise ValueError("job must be fft or ifft")


def job_size(mode, small=False, narrow=False):
    """N/4 points, or N/32 for a narrow job on the large build."""
    divide = 32 if narrow and not small else 4
    return (1 << (SMALL_LOG2 if small else LARGE_LOG2)[mode]) // divide


def carrier_range(mode, small=False, prune=False, margin=0):
    segment = SEGMENT_CARRIERS[mode]
    if small or prune:
        if not 0 <= margin <= 63:
            raise ValueError("prune margin is 0 to 63")
        return np.arange(6 * segment - margin, 7 * segment + margin, dtype=np.int64)
    return np.arange(13 * segment + 1, dtype=np.int64)


def symbol(i_samples, q_samples, mode, small=False, prune=False, margin=0):
    """Carrier readout of one window.

    Returns (carrier, re, im, exponent): carriers in the order sent, each with
    the value stored for bin (c - 13 S / 2) mod N.
    """
    size = 1 << (SMALL_LOG2 if small else LARGE_LOG2)[mode]
    carrier = carrier_range(mode, small, prune, margin)
    signed_bin = carrier - 13 * SEGMENT_CARRIERS[mode] // 2
    index = np.mod(signed_bin, size)
    # a pruned window computes only the butterflies that reach its range
    width = carrier.size if (small or prune) else None
    bins_re, bins_im, exponent = zk_fft(i_samples, q_samples, size, "fft", int(index[0]), width)
    return carrier, bins_re[index], bins_im[index], exponent


def collect(i_samples, q_samples, symbol_start, size, impulse=None, move=None):
    """Split a sample stream into FFT windows.

    Returns a list of (i, q, impulse, move) per complete window. Windows
    dropped for overrun, and any effect of i_enable or reset, depend on
    timing and are left to the caller.
    """
    i_samples = np.asarray(i_samples, dtype=np.int64)
    q_samples = np.asarray(q_samples, dtype=np.int64)
    symbol_start = np.asarray(symbol_start, dtype=bool)
    count = i_samples.size
    impulse = np.zeros(count, bool) if impulse is None else np.asarray(impulse, dtype=bool)
    move = np.zeros(count, np.int64) if move is None else np.asarray(move, dtype=np.int64)
    windows = []
    begin = None
    for n in range(count):
        if symbol_start[n]:
            begin = n
        if begin is not None and n - begin + 1 == size:
            windows.append((i_samples[begin:n + 1], q_samples[begin:n + 1],
                            bool(impulse[begin:n + 1].any()), int(move[begin])))
            begin = None
    return windows
