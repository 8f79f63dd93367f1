# ============================================================================
# test_monitor_restart.py : occupancy counts across BCR restarts
# ============================================================================
from typing import List

import cocotb
import numpy as np
import pytest

import sim
from model import frames, showers, spy
from model.config import SetupConfig
from model.frames import Mode
from model.lanepath import BCR_EFFECT, SetupWrite, Timeline
from tb import spy as access
from tb.cases import seed_of
from tb.env import Delay, Env, at_cycle
from tb.spy import CLEAR, SNAPSHOT, Pins

SHADOW_BASE    = 0x1000
BK_LANE_ENABLE = 0x008
TOWER_LANES    = 16
LATENCY        = 5
RESET_SYNC     = 2
PER_CROSSING   = frames.BLOCK_DIM ** 2
MEASURE        = 60
BCR_LEAD       = 15
OFFSET_JUMP    = 100
SETTLE         = 40


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
class RestartRun:
    """ECAL traffic on the tower lanes, MON_THRESHOLD 0 and BCRs that move the timeline."""

    def __init__(self, dut, seed: int, release_phase: int):
        self.dut = dut
        self.env = Env(dut, seed=seed)
        self.rng = np.random.default_rng(seed)
        self.delay = Delay(h_left=2, h_down=2, align=3, phase=release_phase)
        self.images = {}
        self.low = []
        self.bcr_cycles = []
        self.mon_writes = []
        self.offset_writes = []
        self.pins = None

    def source(self, lane: int, crossing: int, bx: int):
        if crossing not in self.images:
            image = showers.shower_image(self.rng, showers=int(self.rng.integers(2, 8)))
            self.images[crossing] = showers.crossing_payloads(image)
        return frames.Frame(bx=bx, lane_id=lane, ftype=frames.input_type(Mode.ECAL, lane),
                            payload=self.images[crossing][lane])

    def _sample(self, cycle: int):
        if not int(self.dut.rst_n.value):
            self.low.append(cycle)

    async def start(self):
        """Reset, setup before the first BCR, the BCR and a commit that enables the lanes."""
        env = self.env
        await env.start()
        env.add_sampler(self._sample)
        await env.reset()
        regs = env.regs
        self.pins = Pins(keep=False).attach(env)
        await env.set_delay(self.delay)
        env.serializer.setup_mode(Mode.ECAL, LATENCY)
        for lane in range(TOWER_LANES, frames.NUM_LANES):
            env.serializer.setup(lane, active=False)
        env.serializer.set_source(self.source)
        for lane in range(TOWER_LANES):
            await env.set_lane_latency(lane, LATENCY)
        await env.write(regs.REG_MON_THRESHOLD, 0)
        await env.write(SHADOW_BASE + BK_LANE_ENABLE, (1 << TOWER_LANES) - 1)

        self.bcr_cycles.append(await env.bcr())
        crossing, _ = env.timeline.locate(env.cycle)
        env.serializer.start(crossing + 1)
        await env.write(regs.REG_COMMIT_BX, env.timeline.bx(crossing + 3))
        await env.write(regs.REG_CONTROL, 1 << regs.CONTROL_ARM_SHIFT)
        await env.cycles(SETTLE)

    async def restart_in_phase(self, phase: int) -> List[int]:
        """SNAPSHOT and CLEAR, a BCR in timer ``phase`` that jumps the BX ID, then SNAPSHOT.

        Returns MON_COUNT0-7 as read after the second snapshot.
        """
        env, regs = self.env, self.env.regs
        timeline = env.timeline
        now, _ = timeline.locate(env.cycle)
        offset = (timeline.bx(now) + OFFSET_JUMP) % timeline.orbit
        await env.set_orbit(offset=offset)

        # a register write takes effect in its second access cycle, the one after the recorded one
        self.offset_writes.append((self.pins.last_write(regs.REG_BCR_OFFSET) + 1, offset))

        issued = env.cycle
        await env.write(regs.REG_MON_CTRL, SNAPSHOT | CLEAR)
        first = self.pins.last_write(regs.REG_MON_CTRL)
        due = env.next_cycle(lambda cycle: timeline.locate(cycle)[1] == phase,
                             first + BCR_LEAD - env.cycle)
        await at_cycle(env, due - 1)
        pulse = await env.bcr()
        assert pulse == due, f"BCR in cycle {pulse}, due {due}"
        self.bcr_cycles.append(pulse)

        await env.until(first + MEASURE - (first - issued))
        await env.write(regs.REG_MON_CTRL, SNAPSHOT)
        second = self.pins.last_write(regs.REG_MON_CTRL)
        assert second - first == MEASURE, f"snapshot {second - first} cycles after the clear"
        self.mon_writes += [(SNAPSHOT | CLEAR, first), (SNAPSHOT, second)]
        return await access.read_counts(env)

    # ------------------------------------------------------------------------
    # Model
    # ------------------------------------------------------------------------
    def origin(self) -> int:
        """First cycle out of reset, phase 0 and BX ID 0 of the timer."""
        return max(self.low) + 1 + RESET_SYNC

    def expected(self) -> List[list]:
        """MON_COUNT0-7 of every snapshot after a clear, by the model."""
        origin = self.origin()
        cycles = self.env.cycle - origin
        setup = SetupConfig(h_left=self.delay.h_left, h_down=self.delay.h_down,
                            align=self.delay.align, release_phase=self.delay.phase)
        bcr = [cycle - origin for cycle in self.bcr_cycles]
        writes = [SetupWrite(cycle=cycle - origin, bcr_offset=offset)
                  for cycle, offset in self.offset_writes]
        timeline = Timeline(setup, cycles, bcr, writes)
        assert timeline.synced_at == bcr[0], (timeline.synced_at, bcr)
        assert timeline.bcr_errors == bcr[1:], (timeline.bcr_errors, bcr)

        checks = [cycle for cycle in range(bcr[0] + BCR_EFFECT, cycles)
                  if timeline.offset[cycle] == 0]
        adds = [(check + origin + spy.MON_ADD_AFTER_CHECK, [PER_CROSSING] * frames.NUM_BLOCKS)
                for check in spy.counted_checks(checks, timeline.jumps)]
        return spy.monitor_snapshots(adds, self.mon_writes)


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
def judge(seen: List[list], wanted: List[list], labels: List[str]) -> List[str]:
    errors = []
    for label, counts, expected in zip(labels, seen, wanted):
        if any(count % PER_CROSSING for count in counts):
            errors.append(f"{label}: {[hex(count) for count in counts]} is no sum of whole "
                          f"crossings")
        if counts != expected:
            errors.append(f"{label}: {[hex(count) for count in counts]}, model "
                          f"{[hex(count) for count in expected]}")
    return errors


