import numpy as np

from . import coding, interleave, mapping, ofdm, rs, tables
from . import params as P
from . import tmcc as T

def null_packet():
    pkt = np.full(P.TSP_BYTES, 0xFF, np.uint8)
    pkt[:4] = (0x47, 0x1F, 0xFF, 0x10)
    return pkt


def layer_frame_packets(seed, layer, frame, count):
    """The packets of one layer in one multiplex frame. They depend only on
    the seed, layer, frame and count, so a layer whose packet count does not
    change carries the same packets whatever the slot map."""
    rng = np.random.default_rng([seed, layer, frame & 0xFFFFFFFF])
    pkts = rng.integers(0, 256, (count, P.TSP_BYTES), dtype=np.uint8)
    pid = 0x100 + layer
    pkts[:, 0] = 0x47
    pkts[:, 1] = (pid >> 8) & 0x1F
    pkts[:, 2] = pid & 0xFF
    pkts[:, 3] = 0x10 | ((frame * count + np.arange(count)) & 15)
    return pkts


def multiplex_frame(seed, slot_map, frame):
    """TS of one multiplex frame: layer packets in the slot map's slots."""
    slot_map = np.asarray(slot_map)
    pkts = np.tile(null_packet(), (slot_map.size, 1))
    for layer in range(3):
        slots = np.nonzero(slot_map == layer)[0]
        if slots.size:
            pkts[slots] = layer_frame_packets(seed, layer, frame, slots.size)
    return pkts


class TxResult:
    pass


class Transmitter:
    """Transmit chain. Global symbol 0 is symbol 0 of frame 0. Packet frames
    before frame 0 are encoded as well, so every delay line holds real data
    by the first emitted symbol (warm start)."""

    def __init__(self, cfg, seed=1, slot_map=None, tmcc_bits=None, ac_bits=None):
        self.cfg = cfg
        self.seed = seed
        self.slot_map = tables.slot_map(cfg) if slot_map is None else np.asarray(slot_map)
        self.tmcc_bits = tmcc_bits
        self.ac_bits = ac_bits
        self.geometry = ofdm.Geometry(cfg)
        self.warm_frames = 1 + max(cfg.ti_frames(i) for i in range(len(cfg.layers)))

    def ts_frames(self, first, last):
        """Multiplex frames first..last as {frame: (slots, 188) array}."""
        return {f: multiplex_frame(self.seed, self.slot_map, f) for f in range(first, last + 1)}

    def layer_bytes(self, index, frames, first_frame, last_frame):
        """Byte-interleaved stream of one layer that enters the
        convolutional encoder, from the start of packet frame first_frame.
        Its packet frame f carries multiplex frame f - frame_lag."""
        cfg = self.cfg
        frame_bytes = cfg.tsp_per_frame(index) * P.RS_BYTES
        lag = cfg.frame_lag(index)
        chunks = []
        for f in range(first_frame, last_frame + 1):
            pkts = frames[f - lag][self.slot_map == index]
            chunks.append(coding.energy_dispersal(rs.encode(pkts)).reshape(-1))
        stream = np.concatenate(chunks)
        assert stream.size == (last_frame + 1 - first_frame) * frame_bytes

        n = np.arange(stream.size)
        dest = n + cfg.byte_adjust(index) + 204 * coding.byte_branch(n % 204)
        inter = np.zeros(stream.size, np.uint8)
        keep = dest < stream.size
        inter[dest[keep]] = stream[keep]
        return inter

    def layer_cells(self, index, frames, first_frame, last_frame, nsym_total):
        """Cells (symbols, C) of one layer before time interleaving."""
        cfg = self.cfg
        layer = cfg.layers[index]
        bits = np.unpackbits(self.layer_bytes(index, frames, first_frame, last_frame))
        x, y = coding.conv_encode(bits)
        coded = coding.puncture(x, y, layer.rate)
        m = layer.bits()
        cells_bits = coded.reshape(-1, m)
        cells_bits = mapping.delay_columns(cells_bits, mapping.BIT_DELAYS[layer.modulation])
        adjust = cfg.cell_adjust(index)
        cells_bits = np.concatenate([np.zeros((adjust, m), np.uint8), cells_bits])
        width = cfg.cells_per_symbol(index)
        cells_bits = cells_bits[:nsym_total * width]
        if layer.modulation == "dqpsk":
            steps = mapping.map_cells(cells_bits, "dqpsk")
            cells, _ = mapping.dqpsk_modulate(steps, width)
        else:
            cells = mapping.map_cells(cells_bits, layer.modulation)
        return cells.reshape(nsym_total, width)

    def frame_range(self, nsym, first_symbol=0):
        """First and last packet frame of a run, and its multiplex frames."""
        first_frame = first_symbol // P.SYMBOLS_PER_FRAME - self.warm_frames
        last_frame = (first_symbol + nsym - 1) // P.SYMBOLS_PER_FRAME
        return first_frame, last_frame, self.ts_frames(first_frame - self.cfg.max_ti_frames(),
                                                       last_frame)

    def run(self, nsym, first_symbol=0):
        cfg = self.cfg
        nc = P.seg_data_carriers(cfg.mode)
        first_frame, last_frame, frames = self.frame_range(nsym, first_symbol)
        start = first_frame * P.SYMBOLS_PER_FRAME
        total = first_symbol + nsym - start

        band = np.zeros((total, P.SEGMENTS * nc), np.complex128)
        for index in range(len(cfg.layers)):
            cells = self.layer_cells(index, frames, first_frame, last_frame, total)
            cells = interleave.time_interleave(cells, cfg, index)
            segs = cfg.layer_segments(index)
            band[:, segs[0] * nc:(segs[-1] + 1) * nc] = cells
        band = band[first_symbol - start:]
        band = interleave.frequency_interleave(band, cfg)

        tmcc_bits = self.tmcc_bits
        if tmcc_bits is None:
            tmcc_bits = lambda frame, coherent: T.frame_bits(cfg, frame, coherent)
        carriers = ofdm.assemble(cfg, self.geometry, band, first_symbol, tmcc_bits, self.ac_bits)
        out = TxResult()
        out.carriers = carriers
        out.samples = ofdm.modulate(cfg, carriers)
        out.frames = frames
        out.slot_map = self.slot_map
        out.first_symbol = first_symbol
        out.nsym = nsym
        return out

    def layer_packets(self, frames, index):
        """{(frame, packet): 188 bytes} of one layer in transmit order."""
        out = {}
        for f, pkts in frames.items():
            for p, pkt in enumerate(pkts[self.slot_map == index]):
                out[(f, p)] = pkt
        return out


