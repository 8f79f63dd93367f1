# ============================================================================
# test_pi0_commits.py : pion settings committed under traffic
# ============================================================================
from collections import Counter
from copy import deepcopy

import cocotb
import numpy as np
import pytest

import sim
from model import pi0, showers
from model.config import BankConfig
from model.frames import FrameType, Mode, OutLane
from model.selector import PION
from tb.cases import seed_of
from test_cluster_path import ecal_lanes
from test_commit_traffic import MODE_KNOBS, PROBE_EVERY, TrafficRun
from test_pi0_timing import (FULL_WINDOW, LUT_SHARES, candidate_words, mass_figures,
                             mass_window, photon_lut, pion_candidates, tags_of, with_pion)
from test_registers import started

MODULE      = "test_pi0_commits"
COMMITS     = 200
WINDOW_POOL = 16
MIN_ET_TOP  = 120
SHOWERS     = (3, 8)
STRONG      = (250, 900)
KEEP_ENABLE = 0.5

PION_KNOBS = {
    Mode.ECAL:     ("pi0_enable", "pi0_min_et", "pi0_window", "pi0_window", "pi0_window"),
    Mode.SELECTOR: ("slot",),
}

# Share of commit boundaries that must tell the banks apart, in the whole frames and in the
# pion fields alone (the tag bits of ECAL mode, the type-3 candidates of selector mode). The
# fixed seeds give 66 and 95 percent for the frames and 21 and 71 percent for the pion fields.
# ECAL mode stays lower, because a new window or MIN_ET shows only in a crossing whose leading
# pair lies near it. A run below its floor fails, since too few of its crossings could show a
# mixed result.
TELLING_FLOOR = {Mode.ECAL: 0.55, Mode.SELECTOR: 0.65}
PION_FLOOR    = {Mode.ECAL: 0.15, Mode.SELECTOR: 0.45}


def pion_slot(rng) -> tuple:
    """MIN_ET, type and COUNT of a slot, of type 3 half the time."""
    kind = int(rng.choice((0, 1, 2, PION, PION, PION)))
    high = 900 if kind == PION else 500
    return int(rng.integers(0, high)), kind, int(rng.integers(0, 5))


def pion_part(mode: int, lane: int, words) -> tuple:
    """The fields of a frame that only the pion settings decide."""
    payload = words[1:9]
    if mode == Mode.SELECTOR:
        return tuple(word for word in candidate_words(lane, payload)
                     if pion_candidates([word]))
    return tuple(word & pi0.TAG_MASK for word in payload)


