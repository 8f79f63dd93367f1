# ============================================================================
# lanepath.py : lane receivers, delay slots and release
# ============================================================================
"""Cycle model of the lane path at the pins.

A cycle index ``t`` names one clock period. Input words present in cycle
``t`` are sampled at its closing edge, and state written by that edge is
seen from cycle ``t + 1`` on. The model follows the timer, the receiver
and the release rules of the interface specification, sections 5 to 7.
"""

from dataclasses import dataclass, field
from typing import Dict, List, Optional, Sequence

from tb import fcov

from .config import BankConfig, SetupConfig

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------
NUM_LANES = 24
SLOTS = 32
PHASES = 10
PAYLOAD_WORDS = 8
MARKER = 0x59
CNT_MAX = 0xFFFF
LOCK_MISSES = 4
BCR_DISTURB = 32

# a bcr pulse in cycle t restarts the timer in cycle t + BCR_EFFECT
BCR_EFFECT = 3

HUNT, CONFIRM, LOCKED = 0, 1, 2

# word positions while confirming, counted from the candidate header
CRC_POS = PHASES - 1
SECOND_HEADER_POS = PHASES
SECOND_CRC_POS = 2 * PHASES - 1

CRC_POLY = 0x1021
CRC_INIT = 0xFFFF

# check offsets and receiver delays
CHECK_OFFSET = {"main": 0, "left": 1, "down": 8}
RX_VALID_LAT = 5
RX_WINDOW_LAT = 2

# output header, cycles after the check cycle of its read point
OUT_AFTER_CHECK = {"main": 32, "left": 14 - 1, "down": 14 - 8}

MODE_ECAL, MODE_HCAL, MODE_SELECTOR = 0, 1, 2

FT_IDLE, FT_TOWER, FT_HALO_ROW, FT_HALO_COL = 0, 1, 2, 3
FT_PSBP, FT_MAXIMA, FT_CAND, FT_UNERASED = 4, 5, 6, 7


def expected_types(mode: int) -> List[Optional[int]]:
    """Frame type per logical lane, None where the lane is unused."""
    types: List[Optional[int]] = [None] * NUM_LANES
    if mode in (MODE_ECAL, MODE_HCAL):
        for lane in range(16):
            types[lane] = FT_TOWER
        types[16] = FT_HALO_ROW
        types[17] = FT_HALO_COL
        if mode == MODE_ECAL:
            for lane in range(18, 23):
                types[lane] = FT_PSBP
        else:
            for lane in range(18, 22):
                types[lane] = FT_UNERASED
    elif mode == MODE_SELECTOR:
        for lane in range(16):
            types[lane] = FT_MAXIMA
    return types


def consumed_lanes(point: str, mode: int) -> List[int]:
    """Logical lanes whose checks decide a read point's degraded bit."""
    types = expected_types(mode)
    if point == "main":
        return [lane for lane in range(NUM_LANES) if types[lane] is not None]
    if mode == MODE_SELECTOR:
        return []
    if point == "left":
        return [0]
    return list(range(16)) + [17]


def evaluated_lanes(point: str, bank) -> List[bool]:
    """Logical lanes that a point evaluates in a crossing of ``bank``: live and used by it."""
    used = set(consumed_lanes(point, bank.chip_mode))
    return [lane in used and bool((bank.lane_enable >> lane) & 1) for lane in range(NUM_LANES)]


# ----------------------------------------------------------------------------
# CRC-16, table driven for speed
# ----------------------------------------------------------------------------
def _crc_table() -> List[int]:
    table = []
    for byte in range(256):
        crc = byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ CRC_POLY) if crc & 0x8000 else (crc << 1)
            crc &= 0xFFFF
        table.append(crc)
    return table


_CRC_TABLE = _crc_table()


def _crc_byte(crc: int, byte: int) -> int:
    return ((crc << 8) & 0xFFFF) ^ _CRC_TABLE[((crc >> 8) ^ byte) & 0xFF]


# Sixteen bits shifted in replace the whole register, so one lookup of the
# register XOR the half word does it.
_CRC_TABLE16 = [_crc_byte(_crc_byte(0, value >> 8), value & 0xFF) for value in range(1 << 16)]


