# ============================================================================
# spy.py : spy capture, inject playback and occupancy monitor
# ============================================================================
from dataclasses import dataclass, field
from typing import Callable, Dict, List, Optional, Sequence

import numpy as np
from tb import fcov

from . import frames
from .lanepath import MARKER, frame_crc

# ----------------------------------------------------------------------------
# Sizes
# ----------------------------------------------------------------------------
ROWS        = 256
PLAY_ROWS   = 250
RAM_LANES   = 8
INPUT_RAMS  = 3
OUTPUT_RAM  = 3
PLAY_LEAD   = 3
COUNT_MAX   = 0xFFFF_FFFF
OWN_COLUMNS = 16
OWN_ROWS    = 32


# ----------------------------------------------------------------------------
# Monitor timing, in cycles
# ----------------------------------------------------------------------------
MON_ADD_AFTER_CHECK = 15
MON_CTRL_ACTS_AFTER = 1
MON_CUT_FIRST       = -6
MON_CUT_LAST        = 2
MON_SNAPSHOT        = 1 << 0
MON_CLEAR           = 1 << 1


# ----------------------------------------------------------------------------
# Capture window
# ----------------------------------------------------------------------------
@dataclass
class Window:
    """Rows written by one capture and the status it leaves."""

    rows: Dict[int, int] = field(default_factory=dict)
    start: int = 0
    end: int = 0
    wrapped: bool = False
    triggered: bool = False
    running: bool = True
    trigger_cycle: Optional[int] = None

    def status(self) -> int:
        return (int(self.running) | int(self.triggered) << 1 | int(self.wrapped) << 2
                | self.start << 8 | self.end << 16)


def capture(start_write: int, bx_of: Callable[[int], int], trigger_bx: int, post: int,
            orbit: int, stop_write: Optional[int] = None, until: Optional[int] = None,
            writes: Sequence[tuple] = ()) -> Window:
    """Capture started by a write completing in ``start_write``.

    ``bx_of(cycle)`` gives the local BX ID of a cycle. The capture runs until
    the trigger window closes, the cycle ``stop_write`` or the cycle ``until``.
    ``writes`` holds (cycle, "trigger" or "post", value) register writes made
    during the capture.
    """
    window = Window()
    cycle = start_write + 1
    stop_at = None
    row_count = 0
    pending = sorted(writes)
    while True:
        while pending and pending[0][0] < cycle:
            _, name, value = pending.pop(0)
            if name == "trigger":
                trigger_bx = value
            else:
                post = value

        row = row_count % ROWS
        window.rows[row] = cycle
        if row == 0 and row_count >= ROWS:
            window.wrapped = True
        window.end = row
        row_count += 1

        if window.trigger_cycle is None and trigger_bx < orbit and bx_of(cycle) == trigger_bx:
            window.trigger_cycle = cycle
            stop_at = cycle + post
        if stop_at is not None and cycle == stop_at:
            window.triggered = True
            window.running = False
            fcov.hit("spy/capture_triggered")
            break
        if stop_write is not None and cycle == stop_write:
            window.running = False
            fcov.hit("spy/capture_stopped")
            break
        if until is not None and cycle == until:
            break
        cycle += 1

    if window.wrapped:
        fcov.hit("spy/capture_wrapped")
    if writes:
        fcov.hit("spy/capture_reprogrammed")
    window.start = (window.end + 1) % ROWS if window.wrapped else 0
    return window


# ----------------------------------------------------------------------------
# Playback
# ----------------------------------------------------------------------------
def first_play_cycle(write_cycle: int, phase_of: Callable[[int], int]) -> int:
    """Cycle in which row 0 is presented after a PLAYBACK write in ``write_cycle``."""
    cycle = write_cycle + PLAY_LEAD
    while phase_of(cycle) != 0:
        cycle += 1
    return cycle


def played_bx(local_bx: int, phase: int, crossings: int, cycles: int, orbit: int) -> int:
    """Header BX ID for a word reaching a receiver with latency (q, r)."""
    return (local_bx - crossings - (1 if phase < cycles else 0)) % orbit


