"""Inputs and expected outputs of the hierarchical zk_demod tests."""

import json
import math
import pathlib
import subprocess
import sys
from fractions import Fraction

ROOT = pathlib.Path(__file__).resolve().parents[3]
MODEL = ROOT / "dv" / "model"
CASES = ROOT / "dv" / "tests" / "cases"
sys.path.insert(0, str(MODEL))

from zkmodel import params, transmitter  # noqa: E402

# leaving partial reception on a DQPSK center segment
LEAVE_DQPSK = dict(first=180, symbols=700, from_frame=1, frames=2, partial_until=2,
                   prefix_compared=[0])

# case, first symbol and symbols of the run, the first multiplex frame taken
# into the expected TS, the frames in it, and options:
#   packets          packets compared from the first frame taken, all if absent
#   erase_countdown  the countdown field of the frame before the switch reads
#                    1111 instead of 0000
#   partial_from     PARTIAL_RX is committed in OFDM frame partial_from, which
#                    carries multiplex frame partial_from - 1, so B and C are
#                    free in that multiplex frame and nulls from the next on
#   partial_until    the run starts in partial reception and PARTIAL_RX is
#                    cleared in OFDM frame partial_until, so B and C are nulls
#                    up to multiplex frame partial_until - 1, restart with the
#                    next and deliver it from their packet 11 (doc/rs.rst)
#   first_decoded    the multiplex frame that the acquisition switch starts
#                    decoding with, which every layer delivers from its
#                    packet 11 (doc/rs.rst), and a DQPSK layer of many
#                    segments correctly from its packet 12
#   partial_rx       partial reception from the first decoded frame on, so B
#                    and C are nulls in every frame taken
#   held_release     the forces are committed under DP_RESET and the release
#                    takes its first sample this many symbols into the run;
#                    held.txt gives that sample and the frame index of the
#                    first window zk_sync places from it
#   prefix_compared  layers compared from their packet 11 in the frame before
#                    the first whole one, which forced frame timing starts
#                    decoding with; in partial reception B and C are nulls there
#   offset           integer carrier offset of the signal, written to offset.txt
#                    for the bench's offset acquisition check
TESTS = {
    "hier_three_layers": dict(case="mode1_three_layers_partial_qpsk", first=180, symbols=470,
                              from_frame=1, frames=1),
    "hier_three_layers_full": dict(case="mode1_three_layers_full_qpsk", first=180, symbols=470,
                                   from_frame=1, frames=1),
    "hier_three_layers_mixed": dict(case="mode1_three_layers_mixed", first=180, symbols=470,
                                    from_frame=1, frames=1),
    "hier_ppm100": dict(case="mode1_ppm100", first=180, symbols=460, from_frame=1, frames=1),
    "hier_acquire": dict(case="mode1_three_layers_full_qpsk", first=184, symbols=880,
                         from_frame=3, frames=1, first_decoded=2),
    "hier_switch_b": dict(case="mode1_switch_b_qpsk", first=184, symbols=1465,
                          from_frame=3, frames=4, packets=3 * 1056 + 300, first_decoded=2),
    "hier_switch_b_erased": dict(case="mode1_switch_b_qpsk", first=184, symbols=1465,
                                 from_frame=3, frames=4, packets=3 * 1056 + 300,
                                 first_decoded=2, erase_countdown=True),
    "hier_switch_b_mixed": dict(case="mode1_switch_b_mixed", first=184, symbols=1465,
                                from_frame=3, frames=4, packets=3 * 1056 + 300, first_decoded=2),
    "hier_partial_switch": dict(case="mode1_three_layers_partial_qpsk", first=180, symbols=680,
                                from_frame=1, frames=2, partial_from=2),
    "hier_partial_leave": dict(case="mode1_three_layers_partial_qpsk", first=180, symbols=680,
                               from_frame=1, frames=2, partial_until=2),
    "hier_partial_switch_64qam": dict(case="mode1_partial_64qam_a", first=180, symbols=500,
                                      from_frame=1, frames=1, partial_from=1,
                                      prefix_compared=[0]),
    "hier_partial_leave_64qam": dict(case="mode1_partial_64qam_a", first=180, symbols=500,
                                     from_frame=1, frames=1, partial_until=1,
                                     prefix_compared=[0]),
    "hier_partial_leave_dqpsk": dict(LEAVE_DQPSK, case="mode1_partial_dqpsk_a"),
    "hier_partial_leave_dqpsk_ab": dict(LEAVE_DQPSK, case="mode1_partial_dqpsk_ab"),
    "hier_mode2_ti": dict(case="mode2_three_layers_ti", first=186, symbols=650,
                          from_frame=1, frames=1, packets=400),
    "hier_mode3_ti": dict(case="mode3_three_layers_ti", first=190, symbols=640,
                          from_frame=1, frames=1, packets=400),
    "hier_impulse_i4": dict(case="mode1_impulse_i4_qpsk", first=180, symbols=890,
                            from_frame=1, frames=1),
    "hier_sp_one_coherent": dict(case="mode1_dqpsk_a12_qpsk_b", first=180, symbols=880,
                                 from_frame=2, frames=2, first_decoded=2, offset=0),
    "hier_sp_one_coherent_partial": dict(case="mode1_qpsk_a_dqpsk_b12", first=180,
                                         symbols=880, from_frame=2, frames=2, first_decoded=2,
                                         offset=0),
    "commit_under_reset_frame": dict(case="mode1_three_layers_partial_qpsk", first=180,
                                     symbols=470, from_frame=1, frames=1,
                                     partial_rx=True, held_release=6),
}