def crc_word(crc: int, word: int) -> int:
    """Shift one 32-bit word into the CRC, bit 31 first."""
    crc = _CRC_TABLE16[crc ^ ((word >> 16) & 0xFFFF)]
    return _CRC_TABLE16[crc ^ (word & 0xFFFF)]


def frame_crc(words: Sequence[int]) -> int:
    table = _CRC_TABLE16
    crc = CRC_INIT
    for word in words:
        crc = table[table[crc ^ ((word >> 16) & 0xFFFF)] ^ (word & 0xFFFF)]
    return crc


def header_word(bx: int, lane: int, frame_type: int, degraded: int = 0, epoch: int = 0,
                marker: int = MARKER) -> int:
    return (((marker & 0x7F) << 25) | ((bx & 0xFFF) << 13) | ((lane & 0x1F) << 8)
            | ((frame_type & 0x7) << 5) | ((degraded & 1) << 4) | (epoch & 0xF))


def build_frame(bx: int, lane: int, frame_type: int, payload: Sequence[int],
                degraded: int = 0, epoch: int = 0) -> List[int]:
    words = [header_word(bx, lane, frame_type, degraded, epoch)]
    words += [int(word) & 0xFFFFFFFF for word in payload]
    assert len(words) == 1 + PAYLOAD_WORDS
    return words + [frame_crc(words)]


def latency_register(cycles: int) -> int:
    """LANE_LATENCY value for a latency given in cycles."""
    crossings, rest = divmod(cycles, PHASES)
    assert 0 <= crossings < 64
    return (crossings << 4) | rest


# ----------------------------------------------------------------------------
# BX timer
# ----------------------------------------------------------------------------
@dataclass
class SetupWrite:
    """A setup register write completing in cycle ``cycle`` (its second access cycle).

    ``delay`` is (H_LEFT, H_DOWN, ALIGN, RELEASE_PHASE). ``latency`` is the
    LANE_LATENCY of ``lane`` in cycles.
    """

    cycle: int
    orbit_len: Optional[int] = None
    bcr_offset: Optional[int] = None
    delay: Optional[tuple] = None
    lane: Optional[int] = None
    latency: Optional[int] = None


