"""Bit-true receive chain from 12-bit samples to TS (doc/model.rst, Bit-true
chain).

Mode, GI, frame timing and parameters are forced as the registers force
them and the loop words stay at zero. zk_chest's path reports place the
window: the report of the job taken with window m reaches zk_sync half a
symbol after that window ends, so a move shows on window m + 2, and its
filter choice serves from window m + 1 on.
"""

import json
import pathlib
import sys

import numpy as np

from . import chest as bt_chest
from . import demap as bt_demap
from . import fdi as bt_fdi
from . import fft as bt_fft
from . import pilot as bt_pilot
from . import sync as bt_sync
from . import tdi as bt_tdi
from . import vit as bt_vit
from .. import apb, coding, files, rs, tables, transmitter
from .. import params as P

MODEL_DIR = pathlib.Path(__file__).resolve().parents[2]
LOCK_HYSTERESIS_RESET = 4
CASE_DIR = MODEL_DIR.parent / "tests" / "cases"
MOD_NONE = 7
RATE_NONE = 7
SYNC_BYTE = 0x47
HELD_MISSES = 4
VERIFY_MATCHES = 3
FULL_SYNC = 11
# the step's own cell and the 120 before it (the longest bit-interleave delay)
BIT_SPAN = 121


def load_case(case):
    """Case dict from a dict, a case name or a path."""
    if isinstance(case, dict):
        return dict(case)
    path = pathlib.Path(case)
    if not path.exists():
        path = CASE_DIR / (str(case) if str(case).endswith(".json") else f"{case}.json")
    spec = json.loads(path.read_text())
    spec.setdefault("name", path.stem)
    return spec


def case_samples(spec):
    """Sent signal and 12-bit samples of a case, as make_case.py writes them."""
    sys.path.insert(0, str(MODEL_DIR))
    import make_case
    cfg = make_case.make_config(spec, spec["mode"], spec["gi"])
    rng = np.random.default_rng(spec.get("seed", 1))
    first = spec.get("first_symbol", 0)
    sent = transmitter.Transmitter(cfg, seed=spec.get("seed", 1)).run(spec["symbols"], first)
    samples, power, _ = make_case.apply_channel(spec, cfg, sent.samples, rng)
    i, q, _ = files.quantize(samples, reference_power=power)
    return cfg, sent, samples, power, i, q


def param_set(cfg):
    """(partial, three (mod, rate, interleave, segments) codes)."""
    layers = []
    for index in range(3):
        if index < len(cfg.layers):
            layer = cfg.layers[index]
            layers.append((P.MOD_CODE[layer.modulation], P.RATE_CODE[layer.rate],
                           layer.interleave, layer.segments))
        else:
            layers.append((MOD_NONE, RATE_NONE, 0, 0))
    return int(cfg.partial), tuple(layers)


EMPTY_SET = (0, ((MOD_NONE, RATE_NONE, 0, 0),) * 3)


class Writer:
    def __init__(self, folder, name, header):
        self.path = pathlib.Path(folder) / name
        self.file = open(self.path, "w")
        if header:
            self.file.write(f"# {header}\n")
        self.lines = 0

    def row(self, *values):
        self.file.write(" ".join(str(v) for v in values) + "\n")
        self.lines += 1

    def close(self):
        self.file.close()


def cell_text(value):
    return "x" if value is None else value


