# ============================================================================
# test_monitor_saturation.py : occupancy counts at the top of their range
# ============================================================================
import cocotb
import pytest

import sim
from model import frames
from tb import spy as access
from tb.env import Env
from tb.spy import CLEAR, SNAPSHOT
from tb.cases import seed_of

COUNT_MAX        = 0xFFFF_FFFF
TOWERS_PER_BLOCK = 64
SETTLE_CROSSINGS = 12
RUN_CROSSINGS    = 20


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def live_counts_saturate(dut):
    """Counts preloaded near 0xFFFFFFFF stop there, and the others add whole crossings.

    With no lane enabled every crossing is released clean with zero towers, and
    MON_THRESHOLD at its reset value 0 counts all 64 towers of every block. The
    live counts cannot be reached over APB, so they are preloaded through the
    simulator, because counting up to the top would take 2^26 crossings.
    """
    env = Env(dut, seed=seed_of("test_monitor_saturation", "live_counts_saturate"))
    await env.start()
    await env.reset()
    await env.bcr()
    regs = env.regs
    assert await env.read(regs.REG_MON_THRESHOLD) == 0
    await env.write(regs.REG_MON_CTRL, CLEAR)
    await env.cycles(SETTLE_CROSSINGS * frames.PHASES)

    # blocks 0 to 3 saturate within a few crossings, blocks 4 to 7 stay below
    saturating = [COUNT_MAX - 5, COUNT_MAX - TOWERS_PER_BLOCK, COUNT_MAX - 100, COUNT_MAX - 1]
    below = [COUNT_MAX - TOWERS_PER_BLOCK * (10_000 + block) - 7 for block in range(4)]
    preload = saturating + below
    for block, value in enumerate(preload):
        dut.u_monitor.g_count[block].live_q.value = value
    await env.cycles(RUN_CROSSINGS * frames.PHASES)

    await env.write(regs.REG_MON_CTRL, SNAPSHOT)
    counts = await access.read_counts(env)
    assert counts[:4] == [COUNT_MAX] * 4, f"saturating blocks read {[hex(c) for c in counts]}"

    added = [count - start for count, start in zip(counts[4:], below)]
    assert all(value % TOWERS_PER_BLOCK == 0 for value in added), f"partial crossings {added}"
    crossings = {value // TOWERS_PER_BLOCK for value in added}
    assert len(crossings) == 1, f"blocks counted different crossings {added}"
    assert RUN_CROSSINGS - 2 <= crossings.pop() <= RUN_CROSSINGS + 1

    # a clear after saturation starts from zero again
    await env.write(regs.REG_MON_CTRL, SNAPSHOT | CLEAR)
    await env.cycles(3 * frames.PHASES)
    await env.write(regs.REG_MON_CTRL, SNAPSHOT)
    counts = await access.read_counts(env)
    assert len(set(counts)) == 1 and 0 < counts[0] <= 4 * TOWERS_PER_BLOCK, \
        f"counts after clear {counts}"
    assert counts[0] % TOWERS_PER_BLOCK == 0


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("testcase", ["live_counts_saturate"])
def test_monitor_saturation(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)