class Timeline:
    """Timer state per cycle, counted from the first cycle out of reset.

    The timer starts at phase 0, BX 0 and sequence 0. A BCR in cycle ``t``
    acts in cycle ``t + BCR_EFFECT`` with the BCR_OFFSET of cycle ``t + 1``,
    and it changes nothing when that cycle is phase 0 with that BX ID anyway.
    The read point values load in every cycle at schedule offset 0 and hold
    until the next one. Every BCR that moves the timeline, the first one
    included, degrades the 32 schedule crossings that begin from its restart
    on, and only a move after the first BCR is a BCR error. Setup writes
    follow section 5.4. Cycles of a release-phase wait have no schedule
    offset (None). ``bcr_errors``, ``jumps`` (every move) and ``synced_at``
    name the cycles of the pulses.
    """

    def __init__(self, setup: SetupConfig, cycles: int, bcr: Sequence[int] = (),
                 writes: Sequence[SetupWrite] = ()):
        self.setup = setup
        self.cycles = cycles
        bcr_set = set(bcr)
        writes = sorted(writes, key=lambda write: write.cycle)

        self.phase = [0] * cycles
        self.bx = [0] * cycles
        self.seq = [0] * cycles
        self.offset: List[Optional[int]] = [0] * cycles
        self.rx_orbit = [setup.orbit_len] * cycles
        self.main_bx = [0] * cycles
        self.main_seq = [0] * cycles
        self.left_bx = [0] * cycles
        self.left_seq = [0] * cycles
        self.down_bx = [0] * cycles
        self.down_seq = [0] * cycles
        self.disturbed = [False] * cycles
        self.bcr_errors: List[int] = []
        self.jumps: List[int] = []
        self.moves: List[int] = []
        self.delay_writes: List[int] = []
        self.synced_at: Optional[int] = None

        # registers as written, and the values each consumer has taken
        written = {"orbit": setup.orbit_len, "offset": setup.bcr_offset,
                   "delay": (setup.h_left, setup.h_down, setup.align, setup.release_phase)}
        rx_orbit = wrap_orbit = setup.orbit_len
        bcr_offset = setup.bcr_offset
        h_left, h_down, align = setup.h_left, setup.h_down, setup.align
        release_phase = setup.release_phase
        pending_orbit = []
        pending_delay = []
        pending_phase = None
        pending_phase_late = False
        waiting = False
        last_offset: Optional[int] = None
        sampled_offset: Dict[int, int] = {}

        phase = bx = seq = 0
        points = (0, 0, 0, 0, 0, 0)
        disturb_left = 0
        bcr_error_left = 0
        disturbed = False
        for t in range(cycles):
            while pending_orbit and pending_orbit[0][0] <= t:
                wrap_orbit = pending_orbit.pop(0)[1]
            if (t - 1) in bcr_set:
                sampled_offset[t - 1] = bcr_offset

            # step, then the restart of a pulse BCR_EFFECT cycles back
            if t > 0:
                if phase == PHASES - 1:
                    # a BX ID at or above a new, shorter orbit steps to 0 (section 5.4)
                    bx = 0 if bx + 1 >= wrap_orbit else bx + 1
                    phase, seq = 0, (seq + 1) % SLOTS
                else:
                    phase += 1
            pulse = t - BCR_EFFECT
            if pulse in bcr_set:
                loaded = sampled_offset[pulse]
                natural = phase == 0 and bx == loaded
                if not natural:
                    phase, bx = 0, loaded
                    seq = (self.seq[t - 1] + 1) % SLOTS
                    self.jumps.append(pulse)
                    if pending_phase is not None or waiting:
                        release_phase = pending_phase if pending_phase is not None \
                            else release_phase
                        pending_phase, pending_phase_late, waiting = None, False, False

                    # frames held from the old timeline are not discarded, so every move,
                    # the first one included, degrades the crossings read after it
                    disturb_left = bcr_error_left = BCR_DISTURB
                if self.synced_at is None:
                    self.synced_at = pulse
                elif not natural:
                    self.bcr_errors.append(pulse)

            # a new release phase waits for the end of the schedule crossing in progress
            # and a write completed at offset 8 or 9 waits one schedule crossing more
            if pending_phase is not None and last_offset == PHASES - 1:
                if pending_phase_late:
                    pending_phase_late = False
                else:
                    release_phase, pending_phase, waiting = pending_phase, None, True
            if waiting and phase == release_phase:
                waiting = False
            offset = None if waiting else (phase - release_phase) % PHASES

            # every schedule crossing that begins before the first BCR acts is degraded
            if offset == 0:
                while pending_delay and pending_delay[0][0] <= t:
                    h_left, h_down, align = pending_delay.pop(0)[1]
                orbit = wrap_orbit
                points = ((bx - align) % orbit, (seq - align) % SLOTS,
                          (bx - h_left) % orbit, (seq - h_left) % SLOTS,
                          (bx - h_down) % orbit, (seq - h_down) % SLOTS)
                disturbed = disturb_left > 0 or self.synced_at is None

                # BCR windows are counted apart, so that only a crossing disturbed
                # by a setup write alone is binned as one
                if disturb_left > 0 and bcr_error_left == 0:
                    fcov.hit("degraded/setup_write")
                if disturb_left > 0:
                    disturb_left -= 1
                if bcr_error_left > 0:
                    bcr_error_left -= 1

            self.phase[t], self.bx[t], self.seq[t], self.offset[t] = phase, bx, seq, offset
            self.rx_orbit[t] = rx_orbit
            (self.main_bx[t], self.main_seq[t], self.left_bx[t], self.left_seq[t],
             self.down_bx[t], self.down_seq[t]) = points
            self.disturbed[t] = disturbed
            last_offset = offset

            # setup writes take effect at the end of their cycle
            for write in writes:
                if write.cycle != t:
                    continue
                moved = False
                if write.orbit_len is not None and write.orbit_len != written["orbit"]:
                    written["orbit"] = rx_orbit = write.orbit_len
                    pending_orbit.append((t + 2, write.orbit_len))
                    moved = True

                    # a header at the pins in cycle w is checked against the new length
                    self.rx_orbit[t] = rx_orbit
                if write.bcr_offset is not None:
                    written["offset"] = bcr_offset = write.bcr_offset
                if write.delay is not None and tuple(write.delay) != written["delay"]:
                    self.delay_writes.append(t)
                    old = written["delay"]
                    written["delay"] = tuple(write.delay)
                    if tuple(write.delay[:3]) != old[:3]:
                        pending_delay.append((t + 2, tuple(write.delay[:3])))
                    if write.delay[3] != old[3]:
                        pending_phase = write.delay[3]
                        pending_phase_late = offset is not None and offset >= PHASES - 2
                    moved = True
                if moved:
                    self.moves.append(t)
                    if self.synced_at is not None:
                        disturb_left = BCR_DISTURB

        # tag reads, the main one before every offset 0, left at offset 0, down at offset 7
        self.tag_slot: List[Optional[int]] = [None] * cycles
        for t in range(cycles):
            if t + 1 < cycles and self.offset[t + 1] == CHECK_OFFSET["main"]:
                self.tag_slot[t] = self.main_seq[t + 1]
            elif self.offset[t] == CHECK_OFFSET["left"] - 1:
                self.tag_slot[t] = self.left_seq[t]
            elif self.offset[t] == CHECK_OFFSET["down"] - 1:
                self.tag_slot[t] = self.down_seq[t]

    def tag_read(self, name: str, t: int) -> bool:
        """True when the check of ``name`` in cycle ``t`` follows a tag read of its slot.

        A BCR restart that lands on a halo check offset leaves the check without
        the read of the cycle before, unless that cycle read the same slot anyway.
        """
        _, seq = self.point(name, t)
        return t == 0 or self.tag_slot[t - 1] == seq

    def point(self, name: str, t: int):
        """(BX, sequence) that a read point reads in cycle ``t``."""
        if name == "main":
            return self.main_bx[t], self.main_seq[t]
        if name == "left":
            return self.left_bx[t], self.left_seq[t]
        return self.down_bx[t], self.down_seq[t]


