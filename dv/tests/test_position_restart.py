# ============================================================================
# test_position_restart.py : offsets after restarts at every schedule offset
# ============================================================================
import random
from typing import List

import cocotb
import numpy as np
import pytest

import sim
from model import hcal, selector, showers
from model.chip import OUT_CAND, OUT_MAXIMA
from model.config import BankConfig
from model.frames import Mode
from model.lanepath import NUM_LANES, PHASES
from tb.cases import seed_of
from tb.env import Delay
from test_failover import FailoverRun, failover_plan
from test_lane_path import restart_flags, restart_skip, schedule_starts, with_align
from test_position import crafted_images, offset_sources

MODULE     = "test_position_restart"
ORBIT      = 64
BCR_OFFSET = 5
SPACING    = 36
ALIGN      = 6
LEAD       = 20
POOL       = 11


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
class RestartRun(FailoverRun):
    """One chip whose crossings differ in their offsets from one crossing to the next.

    Crafted images with offsets at their limits take turns with random showers,
    so a frame that pairs the maxima of one crossing with the offsets of
    another differs from the model's.
    """

    def __init__(self, dut, plan, cluster3: int = 0, fraction: int = 0, masks=None):
        super().__init__(dut, plan)
        self.cluster3 = cluster3
        self.fraction = fraction
        self.masks = masks

    def payloads(self, crossing: int) -> List[List[int]]:
        key = crossing % self.plan.pool
        if key in self.images:
            return self.images[key]
        mode = self.plan.mode
        if mode == Mode.SELECTOR:
            lanes = offset_sources(self.rng, crossing)
            lanes += [[0] * 8 for _ in range(NUM_LANES - len(lanes))]
        else:
            crafted = crafted_images()
            if key % 2:
                towers = showers.shower_image(self.rng, showers=int(self.rng.integers(4, 10)))
            else:
                towers = crafted[(key // 2) % len(crafted)]
            preshower, bipad = showers.preshower_bits(self.rng, towers)
            lanes = showers.crossing_payloads(towers, preshower, bipad)
            if mode == Mode.HCAL:
                for lane in range(hcal.ECAL_LANE0, hcal.ECAL_LANE0 + hcal.ECAL_LANES):
                    lanes[lane] = [int(word) for word in self.rng.integers(0, 1 << 32, size=8)]
                lanes[22] = [0] * 8
        self.images[key] = lanes
        return lanes

    def bank(self) -> BankConfig:
        bank = super().bank()
        bank.cluster3 = self.cluster3
        bank.fraction = self.fraction
        if self.masks is not None:
            bank.join_right = np.asarray(self.masks[0]).tolist()
            bank.join_up = np.asarray(self.masks[1]).tolist()
        return bank

    async def configure(self):
        await super().configure()
        env, regs, bank = self.env, self.regs, self.bank()
        await env.write(self.shadow(regs.BK_FRACTION), bank.fraction)
        if self.masks is not None:
            for row in range(32):
                value = sum(int(bank.join_right[row][column]) << column
                            | int(bank.join_up[row][column]) << (16 + column)
                            for column in range(16))
                await env.write(self.shadow(regs.BK_ADJ0) + 4 * row, value)


# ----------------------------------------------------------------------------
# Sweep
# ----------------------------------------------------------------------------
def displaced_frames(run: RestartRun) -> int:
    """Clean frames compared whose payload carries offsets."""
    start = run.schedule_start(0)
    count = 0
    for lane in (OUT_MAXIMA, OUT_CAND):
        for frame in run.result.frames[lane]:
            if frame.release.check_cycle < start or run._skipped(frame.header_cycle):
                continue
            payload = frame.words[1:9]
            if run.plan.mode == Mode.SELECTOR and lane == OUT_MAXIMA:
                count += any(payload[4:7])
            elif run.plan.mode != Mode.SELECTOR:
                count += any(word >> 18 for word in payload)
    return count


async def sweep(dut, name: str, mode: int, phase: int, **bank):
    """A timeline-moving BCR acting at each schedule offset 0 to 9, SPACING crossings apart.

    Every frame outside the restart windows is compared whole with the model,
    the 32 crossings that each BCR error degrades among them, and every whole
    frame inside a window must be degraded.
    """
    seed = seed_of(MODULE, name)
    plan = failover_plan(seed, mode, orbit=ORBIT, bcr_offset=BCR_OFFSET, pool=POOL,
                         failover_en=0, spare_en=0)
    plan.latencies = [random.Random(seed + lane).randrange(0, 30) for lane in range(NUM_LANES)]
    plan.delay = Delay(phase=phase)
    with_align(plan, ALIGN)
    if mode == Mode.SELECTOR:
        plan.source_kind = 0x0F0F
        plan.sel_slots = [(10, selector.PHOTON, 4), (600, selector.ELECTRON, 3),
                          (200, selector.HADRON, 4)]
    plan.crossings = LEAD + PHASES * SPACING + SPACING
    run = RestartRun(dut, plan, **bank)
    await run.start()
    await run.sync()
    env = run.env

    # the restart acts at timer phase k of the schedule started by the one before
    offsets = []
    for step in range(PHASES):
        effect = run.effect() + PHASES * SPACING + step
        offsets.append((step - phase) % PHASES)
        await run.restart_at(effect)
    await env.until(run.bcr_cycles[-1] + PHASES * SPACING)
    await run.finish()

    run.run_model()
    timeline = run.result.timeline
    assert len(timeline.bcr_errors) == PHASES, timeline.bcr_errors
    assert sorted(offsets) == list(range(PHASES)), offsets
    for error in timeline.bcr_errors:
        run.skip_windows.append(restart_skip(timeline, error))
    errors = run.compare() + run.check_counters() + restart_flags(run, timeline.jumps)
    assert not errors, "\n".join(errors[:8])

    # every restart is followed by clean crossings that the comparison covered
    for error in timeline.bcr_errors:
        starts = schedule_starts(timeline, error)
        after = [rel for rel in run.result.releases["main"]
                 if starts[32] <= rel.check_cycle < starts[SPACING - 1]]
        assert after and not any(rel.degraded for rel in after), f"restart in cycle {error}"
    displaced = displaced_frames(run)
    dut._log.info(f"restarts at schedule offsets {offsets}, frames compared {run.compared}, "
                  f"{displaced} of them with offsets")
    assert displaced > PHASES * SPACING // 2, f"only {displaced} frames with offsets"


@cocotb.test()
async def ecal_3x3(dut):
    """ECAL mode, 3x3 clusters with masks, release phase 9."""
    rng = np.random.default_rng(seed_of(MODULE, "ecal_3x3"))
    await sweep(dut, "ecal_3x3", Mode.ECAL, 9, cluster3=1, fraction=16,
                masks=showers.random_masks(rng, keep=0.85))


@cocotb.test()
async def hcal_mode(dut):
    """HCAL mode, 2x2 clusters with ECAL energy added, release phase 4."""
    await sweep(dut, "hcal", Mode.HCAL, 4)


@cocotb.test()
async def selector_mode(dut):
    """Selector mode, offset words of three slots, release phase 0."""
    await sweep(dut, "selector", Mode.SELECTOR, 0)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = ["ecal_3x3", "hcal_mode", "selector_mode"]


@pytest.mark.parametrize("testcase", TESTS)
def test_position_restart(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)
