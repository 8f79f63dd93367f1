# ============================================================================
# bench.py : epc_lane_rx drive, record and compare
# ============================================================================
"""Stimulus is laid out cycle by cycle before a run. Cycle 0 is the first
cycle after reset, and the timer inputs of every cycle come from the
timeline model. After the run the recorded outputs are compared with the
receiver model cycle by cycle.
"""

from collections import defaultdict
from dataclasses import dataclass, field
from typing import Dict, List, Optional, Sequence

from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from model.config import SetupConfig
from model.lanepath import (HUNT, LOCKED, PHASES, RX_VALID_LAT, RX_WINDOW_LAT,
                            Timeline, build_frame, counter_value, latency_register,
                            run_receiver, status_value)

CLOCK_PS = 2500
TAG_CHECKED = (1 << 25) - 1
SETTLE = 8
# The receiver writes the tag row one cycle after the model accepts the header.
TAG_WRITE_DELAY = 1
STATE_LAG_MAX = 2
CLEAR_CRC, CLEAR_BX, CLEAR_LOCK = 1, 2, 4


@dataclass
class Record:
    state: List[int] = field(default_factory=list)
    slot_valid: List[int] = field(default_factory=list)
    latency: List[int] = field(default_factory=list)
    cnt_crc: List[int] = field(default_factory=list)
    cnt_bx: List[int] = field(default_factory=list)
    cnt_lock: List[int] = field(default_factory=list)
    lock_pulses: List[int] = field(default_factory=list)
    tag_writes: List[tuple] = field(default_factory=list)
    buf_writes: List[tuple] = field(default_factory=list)


def default_setup(latency: int = 3, **fields) -> SetupConfig:
    setup = SetupConfig(**fields)
    setup.lane_latency = [latency] * 24
    return setup