# ----------------------------------------------------------------------------
# Receiver
# ----------------------------------------------------------------------------
@dataclass
class Tag:
    bx: int
    lane: int
    frame_type: int
    degraded: int
    epoch: int

    def word(self) -> int:
        return ((self.bx & 0xFFF) | ((self.lane & 0x1F) << 12) | ((self.frame_type & 7) << 17)
                | ((self.degraded & 1) << 20) | ((self.epoch & 0xF) << 21))


@dataclass
class Frame:
    """A frame with a good marker seen by a locked receiver."""

    header_cycle: int
    bx: int
    tag: Tag
    payload: List[int]
    latency_ok: bool
    distance: int
    accepted: bool
    slot: int
    crc_good: Optional[bool] = None


@dataclass
class Sample:
    valid: bool
    tag: Optional[Tag]
    payload: Optional[List[int]]
    read: bool = True


@dataclass
class ReceiverTrace:
    """Everything a receiver did, in the order seen at its write ports."""

    state: List[int]
    frames: List[Frame] = field(default_factory=list)
    tag_writes: List[tuple] = field(default_factory=list)       # (cycle, slot, tag word)
    valid_sets: List[tuple] = field(default_factory=list)       # (cycle seen, slot)
    crc_events: List[int] = field(default_factory=list)
    bx_events: List[int] = field(default_factory=list)
    lock_events: List[int] = field(default_factory=list)
    status_updates: List[tuple] = field(default_factory=list)   # (cycle, phase, distance)
    samples: Dict[str, Dict[int, Sample]] = field(default_factory=dict)
    slot_valid: Optional[List[int]] = None                      # bit mask per cycle


