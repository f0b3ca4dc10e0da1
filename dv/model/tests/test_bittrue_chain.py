#!/usr/bin/env python3
import json

import numpy as np

from common import Checker

from zkmodel import coding
from zkmodel import params as P
from zkmodel.bittrue import chain

c = Checker("test_bittrue_chain")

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

# rs output: every codeword belongs to a frame after the first counted tag
# and equals the sent packet, error-free
slots = np.asarray(sent.slot_map)
codewords = result["packets"][0]
c.check(len(codewords) >= cfg.tsp_per_frame(0), f"{len(codewords)} codewords from zk_rs")
position = {}
mismatches = errors = 0
for word in codewords:
    frame = word["frame"] - 1 - result["lag"]
    n = position.get(frame, 0)
    position[frame] = n + 1
    mismatches += not np.array_equal(word["packet"], sent.frames[frame][slots == 0][n])
    errors += word["error"] or word["corrected"] != 0 or word["undefined"]
c.check(mismatches == 0 and errors == 0, f"rs packets: {mismatches} wrong, {errors} flagged")
c.check(sorted(position) == [1, 2] and position[1] == cfg.tsp_per_frame(0),
        f"multiplex frames from zk_rs {position}")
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
