#!/usr/bin/env python3
"""Compare a tb_top run with the reference model, stage by stage.

With --accuracy, the Doppler cube that the RTL wrote is also compared with the float64 chain on the
same samples, and every --detect cell (range:Doppler) must have a record within one bin. A DDM frame
is compared with its own float64 chain here, and --ddm-angle cells (range:true Doppler bin) must have
a record at that bin whose azimuth and elevation are within bound of float64.
"""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from sgr_model import bfp, compare, stages, traffic  # noqa: E402
from sgr_model.chain import repair_aborted, run_frame  # noqa: E402
from sgr_model.ingress import BeatTable, frame_ingress  # noqa: E402
from sgr_model.params import Build, Profile, Tables  # noqa: E402
from sgr_model.repair import RepairState  # noqa: E402

HEADER_BYTES = 32
RECORD_BYTES = 16
LIMIT = 8
ACCURACY_LIMIT_DB = -70.0
U32_MAX = 0xFFFFFFFF
# Scenarios whose performance report ends with the bus bytes of every client
TRAFFIC_SCENARIOS = ("continuous", "slot_wait")
CLIENT_LINE = re.compile(r"figure client (\d+) bytes per frame (\d+) \((\d+) beats in (\d+) frames\)")
# The angle interpolation floors to 1/256 bin and the TDM twiddle index to 1/1024 turn, so a few
# steps of azimuth error against float64 are expected (the reference model's own bound).
TDM_AZIMUTH_ERROR = 8
# A DDM snapshot goes through the same angle path once its bands are taken apart, so the same bound
# holds for azimuth and elevation.
DDM_ANGLE_ERROR = 8
AMBIGUITY_FLAG = 1 << 27  # record word 0


DIGIT_VALUE = np.full(256, 255, dtype=np.uint8)
DIGIT_VALUE[ord(" ")] = 0
for _value, _char in enumerate("0123456789abcdef"):
    DIGIT_VALUE[ord(_char)] = _value
    DIGIT_VALUE[ord(_char.upper())] = _value


def recording_segments(path):
    """Lines of a recording as one (lines, width) byte array per reset segment.

    Every data line of the testbench's recordings has the same width, so each segment is cut into
    fields by column. A "# reset N" line starts segment N.
    """
    raw = Path(path).read_bytes()
    marks = []
    start = raw.find(b"# reset ")
    while start >= 0:
        if start == 0 or raw[start - 1] == ord("\n"):
            marks.append(start)
        start = raw.find(b"# reset ", start + 1)
    segments = {}
    segment = 0
    position = 0
    for mark in marks + [len(raw)]:
        block = np.frombuffer(raw, dtype=np.uint8, count=mark - position, offset=position)
        if len(block):
            width = int(np.argmax(block == ord("\n"))) + 1
            if len(block) % width or np.any(block[width - 1::width] != ord("\n")):
                raise ValueError(f"{path}: lines of unequal width in segment {segment}")
            segments[segment] = block.reshape(-1, width)
        if mark < len(raw):
            line_end = raw.index(b"\n", mark)
            segment = int(raw[mark + len(b"# reset "):line_end])
            position = line_end + 1
    return segments


def column(block, start, digits, base=16):
    """Unsigned values of a fixed-width field of at most 16 hex or 19 decimal digits."""
    values = DIGIT_VALUE[block[:, start:start + digits]]
    if np.any(values >= base):
        raise ValueError(f"field at column {start} is not a base-{base} number")
    out = np.zeros(len(block), dtype=np.uint64)
    for digit in range(digits):
        out = out * np.uint64(base) + values[:, digit]
    return out


def read_dump(path):
    """Memory dump as bytes, through the model's reader only when a line is not plain hex."""
    try:
        with open(path) as handle:
            return b"".join(bytes.fromhex(line.strip()) for line in handle)
    except ValueError:
        return compare.read_dump(path)


class Lines(list):
    """Collects the mismatch lines that the model's compare functions print."""

    def write(self, text):
        self.extend(line for line in text.splitlines() if line)

    def __bool__(self):
        return True


