# ============================================================================
# chip.py : expected output lanes from the words at the pins
# ============================================================================
"""Composition of the lane path and the cluster path.

The model takes what the block sees at its pins, cycle by cycle, and
returns every output frame with the cycle in which its header must leave.
Banked settings are given per epoch, and the epoch of every crossing
follows from the commits.
"""

from dataclasses import dataclass, field, replace
from typing import Dict, List, Optional, Sequence

from tb import fcov

from . import cluster, selector
from .config import BankConfig, SetupConfig
from .lanepath import (CHECK_OFFSET, FT_CAND, FT_HALO_COL, FT_HALO_ROW, FT_IDLE, FT_MAXIMA,
                       FT_UNERASED, MODE_ECAL, MODE_SELECTOR, NUM_LANES, OUT_AFTER_CHECK,
                       PAYLOAD_WORDS, SLOTS, Failover, Release, SetupWrite, Timeline, build_frame,
                       release, run_receiver)

OUT_MAXIMA, OUT_HALO_DOWN, OUT_HALO_LEFT, OUT_CAND = 0, 1, 2, 3
NUM_OUT_LANES = 4
EPOCH_MASK = 0xF

# Headers flagged after a BCR in cycle t that moves the timeline, from section 5.1
RESTART_FIRST = 5
RESTART_MAIN_LAST = 34
RESTART_HALO_LAST = 16


@dataclass
class Commit:
    """An armed commit: ARM completes in ``arm_cycle``, fires at ``commit_bx``."""

    arm_cycle: int
    commit_bx: int
    disarm_cycle: Optional[int] = None


@dataclass
class OutFrame:
    lane: int
    header_cycle: int
    words: List[int]
    bx: int
    frame_type: int
    degraded: bool
    epoch: int
    release: Optional[Release] = None


@dataclass
class ChipResult:
    timeline: Timeline
    traces: list
    releases: Dict[str, List[Release]] = field(default_factory=dict)
    frames: List[List[OutFrame]] = field(default_factory=list)
    commit_cycles: List[int] = field(default_factory=list)
    counts: Dict[tuple, int] = field(default_factory=dict)
    failover: Optional[Failover] = None

    def frame_at(self, lane: int, header_cycle: int) -> Optional[OutFrame]:
        for frame in self.frames[lane]:
            if frame.header_cycle == header_cycle:
                return frame
        return None


def down_payload(lanes: Sequence[Sequence[int]]) -> List[int]:
    """Row 0 of the chip and the relayed corner (16, 0)."""
    words = []
    for word in range(4):
        value = 0
        for index in range(4):
            value |= (lanes[4 * word + index][0] & 0xFF) << (8 * index)
        words.append(value)
    words.append(lanes[17][0] & 0xFF)
    return words + [0] * (PAYLOAD_WORDS - len(words))