# A CRC word is good only when it equals the CRC with bits 31:16 zero, as sent.
def run_receiver(timeline: Timeline, words: Sequence[int], valid: Sequence[int],
                 latency: int, force_hunt: Sequence[int] = (), keep_valid: bool = False,
                 latency_changes: Optional[Dict[int, int]] = None) -> ReceiverTrace:
    """Run one physical lane over the whole timeline.

    ``latency`` is the LANE_LATENCY setting in cycles, ``latency_changes``
    maps a cycle to a new setting from that cycle on. ``keep_valid`` records
    the slot valid bits of every cycle.
    """
    cycles = timeline.cycles
    rx_orbit = timeline.rx_orbit
    words = [int(word) & 0xFFFFFFFF for word in words]
    valid = [1 if flag else 0 for flag in valid]
    tl_phase, tl_bx, tl_offset = timeline.phase, timeline.bx, timeline.offset
    tl_main_bx, tl_main_seq = timeline.main_bx, timeline.main_seq
    check_at = {CHECK_OFFSET[name]: name for name in ("main", "left", "down")}
    seq_of = {"main": timeline.main_seq, "left": timeline.left_seq, "down": timeline.down_seq}
    main_check = CHECK_OFFSET["main"]
    forced = set(force_hunt)
    flushes = set(timeline.moves)
    changes = latency_changes or {}

    trace = ReceiverTrace(state=[HUNT] * cycles)
    trace.samples = {name: {} for name in check_at.values()}
    states = trace.state
    if keep_valid:
        trace.slot_valid = [0] * cycles

    slot_valid = [False] * SLOTS
    slot_pending: List[Optional[Frame]] = [None] * SLOTS
    slot_tag: List[Optional[Tag]] = [None] * SLOTS
    slot_payload: List[Optional[List[int]]] = [None] * SLOTS
    edges: Dict[int, list] = {}

    state = HUNT
    origin = 0
    misses = 0
    frame: Optional[Frame] = None
    lat_q, lat_r = divmod(latency, PHASES)

    for t in range(cycles):
        states[t] = state
        orbit = rx_orbit[t]
        if t in changes:
            lat_q, lat_r = divmod(changes[t], PHASES)

        # release samples see the state left by the previous edge
        offset = tl_offset[t]
        name = check_at.get(offset)
        if name is not None:
            seq = seq_of[name][t]
            trace.samples[name][t] = Sample(slot_valid[seq], slot_tag[seq], slot_payload[seq],
                                            timeline.tag_read(name, t))
        if keep_valid:
            trace.slot_valid[t] = sum(1 << slot for slot in range(SLOTS) if slot_valid[slot])

        word = words[t]
        present = valid[t]
        marked = present and (word >> 25) == MARKER
        next_state = state

        if state == HUNT:
            if marked:
                next_state, origin = CONFIRM, t

        elif state == CONFIRM:
            position = t - origin
            if position == SECOND_HEADER_POS:
                if marked:
                    trace.status_updates.append(
                        (t, tl_phase[t], (tl_bx[t] - ((word >> 13) & 0xFFF)) % orbit))
                else:
                    next_state = HUNT
            elif position == CRC_POS or position == SECOND_CRC_POS:
                if not present or word != frame_crc(words[t - CRC_POS:t]):
                    next_state = HUNT
                elif position == SECOND_CRC_POS:
                    next_state, origin, misses = LOCKED, t + 1, 0
            elif not present:
                next_state = HUNT

        else:
            position = (t - origin) % PHASES
            if position == 0:
                frame = None
                if marked:
                    misses = 0
                    frame = _header(trace, timeline, t, word, words, lat_q, lat_r, orbit,
                                    tl_phase, tl_bx, tl_main_bx, tl_main_seq)
                    if frame.accepted:
                        edges.setdefault(t + RX_WINDOW_LAT, []).append(("accept", frame))
                    elif t + RX_WINDOW_LAT < cycles:
                        trace.bx_events.append(t + RX_WINDOW_LAT)
                else:
                    misses += 1
                    if misses == LOCK_MISSES:
                        next_state = HUNT
                        trace.lock_events.append(t)
            elif position == CRC_POS and frame is not None:
                start = t - CRC_POS
                good = (all(valid[start:t + 1])
                        and word == frame_crc(words[start:t]))
                frame.crc_good = good
                if not good:
                    trace.crc_events.append(t)
                if frame.accepted:
                    edges.setdefault(t + RX_VALID_LAT - 1, []).append(
                        ("pass" if good else "fail", frame))
                frame = None

        # a forced hunt drops the frame in progress without counting it
        if t in forced:
            next_state = HUNT
            if frame is not None and state == LOCKED:
                for cycle in range(t, t + RX_VALID_LAT + 1):
                    if cycle in edges:
                        edges[cycle] = [e for e in edges[cycle] if e[1] is not frame]
                frame = None
        if next_state != LOCKED:
            frame = None
        state = next_state

        # edge at the end of the cycle, the main clear last so that it wins
        # A CRC result acts only on the frame last accepted into its slot, so the result of an
        # earlier frame with the same slot neither sets it valid nor drops the later frame.
        for kind, event_frame in edges.pop(t, ()):
            slot = event_frame.slot
            if kind == "accept":
                slot_valid[slot] = False
                slot_pending[slot] = event_frame
                slot_tag[slot] = event_frame.tag
                slot_payload[slot] = event_frame.payload
                trace.tag_writes.append((t, slot, event_frame.tag.word()))
            elif slot_pending[slot] is not event_frame:
                continue
            elif kind == "pass":
                slot_valid[slot] = True
                trace.valid_sets.append((t + 1, slot))
                slot_pending[slot] = None
            else:
                slot_pending[slot] = None
        if offset == main_check:
            slot = tl_main_seq[t]
            slot_valid[slot] = False
            slot_pending[slot] = None

        # a write that moves the timeline discards every frame whose header came before it
        if t in flushes:
            slot_valid = [False] * SLOTS
            slot_pending = [None] * SLOTS
            for cycle in list(edges):
                edges[cycle] = [event for event in edges[cycle] if event[1].header_cycle >= t]

    return trace