class Run:
    """Everything the testbench wrote, split at resets of the block."""

    def __init__(self, folder):
        self.folder = Path(folder)
        self.build = Build()
        self.refused = defaultdict(set)
        self.done = defaultdict(dict)  # segment: {frame number: slot}
        self.done_cycle = defaultdict(dict)  # segment: {frame number: cycle the testbench saw it done}
        self.chunks = defaultdict(list)  # segment: [(chunk, length, read, write)]
        self.dropped_events = defaultdict(list)
        self.profiles = defaultdict(dict)  # segment: {request: Profile}
        self.alternatives = defaultdict(dict)  # segment: {request: Profile the frame must not get}
        self.aborted = defaultdict(set)
        self.abort_chirps = defaultdict(dict)  # segment: {frame: (port, chirp) whose start overflowed}
        self.adc_sat = defaultdict(dict)  # segment: {channel: ADC_SAT}
        self.counters = {}  # segment: (DROPPED_BEATS, EXCESS_CHIRPS)
        self.repair_counts = defaultdict(dict)  # segment: {frame: (REPAIR_BURSTS, REPAIR_ZEROED)}
        self.ecc_double = defaultdict(set)  # segment: frames given a double-bit error
        self.err_status = {}  # segment: ERR_STATUS read at the end of the scenario
        self.cube_edits = defaultdict(list)  # segment: [(frame, stage, byte offset, byte)] altered in DRAM
        self.traffic = defaultdict(list)  # segment: [FrameTraffic] of complete frames in ring order
        self.untracked = defaultdict(list)  # segment: frames whose bus traffic has no fixed count
        self.refuse_invalid = defaultdict(list)  # segment: [(request, rule, CUBE_SIZE, POWER_SIZE)]
        self.scenario = None
        self.segments = 1
        for line in (self.folder / "events.txt").read_text().splitlines():
            parts = line.split()
            if not parts:
                continue
            kind, values = parts[0], parts[1:]
            if kind == "scenario":
                self.scenario = values[0]
            elif kind == "build":
                self.build = Build(num_rx=int(values[0]), range_max=int(values[1]), list_depth=int(values[2]))
            elif kind == "refuse":
                self.refused[int(values[0])].add(int(values[1]))
            elif kind == "reset":
                self.segments = int(values[0]) + 1
            elif kind == "done":
                self.done[int(values[0])][int(values[1])] = int(values[2])
                self.done_cycle[int(values[0])][int(values[1])] = int(values[3])
            elif kind == "ring":
                self.chunks[int(values[0])].append((int(values[1]), int(values[2]), int(values[3], 16),
                                                    int(values[4], 16)))
            elif kind == "profile":
                words = {0x100 + 4 * k: int(v, 16) for k, v in enumerate(values[2:])}
                self.profiles[int(values[0])][int(values[1])] = Profile.from_registers(words)
            elif kind == "alternative":
                words = {0x100 + 4 * k: int(v, 16) for k, v in enumerate(values[2:])}
                self.alternatives[int(values[0])][int(values[1])] = Profile.from_registers(words)
            elif kind == "counters":
                self.counters[int(values[0])] = (int(values[1]), int(values[2]))
            elif kind == "adc_sat":
                self.adc_sat[int(values[0])][int(values[1])] = int(values[2])
            elif kind == "abort":
                self.aborted[int(values[0])].add(int(values[1]))
            elif kind == "abort_chirp":
                self.abort_chirps[int(values[0])][int(values[1])] = (int(values[2]), int(values[3]))
            elif kind == "dropped":
                self.dropped_events[int(values[0])].append(int(values[2], 16))
            elif kind == "repair":
                self.repair_counts[int(values[0])][int(values[1])] = (int(values[2]), int(values[3]))
            elif kind == "ecc_double":
                self.ecc_double[int(values[0])].add(int(values[1]))
            elif kind == "err_status":
                self.err_status[int(values[0])] = int(values[1], 16)
            elif kind == "refuse_invalid":
                self.refuse_invalid[int(values[0])].append((int(values[1]), values[2], int(values[3], 16),
                                                            int(values[4], 16)))
            elif kind == "cube_edit":
                self.cube_edits[int(values[0])].append((int(values[1]), values[2], int(values[3], 16),
                                                        int(values[4], 16)))
        self.beats = self._split_beats()
        self.registers = self._split_registers()
        self.cube_writes = self._split_writes()

    def _split_beats(self):
        # cycle (10 digits), port, TUSER, TLAST and TDATA, channel 4p + 3 first
        blocks = recording_segments(self.folder / "adc_beats.txt")
        segments = []
        for segment in range(self.segments):
            block = blocks.get(segment, np.zeros((0, 51), dtype=np.uint8))
            if block.shape[1] != 51:
                raise ValueError(f"adc_beats.txt: lines of {block.shape[1]} bytes, expected 51")
            words = np.stack([column(block, 18 + 8 * (3 - j), 8) for j in range(4)], axis=1)
            segments.append(BeatTable(column(block, 0, 10, 10).astype(np.int64),
                                      column(block, 11, 1, 10).astype(np.int64),
                                      column(block, 13, 2).astype(np.int64),
                                      column(block, 16, 1, 10).astype(np.int64),
                                      words.astype(np.uint32)))
        return segments

    def _split_registers(self):
        # Tables survive a reset and registers do not, so each segment starts from the tables alone.
        # A "# tables <segment> <request>" line keeps the tables as they are for that frame request,
        # for a test that writes a bank again after its frame has finished.
        segments = []
        words = {}
        self.table_words = defaultdict(dict)  # segment: {request: table words}
        for line in (self.folder / "registers.txt").read_text().splitlines():
            if line.startswith("# reset"):
                segments.append(dict(words))
                words = {k: v for k, v in words.items() if k >= 0x4000}
                continue
            if line.startswith("# tables"):
                _, _, segment, request = line.split()
                self.table_words[int(segment)][int(request)] = {k: v for k, v in words.items() if k >= 0x4000}
                continue
            offset, value = line.split()
            words[int(offset, 16)] = int(value, 16)
        segments.append(words)
        return segments

    def _split_writes(self):
        """Cube writer beats per segment as (addresses, data bytes, strobes) in write order."""
        # AWID, address (10 digits), strobes (8) and data (64, lowest address first)
        blocks = recording_segments(self.folder / "axi_writes.txt")
        segments = []
        for segment in range(self.segments):
            block = blocks.get(segment, np.zeros((0, 87), dtype=np.uint8))
            if block.shape[1] != 87:
                raise ValueError(f"axi_writes.txt: lines of {block.shape[1]} bytes, expected 87")
            block = block[column(block, 0, 1, 10) == 0]
            nibbles = DIGIT_VALUE[block[:, 22:86]].reshape(-1, 32, 2)
            if np.any(nibbles >= 16):
                raise ValueError("axi_writes.txt: data is not hex")
            segments.append((column(block, 2, 10).astype(np.int64), nibbles[:, :, 0] * 16 + nibbles[:, :, 1],
                             column(block, 13, 8).astype(np.int64)))
        return segments


def sequencer_for(profile, refused, profiles, requests=None):
    """Grants every request the testbench did not mark as refused, with its committed profile.

    The request of each granted frame number goes into requests when it is given.
    """
    state = {"number": 0}

    def sequencer(request):
        chosen = profiles.get(request, profile)
        if request in refused:
            return False, None, chosen
        number = state["number"]
        state["number"] = (number + 1) & 0xFFFF
        if requests is not None:
            requests[number] = request
        return True, number, chosen

    return sequencer


def cube_runs(writes, cube_bases, region):
    """Split cube-writer beats into one run per frame, in frame order.

    A frame writes every beat of its cube exactly once, so a change of slot or a beat written a
    second time starts the next frame. Returns a list of (slot, offsets, data, partial strobes,
    strobes).
    """
    addr, data, strobe = writes
    slot = np.full(len(addr), -1, dtype=np.int64)
    for s, base in enumerate(cube_bases):
        slot[(addr >= base) & (addr < base + region)] = s
    inside = slot >= 0
    addr, data, strobe, slot = addr[inside], data[inside], strobe[inside], slot[inside]
    offset = addr - np.array(cube_bases, dtype=np.int64)[slot] if len(addr) else addr

    starts = []
    current = None
    seen = set()
    for index, (s, o) in enumerate(zip(slot.tolist(), offset.tolist())):
        if s != current or o in seen:
            starts.append(index)
            current = s
            seen = set()
        seen.add(o)
    bounds = zip(starts, starts[1:] + [len(addr)])
    return [(int(slot[first]), offset[first:end], data[first:end], int(np.sum(strobe[first:end] != 0xFFFFFFFF)),
             strobe[first:end])
            for first, end in bounds]


