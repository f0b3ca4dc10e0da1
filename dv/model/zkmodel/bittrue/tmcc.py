"""Bit-true model of zk_tmcc (doc/tmcc.rst), one closing item at a time."""

FRAME_SYMBOLS = 204
SYNC_WORD = 0x35EE
MOD_NONE = 7
RATE_NONE = 7
UNUSED_LAYER = (MOD_NONE, RATE_NONE, 0, 0)
EMPTY_SET = (0, ((0, 0, 0, 0),) * 3)
SOURCE_COUNTDOWN, SOURCE_COMMIT = 0, 1
SEARCH, CONFIRM, LOCK = "search", "confirm", "lock"
LARGE_RAM_WORDS, SMALL_RAM_WORDS = 1024, 256
LARGE_AC_BITS, SMALL_AC_BITS = 13 * 24, 24
# segments with a layout choice, the small build receiving segment 0 and its neighbours
LARGE_CHOICE_SEGMENTS, SMALL_CHOICE_SEGMENTS = 13, 3
COHERENT, DIFFERENTIAL = 0, 1
MOD_DQPSK = 0
HEAD_BITS = 19
TYPE_INDEX = 19
FIELD_WIDTHS = (3, 3, 3, 4)
FIELD_CODES = (8, 8, 8, 16)

# frame bit ranges of the fields whose erasures are kept
ERASURE_FIELDS = {"system": (20, 21), "countdown": (22, 25), "alarm": (26, 26),
                  "current": (27, 66), "next": (67, 106)}


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def pack(param_set):
    """zk_param_set_t as a 38-bit word: receive choice, partial flag, then layers
    C, B, A of 12 bits. A set without a receive choice has it 0."""
    partial, layers = param_set[:2]
    receive = param_set[2] if len(param_set) > 2 else 0
    word = ((receive & 1) << 1) | (partial & 1)
    for modulation, rate, interleave, segments in reversed(layers):
        word = (word << 12) | (modulation << 9) | (rate << 6) | (interleave << 4) | segments
    return word


def unpack(word):
    layers = []
    for layer in range(3):
        field = (word >> (12 * layer)) & 0xFFF
        layers.append(((field >> 9) & 7, (field >> 6) & 7, (field >> 4) & 3, field & 15))
    return ((word >> 36) & 1, tuple(layers))


def set_layout(param_set, segment):
    """Layout of a segment under a set as zk_pilot derives it, None when unknown."""
    bound = 0
    for modulation, _, _, segments in param_set[1]:
        bound = (bound + (0 if segments == 15 else segments)) % 32
        if segment < bound:
            if modulation == MOD_DQPSK:
                return DIFFERENTIAL
            return COHERENT if modulation in (1, 2, 3) else None
    return None


def head_pattern(polarity, layout):
    """B1 to B19 of a segment: the sync word of the polarity and the segment type."""
    word = SYNC_WORD ^ (0xFFFF if polarity else 0)
    return (word << 3) | (0b111 if layout == DIFFERENTIAL else 0)


def first_segments(param_set):
    out = []
    total = 0
    for layer in param_set[1]:
        out.append(total)
        total += layer[3]
    return out


class CodeTable:
    """TABLE_TMCC_CODES: 64 entries of a valid bit and a 4-bit value."""

    def __init__(self):
        self.entries = [0] * 64

    @staticmethod
    def address(index):
        field, code = index >> 6, index & 63
        if index < 0 or index > 255 or code >= FIELD_CODES[field]:
            return None
        return 16 * field + code

    def access(self, write, index, data, in_use):
        """Return (err, rdata) of one table bus request."""
        address = self.address(index)
        if address is None:
            return True, 0
        entry = self.entries[address]
        if not write:
            return False, ((entry >> 4) << 7) | (entry & 15)
        if in_use:
            return True, 0
        self.entries[address] = (((data >> 7) & 1) << 4) | (data & 15)
        return False, 0

    def lookup(self, field, code):
        entry = self.entries[16 * field + code]
        return bool(entry >> 4), entry & 15


