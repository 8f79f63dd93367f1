# ============================================================================
# test_clears.py : clears meeting events, BCR_ERRORS saturation
# ============================================================================
from typing import List

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

import sim
from tb.env import BCR_EFFECT, CLOCK_PERIOD_PS, Delay
from tb.serializer import Fault
from test_registers import (COUNTER_CLEAR, IRQ_COMMIT, IRQ_LOCK_LOSS, IRQ_PARITY, ORBIT_MIN,
                            PARITY_INJECT, PHASES, Bench, sent_lanes, synced, tower_frame,
                            wait_locked)

CNT_MAX     = 0xFFFF
READ_LAG    = 3
TRIAL_GAP   = PHASES + 1
LOCK_PERIOD = 7
SILENT      = 4


# ----------------------------------------------------------------------------
# Clear sweep
# ----------------------------------------------------------------------------
async def clear_sweep(bench: Bench, address: int, value: int, mask: int, first: int,
                      spacing: int = TRIAL_GAP, trials: int = PHASES) -> List[int]:
    """Clears completing in cycles ``first + spacing * i``, each read back READ_LAG later.

    The read sees the events of the two edges after the clear, and an event on
    the clear's own edge only if it survives the clear.
    """
    seen = []
    for trial in range(trials):
        completes = first + spacing * trial
        access = await bench.write(address, value, setup=completes - 2)
        if access.last != completes or access.error:
            bench.note(f"clear of {bench.map.name(address)} completed in cycle {access.last} "
                       f"with PSLVERR {int(access.error)}, due in cycle {completes}")
        readback = await bench.read(address, setup=completes + READ_LAG - 1)
        seen.append(readback.data & mask)
    return seen


def check_window(bench: Bench, seen: List[int], survives: bool, what: str):
    """The trials that saw an event must be one run of two, or three if it survives the clear."""
    hits = [index for index, value in enumerate(seen) if value]
    want = READ_LAG if survives else READ_LAG - 1
    runs = [index for index in hits if (index - 1) % len(seen) not in hits]
    bench.dut._log.info(f"{what}: clears in ten consecutive cycles read back {seen}")
    if len(hits) != want or len(runs) != 1:
        rule = "stays" if survives else "is lost"
        bench.note(f"{what}: clears in ten consecutive cycles read back {seen}, expected one run "
                   f"of {want} nonzero reads because an event meeting the clear {rule}")


# ----------------------------------------------------------------------------
# Counter clear meeting a count
# ----------------------------------------------------------------------------
@cocotb.test()
async def counter_clear_meets_count(dut):
    """A CNT_CRC write completing in the cycle of a count leaves 0, the count is lost."""
    bench = await synced(dut, delay=Delay(2, 3, 5, 0), orbit=ORBIT_MIN)
    env, regs = bench.env, bench.regs
    counter = bench.map.lane(0, regs.LANE_CNT_CRC)

    # lane 0 locks on good frames, then every frame carries a CRC error
    sent_lanes(env, [0], 0)
    start = env.timeline.locate(env.cycle)[0] + 1
    for crossing in range(start + 8, start + 400):
        env.serializer.inject(0, crossing, Fault.crc(word=3, bit=7))
    env.serializer.start(start)
    await wait_locked(bench, [0])
    await env.until(env.timeline.start(start + 10))

    seen = await clear_sweep(bench, counter, 0, CNT_MAX, env.cycle + 4)
    check_window(bench, seen, False, "CNT_CRC")
    seen = await clear_sweep(bench, counter, 0, CNT_MAX, env.cycle + 4, spacing=2 * PHASES + 1)
    check_window(bench, seen, False, "CNT_CRC, second sweep")

    # the lane kept counting all along
    await bench.put(counter, 0)
    await env.cycles(5 * PHASES)
    access = await bench.read(counter)
    bench.check(access.data in (4, 5, 6), f"CNT_CRC {access.data} five crossings after a clear")
    bench.finish()


