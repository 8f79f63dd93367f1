# ============================================================================
# test_reset_release.py : reset release cycle of every unit
# ============================================================================

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge, Timer

import sim
from tb.env import CLOCK_PERIOD_PS, RESET_RELEASE, Env

# ----------------------------------------------------------------------------
# Units of epc_top
# ----------------------------------------------------------------------------
UNITS = ("u_bx_timer", "u_align", "u_halo_tx", "u_tower", "u_cluster", "u_maxfind", "u_pid",
         "u_topn", "u_hcal_comb", "u_out_framer", "u_cfg", "u_spy", "u_monitor")
LANES = 24
WATCH = 6


def unit_resets(dut) -> dict:
    """Reset input of every unit instance and of every lane receiver."""
    resets = {name: getattr(dut, name).rst_n for name in UNITS}
    for lane in range(LANES):
        resets[f"g_rx[{lane}].u_lane_rx"] = dut.g_rx[lane].u_lane_rx.rst_n
    return resets


def levels(resets: dict) -> dict:
    return {name: int(handle.value) for name, handle in resets.items()}


def pins(dut) -> tuple:
    return (int(dut.apb_pready.value), dut.out_valid.value.to_unsigned(),
            dut.out_data.value.to_unsigned(), int(dut.irq.value))


async def hold_reset(env: Env, cycles: int):
    env.dut.rst_n.value = 0
    for monitor in env.monitors:
        monitor.reset()
    await env.cycles(cycles)


async def release_at(env: Env, offset_ps: int) -> tuple:
    """Raise rst_n ``offset_ps`` into the next cycle r and trace the unit resets.

    Returns r and the reset levels of every unit per cycle, from r to r + WATCH - 1,
    sampled at the end of the time step of the release and then after each
    edge, with the pins checked quiet up to the cycle before the block can act.
    """
    dut = env.dut
    await env.cycles(1)
    rise = env.cycle
    await Timer(offset_ps, unit="ps")
    dut.rst_n.value = 1

    resets = unit_resets(dut)
    trace = {}
    await ReadOnly()
    for cycle in range(rise, rise + WATCH):
        if cycle > rise:
            await RisingEdge(dut.clk)
            await ReadOnly()
        assert env.cycle == cycle, (env.cycle, cycle)
        trace[cycle] = levels(resets)
        if cycle <= rise + RESET_RELEASE:
            assert pins(dut) == (0, 0, 0, 0), \
                f"pins in cycle {cycle}, rst_n raised {offset_ps} ps into cycle {rise}: {pins(dut)}"
    env.reset_release = rise + RESET_RELEASE + 1
    return rise, trace


def check_release(rise: int, trace: dict, what: str):
    """Every unit low through cycle r + 1 and high from cycle r + 2 on."""
    for cycle, seen in trace.items():
        expected = int(cycle >= rise + RESET_RELEASE)
        wrong = sorted(name for name, level in seen.items() if level != expected)
        assert not wrong, (f"{what}: in cycle {cycle}, {cycle - rise} after rst_n rose, reset "
                           f"expected {expected} but not so in {', '.join(wrong)}")


async def run_until_valid(env: Env, cycles: int):
    """Wait until an output lane is valid, so that a reset has something to clear."""
    for _ in range(cycles):
        await env.cycles(1)
        await ReadOnly()
        if env.dut.out_valid.value.to_unsigned():
            await Timer(1, unit="ps")
            return
    raise AssertionError(f"no output lane valid within {cycles} cycles of the release")


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def release_in_same_cycle(dut):
    """Every unit leaves reset two cycles after the edge that first samples rst_n high.

    rst_n rises early, in the middle and late in a cycle, after resets of one
    and of several cycles.
    """
    env = Env(dut, seed=cocotb.RANDOM_SEED)
    await env.start()
    resets = unit_resets(dut)
    assert set(levels(resets).values()) == {0}, levels(resets)

    for hold, offset_ps in ((4, 1), (1, CLOCK_PERIOD_PS // 2), (6, CLOCK_PERIOD_PS - 1),
                            (2, 100)):
        await hold_reset(env, hold)
        rise, trace = await release_at(env, offset_ps)
        check_release(rise, trace, f"rst_n low {hold} cycles, raised at {offset_ps} ps")
        await run_until_valid(env, 200)


@cocotb.test()
async def assertion_is_asynchronous(dut):
    """rst_n low between two edges resets every unit and the pins in the same time step.

    A pulse that no edge samples still restarts the release count from the
    edge after it.
    """
    env = Env(dut, seed=cocotb.RANDOM_SEED)
    await env.start()
    await env.reset()
    resets = unit_resets(dut)

    for low_ps, high_ps in ((500, 1500), (100, 2400), (1200, None)):
        await run_until_valid(env, 200)
        assert set(levels(resets).values()) == {1}, levels(resets)

        await env.cycles(1)
        cycle = env.cycle
        await Timer(low_ps, unit="ps")
        dut.rst_n.value = 0
        for monitor in env.monitors:
            monitor.reset()
        await ReadOnly()
        seen = levels(resets)
        still = sorted(name for name, level in seen.items() if level)
        assert not still, f"rst_n fell {low_ps} ps into cycle {cycle}, not yet reset: {still}"
        assert pins(dut) == (0, 0, 0, 0), \
            f"pins {low_ps} ps after rst_n fell in cycle {cycle}: {pins(dut)}"

        if high_ps is None:
            await env.cycles(3)
            rise, trace = await release_at(env, 1)
            check_release(rise, trace, f"reset from {low_ps} ps into cycle {cycle}")
            continue

        await Timer(high_ps - low_ps, unit="ps")
        dut.rst_n.value = 1
        trace = {}
        for step in range(WATCH):
            if step:
                await RisingEdge(dut.clk)
            await ReadOnly()
            trace[cycle + step] = levels(resets)
        check_release(cycle, trace, f"rst_n low from {low_ps} to {high_ps} ps of cycle {cycle}")
        env.reset_release = cycle + RESET_RELEASE + 1


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("testcase", ["release_in_same_cycle", "assertion_is_asynchronous"])
def test_reset_release(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)
