# ============================================================================
# test_first_crossing_points.py : read points of the first crossing after reset
# ============================================================================
from typing import Dict, List, Tuple

import cocotb
import pytest

import sim
from model import frames
from model.chip import ChipModel, OUT_CAND, OUT_HALO_DOWN, OUT_HALO_LEFT, OUT_MAXIMA
from model.config import BankConfig, SetupConfig
from model.lanepath import FT_HALO_COL, FT_HALO_ROW, FT_MAXIMA, FT_UNERASED, header_word
from tb.cases import seed_of
from tb.env import PHASES, RESET_RELEASE, Delay, Env

HEADERS      = 5
RUN_CYCLES   = 32 + PHASES * (HEADERS + 1)
OTHER_DELAY  = Delay(h_left=3, h_down=6, align=11, phase=7)
OTHER_ORBIT  = 200
TRAFFIC      = 30

# section 5.3 with b = 0 and every register at its reset value
RESET_SETUP  = SetupConfig()
POINT_DELAY  = {OUT_MAXIMA: RESET_SETUP.align, OUT_HALO_DOWN: RESET_SETUP.h_down,
                OUT_HALO_LEFT: RESET_SETUP.h_left, OUT_CAND: RESET_SETUP.align}
RESET_TYPES  = {OUT_MAXIMA: FT_MAXIMA, OUT_HALO_DOWN: FT_HALO_ROW, OUT_HALO_LEFT: FT_HALO_COL,
                OUT_CAND: FT_UNERASED}


class PinRecord:
    """rst_n and the output lanes in every cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.cycles: Dict[int, Tuple[int, int, int]] = {}

    def sample(self, cycle: int):
        dut = self.dut
        self.cycles[cycle] = (int(dut.rst_n.value), dut.out_data.value.to_unsigned(),
                              dut.out_valid.value.to_unsigned())

    def origin(self) -> int:
        """First cycle after the last reset in which the block takes its inputs."""
        last_low = max(cycle for cycle, pins in self.cycles.items() if not pins[0])
        return last_low + 1 + RESET_RELEASE

    def lane(self, lane: int, cycle: int) -> Tuple[int, int]:
        _, data, valid = self.cycles[cycle]
        return (valid >> lane) & 1, (data >> (32 * lane)) & frames.WORD_MASK


def check_first_headers(record: PinRecord, label: str) -> List[str]:
    """The first HEADERS frames of every output lane after the last reset."""
    origin = record.origin()
    result = ChipModel(RESET_SETUP, {0: BankConfig()}).run(
        [[0] * frames.NUM_LANES] * RUN_CYCLES, [[0] * frames.NUM_LANES] * RUN_CYCLES)
    errors = []
    for lane in range(frames.NUM_OUT_LANES):
        expected = result.frames[lane][:HEADERS]
        first_bx = -POINT_DELAY[lane] % RESET_SETUP.orbit_len
        spec = header_word(first_bx, 0, RESET_TYPES[lane], 1, 0)
        if expected[0].words[0] != spec:
            errors.append(f"{label}, output lane {lane}: model header 0x{expected[0].words[0]:08x},"
                          f" section 5.3 gives 0x{spec:08x}")

        # nothing before the first header, then whole frames back to back
        first = origin + expected[0].header_cycle
        early = [cycle for cycle in range(origin, first) if record.lane(lane, cycle) != (0, 0)]
        if early:
            errors.append(f"{label}, output lane {lane}: valid or nonzero words from cycle "
                          f"{early[0]}, before the first header due in {first}")

        seen_bx = []
        for frame in expected:
            cycle = origin + frame.header_cycle
            words = [record.lane(lane, cycle + index) for index in range(frames.FRAME_WORDS)]
            data = [word for _, word in words]
            header = frames.Header.unpack(data[0])
            seen_bx.append(header.bx)
            if not all(valid for valid, _ in words) or data != frame.words:
                errors.append(f"{label}, output lane {lane}, header cycle {cycle}: "
                              f"{[hex(word) for word in data[:2]]}, expected BX {frame.bx} "
                              f"{[hex(word) for word in frame.words[:2]]}")

        # each BX ID once and in order
        steps = [(later - earlier) % RESET_SETUP.orbit_len
                 for earlier, later in zip(seen_bx, seen_bx[1:])]
        if seen_bx[0] != first_bx or any(step != 1 for step in steps):
            errors.append(f"{label}, output lane {lane}: first BX IDs {seen_bx}, expected "
                          f"{first_bx} and on by one")
    return errors


async def from_reset(env: Env, record: PinRecord, label: str) -> List[str]:
    await env.reset()
    await env.until(record.origin() + RUN_CYCLES)
    return check_first_headers(record, label)


# ----------------------------------------------------------------------------
# Test
# ----------------------------------------------------------------------------
@cocotb.test()
async def first_headers(dut):
    """First headers at reset values, then again after a reset that follows other DELAY and
    ORBIT_LEN values and a BCR."""
    env = Env(dut, seed=seed_of("test_first_crossing_points", "first_headers"))
    record = PinRecord(dut)
    await env.start()
    env.add_sampler(record.sample)
    errors = await from_reset(env, record, "first reset")

    # other timer state before the second reset
    await env.set_orbit(OTHER_ORBIT, OTHER_ORBIT - 5)
    await env.set_delay(OTHER_DELAY)
    await env.bcr()
    await env.cycles(PHASES * TRAFFIC)
    errors += await from_reset(env, record, "reset after other DELAY and ORBIT_LEN")
    errors += [text for _, text in env.monitor_errors()]
    assert not errors, "\n".join(errors)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = ["first_headers"]


@pytest.mark.parametrize("testcase", TESTS)
def test_first_crossing_points(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)
