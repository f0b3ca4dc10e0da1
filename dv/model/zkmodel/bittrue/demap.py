"""Bit-true model of zk_demap (doc/demap.rst).

Cells go in one at a time and each returns the trellis steps it completes, as
(layer, frame_start, epoch, g1, g2, valid). valid is False only for the
end-of-stream marker of a layer that a frame start stops. The model has no
pipeline, so a restart or reset removes nothing already returned.
"""

from dataclasses import dataclass, field

MOD_DQPSK, MOD_QPSK, MOD_16QAM, MOD_64QAM, MOD_NONE = 0, 1, 2, 3, 7
RATES = (0, 1, 2, 3, 4)
TABLE_QAM64_DELAY = 4
TABLE_DQPSK_MAP = 5

LINE = 120
LLR_MAX = 7
LINE_TOTAL = 360
SEGMENTS = 13
SEGMENT_CELLS = (96, 192, 384)

# grid step and levels per axis
AXIS = {MOD_QPSK: (32, (1,)), MOD_DQPSK: (64, (1,)), MOD_16QAM: (32, (1, 3)),
        MOD_64QAM: (16, (1, 3, 5, 7))}
BITS = {MOD_QPSK: 2, MOD_DQPSK: 2, MOD_16QAM: 4, MOD_64QAM: 6}
# LLR shift R; for the coherent modulations 2^R follows the grid step squared
SHIFT = {MOD_QPSK: 17, MOD_DQPSK: 18, MOD_16QAM: 17, MOD_64QAM: 15}
# weight of CSI c is 2^(c / 2), as 2^(c >> 1) WEIGHT_ODD / 128 for odd c
WEIGHT_ODD = 181

# transmitted order of a puncture period per rate code
PUNCTURE = {0: "X1 Y1", 1: "X1 Y1 Y2", 2: "X1 Y1 Y2 X3", 3: "X1 Y1 Y2 X3 Y4 X5",
            4: "X1 Y1 Y2 Y3 Y4 X5 Y6 X7"}


def axis_bits(level, modulation):
    """Bits of an axis for the odd level l, first bit first."""
    bits = [0 if level > 0 else 1]
    if modulation == MOD_16QAM:
        bits.append(0 if abs(level) == 3 else 1)
    elif modulation == MOD_64QAM:
        bits.append(0 if abs(level) in (5, 7) else 1)
        bits.append(0 if abs(level) in (1, 7) else 1)
    return bits


def delta(value, bit, modulation):
    step, mags = AXIS[modulation]
    best = {0: None, 1: None}
    for mag in mags:
        for level in (mag, -mag):
            b = axis_bits(level, modulation)[bit]
            dist = (value - level * step) ** 2
            if best[b] is None or dist < best[b]:
                best[b] = dist
    return best[1] - best[0]


def scale(d, csi, modulation):
    """LLR of a distance difference d at weight csi."""
    if csi == 0:
        return 0
    shift = SHIFT[modulation]
    factor = (WEIGHT_ODD if csi & 1 else 128) << (csi >> 1)
    m = min(LLR_MAX, (abs(d) * factor + (1 << (shift + 6))) >> (shift + 7))
    return m if d > 0 else -m if d < 0 else 0


def llr(value, bit, modulation, csi, valid):
    if not valid:
        return 0
    return scale(delta(value, bit, modulation), csi, modulation)


def dqpsk_differences(i, q, prev_i, prev_q, phase_map):
    """D0 and D1 of a cell against the previous one, for the map's steps."""
    z_i = i * prev_i + q * prev_q
    z_q = q * prev_i - i * prev_q
    a, b = z_i + z_q, z_i - z_q
    u = [(a, -b, -a, b)[(step >> 1) & 3] for step in phase_map]
    return max(u[0], u[1]) - max(u[2], u[3]), max(u[0], u[2]) - max(u[1], u[3])


