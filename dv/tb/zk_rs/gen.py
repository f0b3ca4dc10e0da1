#!/usr/bin/env python3
"""Stimulus and expected packets for the zk_rs testbench.

The transmit side builds MPEG-2 packets, RS(204,188)-encodes them with reedsolo,
applies energy dispersal and byte interleaving, and injects byte errors. The
receive side follows doc/rs.rst: sync lock, frame rule, descrambling and
decoding by reedsolo, and lists every packet zk_rs must deliver.
"""

import argparse
import pathlib
import random

import reedsolo

SYNC = 0x47
N = 204
K = 188
BRANCHES = 12
UNIT = 17
DELAY = UNIT * BRANCHES * (BRANCHES - 1)  # 2,244 bytes through both interleavers
FILL = BRANCHES - 1
LOCK_IN = 3
LOCK_OUT = 4
SEED = 0b100101010000000
WRAP_POS = 195  # a parity byte, so bytes 1 to 187 of the codeword are stored

RSC = reedsolo.RSCodec(16, nsize=255, fcr=0, prim=0x11D, generator=2)

TESTS = {
    # name: layers, packets per layer, extra options
    "single": dict(layers=1, packets=90),
    "three": dict(layers=3, packets=70),
    "errors": dict(layers=2, packets=90, heavy=True),
    "miscorrect": dict(layers=1, packets=70, miscorrect=True),
    "lock": dict(layers=2, packets=70, sync_noise=True),
    "lock_loss": dict(layers=2, packets=120, lock_loss=True),
    "restart": dict(layers=3, packets=90, restart=True),
    # the restart meets a 0x47 of the old stream taken into the input register in its cycle
    "restart_held": dict(layers=3, packets=90, restart=True, held=True),
    # the restart comes in the parity bytes of a codeword in the second half of the ring, whose
    # stored bytes run to the ring's end, so the freed places wrap back past it
    "restart_wrap": dict(layers=3, packets=90, restart=True, wrap=True),
    "fill": dict(layers=2, packets=80, fill_edge=True),
    # decoding starts on a frame boundary: packets 11 onwards of the first frame leave
    "first_frame": dict(layers=2, packets=80, first_frame=True),
    # the same with the frame-start byte garbled, as after a 64QAM bit-interleave fill
    "first_frame_erased": dict(layers=2, packets=80, first_frame=True, erased=True),
    # the frame-start byte and the next two sync bytes garbled, as after a start on channel
    # estimates that are not yet complete
    "first_frame_syncs": dict(layers=2, packets=80, first_frame=True, erased=True,
                              erased_syncs=3),
    # layer 0 switches: its stream ends at a frame end, the switch pulse comes 500 bytes before,
    # and a new stream starts on a frame-start byte received as 0x00
    "switch": dict(layers=2, packets=80, switch=True),
    "table": dict(layers=2, packets=60, table=True),
    "dp_reset": dict(layers=3, packets=110, dp_reset=True),
    "reset": dict(layers=2, packets=110, dp_reset=True, full_reset=True),
    # a byte in the first clock after the reset, the seed reloaded after that byte
    "reset_byte_first": dict(layers=3, packets=110, dp_reset=True, full_reset=True,
                             seed_after_byte=True),
    "throughput": dict(layers=1, packets=120, clean=True),
    "throughput3": dict(layers=3, packets=70, clean=True),
    "backpressure": dict(layers=3, packets=60),
    "discard": dict(layers=3, packets=70),
    # one layer, for the small build
    "single_errors": dict(layers=1, packets=90, heavy=True),
    "single_lock": dict(layers=1, packets=70, sync_noise=True),
    "single_dp_reset": dict(layers=1, packets=110, dp_reset=True),
    "single_reset": dict(layers=1, packets=110, dp_reset=True, full_reset=True),
    "single_first_frame": dict(layers=1, packets=80, first_frame=True),
}


def prbs_bytes(count):
    state = SEED
    out = []
    for _ in range(count):
        value = 0
        for _ in range(8):
            bit = (state ^ (state >> 1)) & 1
            state = (bit << 14) | (state >> 1)
            value = (value << 1) | bit
        out.append(value)
    return out


PRBS_FRAME = None


def prbs_stream(count):
    global PRBS_FRAME
    if PRBS_FRAME is None or len(PRBS_FRAME) < count:
        PRBS_FRAME = prbs_bytes(count)
    return PRBS_FRAME[:count]