def _header(trace, timeline, t, word, words, lat_q, lat_r, orbit,
            tl_phase, tl_bx, tl_main_bx, tl_main_seq) -> Frame:
    """Header checks of a locked lane (latency at the pins, window two cycles later)."""
    bx = (word >> 13) & 0xFFF
    tag = Tag(bx=bx, lane=(word >> 8) & 0x1F, frame_type=(word >> 5) & 7,
              degraded=(word >> 4) & 1, epoch=word & 0xF)
    phase, local_bx = tl_phase[t], tl_bx[t]
    expected = (local_bx - lat_q - (1 if phase < lat_r else 0)) % orbit
    latency_ok = bx == expected
    trace.status_updates.append((t, phase, (local_bx - bx) % orbit))

    check = t + RX_WINDOW_LAT
    if check < timeline.cycles:
        distance = (bx - tl_main_bx[check]) % orbit
        slot = (tl_main_seq[check] + distance) % SLOTS
    else:
        distance, slot = 0, 0
    accepted = latency_ok and 1 <= distance <= SLOTS - 1
    payload = [int(w) & 0xFFFFFFFF for w in words[t + 1:t + 1 + PAYLOAD_WORDS]]
    payload += [0] * (PAYLOAD_WORDS - len(payload))
    frame = Frame(header_cycle=t, bx=bx, tag=tag, payload=payload, latency_ok=latency_ok,
                  distance=distance, accepted=accepted, slot=slot)
    trace.frames.append(frame)
    return frame


def counter_value(events: Sequence[int], clears: Sequence[int], t: int) -> int:
    """Saturating counter value after the edge of cycle ``t``.

    A clear in the cycle of an event wins and the event is lost.
    """
    last_clear = max((c for c in clears if c <= t), default=-1)
    count = sum(1 for e in events if last_clear < e <= t)
    return min(count, CNT_MAX)


def status_value(trace: ReceiverTrace, t: int) -> Optional[int]:
    """LANE_STATUS bits 31:16 from the last header at or before cycle ``t``."""
    last = None
    for cycle, phase, distance in trace.status_updates:
        if cycle > t:
            break
        last = (distance << 4) | phase
    return last


# ----------------------------------------------------------------------------
# Release
# ----------------------------------------------------------------------------
@dataclass
class Release:
    """What one read point released for one crossing."""

    point: str
    check_cycle: int
    bx: int
    epoch: int
    bank: BankConfig
    lanes: List[List[int]]
    passed: List[bool]
    degraded: bool
    spare_used: List[bool] = field(default_factory=lambda: [False] * NUM_LANES)


