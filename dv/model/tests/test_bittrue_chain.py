#!/usr/bin/env python3
import json

import numpy as np

from common import Checker

from zkmodel import coding
from zkmodel import rs
from zkmodel import params as P
from zkmodel.bittrue import chain

c = Checker("test_bittrue_chain")

# zk_rs lock and frame rules on a synthetic byte stream: frames of 30
# packets, encoded, dispersed and byte-interleaved as zk_vit would deliver
# them with the frame tag on the first byte of each frame
FRAME_PACKETS = 30
rng = np.random.default_rng(11)
sent_packets = rng.integers(0, 256, (5 * FRAME_PACKETS, 188), dtype=np.uint8)
sent_packets[:, 0] = 0x47
encoded = rs.encode(sent_packets)
plain_stream = np.concatenate([coding.energy_dispersal(encoded[f:f + FRAME_PACKETS]).reshape(-1)
                               for f in range(0, encoded.shape[0], FRAME_PACKETS)])
v = np.arange(plain_stream.size - 12 * 204)
air = plain_stream[v + 204 * (11 - (v - 1) % 12)]


def rs_run(begin, changes=()):
    unit = chain.RsLayer()
    stream = air.copy()
    for where, value in changes:
        stream[where] = value
    for k in range(begin, stream.size):
        frame = k // (204 * FRAME_PACKETS)
        unit.byte(stream[k], k % (204 * FRAME_PACKETS) == 0, 1, frame=frame)
    return unit.codewords


def rs_case(name, begin, frame, skip, changes=()):
    words = rs_run(begin, changes)
    first = frame * FRAME_PACKETS + skip
    got = [(w["frame"], w["skip"]) for w in words if w["frame_start"]]
    want = [(frame, skip)] + [(f, 0) for f in range(frame + 1, frame + 1 + len(got) - 1)]
    c.check(got == want, f"rs {name}: frame starts and skip counts {got}")
    good = all(np.array_equal(w["packet"], sent_packets[first + n]) and not w["error"]
               and w["corrected"] == 0 for n, w in enumerate(words))
    c.check(len(words) > FRAME_PACKETS and good, f"rs {name}: {len(words)} packets, from "
            f"packet {first}, not all equal to the sent ones")


frame_bytes = 204 * FRAME_PACKETS
rs_case("first frame", 0, 0, 11)
rs_case("first frame erased", 0, 0, 11, [(0, 0x00)])
rs_case("three bad syncs", 0, 0, 11, [(0, 0x00), (204, 0x00), (408, 0xb8), (612, 0x46 ^ 0x80)])
rs_case("fill one short", frame_bytes - 10 * 204, 1, 1)
rs_case("fill just full", frame_bytes - 11 * 204, 1, 0)
rs_case("hunt mid-packet", frame_bytes - 20 * 204 + 57, 1, 0)
c.check(rs_run(0, [(k, 0x00) for k in range(0, 1020, 204)])[0]["frame"] == 1,
        "rs: four bad sync bytes after the frame-start byte keep the first frame")

# main-path case, started 20 symbols before frame 1 and run until zk_rs has
# delivered the whole of multiplex frame 1
spec = json.loads((chain.CASE_DIR / "mode1_qpsk12_awgn.json").read_text())
spec.update(first_symbol=184, symbols=450, channel={"cn_db": 30.0}, name="main_short")
result = chain.run(spec, c.out)
cfg = result["cfg"]
sent = result["sent"]
size = P.fft_size(cfg.mode)
length = P.symbol_samples(cfg.mode, cfg.gi)
guard = length - size

# every boundary file is there, with its header and rows
rows = {}
for name in ("samples.txt", "sync.txt", "fft.txt", "pilot.txt", "chest.txt", "fdi.txt", "tdi.txt",
             "llr.txt", "vit.txt", "rs_in.txt", "rs_out.txt", "ts.txt", "chain.json"):
    path = c.out / name
    c.check(path.exists(), f"{name} not written")
    if path.exists() and name.endswith(".txt"):
        lines = path.read_text().splitlines()
        rows[name] = [l for l in lines if not l.startswith("#")]
for name in ("sync.txt", "fft.txt", "pilot.txt", "chest.txt", "fdi.txt", "tdi.txt", "llr.txt",
             "vit.txt", "rs_in.txt"):
    c.check(len(rows.get(name, [])) > 0, f"{name} is empty")

# sync boundary: at zero words every recovered sample is input sample s - 2
sync_rows = np.array([[int(v) for v in l.split()] for l in rows["sync.txt"]])
samples = np.array([[int(v, 16) for v in l.split()] for l in rows["samples.txt"]])
samples = np.where(samples >= 2048, samples - 4096, samples)
s = sync_rows[:, 0]
c.check(np.array_equal(sync_rows[:, 2], samples[s - 2, 0]) and
        np.array_equal(sync_rows[:, 3], samples[s - 2, 1]), "sync output is not the input delayed by 2")
starts = s[sync_rows[:, 4] == 1]
moves = sync_rows[sync_rows[:, 4] == 1, 6]
c.check(np.all(np.diff(starts) == length + moves[1:]), "window starts not N + G (+ move) apart")
c.check(not sync_rows[sync_rows[:, 4] == 0, 6].any(), "a move off a window start")
position = (starts[0] - 2) % length
nominal = guard - (guard >> 3)
c.check(abs(position - nominal) <= (guard >> 2) + 2, f"window start {position} vs {nominal} in the symbol")