def codeword_of(rng):
    payload = bytes([SYNC] + [rng.randrange(256) for _ in range(K - 1)])
    return bytearray(RSC.encode(payload))


def weight17_codeword():
    # the generator polynomial itself is a codeword of weight 17
    gen = reedsolo.rs_generator_poly(16, fcr=0, generator=2)
    word = bytearray(N)
    word[N - 17:] = bytes(gen)
    assert sum(1 for b in word if b) == 17
    return word


class Layer:
    """Transmit side of one layer."""

    def __init__(self, rng, index, opts):
        self.index = index
        self.packets = opts["packets"]
        self.frame_len = rng.randrange(12, 31)
        self.frame_offset = rng.randrange(0, self.frame_len)
        if opts.get("fill_edge"):
            # the stream starts on a sync byte and the first frame starts 10 (layer 0) or
            # 11 (layer 1) codewords later, one short of a full delay line and just full
            self.frame_offset = FILL - 1 + index
        if opts.get("first_frame"):
            self.frame_offset = 0
        self.epoch_base = rng.randrange(16)
        self.frame_base = rng.randrange(4)
        self.codewords = []
        self.miscorrected = 0
        frame_first = []
        for n in range(self.packets):
            cw = codeword_of(rng)
            self.codewords.append(cw)
            frame_first.append((n - self.frame_offset) % self.frame_len == 0)
        self.frame_first = frame_first
        # energy dispersal over bytes 1 to 203, restarted with each frame's first packet
        scrambled = []
        prbs = None
        index_in_frame = None
        for n, cw in enumerate(self.codewords):
            if frame_first[n]:
                prbs = prbs_stream((N - 1) * self.frame_len)
                index_in_frame = 0
            out = bytearray(cw)
            for k in range(1, N):
                if prbs is not None:
                    out[k] ^= prbs[index_in_frame + k - 1]
            if index_in_frame is not None:
                index_in_frame += N - 1
            scrambled.append(out)
        # packets before the first frame start carry unknown scrambling
        self.scrambled = scrambled
        self.received = []
        for n, cw in enumerate(scrambled):
            rx = bytearray(cw)
            count = 0 if opts.get("lock_loss") and index == 0 and 40 <= n <= 80 else \
                self.error_count(rng, n, opts)
            positions = rng.sample(range(1, N) if n < 24 or opts.get("clean") else range(N), count)
            for p in positions:
                rx[p] ^= rng.randrange(1, 256)
            if opts.get("miscorrect") and n % 9 == 5:
                # nine of the 17 places of a weight-17 codeword: eight away from another codeword
                diff = weight17_codeword()
                places = [p for p in range(N) if diff[p]]
                rx = bytearray(cw)
                for p in places[8:]:
                    rx[p] ^= diff[p]
            if opts.get("miscorrect") and n % 9 == 7:
                # syndromes 0 to 14 zero and 15 not, a locator of length 16 whose truncated
                # form has no root in the codeword
                rx = bytearray(cw)
                pattern = reedsolo.rs_generator_poly(15, fcr=0, generator=2)
                for offset, value in enumerate(pattern):
                    rx[N - len(pattern) + offset] ^= reedsolo.gf_mul(value, 3)
            if opts.get("sync_noise") and n > 30 and (n % 7 == 3 or 50 <= n <= 54):
                # one bit off in a sync byte while locked, five times in a row once
                rx[0] ^= 1 << rng.randrange(8)
            if opts.get("erased") and n < opts.get("erased_syncs", 1):
                rx[0] = 0x00
            if opts.get("lock_loss") and index == 0 and (45 <= n <= 48 or 75 <= n <= 77):
                # four bad sync bytes in a row lose the lock, three do not
                rx[0] ^= 0x03
            self.received.append(rx)
        # channel byte q carries stream byte q - 204 j with j = (q - 1) mod 12
        self.stream = b"".join(bytes(cw) for cw in self.received)
        self.start = DELAY if opts.get("fill_edge") or opts.get("first_frame") else \
            rng.randrange(0, 3 * N)
        self.end = len(self.stream) + DELAY - rng.randrange(0, N)
        self.channel = []
        for q in range(self.start, self.end):
            j = (q - 1) % BRANCHES
            source = q - UNIT * BRANCHES * j
            byte = self.stream[source] if 0 <= source < len(self.stream) else rng.randrange(256)
            # the frame tag sits on the sync byte of the frame's first packet, which the
            # transmitter's delay adjustment brings to the frame boundary
            frame_start = source >= 0 and source % N == 0 and source // N < self.packets and \
                frame_first[source // N]
            self.channel.append((byte, frame_start))
        # epochs and frame numbers count frames, carried from each frame start on
        epoch = self.epoch_base
        number = self.frame_base
        tagged = []
        frame_count = 0
        for byte, frame_start in self.channel:
            if frame_start:
                frame_count += 1
                epoch = (self.epoch_base + frame_count) % 16
                number = (self.frame_base + frame_count) % 4
            tagged.append((byte, frame_start, epoch, number))
        self.channel = tagged

    @staticmethod
    def error_count(rng, n, opts):
        if opts.get("clean"):
            return 0
        if opts.get("heavy"):
            return rng.choice([0, 1, 7, 8, 8, 9, 10, 16, 30])
        return rng.choice([0, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 12])


class Receiver:
    """Receive side of one layer, as doc/rs.rst specifies it."""

    def __init__(self, layer):
        self.layer = layer
        self.expected = []
        self.reset()

    def reset(self):
        self.lock = "hunt"
        self.pos = 0
        self.good = 0
        self.miss = 0
        self.fill = 0
        self.epoch = 0
        self.number = 0
        self.running = False
        self.noted = False
        self.index = 0
        self.cw_run = False
        self.cw_advance = False
        self.cw_seed = False
        self.cw_meta = None
        self.cw_number = None

    def active(self):
        return self.lock != "hunt"

    def byte(self, q, data, frame_start, epoch, number):
        self.bytes_seen = getattr(self, "bytes_seen", 0) + 1
        lock = self.lock
        candidate = lock == "hunt" and (data == SYNC or frame_start)
        at_sync = candidate or (lock != "hunt" and self.pos == 0)
        nxt = lock
        if lock == "hunt":
            if candidate and frame_start:
                nxt = "held"
                self.miss = 0
            elif candidate:
                nxt = "verify"
                self.good = 1
        elif lock == "verify":
            if self.pos == 0:
                if data != SYNC:
                    nxt = "hunt"
                elif self.good == LOCK_IN - 1:
                    nxt = "held"
                    self.miss = 0
                else:
                    self.good += 1
        else:
            if self.pos == 0:
                if bin(data ^ SYNC).count("1") <= 1:
                    self.miss = 0
                elif self.miss == LOCK_OUT - 1:
                    nxt = "hunt"
                    self.lock_losses = getattr(self, "lock_losses", 0) + 1
                else:
                    self.miss += 1
        enters = nxt != "hunt"
        frame_first = False
        skip = 0
        if not enters:
            self.running = False
            self.noted = False
            self.cw_run = False
            self.cw_advance = False
            self.cw_seed = False
        elif at_sync:
            self.fill = 0 if candidate else min(self.fill + 1, FILL)
            # a frame start is noted from the first byte of the lock on, and the layer runs
            # from the first sync position with a full delay line after it
            if frame_start:
                self.noted = True
                self.index = 0
                self.epoch = epoch
                self.number = number
            elif self.noted:
                self.index += 1
            frame_first = self.noted and self.fill == FILL and (frame_start or not self.running)
            if frame_first:
                self.running = True
                skip = self.index
            self.cw_run = self.running
            self.cw_advance = not self.running and self.noted
            self.cw_seed = frame_start
            # codeword number in the frame, for the energy dispersal
            if self.cw_seed:
                self.cw_number = 0
            elif self.cw_number is not None and (self.cw_run or self.cw_advance):
                self.cw_number += 1
        self.lock = nxt
        if not enters:
            return
        pos = 0 if at_sync else self.pos
        if at_sync and self.cw_run:
            # the codeword that leaves the deinterleaver now
            assert q % N == DELAY % N, f"layer {self.layer.index}: lock at a false phase"
            self.cw_index = (q - DELAY) // N
            self.cw_meta = (frame_first, self.number, skip, self.epoch, self.cw_number)
            self.cw_q = q
        if self.cw_run and pos == N - 1:
            self.finish_codeword()
        self.pos = 1 if at_sync else (0 if pos == N - 1 else pos + 1)

    def finish_codeword(self):
        n = self.cw_index
        assert 0 <= n < self.layer.packets
        rx = bytearray(self.layer.received[n])
        frame_first, number, skip, epoch, cw_number = self.cw_meta
        prbs = prbs_stream((N - 1) * 64)
        assert cw_number is not None and cw_number < 64
        for k in range(1, N):
            rx[k] ^= prbs[(N - 1) * cw_number + k - 1]
        try:
            decoded = bytearray(RSC.decode(bytes(rx))[1])
            error = False
        except reedsolo.ReedSolomonError:
            decoded = bytearray(rx)
            error = True
        corrected = not error and decoded != rx
        out = bytearray(decoded[:K])
        out[0] = SYNC
        if error:
            out[1] |= 0x80
        elif bytes(out) != bytes(self.layer.codewords[n][:K]):
            self.layer.miscorrected += 1
        symbols = sum(a != b for a, b in zip(self.layer.received[n], self.layer.scrambled[n]))
        self.expected.append((self.layer.index, int(frame_first), number, skip, epoch, int(error),
                              int(corrected), bytes(out), n, symbols))


def build(name, seed):
    opts = TESTS[name]
    rng = random.Random(seed)
    # a draw whose lock lands on a false phase or that misses its purpose is drawn again
    for _ in range(20):
        try:
            return attempt(name, opts, rng)
        except AssertionError as exc:
            print(f"redraw: {exc}")
    raise SystemExit(f"{name}: no usable draw in 20 tries")


def attempt(name, opts, rng):
    layers = [Layer(rng, index, opts) for index in range(opts["layers"])]
    receivers = [Receiver(layer) for layer in layers]
    following = None
    switch_at = None
    if opts.get("switch"):
        # layer 0's stream ends where its last whole frame ends, so that frame's last codeword
        # leaves the deinterleaver with the stream's last byte
        old = layers[0]
        ends = [n for n in range(40, old.packets) if old.frame_first[n]]
        assert ends, "no frame start to end the stream on"
        old.last_packet = ends[-1] - 1
        old.channel = old.channel[:N * ends[-1] + DELAY - old.start]
        switch_at = len(old.channel) - 500
        following = Layer(rng, 0, dict(opts, first_frame=True, erased=True))
    segments = [[]]
    # T quiesce expected_err value, Q expected_value, R layer, H layer (restart with a held
    # 0x47), D datapath reset, X reset,
    # B data layer frame_start epoch frame
    lines = ["T 0 0 %x" % SEED, "Q %x" % SEED]
    cursor = [0] * len(layers)
    total = sum(len(layer.channel) for layer in layers)
    sent = 0
    restart_at = {rng.randrange(len(layers)): total // 2} if opts.get("restart") else {}
    held_at = None
    if opts.get("held"):
        # 40 bytes before a frame start, which a lock begun on the held byte would miss
        target = next(iter(restart_at))
        channel = layers[target].channel
        starts = [k for k, entry in enumerate(channel) if entry[1] and k >= len(channel) // 2]
        assert starts, "no frame start after the middle of the stream"
        held_at = (target, starts[0] - 40)
        restart_at = {}
    wrap_target = None
    if opts.get("wrap"):
        wrap_target = next(iter(restart_at))
        restart_at = {}
    dp_reset_at = total // 2 if opts.get("dp_reset") else None
    seed_pending = False
    table_at = {total // 3, (2 * total) // 3} if opts.get("table") else set()
    clean = opts.get("clean")
    burst_max = 200 if clean else 120
    while sent < total:
        choices = [i for i in range(len(layers)) if cursor[i] < len(layers[i].channel)]
        index = rng.choice(choices)
        burst = rng.randrange(1, burst_max)
        layer = layers[index]
        for _ in range(burst):
            if cursor[index] >= len(layer.channel):
                break
            for target, at in list(restart_at.items()):
                if sent == at:
                    lines.append(f"R {target}")
                    receivers[target].reset()
                    del restart_at[target]
            if wrap_target is not None and sent >= total // 2:
                # an odd number of codewords stored so far puts this one at places 187 to 373
                receiver = receivers[wrap_target]
                if receiver.cw_run and receiver.pos == WRAP_POS and len(receiver.expected) % 2:
                    lines.append(f"R {wrap_target}")
                    receiver.reset()
                    wrap_target = None
            if held_at == (index, cursor[index]):
                lines.append(f"H {index}")
                receivers[index].reset()
                held_at = None
            if dp_reset_at is not None and sent == dp_reset_at:
                if opts.get("seed_after_byte"):
                    lines.append("X")
                    seed_pending = True
                elif opts.get("full_reset"):
                    # the seed is lost with the reset and loaded again
                    lines += ["X", "T 0 0 %x" % SEED, "Q %x" % SEED]
                else:
                    lines.append("D")
                for receiver in receivers:
                    receiver.expected_segment = len(segments) - 1
                    receiver.reset()
                segments.append([])
                dp_reset_at = None
            if sent in table_at:
                running = any(receiver.active() for receiver in receivers)
                lines.append("T %d %d %x" % (1, int(running), rng.randrange(1 << 15)))
                lines.append("Q %x" % SEED)
            if index == 0 and cursor[0] == switch_at:
                lines.append("W 0")
                switch_at = None
            byte, frame_start, epoch, number = layer.channel[cursor[index]]
            q = layer.start + cursor[index]
            before = len(receivers[index].expected)
            receivers[index].byte(q, byte, frame_start, epoch, number)
            for packet in receivers[index].expected[before:]:
                segments[-1].append(packet)
            lines.append("B %02x %d %d %x %d" % (byte, index, int(frame_start), epoch, number))
            if seed_pending:
                lines += ["T 0 0 %x" % SEED, "Q %x" % SEED]
                seed_pending = False
            cursor[index] += 1
            sent += 1
            if index == 0 and following is not None and cursor[0] == len(layer.channel):
                # every codeword of the ended stream has left, the next stream starts afresh
                assert receivers[0].cw_index == layer.last_packet, "ended frame not complete"
                layers[0] = following
                receivers[0] = Receiver(following)
                cursor[0] = 0
                total += len(following.channel)
                following = None
                break
    assert wrap_target is None, "no restart in the parity of a codeword at the ring's end"
    if opts.get("lock_loss"):
        losses = getattr(receivers[0], "lock_losses", 0)
        assert losses == 1, f"layer 0 lost its lock {losses} times"
        assert not getattr(receivers[1], "lock_losses", 0), "layer 1 lost its lock"
    if opts.get("fill_edge"):
        # layer 0 enters its first frame at codeword 1, layer 1 at codeword 0
        first = [min(segments[-1], key=lambda p: p[8] if p[0] == index else 1 << 30)
                 for index in range(2)]
        assert [p[8] for p in first] == [FILL, FILL], first
        assert [(p[1], p[3]) for p in first] == [(1, 1), (1, 0)], first
    if opts.get("first_frame"):
        first = [min(segments[-1], key=lambda p: p[8] if p[0] == index else 1 << 30)
                 for index in range(len(layers))]
        assert [(p[8], p[1], p[3]) for p in first] == [(FILL, 1, FILL)] * len(layers), first
    if opts.get("switch"):
        assert following is None, "the ended stream did not finish"
        first = receivers[0].expected[0]
        assert (first[8], first[1], first[3]) == (FILL, 1, FILL), first
    if opts.get("miscorrect"):
        assert sum(layer.miscorrected for layer in layers) >= 3, "too few miscorrected packets"
    if not opts.get("dp_reset"):
        for index in range(len(layers)):
            count = sum(1 for p in segments[-1] if p[0] == index)
            assert count >= 20, f"layer {index}: only {count} packets"
    return lines, segments, opts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=None)
    args = parser.parse_args()
    name = args.test
    seed = args.seed if args.seed is not None else sum(map(ord, name)) * 7919
    lines, segments, opts = build(name, seed)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "input.txt").write_text("\n".join(lines) + "\n")
    expected = []
    errors = 0
    for number, seg in enumerate(segments):
        expected.append(f"S {number} {len(seg)}")
        for layer, frame_first, number, skip, epoch, error, corrected, data, _, symbols in seg:
            errors += error
            expected.append("P %d %d %d %d %x %d %d %d %s" % (layer, frame_first, number, skip, epoch,
                                                              error, corrected, symbols, data.hex()))
    (out / "expected.txt").write_text("\n".join(expected) + "\n")
    packets = sum(len(seg) for seg in segments)
    print(f"{name}: {len(lines)} input lines, {packets} packets ({errors} uncorrectable) "
          f"in {len(segments)} segment(s)")
    if not opts.get("clean") and errors == 0:
        raise SystemExit("no uncorrectable packet drawn")


if __name__ == "__main__":
    main()