def cell_llrs(i, q, csi, valid, modulation):
    """LLRs of b0 .. b(m-1): even bits from I, odd bits from Q."""
    out = []
    for b in range(BITS[modulation]):
        out.append(llr(i if b % 2 == 0 else q, b // 2, modulation, csi, valid))
    return out


def transmit_delays(modulation, qam64_table):
    if modulation == MOD_16QAM:
        return [0, 40, 80, 120]
    if modulation == MOD_64QAM:
        return list(qam64_table)
    return [0, LINE]


@dataclass
class Context:
    running: bool = False
    modulation: int = MOD_NONE
    rate: int = 7
    count: int = 0
    lines: list = field(default_factory=list)
    pointers: list = field(default_factory=list)
    phase: int = 0
    held: int = 0
    base: int = 0
    size: int = 0
    position: int = 0
    primed: bool = False


class Demap:
    """built limits the modulations that may start, for a chain that stands
    for an RTL without some of them; segments and mode are those of the
    build and of i_mode (0 for mode 1)."""

    def __init__(self, layers=3, built=(MOD_DQPSK, MOD_QPSK, MOD_16QAM, MOD_64QAM),
                 segments=SEGMENTS, mode=0):
        self.layers = layers
        self.built = built
        self.segments = segments
        self.mode = mode
        self.param_sets = [[(MOD_NONE, 7, 0)] * 3 for _ in range(2)]
        self.qam64 = [0] * 6
        self.dqpsk = [0] * 4
        # never cleared, so its power-up contents are arbitrary
        self.previous = [(0, 0, 0)] * (segments * SEGMENT_CELLS[-1])
        self.dp_reset()

    def dp_reset(self):
        self.ctx = [Context() for _ in range(self.layers)]

    def full_reset(self):
        self.dp_reset()
        self.qam64 = [0] * 6
        self.dqpsk = [0] * 4

    def restart(self, layer):
        if layer < self.layers:
            self.ctx[layer] = Context()

    def set_param(self, slot, layer, modulation, rate, segments=0):
        self.param_sets[slot][layer] = (modulation, rate, segments)

    def dqpsk_span(self, slot, layer):
        """Base and size of a layer's entries in the previous-symbol RAM."""
        nc = SEGMENT_CELLS[self.mode]
        below = sum(self.param_sets[slot][l][2] for l in range(layer))
        return nc * below, nc * self.param_sets[slot][layer][2], \
            below + self.param_sets[slot][layer][2]

    def startable(self, slot, layer, frame_start, valid):
        modulation, rate, segments = self.param_sets[slot][layer]
        if not (frame_start and valid and modulation in self.built and rate in RATES):
            return False
        if modulation == MOD_64QAM:
            return sum(LINE - d for d in self.qam64) <= LINE_TOTAL
        if modulation == MOD_DQPSK:
            return segments >= 1 and self.dqpsk_span(slot, layer)[2] <= self.segments
        return modulation in (MOD_QPSK, MOD_16QAM)

    def loaded(self, slot, layer):
        """What a start loads, and what a frame start compares."""
        modulation, rate, _ = self.param_sets[slot][layer]
        span = self.dqpsk_span(slot, layer)[:2] if modulation == MOD_DQPSK else (0, 0)
        return modulation, rate, span

    def start(self, ctx, slot, layer):
        modulation, rate, (ctx.base, ctx.size) = self.loaded(slot, layer)
        ctx.running = True
        ctx.modulation, ctx.rate = modulation, rate
        ctx.count = 0
        ctx.position = 0
        ctx.primed = False
        lengths = [LINE - d for d in transmit_delays(modulation, self.qam64)]
        ctx.lines = [[0] * n for n in lengths]
        ctx.pointers = [0] * len(lengths)

    def dqpsk_llrs(self, ctx, frame_start, valid, i, q, csi):
        """Detection against the previous symbol's cell at the same position."""
        if frame_start:
            ctx.position = 0
        address = ctx.base + ctx.position
        prev_i, prev_q, prev_csi = self.previous[address]
        self.previous[address] = (i, q, csi if valid else 0)
        weight = 0 if not valid or not ctx.primed else min(csi, prev_csi)
        if ctx.position == ctx.size - 1:
            ctx.primed = True
        ctx.position = (ctx.position + 1) % ctx.size
        d0, d1 = dqpsk_differences(i, q, prev_i, prev_q, self.dqpsk)
        return [scale(d0, weight, MOD_DQPSK), scale(d1, weight, MOD_DQPSK)]

    def cell(self, layer, frame_start, epoch, valid, i, q, csi):
        if layer >= self.layers:
            return []
        ctx = self.ctx[layer]
        slot = epoch & 1
        can_start = self.startable(slot, layer, frame_start, valid)
        if not ctx.running:
            if not can_start:
                return []
            self.start(ctx, slot, layer)
        elif frame_start and self.loaded(slot, layer) != \
                (ctx.modulation, ctx.rate, (ctx.base, ctx.size)):
            if not can_start:
                ctx.running = False
                return [(layer, 1, epoch, 0, 0, False)]
            self.start(ctx, slot, layer)

        # bit deinterleaving, every branch leaves 120 cells late
        if ctx.modulation == MOD_DQPSK:
            soft = self.dqpsk_llrs(ctx, frame_start, valid, i, q, csi)
        else:
            soft = cell_llrs(i, q, csi, valid, ctx.modulation)
        bits = []
        for b, value in enumerate(soft):
            line = ctx.lines[b]
            if not line:
                bits.append(value)
                continue
            p = ctx.pointers[b]
            bits.append(line[p] if ctx.count >= len(line) else 0)
            line[p] = value
            ctx.pointers[b] = 0 if p + 1 == len(line) else p + 1
        ctx.count = min(LINE, ctx.count + 1)

        # depuncturing
        order = PUNCTURE[ctx.rate].split()
        steps = []
        pending_frame = frame_start
        for b, value in enumerate(bits):
            if b == 0 and frame_start:
                ctx.phase = 0
            name = order[ctx.phase]
            step = name[1]
            last = ctx.phase + 1 == len(order) or order[ctx.phase + 1][1] != step
            if name[0] == "X" and not last:
                ctx.held = value
            elif last:
                if name[0] == "X":
                    g1, g2 = value, 0
                else:
                    x_before = ctx.phase > 0 and order[ctx.phase - 1] == "X" + step
                    g1, g2 = (ctx.held if x_before else 0), value
                steps.append((layer, int(pending_frame), epoch, g1, g2, True))
                pending_frame = False
            ctx.phase = (ctx.phase + 1) % len(order)
        return steps

    def table(self, write, table, index, data):
        """Returns (err, rdata); rdata is None where the chapter leaves it open."""
        if table == TABLE_QAM64_DELAY:
            store, size, width = self.qam64, 6, 7
        elif table == TABLE_DQPSK_MAP:
            store, size, width = self.dqpsk, 4, 3
        else:
            return None
        if index >= size:
            return 1, None
        if not write:
            return 0, store[index]
        value = data & ((1 << width) - 1)
        in_use = any(c.running and c.modulation == (MOD_64QAM if table == TABLE_QAM64_DELAY else MOD_DQPSK)
                     for c in self.ctx)
        # the limits apply to the entry field, not to the whole write word
        if in_use or (table == TABLE_QAM64_DELAY and value > LINE) \
                or (table == TABLE_DQPSK_MAP and not value & 1):
            return 1, None
        store[index] = value
        return 0, None


def replay_bench(commands, layers=3):
    """Steps and table responses for the zk_demap bench's input commands.

    commands holds the rows of input.txt as integer lists."""
    model = Demap(layers)
    steps, responses = [], []
    for op in commands:
        kind = op[0]
        if kind == 0:
            steps += model.cell(op[1], op[2], op[3], op[4], op[5], op[6], op[7])
        elif kind == 1:
            model.restart(op[1])
        elif kind == 2:
            model.dp_reset()
        elif kind == 3:
            model.set_param(*op[1:6])
        elif kind == 4:
            responses.append(model.table(op[1], op[2], op[3], op[4]))
        elif kind == 6:
            model.full_reset()
        elif kind == 7:
            model.mode = op[1]
        elif kind != 5:
            raise ValueError(f"unknown command {op}")
    return steps, responses


def compare_bench(commands, expected, layers=3):
    """Differences between the bench's expected steps and this model, as text lines."""
    steps, responses = replay_bench(commands, layers)
    problems = []
    if len(steps) != len(expected):
        problems.append(f"{len(expected)} expected steps, the model gives {len(steps)}")
    for n, (mine, row) in enumerate(zip(steps, expected)):
        if list(mine[:5]) != list(row[:5]) or int(mine[5]) != row[10]:
            problems.append(f"step {n}: expected {row[:5]} valid {row[10]}, model {list(mine)}")
    tables = [op for op in commands if op[0] == 4]
    for n, (op, rsp) in enumerate(zip(tables, responses)):
        err, rdata = rsp
        if err != op[5] or (rdata is not None and rdata != op[6]):
            problems.append(f"table request {n} {op[1:5]}: expected err {op[5]} rdata {op[6]}, "
                            f"model err {err} rdata {rdata}")
    return problems
