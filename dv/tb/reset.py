# ============================================================================
# reset.py : reset pulse in mid-traffic
# ============================================================================
from typing import Callable, List

from cocotb.triggers import ReadOnly, RisingEdge


async def pulse_reset(env, low: int, sample: Callable[[], tuple], after: int = 0,
                      hold_access: bool = False) -> List[tuple]:
    """rst_n low from the next edge for ``low`` sampled cycles, released at the edge after.

    ``sample()`` is taken in the ReadOnly phase of every cycle with rst_n low
    and of ``after`` cycles from the release. With ``after`` at 0 the function
    returns in the release cycle before ReadOnly, so the caller can still
    drive it. ``hold_access`` holds PSEL and PENABLE high while rst_n is low.
    """
    dut = env.dut
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    if hold_access:
        dut.apb_psel.value = 1
        dut.apb_penable.value = 1
    for monitor in env.monitors:
        monitor.reset()

    samples = []
    for _ in range(low):
        await RisingEdge(dut.clk)
        await ReadOnly()
        samples.append(sample())

    await RisingEdge(dut.clk)
    if hold_access:
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
    dut.rst_n.value = 1
    for index in range(after):
        if index:
            await RisingEdge(dut.clk)
        await ReadOnly()
        samples.append(sample())
    return samples