async def restarts_at_release_phase(dut, release_phase: int):
    """A BCR restart in each of the ten timer phases, counted at RELEASE_PHASE ``release_phase``."""
    run = RestartRun(dut, seed_of("test_monitor_restart", f"release_phase_{release_phase}"),
                     release_phase)
    await run.start()
    seen, labels = [], []
    for phase in range(frames.PHASES):
        seen.append(await run.restart_in_phase(phase))
        labels.append(f"BCR in timer phase {phase}")
    await run.env.cycles(SETTLE)

    # only the snapshots taken after a clear are read
    wanted = run.expected()[1::2]
    for label, counts in zip(labels, seen):
        dut._log.info(f"{label}: {[hex(count) for count in counts]}")
    errors = judge(seen, wanted, labels)
    assert not errors, "\n".join(errors)


@cocotb.test()
async def release_phase_8(dut):
    """RELEASE_PHASE 8, where a BCR in phase 5 enters a schedule crossing at offset 2."""
    await restarts_at_release_phase(dut, 8)


@cocotb.test()
async def release_phase_0(dut):
    """RELEASE_PHASE 0, where every restart starts a schedule crossing at its check."""
    await restarts_at_release_phase(dut, 0)


@cocotb.test()
async def release_phase_3(dut):
    """RELEASE_PHASE 3."""
    await restarts_at_release_phase(dut, 3)


# ----------------------------------------------------------------------------
# Model probes
# ----------------------------------------------------------------------------
def test_model_counts_whole_checks():
    """The case of a BCR in phase 5 at RELEASE_PHASE 8, and restarts that cut a check."""
    # the pulse in 137 restarts in 140 at offset 2, so no check follows until 148
    checks = [100, 110, 120, 130, 148, 158]
    counted = spy.counted_checks(checks, [137])
    assert counted == checks
    adds = [(check + spy.MON_ADD_AFTER_CHECK, [PER_CROSSING] * frames.NUM_BLOCKS)
            for check in counted]
    writes = [(SNAPSHOT | CLEAR, 111), (SNAPSHOT, 111 + MEASURE)]
    assert spy.monitor_snapshots(adds, writes) == [None, [5 * PER_CROSSING] * frames.NUM_BLOCKS]

    # a check from six cycles before the pulse to two after it is cut
    for pulse, cut in ((136, 130), (128, 130), (137, None), (127, None)):
        kept = spy.counted_checks(checks, [pulse])
        assert kept == [check for check in checks if check != cut], (pulse, kept)


def test_model_strobes_meet_an_add():
    """A snapshot in the add cycle leaves the crossing out, a clear there discards it."""
    adds = [(50, [1] * frames.NUM_BLOCKS), (60, [2] * frames.NUM_BLOCKS)]
    writes = [(CLEAR, 10), (SNAPSHOT, 49), (SNAPSHOT | CLEAR, 59), (SNAPSHOT, 80)]
    assert spy.monitor_snapshots(adds, writes) == [[0] * 8, [1] * 8, [0] * 8]


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "release_phase_8",
    "release_phase_0",
    "release_phase_3",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_monitor_restart(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)
