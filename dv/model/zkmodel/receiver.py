import numpy as np

from . import chest, coding, interleave, mapping, ofdm, rs
from . import params as P
from . import tmcc as T
from .transmitter import null_packet

VITERBI_OVERLAP = 96


class RxResult:
    pass


class Receiver:
    """Double-precision receiver with known mode, GI, frame timing and
    parameters. Global symbol 0 of the input is symbol 0 of a frame.

    `fft(windows)` and `viterbi(llr_x, llr_y)` can replace the FFT and the
    decoder, for example by bit-true unit models."""

    def __init__(self, cfg, estimator="paths", threshold_db=-13.0, advance=0,
                 impulse_ratio=None, fft=None, viterbi=None):
        self.cfg = cfg
        self.geometry = ofdm.Geometry(cfg)
        self.estimator = estimator
        self.threshold_db = threshold_db
        self.advance = advance
        self.impulse_ratio = impulse_ratio
        self.fft = fft
        self.viterbi = viterbi

    def impulse_flags(self, samples, nsym, start=0):
        """Symbols whose window power exceeds impulse_ratio times the median."""
        if self.impulse_ratio is None:
            return np.zeros(nsym, bool)
        nfft = P.fft_size(self.cfg.mode)
        length = P.symbol_samples(self.cfg.mode, self.cfg.gi)
        idx = start + np.arange(nsym)[:, None] * length + np.arange(length)[None, :]
        power = np.mean(np.abs(np.asarray(samples)[idx]) ** 2, axis=1)
        return power > self.impulse_ratio * np.median(power)

    def front_end(self, samples, nsym, start=0, first_symbol=0, channel=None):
        """FFT, channel estimate, equalization. Returns carriers, estimate,
        equalized carriers and weights."""
        y = ofdm.demodulate(self.cfg, samples, nsym, start, self.advance, self.fft)
        self.flags = self.impulse_flags(samples, nsym, start)
        if channel is None:
            h = chest.estimate(y, self.geometry, first_symbol, self.estimator, self.threshold_db,
                               self.flags)
        else:
            h = channel
        power = np.abs(h) ** 2
        power[self.flags] = 0
        safe = np.where(power > 1e-12, power, 1.0)
        z = np.where(power > 1e-12, y * np.conj(h) / safe, 0)
        return y, h, z, power

    def data_cells(self, y, z, weight, first_symbol):
        """Frequency-deinterleaved cells (symbols, 13 * nc) and weights.

        Differential segments keep the raw FFT output."""
        g = self.geometry
        nsym = y.shape[0]
        ncell = P.SEGMENTS * g.ndata
        cells = np.zeros((nsym, ncell), np.complex128)
        wts = np.zeros((nsym, ncell))
        coherent_cell = np.repeat(np.array(g.coherent), g.ndata)
        for row in range(nsym):
            idx = g.data_index[(first_symbol + row) % 4].reshape(-1)
            cells[row] = np.where(coherent_cell, z[row, idx], y[row, idx])
            wts[row] = np.where(coherent_cell, weight[row, idx], 1.0)
        cells[self.flags] = 0
        cells = interleave.frequency_deinterleave(cells, self.cfg)
        wts = interleave.frequency_deinterleave(wts, self.cfg)
        return cells, wts

    def layer_soft_bits(self, index, cells, wts):
        cfg = self.cfg
        layer = cfg.layers[index]
        nc = P.seg_data_carriers(cfg.mode)
        segs = cfg.layer_segments(index)
        sl = slice(segs[0] * nc, (segs[-1] + 1) * nc)
        c = interleave.time_deinterleave(cells[:, sl], cfg, index)
        w = interleave.time_deinterleave(wts[:, sl], cfg, index)
        width = cfg.cells_per_symbol(index)
        if layer.modulation == "dqpsk":
            soft = mapping.dqpsk_demodulate(c.reshape(-1), width)
        else:
            soft = mapping.demap_cells(c.reshape(-1), w.reshape(-1), layer.modulation)
        delays = [120 - d for d in mapping.BIT_DELAYS[layer.modulation]]
        soft = mapping.delay_columns(soft, delays)
        return soft.reshape(-1)

    def decode_layer(self, index, soft, first_symbol=0):
        """Viterbi, byte deinterleaving, energy-dispersal removal and RS.

        Returns {(multiplex frame, packet index): (188 bytes, corrected or -1)}
        for packets whose every byte came from filled delay lines. Received
        frame r delivers multiplex frame r - 1 - the largest interleaving
        delay in frames of any layer."""
        cfg = self.cfg
        layer = cfg.layers[index]
        frame_bytes = cfg.tsp_per_frame(index) * P.RS_BYTES
        sx, sy = coding.depuncture(soft, layer.rate)
        if self.viterbi is None:
            bits = coding.viterbi(sx, sy, overlap=VITERBI_OVERLAP)
        else:
            bits = np.asarray(self.viterbi(sx, sy), np.uint8)
        stream = np.packbits(bits[:bits.size // 8 * 8])

        # first and last trustworthy Viterbi bytes
        m = layer.bits()
        rate = P.RATE_FRACTION[layer.rate]
        fill_cells = 95 * cfg.ti_length(index) * cfg.cells_per_symbol(index) + 120
        if layer.modulation == "dqpsk":
            fill_cells += cfg.cells_per_symbol(index)
        first_ok = int(np.ceil((fill_cells * m * rate + VITERBI_OVERLAP) / 8))
        last_ok = (bits.size - VITERBI_OVERLAP) // 8

        # byte stream position 0 is global symbol first_symbol; frame tags sit
        # at multiples of frame_bytes counted from a frame start
        offset = (first_symbol % P.SYMBOLS_PER_FRAME) * frame_bytes // P.SYMBOLS_PER_FRAME
        assert (first_symbol % P.SYMBOLS_PER_FRAME) * frame_bytes % P.SYMBOLS_PER_FRAME == 0
        v = np.arange(stream.size) + offset
        branch = (v - 1) % 12
        w = v + 204 * (11 - branch)
        out_len = -(-(stream.size + offset + 11 * 204) // frame_bytes) * frame_bytes
        deint = np.zeros(out_len, np.uint8)
        valid = np.zeros(out_len, bool)
        deint[w] = stream
        good = (v - offset >= first_ok) & (v - offset < last_ok)
        valid[w] = good

        lag = cfg.max_ti_frames()
        base_frame = first_symbol // P.SYMBOLS_PER_FRAME
        packets = {}
        nframes = deint.size // frame_bytes
        for r in range(nframes):
            chunk = slice(r * frame_bytes, (r + 1) * frame_bytes)
            fb = deint[chunk].reshape(-1, P.RS_BYTES)
            fv = valid[chunk].reshape(-1, P.RS_BYTES).all(axis=1)
            if not fv.any():
                continue
            plain = coding.energy_dispersal(fb)
            data, counts = rs.decode(plain[fv])
            frame = base_frame + r - 1 - lag
            for k, p in enumerate(np.nonzero(fv)[0]):
                packets[(frame, int(p))] = (data[k], int(counts[k]))
        return packets

    def run(self, samples, nsym, start=0, first_symbol=0, channel=None, layers=None):
        """Receive nsym symbols from sample `start`, whose first symbol has the
        global index first_symbol. `layers` limits the decoded layers."""
        y, h, z, power = self.front_end(samples, nsym, start, first_symbol, channel)
        cells, wts = self.data_cells(y, z, power, first_symbol)
        out = RxResult()
        out.carriers = y
        out.channel = h
        out.layers = []
        for index in range(len(self.cfg.layers)):
            if layers is not None and index not in layers:
                out.layers.append({})
                continue
            soft = self.layer_soft_bits(index, cells, wts)
            out.layers.append(self.decode_layer(index, soft, first_symbol))
        return out

    def tmcc(self, y, first_symbol=0):
        """Decoded TMCC of each complete frame in y: {frame: (bits, ok, fields)}."""
        g = self.geometry
        out = {}
        nsym = y.shape[0]
        for row in range(nsym):
            n = first_symbol + row
            if n % P.SYMBOLS_PER_FRAME or row + P.SYMBOLS_PER_FRAME > nsym:
                continue
            frame_rows = y[row:row + P.SYMBOLS_PER_FRAME]
            result = {}
            for coherent in (True, False):
                segs = [s for s in range(P.SEGMENTS) if g.coherent[s] == coherent]
                if not segs:
                    continue
                idx = np.concatenate([g.tmcc_index[s] for s in segs])
                bits = T.dbpsk_decide(frame_rows[:, idx])
                fixed, ok = T.correct(bits)
                result[coherent] = (fixed, ok, T.parse(fixed))
            out[n // P.SYMBOLS_PER_FRAME] = result
        return out


def reassemble(cfg, slot_map, layer_packets, frame):
    """TS of one multiplex frame from decoded layer packets, or None when a
    packet of the frame is missing."""
    slots = np.asarray(slot_map)
    out = np.empty((slots.size, P.TSP_BYTES), np.uint8)
    errors = np.zeros(slots.size, bool)
    count = [0, 0, 0]
    for slot, layer in enumerate(slots):
        if layer == 3:
            out[slot] = null_packet()
            continue
        key = (frame, count[layer])
        count[layer] += 1
        if key not in layer_packets[layer]:
            return None, None
        data, corrected = layer_packets[layer][key]
        out[slot] = data
        errors[slot] = corrected < 0
    return out, errors
