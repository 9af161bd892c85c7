"""Ingress framing: from the beats seen on the sample ports to per-frame sample matrices.

A recording is a list of Beat in arrival order. Beats of one cycle are taken
in port order. The chirp buffer overflow abort depends on timing and is not
modelled. A test that provokes it names the aborted frame requests in
overflow_aborts, or names the chirp start that overflowed, from whose cycle
received_before() gives the chirps that passed.

A chirp of an aborted frame reaches the repair unit when every port closed it
before the abort. A chirp still open on any port at the abort is discarded.

A stray beat or an excess chirp start on a port that has closed its last chirp
of a frame flags that frame. Such a late flag reaches the frame's header only
if it comes before the header is formed, so its cycle is kept for the checker.
"""

from dataclasses import dataclass, field

import numpy as np

from .params import Build, Profile
from .stages import error_mask

TUSER_FRAME = 1
TUSER_CHIRP = 2


@dataclass
class Beat:
    cycle: int
    port: int
    user: int
    last: int
    data: int  # 128 bits, channel 4 * port + j in bits [32j + 31 : 32j]

    def samples(self):
        """The four (I, Q) pairs of the beat."""
        out = []
        for j in range(4):
            word = (self.data >> (32 * j)) & 0xFFFFFFFF
            out.append((((word & 0xFFFF) ^ 0x8000) - 0x8000, (((word >> 16) & 0xFFFF) ^ 0x8000) - 0x8000))
        return out


def make_data(samples):
    """128-bit beat data from four (I, Q) pairs."""
    data = 0
    for j, (i, q) in enumerate(samples):
        data |= ((int(i) & 0xFFFF) | (int(q) & 0xFFFF) << 16) << (32 * j)
    return data


@dataclass
class BeatTable:
    """A recording held as columns, one row per beat in arrival order."""

    cycle: np.ndarray
    port: np.ndarray
    user: np.ndarray
    last: np.ndarray
    words: np.ndarray  # (beats, 4) uint32, word j holds channel 4 * port + j

    def __len__(self):
        return len(self.cycle)

    @classmethod
    def from_beats(cls, beats):
        words = np.array([[(b.data >> (32 * j)) & 0xFFFFFFFF for j in range(4)] for b in beats],
                         dtype=np.uint32).reshape(-1, 4)
        return cls(np.array([b.cycle for b in beats], dtype=np.int64),
                   np.array([b.port for b in beats], dtype=np.int64),
                   np.array([b.user for b in beats], dtype=np.int64),
                   np.array([b.last for b in beats], dtype=np.int64), words)

    def samples(self, rows):
        """I and Q of the given rows, each (rows, 4) int64."""
        words = self.words[rows]
        i = (words & 0xFFFF).astype(np.uint16).view(np.int16).astype(np.int64)
        q = (words >> 16).astype(np.uint16).view(np.int16).astype(np.int64)
        return i, q


def read_beats(path):
    """Recording from a text file.

    One beat per line: cycle, port, tuser, tlast and tdata, separated by
    blanks, tuser and tdata in hex (tdata is 32 hex digits, channel 4p in the
    last eight). Lines starting with # are comments.
    """
    beats = []
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if not parts or parts[0].startswith("#"):
                continue
            beats.append(Beat(int(parts[0]), int(parts[1]), int(parts[2], 16), int(parts[3]), int(parts[4], 16)))
    return beats


def write_beats(path, beats):
    with open(path, "w") as handle:
        for b in beats:
            handle.write(f"{b.cycle} {b.port} {b.user:02x} {b.last} {b.data:032x}\n")