def play_lane(stored: Sequence[int], first: int, cycles: int, bx_of: Callable[[int], int],
              phase_of: Callable[[int], int], latency: int, orbit: int,
              crc_keep: bool = False) -> Dict[int, int]:
    """Words of one lane presented from ``first`` for ``cycles`` cycles.

    ``stored`` holds the 250 played rows of the lane. Headers with a marker get
    the local BX ID and the CRC word nine cycles later is recomputed. With
    ``crc_keep`` the stored CRC word is played instead, with bits 15:0 changed
    by the difference the new BX ID makes to the frame's CRC.
    """
    crossings, residue = divmod(latency, frames.PHASES)
    out = {}
    frame = []
    stored_frame = []
    marked = False
    for index in range(cycles):
        cycle = first + index
        row = index % PLAY_ROWS
        word = int(stored[row]) & frames.WORD_MASK
        position = row % frames.FRAME_WORDS
        if position == 0:
            marked = (word >> 25) == MARKER
            frame = []
            fcov.hit("inject/header" if marked else "inject/unmarked")
            stored_frame = []
            if marked:
                stored_frame.append(word)
                bx = played_bx(bx_of(cycle), phase_of(cycle), crossings, residue, orbit)
                word = (word & ~(0xFFF << 13)) | bx << 13
        elif position == frames.FRAME_WORDS - 1 and marked:
            if crc_keep:
                word ^= frame_crc(frame) ^ frame_crc(stored_frame)
            else:
                word = frame_crc(frame)
        else:
            stored_frame.append(word)
        frame.append(word)
        out[cycle] = word
    return out


def pattern_bx(first: int, frame: int, bx_of: Callable[[int], int], phase_of, latency: int,
               orbit: int, loop: int = 0) -> int:
    """BX ID carried by pattern frame ``frame`` in loop ``loop`` of the playback."""
    cycle = first + loop * PLAY_ROWS + frame * frames.FRAME_WORDS
    crossings, residue = divmod(latency, frames.PHASES)
    fcov.hit("inject/header")
    return played_bx(bx_of(cycle), phase_of(cycle), crossings, residue, orbit)


# ----------------------------------------------------------------------------
# Occupancy monitor
# ----------------------------------------------------------------------------
def block_hits(towers: np.ndarray, threshold: int) -> List[int]:
    """Towers at or above ``threshold`` per block, from a [row, column] image."""
    own = np.asarray(towers)[:OWN_ROWS, :OWN_COLUMNS] >= threshold
    counts = [0] * frames.NUM_BLOCKS
    for row in range(OWN_ROWS):
        for column in range(OWN_COLUMNS):
            if own[row, column]:
                counts[frames.block_of(column, row)[0]] += 1
    return counts


class Monitor:
    """Live counts and snapshot of the eight blocks."""

    def __init__(self):
        self.live = [0] * frames.NUM_BLOCKS
        self.snapshot_counts = [0] * frames.NUM_BLOCKS

    def add(self, hits: Sequence[int]):
        """A crossing as released, degraded or not."""
        self.live = [min(COUNT_MAX, live + hit) for live, hit in zip(self.live, hits)]

    def control(self, snapshot: bool, clear: bool):
        if snapshot:
            self.snapshot_counts = list(self.live)
        if clear:
            self.live = [0] * frames.NUM_BLOCKS


# ----------------------------------------------------------------------------
# Counted crossings
# ----------------------------------------------------------------------------
def counted_checks(checks: Sequence[int], moves: Sequence[int]) -> List[int]:
    """Main release checks whose crossing the monitor adds.

    ``checks`` are the cycles at schedule offset 0 and ``moves`` the cycles of
    the BCR pulses that move the timeline. A pulse in cycle t cuts every
    crossing whose check lies in t - 6 to t + 2, and a cut crossing is never
    added, even when the aligner streams it again.
    """
    counted = []
    for check in checks:
        if any(MON_CUT_FIRST <= check - pulse <= MON_CUT_LAST for pulse in moves):
            fcov.hit("monitor/restart_cut")
        else:
            counted.append(check)
    return counted


def monitor_snapshots(adds: Sequence[tuple], writes: Sequence[tuple]) -> List[Optional[list]]:
    """MON_COUNT0-7 after each snapshot of ``writes``.

    ``adds`` holds (add cycle, hits per block) and ``writes`` (MON_CTRL bits,
    cycle w) in order. A strobe acts in w + 1, a snapshot ahead of that
    cycle's add and a clear after it, so the clear discards the add. A
    snapshot before the first clear in ``writes`` gives None, because the
    counts before it are not known here.
    """
    events = [(cycle, 1, hits) for cycle, hits in adds]
    for index, (bits, cycle) in enumerate(writes):
        if bits & MON_SNAPSHOT:
            events.append((cycle + MON_CTRL_ACTS_AFTER, 0, index))
        if bits & MON_CLEAR:
            events.append((cycle + MON_CTRL_ACTS_AFTER, 2, index))
    monitor = Monitor()
    cleared = False
    results = {}
    for _, order, item in sorted(events, key=lambda event: event[:2]):
        if order == 1:
            monitor.add(item)
        elif order == 0:
            monitor.control(snapshot=True, clear=False)
            results[item] = list(monitor.snapshot_counts) if cleared else None
        else:
            monitor.control(snapshot=False, clear=True)
            cleared = True
    return [results[index] for index, (bits, _) in enumerate(writes) if bits & MON_SNAPSHOT]