class RsLayer:
    """zk_rs on the byte stream of one layer: lock, deinterleaver, frames,
    dispersal removal and decoding (doc/rs.rst)."""

    def __init__(self, seed=tables.ED_SEED):
        self.seed = seed
        # enough of the sequence for the longest frame (mode 3, 64QAM 7/8)
        self.prbs = coding.energy_prbs_bytes(203 * 4 * 13 * 63, seed)
        self.state = "hunt"
        self.codewords = []
        self.hunt()

    def hunt(self):
        self.state = "hunt"
        self.position = 0
        self.matches = 0
        self.misses = 0
        self.sync_count = 0
        self.counted = False
        self.running = False
        self.branches = [[(0, True)] * (17 * (11 - j)) for j in range(11)]
        self.pointers = [0] * 11
        self.word = None

    def byte(self, data, frame_start, epoch, undefined=False, frame=None):
        data = int(data)
        if self.state == "hunt":
            # a frame-start byte is a sync position whatever its value
            if frame_start:
                self.state = "held"
                self.misses = 0
            elif data == SYNC_BYTE:
                self.state = "verify"
                self.matches = 1
            else:
                return
            self.position = 0
            self.sync_count = 0
        else:
            self.position = (self.position + 1) % P.RS_BYTES
            if self.position == 0:
                if self.state == "verify":
                    if data != SYNC_BYTE:
                        self.hunt()
                        return
                    self.matches += 1
                    if self.matches == VERIFY_MATCHES:
                        self.state = "held"
                        self.misses = 0
                else:
                    if bin(data ^ SYNC_BYTE).count("1") <= 1:
                        self.misses = 0
                    else:
                        self.misses += 1
                        if self.misses == HELD_MISSES:
                            self.hunt()
                            return
                self.sync_count += 1

        # deinterleaver: branch (p - 1) mod 12, branch 11 straight through
        p = self.position
        branch = (p - 1) % 12
        if branch == 11:
            out = data
        else:
            line = self.branches[branch]
            k = self.pointers[branch]
            out = line[k]
            line[k] = (data, undefined)
            self.pointers[branch] = (k + 1) % len(line)

        # frames
        if p == 0:
            if frame_start:
                self.counted = True
                self.epoch = epoch
                self.frame = frame
                self.frame_codeword = 0
            elif self.counted:
                self.frame_codeword += 1
            full = self.sync_count >= FULL_SYNC
            first = self.counted and full and (frame_start or not self.running)
            if first:
                self.running = True
            self.word = [] if self.running else None
            self.word_frame = first
            self.word_skip = self.frame_codeword if first else 0
        if self.word is not None:
            self.word.append(out if isinstance(out, tuple) else (out, undefined))
            if len(self.word) == P.RS_BYTES:
                self.finish()

    def finish(self):
        raw = np.array([v if isinstance(v, int) else 0 for v, _ in self.word], np.int64)
        undefined = any(u for _, u in self.word)
        start = 203 * self.frame_codeword
        plain = raw.copy()
        plain[1:] ^= self.prbs[start:start + 203]
        data, count = rs.decode(plain[None, :])
        packet = data[0].copy()
        error = int(count[0]) < 0
        if error:
            packet[1:] = plain[1:P.TSP_BYTES]
            packet[1] |= 0x80
        packet[0] = SYNC_BYTE
        self.codewords.append(dict(input=raw, packet=packet, error=error,
                                   corrected=int(count[0]), frame_start=self.word_frame,
                                   skip=self.word_skip,
                                   epoch=self.epoch, frame=self.frame, undefined=undefined))
        self.word = None