def beats_from_samples(re, im, num_tx=12, slots=None, start_cycle=0, period=1, chirp_gap=0, frame_start=True):
    """Clean recording of one frame of (chirp, rx, sample) data, every port in step.

    slots gives the transmit slot per chirp (c mod NUM_TX by default). A DDM
    frame, whose chirps all carry slot 0, takes num_tx=1.
    """
    chirps, num_rx, n = re.shape
    beats = []
    cycle = start_cycle
    for c in range(chirps):
        slot = c % num_tx if slots is None else slots[c]
        for k in range(n):
            for p in range(num_rx // 4):
                user = 0
                if k == 0:
                    user = TUSER_CHIRP | ((slot & 0xF) << 2) | (TUSER_FRAME if (c == 0 and frame_start) else 0)
                data = make_data([(re[c, 4 * p + j, k], im[c, 4 * p + j, k]) for j in range(4)])
                beats.append(Beat(cycle, p, user, int(k == n - 1), data))
            cycle += period
        cycle += chirp_gap
    return beats


@dataclass
class IngressFrame:
    """One frame request and what the ports delivered into it."""

    request: int
    granted: bool
    number: int
    profile: Profile
    status: str = "open"  # open, complete, aborted, refused
    re: np.ndarray = None  # (chirp, rx, sample), zero filled
    im: np.ndarray = None
    adc_sat: np.ndarray = None  # saturated samples per receive channel
    short_chirps: set = field(default_factory=set)
    slot_error_chirps: set = field(default_factory=set)
    dropped_beats: int = 0
    excess_chirps: int = 0
    joined: set = field(default_factory=set)
    finished: set = field(default_factory=set)
    closed: np.ndarray = None  # (chirp, port), the port has closed the chirp
    started: np.ndarray = None  # (chirp, port), cycle of the chirp start, -1 before it
    closed_at: np.ndarray = None  # (chirp, port), cycle of the close, -1 before it
    own_errors: int = 0  # flags raised while the port that raised them was still in the frame
    late_flags: list = field(default_factory=list)  # (cycle, flag) raised after a port's last chirp

    def received(self):
        """Number of leading chirps closed on every port."""
        if self.closed is None:
            return 0
        missing = np.flatnonzero(~np.all(self.closed, axis=1))
        return int(missing[0]) if len(missing) else len(self.closed)

    def received_before(self, cycle):
        """Number of leading chirps closed on every port before the given cycle."""
        if self.closed_at is None:
            return 0
        done = np.all((self.closed_at >= 0) & (self.closed_at < cycle), axis=1)
        missing = np.flatnonzero(~done)
        return int(missing[0]) if len(missing) else len(done)

    @property
    def errors(self):
        """Every flag of the frame, late ones included."""
        return self.errors_before(None)

    def errors_before(self, cycle):
        """Flags of the frame, leaving out late flags raised in or after the given cycle (None keeps all)."""
        errors = self.own_errors
        for when, flag in self.late_flags:
            if cycle is None or when < cycle:
                errors |= flag
        return errors


@dataclass
class _Port:
    frame: int = None
    chirp: int = 0  # next chirp index
    open: bool = False
    beat: int = 0
    last_cycle: int = 0
    excess: bool = False


@dataclass
class IngressResult:
    frames: list = field(default_factory=list)
    dropped_beats: int = 0  # DROPPED_BEATS
    excess_chirps: int = 0  # EXCESS_CHIRPS
    frames_aborted: int = 0
    frames_refused: int = 0

    def complete(self):
        return [f for f in self.frames if f.status == "complete"]


def expected_slot(profile, chirp, build):
    """Transmit slot of a chirp: 0 for every chirp of a DDM frame, chirp mod NUM_TX in a TDM frame."""
    return 0 if profile.ddm else chirp % build.num_tx


def all_granted(profile):
    """Sequencer that grants every request with the given profile."""
    state = {"number": 0}

    def sequencer(request):
        number = state["number"]
        state["number"] = (number + 1) & 0xFFFF
        return True, number, profile

    return sequencer


def frame_ingress(beats, build, sequencer, overflow_aborts=()):
    """Apply the framing rules to a recording.

    beats is a list of Beat or a BeatTable. sequencer(request_index) ->
    (granted, frame_number, profile) answers each frame request in order (see
    all_granted). overflow_aborts lists request indices that the chirp buffer
    overflow aborted. Returns an IngressResult.
    """
    build = build or Build()
    table = beats if isinstance(beats, BeatTable) else BeatTable.from_beats(beats)
    ports = [_Port() for _ in range(build.num_ports)]
    result = IngressResult()
    frames = result.frames

    def active(index):
        return index is not None and frames[index].granted and frames[index].status in ("open", "complete")

    def flag(frame, p, name, cycle):
        mask = error_mask(name)
        if p in frame.finished:
            frame.late_flags.append((cycle, mask))
        else:
            frame.own_errors |= mask

    def close_chirp(p, short, cycle):
        port = ports[p]
        frame = frames[port.frame]
        port.open = False
        frame.closed[port.chirp - 1, p] = True
        frame.closed_at[port.chirp - 1, p] = cycle
        if short:
            frame.short_chirps.add(port.chirp - 1)
            flag(frame, p, "chirp_short", cycle)
        if port.chirp == frame.profile.chirps(build):
            frame.finished.add(p)
            if len(frame.finished) == build.num_ports and frame.status == "open":
                frame.status = "complete"

    def request():
        index = len(frames)
        granted, number, profile = sequencer(index)
        frame = IngressFrame(index, granted, number if granted else None, profile)
        if granted:
            chirps = profile.chirps(build)
            frame.re = np.zeros((chirps, build.num_rx, profile.n), dtype=np.int64)
            frame.im = np.zeros_like(frame.re)
            frame.adc_sat = np.zeros(build.num_rx, dtype=np.int64)
            frame.closed = np.zeros((chirps, build.num_ports), dtype=bool)
            frame.started = np.full((chirps, build.num_ports), -1, dtype=np.int64)
            frame.closed_at = np.full((chirps, build.num_ports), -1, dtype=np.int64)
        else:
            frame.status = "refused"
            result.frames_refused += 1
        frames.append(frame)
        return index

    def join(p, index):
        ports[p] = _Port(frame=index)
        frames[index].joined.add(p)

    def frame_start(p):
        port = ports[p]
        latest = len(frames) - 1 if frames else None
        current = port.frame
        in_progress = current is not None and frames[current].status in ("open", "refused") \
            and p not in frames[current].finished
        if in_progress and current == latest:
            if frames[current].status == "open":
                frames[current].status = "aborted"
                result.frames_aborted += 1
            join(p, request())
            return
        if in_progress and frames[current].status == "open":
            frames[current].status = "aborted"
            result.frames_aborted += 1
        if latest is not None and latest != current and p not in frames[latest].joined \
                and frames[latest].status in ("open", "refused"):
            join(p, latest)
        else:
            join(p, request())

    # Samples are placed after the walk, so the walk only notes where each stored beat goes.
    stored_row = []
    stored_frame = []
    stored_chirp = []
    stored_beat = []

    columns = zip(table.cycle.tolist(), table.port.tolist(), table.user.tolist(), table.last.tolist())
    for row, (cycle, p, user, last) in enumerate(columns):
        port = ports[p]
        live = active(port.frame)

        # chirp timeout, which leaves the frame active
        if live and port.open:
            timeout = frames[port.frame].profile.chirp_timeout
            if timeout and cycle - port.last_cycle > timeout:
                close_chirp(p, True, port.last_cycle + timeout + 1)

        if user & TUSER_FRAME:
            frame_start(p)
            port = ports[p]
            live = active(port.frame)
        if not live:
            continue
        frame = frames[port.frame]

        # chirp start
        if user & (TUSER_CHIRP | TUSER_FRAME):
            chirps = frame.profile.chirps(build)
            if port.open:
                close_chirp(p, True, cycle)
            if port.chirp == chirps:
                port.excess = True
                frame.excess_chirps += 1
                result.excess_chirps += 1
                flag(frame, p, "excess_chirps", cycle)
                continue
            port.excess = False
            port.open = True
            port.beat = 0
            port.chirp += 1
            frame.started[port.chirp - 1, p] = cycle
            if (user >> 2) & 0xF != expected_slot(frame.profile, port.chirp - 1, build):
                frame.slot_error_chirps.add(port.chirp - 1)
                flag(frame, p, "slot_error", cycle)
        elif port.excess:
            continue
        elif not port.open:
            frame.dropped_beats += 1
            result.dropped_beats += 1
            flag(frame, p, "chirp_long", cycle)
            continue

        # sample store
        stored_row.append(row)
        stored_frame.append(port.frame)
        stored_chirp.append(port.chirp - 1)
        stored_beat.append(port.beat)
        port.beat += 1
        port.last_cycle = cycle
        if port.beat == frame.profile.n:
            close_chirp(p, False, cycle)
        elif last:
            close_chirp(p, True, cycle)

    # chirps left open at the end of the recording time out
    for p, port in enumerate(ports):
        if active(port.frame) and port.open and frames[port.frame].profile.chirp_timeout:
            close_chirp(p, True, port.last_cycle + frames[port.frame].profile.chirp_timeout + 1)

    for index in overflow_aborts:
        if frames[index].granted and frames[index].status in ("open", "complete"):
            frames[index].status = "aborted"
            result.frames_aborted += 1

    stored_row = np.array(stored_row, dtype=np.int64)
    stored_frame = np.array(stored_frame, dtype=np.int64)
    stored_chirp = np.array(stored_chirp, dtype=np.int64)
    stored_beat = np.array(stored_beat, dtype=np.int64)
    lanes = np.arange(4)
    for index in np.unique(stored_frame).tolist():
        frame = frames[index]
        mine = stored_frame == index
        rows = stored_row[mine]
        i, q = table.samples(rows)
        chirp = stored_chirp[mine][:, None]
        channel = 4 * table.port[rows][:, None] + lanes
        k = stored_beat[mine][:, None]
        frame.re[chirp, channel, k] = i
        frame.im[chirp, channel, k] = q
        full_scale = (i == -32768) | (i == 32767) | (q == -32768) | (q == 32767)
        frame.adc_sat += np.bincount(channel[full_scale], minlength=build.num_rx)[:build.num_rx]

    for frame in frames:
        for c in frame.slot_error_chirps:
            frame.re[c] = 0
            frame.im[c] = 0
    return result
