"""Bit-true model of zk_fdi (doc/fdi.rst).

deinterleave() maps one received symbol to its output cells and brings the
cells of a mixed coherent group back to the scale of their own modulation. Fdi
replays a stream of cells, parameter sets, mode changes, table requests and
resets, returns the output cells of every closed symbol and keeps the MER
registers. A field that the chapter leaves open is None.

A cell is either a 20-bit word (I in bits 19:12, Q in 11:4, CSI in 3:0, as the
bench sends it) or a tuple (i, q, csi, defined) as the chain model passes it.
"""

import math
from dataclasses import dataclass, field

SEGMENTS_MAX = 13
NC = {0: 96, 1: 192, 2: 384}
MOD_DQPSK, MOD_QPSK, MOD_16QAM, MOD_64QAM = 0, 1, 2, 3
COHERENT = (MOD_QPSK, MOD_16QAM, MOD_64QAM)
TABLE_MODE_STRIDE = 512

# round(1024 KQ / KQ(64QAM)) with the KQ of doc/chest.rst
SCALE_SHIFT = 10
SCALE = {MOD_QPSK: 447, MOD_16QAM: 999}
# the MER takes each axis with this many bits below the cell's own grid
MER_FRAC = 4

# grid step, largest level and mean grid power per modulation
GRID = {MOD_QPSK: (32, 1, 2048), MOD_16QAM: (32, 3, 10240), MOD_64QAM: (16, 7, 10752)}
MER_CELLS = 4096
MER_DB_STEP = 771
MER_C = {m: int(math.floor(256 * math.log2(4096 * g[2]) + 0.5)) + 256 * 2 * MER_FRAC
         for m, g in GRID.items()}
LOG_MANT = [int(math.floor(256 * math.log2(1 + (f + 0.5) / 64) + 0.5)) for f in range(64)]


@dataclass
class LayerParam:
    modulation: int
    rate: int
    interleave: int
    segments: int


@dataclass
class ParamSet:
    partial: int
    layers: list


def segment_layers(pset):
    """Layer of every segment 0 to 12, None for a segment of no layer."""
    owner = [None] * SEGMENTS_MAX
    s = 0
    for index, layer in enumerate(pset.layers):
        for _ in range(layer.segments):
            if s < SEGMENTS_MAX:
                owner[s] = index
            s += 1
    return owner


def coherent_group_mixed(layers, partial):
    """True when the coherent group holds more than one modulation. layers lists
    (modulation, segments) of A, B and C; segment 0 is a group of its own under the
    partial flag."""
    mods = {m for index, (m, segments) in enumerate(layers)
            if not (partial and index == 0) and segments and m in COHERENT}
    return len(mods) > 1


def rescale_value(value, factor):
    return (value * factor + (1 << (SCALE_SHIFT - 1))) >> SCALE_SHIFT


def fine_value(value, factor):
    """The rescaled axis in 1/16 of the grid unit, as the MER takes it."""
    shift = SCALE_SHIFT - MER_FRAC
    return (value * factor + (1 << (shift - 1))) >> shift


def signed8(value):
    return value - 256 if value & 0x80 else value


def cell_fields(data):
    """(i, q, csi) of a cell, None for a word never written or an undefined value."""
    if data is None:
        return None
    if isinstance(data, tuple):
        i, q, csi, defined = data
        return (i, q, csi) if defined else None
    return signed8((data >> 12) & 0xFF), signed8((data >> 4) & 0xFF), data & 0xF


def rescale_cell(data, factor):
    if data is None:
        return None
    if isinstance(data, tuple):
        i, q, csi, defined = data
        return (rescale_value(i, factor), rescale_value(q, factor), csi, defined)
    i, q, csi = cell_fields(data)
    return ((rescale_value(i, factor) & 0xFF) << 12) | ((rescale_value(q, factor) & 0xFF) << 4) | csi


def mer_register(total, modulation):
    if total == 0:
        return 65535
    n = total.bit_length() - 1
    f = (total << (6 - n) if n <= 6 else total >> (n - 6)) - 64
    lg = 256 * n + LOG_MANT[f]
    return max(0, min(65535, ((MER_C[modulation] - lg) * MER_DB_STEP + 128) >> 8))


