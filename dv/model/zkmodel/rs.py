import numpy as np

PRIM = 0x11D
N_PARITY = 16
T = 8
K_SHORT = 188
N_SHORT = 204

EXP = np.zeros(512, np.int64)
LOG = np.zeros(256, np.int64)
_v = 1
for _i in range(255):
    EXP[_i] = _v
    LOG[_v] = _i
    _v <<= 1
    if _v & 0x100:
        _v ^= PRIM
EXP[255:510] = EXP[:255]


def gf_mul(a, b):
    a = np.asarray(a, np.int64)
    b = np.asarray(b, np.int64)
    out = EXP[(LOG[a] + LOG[b]) % 255]
    return np.where((a == 0) | (b == 0), 0, out)


def _poly_mul(p, q):
    out = [0] * (len(p) + len(q) - 1)
    for i, a in enumerate(p):
        for j, b in enumerate(q):
            if a and b:
                out[i + j] ^= int(EXP[LOG[a] + LOG[b]])
    return out


# generator, highest degree first: prod (x - 2^i), i = 0..15
GEN = [1]
for _i in range(N_PARITY):
    GEN = _poly_mul(GEN, [1, int(EXP[_i])])
GEN = np.array(GEN, np.int64)


def encode(packets):
    """RS(204,188) systematic encoding of an (P, 188) byte array."""
    data = np.atleast_2d(np.asarray(packets, np.int64))
    reg = np.zeros((data.shape[0], N_PARITY), np.int64)
    g = GEN[1:]
    for col in range(data.shape[1]):
        fb = data[:, col] ^ reg[:, 0]
        reg[:, :-1] = reg[:, 1:]
        reg[:, -1] = 0
        reg ^= gf_mul(fb[:, None], g[None, :])
    return np.concatenate([data, reg], axis=1).astype(np.uint8)


def syndromes(words):
    """S_j = r(2^j), j = 0..15, for an (P, 204) array."""
    r = np.atleast_2d(np.asarray(words, np.int64))
    synd = np.zeros((r.shape[0], N_PARITY), np.int64)
    roots = EXP[np.arange(N_PARITY)]
    for col in range(r.shape[1]):
        synd = gf_mul(synd, roots[None, :]) ^ r[:, col:col + 1]
    return synd


def _poly_eval(poly, x):
    # poly lowest degree first
    acc = 0
    for c in reversed(poly):
        acc = (int(EXP[LOG[acc] + LOG[x]]) if acc and x else 0) ^ c
    return acc


def _berlekamp_massey(synd):
    lam = [1] + [0] * N_PARITY
    prev = [1] + [0] * N_PARITY
    length, shift, b = 0, 1, 1
    for n in range(N_PARITY):
        d = synd[n]
        for i in range(1, length + 1):
            if lam[i] and synd[n - i]:
                d ^= int(EXP[LOG[lam[i]] + LOG[synd[n - i]]])
        if d == 0:
            shift += 1
            continue
        coef = int(EXP[(LOG[d] - LOG[b]) % 255])
        new = lam[:]
        for i in range(N_PARITY + 1 - shift):
            if prev[i]:
                new[i + shift] ^= int(EXP[LOG[coef] + LOG[prev[i]]])
        if 2 * length <= n:
            prev, length, b, shift = lam, n + 1 - length, d, 1
        else:
            shift += 1
        lam = new
    return lam[:length + 1], length


def decode_one(word):
    """Decode one 204-byte word. Returns (data, corrected count or -1)."""
    word = np.array(word, np.int64)
    synd = [int(s) for s in syndromes(word[None, :])[0]]
    if not any(synd):
        return word[:K_SHORT].astype(np.uint8), 0
    lam, nerr = _berlekamp_massey(synd)
    if nerr > T or lam[-1] == 0:
        return word[:K_SHORT].astype(np.uint8), -1
    # error locator roots among the 204 transmitted positions only
    positions = []
    for pos in range(N_SHORT):
        power = N_SHORT - 1 - pos
        x_inv = int(EXP[(255 - power) % 255])
        if _poly_eval(lam, x_inv) == 0:
            positions.append(pos)
    if len(positions) != nerr:
        return word[:K_SHORT].astype(np.uint8), -1
    omega = [0] * N_PARITY
    for i in range(N_PARITY):
        acc = 0
        for j in range(min(i, nerr) + 1):
            if lam[j] and synd[i - j]:
                acc ^= int(EXP[LOG[lam[j]] + LOG[synd[i - j]]])
        omega[i] = acc
    lam_deriv = [lam[i] if i % 2 == 1 else 0 for i in range(1, len(lam))]
    for pos in positions:
        power = N_SHORT - 1 - pos
        x = int(EXP[power])
        x_inv = int(EXP[(255 - power) % 255])
        num = _poly_eval(omega, x_inv)
        den = _poly_eval(lam_deriv, x_inv)
        if den == 0:
            return word[:K_SHORT].astype(np.uint8), -1
        value = int(EXP[(LOG[x] + LOG[num] - LOG[den]) % 255]) if num else 0
        word[pos] ^= value
    if syndromes(word[None, :]).any():
        return word[:K_SHORT].astype(np.uint8), -1
    return word[:K_SHORT].astype(np.uint8), nerr


def decode(words):
    """Decode an (P, 204) array. Returns (P, 188) data and per-word counts."""
    words = np.atleast_2d(np.asarray(words, np.int64))
    synd = syndromes(words)
    data = words[:, :K_SHORT].astype(np.uint8).copy()
    counts = np.zeros(words.shape[0], np.int64)
    for p in np.nonzero(synd.any(axis=1))[0]:
        data[p], counts[p] = decode_one(words[p])
    return data, counts