class Tmcc:
    """zk_tmcc at symbol granularity.

    ``symbol()`` takes the items of one symbol and its closing item and
    returns what the unit presents after it. ``commit()`` is an ``i_commit``
    pulse with the committed force set."""

    def __init__(self, codes=None, tolerance=2, hysteresis=4, ram_words=LARGE_RAM_WORDS,
                 ac_bits=LARGE_AC_BITS, choice_segments=LARGE_CHOICE_SEGMENTS):
        self.codes = codes or CodeTable()
        self.choice_segments = choice_segments
        self.tolerance = tolerance
        self.hysteresis = hysteresis or 1
        self.ram_words = ram_words
        self.ac_bits = ac_bits
        self.force_set = dict(frame_en=0, frame_symbol=0, params_en=0, params=EMPTY_SET,
                              partial_rx=0)
        self.counts = dict(switch=0, mismatch=0, code=0, restart=[0, 0, 0], flush=[0, 0, 0])
        self.raw_count = 0
        self.raw = 0
        self.ram = [None] * ram_words
        self.gi_lock = True
        self.dp_reset()

    # resets

    def dp_reset(self):
        self.previous = None
        self.trusted_ram = False
        self.history = 0
        # the reset value of the histories is not given, so every bit starts
        # erased and no word can match before 16 symbols minus the tolerance
        self.erasure_history = 0xFFFF
        # heads and runs of unerased bits per layout and segment, and the layout choices
        self.heads = [[0] * self.choice_segments for _ in range(2)]
        self.runs = [[0] * self.choice_segments for _ in range(2)]
        self.choice = [None] * self.choice_segments
        self.state = SEARCH
        self.index = 0
        self.polarity = 0
        self.failures = 0
        self.bits = [0] * FRAME_SYMBOLS
        self.erased_fields = set()
        self.complete = False
        self.readable = False
        self.in_use = EMPTY_SET
        self.in_use_marks = 0
        self.set_known = False
        # the committed FRAME_EN is a level held in zk_regs and survives i_dp_rst_n,
        # while the use of forced parameters is the unit's own state
        self.forced_params = False
        self.pending_commit = None
        self.epoch = 0
        self.published = [EMPTY_SET, EMPTY_SET]
        self.source = [SOURCE_COUNTDOWN, SOURCE_COUNTDOWN]
        self.frame_force = None
        self.frame_load = None
        self.restart_readings()

    def restart_readings(self):
        # a restart of the readings also forgets the confirmed next set
        self.next = EMPTY_SET
        self.next_marks = 0
        self.next_confirmed = False
        self.next_reading = None
        self.alarm = 0
        self.alarm_reading = None
        self.system = 0
        self.system_reading = None
        self.current_candidate = None
        self.queued = None
        self.prediction = 15
        self.confirm_run = 0
        self.disagree_run = 0
        self.trusted = False
        self.armed = False

    def frame_valid(self):
        return self.state == LOCK or bool(self.force_set["frame_en"])

    def tracked(self):
        return self.state != SEARCH or bool(self.force_set["frame_en"])

    # detection

    def known(self, segment):
        return set_layout(self.in_use, segment)

    def layout(self, segment):
        """Layout whose TMCC items are combined: the set in use, else a tracked choice."""
        if segment >= self.choice_segments:
            return None
        known = self.known(segment)
        if known is not None:
            return known
        return self.choice[segment] if self.tracked() else None

    def _detect(self, items, seq, impulse):
        """Bit, erasure, AC bits and per-segment bits of one symbol; items are
        (carrier, coh, dif, re, im, segment)."""
        previous = self.previous
        layouts = [self.layout(s) for s in range(16)]
        segment_bits = [[None] * self.choice_segments for _ in range(2)]
        sums = None
        linked = (self.trusted_ram and previous is not None
                  and previous["seq"] == (seq - 1) % 256)
        total = 0
        tmcc_usable = 0
        ac_bits = []
        ac_usable = 0
        for n, (carrier, coh, dif, re, im, segment) in enumerate(items):
            usable = False
            p = 0
            if n < self.ram_words:
                stored = self.ram[n]
                usable = (linked and n < previous["count"] and stored is not None
                          and stored[0] == carrier and not impulse and not previous["impulse"])
                if usable:
                    p = wrap((re * stored[1] + im * stored[2]) >> 12, 21)
                self.ram[n] = (carrier, re, im)
            is_ac = coh == 2 or dif == 2
            codes = (coh, dif)
            if layouts[segment] is not None and codes[layouts[segment]] == 1 and usable:
                total = wrap(total + p, 32)
                tmcc_usable += 1
            # a segment's items are contiguous, and its sums close at the next segment
            if sums is None or sums[0] != segment:
                self._close_segment(sums, segment_bits)
                sums = [segment, [0, 0], [False, False]]
            for layout in (COHERENT, DIFFERENTIAL):
                if codes[layout] == 1 and usable:
                    sums[1][layout] = wrap(sums[1][layout] + p, 32)
                    sums[2][layout] = True
            if is_ac:
                if usable:
                    ac_usable += 1
                if len(ac_bits) < self.ac_bits:
                    ac_bits.append(int(usable and p < 0))
        previous_impulse = previous is not None and previous["impulse"]
        erased = impulse or previous_impulse or tmcc_usable == 0
        bit = 0 if erased else int(total < 0)
        ac = None
        if ac_usable and not impulse and not previous_impulse:
            ac = (len(ac_bits), sum(b << i for i, b in enumerate(ac_bits)))
        self._close_segment(sums, segment_bits)
        self.previous = dict(seq=seq, count=len(items), impulse=impulse)
        self.trusted_ram = True
        return bit, erased, ac, segment_bits

    def _close_segment(self, sums, segment_bits):
        if sums is None or sums[0] >= self.choice_segments:
            return
        for layout in (COHERENT, DIFFERENTIAL):
            segment_bits[layout][sums[0]] = int(sums[1][layout] < 0) if sums[2][layout] else None

    def _heads(self, segment_bits):
        """Shift the heads and return the exact ones, [polarity][layout] -> segments."""
        hits = [[set(), set()], [set(), set()]]
        for layout in (COHERENT, DIFFERENTIAL):
            for segment in range(self.choice_segments):
                value = segment_bits[layout][segment]
                head = self.heads[layout][segment]
                self.heads[layout][segment] = ((head << 1) | (value or 0)) & ((1 << HEAD_BITS) - 1)
                self.runs[layout][segment] = 0 if value is None else min(
                    HEAD_BITS, self.runs[layout][segment] + 1)
                if self.runs[layout][segment] < HEAD_BITS or self.known(segment) is not None:
                    continue
                for polarity in (0, 1):
                    if self.heads[layout][segment] == head_pattern(polarity, layout):
                        hits[polarity][layout].add(segment)
        return hits

    # frame synchronization

    def _sync(self, bit, erased, symbol, hits):
        self.history = ((self.history << 1) | bit) & 0xFFFF
        self.erasure_history = ((self.erasure_history << 1) | int(erased)) & 0xFFFF
        errors = [bin((self.history ^ word) | self.erasure_history).count("1")
                  for word in (SYNC_WORD, SYNC_WORD ^ 0xFFFF)]
        match = [e <= self.tolerance for e in errors]
        taken = None
        if match[0] and match[1]:
            taken = 1 if errors[1] < errors[0] else 0
        elif match[0] or match[1]:
            taken = 0 if match[0] else 1
        was_tracked = self.tracked()
        was_state = self.state
        was_polarity = self.polarity
        head_seen = [bool(hits[p][0] or hits[p][1]) for p in (0, 1)]
        self.entered = False
        load = None
        following = 0 if self.index == FRAME_SYMBOLS - 1 else self.index + 1
        if self.force_set["frame_en"]:
            self.state = SEARCH
            self.failures = 0
            self.index = symbol
        elif self.state == SEARCH:
            self.index = following
            if taken is not None:
                self.state, self.index, self.polarity = CONFIRM, 16, taken
                self.entered = True
            elif any(head_seen):
                # a segment head names index 19 of a frame
                self.state, self.index = CONFIRM, TYPE_INDEX
                self.polarity = 0 if head_seen[0] else 1
                self.entered = True
        elif self.state == CONFIRM:
            self.index = following
            if following == 16:
                # a match means the word taken after the tie rule, which matters
                # only for tolerances of 8 and more, where both words can match
                if taken == 1 - self.polarity:
                    self.state, self.polarity, self.failures = LOCK, taken, 0
                    load = (None, 16)
                else:
                    self.state = SEARCH
        else:
            self.index = following
            if following == 16:
                self.polarity ^= 1
                if taken == self.polarity:
                    self.failures = 0
                else:
                    self.failures += 1
                    if self.failures >= self.hysteresis:
                        # the search starts with the next symbol
                        self.state, self.failures = SEARCH, 0
        self._choose(hits, taken, was_state, was_polarity)
        # the search is held while zk_sync is unlocked
        if not self.gi_lock and not self.force_set["frame_en"]:
            self.state, self.failures, load = SEARCH, 0, None
        if was_tracked and not self.tracked():
            self.restart_readings()
        return load

    def _choose(self, hits, taken, was_state, was_polarity):
        forced = bool(self.force_set["frame_en"])
        choose = False
        polarities = [was_polarity]
        if self.entered:
            self.choice = [None] * self.choice_segments
            choose = taken is None
            polarities = [self.polarity]
        elif (forced or was_state != SEARCH) and self.index == TYPE_INDEX:
            choose = True
            if forced:
                polarities = [0, 1]
        if choose:
            for segment in range(self.choice_segments):
                found = [any(segment in hits[p][layout] for p in polarities)
                         for layout in (COHERENT, DIFFERENTIAL)]
                if found[0] != found[1]:
                    self.choice[segment] = COHERENT if found[0] else DIFFERENTIAL
        if not forced and self.state == SEARCH:
            self.choice = [None] * self.choice_segments

    def set_gi_lock(self, level):
        """``i_gi_lock``; a fall holds the search at once."""
        self.gi_lock = bool(level)
        if not self.gi_lock and not self.force_set["frame_en"]:
            was_tracked = self.tracked()
            self.state, self.failures = SEARCH, 0
            if was_tracked:
                self.restart_readings()

    # parsing

    def _parse_layer(self, bits):
        if all(bits):
            return UNUSED_LAYER, 0
        valid, values = [], []
        position = 0
        for field, width in enumerate(FIELD_WIDTHS):
            code = 0
            for b in bits[position:position + width]:
                code = (code << 1) | b
            position += width
            ok, value = self.codes.lookup(field, code)
            valid.append(ok)
            values.append(value)
        if all(valid):
            return (values[0] & 7, values[1] & 7, values[2] & 3, values[3]), 0
        return (MOD_NONE, RATE_NONE, 0, values[3] if valid[3] else 0), 1

    def _parse_set(self, bits):
        layers, marks = [], 0
        for layer in range(3):
            value, mark = self._parse_layer(bits[1 + 13 * layer:14 + 13 * layer])
            layers.append(value)
            marks |= mark << layer
        return (bits[0], tuple(layers)), marks

    def _parse(self):
        b = self.bits
        system = (b[20] << 1) | b[21]
        countdown = (b[22] << 3) | (b[23] << 2) | (b[24] << 1) | b[25]
        alarm = b[26]
        current, current_marks = self._parse_set(b[27:67])
        upcoming, upcoming_marks = self._parse_set(b[67:107])

        if "system" not in self.erased_fields:
            if self.system_reading == system:
                self.system = system
            self.system_reading = system
        if "alarm" not in self.erased_fields:
            if self.alarm_reading == alarm:
                self.alarm = alarm
            self.alarm_reading = alarm
        if "next" not in self.erased_fields:
            if self.next_reading == (upcoming, upcoming_marks):
                self.next, self.next_marks, self.next_confirmed = upcoming, upcoming_marks, True
            self.next_reading = (upcoming, upcoming_marks)

        # countdown flywheel, advanced once per parsed frame. A confirmation
        # run is broken by a disagreeing reading, since trust needs two
        # confirmations in consecutive readings.
        self.prediction = 15 if self.prediction in (0, 15) else self.prediction - 1
        if "countdown" not in self.erased_fields:
            if countdown == self.prediction:
                self.disagree_run = 0
                self.confirm_run += 1
                if self.confirm_run >= 2:
                    self.trusted = True
            else:
                self.confirm_run = 0
                self.disagree_run += 1
                if self.disagree_run >= 2:
                    self.prediction = countdown
                    self.disagree_run = 0
                    self.trusted = False
        self.armed = self.trusted and self.prediction == 0

        # current-set check
        if "current" not in self.erased_fields and not self.forced_params:
            if current == self.in_use:
                self.current_candidate = None
                self.queued = None
            else:
                if self.current_candidate == (current, current_marks):
                    self.queued = (current, current_marks)
                self.current_candidate = (current, current_marks)

    # switching

    def _switch(self, new_set, marks, source, mismatch, tmcc, planned):
        old = self.published[self.epoch & 1]
        self.in_use = new_set
        self.in_use_marks = marks
        self.epoch = (self.epoch + 1) % 16
        # the committed PARTIAL_RX is the value on i_force at the switch, and it
        # is published only for a set with the partial-reception flag
        published = (new_set[0], new_set[1], self.force_set["partial_rx"] & new_set[0])
        self.published[self.epoch & 1] = published
        self.source[self.epoch & 1] = source
        self.counts["switch"] += 1
        self.counts["mismatch"] += int(mismatch)
        self.counts["code"] += int(tmcc and marks != 0)
        old_first, new_first = first_segments(old), first_segments(published)
        # B and C start afresh when partial reception ends
        resumed = len(old) > 2 and old[2] == 1 and published[2] == 0
        # a changed layer is flushed (o_layer_switch) at a countdown switch or a
        # commit made at a frame boundary, and restarted otherwise
        restarts = []
        flushes = []
        for layer in range(3):
            changed = old[1][layer] != published[1][layer] or old_first[layer] != new_first[layer]
            afresh = layer > 0 and resumed
            if afresh or (changed and not planned):
                self.counts["restart"][layer] += 1
                restarts.append(layer)
            elif changed:
                self.counts["flush"][layer] += 1
                flushes.append(layer)
        self.queued = None
        self.current_candidate = None
        return dict(source=source, set=published, restarts=restarts, flushes=flushes,
                    mismatch=mismatch)

    def _apply_commit(self, planned):
        force = self.pending_commit
        self.pending_commit = None
        if force["params_en"]:
            new_set = force["params"]
        else:
            new_set = self.in_use
            if self.forced_params:
                # handed back to the TMCC, which acquires it as at start
                self.set_known = False
        self.forced_params = bool(force["params_en"])
        return self._switch(new_set, 0, SOURCE_COMMIT, False, False, planned)

    def _boundary(self):
        armed = self.armed
        self.armed = False
        # a countdown that has run out reads as idle from the wrap on
        if self.prediction == 0:
            self.prediction = 15
        # the chapter puts no known-set condition on a countdown switch
        if armed and self.next_confirmed and not self.forced_params:
            self.set_known = True
            return self._switch(self.next, self.next_marks, SOURCE_COUNTDOWN, False, True, True)
        if self.pending_commit is not None:
            return self._apply_commit(True)
        if self.queued is not None and not self.forced_params:
            new_set, marks = self.queued
            mismatch = self.set_known
            self.set_known = True
            return self._switch(new_set, marks, SOURCE_COUNTDOWN, mismatch, True, False)
        return None

    def commit(self, force):
        """i_commit with the committed force set (frame_en, frame_symbol, params_en,
        params as (partial, layers), partial_rx)."""
        was_tracked = self.tracked()
        self.force_set = dict(force)
        if force["frame_en"]:
            self.frame_force = force["frame_symbol"]
        self.pending_commit = dict(force)
        result = None
        if not self.frame_valid():
            result = self._apply_commit(False)
        if was_tracked and not self.tracked():
            self.restart_readings()
        return result

    # one symbol

    def symbol(self, items, symbol, seq, impulse):
        impulse = bool(impulse)
        bit, erased, ac, segment_bits = self._detect(items, seq, impulse)
        hits = self._heads(segment_bits)
        load = self._sync(bit, erased, symbol, hits)
        if load is not None:
            self.frame_load = (seq, 16)
        tracked = self.tracked()
        index = self.index
        if index == 0:
            self.complete = tracked
        elif not tracked:
            self.complete = False
        if index == 0 or self.entered:
            self.erased_fields = set()
        # the fields follow the sync word and segment type, so the frame of the first
        # match is read
        if index == 16 or self.entered:
            self.readable = tracked
        elif not tracked:
            self.readable = False
        if tracked:
            self.bits[index] = 0 if (index == 0 or erased) else bit
            if erased:
                for name, (first, last) in ERASURE_FIELDS.items():
                    if first <= index <= last:
                        self.erased_fields.add(name)
        raw = None
        switch = None
        if tracked and self.readable and index == 121:
            self._parse()
        if self.frame_valid() and self.complete:
            if index == FRAME_SYMBOLS - 1:
                raw = sum(b << i for i, b in enumerate(self.bits))
                self.raw = raw
                self.raw_count += 1
        if self.frame_valid() and index == FRAME_SYMBOLS - 1:
            switch = self._boundary()
        return dict(bit=bit, erased=erased, ac=ac, ac_symbol=symbol, raw=raw, switch=switch,
                    load=load)

    def info(self):
        return dict(current=self.in_use, next=self.next, countdown=self.prediction,
                    epoch=self.epoch, alarm=self.alarm, system=self.system)


