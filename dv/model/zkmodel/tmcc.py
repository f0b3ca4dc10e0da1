import numpy as np

from . import params as P

SYNC_W0 = "0011010111101110"
SYNC_W1 = "1100101000010001"

# generator of the (273,191) difference-set cyclic code, exponents
GENERATOR = (82, 77, 76, 71, 67, 66, 56, 52, 48, 40, 36, 34, 24, 22, 18, 10, 4, 0)
CODE_N = 273
INFO_BITS = 102
PARITY_BITS = 82
# a perfect difference set mod 273 whose shifts are checks of the code
CHECK_SET = (5, 10, 20, 39, 40, 47, 78, 80, 91, 94, 103, 139, 156, 160, 182, 188, 206)

UNUSED_LAYER = "1111111111111"


def _bits(value, width):
    return [(value >> (width - 1 - i)) & 1 for i in range(width)]


def layer_field(layer):
    if layer is None:
        return [int(c) for c in UNUSED_LAYER]
    return (_bits(P.MOD_CODE[layer.modulation], 3) + _bits(P.RATE_CODE[layer.rate], 3)
            + _bits(layer.interleave, 3) + _bits(layer.segments, 4))


def parameter_field(cfg):
    bits = [int(cfg.partial)]
    for index in range(3):
        bits += layer_field(cfg.layers[index] if index < len(cfg.layers) else None)
    return bits


def information_bits(cfg, next_cfg=None, countdown=15, alarm=0):
    """B20..B121."""
    bits = [0, 0] + _bits(countdown, 4) + [alarm]
    bits += parameter_field(cfg) + parameter_field(next_cfg or cfg)
    bits += [1] * 15
    assert len(bits) == INFO_BITS
    return np.array(bits, np.uint8)


def _gen_int():
    g = 0
    for e in GENERATOR:
        g |= 1 << e
    return g


def parity_bits(info):
    """B122..B203 for B20..B121: remainder of m(x) x^82 mod g(x)."""
    reg = 0
    for b in info:
        reg = (reg << 1) | int(b)
    reg <<= PARITY_BITS
    g = _gen_int()
    for shift in range(INFO_BITS - 1, -1, -1):
        if (reg >> (shift + PARITY_BITS)) & 1:
            reg ^= g << shift
    return np.array(_bits(reg, PARITY_BITS), np.uint8)


def frame_bits(cfg, frame, coherent, next_cfg=None, countdown=15, alarm=0):
    """The 204 TMCC bits of one frame. B0 is left 0; the reference comes from
    the carrier's Wi at modulation. Even frames carry w0."""
    sync = SYNC_W0 if frame % 2 == 0 else SYNC_W1
    info = information_bits(cfg, next_cfg, countdown, alarm)
    bits = ([0] + [int(c) for c in sync] + ([0, 0, 0] if coherent else [1, 1, 1])
            + list(info) + list(parity_bits(info)))
    return np.array(bits, np.uint8)


def _codeword_poly(bits204):
    """Coefficient vector c[0..272] of the shortened codeword."""
    word = np.zeros(CODE_N, np.uint8)
    seq = np.asarray(bits204[20:204], np.uint8)
    word[183 - np.arange(184)] = seq
    return word


def _check_matrix():
    rows = np.zeros((CODE_N, CODE_N), np.uint8)
    for s in range(CODE_N):
        rows[s, [(d + s) % CODE_N for d in CHECK_SET]] = 1
    return rows


_CHECKS = _check_matrix()


def check_syndromes(bits204):
    return (_CHECKS @ _codeword_poly(bits204).astype(np.int64)) % 2


def correct(bits204):
    """One-step majority-logic decoding of B20..B203.

    Returns (corrected bits, True when every check holds afterwards)."""
    bits = np.array(bits204, np.uint8)
    fails = check_syndromes(bits)
    flips = np.zeros(CODE_N, np.int64)
    for j in range(184):
        shifts = [(j - d) % CODE_N for d in CHECK_SET]
        flips[j] = fails[shifts].sum()
    word = _codeword_poly(bits)
    word[:184] ^= (flips[:184] > len(CHECK_SET) // 2).astype(np.uint8)
    bits[20:204] = word[183 - np.arange(184)]
    return bits, not check_syndromes(bits).any()


def _value(bits):
    v = 0
    for b in bits:
        v = (v << 1) | int(b)
    return v


def _parse_parameters(bits):
    out = {"partial": bool(bits[0]), "layers": []}
    for index in range(3):
        f = bits[1 + 13 * index: 14 + 13 * index]
        out["layers"].append({"modulation": _value(f[0:3]), "rate": _value(f[3:6]),
                              "interleave": _value(f[6:9]), "segments": _value(f[9:13])})
    return out


def parse(bits204):
    bits = np.asarray(bits204, np.uint8)
    sync = "".join(str(b) for b in bits[1:17])
    return {
        "sync": 0 if sync == SYNC_W0 else 1 if sync == SYNC_W1 else None,
        "segment_type": _value(bits[17:20]),
        "system": _value(bits[20:22]),
        "countdown": _value(bits[22:26]),
        "alarm": int(bits[26]),
        "current": _parse_parameters(bits[27:67]),
        "next": _parse_parameters(bits[67:107]),
        "reserved": _value(bits[107:122]),
    }


def config_from_parameters(fields, mode, gi):
    layers = []
    for layer in fields["layers"]:
        if layer["segments"] == 15:
            continue
        layers.append(P.Layer(P.MODULATIONS[layer["modulation"]], P.RATES[layer["rate"]],
                              layer["interleave"], layer["segments"]))
    return P.Config(mode, gi, layers, fields["partial"])


def dbpsk_encode(bits, reference):
    """Transmitted bit per symbol: B'0 = Wi, B'n = B'(n-1) xor Bn."""
    chain = np.bitwise_xor.accumulate(np.concatenate([[reference], bits[1:]]).astype(np.uint8))
    return chain


def dbpsk_decide(values):
    """Hard TMCC bits from (symbols, carriers) received values of one frame,
    combined over carriers. B0 is returned as 0."""
    prod = (values[1:] * np.conj(values[:-1])).real.sum(axis=1)
    return np.concatenate([[0], (prod < 0).astype(np.uint8)])