# ----------------------------------------------------------------------------
# IRQ_STATUS and PARITY_STATUS clears meeting an error
# ----------------------------------------------------------------------------
@cocotb.test()
async def parity_clears_meet_errors(dut):
    """PARITY_STATUS and IRQ_STATUS.PARITY clears in the cycle of a new error keep it."""
    bench = await synced(dut, delay=Delay(2, 3, 5, 0), orbit=ORBIT_MIN)
    env, regs, shadow = bench.env, bench.regs, bench.map.shadow

    # bank 1 with inverted parity on LUT entries 0 to 15, one maximum per crossing
    await bench.put(regs.REG_CONTROL, PARITY_INJECT)
    await bench.put(shadow(regs.BK_PID_LUT0), 0x00000001)
    await bench.put(shadow(regs.BK_LANE_ENABLE), 1)
    await bench.commit()
    await bench.put(regs.REG_IRQ_STATUS, IRQ_COMMIT)

    sent_lanes(env, [0], 0)
    start = env.timeline.locate(env.cycle)[0] + 1
    for crossing in range(start, start + 400):
        env.serializer.set_payload(0, crossing, tower_frame(40))
    env.serializer.start(start)
    await wait_locked(bench, [0])
    await env.until(bench.maxima_header(start + 8))
    access = await bench.read(regs.REG_PARITY_STATUS)
    bench.check(access.data & 1, f"PARITY_STATUS 0x{access.data:08x}, no parity error seen")

    seen = await clear_sweep(bench, regs.REG_PARITY_STATUS, 1, 1, env.cycle + 4)
    check_window(bench, seen, True, "PARITY_STATUS.VALID")
    seen = await clear_sweep(bench, regs.REG_IRQ_STATUS, IRQ_PARITY, IRQ_PARITY, env.cycle + 4)
    check_window(bench, seen, True, "IRQ_STATUS.PARITY")
    bench.finish()


@cocotb.test()
async def irq_clear_meets_lock_loss(dut):
    """An IRQ_STATUS.LOCK_LOSS clear in the cycle of a loss of lock leaves the bit set."""
    bench = await synced(dut, delay=Delay(2, 3, 5, 0), orbit=ORBIT_MIN)
    env, regs = bench.env, bench.regs

    # periods of three good frames and four silent crossings, one loss of lock each
    sent_lanes(env, [0], 0)
    start = env.timeline.locate(env.cycle)[0] + 2
    periods = PHASES + 2
    for period in range(periods):
        for silent in range(LOCK_PERIOD - SILENT, LOCK_PERIOD):
            env.serializer.inject(0, start + LOCK_PERIOD * period + silent, Fault.silence())
    env.serializer.start(start, start + LOCK_PERIOD * periods - 1)

    # the fourth missed header of each period is placed one cycle later in the next
    seen = []
    for period in range(1, periods - 1):
        fourth = env.timeline.start(start + LOCK_PERIOD * period + LOCK_PERIOD - 1)
        seen += await clear_sweep(bench, regs.REG_IRQ_STATUS, IRQ_LOCK_LOSS, IRQ_LOCK_LOSS,
                                  fourth - 1 + period - 1, trials=1)
    check_window(bench, seen, True, "IRQ_STATUS.LOCK_LOSS")
    access = await bench.read(bench.map.lane(0, regs.LANE_CNT_LOCK_LOSS))
    bench.check(access.data == periods - 1,
                f"CNT_LOCK_LOSS {access.data} after {periods - 1} losses of lock")
    bench.finish()


# ----------------------------------------------------------------------------
# BCR_ERRORS saturation
# ----------------------------------------------------------------------------
async def bcr_train(bench: Bench, pulses: int):
    """A BCR every other cycle, each one a BCR error, without the per-cycle testbench.

    The train starts half a cycle after a rising edge and stops in the low half
    of its last period, so exactly ``pulses`` edges sample ``bcr`` high.
    """
    dut, env = bench.dut, bench.env
    await RisingEdge(dut.clk)
    env.pause()
    await Timer(CLOCK_PERIOD_PS // 2, unit="ps")
    train = Clock(dut.bcr, 2 * CLOCK_PERIOD_PS, unit="ps")
    train.start(start_high=True)
    await Timer(2 * CLOCK_PERIOD_PS * pulses - CLOCK_PERIOD_PS // 2, unit="ps")
    train.stop()
    dut.bcr.value = 0
    await env.resume()


@cocotb.test()
async def bcr_errors_saturate(dut):
    """BCR_ERRORS counts to 0xFFFF and stays there."""
    bench = await synced(dut, orbit=ORBIT_MIN)
    regs = bench.regs

    await bcr_train(bench, 1000)
    await bench.expect(regs.REG_BCR_ERRORS, 1000, what="after 1000 BCR errors")
    await bcr_train(bench, CNT_MAX - 1 - 1000)
    await bench.expect(regs.REG_BCR_ERRORS, CNT_MAX - 1, what="one below saturation")
    pulse = await bench.bad_bcr()
    await bench.env.until(pulse + BCR_EFFECT)
    await bench.expect(regs.REG_BCR_ERRORS, CNT_MAX, what="saturated")
    await bench.bad_bcr()
    await bcr_train(bench, 10)
    await bench.expect(regs.REG_BCR_ERRORS, CNT_MAX, what="held at saturation")

    await bench.put(regs.REG_CONTROL, COUNTER_CLEAR)
    await bench.expect(regs.REG_BCR_ERRORS, 0, what="after COUNTER_CLEAR")
    bench.finish()


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "counter_clear_meets_count",
    "parity_clears_meet_errors",
    "irq_clear_meets_lock_loss",
    "bcr_errors_saturate",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_clears(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)