def pilot_index_rule(state, frame_valid, seq):
    """Symbol index that zk_pilot gives the items (rules 1 to 3)."""
    if state["force"] is not None:
        index = state["force"]
    elif state["load"] is not None and frame_valid:
        x, y = state["load"]
        index = (y + ((seq - x) % 256)) % FRAME_SYMBOLS
    else:
        index = (state["index"] + 1) % FRAME_SYMBOLS
    state.update(force=None, load=None, index=index)
    return index


def replay_bench(folder):
    """Run the items file of a zk_tmcc bench folder through the model.

    Returns the state rows that the testbench checks after every symbol, the
    AC captures by symbol position, and any lines that could not be run."""
    import pathlib
    folder = pathlib.Path(folder)
    tuning = folder.joinpath("tuning.txt").read_text().split()
    tolerance, hysteresis = int(tuning[0]), int(tuning[1])
    if tuning[2:] == ["small"]:
        model = Tmcc(tolerance=tolerance, hysteresis=hysteresis, ram_words=SMALL_RAM_WORDS,
                     ac_bits=SMALL_AC_BITS, choice_segments=SMALL_CHOICE_SEGMENTS)
    else:
        model = Tmcc(tolerance=tolerance, hysteresis=hysteresis)
    pilot = dict(force=None, load=None, index=0)
    seq = 0
    items = []
    impulse = 0
    rows = []
    captures = {}
    problems = []
    in_reset = True
    symbol = 0
    for line in folder.joinpath("items.txt").read_text().split("\n"):
        fields = line.split()
        if not fields:
            continue
        kind = fields[0]
        if kind == "T":
            err, _ = model.codes.access(True, int(fields[1]), int(fields[2]), not in_reset)
            if err:
                problems.append(f"table write {fields[1]} refused")
        elif kind == "G":
            in_reset = False
        elif kind == "S":
            impulse = int(fields[1])
            symbol = pilot_index_rule(pilot, model.frame_valid(), seq)
            items = []
        elif kind == "I":
            items.append(tuple(int(v) for v in fields[1:7]))
        elif kind in ("D", "R"):
            # i_rst_n also resets zk_regs, so no committed force survives it,
            # while the code table is a RAM and keeps its contents
            if kind == "R":
                model.force_set = dict(frame_en=0, frame_symbol=0, params_en=0,
                                       params=EMPTY_SET, partial_rx=0)
            model.dp_reset()
            items = []
            seq = 0
            pilot.update(force=None, load=None, index=0)
            symbol = 0
        elif kind == "L":
            model.set_gi_lock(int(fields[1]))
        elif kind == "U":
            model.tolerance = int(fields[1])
            model.hysteresis = int(fields[2]) or 1
        elif kind == "C":
            result = model.symbol(items, symbol, seq, impulse)
            if model.frame_force is not None:
                pilot["force"] = model.frame_force
                model.frame_force = None
            if model.frame_load is not None:
                pilot["load"] = model.frame_load
                model.frame_load = None
            seq = (seq + 1) % 256
            if result["ac"] is not None:
                captures[len(rows)] = result["ac"]
            info = model.info()
            counts = model.counts
            rows.append([int(model.state == LOCK), int(model.frame_valid()), model.epoch,
                         f"{pack(model.published[0]):x}", f"{pack(model.published[1]):x}",
                         model.source[0] | (model.source[1] << 1), f"{pack(info['current']):x}",
                         f"{pack(info['next']):x}", info["countdown"], counts["switch"],
                         counts["mismatch"], counts["code"], *counts["restart"],
                         *counts["flush"], model.raw_count, f"{model.raw:x}"])
        elif kind == "K":
            frame_en, frame_symbol, params_en = (int(v) for v in fields[1:4])
            force = dict(frame_en=frame_en, frame_symbol=frame_symbol, params_en=params_en,
                         params=unpack(int(fields[4], 16)), partial_rx=int(fields[5]))
            model.commit(force)
            if model.frame_force is not None:
                pilot["force"] = model.frame_force
                model.frame_force = None
        elif kind == "X":
            break
        else:
            problems.append(f"items file: unknown line {line}")
    return rows, captures, problems


def check_bench(folder):
    """Recompute a zk_tmcc bench folder written by its gen.py; return the differences."""
    import pathlib
    folder = pathlib.Path(folder)
    rows, captures, differences = replay_bench(folder)
    expected_ac = {}
    expected_state = {}
    for line in folder.joinpath("expect.txt").read_text().split("\n"):
        fields = line.split()
        if fields and fields[0] == "A":
            expected_ac[int(fields[1])] = (int(fields[2]), int(fields[3], 16))
        elif fields and fields[0] == "E":
            expected_state[int(fields[1])] = fields[2:]
    ac_compared = 0
    for position, mine in enumerate(rows):
        mine_ac = captures.get(position)
        seen_ac = expected_ac.get(position)
        if mine_ac != seen_ac:
            differences.append(f"symbol {position}: AC file {seen_ac}, model {mine_ac}")
        elif mine_ac is not None:
            ac_compared += 1
        seen = expected_state.get(position)
        if seen is None or [str(v) for v in mine] != seen:
            differences.append(f"symbol {position}: file {seen}, model {mine}")
    if len(rows) != len(expected_state):
        differences.append(f"{len(rows)} symbols run, {len(expected_state)} expected")
    return differences, dict(symbols=len(rows), ac=ac_compared)
