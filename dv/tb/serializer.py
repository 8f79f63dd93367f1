# ============================================================================
# serializer.py : upstream serializer models on the PHY lanes
# ============================================================================
"""Models of the 24 upstream serializers that drive ``phy_data`` and ``phy_valid``.

Each physical lane sends one frame per crossing, its header arriving a set
number of cycles (the lane latency) after the start of that crossing on the
testbench timeline. All lanes are assembled into one bus write per cycle by
:meth:`Serializer.drive`, which the environment calls once per clock.
"""

from __future__ import annotations

import random
from collections import defaultdict
from dataclasses import dataclass

from model import frames
from model.frames import Frame, FrameType

NUM_LANES = frames.NUM_LANES


# ----------------------------------------------------------------------------
# Faults
# ----------------------------------------------------------------------------
@dataclass(frozen=True)
class Fault:
    """One error injected into one frame. Build with the class methods."""

    kind: str
    word: int = 1
    bit: int = 0
    value: int | None = None
    delta: int = 0
    fix_crc: bool = True
    words: tuple = ()

    @classmethod
    def crc(cls, word: int = 1, bit: int = 0) -> "Fault":
        """Flip one bit of payload word 1 to 8, or of the CRC word (9)."""
        return cls("crc", word=word, bit=bit)

    @classmethod
    def bx(cls, delta: int = 1, value: int | None = None, fix_crc: bool = True) -> "Fault":
        """Header BX ID moved by ``delta`` or set to ``value``."""
        return cls("bx", delta=delta, value=value, fix_crc=fix_crc)

    @classmethod
    def lane_id(cls, value: int) -> "Fault":
        return cls("lane_id", value=value)

    @classmethod
    def ftype(cls, value: int) -> "Fault":
        return cls("ftype", value=value)

    @classmethod
    def marker(cls, value: int = 0x00) -> "Fault":
        return cls("marker", value=value)

    @classmethod
    def drop_valid(cls, *words: int) -> "Fault":
        """``phy_valid`` low on the given word positions (0 header, 9 CRC)."""
        return cls("drop_valid", words=tuple(words))

    @classmethod
    def silence(cls) -> "Fault":
        """Nothing sent for the crossing."""
        return cls("silence")

    @classmethod
    def garbage(cls) -> "Fault":
        """Ten valid words of random data that never carry the marker."""
        return cls("garbage")


# ----------------------------------------------------------------------------
# Lane setup
# ----------------------------------------------------------------------------
@dataclass
class LaneSetup:
    lane_id: int
    ftype: int = FrameType.IDLE
    latency: int = 0
    active: bool = False
    degraded: int = 0
    epoch: int = 0


@dataclass
class SentFrame:
    """A frame as it went out, after faults."""

    frame: Frame
    words: list
    valid: list
    cycle: int