# ----------------------------------------------------------------------------
# Traffic run with pions
# ----------------------------------------------------------------------------
class PionTraffic(TrafficRun):
    """Commits that turn the PI0 registers and the slot types as well as the other settings."""

    def __init__(self, *args, **kwargs):
        self.groups = {}
        super().__init__(*args, **kwargs)

    def _payloads(self):
        """ECAL showers with two or three strong ones in different blocks, or source maxima."""
        if self.mode != Mode.ECAL:
            return super()._payloads()
        rng = self.rng
        towers = showers.shower_image(rng, showers=int(rng.integers(*SHOWERS)))
        for block in rng.choice(8, size=int(rng.integers(2, 4)), replace=False):
            column = 8 * (int(block) % 2) + int(rng.integers(0, 7))
            row = 8 * (int(block) // 2) + int(rng.integers(0, 7))
            showers.add_shower(towers, rng, column, row, int(rng.integers(*STRONG)))
        return ecal_lanes(towers, rng)

    def _maxima_payload(self):
        words = super()._maxima_payload()
        for block in self.rng.choice(8, size=int(self.rng.integers(0, 3)), replace=False):
            words[int(block)] |= pi0.tag_field(int(self.rng.integers(0, 8)))
        return words

    def random_window(self, bank: BankConfig) -> tuple:
        """A band of the mass figures of the pool beside the present window, now and then
        the whole range.

        The band holds no figure of the present window where the pool has figures outside it,
        so the pairs of either window change their tag at the commit.
        """
        figures = mass_figures(self.pool[:WINDOW_POOL], bank)
        if not figures or self.rng.random() < 0.1:
            return FULL_WINDOW
        below = [figure for figure in figures if figure < bank.pi0_mass_lo]
        above = [figure for figure in figures if figure > bank.pi0_mass_hi]
        sides = [side for side in (below, above) if len(side) >= 2] or [figures]
        side = sides[int(self.rng.integers(0, len(sides)))]
        width = float(self.rng.uniform(0.5, 1.0))
        low = float(self.rng.uniform(0.0, 1.0 - width))
        return mass_window(side, low, low + width)

    def initial_bank(self) -> BankConfig:
        bank = super().initial_bank()
        rng = self.rng
        if self.mode == Mode.ECAL:
            bank.pid_lut = photon_lut(rng)
            bank = with_pion(bank, min_et=int(rng.integers(0, MIN_ET_TOP)))
            bank.pi0_mass_lo, bank.pi0_mass_hi = self.random_window(bank)
        else:
            bank.sel_slots = [(int(rng.integers(0, 900)), PION, 4)] + [pion_slot(rng)
                                                                      for _ in range(2)]
        return bank

    def mutate(self, bank: BankConfig) -> BankConfig:
        """A change of the pion settings and one of any other setting."""
        bank = deepcopy(bank)
        self.turn(bank, str(self.rng.choice(PION_KNOBS[Mode(self.mode)])))
        self.turn(bank, str(self.rng.choice(MODE_KNOBS[Mode(self.mode)])))
        return bank

    def turn(self, bank: BankConfig, knob: str):
        rng = self.rng
        if knob == "pi0_enable":
            bank.pi0_enable = int(not bank.pi0_enable or rng.random() < KEEP_ENABLE)
        elif knob == "pi0_min_et":
            bank.pi0_min_et = int(rng.integers(0, MIN_ET_TOP))
        elif knob == "pi0_window":
            bank.pi0_mass_lo, bank.pi0_mass_hi = self.random_window(bank)
        elif knob == "pid":
            # photon-rich values keep pairs common after many commits
            for word in rng.choice(16, size=2, replace=False):
                entries = rng.choice(4, size=16, p=LUT_SHARES)
                bank.pid_lut[16 * word:16 * word + 16] = [int(value) for value in entries]
        elif knob == "slot":
            slots = list(bank.sel_slots)
            slots[int(rng.integers(0, 3))] = pion_slot(rng)
            bank.sel_slots = slots
        else:
            super().turn(bank, knob)

    def _boundaries(self, outcome, groups):
        super()._boundaries(outcome, groups)
        self.groups = groups

    def pion_telling(self) -> Counter:
        """Commit boundaries whose first crossing shows the pion settings of its own bank."""
        result, counts = self.result, {}
        for crossing, expected in self.groups.items():
            main = [frame for frame in expected if frame.release.point == "main"]
            if main:
                counts[crossing] = (result.counts[("main", main[0].release.check_cycle)], main)
        seen = Counter()
        for crossing in sorted(counts):
            count, main = counts[crossing]
            if crossing - 1 not in counts or counts[crossing - 1][0] != count - 1:
                continue
            seen["boundaries"] += 1
            if any(pion_part(self.mode, frame.lane, self._under(frame, count - 1))
                   != pion_part(self.mode, frame.lane, frame.words) for frame in main):
                seen["telling"] += 1
        for expected in self.groups.values():
            for frame in expected:
                if frame.frame_type == FrameType.MAXIMA and frame.lane == OutLane.MAXIMA:
                    seen["tagged"] += bool(tags_of(frame.words[1:9]))
                elif frame.frame_type == FrameType.CANDIDATES:
                    seen["type 3"] += pion_candidates(candidate_words(frame.lane,
                                                                      frame.words[1:9]))
        return seen


async def pion_commits(dut, mode: int):
    bench = await started(dut)
    seed = seed_of(MODULE, "commits") + int(mode)
    rng = np.random.default_rng(seed)
    orbit = int(rng.integers(150, 400))
    run = PionTraffic(bench, mode, seed, orbit, int(rng.integers(0, orbit)))
    await run.start()
    for index in range(COMMITS):
        await run.random_commit(probe=index % PROBE_EVERY == PROBE_EVERY - 1)
    await run.finish()
    run.run_model()
    outcome = run.compare()
    run.check(outcome, f"{Mode(mode).name} mode with pions")

    seen = run.pion_telling()
    dut._log.info(f"{seen['telling']} of {seen['boundaries']} commit boundaries show the pion "
                  f"settings, {seen['tagged']} tagged maxima frames, {seen['type 3']} type-3 "
                  f"candidates")
    floor = TELLING_FLOOR[mode]
    bench.check(outcome.boundaries > 0 and outcome.telling >= floor * outcome.boundaries,
                f"{outcome.telling} of {outcome.boundaries} commit boundaries tell the banks "
                f"apart, below the floor of {floor:.0%}")
    floor = PION_FLOOR[mode]
    bench.check(seen["boundaries"] > 0 and seen["telling"] >= floor * seen["boundaries"],
                f"{seen['telling']} of {seen['boundaries']} commit boundaries show the pion "
                f"settings, below the floor of {floor:.0%}")
    bench.finish()


@cocotb.test()
async def commits_ecal(dut):
    """200 random commits of PI0_CTRL, the mass window and the other settings, ECAL traffic."""
    await pion_commits(dut, Mode.ECAL)


@cocotb.test()
async def commits_selector(dut):
    """200 random commits of slot types 0 to 3, MIN_ET and the other settings, tagged inputs."""
    await pion_commits(dut, Mode.SELECTOR)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = ["commits_ecal", "commits_selector"]


@pytest.mark.parametrize("testcase", TESTS)
def test_pi0_commits(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)