class Failover:
    """Failover latches of every read point, one per logical lane.

    A point evaluates a crossing in the cycle after its check cycle, and only
    the lanes whose data it uses. A restart that gives that cycle another
    offset than the evaluation offset cancels the evaluation, and the crossing
    is read with the latches as they stand. A FAILOVER_CLEAR completing in
    cycle ``t`` clears every latch on the edge that ends ``t``, so an
    evaluation in ``t`` still sees the old latches and a latch that it sets
    survives the clear. An evaluation under another bank than the point's
    previous one first drops the latch of every lane whose REMAP entry or
    spare lane differs between the two banks. Every evaluation also drops the
    latch of a lane that the point does not evaluate in the crossing's bank,
    because LANE_ENABLE or the chip mode took it out of use or, in selector
    mode, the point is a halo point. An evaluation of a crossing whose bank
    has MODE.FAILOVER_EN or SPARE.SPARE_EN clear drops every latch of the
    point. A halo check that a restart leaves without its tag read fails
    every lane, so its evaluation sets no latch.
    """

    def __init__(self, clears: Sequence[int] = ()):
        self.clears = sorted(clears)
        self.latched = {name: [False] * NUM_LANES for name in CHECK_OFFSET}
        self.last_evaluation = {name: -1 for name in CHECK_OFFSET}
        self.last_bank: Dict[str, Optional[BankConfig]] = {name: None for name in CHECK_OFFSET}
        self.clear_after = {name: False for name in CHECK_OFFSET}
        self.events: List[tuple] = []      # (point, evaluation cycle, logical lane, primary)
        self.drops: List[tuple] = []       # (point, evaluation cycle, logical lane)

    def begin(self, point: str, evaluation: int,
              bank: Optional[BankConfig] = None) -> List[bool]:
        """Latches that the evaluation in cycle ``evaluation`` under ``bank`` sees."""
        last = self.last_evaluation[point]
        if any(last < clear < evaluation for clear in self.clears):
            self.latched[point] = [False] * NUM_LANES
        previous = self.last_bank[point]
        if bank is not None and previous is not None:
            spare_moved = previous.spare_lane != bank.spare_lane
            for lane, held in enumerate(self.latched[point]):
                if held and (spare_moved or previous.remap[lane] != bank.remap[lane]):
                    self.latched[point][lane] = False
                    self.drops.append((point, evaluation, lane))
        if bank is not None:
            for lane, evaluated in enumerate(evaluated_lanes(point, bank)):
                if self.latched[point][lane] and not evaluated:
                    self.latched[point][lane] = False
                    self.drops.append((point, evaluation, lane))
                    fcov.hit("failover/drop_unused")
            if not (bank.failover_en and bank.spare_en):
                for lane, held in enumerate(self.latched[point]):
                    if held:
                        self.latched[point][lane] = False
                        self.drops.append((point, evaluation, lane))
            self.last_bank[point] = bank
        self.clear_after[point] = evaluation in self.clears
        self.last_evaluation[point] = evaluation
        return self.latched[point]

    def held(self, point: str, cycle: int) -> List[bool]:
        """Latches of ``point`` in a cycle whose evaluation was cancelled, left unchanged."""
        last = self.last_evaluation[point]
        if any(last < clear < cycle for clear in self.clears):
            return [False] * NUM_LANES
        return list(self.latched[point])

    def end(self, point: str, new_lane: Optional[int]) -> None:
        if self.clear_after[point]:
            self.latched[point] = [lane == new_lane for lane in range(NUM_LANES)]

    def counts(self, until: Optional[int] = None) -> List[int]:
        """CNT_FAILOVER per physical lane, one count per latch set at the main point."""
        totals = [0] * NUM_LANES
        for point, cycle, _, primary in self.events:
            if point == "main" and (until is None or cycle <= until):
                totals[primary] = min(totals[primary] + 1, CNT_MAX)
        return totals


def _passes(sample: Optional[Sample], bx: int, lane: int, frame_type: int) -> bool:
    return (sample is not None and sample.read and sample.valid and sample.tag is not None
            and sample.tag.bx == bx and sample.tag.lane == lane
            and sample.tag.frame_type == frame_type)


CAUSE_BINS = ("degraded/crc", "degraded/bx_id", "degraded/lane_id", "degraded/realignment",
              "degraded/sender", "degraded/failover")