# ----------------------------------------------------------------------------
# Serializer bank
# ----------------------------------------------------------------------------
class Serializer:
    """All 24 upstream serializers.

    ``timeline`` gives the cycle at which each crossing starts and its BX ID
    (see :class:`tb.env.Timeline`). Crossings are numbered from the first BCR.
    """

    def __init__(self, dut, timeline, seed: int = 1):
        self.dut = dut
        self.timeline = timeline
        self.lanes = [LaneSetup(lane_id=lane) for lane in range(NUM_LANES)]
        self.payloads = {}
        self.frame_fields = {}
        self.faults = defaultdict(list)
        self.latency_changes = defaultdict(list)
        self.source = None
        self.sent = {}
        self.next_crossing = None
        self.last_crossing = None
        self.rng = random.Random(seed)
        self._pending = defaultdict(dict)
        self._bus = (None, None)

    # ------------------------------------------------------------------------
    # Setup
    # ------------------------------------------------------------------------
    def setup(self, lane: int, lane_id=None, ftype=None, latency=None, active=True,
              degraded=None, epoch=None):
        """Header fields and latency of one physical lane."""
        setup = self.lanes[lane]
        if lane_id is not None:
            setup.lane_id = lane_id
        if ftype is not None:
            setup.ftype = int(ftype)
        if latency is not None:
            if latency < 0:
                raise ValueError("lane latency must not be negative")
            setup.latency = latency
        if degraded is not None:
            setup.degraded = degraded
        if epoch is not None:
            setup.epoch = epoch
        setup.active = active

    def setup_mode(self, mode, latencies=0):
        """Physical lane l carries logical lane l with the type of the mode.

        ``latencies`` is one value for all lanes or a sequence of 24.
        Unused lanes are switched off.
        """
        for lane in range(NUM_LANES):
            latency = latencies if isinstance(latencies, int) else latencies[lane]
            ftype = frames.input_type(mode, lane)
            self.setup(lane, lane_id=lane, ftype=ftype if ftype is not None else FrameType.IDLE,
                       latency=latency, active=ftype is not None)

    def set_payload(self, lane: int, crossing: int, payload, **fields):
        """Payload of one frame. ``fields`` may set degraded, epoch, lane_id or ftype."""
        self.payloads[(lane, crossing)] = list(payload)
        if fields:
            self.frame_fields[(lane, crossing)] = fields

    def set_source(self, source):
        """``source(lane, crossing, bx)`` returns a Frame, or None for silence.

        It replaces the lane setup and payloads for every active lane.
        """
        self.source = source

    def set_latency(self, lane: int, latency: int, crossing: int):
        """New latency from ``crossing`` on. Overlapping frames are cut."""
        self.latency_changes[lane].append((crossing, latency))
        self.latency_changes[lane].sort()

    def inject(self, lane: int, crossing: int, *faults: Fault):
        self.faults[(lane, crossing)].extend(faults)

    def start(self, crossing: int = 0, last: int | None = None):
        """Send crossings ``crossing`` to ``last`` (open-ended when None)."""
        self.next_crossing = crossing
        self.last_crossing = last

    def stop(self):
        self.next_crossing = None

    def place(self, lane: int, cycle: int, words, valid=None):
        """Raw words on one lane from ``cycle`` on, outside the crossing timeline."""
        for position, word in enumerate(words):
            flag = 1 if valid is None else valid[position]
            self._pending[cycle + position][lane] = (word & frames.WORD_MASK, flag)

    def latency_at(self, lane: int, crossing: int) -> int:
        latency = self.lanes[lane].latency
        for first, value in self.latency_changes[lane]:
            if first <= crossing:
                latency = value
        return latency

    # ------------------------------------------------------------------------
    # Frame assembly
    # ------------------------------------------------------------------------
    def frame_for(self, lane: int, crossing: int, bx: int):
        if self.source is not None:
            return self.source(lane, crossing, bx)
        setup = self.lanes[lane]
        fields = dict(lane_id=setup.lane_id, ftype=setup.ftype, degraded=setup.degraded,
                      epoch=setup.epoch)
        fields.update(self.frame_fields.get((lane, crossing), {}))
        payload = self.payloads.get((lane, crossing), [0] * frames.PAYLOAD_WORDS)
        return Frame(bx=bx, payload=payload, **fields)

    def _apply(self, fault: Fault, frame: Frame, words: list, valid: list):
        header = frame.header
        changed = None
        if fault.kind == "crc":
            words[fault.word] ^= 1 << fault.bit
        elif fault.kind == "bx":
            bx = fault.value if fault.value is not None else header.bx + fault.delta
            changed = frames.Header(bx % 4096, header.lane_id, header.ftype, header.degraded,
                                    header.epoch, header.marker)
        elif fault.kind == "lane_id":
            changed = frames.Header(header.bx, fault.value, header.ftype, header.degraded,
                                    header.epoch, header.marker)
        elif fault.kind == "ftype":
            changed = frames.Header(header.bx, header.lane_id, fault.value, header.degraded,
                                    header.epoch, header.marker)
        elif fault.kind == "marker":
            changed = frames.Header(header.bx, header.lane_id, header.ftype, header.degraded,
                                    header.epoch, fault.value)
        elif fault.kind == "drop_valid":
            for position in fault.words:
                valid[position] = 0
        elif fault.kind == "silence":
            words[:] = [0] * frames.FRAME_WORDS
            valid[:] = [0] * frames.FRAME_WORDS
        elif fault.kind == "garbage":
            for position in range(frames.FRAME_WORDS):
                word = self.rng.getrandbits(32)
                if frames.is_marker(word):
                    word ^= 1 << 31
                words[position] = word
                valid[position] = 1
        else:
            raise ValueError(f"unknown fault {fault.kind}")

        if changed is not None:
            words[0] = changed.pack()
            if fault.fix_crc:
                words[9] = frames.crc16_words(words[:9])

    def _schedule(self, crossing: int, now: int):
        start = self.timeline.start(crossing)
        bx = self.timeline.bx(crossing)
        for lane in range(NUM_LANES):
            if not self.lanes[lane].active:
                continue
            frame = self.frame_for(lane, crossing, bx)
            faults = self.faults.pop((lane, crossing), [])
            if frame is None:
                continue
            words = frame.words()
            valid = [1] * frames.FRAME_WORDS
            for fault in faults:
                self._apply(fault, frame, words, valid)

            first = start + self.latency_at(lane, crossing)
            for position in range(frames.FRAME_WORDS):
                if first + position >= now:
                    self._pending[first + position][lane] = (words[position], valid[position])
            self.sent[(lane, crossing)] = SentFrame(frame, words, valid, first)

    # ------------------------------------------------------------------------
    # Per-cycle drive
    # ------------------------------------------------------------------------
    def drive(self, cycle: int):
        """Write phy_data and phy_valid for ``cycle``."""
        while (self.next_crossing is not None and self.timeline.synced
               and self.timeline.start(self.next_crossing) <= cycle):
            if self.last_crossing is not None and self.next_crossing > self.last_crossing:
                self.next_crossing = None
                break
            self._schedule(self.next_crossing, cycle)
            self.next_crossing += 1

        data = 0
        valid = 0
        for lane, (word, word_valid) in self._pending.pop(cycle, {}).items():
            data |= word << (32 * lane)
            valid |= word_valid << lane
        if (data, valid) != self._bus:
            self.dut.phy_data.value = data
            self.dut.phy_valid.value = valid
            self._bus = (data, valid)

    def idle(self) -> bool:
        """True when nothing is scheduled or still on the wire."""
        return self.next_crossing is None and not self._pending