class ChipModel:
    """Expected behaviour of one chip from reset release on.

    ``banks`` maps an epoch to the banked settings that crossings of that
    epoch use. Epoch 0 defaults to the reset values. A key may also count
    the commits without wrapping (16 for the epoch 0 after sixteen commits),
    which lets a long run give every commit a bank of its own. A count
    without a key of its own falls back to its 4-bit epoch.
    """

    def __init__(self, setup: SetupConfig, banks: Optional[Dict[int, BankConfig]] = None,
                 commits: Sequence[Commit] = ()):
        self.setup = setup
        self.banks = dict(banks or {})
        self.banks.setdefault(0, BankConfig())
        self.commits = list(commits)
        self._results = {}

    def bank(self, count: int) -> BankConfig:
        if count in self.banks:
            return self.banks[count]
        return self.banks[count & EPOCH_MASK]

    # ------------------------------------------------------------------------
    # Epochs
    # ------------------------------------------------------------------------
    def _epochs(self, timeline: Timeline):
        """Commit count of the crossing read by each point, per check cycle."""
        epoch = 0
        ring = [0] * SLOTS
        left_next = None
        pending = sorted(self.commits, key=lambda c: c.arm_cycle)
        armed: Optional[Commit] = None
        fired: List[int] = []
        by_point = {name: {} for name in CHECK_OFFSET}

        restamps = set(timeline.delay_writes)
        for t in range(timeline.cycles):
            # a DELAY write stamps every ring entry with the active epoch
            if t - 1 in restamps:
                ring = [epoch] * SLOTS
            offset = timeline.offset[t]
            if offset == 0:
                # crossings that the left point stepped past take the epoch before this commit
                left = timeline.left_seq[t]
                if left_next is not None:
                    for step in range((left - left_next) % SLOTS):
                        ring[(left_next + step) % SLOTS] = epoch
                left_next = (left + 1) % SLOTS

                # an ARM completing in this cycle is seen from the next one
                while pending and pending[0].arm_cycle < t and armed is None:
                    armed = pending.pop(0)
                if armed is not None and armed.disarm_cycle is not None \
                        and armed.disarm_cycle < t:
                    armed = None
                    fcov.hit("commit/disarmed")
                if armed is not None and timeline.left_bx[t] == armed.commit_bx:
                    epoch += 1
                    armed = None
                    fired.append(t)
                    fcov.hit("commit/fired")
                    if timeline.left_bx[t] == 0:
                        fcov.hit("commit/first_bx")
                    elif timeline.left_bx[t] == timeline.rx_orbit[t] - 1:
                        fcov.hit("commit/last_bx")
                ring[timeline.left_seq[t]] = epoch
                by_point["main"][t] = ring[timeline.main_seq[t]]
            if offset == CHECK_OFFSET["left"]:
                by_point["left"][t] = ring[timeline.left_seq[t]]
            if offset == CHECK_OFFSET["down"]:
                by_point["down"][t] = ring[timeline.down_seq[t]]
        return by_point, fired

    # ------------------------------------------------------------------------
    # Run
    # ------------------------------------------------------------------------
    def run(self, words: Sequence[Sequence[int]], valid: Sequence[Sequence[int]],
            bcr: Sequence[int] = (), force_hunt: Optional[Dict[int, Sequence[int]]] = None,
            keep_valid: bool = False, failover_clears: Sequence[int] = (),
            setup_writes: Sequence[SetupWrite] = ()) -> ChipResult:
        """``words[t][p]`` and ``valid[t][p]`` are the PHY inputs of cycle ``t``.

        ``failover_clears`` lists the cycles in which a FAILOVER_CLEAR write completes, and
        ``setup_writes`` the setup register writes made under traffic.
        """
        cycles = len(words)
        timeline = Timeline(self.setup, cycles, bcr, setup_writes)
        force_hunt = force_hunt or {}
        latency_changes = {lane: {} for lane in range(NUM_LANES)}
        for write in setup_writes:
            if write.lane is not None:
                latency_changes[write.lane][write.cycle] = write.latency

        traces = []
        for lane in range(NUM_LANES):
            lane_words = [int(row[lane]) for row in words]
            lane_valid = [int(row[lane]) for row in valid]
            traces.append(run_receiver(timeline, lane_words, lane_valid,
                                       self.setup.lane_latency[lane],
                                       force_hunt=force_hunt.get(lane, ()),
                                       keep_valid=keep_valid,
                                       latency_changes=latency_changes[lane]))

        epochs, fired = self._epochs(timeline)
        failover = Failover(failover_clears)
        result = ChipResult(timeline=timeline, traces=traces, commit_cycles=fired,
                            frames=[[] for _ in range(NUM_OUT_LANES)], failover=failover)
        for name in CHECK_OFFSET:
            result.releases[name] = []
            for t in sorted(epochs[name]):
                count = epochs[name][t]
                rel = self.release_under(result, name, t, count, failover)
                result.releases[name].append(rel)
                result.counts[(name, t)] = count
                self._frames(result, rel)

        for lane_frames in result.frames:
            lane_frames.sort(key=lambda f: f.header_cycle)
        self._flag_restarts(result, timeline.jumps)
        return result

    def release_under(self, result: ChipResult, point: str, check_cycle: int, count: int,
                      failover: Optional[Failover] = None) -> Release:
        """Release of one read point under the bank of commit count ``count``.

        Without ``failover`` no latch is looked at or changed, which suits a
        second look at a crossing after the run.
        """
        timeline = result.timeline
        bx, _ = timeline.point(point, check_cycle)

        # a restart in the cycle after the check cancels the evaluation
        following = check_cycle + 1
        evaluated = (following >= timeline.cycles
                     or timeline.offset[following] == CHECK_OFFSET[point] + 1)
        return release(point, check_cycle, bx, count & EPOCH_MASK, self.bank(count),
                       result.traces, timeline.disturbed[check_cycle], failover, evaluated)

    def frames_under(self, result: ChipResult, point: str, check_cycle: int,
                     count: int) -> List[OutFrame]:
        """Output frames of one release computed under the bank of ``count``."""
        scratch = ChipResult(timeline=result.timeline, traces=result.traces,
                             frames=[[] for _ in range(NUM_OUT_LANES)])
        self._frames(scratch, self.release_under(result, point, check_cycle, count))
        self._flag_restarts(scratch, result.timeline.jumps)
        return [frame for lane_frames in scratch.frames for frame in lane_frames]

    @staticmethod
    def _flag_restarts(result: ChipResult, jumps: Sequence[int]) -> None:
        """Frames of crossings cut by a BCR that moved the timeline are degraded."""
        for t in jumps:
            for lane, lane_frames in enumerate(result.frames):
                last = t + (RESTART_HALO_LAST if lane in (OUT_HALO_LEFT, OUT_HALO_DOWN)
                            else RESTART_MAIN_LAST)
                for index, frame in enumerate(lane_frames):
                    if frame.frame_type == FT_IDLE or frame.degraded:
                        continue
                    if t + RESTART_FIRST <= frame.header_cycle <= last:
                        lane_id = (frame.words[0] >> 8) & 0x1F
                        words = build_frame(frame.bx, lane_id, frame.frame_type,
                                            frame.words[1:1 + PAYLOAD_WORDS], 1, frame.epoch)
                        lane_frames[index] = replace(frame, words=words, degraded=True)
                        fcov.hit("degraded/restart")

    def _frames(self, result: ChipResult, rel: Release) -> None:
        bank = rel.bank
        mode = bank.chip_mode
        header = rel.check_cycle + OUT_AFTER_CHECK[rel.point]

        def emit(lane: int, frame_type: int, payload: Sequence[int], degraded: bool):
            if frame_type == FT_IDLE:
                payload, degraded = [0] * PAYLOAD_WORDS, False
            words = build_frame(rel.bx, bank.out_lane_id[lane], frame_type, payload,
                                int(degraded), rel.epoch)
            result.frames[lane].append(OutFrame(lane=lane, header_cycle=header, words=words,
                                                bx=rel.bx, frame_type=frame_type,
                                                degraded=degraded, epoch=rel.epoch,
                                                release=rel))

        if rel.point == "left":
            if mode == MODE_SELECTOR:
                emit(OUT_HALO_LEFT, FT_IDLE, [], False)
            else:
                emit(OUT_HALO_LEFT, FT_HALO_COL, rel.lanes[0], rel.degraded)
            return
        if rel.point == "down":
            if mode == MODE_SELECTOR:
                emit(OUT_HALO_DOWN, FT_IDLE, [], False)
            else:
                emit(OUT_HALO_DOWN, FT_HALO_ROW, down_payload(rel.lanes), rel.degraded)
            return

        if mode == MODE_SELECTOR:
            key = ("selector", id(bank), rel.bx, tuple(tuple(words) for words in rel.lanes))
            if key not in self._results:
                self._results[key] = selector.crossing_result(rel.lanes, bank, rel.bx)
            picked = self._results[key]
            emit(OUT_MAXIMA, FT_CAND, picked.max_words, rel.degraded)
            emit(OUT_CAND, FT_CAND, picked.cand_words, rel.degraded)
            return

        key = (id(bank), tuple(tuple(words) for words in rel.lanes))
        if key not in self._results:
            self._results[key] = cluster.crossing_result(rel.lanes, bank)
        outcome = self._results[key]
        degraded = rel.degraded or outcome.parity_error
        emit(OUT_MAXIMA, FT_MAXIMA, outcome.max_words, degraded)
        if mode == MODE_ECAL:
            emit(OUT_CAND, FT_UNERASED, outcome.unerased_words, degraded)
        else:
            emit(OUT_CAND, FT_IDLE, [], False)


def place_frames(cycles: int, frames) -> tuple:
    """PHY words and valid bits from ``(lane, header cycle, words, valid)`` entries.

    ``valid`` may be None for a frame sent whole. Later entries overwrite
    earlier ones word by word.
    """
    words = [[0] * NUM_LANES for _ in range(cycles)]
    valid = [[0] * NUM_LANES for _ in range(cycles)]
    for lane, start, frame_words, frame_valid in frames:
        for index, word in enumerate(frame_words):
            t = start + index
            if 0 <= t < cycles:
                words[t][lane] = word & 0xFFFFFFFF
                valid[t][lane] = 1 if frame_valid is None else int(frame_valid[index])
    return words, valid
