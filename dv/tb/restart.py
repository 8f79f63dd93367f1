# ============================================================================
# restart.py : runs across BCRs that move the timeline
# ============================================================================
from copy import deepcopy
from typing import List, Tuple

from model.chip import ChipModel, Commit
from model.config import BankConfig
from model.lanepath import SetupWrite
from tb.env import BCR_EFFECT, MAIN_TO_HEADER, PHASES, at_cycle, model_inputs

OFFSET_LEAD = 20
RUN_ON      = 20


# ----------------------------------------------------------------------------
# Run with commits and BCR_OFFSET writes under traffic
# ----------------------------------------------------------------------------
class RestartRun:
    """Mixin for a lane-path run whose model takes commits armed by hand and BCR_OFFSET writes.

    Every commit loads the run's own bank. Without an ``arm`` the model has the
    commit armed at synchronization, for BX ID ``commit_bx`` when it is set.
    """

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.offset_writes: List[Tuple[int, int]] = []
        self.arms: List[Tuple[int, int]] = []
        self.commit_bx = None

    async def arm(self, commit_bx: int):
        env, regs = self.env, self.regs
        await env.write(regs.REG_COMMIT_BX, commit_bx)
        await env.write(regs.REG_CONTROL, 1 << regs.CONTROL_ARM_SHIFT)
        self.arms.append((env.cycle, commit_bx))

    async def set_offset_for(self, effect: int):
        """BCR_OFFSET equal to the BX ID that follows ``effect - 1``, so a restart in ``effect``
        keeps it."""
        env = self.env
        crossing, _ = env.timeline.locate(effect - 1)
        following = (env.timeline.bx(crossing) + 1) % env.timeline.orbit
        await env.set_orbit(offset=following)
        self.offset_writes.append((env.cycle, following))
        assert env.cycle + 2 < effect - BCR_EFFECT, "BCR_OFFSET written too late"

    def model_commits(self) -> List[Commit]:
        if self.arms:
            return [Commit(arm_cycle=self.model_cycle(cycle), commit_bx=commit_bx)
                    for cycle, commit_bx in self.arms]
        plan = self.plan
        commit_bx = self.commit_bx
        if commit_bx is None:
            commit_bx = (plan.bcr_offset + self.commit_crossing) % plan.orbit
        return [Commit(arm_cycle=self.model_cycle(self.arm_cycle), commit_bx=commit_bx)]

    def run_model(self):
        self.origin = self.find_origin()
        words, valid, bcr = model_inputs(self.pins, self.origin, max(self.pins))
        commits = self.model_commits()
        banks = {0: BankConfig()}
        for count in range(1, len(commits) + 1):
            banks[count] = self.bank()
        writes = [SetupWrite(cycle=self.model_cycle(cycle), bcr_offset=value)
                  for cycle, value in self.offset_writes] + self.sync_setup_writes()
        model = ChipModel(self.setup_config(), banks, commits)
        clears = [self.model_cycle(cycle) for cycle in getattr(self, "clears", [])]
        self.result = model.run(words, valid, bcr, setup_writes=writes, failover_clears=clears)
        return self.result


# ----------------------------------------------------------------------------
# Crossing cut by a BCR that keeps the BX ID
# ----------------------------------------------------------------------------
def bcr_lead(env, cycle: int) -> int:
    """Cycles from a BCR pulse in ``cycle`` to the phase 0 it starts, as the bench timeline has it."""
    timeline = deepcopy(env.timeline)
    return timeline.start(timeline.restart(cycle)) - cycle


async def cut_with_gap(run: RestartRun, start: int, gap: int) -> Tuple[int, int]:
    """BCR in the crossing from ``start`` that starts the next crossing ``gap`` cycles after the
    cut one, with the BX ID kept. The run is finished and modelled. Returns the cycle and
    phase of the BCR."""
    env = run.env
    phase = gap - bcr_lead(env, start)
    assert 0 <= phase < PHASES - 1, f"no BCR phase gives a gap of {gap} cycles"
    cycle = start + phase
    await at_cycle(env, cycle - OFFSET_LEAD)
    await run.set_offset_for(cycle + bcr_lead(env, cycle))
    await run.bcr(cycle)
    await env.until(cycle + PHASES * RUN_ON)
    await run.finish()
    run.run_model()
    assert not run.result.timeline.bcr_errors, run.result.timeline.bcr_errors
    return cycle, phase


def main_reads_around(run: RestartRun, cycle: int, gap: int) -> tuple:
    """Main point reads checked last before and first after the BCR in ``cycle``."""
    bcr = run.model_cycle(cycle)
    releases = run.result.releases["main"]
    after = min((rel for rel in releases if rel.check_cycle > bcr), key=lambda rel: rel.check_cycle)
    before = max((rel for rel in releases if rel.check_cycle <= bcr),
                 key=lambda rel: rel.check_cycle)
    seen_gap = after.check_cycle - before.check_cycle
    assert seen_gap == gap, f"the crossing after the BCR starts {seen_gap} cycles after the last"
    return before, after


def first_after_errors(run: RestartRun, lane: int, after) -> List[str]:
    """The frame of the first read after the BCR must leave whole and equal to the model's."""
    first = run.result.frame_at(lane, after.check_cycle + MAIN_TO_HEADER)
    words, present = run.out_words(lane, first.header_cycle)
    if words == first.words and all(present):
        return []
    return [f"lane {lane}: the first crossing after the BCR is "
            f"{[hex(word) for word in words[:9]]}, model "
            f"{[hex(word) for word in first.words[:9]]}"]