# fft boundary against a floating-point transform of the same window
fft_rows = np.array([[int(v) for v in l.split()] for l in rows["fft.txt"]])
symbols = np.unique(fft_rows[:, 0])
c.check(symbols.size == len(result["windows"]) and np.all(np.diff(symbols) == 1), "fft symbols")
c.check(fft_rows.shape[0] == symbols.size * P.total_carriers(cfg.mode), "fft carriers per symbol")
first_window = result["windows"][0][1]
k = np.nonzero(s == first_window)[0][0]
window = sync_rows[k:k + size, 2] + 1j * sync_rows[k:k + size, 3]
spectrum = np.fft.fft(window)
one = fft_rows[fft_rows[:, 0] == symbols[0]]
bins = (one[:, 1] - 13 * P.seg_carriers(cfg.mode) // 2) % size
scaled = (one[:, 2] + 1j * one[:, 3]) * 2.0 ** one[0, 4]
ratio = np.vdot(spectrum[bins], scaled) / np.vdot(spectrum[bins], spectrum[bins])
error = scaled - ratio * spectrum[bins]
sqnr = 10 * np.log10(np.sum(np.abs(scaled) ** 2) / np.sum(np.abs(error) ** 2))
c.check(sqnr > 40, f"fft output SQNR {sqnr:.1f} dB")

# cells: every one defined, also in the first symbols after the forced commit,
# whose older pilots were never stored
chest_rows = [l.split() for l in rows["chest.txt"]]
cells_per_symbol = 13 * P.seg_data_carriers(cfg.mode)
last_cell_symbol = result["windows"][-1][0] - 3
c.check(len(chest_rows) == (last_cell_symbol - 204 + 1) * cells_per_symbol,
        f"{len(chest_rows)} chest cells")
open_rows = [n for n, r in enumerate(chest_rows) if r[8] == "x"]
c.check(not open_rows, f"{len(open_rows)} open cells")
tdi_rows = [l.split() for l in rows["tdi.txt"]]
c.check(len(tdi_rows) == len(chest_rows), "tdi cells equal to chest cells at I = 0")

# decoded bytes against the sent packets: byte-deinterleave from the frame
# tag, remove the dispersal and compare the packets past the fill
data, tags, defined = result["decoded"][0]
frame_bytes = [k for k, t in enumerate(tags) if t.frame_start]
c.check(len(frame_bytes) == 3 and frame_bytes[0] == 0, f"frame tags at bytes {frame_bytes}")
v = np.arange(data.size)
w = v + 204 * (11 - (v - 1) % 12)
stream = np.full(w.max() + 1, -1, np.int64)
stream[w] = data
good = np.zeros(w.max() + 1, bool)
good[w] = defined
g = result["summary"]["frame_tags"][0] - 1 - result["lag"]
reference = sent.frames[g][np.asarray(sent.slot_map) == 0]
prbs = coding.energy_prbs_bytes(203 * len(reference))
compared = wrong = 0
for p in range(min(stream.size // 204, len(reference))):
    word = stream[204 * p:204 * (p + 1)]
    if (word < 0).any() or not good[204 * p:204 * (p + 1)].all():
        continue
    plain = word.copy()
    plain[1:] ^= prbs[203 * p:203 * p + 203]
    compared += 1
    wrong += not np.array_equal(plain[:188], reference[p])
c.check(compared >= 12 and wrong == 0, f"decoded packets: {compared} compared, {wrong} wrong")

# rs output: the lock begins on the first frame-start byte, so multiplex
# frame 0 is delivered from its packet 11 on. Codewords with open bytes lead
# the stream inside that frame, and every other codeword equals the sent
# packet, error-free
slots = np.asarray(sent.slot_map)
codewords = result["packets"][0]
c.check(len(codewords) >= cfg.tsp_per_frame(0), f"{len(codewords)} codewords from zk_rs")
starts = [(word["frame"] - 1 - result["lag"], word["skip"]) for word in codewords
          if word["frame_start"]]
c.check(starts == [(0, 11), (1, 0), (2, 0)], f"frame starts and skip counts from zk_rs {starts}")
position = {}
mismatches = errors = opened = 0
open_frames = set()
for k, word in enumerate(codewords):
    frame = word["frame"] - 1 - result["lag"]
    n = position.get(frame, word["skip"])
    position[frame] = n + 1
    if word["undefined"]:
        opened += 1
        open_frames.add(frame)
        c.check(k == opened - 1, f"codeword {k} open after a defined one")
        continue
    mismatches += not np.array_equal(word["packet"], sent.frames[frame][slots == 0][n])
    errors += word["error"] or word["corrected"] != 0
c.check(mismatches == 0 and errors == 0, f"rs packets: {mismatches} wrong, {errors} flagged")
c.check(open_frames <= {0}, f"open codewords in multiplex frames {sorted(open_frames)}")
c.check(sorted(position) == [0, 1, 2] and position[0] == cfg.tsp_per_frame(0) and
        position[1] == cfg.tsp_per_frame(0), f"multiplex frames from zk_rs {position}")
rs_rows = [l.split() for l in rows["rs_out.txt"]]
c.check(len(rs_rows) == 188 * len(codewords), "rs_out rows")

# ts: multiplex frame 1 whole, equal to the sent one with the slot map's tuser
c.check(sorted(result["ts_frames"]) == [1], f"ts frames {sorted(result['ts_frames'])}")
ts_rows = [l.split() for l in rows["ts.txt"]]
got = np.array([int(r[0], 16) for r in ts_rows], np.uint8).reshape(-1, 188)
user = np.array([int(r[1], 16) for r in ts_rows[::188]])
last = np.array([int(r[2]) for r in ts_rows]).reshape(-1, 188)
c.check(got.shape[0] == slots.size and np.array_equal(got, sent.frames[1]), "ts frame 1 differs")
c.check(np.array_equal(user, np.where(slots == 3, 3, slots)), "ts tuser")
c.check(np.all(last[:, -1] == 1) and not last[:, :-1].any(), "ts tlast")
c.finish()