def decode_segment(steps, table, vit_replay, vit_writer, rs_in_writer, rs_writer, packets,
                   byte_count):
    """Viterbi and zk_rs over one segment's steps per layer, as after a restart
    of every layer. Codewords are added to packets and bytes are numbered on
    from byte_count. Returns (data, tags, defined) or None per layer."""
    decoded = []
    for layer in range(3):
        if not steps[layer]:
            decoded.append(None)
            continue

        # viterbi; a block holding an undefined step is marked undefined
        g1 = [s[0] for s in steps[layer]]
        g2 = [s[1] for s in steps[layer]]
        fs = [s[2] for s in steps[layer]]
        ep = [s[3] for s in steps[layer]]
        data, tags = bt_vit.decode_layer(g1, g2, fs, ep, layer=layer)
        known = np.array([s[4] for s in steps[layer]], bool)
        defined = np.ones(data.size, bool)
        for block in range(data.size // bt_vit.BYTES_PER_BLOCK):
            lo = block * bt_vit.DECODED
            span = known[max(lo - bt_vit.WARMUP, 0):lo + bt_vit.DECODED + bt_vit.TAIL]
            if not span.all():
                defined[block * bt_vit.BYTES_PER_BLOCK:(block + 1) * bt_vit.BYTES_PER_BLOCK] = False
        base = byte_count[layer]
        for k, (byte, tag) in enumerate(zip(data, tags)):
            vit_writer.row(layer, base + k, f"{int(byte):02x}", int(tag.frame_start), tag.epoch,
                           int(defined[k]))
            rs_in_writer.row(layer, base + k, f"{int(byte):02x}", int(tag.frame_start), tag.epoch)
        byte_count[layer] += data.size
        decoded.append((data, tags, defined))

        # rs
        unit = RsLayer(int(table["TABLE_ED_SEED"][0][1]))
        tag_frames = iter([s[5] for s in steps[layer] if s[2]])
        replayed = vit_replay[layer][base:] if vit_replay is not None else []
        for k, (byte, tag, ok) in enumerate(zip(data, tags, defined)):
            frame = next(tag_frames) if tag.frame_start else None
            # open bytes decide the lock at sync positions, so the RTL's are used
            if not ok and k < len(replayed):
                byte = replayed[k]
            unit.byte(byte, tag.frame_start, tag.epoch, not ok, frame)
        first = len(packets[layer])
        for n, word in enumerate(unit.codewords):
            for k, byte in enumerate(word["packet"]):
                rs_writer.row(layer, first + n, k, f"{int(byte):02x}", int(k == 0),
                              int(k == P.TSP_BYTES - 1), int(word["frame_start"]), word["epoch"],
                              int(word["error"]), int(not word["undefined"]))
        packets[layer].extend(unit.codewords)
    return decoded


def run(case, out, build="large", demap_built=(bt_demap.MOD_DQPSK, bt_demap.MOD_QPSK,
                                               bt_demap.MOD_16QAM, bt_demap.MOD_64QAM),
        path_selection=True, cfo_words=0, sfo_words=0, path_reports=None,
        lock_hysteresis=LOCK_HYSTERESIS_RESET, run_symbols=None, vit_replay=None):
    """Run the chain on a case (dict, name or path) and write the boundary
    files into the folder `out`. Returns the summary, the decoded bytes,
    codewords and TS frames. demap_built lists the modulations zk_demap may
    start, all four as doc/demap.rst says. The loop words and hysteresis go to
    zk_sync, and path_reports, when given, replace zk_chest's own reports, so
    that a bench can replay what the RTL's loops did (doc/sync.rst, Loop
    filters). run_symbols, when given, keeps only that many symbols of the
    case's samples, which are those of the whole case, noise included. vit_replay,
    when given, holds per layer the bytes the RTL's zk_vit sent, and zk_rs
    takes them in place of the chain's bytes that came from open cells. After
    a loss of GI lock every unit starts again at the next lock, and
    "segments" holds the decoded bytes of each lock with the received frame
    of its first frame tag."""
    if build != "large":
        raise ValueError("the chain is assembled for the large build only")
    spec = load_case(case)
    out = pathlib.Path(out)
    out.mkdir(parents=True, exist_ok=True)
    cfg, sent, samples, power, i_in, q_in = case_samples(spec)
    first = spec.get("first_symbol", 0)
    mode, gi = cfg.mode, cfg.gi
    length = P.symbol_samples(mode, gi)
    symbols = spec["symbols"]
    if run_symbols is not None and run_symbols < symbols:
        symbols = run_symbols
        samples = samples[:symbols * length]
        i_in = i_in[:symbols * length]
        q_in = q_in[:symbols * length]
    size = P.fft_size(mode)
    pset = param_set(cfg)
    summary = {"case": spec.get("name", "dict"), "first_symbol": first, "symbols": symbols}
    files.write_samples(out / "samples.txt", samples, {"mode": mode, "gi": gi,
                                                             "first_symbol": first,
                                                         "symbols": symbols},
                        reference_power=power)

    # sync, driven window by window so that path reports reach it
    sync = bt_sync.Sync(force_mode=mode - 1, force_gi=gi, lock_hysteresis=lock_hysteresis)
    recovered = bt_sync.Result()
    recovered.i, recovered.q, recovered.input_index, recovered.slip = bt_sync.datapath(
        i_in, q_in, cfo_words, sfo_words)
    windows = []
    fft_writer = Writer(out, "fft.txt", "symbol carrier re im exp impulse move")
    table = apb.all_tables(cfg)
    tdi_sets = [EMPTY_SET, pset]

    def units():
        """The units after a commit of the forced set and frame timing."""
        pilot_tables = bt_pilot.Tables()
        for index, data in table["TABLE_PILOT_POS"]:
            pilot_tables.write(bt_pilot.TABLE_PILOT_POS, index, data)
        for index, data in table["TABLE_PILOT_REF"]:
            pilot_tables.write(bt_pilot.TABLE_PILOT_REF, index, data)
        pilot = bt_pilot.Pilot(pilot_tables)
        pilot.frame_valid = True
        pilot.param_sets = [EMPTY_SET, pset]
        # the committed set takes effect at the first frame boundary of the forced timing
        pilot.epoch = 1
        chest = bt_chest.Chest(mode, [[m for m, _, _, _ in EMPTY_SET[1]],
                                      [m for m, _, _, _ in pset[1]]],
                               gi=gi, path_selection=path_selection,
                               groups=[(s[0], [n for _, _, _, n in s[1]])
                                       for s in (EMPTY_SET, pset)])
        fdi = bt_fdi.Fdi()
        for index, data in table["TABLE_CARRIER_RAND"]:
            fdi.table_request(True, index, data)
        fdi.mode = mode - 1
        fdi.published = [bt_fdi.ParamSet(0, [bt_fdi.LayerParam(*l) for l in EMPTY_SET[1]]),
                         bt_fdi.ParamSet(pset[0], [bt_fdi.LayerParam(*l) for l in pset[1]])]
        tdi = bt_tdi.Tdi()
        for index, data in table["TABLE_TDI_DELAY"]:
            tdi.table_access(True, index, data)
        demap = bt_demap.Demap(3, built=tuple(demap_built), mode=mode - 1)
        for index, data in table["TABLE_QAM64_DELAY"]:
            demap.table(True, bt_demap.TABLE_QAM64_DELAY, index, data)
        for index, data in table["TABLE_DQPSK_MAP"]:
            demap.table(True, bt_demap.TABLE_DQPSK_MAP, index, data)
        for layer, (modulation, rate, _, count) in enumerate(pset[1]):
            demap.set_param(1, layer, modulation, rate, count)
        # tdi_frames holds the frame numbers of each layer's frame starts out of zk_tdi
        return dict(pilot=pilot, chest=chest, fdi=fdi, tdi=tdi, demap=demap,
                    steps=[[] for _ in range(3)], frames=[], tdi_frames=[[] for _ in range(4)],
                    defined_run={}, windows=0, losses=len(recovered.losses))

    # one segment per lock, each started as firmware commits the forced timing again
    segments = [units()]

    pilot_writer = Writer(out, "pilot.txt", "symbol carrier re im kind segment layer frame_start "
                                            "impulse exp epoch")
    chest_writer = Writer(out, "chest.txt", "symbol cell segment layer frame_start epoch impulse "
                                            "valid i q csi")
    fdi_writer = Writer(out, "fdi.txt", "symbol cell segment layer frame_start epoch impulse "
                                        "valid i q csi")
    tdi_writer = Writer(out, "tdi.txt", "symbol cell layer frame_start epoch valid i q csi")
    llr_writer = Writer(out, "llr.txt", "layer step frame_start epoch g1 g2 defined")
    reports = []

    def to_tdi(cells):
        unit = segments[-1]
        tdi, demap, steps = unit["tdi"], unit["demap"], unit["steps"]
        tdi_frames, defined_run = unit["tdi_frames"], unit["defined_run"]
        for data, tag in cells:
            i, q, csi, defined = data if data is not None else (None, None, None, False)
            shown = (i, q, csi) if defined else (None, None, None)
            fdi_writer.row(tag["symbol"], tag["carrier"], tag["segment"], tag["layer"],
                           tag["frame_start"], tag["epoch"], tag["impulse"], tag["valid"],
                           *map(cell_text, shown))
            value, btag, _ = tdi.cell((i, q, csi, defined), tag, mode, tdi_sets)
            ti, tq, tcsi, tdef = value if isinstance(value, tuple) and len(value) == 4 \
                else (None, None, None, False)
            shown = (ti, tq, tcsi) if tdef else (None, None, None)
            tdi_writer.row(tag["symbol"], tag["carrier"], btag["layer"], int(btag["frame_start"]),
                           btag["epoch"], int(btag["valid"]), *map(cell_text, shown))
            if btag["frame_start"]:
                started = tdi_frames[btag["layer"]]
                started.append(unit["frames"][len(started)])
            # an undefined cell enters the demapper as an erasure and stays marked
            known = ti is not None and tcsi is not None and tdef
            # a step takes bits of cells up to the longest bit delay back, so it is
            # defined only when that whole span of the layer's cells was
            run = defined_run.get(btag["layer"], BIT_SPAN) + 1 if known else 0
            defined_run[btag["layer"]] = run
            for layer, fs, epoch, g1, g2, valid in demap.cell(
                    btag["layer"], btag["frame_start"], btag["epoch"], btag["valid"],
                    ti if known else 0, tq if known else 0, tcsi if known else 0):
                if not valid:
                    continue
                span = run >= BIT_SPAN
                steps[layer].append((g1, g2, fs, epoch, span, tdi_frames[layer][-1] if fs else None))
                llr_writer.row(layer, len(steps[layer]) - 1, int(fs), epoch, g1, g2, int(span))

    def window_done(s, impulse, move):
        # a loss of GI lock restarts every layer, and the units start again at the new lock
        if len(recovered.losses) != segments[-1]["losses"]:
            if segments[-1]["fdi"].filling is not None:
                to_tdi(segments[-1]["fdi"].close())
            segments.append(units())
        unit = segments[-1]
        pilot, chest, fdi = unit["pilot"], unit["chest"], unit["fdi"]
        symbol = first + (int(recovered.input_index[s]) - 2) // length
        if not unit["windows"]:
            pilot.force(symbol % P.SYMBOLS_PER_FRAME)
        unit["windows"] += 1
        windows.append((symbol, s))
        if symbol % P.SYMBOLS_PER_FRAME == 0:
            unit["frames"].append(symbol // P.SYMBOLS_PER_FRAME)
        wi = recovered.i[s:s + size]
        wq = recovered.q[s:s + size]
        carriers, re, im, exp = bt_fft.symbol(wi, wq, mode)
        for c, a, b in zip(carriers, re, im):
            fft_writer.row(symbol, c, a, b, exp, int(impulse), move)
        values = np.stack([re, im], axis=1)
        result = pilot.symbol(mode, 0, values, move, impulse, exp)
        items = []
        for (o_re, o_im, _, fs, index, c, seg, kind, layer, imp, e, epoch) in result["fd"]:
            pilot_writer.row(index, c, o_re, o_im, kind, seg, layer, fs, imp, e, epoch)
            items.append(dict(c=c, re=o_re, im=o_im, kind=kind, segment=seg, layer=layer,
                              symbol=index, frame_start=fs, epoch=epoch, impulse=imp, valid=1))
        jobs = len(chest.jobs)
        cells = chest.symbol(items, exp)
        for cell in cells:
            chest_writer.row(cell.symbol, cell.carrier, cell.segment, cell.layer, cell.frame_start,
                             cell.epoch, cell.impulse, cell.valid, cell_text(cell.i),
                             cell_text(cell.q), cell_text(cell.csi))
            defined = cell.i is not None and cell.csi is not None
            data = (cell.i if defined else 0, cell.q if defined else 0,
                    cell.csi if defined else 0, defined)
            to_tdi(fdi.cell(data, cell.symbol_start, cell.frame_start, cell.symbol,
                            cell.carrier, cell.epoch, cell.impulse, cell.valid))
        if len(chest.jobs) == jobs or chest.jobs[-1]["report"] is None or replay:
            return []
        report = chest.jobs[-1]["report"]
        narrow = chest.jobs[-1]["size"] == size // 32
        reports.append(dict(symbol=symbol, sample=s + size + length // 2, first=report["first"],
                            last=report["last"], narrow=narrow, q=report["q"]))
        return [(s + size + length // 2, report["first"], report["last"], narrow)]

    replay = path_reports is not None
    sync.track(recovered, path_reports if replay else (), window_done,
               held=lambda: segments[-1]["losses"] == len(recovered.losses)
               and segments[-1]["pilot"].sp_lock)
    if segments[-1]["fdi"].filling is not None:
        to_tdi(segments[-1]["fdi"].close())
    if not recovered.locks:
        raise RuntimeError("zk_sync model found no lock")
    summary["sync_lock"] = recovered.locks[0]
    summary["sync_losses"] = recovered.losses
    summary["path_reports"] = reports
    summary["window_moves"] = [(windows[k][0], int(recovered.move[s])) for k, (_, s) in enumerate(windows)
                               if recovered.move[s]]
    summary["segments"] = len(segments)
    td_writer = Writer(out, "sync.txt", "sample input_sample i q symbol_start impulse move")
    for s in np.nonzero(recovered.lock)[0]:
        td_writer.row(s, recovered.input_index[s], recovered.i[s], recovered.q[s],
                      int(recovered.symbol_start[s]), int(recovered.impulse[s]), recovered.move[s])
    td_writer.close()
    for w in (fft_writer, pilot_writer, chest_writer, fdi_writer, tdi_writer, llr_writer):
        w.close()

    # viterbi per layer; a block holding an undefined step is marked undefined
    vit_writer = Writer(out, "vit.txt", "layer byte data frame_start epoch defined")
    rs_in_writer = Writer(out, "rs_in.txt", "layer byte data frame_start epoch")
    rs_writer = Writer(out, "rs_out.txt", "layer packet byte data packet_start packet_end "
                                          "frame_start epoch error defined")
    packets = [[] for _ in range(3)]
    byte_count = [0, 0, 0]
    segment_decoded = []
    for unit in segments:
        segment_decoded.append(decode_segment(unit["steps"], table, vit_replay, vit_writer,
                                              rs_in_writer, rs_writer, packets, byte_count))
        segment_decoded[-1].append(next((s[5] for s in unit["steps"][0] if s[2]), None))
    vit_writer.close()
    rs_in_writer.close()
    rs_writer.close()
    decoded = segment_decoded[0][:3]

    # multiplex frames: received frame r carries multiplex frame r - 1 - Dmax
    lag = cfg.max_ti_frames()
    ts_writer = Writer(out, "ts.txt", None)
    by_frame = [{} for _ in range(3)]
    for layer in range(len(cfg.layers)):
        for word in packets[layer]:
            by_frame[layer].setdefault(word["frame"] - 1 - lag, []).append(word)
    slot_map = np.asarray(sent.slot_map)
    ts_frames = {}
    common = set.intersection(*[set(by_frame[l]) for l in range(len(cfg.layers))])
    for g in sorted(common):
        if any(len(by_frame[l][g]) != cfg.tsp_per_frame(l) for l in range(len(cfg.layers))):
            continue
        rows, users = [], []
        count = [0, 0, 0]
        for layer in slot_map:
            if layer == 3:
                rows.append(transmitter.null_packet())
                users.append(3)
                continue
            word = by_frame[layer][g][count[layer]]
            count[layer] += 1
            rows.append(word["packet"])
            users.append(int(layer) | (4 * int(word["error"])))
        ts_frames[g] = (np.array(rows, np.uint8), users)
        for row, user in zip(rows, users):
            for k, byte in enumerate(row):
                ts_writer.row(f"{int(byte):02x}", f"{user:x}", int(k == P.TSP_BYTES - 1))
    ts_writer.close()
    summary["layer_codewords"] = [len(packets[l]) for l in range(3)]
    summary["ts_frames"] = sorted(ts_frames)
    summary["frame_tags"] = [f for unit in segments for f in unit["frames"]]
    # MER_A..C at the end of the run and every value each register took since the last lock
    summary["mer"] = list(segments[-1]["fdi"].mer)
    summary["mer_history"] = segments[-1]["fdi"].mer_history
    (out / "chain.json").write_text(json.dumps(summary, indent=1, default=str))
    return dict(summary=summary, cfg=cfg, sent=sent, decoded=decoded, packets=packets,
                ts_frames=ts_frames, windows=windows, steps=segments[0]["steps"], lag=lag,
                segments=[dict(decoded=d[:3], first_frame=d[3]) for d in segment_decoded])
