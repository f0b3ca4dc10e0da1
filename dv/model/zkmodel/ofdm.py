import numpy as np

from . import params as P
from . import tables
from . import tmcc as T

PILOT_AMPLITUDE = 4.0 / 3.0
KIND_DATA, KIND_SP, KIND_CP, KIND_TMCC, KIND_AC, KIND_NULL = range(6)


class Geometry:
    """Carrier layout of the band for one configuration."""

    def __init__(self, cfg):
        self.cfg = cfg
        mode = cfg.mode
        self.nseg = P.seg_carriers(mode)
        self.ndata = P.seg_data_carriers(mode)
        self.ncar = P.total_carriers(mode)
        self.nfft = P.fft_size(mode)
        self.coherent = cfg.segment_coherent()
        self.wi = tables.pilot_reference(mode)
        self.base = {s: P.SEGMENT_POSITION[s] * self.nseg for s in range(P.SEGMENTS)}
        self.kinds = np.zeros((4, self.ncar), np.uint8)
        self.segment_of = np.zeros(self.ncar, np.int64)
        self.data_index = np.zeros((4, P.SEGMENTS, self.ndata), np.int64)
        self.tmcc_index = {}
        self.ac_index = {}
        for s in range(P.SEGMENTS):
            b = self.base[s]
            self.segment_of[b:b + self.nseg] = s
            pos = tables.pilot_positions(mode, s, self.coherent[s])
            self.tmcc_index[s] = b + np.array(pos["tmcc"])
            self.ac_index[s] = b + np.array(pos["ac1"] + pos["ac2"])
            for phase in range(4):
                kinds = tables.carrier_kinds(mode, s, self.coherent[s], phase)
                self.kinds[phase, b:b + self.nseg] = kinds
                data = np.nonzero(kinds == KIND_DATA)[0]
                assert data.size == self.ndata
                self.data_index[phase, s] = b + data
        self.kinds[:, self.ncar - 1] = KIND_CP
        self.segment_of[self.ncar - 1] = -1
        self.bins = (np.arange(self.ncar) - (self.ncar - 1) // 2) % self.nfft

    def pilot_value(self, index):
        return PILOT_AMPLITUDE * (1.0 - 2.0 * self.wi[index])


def assemble(cfg, geometry, data, first_symbol, tmcc_bits=None, ac_bits=None):
    """Carrier values (symbols, carriers) from data cells (symbols, 13 * nc)
    after frequency interleaving. first_symbol is the global symbol index of
    row 0; frame 0 starts at global symbol 0."""
    g = geometry
    nsym = data.shape[0]
    out = np.zeros((nsym, g.ncar), np.complex128)
    symbols = first_symbol + np.arange(nsym)
    for row, n in enumerate(symbols):
        phase = n % 4
        kinds = g.kinds[phase]
        out[row, g.data_index[phase].reshape(-1)] = data[row]
        pil = (kinds == KIND_SP) | (kinds == KIND_CP)
        out[row, pil] = g.pilot_value(np.nonzero(pil)[0])
    # TMCC and AC by DBPSK per frame
    frames = np.floor_divide(symbols, P.SYMBOLS_PER_FRAME)
    for frame in np.unique(frames):
        rows = np.nonzero(frames == frame)[0]
        sym_in_frame = symbols[rows] - frame * P.SYMBOLS_PER_FRAME
        for s in range(P.SEGMENTS):
            if tmcc_bits is None:
                bits = T.frame_bits(cfg, int(frame), g.coherent[s])
            else:
                bits = tmcc_bits(int(frame), g.coherent[s])
            ac = np.ones(P.SYMBOLS_PER_FRAME, np.uint8) if ac_bits is None else ac_bits
            for idx_list, payload in ((g.tmcc_index[s], bits), (g.ac_index[s], ac)):
                for c in idx_list:
                    chain = T.dbpsk_encode(payload, g.wi[c])
                    out[rows, c] = PILOT_AMPLITUDE * (1.0 - 2.0 * chain[sym_in_frame])
    return out


def modulate(cfg, carriers):
    """Carrier values to complex baseband with guard intervals, unit average
    power of the data carriers' share."""
    nfft = P.fft_size(cfg.mode)
    ncar = carriers.shape[1]
    gi = P.gi_samples(cfg.mode, cfg.gi)
    bins = (np.arange(ncar) - (ncar - 1) // 2) % nfft
    spec = np.zeros((carriers.shape[0], nfft), np.complex128)
    spec[:, bins] = carriers
    time = np.fft.ifft(spec, axis=1) * (nfft / np.sqrt(ncar))
    return np.concatenate([time[:, nfft - gi:], time], axis=1).reshape(-1)


def demodulate(cfg, samples, nsym, start=0, advance=0, fft=None):
    """FFT of nsym symbols. The window starts `advance` samples before the end
    of each guard interval; the resulting phase ramp is removed. `fft` can
    replace np.fft.fft (same scaling, one window per row)."""
    nfft = P.fft_size(cfg.mode)
    gi = P.gi_samples(cfg.mode, cfg.gi)
    ncar = P.total_carriers(cfg.mode)
    length = nfft + gi
    idx = start + np.arange(nsym)[:, None] * length + gi - advance + np.arange(nfft)[None, :]
    windows = np.asarray(samples)[idx]
    spec = (np.fft.fft(windows, axis=1) if fft is None else fft(windows)) / (nfft / np.sqrt(ncar))
    bins = (np.arange(ncar) - (ncar - 1) // 2) % nfft
    k = np.arange(ncar) - (ncar - 1) // 2
    return spec[:, bins] * np.exp(2j * np.pi * k * advance / nfft)[None, :]
