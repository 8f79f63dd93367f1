# ============================================================================
# monitor.py : output lane monitors
# ============================================================================
"""One monitor per output lane: framing, CRC and a record of every frame.

The environment feeds each monitor one (valid, word) pair per cycle through
:meth:`LaneMonitor.sample`. After reset a lane must send zero words with
``out_valid`` low, then frames back to back. Anything else is recorded in
:attr:`LaneMonitor.errors`.
"""

from __future__ import annotations

from dataclasses import dataclass

from model import frames
from model.frames import Frame

WAIT, HUNT, FRAME = "wait", "hunt", "frame"


@dataclass
class Received:
    """One frame seen on an output lane."""

    cycle: int
    frame: Frame
    crc_ok: bool
    words: list

    @property
    def payload(self) -> list:
        return self.frame.payload


class LaneMonitor:
    """Frame monitor of one output lane."""

    def __init__(self, lane: int, name: str = ""):
        self.lane = lane
        self.name = name or f"out{lane}"
        self.frames = []
        self.errors = []
        self.reset()

    def reset(self):
        """Back to the after-reset state. Records are kept."""
        self.state = WAIT
        self.buffer = []
        self.lenient_until = None
        self.gap = None

    def allow_gap(self, length: int):
        """Accept once, where a header is due, exactly ``length`` zero words with out_valid high."""
        self.gap = [length, 0]

    def resync(self, until: int):
        """Tolerate cut frames and gaps before cycle ``until``, as after a BCR that moves
        the timeline."""
        self.lenient_until = until
        if self.state != WAIT:
            self.state = HUNT
            self.buffer = []

    def clear(self):
        self.frames = []
        self.errors = []

    # ------------------------------------------------------------------------
    # Per-cycle sample
    # ------------------------------------------------------------------------
    def _lenient(self, cycle: int) -> bool:
        return self.lenient_until is not None and cycle < self.lenient_until

    def _error(self, cycle: int, text: str):
        self.errors.append((cycle, f"{self.name}: {text}"))

    def sample(self, cycle: int, valid: int, word: int):
        if self.state == WAIT:
            if not valid:
                if word:
                    self._error(cycle, f"data 0x{word:08x} with out_valid low")
                return
            self.state = HUNT
            if not frames.is_marker(word):
                self._error(cycle, f"first valid word 0x{word:08x} is not a header")
                return

        if self.state == HUNT:
            if valid and frames.is_marker(word):
                self.state = FRAME
                self.buffer = [(cycle, word)]
            return

        # collecting a frame
        if not valid:
            if not self._lenient(cycle):
                start = self.buffer[0][0] if self.buffer else cycle
                self._error(cycle, f"out_valid low in the frame that began at cycle {start}")
            self.state = HUNT
            self.buffer = []
            return

        if not self.buffer and not frames.is_marker(word):
            if self.gap is not None and word == 0 and self.gap[1] < self.gap[0]:
                self.gap[1] += 1
                return
            if not self._lenient(cycle):
                self._error(cycle, f"word 0x{word:08x} where a header was due")
            self.state = HUNT
            return

        if not self.buffer and self.gap is not None and self.gap[1]:
            if self.gap[1] != self.gap[0]:
                self._error(cycle, f"gap of {self.gap[1]} zero words, expected {self.gap[0]}")
            self.gap = None

        self.buffer.append((cycle, word))
        if len(self.buffer) == frames.FRAME_WORDS:
            self._complete()

    def _complete(self):
        header_cycle = self.buffer[0][0]
        words = [word for _, word in self.buffer]
        parsed = frames.parse_frame(words)
        if parsed.ok:
            self.frames.append(Received(header_cycle, parsed.frame, True, words))
            self.buffer = []
            return

        # a frame cut short by a timeline restart: look for a later header
        if self._lenient(header_cycle):
            rest = self.buffer[1:]
            while rest and not frames.is_marker(rest[0][1]):
                rest = rest[1:]
            self.buffer = rest
            self.state = FRAME if rest else HUNT
            return

        self.frames.append(Received(header_cycle, parsed.frame, False, words))
        self._error(header_cycle, "frame " + ", ".join(parsed.errors))
        self.buffer = []

    # ------------------------------------------------------------------------
    # Queries
    # ------------------------------------------------------------------------
    def since(self, cycle: int) -> list:
        """Frames whose header came at or after ``cycle``."""
        return [received for received in self.frames if received.cycle >= cycle]

    def by_bx(self, since: int = 0) -> dict:
        """Frames from ``since`` on, keyed by header BX ID (later ones win)."""
        return {received.frame.bx: received for received in self.since(since)}