def cube_image(offsets, data, size):
    """Bytes of one cube from its written beats, and the number of bytes written inside it."""
    if np.any(offsets % 32):
        raise ValueError("cube write not aligned to a beat")
    inside = offsets < size
    image = np.zeros((size // 32, 32), dtype=np.uint8)
    image[offsets[inside] // 32] = data[inside]
    written = int(np.sum(inside)) * 32
    return image.tobytes(), written, len(offsets) * 32 - written


def ring_frames(run, segment):
    """Frames read out of the ring by the testbench, in ring order: [(header words, records)]."""
    data = b""
    for chunk, length, _, _ in run.chunks[segment]:
        if length:
            data += bytes(compare.read_dump(run.folder / f"ring_{chunk}.hex"))[:length]
    frames = []
    position = 0
    while position + HEADER_BYTES <= len(data):
        header = list(np.frombuffer(data[position:position + HEADER_BYTES], dtype="<u4").astype(np.int64))
        count = int(header[1])
        position += HEADER_BYTES
        body = data[position:position + count * RECORD_BYTES]
        records = [list(np.frombuffer(body[i:i + RECORD_BYTES], dtype="<u4").astype(np.int64))
                   for i in range(0, len(body), RECORD_BYTES)]
        position += count * RECORD_BYTES
        frames.append((header, records))
    return frames


def is_ddm(profile):
    return bool(getattr(profile, "mimo", 0))


def ddm_shape(profile):
    """Band count M and fold size F of a DDM profile."""
    bands = 1 << profile.ddm_bands
    return bands, profile.loops // bands


def unfold(stored, profile):
    """Fold-major rows (row j * M + m) of a DDM plane back to Doppler bin order (bin m * F + j)."""
    bands, fold = ddm_shape(profile)
    n, _, channels = stored.shape
    return stored.reshape(n, fold, bands, channels).transpose(0, 2, 1, 3).reshape(n, bands * fold, channels)


class RtlCube:
    """Doppler cube and power map as the RTL wrote them, in the model's array shapes.

    A DDM cube is given in Doppler bin order, (range, L, NUM_RX), and its power map is (range, F).
    """

    def __init__(self, observed, profile, build):
        if is_ddm(profile):
            shape = (profile.n, profile.loops, build.num_rx)
            if profile.compress:
                blocks = np.frombuffer(observed["doppler_cube_bytes"], dtype=np.uint8)
                re, im = bfp.decode_cube(blocks.reshape(profile.n, -1, 32))[:2]
                re, im = re.reshape(shape), im.reshape(shape)
            else:
                re, im = stages.unpack_samples(observed["doppler_cube_bytes"], shape)
            self.doppler_cube = (unfold(re, profile), unfold(im, profile))
            self.power = np.frombuffer(observed["power_bytes"], dtype="<u4").reshape(profile.n, -1)
            return
        shape = (profile.n, profile.loops, build.num_vch)
        if profile.compress:
            blocks = np.frombuffer(observed["doppler_cube_bytes"], dtype=np.uint8)
            self.doppler_cube = bfp.decode_cube(blocks.reshape(shape[:2] + (build.num_vch // 16, 32)))[:2]
        else:
            self.doppler_cube = stages.unpack_samples(observed["doppler_cube_bytes"], shape)
        self.power = np.frombuffer(observed["power_bytes"], dtype="<u4").reshape(profile.n, profile.loops)


def ddm_float_chain(samples_re, samples_im, profile, tables, build):
    """float64 range and Doppler transforms of a DDM frame, (range, Doppler bin, rx), and the folded power.

    Written apart from the reference model: exact mean for DC removal, numpy FFTs, the table windows
    as fractions, the scaling bits as powers of two.
    """
    from sgr_model.reference import FloatFrame

    n, loops = profile.n, profile.loops
    bands, fold = ddm_shape(profile)
    x = np.asarray(samples_re, dtype=np.float64) + 1j * np.asarray(samples_im, dtype=np.float64)
    range_window = tables.range_window[profile.rwin_bank][:n] / 32768.0
    doppler_window = tables.doppler_window[profile.dwin_bank][:loops] / 32768.0
    range_gain = 2.0 ** -bin(profile.range_scale & (n - 1)).count("1")
    doppler_gain = 2.0 ** -bin(profile.doppler_scale & (loops - 1)).count("1")
    y = x - x.mean(axis=-1, keepdims=True)
    cube = (np.fft.fft(y * range_window, axis=-1) * range_gain).transpose(2, 0, 1)
    dop = np.fft.fft(cube * doppler_window[None, :, None], axis=1) * doppler_gain
    power = (np.abs(dop.reshape(n, bands, fold, -1)) ** 2).sum(axis=(1, 3)) / 2.0 ** profile.power_shift
    return FloatFrame(cube, dop, power)


def ddm_float_angle(doppler_cube, r, d, profile, tables, build):
    """Azimuth and elevation in 1/256 bin of the strongest float64 peak of true Doppler bin d.

    Transmitter k of band b sits at bin d + b F. Enabled channels are calibrated and placed on the
    grid in ascending order, the FFTs are float and the peak is refined with the quadratic rule.
    """
    bands, fold = ddm_shape(profile)
    chan_map = tables.chan_map[profile.map_bank]
    cal = (np.asarray(tables.cal_re[profile.cal_bank], dtype=np.float64)
           + 1j * np.asarray(tables.cal_im[profile.cal_bank], dtype=np.float64)) / 16384.0
    grid = np.zeros((16, 64), dtype=np.complex128)
    for v in range(build.num_vch):
        tx, x = divmod(v, build.num_rx)
        entry = int(chan_map[v])
        if not (profile.tx_enable >> tx) & 1 or not entry & 0x8000:
            continue
        sample = doppler_cube[r, (d + profile.tx_band[tx] * fold) % profile.loops, x]
        grid[(entry >> 8) & 0xF, entry & 0x3F] = sample * cal[v]
    q = np.abs(np.fft.fft2(grid)) ** 2
    ke, ka = np.unravel_index(np.argmax(q), q.shape)

    def offset(a, b, c):
        return 0.0 if 2 * b - a - c == 0 else 128.0 * (c - a) / (2 * b - a - c)

    azimuth = (ka if ka < 32 else ka - 64) * 256 + offset(q[ke, (ka - 1) % 64], q[ke, ka], q[ke, (ka + 1) % 64])
    elevation = (ke if ke < 8 else ke - 16) * 256 + offset(q[(ke - 1) % 16, ka], q[ke, ka], q[(ke + 1) % 16, ka])
    return azimuth, elevation


def signed16(value):
    return ((int(value) & 0xFFFF) ^ 0x8000) - 0x8000


def check_ddm_angles(frame, tables, build, result, records, cells, out):
    """Records of targets at their true Doppler bin, azimuth and elevation against float64."""
    profile = frame.profile
    reference = ddm_float_chain(frame.re, frame.im, profile, tables, build)
    count = 0
    for r, d in cells:
        d %= profile.loops
        want_az, want_el = ddm_float_angle(reference.doppler_cube, r, d, profile, tables, build)
        found = [words for words in records if int(words[0]) & 0x3FF == r and (int(words[0]) >> 24) & 1 == 0
                 and (int(words[0]) >> 16) & 0xFF == d]
        model = [words for words in result.records if int(words[0]) & 0x3FF == r
                 and (int(words[0]) >> 24) & 1 == 0 and (int(words[0]) >> 16) & 0xFF == d]
        model_text = (f"model {signed16(model[0][1])}, {signed16(int(model[0][1]) >> 16)}" if model
                      else "model has no record")
        if not found:
            bins = sorted((int(w[0]) >> 16) & 0xFF for w in records if int(w[0]) & 0x3FF == r)
            out(f"target {r}:{d} has no record at its true Doppler bin, records in range {r} at bins {bins}; "
                f"{model_text}")
            count += 1
            continue
        azimuth, elevation = signed16(found[0][1]), signed16(int(found[0][1]) >> 16)
        print(f"figure frame {frame.number} target {r}:{d}: azimuth {azimuth}, elevation {elevation} (1/256 bin), "
              f"float64 {want_az:.1f}, {want_el:.1f}, {model_text}")
        if abs(azimuth - want_az) > DDM_ANGLE_ERROR or abs(elevation - want_el) > DDM_ANGLE_ERROR:
            out(f"target {r}:{d} azimuth {azimuth} elevation {elevation}, float64 {want_az:.1f} {want_el:.1f}, "
                f"bound {DDM_ANGLE_ERROR}")
            count += 1
    return count


def check_ambiguous(result, records, ranges, out):
    """The model flags a record in each named range bin, and the RTL's records there carry the same flag."""
    count = 0
    for r in ranges:
        model = [int(w[0]) for w in result.records if int(w[0]) & 0x3FF == r]
        flagged = [w for w in model if w & AMBIGUITY_FLAG]
        print(f"figure frame {result.frame_number} range {r}: {len(model)} model records, {len(flagged)} with the "
              f"ambiguity flag, {sum(1 for w in records if int(w[0]) & 0x3FF == r and int(w[0]) & AMBIGUITY_FLAG)} "
              f"flagged by the RTL")
        if not flagged:
            out(f"range {r}: the model flags no record as ambiguous, so the scene misses the flag")
            count += 1
    return count


def check_accuracy(frame, tables, build, observed, out):
    """RTL Doppler cube against the float64 chain, rms error below the strongest cell."""
    from sgr_model.reference import accuracy, float_chain  # scipy takes seconds to import

    if is_ddm(frame.profile):
        reference = ddm_float_chain(frame.re, frame.im, frame.profile, tables, build)
    else:
        reference = float_chain(frame.re, frame.im, frame.profile, tables, build)
    figures = accuracy(RtlCube(observed, frame.profile, build), reference)
    print(f"figure frame {frame.number} RTL {figures.report()}")
    # A nan figure fails too.
    if not figures.cube_error_db <= ACCURACY_LIMIT_DB:
        out(f"accuracy {figures.cube_error_db:.1f} dB, limit {ACCURACY_LIMIT_DB:.0f} dB")
        return 1
    return 0


def check_detected(cells, seen, loops, out):
    """Every expected cell has a record within one range bin and one Doppler bin, with wrap."""
    missing = 0
    for r, d in cells:
        hit = any(abs(rr - r) <= 1 and min((dd - d) % loops, (d - dd) % loops) <= 1 for rr, dd, _ in seen)
        if not hit:
            out(f"target at range {r} Doppler {d} not detected")
            missing += 1
    if cells:
        print(f"figure targets {' '.join(f'{r}:{d}' for r, d in cells)} "
              f"{'all detected' if not missing else f'{missing} missed'}")
    return missing


def check_distinct(result, other, out):
    """The frame's profile and the one it must not get give different detections."""
    expected = [(d.range_bin, d.doppler_bin, d.power) for d in result.detections]
    alternative = [(d.range_bin, d.doppler_bin, d.power) for d in other.detections]
    print(f"figure frame {result.frame_number}: {len(expected)} detections with its profile, "
          f"{len(alternative)} with the other one")
    if expected == alternative:
        out("both profiles give the same detections, so the records cannot tell which one the frame got")
        return 1
    return 0


def check_ecc_double_header(entry, result, out):
    """Header of a frame whose data took a double-bit error: number, shape, slot, magic, ecc_double."""
    if entry is None:
        out("no header in the ring")
        return 1
    header = [int(w) for w in entry[0]]
    expected = result.header
    count = 0
    for index, name, mask in ((0, "frame", 0xFFFFFFFF), (5, "profile and slot", 0x3FF), (7, "magic", 0xFFFFFFFF)):
        if header[index] & mask != expected[index] & mask:
            out(f"header {name} expected 0x{expected[index] & mask:08x} observed 0x{header[index] & mask:08x}")
            count += 1
    if not header[4] & stages.error_mask("ecc_double"):
        out(f"header errors 0x{header[4]:08x} without ecc_double")
        count += 1
    return count


def record_at(records, cell, loops):
    """First-peak record within one bin of (range, Doppler), the closest one, or None."""
    r, d = cell
    best = None
    for words in records:
        w0 = int(words[0])
        if (w0 >> 24) & 1:
            continue
        rr, dd = w0 & 0x3FF, (w0 >> 16) & 0xFF
        distance = abs(rr - r) + min((dd - d) % loops, (d - dd) % loops)
        if abs(rr - r) <= 1 and min((dd - d) % loops, (d - dd) % loops) <= 1:
            if best is None or distance < best[0]:
                best = (distance, words)
    return None if best is None else best[1]


def report_snr(number, cells, records, loops):
    """SNR of the record of each expected cell, in dB (the record holds log2 in 1/16 steps)."""
    for cell in cells:
        words = record_at(records, cell, loops)
        if words is None:
            print(f"figure frame {number} target {cell[0]}:{cell[1]} no record")
            continue
        snr = int(words[2]) & 0xFFFF
        print(f"figure frame {number} target {cell[0]}:{cell[1]} record at {int(words[0]) & 0x3FF}:"
              f"{(int(words[0]) >> 16) & 0xFF} SNR {snr} ({snr / 16 * 10 * np.log10(2):.1f} dB)")


def check_edges(result, out):
    """The model finds detections in the first and last Gr + Tr rows, so the range edges are reached."""
    profile = result.profile
    edge = profile.cfar_gr + profile.cfar_tr
    rows = [det.range_bin for det in result.detections]
    first = sum(1 for r in rows if r < edge)
    last = sum(1 for r in rows if r >= profile.n - edge)
    print(f"figure frame {result.frame_number} Gr {profile.cfar_gr} Tr {profile.cfar_tr} mode {profile.cfar_mode}: "
          f"{first} detections in rows 0 to {edge - 1}, {last} in rows {profile.n - edge} to {profile.n - 1}, "
          f"{len(rows)} in all")
    if first == 0 or last == 0:
        out(f"no detection in the first or the last {edge} rows, the scene misses a range edge")
        return 1
    return 0


def scene_interferers(path):
    """Interferer lines of a scene: (frame, chirp, start, length, amplitude dBFS, port mask)."""
    items = []
    for line in Path(path).read_text().splitlines():
        parts = line.split()
        if parts and parts[0] == "interferer":
            items.append((int(parts[1]), int(parts[2]), int(parts[3]), int(parts[4]), float(parts[5]),
                          int(parts[6], 16)))
    return items


def interference(items, number, shape):
    """The interfering chirps of one frame as the transceiver models add them, before rounding."""
    chirps, num_rx, n = shape
    out = np.zeros(shape, dtype=np.complex128)
    for frame, chirp, start, length, amplitude, ports in items:
        if (frame >= 0 and frame != number) or chirp >= chirps:
            continue
        k = np.arange(start, min(start + length, n))
        t = (k - start).astype(np.float64)
        for rx in range(num_rx):
            if (ports >> (rx // 4)) & 1:
                phase = np.pi * t * t / length + 0.3 * rx
                out[chirp, rx, k] += 32768.0 * 10 ** (amplitude / 20) * np.exp(1j * phase)
    return out


def check_repair_figure(frame, tables, build, observed, scene, result, out):
    """RTL Doppler cube (repair on) and the model with repair off, both against the clean float64 chain.

    The clean samples are the recorded ones less the interfering chirps of the scene, so only
    rounding remains of them.
    """
    from sgr_model.reference import accuracy, float_chain

    recorded = frame.re + 1j * frame.im
    clean = recorded - interference(scene_interferers(scene), frame.number, recorded.shape)
    reference = float_chain(clean.real, clean.imag, frame.profile, tables, build)
    repaired = accuracy(RtlCube(observed, frame.profile, build), reference)
    plain = run_frame(frame.re, frame.im, frame.profile.copy(repair_en=0), tables, build, frame.number)
    unrepaired = accuracy(plain, reference)
    model = accuracy(result, reference)
    print(f"figure frame {frame.number} Doppler cube rms error against the clean float64 chain: "
          f"{repaired.cube_error_db:.1f} dB with repair on (RTL), {model.cube_error_db:.1f} dB (model), "
          f"{unrepaired.cube_error_db:.1f} dB with repair off (model); magnitude map {repaired.map_error_db:.1f} dB "
          f"with repair on (RTL), {unrepaired.map_error_db:.1f} dB off; {result.repair.runs} runs, "
          f"{result.repair.zeroed_count} samples zeroed")
    if not repaired.cube_error_db < unrepaired.cube_error_db:
        out("repair does not bring the Doppler cube closer to the clean float64 chain")
        return 1
    return 0


def check_tdm_angle(frame, tables, build, result, records, cell, out):
    """Azimuth of the record at cell against the float64 chain with exact TDM-MIMO correction."""
    from sgr_model.reference import float_azimuth, float_chain

    profile = frame.profile
    reference = float_chain(frame.re, frame.im, profile.copy(tdm_en=1), tables, build)
    want = float_azimuth(reference.doppler_cube, cell[0], cell[1], tables.chan_map[profile.map_bank])
    words = record_at(records, cell, profile.loops)
    model = [a.peaks[0].azimuth for det, a in zip(result.detections, result.angles)
             if (det.range_bin, det.doppler_bin) == tuple(cell)]
    if words is None:
        out(f"no record at {cell[0]}:{cell[1]} for the azimuth")
        return 1
    azimuth = ((int(words[1]) & 0xFFFF) ^ 0x8000) - 0x8000
    print(f"figure frame {frame.number} tdm_en {profile.tdm_en} tdm_step {profile.tdm_step}: azimuth {azimuth}/256 bin, "
          f"model {model[0] if model else 'none'}, float64 with exact correction {want:.1f} "
          f"(error {azimuth - want:+.1f})")
    count = 0
    if model and azimuth != model[0]:
        out(f"azimuth {azimuth}, model {model[0]}")
        count += 1
    if profile.tdm_en and abs(azimuth - want) > TDM_AZIMUTH_ERROR:
        out(f"azimuth with TDM-MIMO correction {abs(azimuth - want):.1f}/256 bin from float64, "
            f"bound {TDM_AZIMUTH_ERROR}")
        count += 1
    if not profile.tdm_en and abs(azimuth - want) <= TDM_AZIMUTH_ERROR:
        out("azimuth without TDM-MIMO correction is as close to float64 as a corrected one")
        count += 1
    return count


def check_list_overflow(result, build, out):
    """The model's frame must overflow the list, so that the test exercises the dropped count."""
    print(f"figure frame {result.header[0]}: {len(result.detections) + result.dropped} detections, "
          f"{len(result.detections)} kept, {result.dropped} dropped")
    if len(result.detections) != build.list_depth or result.dropped == 0:
        out(f"list not overflowed: {len(result.detections)} kept, {result.dropped} dropped, "
            f"list depth {build.list_depth}")
        return 1
    return 0


def check_err_list_overflow(run, segment, overflowed, report):
    """ERR_STATUS.list_overflow at the end of the run against the model's frames."""
    if segment not in run.err_status:
        report(f"segment {segment}: ERR_STATUS was not recorded")
        return 1
    observed = bool(run.err_status[segment] & stages.error_mask("list_overflow"))
    bad = int(observed != overflowed)
    report(f"segment {segment}: ERR_STATUS {run.err_status[segment]:08x}, list_overflow {int(observed)}"
           f"{f', expected {int(overflowed)}' if bad else ' matches'}")
    return bad


def check_err_cube_format(run, segment, expected, report):
    """ERR_STATUS.cube_format at the end of the run, set only by a compressed block read with a bad exponent."""
    observed = bool(run.err_status[segment] & stages.error_mask("cube_format"))
    if observed == expected:
        return 0
    report(f"segment {segment}: ERR_STATUS {run.err_status[segment]:08x}, cube_format {int(observed)}, "
           f"expected {int(expected)}")
    return 1


def cube_reads(edits):
    """The model's view of compressed cube bytes that the testbench altered in DRAM before they were read.

    edits lists (stage, byte offset in the cube, byte), stage "range" for a change made before the
    Doppler engine read the plane and "doppler" for one made before the angle engine's reads.
    """
    if not edits:
        return None

    def reads(stage, blocks):
        flat = blocks.reshape(-1).copy()
        for edit_stage, offset, value in edits:
            if edit_stage == stage:
                flat[offset] = value
        return flat.reshape(blocks.shape)

    return reads


def check_overflow_abort(run, segment, frame, cube_run, ring, state, report):
    """A frame that the test saw aborted by the chirp start that overflowed.

    The model walks such a frame as if it went on, or until a later frame start aborts it, so the
    chirps that pass the repair unit are those closed on every port before that chirp start. Its
    samples may reach DRAM only from those chirps and only in its own run. Beats with zero strobes
    carry nothing.
    """
    build = run.build
    number = frame.number
    port, chirp = run.abort_chirps[segment][number]
    loops = frame.profile.loops
    plane = frame.profile.plane_bytes(build)
    if not 0 <= chirp < loops * build.num_tx or frame.started[chirp, port] < 0:
        report(f"segment {segment} frame {number}: chirp {chirp} never started on port {port}")
        return 1
    cycle = int(frame.started[chirp, port])
    passed = frame.received_before(cycle)
    aborted = repair_aborted(frame.re, frame.im, passed, frame.profile, state)
    beats = carried = late = 0
    if cube_run is not None:
        offsets, strobes = cube_run[1], cube_run[4]
        beats = len(offsets)
        inside = offsets[strobes != 0] % plane
        # A raw beat holds eight channels and a compressed one a block of sixteen
        channels_per_beat = 16 if frame.profile.compress else 8
        row_bytes = plane // loops
        channel = inside % row_bytes // 32 * channels_per_beat + channels_per_beat - 1
        last_chirp = inside // row_bytes * build.num_tx + channel // build.num_rx
        carried = len(inside)
        late = int(np.sum(last_chirp >= passed))
    report(f"segment {segment} frame {number}: aborted by chirp {chirp} on port {port} in cycle {cycle}, "
           f"chirps closed on every port before it {passed}, repair runs in them {aborted.runs}, "
           f"cube beats {beats}, with samples {carried}")
    failures = 0
    if late:
        report(f"segment {segment} frame {number}: {late} cube beats carry chirps not closed before the abort")
        failures += 1
    if number in run.done[segment] or number in ring:
        report(f"segment {segment} frame {number}: aborted, but "
               f"{'reported done' if number in run.done[segment] else 'its header is in the ring'}")
        failures += 1
    return failures


def check_refusals(run, segment, words, cube_bases, report):
    """Every profile the testbench expects refused as invalid is refused by the model's grant rule."""
    from sgr_model.params import regions_valid

    failures = 0
    power_bases = [words.get(0x064, 0) | words.get(0x068, 0) << 32, words.get(0x06C, 0) | words.get(0x070, 0) << 32]
    ring_base = words.get(0x078, 0) | words.get(0x07C, 0) << 32
    for request, rule, cube_size, power_size in run.refuse_invalid[segment]:
        profile = run.profiles[segment].get(request)
        valid = profile is not None and profile.is_valid(run.build) and regions_valid(
            profile, run.build, cube_bases, cube_size, power_bases, power_size, ring_base, words.get(0x080, 0))
        report(f"segment {segment} request {request}: {rule} refused by the testbench, "
               f"{'granted' if valid else 'refused'} by the model")
        if request not in run.refused[segment]:
            report(f"segment {segment} request {request}: {rule} not marked refused")
            failures += 1
        failures += int(valid)
    return failures


def check_segment(run, segment, report):
    words = run.registers[segment]
    build = run.build
    profile = Profile.from_registers(words)
    tables = Tables.from_registers(words, build)
    cube_bases = [words.get(0x050, 0) | words.get(0x054, 0) << 32, words.get(0x058, 0) | words.get(0x05C, 0) << 32]
    region = words.get(0x060, 0)

    request_of = {}
    sequencer = sequencer_for(profile, run.refused[segment], run.profiles[segment], request_of)
    tables_at = {request: Tables.from_registers(table_words, build)
                 for request, table_words in run.table_words[segment].items()}
    framed = frame_ingress(run.beats[segment], build, sequencer)
    granted = [f for f in framed.frames if f.granted]
    complete = framed.complete()
    report(f"segment {segment}: {len(framed.frames)} frame requests, {len(granted)} granted, "
           f"{len(complete)} complete, {len(run.done[segment])} done in the block")

    failures = 0
    failures += check_refusals(run, segment, words, cube_bases, report)
    runs = cube_runs(run.cube_writes[segment], cube_bases, region)
    ring = {int(header[0]): (header, records) for header, records in ring_frames(run, segment)}

    # Each granted frame owns the next run, except an aborted frame, which owns a short run or none.
    run_of = {}
    aborted_run_of = {}
    position = 0
    for frame in granted:
        size = frame.profile.cube_bytes(build)
        if frame.status == "aborted" or frame.number in run.aborted[segment]:
            if position < len(runs) and len(runs[position][1]) * 32 < size:
                aborted_run_of[frame.number] = position
                position += 1
            continue
        run_of[frame.number] = position if position < len(runs) else None
        position += 1

    # The repair state of every channel carries from one frame to the next, so every frame runs
    # through the model in order, including those that are not compared. An aborted frame passes the
    # chirps that every port closed before the abort.
    state = RepairState(build.num_rx)
    overflowed = False
    cube_format = False
    for frame in framed.frames:
        if frame.granted and frame.status != "complete":
            run.untracked[segment].append(f"frame {frame.number} {frame.status}")
        # The overflow decides which chirps passed, also for a frame that a later frame start ends
        # in the model
        if frame.granted and frame.number in run.abort_chirps[segment]:
            if frame.status == "complete":
                run.untracked[segment].append(f"frame {frame.number} aborted by an overflow")
            index = aborted_run_of.get(frame.number)
            failures += check_overflow_abort(run, segment, frame, runs[index] if index is not None else None,
                                             ring, state, report)
            continue
        if frame.granted and frame.status == "aborted":
            passed = frame.received()
            aborted = repair_aborted(frame.re, frame.im, passed, frame.profile, state)
            report(f"segment {segment} frame {frame.number}: aborted after {passed} chirps, repair "
                   f"{'on' if frame.profile.repair_en else 'off'}, {aborted.runs} runs, "
                   f"{aborted.zeroed_count} samples zeroed in them")
            if frame.number not in run.aborted[segment]:
                report(f"segment {segment} frame {frame.number}: aborted in the model, not by the test")
                failures += 1
            if frame.number in ring:
                report(f"segment {segment} frame {frame.number}: aborted, but its header is in the ring")
                failures += 1
            continue
        if frame.status != "complete":
            continue
        number = frame.number
        frame_tables = tables_at.get(request_of.get(number), tables)
        slot = runs[run_of[number]][0] if run_of.get(number) is not None else run.done[segment].get(number, 0)
        extra = stages.error_mask("ecc_double") if number in run.ecc_double[segment] else 0
        reads = cube_reads([edit[1:] for edit in run.cube_edits[segment] if edit[0] == number])
        alternative = run.alternatives[segment].get(request_of.get(number))
        # A late flag raised after the frame was reported done came after its header was formed, so
        # it sets ERR_STATUS alone.
        done_at = run.done_cycle[segment].get(number)
        errors = frame.errors if done_at is None else frame.errors_before(done_at + 1)
        for cycle, flag in frame.late_flags:
            if done_at is not None and cycle > done_at:
                report(f"segment {segment} frame {number}: {stages.error_names(flag)[0]} in cycle {cycle}, after the "
                       f"frame was done in cycle {done_at}, left out of its header")
        if alternative is not None:
            other = run_frame(frame.re, frame.im, alternative, frame_tables, build, number, errors, extra,
                              frame.adc_sat, slot=slot, repair_state=state.copy(), cube_reads=reads)
        result = run_frame(frame.re, frame.im, frame.profile, frame_tables, build, number, errors, extra,
                           frame.adc_sat, slot=slot, repair_state=state, cube_reads=reads)
        cube_format |= bool(result.errors & stages.error_mask("cube_format"))
        if number in run.aborted[segment]:
            run.untracked[segment].append(f"frame {number} aborted by the test")
        else:
            run.traffic[segment].append(traffic.FrameTraffic(frame.profile, len(result.detections),
                                                             len(result.records)))
        if reads is not None and result.doppler_blocks is not None:
            # The dump is taken after the edits, so they are expected in it
            result.doppler_blocks = reads("doppler", result.doppler_blocks)
        if number in run.done[segment] and run.done[segment][number] != slot:
            report(f"segment {segment} frame {number}: cube written to slot {slot}, testbench saw slot "
                   f"{run.done[segment][number]}")
            failures += 1
        if number in run.aborted[segment]:
            report(f"segment {segment} frame {number}: aborted by the test, "
                   f"{'reported done' if number in run.done[segment] else 'not reported done'}, "
                   f"{'header in the ring' if number in ring else 'no header'}")
            failures += number in run.done[segment] or number in ring
            continue
        if segment < run.segments - 1 and all(k < number for k in run.done[segment]):
            report(f"segment {segment} frame {number}: cut short by the reset that ends the segment")
            continue
        cube_bytes = frame.profile.cube_bytes(build)
        lines = Lines()
        out = lines.append
        count = 0

        # A double-bit error corrupts the data as read, so only the header is checked
        if number in run.ecc_double[segment]:
            count += check_ecc_double_header(ring.get(number), result, out)
            report(f"segment {segment} frame {number}: double-bit ECC error, header "
                   f"{'matches' if count == 0 else 'differs'}")
            for line in lines:
                report(f"  {line}")
            failures += count
            continue

        # repair counts read after the frame's last chirp
        if number in run.repair_counts[segment]:
            expected = (min(result.repair.runs, U32_MAX), min(result.repair.zeroed_count, U32_MAX))
            observed = run.repair_counts[segment][number]
            print(f"figure frame {number} REPAIR_BURSTS {observed[0]} REPAIR_ZEROED {observed[1]}, "
                  f"model {expected[0]} {expected[1]}")
            if observed != expected:
                out(f"REPAIR_BURSTS, REPAIR_ZEROED {observed}, expected {expected}")
                count += 1

        # range cube as written
        index = run_of[number]
        if index is not None:
            slot, offsets, data, bad_strobes, _ = runs[index]
            image, written, outside = cube_image(offsets, data, cube_bytes)
            if written != cube_bytes or outside:
                out(f"range_cube {written} bytes written, expected {cube_bytes}, {outside} bytes past the cube")
                count += 1
            if bad_strobes:
                out(f"range_cube {bad_strobes} beats with partial strobes")
                count += 1
            count += compare.compare_frame(result, {"range_cube_bytes": image}, LIMIT, lines)
        else:
            out("range_cube no cube writes seen")
            count += 1

        # Doppler cube and power map
        if number in run.done[segment]:
            doppler = run.folder / f"doppler_{segment}_{number}.hex"
            power = run.folder / f"power_{segment}_{number}.hex"
            # The dump may run past a compressed cube into the rest of the slot
            observed = {"doppler_cube_bytes": bytes(read_dump(doppler))[:cube_bytes],
                        "power_bytes": bytes(read_dump(power))}
            count += compare.compare_frame(result, observed, LIMIT, lines)
            if run.accuracy:
                count += check_accuracy(frame, frame_tables, build, observed, out)
            if run.repair_scene:
                count += check_repair_figure(frame, frame_tables, build, observed, run.repair_scene, result, out)
        else:
            out("frame never reported done")
            count += 1

        # detections, records and header from the ring
        if number in ring:
            header, records = ring[number]
            # A DDM record carries j + q* F, and the list holds the fold cell j
            cells = ddm_shape(frame.profile)[1] if is_ddm(frame.profile) else 1 << 8
            seen = [(int(r[0]) & 0x3FF, (int(r[0]) >> 16) & 0xFF, int(r[3])) for r in records
                    if not (int(r[0]) >> 24) & 1]
            expected = [(d.range_bin, d.doppler_bin % cells, d.power) for d in result.detections]
            listed = [(r, d % cells, p) for r, d, p in seen]
            count += compare.compare_words_generic("detection", expected, listed, LIMIT, lines)
            count += check_detected(run.detect, seen, frame.profile.loops, out)
            count += compare.compare_frame(result, {"records": records, "header": header}, LIMIT, lines)
            if run.snr:
                report_snr(number, run.detect, records, frame.profile.loops)
            if run.tdm_cell:
                count += check_tdm_angle(frame, frame_tables, build, result, records, run.tdm_cell, out)
            if run.ddm_cells and is_ddm(frame.profile):
                count += check_ddm_angles(frame, frame_tables, build, result, records, run.ddm_cells, out)
            if run.ambiguous and is_ddm(frame.profile):
                count += check_ambiguous(result, records, run.ambiguous, out)
        else:
            out("no header in the ring")
            count += 1

        if alternative is not None:
            count += check_distinct(result, other, out)
        if run.edges:
            count += check_edges(result, out)
        if run.list_overflow:
            count += check_list_overflow(result, build, out)
            overflowed |= result.dropped > 0

        status = "matches" if count == 0 else f"{count} mismatches"
        report(f"segment {segment} frame {number}: {len(result.detections)} detections, "
               f"{len(result.records)} records, errors {','.join(stages.error_names(result.errors)) or '-'}, "
               f"{status}")
        for line in lines:
            report(f"  {line}")
        failures += count

    # ADC_SAT holds the counts of the last frame received
    last = granted[-1] if granted else None
    if run.adc_sat[segment] and last is not None and any(f is last for f in complete) and last.number not in run.aborted[segment]:
        expected = [int(x) & 0xFFFF for x in last.adc_sat]
        observed = [run.adc_sat[segment].get(x) for x in range(build.num_rx)]
        bad = compare.compare_words_generic("ADC_SAT", expected, observed, LIMIT, Lines())
        report(f"segment {segment}: ADC_SAT of frame {last.number} "
               f"{'matches' if not bad else f'expected {expected} observed {observed}'}")
        failures += bad

    if segment in run.counters:
        expected = (framed.dropped_beats, framed.excess_chirps)
        bad = int(run.counters[segment] != expected)
        report(f"segment {segment}: DROPPED_BEATS and EXCESS_CHIRPS {run.counters[segment]}"
               f"{', expected ' + str(expected) if bad else ' match'}")
        failures += bad

    if run.list_overflow:
        failures += check_err_list_overflow(run, segment, overflowed, report)
    if segment in run.err_status:
        failures += check_err_cube_format(run, segment, cube_format, report)

    extra = sorted(set(run.done[segment]) - {f.number for f in complete})
    if extra:
        report(f"segment {segment}: frames {extra} done in the block but not complete in the model")
        failures += len(extra)
    return failures


def client_lines(run):
    """The "figure client" lines of the run's log as {client: (bytes per frame, beats, frames)}.

    A line that starts like one and does not parse is returned under the key None.
    """
    log = run.folder / "sim.log"
    lines = {}
    if not log.exists():
        return lines
    for line in log.read_text(errors="replace").splitlines():
        if not line.startswith("figure client"):
            continue
        match = CLIENT_LINE.fullmatch(line.strip())
        if match is None:
            lines.setdefault(None, []).append(line)
        else:
            lines[int(match[1])] = tuple(int(value) for value in match.groups()[1:])
    return lines


def check_traffic(run, report):
    """Beats of every memory-port client since the last reset against the traffic rules.

    The testbench counts from the block's last reset, so only the last segment is predicted.
    """
    lines = client_lines(run)
    expected = run.scenario in TRAFFIC_SCENARIOS
    if not lines and not expected:
        return 0
    segment = run.segments - 1
    frames = run.traffic[segment]
    failures = 0
    for line in lines.get(None, []):
        report(f"traffic: cannot parse \"{line}\"")
        failures += 1
    if run.untracked[segment]:
        report(f"traffic: no prediction with {', '.join(run.untracked[segment])}")
        return failures + 1
    if not frames:
        report("traffic: no complete frame to predict")
        return failures + 1

    predicted = traffic.run_beats(frames, run.build)
    compressed = any(frame.profile.compress for frame in frames)
    raw = traffic.run_beats(traffic.raw_equivalent(frames), run.build) if compressed else None
    count = len(frames)
    for client, name in enumerate(traffic.CLIENT_NAMES):
        want = predicted[client] * traffic.BEAT_BYTES // count
        if client not in lines:
            report(f"traffic client {client} ({name}): no figure line in sim.log, predicted {want} bytes per frame")
            failures += 1
            continue
        measured, beats, frames_seen = lines[client]
        ratio = ""
        if raw is not None:
            ratio = f", {measured / (raw[client] * traffic.BEAT_BYTES / count):.3f} of raw"
        print(f"figure traffic client {client} ({name}) bytes per frame: predicted {want}, measured {measured}"
              f"{ratio}")
        if frames_seen != count or beats != predicted[client] or measured != want:
            report(f"traffic client {client} ({name}): {beats} beats in {frames_seen} frames, "
                   f"predicted {predicted[client]} beats in {count} frames")
            failures += 1
    if raw is not None and all(client in lines for client in range(len(traffic.CLIENT_NAMES))):
        measured = sum(lines[client][1] for client in range(len(traffic.CLIENT_NAMES)))
        print(f"figure traffic all clients: {measured / sum(raw):.3f} of raw measured, "
              f"{sum(predicted) / sum(raw):.3f} predicted")
    report(f"traffic: {count} frames, {'every client matches' if not failures else f'{failures} mismatches'}")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", help="build folder of the run")
    parser.add_argument("--accuracy", action="store_true", help="Doppler cube against the float64 chain")
    parser.add_argument("--detect", action="append", default=[], metavar="R:D",
                        help="range and Doppler bin that must be detected in every frame")
    parser.add_argument("--snr", action="store_true", help="print the SNR of every --detect cell")
    parser.add_argument("--edges", action="store_true",
                        help="the model must detect in the first and the last Gr + Tr rows of every frame")
    parser.add_argument("--repair-figure", metavar="SCENE",
                        help="Doppler cube against the clean float64 chain with repair on and off")
    parser.add_argument("--tdm-angle", metavar="R:D", help="azimuth of this cell against float64")
    parser.add_argument("--ddm-angle", action="append", default=[], metavar="R:D",
                        help="DDM target at range R and true Doppler bin D, its record against float64")
    parser.add_argument("--ambiguous", action="append", default=[], type=int, metavar="R",
                        help="range bin where the model must flag a DDM record as ambiguous")
    parser.add_argument("--list-overflow", action="store_true",
                        help="every frame overflows the detection list, and ERR_STATUS shows it")
    args = parser.parse_args()
    run = Run(args.folder)
    run.accuracy = args.accuracy
    run.detect = [tuple(int(v) for v in cell.split(":")) for cell in args.detect]
    run.snr = args.snr
    run.edges = args.edges
    run.repair_scene = args.repair_figure
    run.tdm_cell = tuple(int(v) for v in args.tdm_angle.split(":")) if args.tdm_angle else None
    run.list_overflow = args.list_overflow
    run.ddm_cells = [tuple(int(v) for v in cell.split(":")) for cell in args.ddm_angle]
    run.ambiguous = args.ambiguous
    results = []

    def report(line):
        print(line)
        results.append(line)

    failures = 0
    for segment in range(run.segments):
        failures += check_segment(run, segment, report)
    failures += check_traffic(run, report)
    if sum(len(done) for done in run.done.values()) == 0:
        report("no frame finished")
        failures += 1
    (Path(args.folder) / "check.txt").write_text("\n".join(results) + "\n")
    if failures:
        print(f"TEST FAILED {failures} mismatches against the reference model")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