MOD_CODE = {"dqpsk": 0, "qpsk": 1, "16qam": 2, "64qam": 3}
RATE_CODE = {"1/2": 0, "2/3": 1, "3/4": 2, "5/6": 3, "7/8": 4}
UNUSED_LAYER = 0x77
BANK_CELLS = 65536
REGION_CELLS = 72960
SEGMENTS = 13
TDI_BANKS = 16


def layer_words(layers):
    """FORCE_LAYER and TMCC_CURRENT words of a set, unused layers last."""
    words = []
    for layer in layers:
        words.append(MOD_CODE[layer["modulation"]] | RATE_CODE[layer["rate"]] << 4
                     | layer.get("interleave", 0) << 8 | layer["segments"] << 12)
    return words + [UNUSED_LAYER] * (3 - len(words))


def output_delay(case):
    """TS_START_DELAY that covers the slowest layer: its first packet of a
    frame is whole one packet of decoded bits after the frame start, and a
    Viterbi block fill later it has left zk_vit. Four symbols are added for
    zk_rs and scheduling."""
    carriers = 96 << (case["mode"] - 1)
    bits = {"dqpsk": 2, "qpsk": 2, "16qam": 4, "64qam": 6}
    latency = 0
    for layer in case["layers"]:
        steps = (carriers * layer["segments"] * bits[layer["modulation"]]
                 * Fraction(layer["rate"]))
        latency = max(latency, Fraction(204 * 8 + 1088, 1) / steps)
    return max(16, math.ceil(latency) + 4)


def dqpsk_packet11_lost(case, layer):
    """Whether packet 11 of a DQPSK layer's first frame after a start, the first
    that zk_rs delivers (doc/rs.rst), is beyond the RS code. The first symbol of
    a start is erased (doc/demap.rst, DQPSK), and the byte deinterleaver puts
    one byte in twelve of its decoded bytes, and one more from the trellis
    after them, into that packet, while the code corrects 8."""
    if layer["modulation"] != "dqpsk":
        return False
    carriers = 96 << (case["mode"] - 1)
    erased = carriers * layer["segments"] * 2 * Fraction(layer["rate"]) / 8
    return math.ceil(erased / 12) + 1 > 8


