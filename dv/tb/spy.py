# ============================================================================
# spy.py : spy and monitor register access for tests
# ============================================================================
from dataclasses import dataclass, field
from typing import Dict, List, Optional

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from model import frames
from model.spy import RAM_LANES
from tb.env import BCR_EFFECT, Env

# ----------------------------------------------------------------------------
# Fields of the spy and monitor registers
# ----------------------------------------------------------------------------
CAPTURE    = 1 << 0
PLAYBACK   = 1 << 1
CAPTURING  = 1 << 0
TRIGGERED  = 1 << 1
WRAPPED    = 1 << 2
PLAYING    = 1 << 3
SNAPSHOT   = 1 << 0
CLEAR      = 1 << 1
ROW_WORDS  = 8


# ----------------------------------------------------------------------------
# Start and local timer
# ----------------------------------------------------------------------------
async def started(dut, seed: int, orbit: Optional[int] = None,
                  after_window: bool = False) -> Env:
    """Environment out of reset and a few cycles past its first BCR.

    ``orbit`` is written to ORBIT_LEN before the BCR. With ``after_window`` the
    BCR is Env.sync(), so the cycles count from the end of its window.
    """
    env = Env(dut, seed=seed)
    await env.start()
    await env.reset()
    if orbit is not None:
        await env.set_orbit(length=orbit)
    if after_window:
        await env.sync()
    else:
        await env.bcr()
    await env.cycles(BCR_EFFECT + 3)
    return env


def local_bx(env):
    return lambda cycle: env.timeline.bx(env.timeline.locate(cycle)[0])


def local_phase(env):
    return lambda cycle: env.timeline.locate(cycle)[1]


# ----------------------------------------------------------------------------
# Pins and register access
# ----------------------------------------------------------------------------
@dataclass
class Pins:
    """PHY and output words per cycle, and the cycles in which APB writes complete."""

    phy: Dict[int, int] = field(default_factory=dict)
    out: Dict[int, int] = field(default_factory=dict)
    writes: Dict[int, List[int]] = field(default_factory=dict)
    waits: Dict[tuple, List[int]] = field(default_factory=dict)
    keep: bool = True

    def attach(self, env):
        dut = env.dut
        state = {"length": 0}

        def sample(cycle):
            if self.keep:
                self.phy[cycle] = dut.phy_data.value.to_unsigned()
                self.out[cycle] = dut.out_data.value.to_unsigned()
            if not (int(dut.apb_psel.value) and int(dut.apb_penable.value)):
                state["length"] = 0
                return
            state["length"] += 1
            if int(dut.apb_pready.value):
                address = dut.apb_paddr.value.to_unsigned() & ~3
                write = bool(int(dut.apb_pwrite.value))
                self.waits.setdefault((address, write), []).append(state["length"] - 1)
                # a spy or monitor write takes effect in the access cycle before the ready one
                if int(dut.apb_pwrite.value):
                    self.writes.setdefault(address, []).append(cycle - 1)
                state["length"] = 0

        env.add_sampler(sample)
        return self

    def last_write(self, address: int) -> int:
        return self.writes[address][-1]

    def input_row(self, cycle: int, ram: int) -> int:
        words = self.phy[cycle]
        return (words >> (32 * RAM_LANES * ram)) & ((1 << (32 * RAM_LANES)) - 1)


async def drive_random(env, rng):
    """Random PHY words and valid bits on every lane, new each cycle."""
    dut = env.dut
    while True:
        await RisingEdge(dut.clk)
        words = rng.integers(0, 1 << 32, size=frames.NUM_LANES, dtype=np.uint64)
        dut.phy_data.value = sum(int(word) << (32 * lane) for lane, word in enumerate(words))
        dut.phy_valid.value = int(rng.integers(0, 1 << frames.NUM_LANES))


async def recorded(dut, seed: int, orbit: Optional[int] = None, keep: bool = True):
    """Started environment with a record of the pins.

    Returns the environment, a random generator on the same seed and the pin record.
    """
    env = await started(dut, seed, orbit)
    rng = np.random.default_rng(seed)
    pins = Pins(keep=keep).attach(env)
    return env, rng, pins


async def random_capture(dut, seed: int, orbit: Optional[int] = None, keep: bool = True):
    """Started environment with random PHY words on every lane and a record of the pins."""
    env, rng, pins = await recorded(dut, seed, orbit, keep)
    cocotb.start_soon(drive_random(env, rng))
    return env, rng, pins


async def read_row(env, ram: int, row: int) -> int:
    regs = env.regs
    await env.write(regs.REG_SPY_ADDR, ram << 8 | row)
    value = 0
    for word in range(ROW_WORDS):
        value |= await env.read(regs.REG_SPY_DATA0 + 4 * word) << (32 * word)
    return value


async def write_row(env, ram: int, row: int, value: int):
    regs = env.regs
    await env.write(regs.REG_SPY_ADDR, ram << 8 | row)
    for word in range(ROW_WORDS):
        await env.write(regs.REG_SPY_DATA0 + 4 * word, (value >> (32 * word)) & frames.WORD_MASK)


async def store_pattern(env, lanes: Dict[int, List[int]], rows: int):
    """Write the played rows of the input RAMs, lane words by physical lane.

    The rows must not have been written since reset.
    """
    regs = env.regs
    for row in range(rows):
        for ram in range(3):
            used = [lane for lane in range(RAM_LANES) if RAM_LANES * ram + lane in lanes]
            if not used:
                continue

            # a fresh row loads zero into the staging register, so zero words are skipped
            await env.write(regs.REG_SPY_ADDR, ram << 8 | row)
            for lane in range(ROW_WORDS):
                word = lanes[RAM_LANES * ram + lane][row] if lane in used else 0
                if word or lane == ROW_WORDS - 1:
                    await env.write(regs.REG_SPY_DATA0 + 4 * lane, word)


async def read_counts(env) -> List[int]:
    regs = env.regs
    return [await env.read(regs.REG_MON_COUNT0 + 4 * block) for block in range(frames.NUM_BLOCKS)]