def countdown_tmcc(old, new, switch_frame):
    """TMCC source for a switch from old to new at switch_frame: the 15
    frames before it count down 14 to 0 and announce the next set."""
    def bits(frame, coherent):
        if frame >= switch_frame:
            return T.frame_bits(new, frame, coherent)
        countdown = switch_frame - 1 - frame
        if countdown < 15:
            return T.frame_bits(old, frame, coherent, next_cfg=new, countdown=countdown)
        return T.frame_bits(old, frame, coherent)
    return bits


def switch_multiplex_frame(old, new, switch_frame):
    """First multiplex frame sent with the new parameters and slot map."""
    return switch_frame - 1 - new.max_ti_frames()


def transmit_with_switch(old, new, switch_frame, nsym, first_symbol=0, seed=1):
    """Transmission that switches from old to new parameters at OFDM frame
    switch_frame. A layer whose parameters and segments stay the same
    carries one continuous stream across the switch, which needs the same
    largest interleaving delay in both sets."""
    assert old.max_ti_frames() == new.max_ti_frames()
    tmcc_bits = countdown_tmcc(old, new, switch_frame)
    edge = switch_frame * P.SYMBOLS_PER_FRAME
    end = first_symbol + nsym
    parts = []
    frames = {}
    first_new = switch_multiplex_frame(old, new, switch_frame)
    for cfg, lo, hi in ((old, first_symbol, min(end, edge)), (new, max(first_symbol, edge), end)):
        if hi <= lo:
            continue
        tx = Transmitter(cfg, seed=seed, tmcc_bits=tmcc_bits)
        part = tx.run(hi - lo, lo)
        parts.append(part)
        for f, pkts in part.frames.items():
            if (cfg is old) == (f < first_new):
                frames[f] = pkts
    out = TxResult()
    out.samples = np.concatenate([p.samples for p in parts])
    out.carriers = np.concatenate([p.carriers for p in parts])
    out.frames = frames
    out.slot_maps = {"old": tables.slot_map(old), "new": tables.slot_map(new)}
    out.first_new_frame = first_new
    out.first_symbol = first_symbol
    out.nsym = nsym
    return out