def _frames_by_bx(trace: ReceiverTrace) -> Dict[int, List[Frame]]:
    index = getattr(trace, "frames_by_bx", None)
    if index is None:
        index = {}
        for frame in trace.frames:
            index.setdefault(frame.bx, []).append(frame)
        trace.frames_by_bx = index
    return index


def _cover_failure(sample: Optional[Sample], trace: ReceiverTrace, check_cycle: int, bx: int,
                   lane: int, enabled: bool) -> None:
    """Bin the reason why a consumed lane failed its release checks."""
    if enabled:
        fcov.hit("degraded/failover")
    if sample is not None and not sample.read:
        return
    if sample is not None and sample.valid and sample.tag is not None:
        if sample.tag.lane != lane:
            fcov.hit("degraded/lane_id")
        if sample.tag.bx != bx:
            fcov.hit("degraded/bx_id")
        return

    # an empty slot: find what became of the frame meant for it
    earlier = [frame for frame in _frames_by_bx(trace).get(bx, ())
               if frame.header_cycle < check_cycle]
    if earlier and earlier[-1].crc_good is False:
        fcov.hit("degraded/crc")
    elif earlier and not earlier[-1].latency_ok:
        fcov.hit("degraded/bx_id")
    elif any(state != LOCKED for state in trace.state[max(0, check_cycle - SLOTS * PHASES):
                                                       check_cycle]):
        fcov.hit("degraded/realignment")


def release(point: str, check_cycle: int, bx: int, epoch: int, bank: BankConfig,
            traces: Sequence[ReceiverTrace], disturbed: bool,
            failover: Optional[Failover] = None, evaluated: bool = True) -> Release:
    """Apply the release checks of one read point to the sampled slots.

    ``evaluated`` is False when a restart cancelled the point's evaluation, so
    no latch is set, dropped or counted for the crossing.
    """
    types = expected_types(bank.chip_mode)
    consumed = set(consumed_lanes(point, bank.chip_mode))
    lanes = [[0] * PAYLOAD_WORDS for _ in range(NUM_LANES)]
    passed = [False] * NUM_LANES
    spare_used = [False] * NUM_LANES
    degraded = disturbed

    # failover needs both enables of the crossing's bank
    enabled = bank.failover_en and bank.spare_en
    latched = None
    spare_sample = None
    if failover is not None:
        if evaluated:
            latched = failover.begin(point, check_cycle + 1, bank)
        else:
            latched = failover.held(point, check_cycle + 1)
        if enabled:
            spare_sample = traces[bank.spare_lane].samples[point].get(check_cycle)
    free = evaluated and latched is not None and not any(latched)
    new_lane = None

    for lane in range(NUM_LANES):
        if types[lane] is None or not (bank.lane_enable >> lane) & 1:
            continue
        sample = traces[bank.remap[lane]].samples[point].get(check_cycle)
        if enabled and latched is not None and latched[lane]:
            sample = spare_sample
            spare_used[lane] = True
        elif (enabled and free and new_lane is None and lane in consumed
              and not _passes(sample, bx, lane, types[lane])
              and _passes(spare_sample, bx, lane, types[lane])):
            sample = spare_sample
            spare_used[lane] = True
            new_lane = lane
            failover.events.append((point, check_cycle + 1, lane, bank.remap[lane]))

        ok = _passes(sample, bx, lane, types[lane])
        passed[lane] = ok
        if ok:
            lanes[lane] = list(sample.payload)
        if lane in consumed and (not ok or sample.tag.degraded):
            degraded = True

        # coverage of the degraded causes
        if lane in consumed and fcov.missing(*CAUSE_BINS):
            if not ok:
                source = bank.spare_lane if spare_used[lane] else bank.remap[lane]
                _cover_failure(sample, traces[source], check_cycle, bx, lane, enabled)
            elif sample.tag.degraded:
                fcov.hit("degraded/sender")

    if failover is not None and evaluated:
        if new_lane is not None:
            latched[new_lane] = True
            fcov.hit(f"failover/{point}")
        failover.end(point, new_lane)

    return Release(point=point, check_cycle=check_cycle, bx=bx, epoch=epoch, bank=bank,
                   lanes=lanes, passed=passed, degraded=degraded, spare_used=spare_used)