def axis_error(value, modulation):
    """Error of an axis value in 1/16 of the grid unit."""
    step, top = GRID[modulation][0] << MER_FRAC, GRID[modulation][1]
    level = max(-top, min(top, 2 * (value // (2 * step)) + 1))
    return value - level * step


def groups(pset):
    """Group of every segment that belongs to a layer, as a list of segments."""
    owner = segment_layers(pset)
    differential, coherent = [], []
    member = {}
    for s in range(SEGMENTS_MAX):
        if owner[s] is None:
            continue
        if pset.partial and s == 0:
            member[0] = [0]
        elif pset.layers[owner[s]].modulation == MOD_DQPSK:
            differential.append(s)
            member[s] = differential
        else:
            coherent.append(s)
            member[s] = coherent
    return member


@dataclass
class Half:
    mode: int
    pset: ParamSet
    symbol: int
    frame_start: int
    epoch: int
    impulse: int = 0
    valid: int = 1
    cells: dict = field(default_factory=dict)
    received: set = field(default_factory=set)


def deinterleave(half, rand, segments=SEGMENTS_MAX):
    """Output cells (data, tag dict) of a closed half, in output order."""
    nc = NC[half.mode]
    owner = segment_layers(half.pset)
    member = groups(half.pset)
    mixed = coherent_group_mixed([(l.modulation, l.segments) for l in half.pset.layers],
                                 half.pset.partial)
    out = []
    started = set()
    for s in range(segments):
        if owner[s] is None or s not in half.received:
            continue
        # the first output cell of every layer carries the frame start
        layer_first = owner[s] not in started
        started.add(owner[s])
        n = len(member[s])
        k = member[s].index(s)
        for j in range(nc):
            q = j * n + k
            src = member[s][q // nc]
            i = (q % nc - src) % nc
            ok = src in half.received and src < segments
            if ok:
                # a received segment may lack this cell, whose RAM word is then undefined
                data = half.cells.get(src * nc + rand[i])
            else:
                data = 0
            modulation = half.pset.layers[owner[s]].modulation
            fields = cell_fields(data)
            fine = None if fields is None else (fields[0] << MER_FRAC, fields[1] << MER_FRAC)
            if mixed and modulation in SCALE and not (half.pset.partial and s == 0):
                data = rescale_cell(data, SCALE[modulation])
                if fields is not None:
                    fine = (fine_value(fields[0], SCALE[modulation]),
                            fine_value(fields[1], SCALE[modulation]))
            first = layer_first and j == 0
            out.append((data, dict(symbol_start=int(not out), frame_start=int(first and bool(half.frame_start)),
                                   symbol=half.symbol, carrier=s * nc + j, segment=s, layer=owner[s],
                                   epoch=half.epoch, impulse=half.impulse, valid=int(half.valid and ok),
                                   mer_values=fine)))
    return out


class Fdi:
    def __init__(self, segments=SEGMENTS_MAX):
        self.segments = segments
        self.table = [None] * (3 * TABLE_MODE_STRIDE)
        self.mode = 0
        self.published = [None, None]
        self.full_reset()

    def full_reset(self):
        self.dp_reset()

    def dp_reset(self):
        self.loaded = None
        self.filling = None
        self.mer = [0, 0, 0]
        self.mer_sum = [0, 0, 0]
        self.mer_count = [0, 0, 0]
        # a layer's registers are unknown from a cell that carries no defined value on
        self.mer_known = [True, True, True]
        self.mer_history = [[], [], []]

    def measure(self, cells, pset):
        """MER over coherent output cells with valid set and CSI above 0."""
        layers = 3 if self.segments > 1 else 1
        for data, tag in cells:
            layer = tag["layer"]
            if layer is None or layer >= layers or not tag["valid"]:
                continue
            modulation = pset.layers[layer].modulation
            if modulation not in COHERENT:
                continue
            fields = cell_fields(data)
            if fields is None:
                self.mer_known[layer] = False
                continue
            if fields[2] == 0:
                continue
            i, q = tag["mer_values"]
            self.mer_sum[layer] += axis_error(i, modulation) ** 2 + axis_error(q, modulation) ** 2
            self.mer_count[layer] += 1
            if self.mer_count[layer] == MER_CELLS:
                self.mer[layer] = mer_register(self.mer_sum[layer], modulation) \
                    if self.mer_known[layer] else None
                self.mer_history[layer].append(self.mer[layer])
                self.mer_sum[layer] = 0
                self.mer_count[layer] = 0

    def rand(self, mode):
        return self.table[mode * TABLE_MODE_STRIDE:mode * TABLE_MODE_STRIDE + NC[mode]]

    def cell(self, data, symbol_start, frame_start, symbol, carrier, epoch, impulse, valid):
        """One input cell; returns the output cells of a symbol it closes."""
        out = []
        if symbol_start:
            if self.filling is not None:
                out += self.close()
            if self.loaded is None or (frame_start and (epoch, self.mode) != (self.loaded[2], self.loaded[0])):
                self.loaded = (self.mode, self.published[epoch & 1], epoch)
            mode, pset, _ = self.loaded
            self.filling = Half(mode, pset, symbol, frame_start, epoch)
        if self.filling is None:
            return out
        half = self.filling
        nc = NC[half.mode]
        half.cells[carrier] = data
        half.received.add(carrier // nc)
        half.valid &= valid
        half.impulse |= impulse
        if carrier == self.segments * nc - 1:
            out += self.close()
        return out

    def close(self):
        half, self.filling = self.filling, None
        cells = deinterleave(half, self.rand(half.mode), self.segments)
        self.measure(cells, half.pset)
        return cells

    def table_request(self, write, index, wdata):
        """(err, rdata); rdata is None where the chapter leaves it open."""
        mode = (index >> 9) & 3
        i = index & 511
        if index >> 11 or mode == 3 or i >= NC[mode]:
            return 1, None
        if not write:
            return 0, self.table[index]
        # in use: the loaded mode or the mode of a symbol still held (the filling one here,
        # a closed symbol is taken as read out at once)
        in_use = {m for m in ((self.loaded[0] if self.loaded else None),
                              (self.filling.mode if self.filling else None)) if m is not None}
        if mode in in_use:
            return 1, None
        self.table[index] = wdata & 0x1FF
        return 0, None


def parse_param(fields):
    slot, partial = int(fields[0]), int(fields[1])
    layers = []
    for k in range(3):
        mod, rate, il, seg = (int(v) for v in fields[2 + 4 * k:6 + 4 * k])
        layers.append(LayerParam(mod, rate, il, seg))
    return slot, ParamSet(partial, layers)


def replay_bench(lines, segments=SEGMENTS_MAX):
    """Phases of output cells and table responses for the zk_fdi bench's in.txt lines."""
    phases, tables, _ = replay_model(lines, segments)
    return phases, tables


def final_mer(lines, segments=SEGMENTS_MAX):
    """MER registers after the bench's in.txt lines, None where left open."""
    return list(replay_model(lines, segments)[2].mer)


def replay_model(lines, segments):
    model = Fdi(segments)
    phases = [[]]
    tables = []
    for line in lines:
        f = line.split()
        if not f:
            continue
        op = f[0]
        if op == "C":
            phases[-1] += model.cell(int(f[1], 16), *(int(v) for v in f[2:6]), *(int(v) for v in f[7:10]))
        elif op == "P":
            slot, pset = parse_param(f[1:])
            model.published[slot] = pset
        elif op == "M":
            model.mode = int(f[1])
        elif op == "T":
            tables.append(((int(f[1]), int(f[2], 16), int(f[3], 16)), (int(f[4]), int(f[5], 16)),
                           model.table_request(int(f[1]), int(f[2], 16), int(f[3], 16))))
        elif op == "R":
            model.dp_reset()
            phases.append([])
        elif op == "F":
            model.full_reset()
            phases.append([])
        elif op not in ("J", "U", "G", "W"):
            raise ValueError(f"unknown line {line}")
    return phases, tables, model


TAG_ORDER = ("symbol_start", "frame_start", "symbol", "carrier", "segment", "layer", "epoch", "impulse", "valid")


def compare_bench(in_lines, exp_lines, segments=SEGMENTS_MAX):
    phases, tables = replay_bench(in_lines, segments)
    expected = [[]]
    for line in exp_lines:
        f = line.split()
        if not f:
            continue
        if f[0] == "X":
            expected.append([])
        elif f[0] == "E":
            mer = [int(v) for v in f[1:4]]
            mine = final_mer(in_lines, segments)
            if any(t != -1 and (o is None or o != t) for o, t in zip(mine, mer)):
                problems.append(f"MER registers: expected {mer}, model {mine}")
        elif f[0] == "O":
            expected[-1].append([int(f[1], 16)] + [int(v) for v in f[2:11]])
        else:
            raise ValueError(f"unknown expected line {line}")
    problems = []
    if len(phases) != len(expected):
        problems.append(f"{len(expected)} expected phases, the model has {len(phases)}")
    for ph, (mine, theirs) in enumerate(zip(phases, expected)):
        if len(mine) != len(theirs):
            problems.append(f"phase {ph}: {len(theirs)} expected cells, the model gives {len(mine)}")
        for n, ((data, tag), row) in enumerate(zip(mine, theirs)):
            ours = [data] + [tag[k] for k in TAG_ORDER]
            if any(o is not None and o != t for o, t in zip(ours, row)):
                problems.append(f"phase {ph} cell {n}: expected {row}, model {ours}")
    for (request, (err, rdata), (my_err, my_rdata)) in tables:
        if err != my_err or (my_rdata is not None and not err and my_rdata != rdata):
            problems.append(f"table request {request}: expected err {err} rdata {rdata:x}, "
                            f"model err {my_err} rdata {my_rdata}")
    return problems
