import numpy as np

from . import params as P
from . import tables


def delay_rows(arr, delays, fill=0):
    """Delay column j of a (symbols, columns) array by delays[j] symbols."""
    arr = np.asarray(arr)
    rows = arr.shape[0]
    delays = np.asarray(delays)
    src = np.arange(rows)[:, None] - delays[None, :]
    out = np.where(src >= 0, arr[np.clip(src, 0, None), np.arange(arr.shape[1])[None, :]], fill)
    return out.astype(arr.dtype)


def time_interleave(cells, cfg, layer, fill=0):
    """Transmit time interleaving of a layer's cells, (symbols, segs * nc).

    Includes the layer's delay-adjustment symbols."""
    nc = P.seg_data_carriers(cfg.mode)
    length = cfg.ti_length(layer)
    per_carrier = length * tables.ti_factor(cfg.mode) + cfg.ti_adjust(layer)
    delays = np.tile(per_carrier, cells.shape[1] // nc)
    return delay_rows(cells, delays, fill)


def time_deinterleave(cells, cfg, layer, fill=0):
    nc = P.seg_data_carriers(cfg.mode)
    length = cfg.ti_length(layer)
    delays = np.tile(length * tables.tdi_factor(cfg.mode), cells.shape[1] // nc)
    return delay_rows(cells, delays, fill)


def frequency_permutation(cfg):
    """Source index for every output cell of a symbol.

    Cells are indexed segment * nc + i by segment number, before (source) and
    after (output) frequency interleaving."""
    nc = P.seg_data_carriers(cfg.mode)
    coherent = cfg.segment_coherent()
    source = np.arange(P.SEGMENTS * nc).reshape(P.SEGMENTS, nc)
    after = source.copy()
    groups = [[], []]
    for seg in range(P.SEGMENTS):
        if cfg.partial and seg == 0:
            continue
        groups[int(coherent[seg])].append(seg)
    for group in groups:
        n = len(group)
        if n < 2:
            continue
        flat_in = source[group].reshape(-1)
        q = np.arange(n * nc)
        after[group] = flat_in[(q % n) * nc + q // n].reshape(n, nc)
    rotated = np.empty_like(after)
    for seg in range(P.SEGMENTS):
        rotated[seg] = after[seg][(np.arange(nc) + seg) % nc]
    rand = tables.carrier_randomization(cfg.mode)
    out = np.empty_like(rotated)
    for seg in range(P.SEGMENTS):
        out[seg][rand] = rotated[seg]
    return out.reshape(-1)


def frequency_interleave(cells, cfg):
    """Cells (..., 13 * nc) by segment number, one symbol per row."""
    return np.asarray(cells)[..., frequency_permutation(cfg)]


def frequency_deinterleave(cells, cfg):
    perm = frequency_permutation(cfg)
    out = np.empty_like(np.asarray(cells))
    out[..., perm] = cells
    return out
