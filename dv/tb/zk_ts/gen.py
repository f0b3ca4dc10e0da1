#!/usr/bin/env python3
"""Slot-level model of the zk_ts multiplex output for the zk_ts bench.

Writes the test's configuration, both slot-map banks, the input packet
schedule and the expected output, one line per slot, from the rules of
doc/ts.rst. The bench drives one sample strobe per clock in the large build
and one per eight clocks in the small build, so a slot lasts 408 clocks in
both. Tests named small_* are for the small build.
"""

import argparse
import pathlib
import random

SLOT_CLOCKS = 408
# per build: samples per slot, mode-1 FFT size, clocks per strobe
BUILDS = {"large": (408, 2048, 1), "small": (51, 256, 8)}
BASE_SLOTS = {0: 1280, 1: 1152, 2: 1088, 3: 1056}  # by GI code
GI_DIV = {0: 4, 1: 8, 2: 16, 3: 32}
NULL = 3
MAX_STREAM = 400  # clocks to stream one packet into the unit, with margin
FRAME_BASE = 3  # frame number of boundary 0, so the 2-bit number wraps early in every test

# packets per mode-1 frame for one segment
PER_SEGMENT = {"qpsk12": 12, "16qam34": 36, "64qam78": 63}

# per layer: (packets per frame, lead of each packet ahead of its slot in symbols,
# or None for the full output delay); layers1 gives other counts for the map in bank 1
TESTS = {
    "one_layer": dict(layers={0: (13 * 63, None)}, delay=2, frames=3, tready=70),
    "two_layers": dict(layers={0: (12, 1), 1: (12 * 63, None)}, delay=3, frames=3, tready=60),
    "three_layers": dict(layers={0: (12, 1), 1: (7 * 36, None), 2: (5 * 63, None)},
                         delay=3, frames=3, tready=50),
    "errors_flagged": dict(layers={0: (36, 1), 1: (12 * 36, None)}, delay=2, frames=2,
                           tready=80, error_rate=0.3),
    # 40 slots is 2 ms at the nominal slot rate
    "stall_2ms": dict(layers={0: (13 * 63, None)}, delay=2, frames=3, tready=90,
                      stalls=[(1, 500, 40)]),
    "stall_2ms_mixed": dict(layers={0: (12, 1), 1: (12 * 63, None)}, delay=33, frames=3,
                            tready=90, stalls=[(1, 500, 40)]),
    # past the 236 slots that fill the pool at the highest TS rate
    "stall_long": dict(layers={0: (13 * 63, None)}, delay=2, frames=4, tready=90,
                       stalls=[(1, 100, 330)], loose={1}, count_drops=True),
    # B holds more than two private queues would while A streams beside it, no loss
    "pool_shared": dict(layers={0: (63, 1), 1: (12 * 63, None)}, delay=12, frames=3, tready=90,
                        stalls=[(1, 100, 165)], peak={1: 128}),
    # the pool fills after about 190 slots, so both layers drop until the sink resumes
    "pool_full": dict(layers={0: (63, 1), 1: (12 * 63, None)}, delay=12, frames=4, tready=90,
                      stalls=[(1, 100, 300)], loose={1}, count_drops=True, drop_layers={0, 1}),
    "late_packet": dict(layers={0: (12, 1), 1: (6 * 63, None)}, delay=3, frames=3, tready=80,
                        late=[(0, 1, 4, 30)]),
    "bank_switch": dict(layers={0: (12, 1), 1: (12 * 63, None)}, delay=3, frames=4,
                        tready=80, epochs=[0, 0, 1, 1], sources={1: 0},
                        ready={1: 0}, load_bank1=("running", 0)),
    "bank_unrelated": dict(layers={0: (12, 1), 1: (12 * 63, None)}, delay=3, frames=5,
                           tready=80, epochs=[0, 1, 1, 2, 2], sources={1: 1, 2: 0},
                           ready={1: 0}, load_bank1=("start", 0)),
    "bank_not_ready": dict(layers={0: (12, 1), 1: (12 * 63, None)}, delay=3, frames=4,
                           tready=80, epochs=[0, 0, 1, 1], sources={1: 0}, ready={},
                           load_bank1=("start", 0)),
    # the switched bank stays in use across a DP reset
    "bank_dp_reset": dict(layers={0: (12, 1), 1: (12 * 63, None)}, delay=3, frames=6,
                          tready=80, epochs=[0, 0, 1, 1, 1, 1], sources={1: 0}, ready={1: 0},
                          load_bank1=("running", 0), reset=("dp", 3, 300)),
    "dp_reset": dict(layers={0: (13 * 63, None)}, delay=2, frames=5, tready=80,
                     reset=("dp", 1, 300)),
    # frame 2 starts five slots early, so the last slots of frame 1 fall due at once
    # layer A delivers nothing of frame 0, so its frame-1 packets arrive during output frame 0
    "first_frame_missing": dict(layers={0: (12, 30), 1: (12 * 63, None)}, delay=40, frames=3,
                                tready=80, missing=[(0, 0)]),
    "frame_early": dict(layers={0: (12, 1), 1: (12 * 63, None)}, delay=3, frames=3, tready=80,
                        early={2: 5}),
    # the frame-start packet of layer A misses its slot, and the frame follows one slot late
    "late_frame_start": dict(layers={0: (12, 1), 1: (6 * 63, None)}, delay=3, frames=3,
                             tready=80, late=[(0, 1, 0, 30)]),
    # frame 0 of layer A entered after its first 11 packets, as when decoding starts
    "part_frame": dict(layers={0: (24, 1), 1: (12 * 63, None)}, delay=3, frames=3, tready=80,
                       partial=[(0, 0, 11)]),
    # the first frame-start packet (packet 11, skip count 11) arrives after output frame 0 has
    # started, and the epoch changes at frame 1
    "first_epoch_late": dict(layers={0: (12, 1)}, delay=3, frames=3, tready=80,
                             partial=[(0, 0, 11)], epochs=[0, 1, 1], sources={1: 0},
                             ready={1: 0}, load_bank1=("start", 0)),
    "first_epoch_late_not_ready": dict(layers={0: (12, 1)}, delay=3, frames=3, tready=80,
                                       partial=[(0, 0, 11)], epochs=[0, 1, 1], sources={1: 0},
                                       ready={}, load_bank1=("start", 0)),
    # the same after a DP reset, with the restart at frame 3 and the change at frame 4
    "first_epoch_late_dp_reset": dict(layers={0: (12, 1)}, delay=3, frames=5, tready=80,
                                      partial=[(0, 3, 11)], epochs=[0, 0, 0, 0, 1],
                                      sources={1: 0}, ready={1: 0}, load_bank1=("start", 0),
                                      reset=("dp", 1, 300)),
    # a countdown switch restarts layer A, which goes from 12 to 24 packets a frame in bank 1,
    # and its new stream, delivered from packet 11, starts after output frame 2 has started
    "restart_switch": dict(layers={0: (12, 1)}, layers1={0: 24}, delay=3, frames=4, tready=80,
                           partial=[(0, 2, 11)], epochs=[0, 0, 1, 1], sources={1: 0},
                           ready={1: 0}, load_bank1=("start", 0)),
    # the same for a register commit that restarts both layers, B's packet 11 also after the
    # output frame has started
    "restart_switch_commit": dict(layers={0: (12, 1), 1: (12 * 12, 1)},
                                  layers1={0: 24, 1: 12 * 24}, delay=3, frames=4, tready=80,
                                  partial=[(0, 2, 11), (1, 2, 11)], epochs=[0, 0, 1, 1],
                                  sources={1: 1}, ready={1: 1}, load_bank1=("running", 0)),
    # no enable while idle before the run, then two layers
    "idle_enables": dict(layers={0: (12, 1), 1: (12 * 63, None)}, delay=3, frames=2, tready=80),
    "small_one_layer": dict(layers={0: (63, None)}, delay=3, frames=3, tready=50),
    "small_stall_2ms": dict(layers={0: (63, None)}, delay=3, frames=3, tready=90,
                            stalls=[(1, 500, 40)]),
    "small_stall_long": dict(layers={0: (63, None)}, delay=3, frames=4, tready=90,
                             stalls=[(1, 100, 300)], loose={1}, count_drops=True),
    "small_dp_reset": dict(layers={0: (63, None)}, delay=3, frames=5, tready=80,
                           reset=("dp", 1, 301)),
    "small_bank_unrelated": dict(layers={0: (36, None)}, delay=3, frames=5, tready=80,
                                 epochs=[0, 1, 1, 2, 2], sources={1: 1, 2: 0}, ready={1: 0},
                                 load_bank1=("running", 0)),
    "small_restart_switch": dict(layers={0: (36, None)}, layers1={0: 63}, delay=3, frames=4,
                                 tready=80, partial=[(0, 2, 11)], epochs=[0, 0, 1, 1],
                                 sources={1: 0}, ready={1: 0}, load_bank1=("start", 0)),
    "rst": dict(layers={0: (12, 1), 1: (12 * 63, None)}, delay=3, frames=5, tready=80,
                reset=("rst", 1, 200)),
    # each reset while a packet streams in, the last element the clocks after the slot falls due;
    # a lead of four symbols puts the packet's arrival 120 clocks after its own slot's due time,
    # so the output is still mid-packet when the sink is held 40 clocks before the DP reset
    "dp_reset_traffic": dict(layers={0: (13 * 63, None)}, delay=4, frames=5, tready=80,
                             reset=("dp", 1, 300, 180)),
    "rst_traffic": dict(layers={0: (12, 1), 1: (12 * 63, None)}, delay=4, frames=5, tready=80,
                        reset=("rst", 1, 201, 180)),
    # 1,280 slots per frame
    "gi_quarter": dict(layers={0: (12, 1), 1: (12 * 63, None)}, delay=3, frames=3, tready=80, gi=0),
    # output frames start with the received ones, so layer A's slots begin at slot 8 to leave
    # its one-symbol lead inside the frame
    "delay_zero": dict(layers={0: (12, 1)}, delay=0, frames=3, tready=80, offset={0: 8}),
    # the DP reset stalls layer A's packet 192, which is in place 0 again after the pool's
    # 192 places were each taken once
    "dp_reset_place0": dict(layers={0: (13 * 63, None)}, delay=2, frames=5, tready=80,
                            reset=("dp", 0, "packet", 192), kept_place=0),
}


