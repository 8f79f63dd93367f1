# ============================================================================
# env.py : top-level testbench environment
# ============================================================================
"""Clock, reset, BCR, APB access, serializers and output monitors of epc_top.

Cycle n is the clock period that follows the n-th rising edge counted by the
environment. Inputs written for cycle n are sampled by the DUT at edge n + 1,
and outputs read in cycle n are those the DUT presents after edge n. A BCR
driven in cycle t makes cycle t + 3 phase 0 of the next crossing.
"""

from __future__ import annotations

import heapq
import logging
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.apb import ApbBus, ApbMaster

from model import frames
from model.frames import OutLane
from model.lanepath import BCR_DISTURB
from tb import fcov, regs
from tb.monitor import LaneMonitor
from tb.serializer import Serializer

CLOCK_PERIOD_PS = 2500
PHASES = frames.PHASES

# ----------------------------------------------------------------------------
# Reset values and output timing of the interface specification
# ----------------------------------------------------------------------------
RESET_ORBIT_LEN  = 3564
RESET_BCR_OFFSET = 0
MAIN_TO_HEADER   = 32
HALO_TO_HEADER   = 14
RESET_RELEASE    = 2
BCR_EFFECT       = 3
BCR_PHASE        = PHASES - BCR_EFFECT
FIRST_WINDOW     = BCR_DISTURB


@dataclass
class Delay:
    """Read point delays in crossings and the release phase (DELAY register)."""

    h_left: int = 1
    h_down: int = 2
    align: int = 4
    phase: int = 0

    def pack(self) -> int:
        return self.h_left | self.h_down << 8 | self.align << 16 | self.phase << 24


# ----------------------------------------------------------------------------
# Recorded input pins
# ----------------------------------------------------------------------------
def model_inputs(pins: dict, first: int, last: int, idle: tuple | None = None) -> tuple:
    """Lane words, valid bits and BCR cycles of the recorded input pins from ``first`` on.

    ``pins`` maps a cycle to (phy_data, phy_valid, bcr, ...), and BCR cycles
    count from ``first``. A cycle missing from the record reads as ``idle``,
    or fails when ``idle`` is None.
    """
    words, valid, bcr = [], [], []
    for cycle in range(first, last + 1):
        record = pins[cycle] if idle is None else pins.get(cycle, idle)
        data, lanes, pulse = record[:3]
        words.append([(data >> (32 * lane)) & frames.WORD_MASK for lane in range(frames.NUM_LANES)])
        valid.append([(lanes >> lane) & 1 for lane in range(frames.NUM_LANES)])
        if pulse:
            bcr.append(cycle - first)
    return words, valid, bcr


# ----------------------------------------------------------------------------
# Crossing timeline
# ----------------------------------------------------------------------------
class Timeline:
    """Crossing numbers, start cycles and BX IDs as set by BCR pulses.

    Crossing 0 starts BCR_EFFECT cycles after the first BCR. A later BCR
    starts a new segment: the crossing in progress BCR_EFFECT - 1 cycles
    after the pulse is cut short, and the next crossing number starts in the
    cycle after that with BX ID equal to the offset.
    """

    def __init__(self, orbit: int = RESET_ORBIT_LEN, offset: int = RESET_BCR_OFFSET):
        self.orbit = orbit
        self.offset = offset
        self.segments = []
        self.segment_orbits = {}

    @property
    def synced(self) -> bool:
        return bool(self.segments)

    def restart(self, bcr_cycle: int) -> int:
        """Record a BCR driven in ``bcr_cycle``. Returns the first new crossing."""
        effect = bcr_cycle + BCR_EFFECT
        first = 0 if not self.segments else self.locate(effect - 1)[0] + 1
        self.segments = [segment for segment in self.segments if segment[0] < first]
        self.segments.append((first, effect, self.offset))
        self.segment_orbits[first] = self.orbit
        return first

    def set_orbit(self, orbit: int, crossing: int):
        """New orbit length from ``crossing`` on, with the BX IDs before it kept.

        The step into ``crossing`` already wraps at the new length, and a BX ID at
        or above it steps to 0 (section 5.4).
        """
        previous = self.bx(crossing - 1)
        bx = 0 if previous + 1 >= orbit else previous + 1
        start = self.start(crossing)
        for first, _, _ in self.segments:
            self.segment_orbits.setdefault(first, self.orbit)
        self.segments = [segment for segment in self.segments if segment[0] < crossing]
        self.segments.append((crossing, start, bx))
        self.segment_orbits[crossing] = orbit
        self.orbit = orbit

    def _segment(self, crossing: int):
        if not self.segments:
            raise RuntimeError("the timeline has no BCR yet")
        chosen = self.segments[0]
        for segment in self.segments:
            if crossing >= segment[0]:
                chosen = segment
        return chosen

    def start(self, crossing: int) -> int:
        """Cycle of phase 0 of ``crossing``."""
        first, cycle, _ = self._segment(crossing)
        return cycle + PHASES * (crossing - first)

    def bx(self, crossing: int) -> int:
        # each segment counts under the orbit length it started with
        first, _, offset = self._segment(crossing)
        return (offset + crossing - first) % self.segment_orbits.get(first, self.orbit)

    def locate(self, cycle: int) -> tuple:
        """(crossing, phase) of a cycle."""
        if not self.segments:
            raise RuntimeError("the timeline has no BCR yet")
        for first, start, _ in reversed(self.segments):
            if cycle >= start:
                break
        return first + (cycle - start) // PHASES, (cycle - start) % PHASES


