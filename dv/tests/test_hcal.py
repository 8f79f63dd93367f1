# ============================================================================
# test_hcal.py : HCAL combiner at the pins
# ============================================================================
from dataclasses import dataclass, field, replace
from typing import Dict, List, Optional, Set, Tuple

import cocotb
import numpy as np
import pytest

import sim
from model import cluster, frames, hcal, showers
from model.config import BankConfig
from model.frames import Mode
from tb.cases import hcal_case_tables, hcal_directed, seed_of
from tb.env import Env
from tb.serializer import Fault
from test_cluster_path import (CTRL_ARM, IRQ_PARITY, PARITY_VALID, REG_COMMIT_BX, REG_CONTROL,
                               REG_IRQ_STATUS, REG_PARITY_STATUS, REG_STATUS, RESET_BANK_WORDS,
                               SHADOW, STAT_ARMED, STAT_PARITY_INJ, STAT_SHADOW_FREE, Outcome,
                               Plan, bank_for, check_frames, check_parity_clear, commit_banks,
                               finish, irq_record, outcome_at_end, plan_env, program, used_lanes,
                               wait_shadow_free, with_masks)

BK_ROUTE0      = 0x100
HLUT_SHADOW    = 0x4000
HLUT_ACTIVE    = 0x6000
CTRL_PARITY    = 1 << 2
ECAL_LANES     = list(range(hcal.ECAL_LANE0, hcal.ECAL_LANE0 + hcal.ECAL_LANES))
EMPTY_LUT      = [[0] * hcal.LUT_ROWS for _ in range(hcal.SLOTS)]


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def ecal_word(et: int, address: int) -> int:
    return (et & 0x3FF) | (address & 0x3F) << 10