def bank_sleep(case, tdi_factors):
    """Sleep mask of the zk_tdi banks (doc/tdi.rst): a bank is awake when an
    active segment uses cells of it."""
    mode = case["mode"]
    factor_sum = sum(k for index, k in tdi_factors.items() if index // 512 == mode - 1)
    awake = set()
    segment = 0
    for layer in case["layers"]:
        length = (0, 1, 2, 4)[layer.get("interleave", 0)] * (8 >> mode) * factor_sum
        for s in range(segment, segment + layer["segments"]):
            if length:
                base = s * REGION_CELLS
                awake.update(range(base // BANK_CELLS, (base + length - 1) // BANK_CELLS + 1))
        segment += layer["segments"]
    return sum(1 << b for b in range(TDI_BANKS) if b not in awake)


def make_case(case_path, out, erase_frame):
    """make_case.py, with the countdown of one frame sent as 1111 when
    erase_frame is given."""
    if erase_frame is None:
        subprocess.run([sys.executable, str(MODEL / "make_case.py"), "--case", str(case_path),
                        "--out", str(out)], cwd=ROOT, check=True)
        return
    code = f"""
import sys
sys.path.insert(0, {str(MODEL)!r})
sys.argv = ["make_case.py", "--case", {str(case_path)!r}, "--out", {str(out)!r}]
import make_case
from zkmodel import tmcc, transmitter
countdown_tmcc = transmitter.countdown_tmcc
def erased(old, new, switch_frame):
    bits = countdown_tmcc(old, new, switch_frame)
    def frame_bits(frame, coherent):
        if frame == {erase_frame}:
            return tmcc.frame_bits(old, frame, coherent, next_cfg=new, countdown=15)
        return bits(frame, coherent)
    return frame_bits
transmitter.countdown_tmcc = erased
make_case.main()
"""
    subprocess.run([sys.executable, "-c", code], cwd=ROOT, check=True)


def generate(test, out, helpers):
    spec = TESTS[test]
    case = json.loads((CASES / f"{spec['case']}.json").read_text())
    case["first_symbol"] = spec["first"]
    case["symbols"] = spec["symbols"]
    case_path = out / f"{spec['case']}.json"
    case_path.write_text(json.dumps(case, indent=1))
    switch = case.get("switch")
    erase_frame = switch["frame"] - 1 if spec.get("erase_countdown") else None
    make_case(case_path, out, erase_frame)
    subprocess.run([sys.executable, str(MODEL / "write_tables.py"), "--out",
                    str(out / "tables_model.txt"), "--case", str(case_path)], cwd=ROOT, check=True)
    summary = json.loads((out / "case.json").read_text())
    load = helpers.strip_load_file(out / "tables_model.txt", out / "tables.apb")

    entries = [line.split() for line in (out / "tables.txt").read_text().splitlines()]
    maps = {0: [], 1: []}
    tdi_factors = {}
    for name, index, data in entries:
        index, data = int(index, 16), int(data, 16)
        if name == "TABLE_SLOT_MAP":
            maps[index // 8192].append(data)
        elif name == "TABLE_TDI_DELAY":
            tdi_factors[index] = data
    slots = summary["slots_per_frame"]
    assert len(maps[0]) == slots
    (out / "slotmap.txt").write_text("".join(f"{v}\n" for v in maps[0]))
    with open(out / "readback.txt", "w") as f:
        for window, index, data in helpers.readback_sample(helpers.table_entries(load), 96):
            f.write(f"{window:04x} {index:04x} {data:08x}\n")

    # expected TS of every frame up to the last one taken, with the packets of
    # layers still refilling after a switch marked as free
    frames = summary["expected_frames"]
    taken = [f for f in frames if f >= spec["from_frame"]][:spec["frames"]]
    if len(taken) != spec["frames"]:
        raise SystemExit(f"{test}: the model expects frames {frames}, "
                         f"{spec['frames']} wanted from frame {spec['from_frame']}")
    rows = (out / "expected.ts").read_text().splitlines()
    listed = frames[:frames.index(taken[-1]) + 1]
    ts = rows[:len(listed) * slots * 188]
    # care per packet: 0 free, 1 compared, 2 a null of the slot map (tuser 3)
    care = []
    partial_from = spec.get("partial_from")
    partial_until = spec.get("partial_until")
    first_decoded = spec.get("first_decoded")
    lag = max(params.ti_frames(case["mode"], layer.get("interleave", 0))
              for layer in case["layers"])

    # With forced frame timing zk_demap starts a layer at the first frame-start
    # cell that leaves zk_tdi valid. That cell is on carrier 0, whose delay is
    # 95 I symbols (doc/tdi.rst), so a time-interleaved layer starts frames
    # later than the model's fill and delivers that frame from its packet 11.
    start_frame = -(-spec["first"] // params.SYMBOLS_PER_FRAME)
    layer_first = []
    for layer in case["layers"]:
        delay = 95 * params.TI_LENGTH[case["mode"]][layer.get("interleave", 0)]
        layer_first.append(start_frame + -(-delay // params.SYMBOLS_PER_FRAME) - 1 - lag)

    for position, f in enumerate(listed):
        free = summary["unchecked_layers"].get(str(f), [])
        sent = [0, 0, 0]
        for k in range(slots):
            user = int(rows[(position * slots + k) * 188].split()[1], 16)
            care.append(0 if user in free else 1)
            if partial_from is not None and user in (1, 2) and f >= partial_from - 1:
                care[-1] = 2 if f >= partial_from else 0
            if spec.get("partial_rx") and user in (1, 2):
                care[-1] = 2
            if partial_until is not None and user in (1, 2):
                if f < partial_until:
                    care[-1] = 2
                elif f == partial_until and sent[user] < 11:
                    care[-1] = 0
            if f == first_decoded and user < 3 and sent[user] < 11:
                care[-1] = 0
            if (f == first_decoded and user < 3 and sent[user] == 11
                    and dqpsk_packet11_lost(case, case["layers"][user])):
                care[-1] = 0
            if (first_decoded is None and user < len(layer_first) and f == layer_first[user]
                    and sent[user] < 11):
                care[-1] = 0
            if user < 3:
                sent[user] += 1

    # the frames before the first whole one, with every packet free: zk_rs
    # delivers the frame before it from its deinterleaver fill on, and a layer
    # that the transmitter holds back by whole frames to match the longest time
    # interleave (a lag of up to that many frames) delivers older frames still
    # decoding starts at the next OFDM frame boundary, whose bytes carry
    # multiplex frame F - 1 - lag, so with a lag that frame can lie before 0
    prefix_frames = [f for f in range(frames[0] - 1 - lag, frames[0])
                     if frames[0] > 0 or f >= start_frame - 1 - lag]
    prefix = []
    prefix_care = []
    compared_layers = spec.get("prefix_compared", [])
    if compared_layers and (lag or start_frame - 1 != prefix_frames[-1]):
        raise SystemExit(f"{test}: prefix_compared needs decoding to start with the last prefix frame")
    for f in prefix_frames:
        sent = transmitter.multiplex_frame(case.get("seed", 1), maps[0], f)
        count = [0, 0, 0]
        for pkt, user in zip(sent, maps[0]):
            prefix += [f"{b:02x} {user:x} {int(k == 187):x}" for k, b in enumerate(pkt)]
            wanted = 0
            if f == prefix_frames[-1] and compared_layers:
                if user == 3 or (user in compared_layers and count[user] >= 11):
                    wanted = 1
                if partial_until is not None and user in (1, 2) and f < partial_until:
                    wanted = 2
            prefix_care.append(wanted)
            if user < 3:
                count[user] += 1
    ts = prefix + ts
    care = prefix_care + care
    listed = prefix_frames + listed
    (out / "hier.ts").write_text("\n".join(ts) + "\n")
    (out / "hier_care.txt").write_text("".join(f"{c}\n" for c in care))
    # the first data packet of the first frame taken must be the output's
    # first or come after it
    must_from = listed.index(taken[0]) * slots
    while care[must_from] != 1 or int(ts[must_from * 188].split()[1], 16) == 3:
        must_from += 1

    words = layer_words(case["layers"])
    new_words = layer_words(switch["layers"]) if switch else words
    # the OFDM frame that opens with the switch, and for a change of receive
    # choice the expected packet at which the slot grid steps, slot 0 of the
    # multiplex frame that frame carries; into partial reception symbol 0 of
    # that frame is collected whole, so the step falls one frame later
    choice_frame = spec.get("partial_from", spec.get("partial_until"))
    if switch:
        switch_frame = switch["frame"]
    else:
        switch_frame = choice_frame + 1 if choice_frame is not None else -1
    step_at = -1
    if choice_frame is not None:
        step_at = (listed.index(choice_frame) + int("partial_from" in spec)) * slots
    # a partial_rx set committed with forced timing switches in at the first
    # boundary, after symbols collected whole, so the grid steps into partial
    # reception at the output frame after the first one
    if spec.get("partial_rx"):
        step_at = listed.index(start_frame) * slots
    limit = listed.index(taken[0]) * slots + spec.get("packets", len(taken) * slots)
    assert limit <= len(care)
    settings = [int(case.get("partial", False)), *words, *new_words, switch_frame, must_from,
                limit, bank_sleep(case, tdi_factors), output_delay(case), step_at]
    (out / "hier.txt").write_text(" ".join(str(v) for v in settings) + "\n")

    meta = json.loads((out / "samples.txt.json").read_text())
    mode = case["mode"]
    symbol_samples = (1024 << mode) + (1024 << mode) // (4 << case["gi"])
    if "held_release" in spec:
        import gen_topa
        skip = spec["held_release"]
        index = gen_topa.first_window_index(out, case, skip)
        (out / "held.txt").write_text(f"{skip * symbol_samples} {index}\n")
        print(f"{test}: release at sample {skip * symbol_samples}, first window has frame "
              f"index {index}")
    if "offset" in spec:
        (out / "offset.txt").write_text(f"{spec['offset']}\n")
    values = [spec["first"], symbol_samples, meta["samples"], mode, case["gi"], slots, 0, 0]
    (out / "stim.txt").write_text(" ".join(str(v) for v in values) + "\n")
    print(f"{test}: {spec['case']}, symbols {spec['first']} to {spec['first'] + spec['symbols']}, "
          f"{meta['samples']} samples, expected frames {frames}, frames {taken} compared "
          f"({limit - must_from} packets from {must_from}), layer words "
          f"{' '.join(f'{w:04x}' for w in words)}, bank sleep {settings[-3]:04x}, output delay {settings[-2]}")
