# ============================================================================
# test_position_commits.py : commits that move the offsets under traffic
# ============================================================================
from collections import defaultdict
from typing import List

import cocotb
import numpy as np
import pytest

import sim
from model import frames, showers
from model.frames import Mode, OutLane
from tb.cases import seed_of
from test_commit_traffic import MODE_KNOBS, Outcome, TrafficRun
from test_position import crafted_images
from test_registers import started

MODULE  = "test_position_commits"
COMMITS = 60
CRAFTED = 3

# Settings that move the offsets, and the rest of each mode's knobs beside them
POSITION_KNOBS = {
    Mode.ECAL:     ("cluster", "cluster", "fraction", "masks", "masks", "erase", "pid"),
    Mode.HCAL:     ("cluster", "cluster", "fraction", "masks", "masks", "route", "match"),
    Mode.SELECTOR: MODE_KNOBS[Mode.SELECTOR],
}

# Share of commit boundaries whose offsets alone tell the banks apart. The fixed seeds give 72,
# 59 and 72 percent. A run below its floor fails, because too few of its crossings could show
# offsets taken from the other bank.
OFFSET_FLOOR = {
    Mode.ECAL:     0.50,
    Mode.HCAL:     0.50,
    Mode.SELECTOR: 0.50,
}


# ----------------------------------------------------------------------------
# Traffic with offsets
# ----------------------------------------------------------------------------
class PositionTraffic(TrafficRun):
    """Traffic whose maxima carry offsets: crafted images among the showers, and source
    maxima with bits 25:18 set in selector mode."""

    knobs = {**MODE_KNOBS, **POSITION_KNOBS}

    def _maxima_payload(self) -> List[int]:
        words = super()._maxima_payload()
        rng = self.rng
        return [word | int(rng.integers(0, 256)) << 18 | int(rng.integers(0, 64)) << 26
                for word in words]

    def _payloads(self) -> List[List[int]]:
        lanes = super()._payloads()
        if self.mode == Mode.SELECTOR or self.rng.random() > 1 / CRAFTED:
            return lanes
        crafted = crafted_images()
        towers = crafted[int(self.rng.integers(0, len(crafted)))]
        tower_lanes = showers.crossing_payloads(towers)
        return tower_lanes[:18] + lanes[18:]


def position_bits(frame) -> list:
    """The offsets that a frame carries: bits 25:18 of maxima words, words 5 to 7 in
    selector mode."""
    payload = frame.words[1:1 + frames.PAYLOAD_WORDS]
    if frame.frame_type == frames.FrameType.CANDIDATES:
        return payload[4:7] if frame.lane == OutLane.MAXIMA else []
    return [word >> 18 & 0xFF for word in payload]


def offset_boundaries(run: PositionTraffic):
    """(boundaries, boundaries whose offsets differ under the old bank) of the main point."""
    result, model = run.result, run.model
    cycles = sorted(rel.check_cycle for rel in result.releases["main"])
    boundaries = telling = 0
    for before, cycle in zip(cycles, cycles[1:]):
        count = result.counts[("main", cycle)]
        if result.counts[("main", before)] != count - 1:
            continue
        boundaries += 1
        new = {frame.lane: position_bits(frame)
               for frame in model.frames_under(result, "main", cycle, count)}
        old = {frame.lane: position_bits(frame)
               for frame in model.frames_under(result, "main", cycle, count - 1)}
        telling += new != old
    return boundaries, telling


async def position_commits(dut, mode: int, name: str):
    bench = await started(dut, seed_of(MODULE, name))
    rng = np.random.default_rng(bench.seed)
    orbit = int(rng.integers(150, 400))
    run = PositionTraffic(bench, mode, bench.seed, orbit, int(rng.integers(0, orbit)))
    await run.start()
    for index in range(COMMITS):
        await run.random_commit(probe=index % 16 == 15)
    await run.finish()
    run.run_model()
    outcome = run.compare()
    run.check(outcome, f"{Mode(mode).name} mode, offsets")

    boundaries, telling = offset_boundaries(run)
    floor = OFFSET_FLOOR[mode]
    bench.env.dut._log.info(f"{telling} of {boundaries} commit boundaries differ in their offsets")
    bench.check(boundaries > 0 and telling >= floor * boundaries,
                f"{telling} of {boundaries} commit boundaries tell the banks apart by their "
                f"offsets, below the floor of {floor:.0%}")
    bench.finish()


@cocotb.test()
async def ecal_commits(dut):
    """ECAL mode, commits that change CLUSTER_3X3, FRACTION, ADJ and erase under traffic."""
    await position_commits(dut, Mode.ECAL, "ecal")


@cocotb.test()
async def hcal_commits(dut):
    """HCAL mode, commits that change CLUSTER_3X3, FRACTION, ADJ and the combiner tables."""
    await position_commits(dut, Mode.HCAL, "hcal")


@cocotb.test()
async def selector_commits(dut):
    """Selector mode, commits that change the slots and SOURCE_KIND, inputs with offsets."""
    await position_commits(dut, Mode.SELECTOR, "selector")


@cocotb.test()
async def mode_changes(dut):
    """Chip mode changed by commits with offsets in every mode's traffic."""
    bench = await started(dut, seed_of(MODULE, "ecal") + 1)
    run = PositionTraffic(bench, Mode.ECAL, bench.seed, 173, 11)
    await run.start()
    for mode in (Mode.SELECTOR, Mode.HCAL, Mode.ECAL, Mode.SELECTOR, Mode.ECAL, Mode.HCAL):
        bank = run.mutate(run.banks[-1])
        bank.chip_mode = int(mode)
        bank.cluster3 ^= 1
        await run.random_commit(bank=bank)
    await run.finish()
    run.run_model()
    outcome = run.compare()
    run.check(outcome, "mode changes, offsets")
    bench.check(len(run.result.commit_cycles) == 7,
                f"the model fired {len(run.result.commit_cycles)} commits, expected 7")
    bench.finish()


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = ["ecal_commits", "hcal_commits", "selector_commits", "mode_changes"]


@pytest.mark.parametrize("testcase", TESTS)
def test_position_commits(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)