class Bench:
    """One run of the receiver from reset with a prepared input schedule."""

    def __init__(self, dut, setup: SetupConfig, cycles: int, bcr: Sequence[int] = (0,)):
        self.dut = dut
        self.setup = setup
        self.cycles = cycles
        self.timeline = Timeline(setup, cycles, bcr)
        self.words = [0] * cycles
        self.valid = [0] * cycles
        self.latency_changes: Dict[int, int] = {}
        self.force_hunt: set = set()
        self.clears: Dict[int, int] = defaultdict(int)
        self.record = Record()
        self.trace = None
        self.state_lag = None

    # ------------------------------------------------------------------------
    # Stimulus
    # ------------------------------------------------------------------------
    def latency_at(self, cycle: int) -> int:
        latency = self.setup.lane_latency[0]
        for start in sorted(self.latency_changes):
            if start <= cycle:
                latency = self.latency_changes[start]
        return latency

    def expected_bx(self, header_cycle: int, latency: Optional[int] = None) -> int:
        """BX ID a header at ``header_cycle`` must carry."""
        latency = self.latency_at(header_cycle) if latency is None else latency
        crossings, cycles = divmod(latency, PHASES)
        phase = self.timeline.phase[header_cycle]
        borrow = 1 if phase < cycles else 0
        return (self.timeline.bx[header_cycle] - crossings - borrow) % self.setup.orbit_len

    def frame(self, start: int, bx: Optional[int] = None, lane: int = 5, frame_type: int = 1,
              payload: Optional[Sequence[int]] = None, degraded: int = 0,
              epoch: int = 0) -> List[int]:
        if bx is None:
            bx = self.expected_bx(start)
        if payload is None:
            payload = [((start * 0x9E3779B1 + 0x01010101 * k) ^ (k << 28)) & 0x3FFFFFFF
                       for k in range(8)]
        return build_frame(bx, lane, frame_type, payload, degraded, epoch)

    def put(self, start: int, words: Sequence[int], valid: Optional[Sequence[int]] = None):
        for index, word in enumerate(words):
            t = start + index
            if 0 <= t < self.cycles:
                self.words[t] = word & 0xFFFFFFFF
                self.valid[t] = 1 if valid is None else int(valid[index])

    def stream(self, first: int, count: int, **fields) -> List[int]:
        """``count`` back-to-back good frames from ``first``. Returns the header cycles."""
        starts = [first + PHASES * k for k in range(count)]
        for start in starts:
            self.put(start, self.frame(start, **fields))
        return starts

    def set_latency(self, cycle: int, latency: int):
        self.latency_changes[cycle] = latency

    def clear(self, cycle: int, mask: int):
        self.clears[cycle] |= mask

    # ------------------------------------------------------------------------
    # Run
    # ------------------------------------------------------------------------
    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        self._drive_idle()
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 2)

    def _drive_idle(self):
        dut = self.dut
        for name in ("phy_data_i", "phy_valid_i", "bxt_bx_i", "bxt_phase_i", "bxt_offset_i",
                     "bxt_main_bx_i", "bxt_main_seq_i", "cfg_force_hunt_i", "cfg_flush_i",
                     "cfg_cnt_clear_i", "spy_play_sel_i", "spy_play_valid_i", "spy_play_data_i"):
            getattr(dut, name).value = 0
        dut.cfg_orbit_len_i.value = self.setup.orbit_len
        dut.cfg_latency_i.value = latency_register(self.setup.lane_latency[0])

    async def run(self, record: bool = True):
        """Reset, then drive every cycle of the schedule and record the outputs."""
        dut = self.dut
        timeline = self.timeline
        await self.reset()
        last = {}

        def drive(name, value):
            if last.get(name) != value:
                getattr(dut, name).value = value
                last[name] = value

        latency = self.setup.lane_latency[0]
        for t in range(self.cycles):
            await RisingEdge(dut.clk)
            if t in self.latency_changes:
                latency = self.latency_changes[t]
            drive("phy_data_i", self.words[t])
            drive("phy_valid_i", self.valid[t])
            drive("bxt_bx_i", timeline.bx[t])
            drive("bxt_phase_i", timeline.phase[t])
            drive("bxt_offset_i", timeline.offset[t])
            drive("bxt_main_bx_i", timeline.main_bx[t])
            drive("bxt_main_seq_i", timeline.main_seq[t])
            drive("cfg_latency_i", latency_register(latency))
            drive("cfg_force_hunt_i", 1 if t in self.force_hunt else 0)
            drive("cfg_cnt_clear_i", self.clears.get(t, 0))
            if record:
                await ReadOnly()
                self._sample(t)
        await RisingEdge(dut.clk)

    def _sample(self, t: int):
        dut, rec = self.dut, self.record
        rec.state.append(int(dut.rx_sync_state_o.value))
        rec.slot_valid.append(int(dut.rx_slot_valid_o.value))
        rec.latency.append(int(dut.rx_last_latency_o.value))
        rec.cnt_crc.append(int(dut.rx_cnt_crc_o.value))
        rec.cnt_bx.append(int(dut.rx_cnt_bx_o.value))
        rec.cnt_lock.append(int(dut.rx_cnt_lock_o.value))
        if int(dut.rx_lock_loss_o.value):
            rec.lock_pulses.append(t)
        if int(dut.rx_tag_we_o.value):
            rec.tag_writes.append((t, int(dut.rx_tag_waddr_o.value),
                                   int(dut.rx_tag_wdata_o.value) & TAG_CHECKED))
        if int(dut.rx_buf_we_o.value):
            rec.buf_writes.append((t, int(dut.rx_buf_waddr_o.value),
                                   int(dut.rx_buf_wdata_o.value)))

    # ------------------------------------------------------------------------
    # Model and comparison
    # ------------------------------------------------------------------------
    def model(self):
        if self.trace is None:
            self.trace = run_receiver(self.timeline, self.words, self.valid,
                                      self.setup.lane_latency[0],
                                      force_hunt=sorted(self.force_hunt), keep_valid=True,
                                      latency_changes=self.latency_changes)
        return self.trace

    def clear_cycles(self, mask: int) -> List[int]:
        return sorted(c for c, m in self.clears.items() if m & mask)

    def compare(self) -> List[str]:
        """Every difference between the recorded outputs and the model."""
        trace = self.model()
        rec = self.record
        errors: List[str] = []

        def first(kind: str, items: List[str]):
            if items:
                errors.append(f"{kind}: {len(items)} mismatches, first: " + "; ".join(items[:4]))

        # The sync state output may trail the receiver by a fixed number of
        # cycles, because its timing at the port is not specified. Every
        # other output is compared cycle exact.
        state_errors = None
        for lag in range(STATE_LAG_MAX + 1):
            bad = [f"cycle {t} dut {rec.state[t]} model {trace.state[t - lag]} (lag {lag})"
                   for t in range(lag, len(rec.state))
                   if rec.state[t] != trace.state[t - lag] and not self._forced(t, lag, rec)]
            if not bad:
                self.state_lag = lag
                state_errors = None
                break
            if state_errors is None or len(bad) < len(state_errors):
                state_errors = bad
        first("sync state", state_errors or [])

        # slot valid bits
        first("slot valid", [f"cycle {t} dut {d:08x} model {m:08x}"
                             for t, (d, m) in enumerate(zip(rec.slot_valid, trace.slot_valid))
                             if d != m])

        # tag RAM writes, cycle exact
        model_tags = [(c + TAG_WRITE_DELAY, s, w & TAG_CHECKED) for c, s, w in trace.tag_writes
                      if c + TAG_WRITE_DELAY < self.cycles]
        if rec.tag_writes != model_tags:
            missing = [w for w in model_tags if w not in rec.tag_writes]
            extra = [w for w in rec.tag_writes if w not in model_tags]
            errors.append(f"tag writes: missing {self._fmt(missing)} unexpected {self._fmt(extra)}")

        errors += self._compare_rows(trace)

        # counters and status once the model value has settled
        counters = [("CNT_CRC", rec.cnt_crc, trace.crc_events, CLEAR_CRC),
                    ("CNT_BX", rec.cnt_bx, trace.bx_events, CLEAR_BX),
                    ("CNT_LOCK_LOSS", rec.cnt_lock, trace.lock_events, CLEAR_LOCK)]
        for name, seen, events, mask in counters:
            clears = self.clear_cycles(mask)
            bad = []
            for t in range(SETTLE, self.cycles):
                value = counter_value(events, clears, t - 1)
                if value != counter_value(events, clears, t - SETTLE):
                    continue
                if seen[t] != value:
                    bad.append(f"cycle {t} dut {seen[t]} model {value}")
            first(name, bad)

        bad = []
        for t in range(SETTLE, self.cycles):
            value = status_value(trace, t - SETTLE)
            if value is None or value != status_value(trace, t - 1):
                continue
            if rec.latency[t] != value:
                bad.append(f"cycle {t} dut {rec.latency[t]:04x} model {value:04x}")
        first("last latency", bad)

        # one lock loss pulse per loss, at most four cycles after the fourth miss
        cutoff = self.cycles - 5
        pulses = list(rec.lock_pulses)
        unmatched = []
        for event in trace.lock_events:
            if event > cutoff:
                break
            match = [p for p in pulses if event <= p <= event + 4]
            if match:
                pulses.remove(match[0])
            else:
                unmatched.append(event)
        if unmatched or [p for p in pulses if p <= cutoff]:
            errors.append(f"lock loss pulses: losses without a pulse {unmatched[:6]}, "
                          f"pulses without a loss {pulses[:6]}")
        return errors

    def _forced(self, t: int, lag: int, rec: Record) -> bool:
        """A forced hunt shows at the port in the next cycle, without the lag."""
        return rec.state[t] == HUNT and any(t - 1 - lag <= f <= t - 1 for f in self.force_hunt)

    def _compare_rows(self, trace) -> List[str]:
        """Buffer rows: only accepted frames write, and good frames land whole."""
        windows = []
        for frame in trace.frames:
            if frame.accepted:
                crc_cycle = frame.header_cycle + PHASES - 1
                windows.append((frame.header_cycle + RX_WINDOW_LAT,
                                crc_cycle + RX_VALID_LAT - 1, frame))
        errors = []
        stray = []
        last_write = {}
        for cycle, address, data in self.record.buf_writes:
            owner = None
            for begin, end, frame in windows:
                if begin <= cycle <= end and address // 4 == frame.slot:
                    owner = frame
            if owner is None:
                stray.append(f"cycle {cycle} row {address} data {data:016x}")
                continue
            last_write[(id(owner), address % 4)] = data
        if stray:
            errors.append(f"buffer writes outside an accepted frame: {len(stray)}, "
                          + "; ".join(stray[:4]))

        # only rows of a slot that becomes valid must hold the frame
        validated = set(trace.valid_sets)
        lost = []
        for begin, end, frame in windows:
            if (end + 1, frame.slot) not in validated:
                continue
            for row in range(4):
                want = frame.payload[2 * row] | (frame.payload[2 * row + 1] << 32)
                got = last_write.get((id(frame), row))
                if got != want:
                    shown = "none" if got is None else f"{got:016x}"
                    lost.append(f"header {frame.header_cycle} slot {frame.slot} row {row} "
                                f"dut {shown} model {want:016x}")
        if lost:
            errors.append(f"buffer rows: {len(lost)} wrong, " + "; ".join(lost[:4]))
        return errors

    @staticmethod
    def _fmt(items) -> str:
        return "[" + ", ".join(f"({c}, {s}, {w:07x})" for c, s, w in items[:4]) + \
            (" ...]" if len(items) > 4 else "]")

    def check(self):
        errors = self.compare()
        assert not errors, "\n".join(errors)
        return self.trace


# ----------------------------------------------------------------------------
# Trace queries for the scenario checks
# ----------------------------------------------------------------------------
def locked_from(trace, after: int = 0) -> Optional[int]:
    """First cycle at or after ``after`` in which the model is locked."""
    for t in range(after, len(trace.state)):
        if trace.state[t] == LOCKED:
            return t
    return None


def frame_at(trace, header_cycle: int):
    for frame in trace.frames:
        if frame.header_cycle == header_cycle:
            return frame
    return None


def valid_cycles(trace, slot: int) -> List[int]:
    return [t for t, mask in enumerate(trace.slot_valid) if (mask >> slot) & 1]