# ----------------------------------------------------------------------------
# Environment
# ----------------------------------------------------------------------------
class Env:
    """Testbench around epc_top. Call ``await env.start()`` first."""

    def __init__(self, dut, seed: int = 1, cycle_limit: int = 1_000_000):
        self.dut = dut
        self.seed = seed
        self.cycle_limit = cycle_limit
        self.cycle = 0
        self.timeline = Timeline()
        self.delay = Delay()
        self.serializer = Serializer(dut, self.timeline, seed)
        self.monitors = [LaneMonitor(lane.value, lane.name.lower()) for lane in OutLane]
        self.apb = None
        self.last_bcr = None
        self.last_move = None
        self.moves = []
        self.sync_cycle = None
        self.reset_release = None
        self._bcr_request = None
        self._bcr_high = False
        self._ticker = None
        self._paused_at = None
        self._samplers = []
        self._waiters = []
        self._spy_ctrl = 0
        self._spy_inject = 0

    # ------------------------------------------------------------------------
    # Start, clock and per-cycle work
    # ------------------------------------------------------------------------
    async def start(self):
        """Drive every input, assert reset and start the clock and per-cycle driver."""
        dut = self.dut
        dut.bcr.value = 0
        dut.phy_data.value = 0
        dut.phy_valid.value = 0
        bus = ApbBus.from_prefix(dut, "apb")
        self.apb = ApbMaster(bus, dut.clk, seednum=self.seed)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)

        # rst_n may start low from random initial state, so it is raised
        # first to give the asynchronous reset a falling edge
        dut.rst_n.value = 1
        await Timer(CLOCK_PERIOD_PS // 2, unit="ps")
        dut.rst_n.value = 0
        await Timer(CLOCK_PERIOD_PS // 2, unit="ps")

        Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start()
        self._ticker = cocotb.start_soon(self._tick())
        await RisingEdge(dut.clk)

    def add_sampler(self, sampler):
        """``sampler(cycle)`` runs every cycle after the outputs settle."""
        self._samplers.append(sampler)

    async def _tick(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            if cycle > self.cycle_limit:
                raise RuntimeError(f"test still running after {self.cycle_limit} cycles")
            while self._waiters and self._waiters[0][0] <= cycle:
                heapq.heappop(self._waiters)[2].set()

            # drive
            if self._bcr_high:
                dut.bcr.value = 0
                self._bcr_high = False
            if self._bcr_request is not None:
                dut.bcr.value = 1
                self._bcr_high = True
                self._on_bcr(cycle)
                self._bcr_request.set()
                self._bcr_request = None
            self.serializer.drive(cycle)

            # sample
            await ReadOnly()
            valid = dut.out_valid.value.to_unsigned()
            data = dut.out_data.value.to_unsigned()
            for monitor in self.monitors:
                monitor.sample(cycle, (valid >> monitor.lane) & 1,
                               (data >> (32 * monitor.lane)) & frames.WORD_MASK)
            for sampler in self._samplers:
                sampler(cycle)
            if fcov.enabled():
                self._cover_apb()

    def pause(self):
        """Stop the per-cycle work, for long runs that need no stimulus or sampling."""
        self._ticker.cancel()
        self._paused_at = get_sim_time("ps")

    async def resume(self):
        """Restart the per-cycle work at the next rising edge.

        The monitors restart leniently because they missed the frames in between.
        """
        await RisingEdge(self.dut.clk)
        self.cycle += round((get_sim_time("ps") - self._paused_at) / CLOCK_PERIOD_PS)
        for monitor in self.monitors:
            monitor.resync(self.cycle + 4 * PHASES + MAIN_TO_HEADER)
        self._ticker = cocotb.start_soon(self._tick())

    async def cycles(self, count: int = 1):
        """Wait ``count`` rising edges."""
        await self.until(self.cycle + count)

    async def until(self, cycle: int):
        """Wait for the rising edge that starts ``cycle``."""
        if cycle <= self.cycle:
            return
        event = Event()
        heapq.heappush(self._waiters, (cycle, id(event), event))
        await event.wait()

    # ------------------------------------------------------------------------
    # Reset and BCR
    # ------------------------------------------------------------------------
    async def reset(self, cycles: int = 4):
        """Hold rst_n low for ``cycles`` edges, then wait until the block leaves reset."""
        self.dut.rst_n.value = 0
        self._spy_ctrl = 0
        self._spy_inject = 0
        for monitor in self.monitors:
            monitor.reset()
        await self.cycles(cycles)
        self.dut.rst_n.value = 1
        await self.cycles(1 + RESET_RELEASE)
        self.reset_release = self.cycle

    async def bcr(self) -> int:
        """Pulse bcr for one cycle. Returns the cycle it was driven in."""
        self._bcr_request = Event()
        await self._bcr_request.wait()
        return self.last_bcr

    async def sync(self, write=None) -> int:
        """First BCR, with crossing 0 the first crossing after its window.

        The first BCR moves the timer as it runs from reset, so the 32 schedule
        crossings that begin after it are degraded (section 5.1). The pulse
        therefore loads BCR_OFFSET less FIRST_WINDOW and BCR_OFFSET is written
        back after it, so crossing 0 keeps BX ID BCR_OFFSET and the window's
        crossings are numbered below it. ``write(address, value)`` makes the two
        writes, env.write when None. Returns in ``sync_cycle``, where a pulse
        would have started crossing 0, and that cycle.
        """
        timeline = self.timeline
        if timeline.synced:
            raise RuntimeError("sync() must give the first BCR of the timeline")
        write = write or self.write
        offset = timeline.offset
        early = (offset - FIRST_WINDOW) % timeline.orbit
        await write(self.regs.REG_BCR_OFFSET, early)
        timeline.offset = early
        pulse = await self.bcr()

        numbered, start, loaded = timeline.segments[-1]
        timeline.segments = [(numbered - FIRST_WINDOW, start, loaded)]
        timeline.segment_orbits = {numbered - FIRST_WINDOW: timeline.segment_orbits[numbered]}

        # BCR_OFFSET is sampled in the cycle after the pulse
        await self.cycles(2)
        await write(self.regs.REG_BCR_OFFSET, offset)
        timeline.offset = offset
        self.sync_cycle = pulse + PHASES * FIRST_WINDOW
        await self.until(self.sync_cycle)
        return self.sync_cycle

    def moves_timeline(self, cycle: int) -> bool:
        """True unless a BCR in ``cycle`` acts where phase 0 of BX ID BCR_OFFSET falls anyway.

        The timer runs from reset before the first BCR, which the timeline does
        not follow unless a test gives it that segment, so a first BCR counts
        as a move.
        """
        timeline = self.timeline
        if not timeline.synced:
            return True
        crossing, phase = timeline.locate(cycle + BCR_EFFECT)
        return phase != 0 or timeline.bx(crossing) != timeline.offset

    def _on_bcr(self, cycle: int):
        self.last_bcr = cycle
        moved = self.moves_timeline(cycle)
        self.timeline.restart(cycle)
        if not moved:
            return

        # only a BCR that moves the timeline may cut the frames in flight
        self.last_move = cycle
        self.moves.append(cycle)
        settle = cycle + BCR_EFFECT + self.delay.phase + MAIN_TO_HEADER + PHASES
        for monitor in self.monitors:
            monitor.resync(settle)

    # ------------------------------------------------------------------------
    # APB
    # ------------------------------------------------------------------------
    async def read(self, address: int, error: bool = False) -> int:
        """APB read. PSLVERR must equal ``error`` or the test fails."""
        return await self.apb.read(address, error_expected=error)

    async def write(self, address: int, value: int, error: bool = False,
                    strobe: int = 0xF) -> bool:
        """APB write. PSLVERR must equal ``error`` or the test fails. Returns PSLVERR."""
        await self.apb.write(address, value & frames.WORD_MASK, strb=strobe,
                             error_expected=error)
        return bool(int(self.dut.apb_pslverr.value))

    async def access(self, address: int, value: int | None = None, strobe: int = 0xF) -> tuple:
        """Unchecked read (``value`` None) or write. Returns (read data or None, PSLVERR)."""
        # The host checks PSLVERR only when it knows the signal, so it is
        # hidden for this transfer and sampled here as the transfer completes.
        self.apb.pslverr_present = False
        try:
            if value is None:
                data = await self.apb.read(address)
            else:
                await self.apb.write(address, value & frames.WORD_MASK, strb=strobe)
                data = None
            error = bool(int(self.dut.apb_pslverr.value))
        finally:
            self.apb.pslverr_present = True
        return data, error

    # ------------------------------------------------------------------------
    # Functional coverage of register writes
    # ------------------------------------------------------------------------
    def _cover_apb(self):
        """Bins of a write accepted at the APB pins in this cycle, whatever drives it."""
        dut = self.dut
        if not (int(dut.apb_pready.value) and int(dut.apb_psel.value)
                and int(dut.apb_pwrite.value)) or int(dut.apb_pslverr.value):
            return
        if dut.apb_pstrb.value.to_unsigned() != 0xF:
            return
        names = self.regs
        address = dut.apb_paddr.value.to_unsigned() & ~3
        value = dut.apb_pwdata.value.to_unsigned()

        if address == names.REG_CONTROL:
            # the write takes effect at the end of this cycle, so ARMED is still the old one
            if value & names.CONTROL_DISARM_MASK and int(dut.u_cfg.cfg_armed.value):
                fcov.hit("commit/disarmed")
            if value & names.CONTROL_FAILOVER_CLEAR_MASK:
                fcov.hit("failover/clear")
            if value & names.CONTROL_PARITY_INJECT_MASK:
                fcov.hit("parity/inject")
        elif address == names.REG_MON_CTRL:
            if value & names.MON_CTRL_SNAPSHOT_MASK:
                fcov.hit("monitor/snapshot")
            if value & names.MON_CTRL_CLEAR_MASK:
                fcov.hit("monitor/clear")
        elif address == names.REG_SPY_ADDR:
            ram = (value & names.SPY_ADDR_RAM_MASK) >> names.SPY_ADDR_RAM_SHIFT
            fcov.hit(f"spy/ram{ram}" if ram < 3 else "spy/ram_out")
        elif address in (names.REG_SPY_CTRL, names.REG_SPY_INJECT):
            playing = self._spy_ctrl & names.SPY_CTRL_PLAYBACK_MASK
            if address == names.REG_SPY_CTRL:
                if playing and not value & names.SPY_CTRL_PLAYBACK_MASK:
                    fcov.hit("inject/playback_stop")
                self._spy_ctrl = value
            else:
                self._spy_inject = value & names.SPY_INJECT_MASK
            if self._spy_ctrl & names.SPY_CTRL_PLAYBACK_MASK and self._spy_inject:
                full = self._spy_inject == names.SPY_INJECT_MASK
                fcov.hit("inject/all_lanes" if full else "inject/some_lanes")

    # ------------------------------------------------------------------------
    # Timing setup
    # ------------------------------------------------------------------------
    @property
    def regs(self) -> regs.Regs:
        """Register header names (tb.regs)."""
        return regs.load()

    async def set_delay(self, delay: Delay, error: bool = False):
        """Write DELAY. The expected output timing follows unless refused."""
        await self.write(self.regs.REG_DELAY, delay.pack(), error)
        if not error:
            self.delay = delay

    async def set_orbit(self, length: int | None = None, offset: int | None = None):
        """Write ORBIT_LEN and BCR_OFFSET. Change them only before a BCR."""
        if length is not None:
            await self.write(self.regs.REG_ORBIT_LEN, length)
            self.timeline.orbit = length
        if offset is not None:
            await self.write(self.regs.REG_BCR_OFFSET, offset)
            self.timeline.offset = offset

    def follow_delay(self, delay: Delay):
        """Expected output timing after a DELAY write that took effect.

        A new RELEASE_PHASE leaves one gap of zero words on every output lane.
        """
        if delay.phase != self.delay.phase:
            for monitor in self.monitors:
                monitor.allow_gap((delay.phase - self.delay.phase) % PHASES)
        self.delay = delay

    async def start_from_reset(self, origin: int) -> tuple:
        """Senders and a first commit on the timer as it runs from reset, before any BCR.

        The timeline starts at the first BCR, so the timer from reset (phase 0
        and BX ID 0 in ``origin``, after the reset synchronizer) is given to it
        as its first segment. The senders start two crossings on and the commit
        is armed for BX ID eight crossings on. Returns the present crossing,
        the commit BX ID and the cycle of the arming write.
        """
        regs = self.regs
        self.timeline.segments = [(0, origin, 0)]
        now, _ = self.timeline.locate(self.cycle)
        self.serializer.start(now + 2)
        commit_bx = now + 8
        await self.write(regs.REG_COMMIT_BX, commit_bx)
        await self.write(regs.REG_CONTROL, 1 << regs.CONTROL_ARM_SHIFT)
        return now, commit_bx, self.cycle

    def lane_address(self, lane: int, offset: int) -> int:
        """Address of a per-lane register of physical lane ``lane``."""
        return self.regs.REG_LANE_BASE + self.regs.REG_LANE_STRIDE * lane + offset

    async def set_lane_latency(self, lane: int, cycles: int):
        """Serializer latency and the matching LANE_LATENCY of a physical lane."""
        self.serializer.setup(lane, latency=cycles, active=self.serializer.lanes[lane].active)
        await self.write(self.lane_address(lane, self.regs.LANE_LATENCY),
                         (cycles // PHASES) << 4 | cycles % PHASES)

    # ------------------------------------------------------------------------
    # Expected output timing
    # ------------------------------------------------------------------------
    def read_delay(self, out_lane: int) -> int:
        """Crossings between a crossing and the schedule crossing that reads it."""
        if out_lane == OutLane.HALO_LEFT:
            return self.delay.h_left
        if out_lane == OutLane.HALO_DOWN:
            return self.delay.h_down
        return self.delay.align

    def header_cycle(self, out_lane: int, crossing: int) -> int:
        """Cycle in which the header for ``crossing`` leaves on an output lane."""
        schedule = self.timeline.start(crossing + self.read_delay(out_lane)) + self.delay.phase
        if out_lane in (OutLane.HALO_LEFT, OutLane.HALO_DOWN):
            return schedule + HALO_TO_HEADER
        return schedule + MAIN_TO_HEADER

    def crossing_at(self, out_lane: int, header_cycle: int) -> int:
        """Crossing whose header is due on an output lane in ``header_cycle``."""
        lag = HALO_TO_HEADER if out_lane in (OutLane.HALO_LEFT, OutLane.HALO_DOWN) \
            else MAIN_TO_HEADER
        crossing, phase = self.timeline.locate(header_cycle - lag - self.delay.phase)
        if phase:
            raise ValueError(f"no header is due on lane {out_lane} in cycle {header_cycle}")
        return crossing - self.read_delay(out_lane)

    def schedule_offset(self, cycle: int) -> int:
        """Offset of ``cycle`` within its schedule crossing, which lags by RELEASE_PHASE."""
        return (self.timeline.locate(cycle)[1] - self.delay.phase) % PHASES

    def next_cycle(self, accept, lead: int) -> int:
        """First cycle ``lead`` or more cycles away for which ``accept(cycle)`` holds."""
        cycle = self.cycle + lead
        while not accept(cycle):
            cycle += 1
        return cycle

    def monitor_errors(self) -> list:
        return [error for monitor in self.monitors for error in monitor.errors]


async def at_cycle(env: Env, cycle: int):
    """Return in the ReadOnly phase of ``cycle``, after the environment counted it."""
    while True:
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        if env.cycle >= cycle:
            assert env.cycle == cycle, f"cycle {env.cycle} passed {cycle}"
            return
