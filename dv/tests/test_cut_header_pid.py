# ============================================================================
# test_cut_header_pid.py : header of a cluster crossing cut by a BCR
# ============================================================================
from typing import List

import cocotb
import pytest

import sim
from model.chip import OUT_CAND, OUT_MAXIMA
from model.config import BankConfig
from model.frames import Header, Mode
from model.lanepath import consumed_lanes
from tb.cases import seed_of
from tb.restart import cut_with_gap, first_after_errors, main_reads_around
from test_failover import failover_plan
from test_hcal_lut_bcr import PhaseMoveRun, shadow_free
from test_lane_path import RESET_SYNC, delays_for
from test_registers import MAIN_TO_HEADER, PHASES

MODULE       = "test_cut_header_pid"
FIRST_COMMIT = 8
CUT_AFTER    = 40
AROUND       = 4


def header_fields(word: int) -> str:
    header = Header.unpack(word)
    return f"BX {header.bx}, epoch {header.epoch}, degraded {int(header.degraded)}"


# ----------------------------------------------------------------------------
# Test body
# ----------------------------------------------------------------------------
async def cut_crossing(dut, mode: int, gap: int):
    """Senders follow the timer from reset, and the first BCR moves only its phase.

    The crossing read by the main point at the BCR is cut and the next one
    starts ``gap`` cycles after it, with the next BX ID and under the next
    epoch. The maxima and candidate headers of every crossing around the BCR,
    the cut one included, must carry the crossing's own BX ID, epoch and
    degraded bit as the model gives them. The BCR moves the timeline, so the
    crossing after the cut is degraded as well.
    """
    name = "cut_ecal" if mode == Mode.ECAL else "cut_hcal"
    seed = seed_of(MODULE, name) + gap
    plan = failover_plan(seed, mode=mode, crossings=80, failover_en=0)
    plan.delay = delays_for(plan.latencies, plan.remap, 0, slack=1)
    run = PhaseMoveRun(dut, plan)
    await run.start()
    env = run.env

    # the timer from reset is the first segment of the bench timeline
    origin = run.last_reset() + 1 + RESET_SYNC
    env.timeline.segments = [(0, origin, 0)]
    now, _ = env.timeline.locate(env.cycle)
    await run.arm(now + FIRST_COMMIT)

    # the same settings again under the next epoch
    await shadow_free(run)
    await run.write_bank(run.bank(), BankConfig())
    now, _ = env.timeline.locate(env.cycle)
    env.serializer.start(now + 2)

    # the main point reads crossing BX - ALIGN, so the commit names the crossing after the cut
    cut = now + CUT_AFTER
    await run.arm((env.timeline.bx(cut) + 1 - plan.delay.align) % plan.orbit)
    cycle, phase = await cut_with_gap(run, origin + PHASES * cut, gap)

    # the crossing cut by the BCR and the first one after it
    before, after = main_reads_around(run, cycle, gap)
    releases = run.result.releases["main"]
    assert before.bx != after.bx and before.epoch != after.epoch, \
        f"the model gives the cut crossing BX {before.bx}, epoch {before.epoch} and the next " \
        f"BX {after.bx}, epoch {after.epoch}, so a swapped header would not show"
    assert after.degraded, "the first crossing after the moving first BCR is clean in the model"
    assert all(after.passed[lane] for lane in consumed_lanes("main", mode)), \
        "the first crossing after the BCR does not pass every lane in the model"

    errors: List[str] = []
    headers = 0
    for lane in (OUT_MAXIMA, OUT_CAND):
        # every header around the BCR, the cut crossing's included
        for rel in releases:
            if not before.check_cycle - AROUND * PHASES <= rel.check_cycle \
                    <= after.check_cycle + AROUND * PHASES:
                continue
            want = run.result.frame_at(lane, rel.check_cycle + MAIN_TO_HEADER)
            assert want is not None, f"lane {lane}: no model frame for BX {rel.bx}"
            words, present = run.out_words(lane, want.header_cycle)
            headers += 1
            if not present[0] or words[0] != want.words[0]:
                label = "cut crossing" if rel is before else "crossing"
                errors.append(f"lane {lane}, {label} BX {rel.bx}: header "
                              f"{hex(words[0])} ({header_fields(words[0])}), model "
                              f"{hex(want.words[0])} ({header_fields(want.words[0])})")

        # the first crossing after the BCR is whole and right
        errors += first_after_errors(run, lane, after)

    maxima = run.result.frame_at(OUT_MAXIMA, after.check_cycle + MAIN_TO_HEADER).words[1:9]
    showers = sum(1 for word in maxima if word & 0x3FF)
    dut._log.info(f"BCR in phase {phase}: crossings {gap} cycles apart, cut crossing BX "
                  f"{before.bx} epoch {before.epoch}, next BX {after.bx} epoch {after.epoch}, "
                  f"{headers} headers checked, {showers} blocks with a maximum after the BCR")
    assert showers, "the first crossing after the BCR has no cluster"
    assert not errors, "\n".join(errors[:8])


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def cut_ecal_gap3(dut):
    """ECAL mode, the next crossing starts three cycles after the cut one."""
    await cut_crossing(dut, Mode.ECAL, 3)


@cocotb.test()
async def cut_ecal_gap6(dut):
    """ECAL mode, the next crossing starts six cycles after the cut one."""
    await cut_crossing(dut, Mode.ECAL, 6)


@cocotb.test()
async def cut_ecal_gap8(dut):
    """ECAL mode, the next crossing starts eight cycles after the cut one."""
    await cut_crossing(dut, Mode.ECAL, 8)


@cocotb.test()
async def cut_ecal_gap9(dut):
    """ECAL mode, the next crossing starts nine cycles after the cut one."""
    await cut_crossing(dut, Mode.ECAL, 9)


@cocotb.test()
async def cut_hcal_gap3(dut):
    """HCAL mode, the next crossing starts three cycles after the cut one."""
    await cut_crossing(dut, Mode.HCAL, 3)


@cocotb.test()
async def cut_hcal_gap6(dut):
    """HCAL mode, the next crossing starts six cycles after the cut one."""
    await cut_crossing(dut, Mode.HCAL, 6)


@cocotb.test()
async def cut_hcal_gap8(dut):
    """HCAL mode, the next crossing starts eight cycles after the cut one."""
    await cut_crossing(dut, Mode.HCAL, 8)


@cocotb.test()
async def cut_hcal_gap9(dut):
    """HCAL mode, the next crossing starts nine cycles after the cut one."""
    await cut_crossing(dut, Mode.HCAL, 9)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "cut_ecal_gap3",
    "cut_ecal_gap6",
    "cut_ecal_gap8",
    "cut_ecal_gap9",
    "cut_hcal_gap3",
    "cut_hcal_gap6",
    "cut_hcal_gap8",
    "cut_hcal_gap9",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_cut_header_pid(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)
