"""Cell-level model of zk_tdi (doc/tdi.rst)."""

import random

MOD_NONE = 7
LAYER_A = 0
AGE_MAX = 2047
FACTOR_MASK = 0x7F
INTERLEAVE = {1: (0, 4, 8, 16), 2: (0, 2, 4, 8), 3: (0, 1, 2, 4)}
LANES = 4


class Tdi:
    """zk_tdi cell by cell.

    The sizes default to the large build. ``region``, ``carriers_mode1``,
    ``bank_cells`` and ``stride`` may be reduced as in the formal harness."""

    def __init__(self, segments=13, banks=16, bank_cells=65536, region=72960,
                 carriers_mode1=96, stride=512, seed=1):
        self.segments = segments
        self.banks = banks
        self.bank_cells = bank_cells
        self.region = region
        self.carriers_mode1 = carriers_mode1
        self.stride = stride
        self.random = random.Random(seed)
        self.pointer_ram = {}
        self.rst()

    # resets

    def rst(self):
        self.table = [0] * (3 * self.stride)
        self.sums = [0, 0, 0]
        self.access_count = 3 * self.stride
        self.bank_data = [dict() for _ in range(self.banks)]
        self.dp_reset()

    def dp_reset(self):
        self.config = None
        self.mode_in_use = None
        self.pending = [True] * self.segments
        self.running = [False] * self.segments
        self.age = [0] * self.segments
        self.error = [False] * self.segments
        self.sleep = [True] * self.banks
        self.layer_of = [None] * self.segments
        self.active = [False] * self.segments
        self.next_carrier = [0] * self.segments
        self.offset = [0] * self.segments
        self.current_segment = None
        self.loads = []
        for bank in range(self.banks):
            self.bank_data[bank].clear()

    # geometry

    def carriers(self, mode):
        return self.carriers_mode1 << (mode - 1)

    def interleave(self, mode, code):
        return INTERLEAVE[mode][code & 3]

    def delay(self, mode, code, j):
        return self.interleave(mode, code) * self.table[(mode - 1) * self.stride + j]

    def used_length(self, mode, code):
        return self.interleave(mode, code) * self.sums[mode - 1]

    # table bus

    def table_access(self, write, index, data=0):
        """Return (err, rdata)."""
        mode_code, j = index // self.stride, index % self.stride
        if index < 0 or index >= (1 << 11) or mode_code > 2 or j >= self.carriers(mode_code + 1):
            # the chapter does not say whether a refused request reads the RAM, so it
            # counts no access here (nor does a refused write to the mode in use)
            return True, 0
        if not write:
            self.access_count += 1
            return False, self.table[index]
        if self.mode_in_use == mode_code + 1:
            return True, 0
        self.access_count += 2
        old = self.table[index]
        self.table[index] = data & FACTOR_MASK
        self.sums[mode_code] += self.table[index] - old
        return False, 0

    # configuration

    def _layout(self, param_set):
        partial, layers = param_set
        layer_of = [None] * self.segments
        first = [0, 0, 0]
        position = 0
        # a segment count past the store is cut at the last segment, and 15 is
        # taken as 15 (the chapter gives no rule for codes above 13)
        for layer, (_, _, _, count) in enumerate(layers):
            first[layer] = position
            for s in range(position, min(position + count, self.segments)):
                layer_of[s] = layer
            position += count
        active = [False] * self.segments
        for s in range(self.segments):
            layer = layer_of[s]
            if layer is not None and layers[layer][0] != MOD_NONE:
                active[s] = not partial or layer == LAYER_A
        return layer_of, first, active

    def load(self, mode, param_set, epoch):
        layer_of, first, active = self._layout(param_set)
        restarted = []
        old = self.config
        for s in range(self.segments):
            if old is None or old["mode"] != mode:
                change = True
            else:
                layer = layer_of[s]
                old_layer = old["layer_of"][s]
                change = (layer != old_layer or (active[s] and not old["active"][s]))
                if not change and layer is not None:
                    change = (first[layer] != old["first"][layer]
                              or param_set[1][layer] != old["set"][1][layer])
            if change:
                self.pending[s] = True
                restarted.append(s)
        self.config = dict(mode=mode, set=param_set, epoch=epoch, layer_of=layer_of,
                           first=first, active=active)
        self.layer_of = layer_of
        self.active = active
        self.mode_in_use = mode

        # overflow and bank sleep
        awake = [False] * self.banks
        for s in range(self.segments):
            layer = layer_of[s]
            length = 0
            if layer is not None:
                length = self.used_length(mode, param_set[1][layer][2])
            self.error[s] = active[s] and length > self.region
            if active[s] and not self.error[s] and length > 0:
                start = s * self.region
                for bank in range(start // self.bank_cells,
                                  (start + length - 1) // self.bank_cells + 1):
                    awake[bank] = True
        woken = [b for b in range(self.banks) if awake[b] and self.sleep[b]]
        for bank in range(self.banks):
            if not awake[bank]:
                # sleep loses the contents
                self.bank_data[bank].clear()
        self.sleep = [not a for a in awake]
        record = dict(restarted=restarted, woken=woken, sleep=list(self.sleep),
                      error=list(self.error))
        self.loads.append(record)
        return record

    def layer_restart(self, mask):
        for s in range(self.segments):
            if self.layer_of[s] is not None and (mask >> self.layer_of[s]) & 1 and self.active[s]:
                self.pending[s] = True

    # cells

    def _read_cell(self, address):
        bank, cell = address // self.bank_cells, address % self.bank_cells
        if self.sleep[bank]:
            raise AssertionError(f"read of sleeping bank {bank}")
        return self.bank_data[bank].get(cell, ("random", bank, cell))

    def _write_cell(self, address, data):
        bank, cell = address // self.bank_cells, address % self.bank_cells
        self.bank_data[bank][cell] = data

    def cell(self, data, tag, mode, param_sets):
        """One input cell; tag holds carrier, segment, layer, frame_start, epoch, valid.
        Returns (data, btag, detail)."""
        if self.config is None or (tag["frame_start"] and (
                tag["epoch"] != self.config["epoch"] or mode != self.config["mode"])):
            self.load(mode, param_sets[tag["epoch"] & 1], tag["epoch"])
        mode = self.config["mode"]
        s = tag["segment"]
        j = tag["carrier"] - s * self.carriers(mode)
        if not 0 <= s < self.segments or not 0 <= j < self.carriers(mode):
            raise AssertionError(f"cell outside the segment: segment {s} carrier {tag['carrier']}")

        # arrival order within a segment
        if j == 0:
            if self.current_segment is not None and self.next_carrier[self.current_segment] != 0:
                raise AssertionError("segment interrupted before its last carrier")
            self.current_segment = s
            self.offset[s] = 0
        elif self.current_segment != s or self.next_carrier[s] != j:
            raise AssertionError(f"segment {s} carrier {j} out of order")
        self.next_carrier[s] = 0 if j + 1 == self.carriers(mode) else j + 1

        # segment state at carrier 0
        if j == 0:
            if self.pending[s] and self.active[s] and not self.error[s]:
                self.pending[s] = False
                self.running[s] = True
                self.age[s] = 0
            elif self.running[s]:
                self.age[s] = min(self.age[s] + 1, AGE_MAX)

        # every issued cell reads the delay table, also when it bypasses the store
        self.access_count += 1
        btag = dict(layer=tag["layer"], frame_start=tag["frame_start"], epoch=tag["epoch"],
                    valid=False)
        detail = dict(segment=s, j=j, used_store=False, delay=None, age=None, address=None)
        usable = self.running[s] and self.active[s] and not self.error[s] and not self.pending[s]
        if not usable:
            out = data
        else:
            layer = self.layer_of[s]
            code = self.config["set"][1][layer][2]
            d = self.delay(mode, code, j)
            line = self.offset[s]
            self.offset[s] += d
            detail.update(delay=d, age=self.age[s])
            if d == 0:
                out = data
                btag["valid"] = bool(tag["valid"])
            else:
                fresh = self.age[s] == 0
                if fresh:
                    pointer = 0
                else:
                    pointer = self.pointer_ram.get((s, j), self.random.randrange(4096))
                    if pointer >= d:
                        raise AssertionError(f"pointer {pointer} not below D {d}")
                address = s * self.region + line + pointer
                out = self._read_cell(address)
                self._write_cell(address, data)
                step = pointer + 1
                self.pointer_ram[(s, j)] = 0 if step == d else step
                self.access_count += 4 if not fresh else 3
                btag["valid"] = self.age[s] >= d
                detail.update(used_store=True, address=address, pointer=pointer)
        if not tag["valid"]:
            # the invalid cell itself is handled as any other cell of its segment,
            # and the restart is pending from the next cell on (the chapter leaves
            # open whether the cell itself is stored)
            self.pending[s] = True
        return out, btag, detail

    def segment_error(self):
        return list(self.error)

    def bank_sleep(self):
        return list(self.sleep)