def hcal_crossing(towers: np.ndarray, ecal: Dict[int, Tuple[int, int]]) -> List[List[int]]:
    """Lane payloads from an HCAL tower image and ECAL maxima ``index: (ET, address)``."""
    lanes = showers.crossing_payloads(towers)
    for index, (et, address) in ecal.items():
        lanes[hcal.ECAL_LANE0 + index // hcal.BLOCKS][index % hcal.BLOCKS] = ecal_word(et, address)
    return lanes


def random_hcal_lanes(towers: np.ndarray, rng: np.random.Generator) -> List[List[int]]:
    """ECAL maxima with random flags and unused bits, which the combiner must ignore."""
    lanes = showers.crossing_payloads(towers)
    for lane in ECAL_LANES:
        words = rng.integers(0, 1 << 32, size=8)
        lanes[lane] = [int(word) for word in words]
    return lanes


def random_tables(rng: np.random.Generator, empty: float = 0.2, density: float = 0.5):
    route = [[None if rng.random() < empty else int(rng.integers(0, hcal.ECAL_MAXIMA))
              for _ in range(hcal.SLOTS)] for _ in range(hcal.BLOCKS * hcal.QUADRANTS)]
    lut = []
    for _ in range(hcal.SLOTS):
        bits = rng.random((hcal.LUT_ROWS, 32)) < density
        lut.append([int(sum(1 << bit for bit in np.flatnonzero(row))) for row in bits])
    return route, lut


# ----------------------------------------------------------------------------
# Programming
# ----------------------------------------------------------------------------
async def program_tables(env: Env, known: Dict, bank: BankConfig, inject: Set = frozenset()):
    """ROUTE words and LUT rows of the shadow bank where they differ from ``known``.

    Both read zero after reset until written. Rows in ``inject`` are written
    right after a PARITY_INJECT pulse.
    """
    for index, entries in enumerate(bank.route):
        word = hcal.route_word(entries)
        if known.get(("route", index), 0) != word:
            await env.write(SHADOW + BK_ROUTE0 + 4 * index, word)
            known[("route", index)] = word
    for slot in range(hcal.SLOTS):
        for row in range(hcal.LUT_ROWS):
            value = bank.hcal_lut[slot][row]
            if (slot, row) in inject:
                await env.write(REG_CONTROL, CTRL_PARITY)
            elif known.get(("lut", slot, row), 0) == value:
                continue
            await env.write(hcal.lut_address(HLUT_SHADOW, slot, row), value)
            known[("lut", slot, row)] = value
    assert not await env.read(REG_STATUS) & STAT_PARITY_INJ, "PARITY_INJECT still pending"


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
@dataclass
class HcalPlan(Plan):
    faults: Dict[Tuple[int, int], list] = field(default_factory=dict)
    sender_degraded: Set[Tuple[int, int]] = field(default_factory=set)
    inject: Dict[int, Set] = field(default_factory=dict)


async def execute(dut, plan: HcalPlan, during=None) -> Outcome:
    """Run the crossings with a commit per bank, then ``during(env)`` under the traffic."""
    env = await plan_env(dut, plan)
    for crossing, lanes in enumerate(plan.lanes):
        for lane in used_lanes(plan.mode):
            fields = {"degraded": 1} if (lane, crossing) in plan.sender_degraded else {}
            env.serializer.set_payload(lane, crossing, lanes[lane], **fields)
    for (lane, crossing), faults in plan.faults.items():
        env.serializer.inject(lane, crossing, *faults)

    irq_samples = await irq_record(env, plan)

    async def write_bank(known: Dict, bank: BankConfig, index: int):
        await program(env, known, bank)
        await program_tables(env, known, bank, plan.inject.get(index, set()))

    bcr_cycle, commits = await commit_banks(env, plan, write_bank)

    # the APB is free once the commits are done
    if during is not None:
        await during(env)
    return await outcome_at_end(env, plan, commits, irq_samples, bcr_cycle)


def expected_results(plan: HcalPlan, outcome: Outcome):
    """(epoch, bank, model result, degraded) of every crossing."""
    results = []
    for crossing, lanes, epoch, bank in outcome.crossings(plan):
        enabled = [lane for lane in used_lanes(bank.chip_mode) if bank.lane_enable >> lane & 1]
        zeroed = {lane for (lane, at) in plan.faults if at == crossing}
        released = [lanes[lane] if lane in enabled and lane not in zeroed else [0] * 8
                    for lane in range(frames.NUM_LANES)]
        result = cluster.crossing_result(released, bank)
        flagged = bool(zeroed & set(enabled)) or any(
            at == crossing and lane in enabled for lane, at in plan.sender_degraded)
        results.append((epoch, bank, result, flagged or result.parity_error))
    return results


async def run_and_check(dut, plan: HcalPlan, during=None):
    outcome = await execute(dut, plan, during)
    results = expected_results(plan, outcome)
    check_frames(outcome, results)
    finish(outcome)
    added = sum(o.flags for _, _, result, _ in results for o in result.combined)
    dut._log.info("%d crossings checked, %d maxima with ECAL energy, commits at %s",
                  len(plan.lanes), added, outcome.commits)
    return outcome, results


def hcal_bank(route, lut, **changes) -> BankConfig:
    bank = bank_for(Mode.HCAL, **changes)
    return replace(bank, route=[list(entries) for entries in route],
                   hcal_lut=[list(rows) for rows in lut])


# ----------------------------------------------------------------------------
# Directed cases
# ----------------------------------------------------------------------------
@dataclass
class Case:
    """One HCAL cluster in its own block, the ECAL maxima routed to it and the outcome."""

    name: str
    anchor: Tuple[int, int]
    towers: Dict[Tuple[int, int], int]
    routes: List[Optional[int]]
    ecal: Dict[int, Tuple[int, int]]
    matching: Set[int]
    et: int
    flags: int

    @property
    def block(self) -> int:
        return cluster.block_of(*self.anchor)

    @property
    def address(self) -> int:
        return cluster.address_of(*self.anchor)


def directed_cases() -> List[List[Case]]:
    """Crossings of cases, one block each. Unrouted blocks keep ET and flags 0."""
    return [[Case(**case) for case in crossing] for crossing in hcal_directed("directed")]


def case_image(cases: List[Case]) -> np.ndarray:
    towers = np.zeros((showers.IMAGE_ROWS, showers.IMAGE_COLS), dtype=np.int64)
    for case in cases:
        for (column, row), et in case.towers.items():
            towers[row, column] = et
    return towers


@cocotb.test()
async def directed_combinations(dut):
    """Block edge, no match, highest of several, equal ETs, saturation, empty slot."""
    crossings = directed_cases()
    route, lut = hcal_case_tables("directed")
    lanes = []
    for _ in range(24):
        for cases in crossings:
            ecal = {index: value for case in cases for index, value in case.ecal.items()}
            lanes.append(hcal_crossing(case_image(cases), ecal))
    # erase has no effect in HCAL mode
    banks = [hcal_bank(route, lut), hcal_bank(route, lut, erase=1)]
    plan = HcalPlan(Mode.HCAL, banks, lanes)
    _, results = await run_and_check(dut, plan)

    # the model must give the outcome worked out by hand, under both banks
    assert {epoch for epoch, _, _, _ in results} == {0, 1, 2}
    for crossing, (epoch, _, result, degraded) in enumerate(results):
        if not epoch:
            continue
        cases = crossings[crossing % len(crossings)]
        for case in cases:
            word = result.max_words[case.block]
            seen = (word & 0x3FF, word >> 10 & 0x3F, word >> 16 & 3)
            assert seen == (case.et, case.address, case.flags), (case.name, seen)
        assert not degraded


@cocotb.test()
async def degraded_ecal_lane(dut):
    """ECAL maxima lanes: errors zero the lane, a sender's degraded bit keeps it, a disabled
    lane reads zero without a flag."""
    rng = np.random.default_rng(seed_of("test_hcal", "degraded_ecal_lane"))
    route, lut = sparse_tables(rng, rows=48)
    lanes = [random_hcal_lanes(showers.shower_image(rng, showers=8), rng) for _ in range(90)]
    faults = {(19, 14): [Fault.crc(word=3, bit=7)], (21, 17): [Fault.crc(word=9, bit=0)],
              (18, 20): [Fault.lane_id(20)], (21, 84): [Fault.crc(word=2, bit=1)]}
    first = hcal_bank(route, lut)
    second = replace(first, lane_enable=first.lane_enable & ~(1 << 21))
    plan = HcalPlan(Mode.HCAL, [first, second], lanes, faults=faults,
                    sender_degraded={(20, 16), (18, 22), (21, 86)})
    _, results = await run_and_check(dut, plan)

    flagged = [crossing for crossing, (_, _, _, degraded) in enumerate(results) if degraded]
    assert flagged == [14, 16, 17, 20, 22], flagged
    assert results[20][0] == 1 and results[84][0] == 2, "faults not in the planned epochs"
    for crossing in (14, 17, 20, 84):
        lane = next(lane for lane, at in faults if at == crossing)
        ecal = hcal.ecal_maxima([[0] * 8] * hcal.ECAL_LANE0 + lanes[crossing][18:22])
        start = hcal.BLOCKS * (lane - hcal.ECAL_LANE0)
        lost = max(ecal[index].et for index in range(start, start + hcal.BLOCKS))
        assert lost, f"crossing {crossing}: lane {lane} carries no ECAL energy"


async def parity_run(dut, rng: np.random.Generator, case, slots, hit: int):
    """Random showers with ``case`` in crossing ``hit``, whose LUT rows in ``slots`` carry
    inverted parity. Returns the outcome and the expected results."""
    route, lut = hcal_case_tables("directed")
    rows = {(slot, hcal.lut_row(case.address, case.ecal[case.routes[slot]][1])) for slot in slots}
    lanes = []
    for crossing in range(30):
        if crossing == hit:
            lanes.append(hcal_crossing(case_image([case]), case.ecal))
        else:
            lanes.append(random_hcal_lanes(showers.shower_image(rng, showers=3), rng))
    bad = [[(slot, row) in rows for row in range(hcal.LUT_ROWS)] for slot in range(hcal.SLOTS)]
    bank = replace(hcal_bank(route, lut), hcal_parity_bad=bad)
    plan = HcalPlan(Mode.HCAL, [bank], lanes, inject={0: rows}, irq_enable=IRQ_PARITY)
    outcome = await execute(dut, plan)
    return outcome, expected_results(plan, outcome)


async def check_parity_report(outcome: Outcome, error, epoch: int):
    """PARITY_STATUS names ``error`` in ``epoch``, and IRQ_STATUS.PARITY is set."""
    env = outcome.env
    want = hcal.parity_status(error, epoch)
    status = await env.read(REG_PARITY_STATUS)
    if status != want:
        outcome.report(f"PARITY_STATUS 0x{status:08x}, expected 0x{want:08x}")
    if not await env.read(REG_IRQ_STATUS) & IRQ_PARITY:
        outcome.report("IRQ_STATUS.PARITY not set")


@cocotb.test()
async def parity_error_in_active_bank(dut):
    """Two LUT rows with inverted parity: no match from their slots, degraded, the lower slot
    in PARITY_STATUS, irq."""
    rng = np.random.default_rng(seed_of("test_hcal", "parity_error_in_active_bank"))
    hit = 18
    case = directed_cases()[0][2]
    outcome, results = await parity_run(dut, rng, case, (2, 1), hit)

    reads = [crossing for crossing, (_, _, result, _) in enumerate(results) if result.parity_error]
    assert reads == [hit], f"stimulus reads the bad row in crossings {reads}"
    word = results[hit][2].max_words[case.block]
    assert word & 0x3FF == 101 + 100, "slot 1 or 2 still matched"
    check_frames(outcome, results)

    error = hcal.first_parity_error(results[hit][2].combined)
    assert error.slot == 1
    await check_parity_report(outcome, error, results[hit][0])
    await check_parity_clear(outcome)
    finish(outcome)


# ----------------------------------------------------------------------------
# LUT access under traffic
# ----------------------------------------------------------------------------
WAIT_MIN = 2
WAIT_MAX = 11


class WaitStates:
    """Wait states of every completed APB transfer, from the pins."""

    def __init__(self, dut):
        self.dut = dut
        self.count = 0
        self.transfers: List[Tuple[int, int]] = []

    def sample(self, cycle: int):
        dut = self.dut
        if not (int(dut.apb_psel.value) and int(dut.apb_penable.value)):
            return
        if int(dut.apb_pready.value):
            self.transfers.append((dut.apb_paddr.value.to_unsigned(), self.count))
            self.count = 0
        else:
            self.count += 1


def merged(old: int, new: int, strobe: int) -> int:
    mask = sum(0xFF << (8 * byte) for byte in range(4) if strobe >> byte & 1)
    return (old & ~mask | new & mask) & 0xFFFFFFFF


async def lut_traffic(env: Env, rng: np.random.Generator, log: list, rounds: int):
    """Writes and read-backs of shadow rows, and reads of the active view."""
    await wait_shadow_free(env)
    for _ in range(rounds):
        slot, row = int(rng.integers(0, 4)), int(rng.integers(0, hcal.LUT_ROWS))
        value = int(rng.integers(0, 1 << 32))
        _, error = await env.access(hcal.lut_address(HLUT_SHADOW, slot, row), value)
        log.append(("write", slot, row, value, error))
        strobe = int(rng.integers(1, 16))
        update = int(rng.integers(0, 1 << 32))
        _, error = await env.access(hcal.lut_address(HLUT_SHADOW, slot, row), update, strobe)
        log.append(("write", slot, row, merged(value, update, strobe), error))
        data, error = await env.access(hcal.lut_address(HLUT_SHADOW, slot, row))
        log.append(("read", slot, row, data, error))
        slot, row = int(rng.integers(0, 4)), int(rng.integers(0, hcal.LUT_ROWS))
        data, error = await env.access(hcal.lut_address(HLUT_ACTIVE, slot, row))
        log.append(("active", slot, row, data, error))
        data, error = await env.access(REG_STATUS)
        log.append(("status", 0, 0, data, error))
        await env.cycles(int(rng.integers(0, 7)))


@cocotb.test()
async def lut_access_under_traffic(dut):
    """APB LUT accesses meet the lookups: they wait 2 to 11 cycles, nothing lost or reordered."""
    rng = np.random.default_rng(seed_of("test_hcal", "lut_access_under_traffic"))
    route, lut = random_tables(rng)
    lanes = [random_hcal_lanes(showers.shower_image(rng, showers=8), rng) for _ in range(120)]
    plan = HcalPlan(Mode.HCAL, [hcal_bank(route, lut)], lanes)
    log = []
    waits = WaitStates(dut)

    async def traffic(env):
        env.add_sampler(waits.sample)
        traffic_rng = np.random.default_rng(seed_of("test_hcal", "lut_traffic"))
        await lut_traffic(env, traffic_rng, log, 40)

    await run_and_check(dut, plan, traffic)

    # rows read zero after reset until written
    shadow = [list(rows) for rows in EMPTY_LUT]
    errors = []
    for kind, slot, row, value, error in log:
        if error:
            errors.append(f"{kind} slot {slot} row {row}: PSLVERR")
        elif kind == "write":
            shadow[slot][row] = value
        elif kind == "read" and value != shadow[slot][row]:
            errors.append(f"read slot {slot} row {row}: 0x{value:08x}, last written "
                          f"0x{shadow[slot][row]:08x}")
        elif kind == "active" and value != lut[slot][row]:
            errors.append(f"active slot {slot} row {row}: 0x{value:08x}, "
                          f"expected 0x{lut[slot][row]:08x}")
    assert not errors, "\n".join(errors[:8])

    window = [count for address, count in waits.transfers if address >= HLUT_SHADOW]
    others = {count for address, count in waits.transfers if address < HLUT_SHADOW}
    dut._log.info(f"LUT window wait states: {sorted(set(window))}")
    assert len(window) == 160 and others == {1}, (len(window), others)
    assert WAIT_MIN <= min(window) and max(window) <= WAIT_MAX, sorted(set(window))
    assert max(window) > WAIT_MIN, "no access waited for a lookup"


@cocotb.test()
async def lut_writes_meet_commit(dut):
    """LUT writes are refused from ARM until the old bank is free, PARITY_INJECT stays pending."""
    rng = np.random.default_rng(seed_of("test_hcal", "lut_writes_meet_commit"))
    lanes = [random_hcal_lanes(showers.shower_image(rng, showers=8), rng) for _ in range(90)]
    first = hcal_bank(*random_tables(rng))
    third = hcal_bank(*sparse_tables(rng, rows=8))
    rows = [(slot, row) for slot in range(hcal.SLOTS) for row in range(hcal.LUT_ROWS)
            if third.hcal_lut[slot][row]]
    plan = HcalPlan(Mode.HCAL, [first], lanes)
    log, fired = [], []

    async def meet(env):
        await wait_shadow_free(env)
        known = dict(RESET_BANK_WORDS)
        await program(env, known, third)
        await program_tables(env, known, third)
        await env.write(REG_CONTROL, CTRL_PARITY)
        current, _ = env.timeline.locate(env.cycle)
        fired.append(current + 3)
        await env.write(REG_COMMIT_BX, env.timeline.bx(current + 3))
        await env.write(REG_CONTROL, CTRL_ARM)

        # the refused values must never reach the bank that becomes active
        for attempt in range(200):
            slot, row = rows[attempt % len(rows)]
            _, error = await env.access(hcal.lut_address(HLUT_SHADOW, slot, row), ~attempt)
            status, _ = await env.access(REG_STATUS)
            log.append((error, status))
            if status & STAT_SHADOW_FREE and not status & STAT_ARMED:
                break
        _, error = await env.access(hcal.lut_address(HLUT_SHADOW, 0, 0), 0x5A5A5A5A)
        status, _ = await env.access(REG_STATUS)
        log.append((error, status))
        for slot, row in rows:
            value, _ = await env.access(hcal.lut_address(HLUT_ACTIVE, slot, row))
            log.append(("active", slot, row, value))

    outcome = await execute(dut, plan, meet)
    outcome.commits.append(fired[0])
    outcome.expected_banks.append(third)
    results = expected_results(plan, outcome)
    check_frames(outcome, results)
    finish(outcome)

    busy = log[:-2 - len(rows)]
    assert len(busy) >= 3 and all(not status & STAT_SHADOW_FREE or status & STAT_ARMED
                                  for _, status in busy[:-1]), "the shadow bank was never busy"
    assert all(error for error, _ in busy[:-1]), "a LUT write was taken while the bank was busy"
    assert all(status & STAT_PARITY_INJ for _, status in busy[:-1]), "PARITY_INJECT was lost"
    error, status = log[-1 - len(rows)]
    assert not error and not status & STAT_PARITY_INJ, "the write after the commit did not land"
    for _, slot, row, value in log[-len(rows):]:
        assert value == third.hcal_lut[slot][row], f"active slot {slot} row {row}: 0x{value:08x}"
    assert sum(1 for epoch, _, _, _ in results if epoch == 2) >= 10


def changed_tables(rng: np.random.Generator, route, lut, rows: int = 40):
    """A copy of the tables with new routes and ``rows`` LUT rows redrawn."""
    new_route, new_lut = random_tables(rng)
    lut = [list(values) for values in lut]
    for _ in range(rows):
        slot, row = int(rng.integers(0, hcal.SLOTS)), int(rng.integers(0, hcal.LUT_ROWS))
        lut[slot][row] = new_lut[slot][row]
    return new_route, lut


def sparse_tables(rng: np.random.Generator, rows: int = 40):
    """Dense routes and a LUT with only ``rows`` rows set, cheap to write."""
    route, dense = random_tables(rng, empty=0.0, density=0.7)
    lut = [list(values) for values in EMPTY_LUT]
    for _ in range(rows):
        slot, row = int(rng.integers(0, hcal.SLOTS)), int(rng.integers(0, hcal.LUT_ROWS))
        lut[slot][row] = dense[slot][row]
    return route, lut


@cocotb.test()
async def lut_bank_switch_under_traffic(dut):
    """Commits switch the LUT bank under traffic, every crossing under one bank."""
    rng = np.random.default_rng(seed_of("test_hcal", "lut_bank_switch_under_traffic"))
    lanes = [random_hcal_lanes(showers.shower_image(rng, showers=10), rng) for _ in range(190)]
    first = random_tables(rng)
    second = sparse_tables(rng)
    tables = [first, second, changed_tables(rng, *first), changed_tables(rng, *second)]
    banks = [hcal_bank(route, lut) for route, lut in tables]
    plan = HcalPlan(Mode.HCAL, banks, lanes)
    _, results = await run_and_check(dut, plan)

    # every epoch must hold crossings that the banks before and after compute differently
    for epoch in range(1, len(banks) + 1):
        own = [crossing for crossing, (e, _, _, _) in enumerate(results) if e == epoch]
        assert own, f"epoch {epoch} has no crossing"
        for other in {max(epoch - 1, 1), min(epoch + 1, len(banks))} - {epoch}:
            differ = sum(cluster.crossing_result(lanes[crossing], banks[other - 1]).max_words
                         != results[crossing][2].max_words for crossing in own)
            assert differ, f"epoch {epoch}: no crossing tells bank {epoch} from bank {other}"


# ----------------------------------------------------------------------------
# Random crossings
# ----------------------------------------------------------------------------
@cocotb.test()
async def random_crossings(dut):
    """Random showers, routes and LUTs in both cluster modes against the model."""
    rng = np.random.default_rng(seed_of("test_hcal", "random_crossings"))
    lanes = []
    for index in range(460):
        towers = showers.shower_image(rng, showers=int(rng.integers(2, 12)))
        if index % 10 == 9:
            towers = showers.saturated_image()
        lanes.append(random_hcal_lanes(towers, rng))
    route_a, lut_a = random_tables(rng)
    route_b, lut_b = random_tables(rng, empty=0.4, density=0.8)
    banks = [hcal_bank(route_a, lut_a),
             with_masks(hcal_bank(route_b, lut_b, cluster3=1, fraction=20),
                        showers.random_masks(rng))]
    _, results = await run_and_check(dut, HcalPlan(Mode.HCAL, banks, lanes))
    for epoch in (1, 2):
        crossings = sum(1 for e, _, _, _ in results if e == epoch)
        added = sum(o.flags for e, _, result, _ in results if e == epoch
                    for o in result.combined)
        assert crossings >= 40 and added, f"epoch {epoch}: {crossings} crossings, {added} added"


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "directed_combinations",
    "degraded_ecal_lane",
    "parity_error_in_active_bank",
    "lut_access_under_traffic",
    "lut_writes_meet_commit",
    "lut_bank_switch_under_traffic",
    "random_crossings",
]
KNOWN = {}


@pytest.mark.parametrize("testcase", [pytest.param(name, marks=KNOWN[name]) if name in KNOWN
                                      else name for name in TESTS])
def test_hcal(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)