def place(counts, slots, offsets):
    """Spread each layer's slots evenly over the frame, larger layers first."""
    entries = [NULL] * slots
    for layer in sorted(counts, key=lambda name: -counts[name]):
        count = counts[layer]
        for index in range(count):
            pos = (index * slots) // count + offsets.get(layer, 0)
            pos = min(pos, slots - 1)
            probe = pos
            while probe < slots and entries[probe] != NULL:
                probe += 1
            if probe == slots:
                probe = pos
                while entries[probe] != NULL:
                    probe -= 1
            entries[probe] = layer
    for layer, count in counts.items():
        assert entries.count(layer) == count
    return entries


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    cfg = TESTS[args.test]
    out = pathlib.Path(args.out)
    rng = random.Random(args.test)

    slot_samples, fft, period = BUILDS["small" if args.test.startswith("small_") else "large"]
    assert slot_samples * period == SLOT_CLOCKS
    mode, gi = 0, cfg.get("gi", 3)
    slots = BASE_SLOTS[gi] << mode
    symbol_samples = (fft << mode) * (GI_DIV[gi] + 1) // GI_DIV[gi]
    symbol = symbol_samples * period
    frame = slots * SLOT_CLOCKS
    assert frame == 204 * symbol
    delay = cfg["delay"]
    start = 4000
    frames = cfg["frames"]
    error_rate = cfg.get("error_rate", 0.05)

    early = cfg.get("early", {})

    def boundary(n):
        shift = sum(slots_early for first, slots_early in early.items() if first <= n)
        return start + n * frame - shift * SLOT_CLOCKS

    def due(n, slot):
        at = boundary(n) + delay * symbol + slot * SLOT_CLOCKS
        return min(at, boundary(n + 1) + delay * symbol)

    counts = {layer: spec[0] for layer, spec in cfg["layers"].items()}
    counts1 = cfg.get("layers1", counts)
    offset = cfg.get("offset", {})
    maps = [place(counts, slots, offset),
            place(counts1, slots, {layer: offset.get(layer, 0) + 1 + 2 * layer for layer in counts})]
    assert maps[0] != maps[1]

    # epochs, sources and bank marks
    epochs = cfg.get("epochs", [0] * frames)
    sources = cfg.get("sources", {})
    ready_marks = cfg.get("ready", {})

    reset = cfg.get("reset")
    reset_time = None
    restart_frame = None
    if reset:
        kind, reset_frame, reset_slot = reset[:3]
        if reset_slot == "packet":
            # the slot of one packet of the first layer, a count from the start of the run
            layer = min(counts)
            positions = [slot for slot, entry in enumerate(maps[0]) if entry == layer]
            assert not cfg.get("epochs") and reset[3] // len(positions) == reset_frame
            reset_slot = positions[reset[3] % len(positions)]
            reset = reset[:2] + (reset_slot,)
        reset_time = due(reset_frame, reset_slot) + (reset[3] if len(reset) > 3 else 100)
        restart_frame = reset_frame + 2

    def frame_live(n):
        if reset is None:
            return True
        return n <= reset[1] or n >= restart_frame

    # bank in use per frame from the switch rules
    bank_of = {}
    events = []
    active = 0
    ready = {0: None, 1: None}
    for bank, source in ready_marks.items():
        ready[bank] = source
    previous = None
    for n in range(frames + 1):
        if reset and n == restart_frame:
            previous = None
            if reset[0] == "rst":
                active = 0
                ready = {0: None, 1: None}
        if not frame_live(n):
            continue
        epoch = epochs[min(n, frames - 1)]
        if previous is not None and epoch != previous:
            source = sources[epoch]
            inactive = 1 - active
            if ready[inactive] == source:
                active = inactive
                ready[inactive] = None
                events.append((n, "switch", active))
            else:
                events.append((n, "error", 0))
        previous = epoch
        bank_of[n] = active

    # packet schedule
    packets = []
    for n in range(frames):
        if not frame_live(n):
            continue
        entries = maps[bank_of[n]]
        for layer, (count, lead_symbols) in cfg["layers"].items():
            lead = (delay if lead_symbols is None else lead_symbols) * symbol
            positions = [slot for slot, entry in enumerate(entries) if entry == layer]
            for index, slot in enumerate(positions):
                arrival = due(n, slot) - lead
                assert arrival >= boundary(n)
                packets.append(dict(time=arrival, layer=layer, frame=n, index=index,
                                    frame_start=int(index == 0), skip=0, epoch=epochs[n],
                                    error=int(rng.random() < error_rate)))
    for layer, n, index, late_slots in cfg.get("late", []):
        positions = [slot for slot, entry in enumerate(maps[bank_of[n]]) if entry == layer]
        for packet in packets:
            if (packet["layer"], packet["frame"], packet["index"]) == (layer, n, index):
                packet["time"] = due(n, positions[index]) + late_slots * SLOT_CLOCKS
    # frames a layer never delivered, as after decoding starts
    for layer, n in cfg.get("missing", []):
        packets = [p for p in packets if (p["layer"], p["frame"]) != (layer, n)]
    # a frame entered part way starts with a packet that carries its index as the skip
    for layer, n, first in cfg.get("partial", []):
        packets = [p for p in packets
                   if (p["layer"], p["frame"]) != (layer, n) or p["index"] >= first]
        for p in packets:
            if (p["layer"], p["frame"], p["index"]) == (layer, n, first):
                p["frame_start"], p["skip"] = 1, first
    if reset and len(reset) > 3:
        assert any(p["time"] + 20 <= reset_time <= p["time"] + 150 for p in packets), \
            "no packet streaming in at the reset"
    if reset:
        packets = [p for p in packets
                   if p["frame"] <= reset[1] and p["time"] < reset_time or p["frame"] >= restart_frame]
    packets.sort(key=lambda p: p["time"])
    for layer in counts:
        order = [(p["frame"], p["index"]) for p in packets if p["layer"] == layer]
        assert order == sorted(order), "per-layer order broken by the schedule"

    def packet_id(p):
        return (p["layer"] << 28) | (p["frame"] << 16) | p["index"]

    # expected output from the slot rules
    lines = []
    first_line = {}
    late_count = {layer: 0 for layer in counts}
    queues = {layer: [p for p in packets if p["layer"] == layer] for layer in counts}
    loose = cfg.get("loose", set())
    for n in range(frames + 1):
        if reset and n == restart_frame:
            lines.append("restart")
        if not frame_live(n):
            continue
        entries = maps[bank_of[n]]
        # the bench counts the restart line too
        first_line[n] = len(lines)
        layer_slots = {layer: 0 for layer in counts}
        check = 0 if n in loose else 1
        for slot, layer in enumerate(entries):
            now = due(n, slot)
            if layer == NULL:
                lines.append(f"3 ffffffff {check} 3 {now}")
                continue
            queue = queues[layer]
            arrived = []
            close = False
            for p in queue:
                if p["time"] + MAX_STREAM > now:
                    close = p["time"] <= now + 300
                    break
                arrived.append(p)
            sent = None
            while arrived and arrived[0]["frame"] < n:
                queue.remove(arrived.pop(0))
                late_count[layer] += 1
            if arrived and arrived[0]["frame"] == n and arrived[0]["skip"] <= layer_slots[layer]:
                sent = arrived[0]
            layer_slots[layer] += 1
            # a packet arriving near an empty slot's decision cannot be modelled
            assert not (sent is None and close), f"packet too close to slot {n}:{slot}"
            if sent is None:
                lines.append(f"7 ffffffff {check} {layer} {now}")
            else:
                queue.remove(sent)
                lines.append(f"{(sent['error'] << 2) | layer} {packet_id(sent):08x} {check} {layer} "
                             f"{now}")

    with open(out / "config.txt", "w") as fh:
        def put(name, value):
            fh.write(f"{name} {int(value)}\n")
        put("mode", mode)
        put("gi", gi)
        put("slots", slots)
        put("symbol", symbol_samples)
        put("strobe_period", period)
        put("slot_clocks", SLOT_CLOCKS)
        put("delay", delay)
        put("start", start)
        put("frame", frame)
        put("boundaries", frames + 1)
        put("tready", cfg["tready"])
        put("packets", len(packets))
        put("lines", sum(1 for line in lines if line != "restart"))
        for n, (first, slot, length) in enumerate(cfg.get("stalls", [])):
            put("stall_at", due(first, slot))
            put("stall_len", length * SLOT_CLOCKS)
        for layer in range(3):
            put(f"late{layer}", late_count.get(layer, 0))
        put("count_drops", cfg.get("count_drops", False))
        put("drop_layers", sum(1 << layer for layer in cfg.get("drop_layers", set())))
        for layer in range(3):
            put(f"peak{layer}", cfg.get("peak", {}).get(layer, 0))
        put("ready1", ready_marks.get(1, -1) if ready_marks else -1)
        load = cfg.get("load_bank1")
        put("load_bank1", -1 if load is None else (0 if load[0] == "start" else due(0, 100)))
        put("mark_at", due(0, 200))
        put("kept_place", cfg.get("kept_place", -1))
        for n, kind, bank in events:
            put("event_line", first_line[n])
            put("event_switch", kind == "switch")
            put("event_bank", bank)
        if reset:
            put("reset_kind", 1 if reset[0] == "dp" else 2)
            put("reset_at", reset_time)
            put("restart_at", boundary(restart_frame))
            put("reset_frame", reset[1])
        for n in range(frames + 1):
            if frame_live(n):
                put("boundary_at", boundary(n))
                put("boundary_epoch", epochs[min(n, frames - 1)])
                put("boundary_frame", (n + FRAME_BASE) % 4)
        for epoch, source in sources.items():
            put("source_epoch", epoch)
            put("source_value", source)
        fh.write("end 0\n")

    with open(out / "map.txt", "w") as fh:
        for bank in range(2):
            for entry in maps[bank]:
                fh.write(f"{entry}\n")

    with open(out / "packets.txt", "w") as fh:
        for p in packets:
            fh.write(f"{p['time']} {p['layer']} {p['frame_start']} {(p['frame'] + FRAME_BASE) % 4} "
                     f"{p['skip']} {p['error']} {p['epoch']} {packet_id(p):08x}\n")

    with open(out / "expected.txt", "w") as fh:
        for line in lines:
            fh.write(("9 ffffffff 0 3 0" if line == "restart" else line) + "\n")

    print(f"{args.test}: {len(packets)} packets, {len(lines)} slots, events {events}, "
          f"late {late_count}")


if __name__ == "__main__":
    main()
