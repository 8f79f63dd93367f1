# ============================================================================
# test_commit.py : commit, epoch and bank swap at the output lanes
# ============================================================================
import random
from dataclasses import dataclass
from typing import Dict, List, Optional, Sequence

import cocotb
import numpy as np
import pytest

import sim
from model import frames, showers
from model.chip import ChipModel, Commit
from model.config import BankConfig, SetupConfig
from model.frames import Mode, OutLane
from model.lanepath import latency_register
from tb.env import BCR_EFFECT, Delay, model_inputs
from test_registers import (ACTIVE_BANK, ARM, ARMED, DISARM, EPOCH_SHIFT, IRQ_COMMIT,
                            MAIN_TO_HEADER, NUM_LANES, ORBIT_MIN, ORBIT_RESET, OUT_EPOCH_SHIFT,
                            OUT_TYPES, PHASES, SHADOW_FREE, Access, Bench, started, status_word)

EPOCH_MASK   = 0xF
FRAME_WORDS  = frames.FRAME_WORDS
OUT_LANES    = list(OutLane)
HEADER_LANES = (OutLane.MAXIMA, OutLane.HALO_DOWN, OutLane.HALO_LEFT)


# ----------------------------------------------------------------------------
# Settings seen in the output headers
# ----------------------------------------------------------------------------
@dataclass(frozen=True)
class Settings:
    """Chip mode and output lane IDs of one bank."""

    mode: int = Mode.ECAL
    lane_ids: tuple = (0, 0, 0, 0)

    def lane_id_word(self) -> int:
        return sum(lane_id << (8 * lane) for lane, lane_id in enumerate(self.lane_ids))


def random_settings(rng: random.Random, modes=(Mode.ECAL,), avoid=()) -> Settings:
    while True:
        settings = Settings(rng.choice(modes), tuple(rng.randrange(32) for _ in range(4)))
        if all(settings.lane_ids != other.lane_ids for other in avoid):
            return settings


async def write_settings(bench: Bench, settings: Settings):
    regs = bench.regs
    await bench.put(bench.map.shadow(regs.BK_MODE), int(settings.mode), what="commit setup")
    await bench.put(bench.map.shadow(regs.BK_OUT_LANE_ID), settings.lane_id_word(),
                    what="commit setup")


class History:
    """Epoch and settings that every crossing must be computed under."""

    def __init__(self):
        self.changes = [(None, 0, Settings())]

    def add(self, crossing: int, settings: Settings) -> int:
        epoch = (self.changes[-1][1] + 1) & EPOCH_MASK
        self.changes.append((crossing, epoch, settings))
        return epoch

    @property
    def epoch(self) -> int:
        return self.changes[-1][1]

    def at(self, crossing: int) -> tuple:
        chosen = self.changes[0]
        for change in self.changes[1:]:
            if crossing >= change[0]:
                chosen = change
        return chosen[1], chosen[2]


# ----------------------------------------------------------------------------
# Frame checks
# ----------------------------------------------------------------------------
def first_checked(bench: Bench) -> int:
    """First crossing whose frames all leave after the outputs settled from the first BCR.

    The settling counts from ``sync_cycle``, where a pulse would have started crossing 0,
    the first crossing after the BCR's window.
    """
    env = bench.env
    settle = env.sync_cycle + BCR_EFFECT + env.delay.phase + MAIN_TO_HEADER + PHASES
    crossing = env.timeline.locate(env.sync_cycle + BCR_EFFECT)[0] - env.delay.align
    while env.header_cycle(OutLane.HALO_LEFT, crossing) < settle:
        crossing += 1
    return crossing


def check_frames(bench: Bench, history: History, first: int, last: int,
                 lanes: Sequence[int] = OUT_LANES, idle_payload: bool = True,
                 skip: Sequence[tuple] = ()):
    """Every output frame of crossings ``first`` to ``last`` against the commit history.

    Each frame must leave at its cycle with the crossing's BX ID, the epoch of
    the crossing, and the lane ID and type of that epoch's bank. Headers in a
    ``skip`` range of cycles are not checked.
    """
    env = bench.env
    for lane in lanes:
        received = {item.cycle: item for item in env.monitors[lane].frames}
        problems = []
        for crossing in range(first, last + 1):
            epoch, settings = history.at(crossing)
            cycle = env.header_cycle(lane, crossing)
            if any(begin <= cycle < end for begin, end in skip):
                continue
            item = received.get(cycle)
            bx = env.timeline.bx(crossing)
            if item is None:
                problems.append(f"no frame for BX {bx} in cycle {cycle}")
                continue
            frame = item.frame
            want = (bx, epoch, settings.lane_ids[lane], int(OUT_TYPES[settings.mode][lane]), 0)
            seen = (frame.bx, frame.epoch, frame.lane_id, frame.ftype, frame.degraded)
            if seen != want or not item.crc_ok:
                problems.append(f"cycle {cycle}: BX, epoch, lane ID, type, degraded {seen}, "
                                f"expected {want}" + ("" if item.crc_ok else ", bad CRC"))
            elif idle_payload and any(frame.payload):
                problems.append(f"cycle {cycle}: BX {bx} payload {frame.payload} not zero")
        if problems:
            bench.note(f"{OutLane(lane).name} lane, crossings {first} to {last}: "
                       f"{len(problems)} bad frames: " + "; ".join(problems[:4]))


def epoch_edges(bench: Bench, lane: int, first: int, last: int) -> List[tuple]:
    """(BX ID, epoch) of the frames where the epoch changes, for failure reports."""
    env = bench.env
    received = {item.cycle: item.frame for item in env.monitors[lane].frames}
    edges, previous = [], None
    for crossing in range(first, last + 1):
        frame = received.get(env.header_cycle(lane, crossing))
        if frame is not None and frame.epoch != previous:
            edges.append((frame.bx, frame.epoch))
            previous = frame.epoch
    return edges


# ----------------------------------------------------------------------------
# Commit under observation
# ----------------------------------------------------------------------------
async def watched_commit(bench: Bench, history: History, settings: Settings,
                         crossing: Optional[int] = None, lead: int = 80) -> int:
    """Arm a commit, then alternate STATUS reads and shadow writes until the bank is free.

    Checks STATUS against the fire cycle and the first maxima frame of the
    new epoch, and that shadow writes are refused until that frame has left.
    """
    env, regs = bench.env, bench.regs
    await write_settings(bench, settings)
    await bench.expect(regs.REG_IRQ_STATUS, 0, mask=IRQ_COMMIT, what="before the commit")
    if crossing is None:
        crossing = bench.crossing_ahead(lead)
    old = history.epoch
    commit_bx = await bench.arm(crossing)
    new = history.add(crossing, settings)
    fire = bench.fire_cycle(crossing)
    header = bench.maxima_header(crossing)

    reads: List[Access] = []
    writes: List[Access] = []
    fraction = bench.map.shadow(regs.BK_FRACTION)
    while env.cycle < header + FRAME_WORDS + 2 * PHASES:
        reads.append(await bench.status())
        writes.append(await bench.write(fraction, 1 + len(writes) % 63))

    # STATUS before the fire, with the bank in use and once free
    phases = {"armed": 0, "in use": 0, "free": 0}
    for access in reads:
        status = access.data
        fields = (status & ARMED, status >> EPOCH_SHIFT & EPOCH_MASK, status & ACTIVE_BANK)
        if access.first <= fire:
            phases["armed"] += 1
            want = (ARMED, old, (old & 1) * ACTIVE_BANK)
        else:
            want = (0, new, (new & 1) * ACTIVE_BANK)
        free = status & SHADOW_FREE
        out_epoch = status >> OUT_EPOCH_SHIFT & EPOCH_MASK
        if fire < access.first < header:
            phases["in use"] += 1
            fields += (free, out_epoch)
            want += (0, old)
        elif access.first >= header + FRAME_WORDS:
            phases["free"] += 1
            fields += (free, out_epoch)
            want += (SHADOW_FREE, new)
        if fields != want:
            bench.note(f"commit at BX {commit_bx} (fire cycle {fire}, first maxima header "
                       f"{header}): STATUS 0x{status:08x} read in cycle {access.first}, fields "
                       f"{fields} expected {want}")
    for name, count in phases.items():
        bench.check(count > 0, f"commit at BX {commit_bx}: no STATUS read while {name}")

    # shadow writes refused while armed or in use, taken once free
    accepted = None
    for access in writes:
        if access.last < header and not access.error:
            bench.note(f"commit at BX {commit_bx}: shadow write completing in cycle "
                       f"{access.last} accepted, the first maxima frame of the new epoch "
                       f"leaves in cycle {header}")
        if access.last >= header + FRAME_WORDS and access.error:
            bench.note(f"commit at BX {commit_bx}: shadow write completing in cycle "
                       f"{access.last} refused, the first maxima frame of the new epoch left "
                       f"in cycle {header}")
        if not access.error:
            accepted = access
    bench.check(accepted is not None and accepted.last >= header + FRAME_WORDS,
                f"commit at BX {commit_bx}: no shadow write accepted after the bank was free")
    if accepted is not None:
        await bench.expect(fraction, accepted.wdata, what="last accepted write")
    await bench.expect(regs.REG_IRQ_STATUS, IRQ_COMMIT, mask=IRQ_COMMIT, what="after the commit")
    await bench.put(regs.REG_IRQ_STATUS, IRQ_COMMIT)
    return crossing


async def quiet_commit(bench: Bench, history: History, settings: Settings,
                       crossing: Optional[int] = None, lead: int = 40) -> int:
    """Commit without watching, then wait for the shadow bank."""
    await write_settings(bench, settings)
    if crossing is None:
        crossing = bench.crossing_ahead(lead)
    await bench.arm(crossing)
    history.add(crossing, settings)
    await bench.env.until(bench.fire_cycle(crossing) + 1)
    await bench.wait_status(SHADOW_FREE | ARMED, SHADOW_FREE, bench.free_wait(),
                            "shadow bank free after a commit")
    return crossing


async def commit_bench(dut, delay: Delay, orbit: int = ORBIT_RESET, offset: int = 0) -> Bench:
    bench = await started(dut)
    await bench.setup_timing(delay, orbit, offset)
    await bench.sync()
    await bench.env.cycles(BCR_EFFECT + 1)
    return bench


async def settle_and_check(bench: Bench, history: History, first: int, last: int,
                           **options):
    env = bench.env
    await env.until(env.header_cycle(OutLane.MAXIMA, last) + FRAME_WORDS + 2)
    check_frames(bench, history, first, last, **options)
    for cycle, text in env.monitor_errors():
        bench.note(f"monitor, cycle {cycle}: {text}")


# ----------------------------------------------------------------------------
# Commit at COMMIT_BX
# ----------------------------------------------------------------------------
async def single_commit(dut, delay: Delay, orbit: int = ORBIT_RESET, offset: int = 0,
                        commit_bx: Optional[int] = None):
    bench = await commit_bench(dut, delay, orbit, offset)
    env = bench.env
    history = History()
    await bench.expect(bench.regs.REG_STATUS, status_word(), what="before the commit")

    crossing = None
    if commit_bx is not None:
        crossing = env.timeline.locate(env.cycle)[0]
        while env.timeline.bx(crossing) != commit_bx or \
                bench.fire_cycle(crossing) < env.cycle + 60:
            crossing += 1
    settings = random_settings(bench.rng, avoid=(Settings(),))
    crossing = await watched_commit(bench, history, settings, crossing)
    await bench.expect(bench.regs.REG_STATUS, status_word(epoch=1, out_epoch=1),
                       what="after the commit")

    first = max(first_checked(bench), crossing - 12)
    await settle_and_check(bench, history, first, crossing + 12)
    if bench.problems:
        for lane in HEADER_LANES:
            bench.note(f"{lane.name} lane epoch changes (BX, epoch): "
                       f"{epoch_edges(bench, lane, first, crossing + 12)}, COMMIT_BX "
                       f"{env.timeline.bx(crossing)}")
    bench.finish()


@cocotb.test()
async def commit_at_bx(dut):
    """The crossing with BX ID COMMIT_BX is the first of the new epoch on every lane."""
    await single_commit(dut, Delay(1, 2, 4, 0), offset=1200)


@cocotb.test()
async def commit_at_bx_release_phase(dut):
    """The same with a release phase and wider read-point delays."""
    await single_commit(dut, Delay(2, 4, 7, 6), offset=3000)


@cocotb.test()
async def commit_ring_across_wrap(dut):
    """COMMIT_BX 0 with ALIGN - H_LEFT of 19 and the orbit wrap between the read points."""
    await single_commit(dut, Delay(1, 5, 20, 7), offset=ORBIT_RESET - 24, commit_bx=0)


@cocotb.test()
async def commit_ring_full_depth(dut):
    """COMMIT_BX 0 with ALIGN - H_LEFT of 31."""
    await single_commit(dut, Delay(0, 12, 31, 3), offset=ORBIT_RESET - 20, commit_bx=0)


@cocotb.test()
async def commit_down_next_to_align(dut):
    """H_DOWN = ALIGN - 1."""
    await single_commit(dut, Delay(3, 7, 8, 5), offset=40)


@cocotb.test()
async def commit_on_orbit_wrap(dut):
    """Commits at the last BX of a short orbit, at BX 0, and at a BCR on the wrap."""
    orbit = 100
    bench = await commit_bench(dut, Delay(2, 3, 6, 2), orbit=orbit, offset=0)
    env = bench.env
    history = History()

    def crossing_with(bx: int) -> int:
        crossing = env.timeline.locate(env.cycle)[0]
        while env.timeline.bx(crossing) != bx or bench.fire_cycle(crossing) < env.cycle + 60:
            crossing += 1
        return crossing

    first = first_checked(bench)
    used = [Settings()]
    for bx in (orbit - 1, 0):
        settings = random_settings(bench.rng, (Mode.ECAL, Mode.HCAL), avoid=used)
        used.append(settings)
        await watched_commit(bench, history, settings, crossing_with(bx))

    # a BCR acting at phase 0 of BX ID 0 keeps the orbit and is no error
    crossing = crossing_with(0)
    settings = random_settings(bench.rng, (Mode.ECAL, Mode.HCAL), avoid=used)
    await write_settings(bench, settings)
    await bench.arm(crossing)
    history.add(crossing, settings)
    await bench.bcr(env.timeline.start(crossing) - BCR_EFFECT)
    await env.until(bench.fire_cycle(crossing) + PHASES)
    await bench.wait_status(SHADOW_FREE | ARMED, SHADOW_FREE, bench.free_wait(),
                            "after the commit at the BCR")
    await bench.expect(bench.regs.REG_BCR_ERRORS, 0, what="BCR on the orbit wrap")
    await bench.expect(bench.regs.REG_STATUS, status_word(epoch=3, out_epoch=3),
                       what="third commit")

    bench.check(env.last_move != env.last_bcr,
                "the testbench took the BCR on the orbit wrap as a move of the timeline")
    await settle_and_check(bench, history, first, crossing + 12)
    bench.finish()


# ----------------------------------------------------------------------------
# Disarm and requests that meet
# ----------------------------------------------------------------------------
@cocotb.test()
async def disarm_cancels(dut):
    """DISARM before the comparison cancels the commit, a new ARM fires later."""
    bench = await commit_bench(dut, Delay(1, 2, 4, 0), orbit=ORBIT_MIN)
    env, regs = bench.env, bench.regs
    history = History()
    first = first_checked(bench)

    crossing = bench.crossing_ahead(80)
    await write_settings(bench, random_settings(bench.rng, avoid=(Settings(),)))
    await bench.arm(crossing)
    await bench.expect(regs.REG_STATUS, status_word(armed=1), mask=ARMED | 0xF0, what="armed")
    await bench.put(regs.REG_CONTROL, DISARM)
    await env.until(bench.maxima_header(crossing) + 3 * PHASES)
    await bench.expect(regs.REG_STATUS, status_word(), what="disarmed, past COMMIT_BX")
    await bench.expect(regs.REG_IRQ_STATUS, 0, what="disarmed")

    settings = random_settings(bench.rng, avoid=(Settings(),))
    later = await watched_commit(bench, history, settings)
    await settle_and_check(bench, history, first, later + 8)
    bench.finish()


@cocotb.test()
async def requests_meet_at_commit(dut):
    """ARM, DISARM, IRQ_STATUS clear and an active-view read in the comparison cycle."""
    orbit = ORBIT_MIN
    bench = await commit_bench(dut, Delay(2, 3, 5, 1), orbit=orbit)
    env, regs = bench.env, bench.regs
    history = History()
    first = first_checked(bench)
    control, irq_status = regs.REG_CONTROL, regs.REG_IRQ_STATUS
    active_ids = bench.map.active(regs.BK_OUT_LANE_ID)
    used = [Settings()]

    def fresh() -> Settings:
        settings = random_settings(bench.rng, avoid=used)
        used.append(settings)
        return settings

    # ARM completing in the comparison cycle fires one orbit later
    crossing = bench.crossing_ahead(60)
    settings = fresh()
    await write_settings(bench, settings)
    await bench.put(regs.REG_COMMIT_BX, env.timeline.bx(crossing))
    fire = bench.fire_cycle(crossing)
    await bench.put(control, ARM, setup=fire - 2, what="ARM in the comparison cycle")
    await env.until(fire + 2 * PHASES)
    await bench.expect(regs.REG_STATUS, status_word(armed=1), mask=ARMED | 0xF0,
                       what="not fired by the late ARM")
    history.add(crossing + orbit, settings)
    await env.until(bench.fire_cycle(crossing + orbit) + 1)
    await bench.wait_status(SHADOW_FREE | ARMED, SHADOW_FREE, bench.free_wait(), "ARM case")

    # DISARM completing in the comparison cycle has no effect
    crossing = bench.crossing_ahead(60)
    settings = fresh()
    await write_settings(bench, settings)
    await bench.arm(crossing)
    history.add(crossing, settings)
    await bench.put(irq_status, IRQ_COMMIT)
    fire = bench.fire_cycle(crossing)
    await bench.put(control, DISARM, setup=fire - 2, what="DISARM in the comparison cycle")
    await bench.wait_status(SHADOW_FREE | ARMED, SHADOW_FREE, bench.free_wait(), "DISARM case")
    await bench.expect(regs.REG_STATUS, status_word(epoch=2, out_epoch=2), what="DISARM case")

    # IRQ_STATUS clear in the comparison cycle leaves COMMIT set
    crossing = bench.crossing_ahead(60)
    settings = fresh()
    await write_settings(bench, settings)
    await bench.put(irq_status, IRQ_COMMIT)
    await bench.expect(irq_status, 0, mask=IRQ_COMMIT, what="cleared before the commit")
    await bench.arm(crossing)
    history.add(crossing, settings)
    fire = bench.fire_cycle(crossing)
    await bench.put(irq_status, IRQ_COMMIT, setup=fire - 2, what="clear in the comparison cycle")
    await bench.expect(irq_status, IRQ_COMMIT, mask=IRQ_COMMIT, what="event in the clear cycle")
    await bench.wait_status(SHADOW_FREE | ARMED, SHADOW_FREE, bench.free_wait(), "IRQ case")

    # active view read in the comparison cycle, then one cycle later
    for delay in (0, 1):
        crossing = bench.crossing_ahead(60)
        old = history.at(crossing)[1]
        settings = fresh()
        await write_settings(bench, settings)
        await bench.arm(crossing)
        history.add(crossing, settings)
        fire = bench.fire_cycle(crossing)
        want = old if delay == 0 else settings
        await bench.expect(active_ids, want.lane_id_word(), setup=fire - 1 + delay,
                           what=f"first access cycle {delay} after the comparison cycle")
        await bench.wait_status(SHADOW_FREE | ARMED, SHADOW_FREE, bench.free_wait(),
                                "active view case")

    await settle_and_check(bench, history, first, crossing + 8)
    bench.finish()


# ----------------------------------------------------------------------------
# Many commits, epoch wrap
# ----------------------------------------------------------------------------
@cocotb.test()
async def many_commits(dut):
    """Twenty commits at random BX IDs and modes, the epoch wrapping past 15."""
    orbit = ORBIT_MIN
    bench = await commit_bench(dut, Delay(1, 3, 6, 8), orbit=orbit, offset=21)
    regs = bench.regs
    history = History()
    first = first_checked(bench)
    previous = Settings()
    for _ in range(20):
        settings = random_settings(bench.rng, tuple(Mode), avoid=(previous,))
        lead = bench.rng.randrange(30, PHASES * orbit)
        crossing = await quiet_commit(bench, history, settings, lead=lead)
        previous = settings
    epoch = history.epoch
    bench.check(epoch == 20 & EPOCH_MASK, f"history epoch {epoch}")
    await bench.expect(regs.REG_STATUS, status_word(epoch=epoch, out_epoch=epoch),
                       what="after twenty commits")
    await settle_and_check(bench, history, first, crossing + 8)
    bench.finish()


# ----------------------------------------------------------------------------
# Mode change under traffic
# ----------------------------------------------------------------------------
class Pins:
    """Inputs of epc_top per cycle, for the reference model."""

    def __init__(self, dut):
        self.dut = dut
        self.cycles = {}

    def sample(self, cycle: int):
        dut = self.dut
        self.cycles[cycle] = (dut.phy_data.value.to_unsigned(), dut.phy_valid.value.to_unsigned(),
                              int(dut.bcr.value))


def bank_register_words(bench: Bench, bank: BankConfig) -> Dict[int, int]:
    """Banked register values that set up ``bank``."""
    regs = bench.regs
    words = {
        regs.BK_MODE: (bank.chip_mode | bank.cluster3 << 2 | bank.erase << 3
                       | bank.polarity << 4),
        regs.BK_FRACTION: bank.fraction,
        regs.BK_LANE_ENABLE: bank.lane_enable,
        regs.BK_OUT_LANE_ID: sum(lane_id << (8 * lane)
                                 for lane, lane_id in enumerate(bank.out_lane_id)),
    }
    for lane in range(NUM_LANES):
        words[regs.BK_REMAP0 + 4 * lane] = bank.remap[lane]
    for row in range(32):
        words[regs.BK_ADJ0 + 4 * row] = sum(
            int(bank.join_right[row][column]) << column
            | int(bank.join_up[row][column]) << (16 + column) for column in range(16))
    for word in range(16):
        words[regs.BK_PID_LUT0 + 4 * word] = sum(
            (bank.pid_lut[16 * word + entry] & 3) << (2 * entry) for entry in range(16))
    return words


def traffic_banks(rng: np.random.Generator) -> List[BankConfig]:
    """2x2 ECAL, then 3x3 ECAL with new masks, LUT and lane IDs, then HCAL."""
    ecal_lanes = sum(1 << lane for lane in frames.used_lanes(Mode.ECAL))
    first = BankConfig(chip_mode=Mode.ECAL, lane_enable=ecal_lanes, out_lane_id=[1, 2, 3, 4],
                       pid_lut=[int(value) for value in rng.integers(0, 4, 256)])
    join_right, join_up = showers.random_masks(rng, keep=0.85)
    second = BankConfig(chip_mode=Mode.ECAL, cluster3=1, fraction=16, erase=1, polarity=1,
                        lane_enable=ecal_lanes, out_lane_id=[9, 10, 11, 12],
                        join_right=join_right.tolist(), join_up=join_up.tolist(),
                        pid_lut=[int(value) for value in rng.integers(0, 4, 256)])
    third = BankConfig(chip_mode=Mode.HCAL, lane_enable=(1 << 18) - 1,
                       out_lane_id=[17, 18, 19, 20])
    return [first, second, third]


@cocotb.test()
async def mode_change_under_traffic(dut):
    """Every frame of a run with three commits under traffic matches the model."""
    delay = Delay(2, 3, 5, 4)
    orbit, offset = ORBIT_RESET, 200
    bench = await started(dut)
    env, regs = bench.env, bench.regs
    pins = Pins(dut)
    env.add_sampler(pins.sample)
    origin = env.reset_release
    rng = np.random.default_rng(bench.seed)

    # lanes and payloads
    lanes = frames.used_lanes(Mode.ECAL)
    latencies = [int(rng.integers(0, 10)) for _ in range(NUM_LANES)]
    images = []
    for _ in range(17):
        towers = showers.shower_image(rng)
        preshower, bipad = showers.preshower_bits(rng, towers)
        images.append(showers.crossing_payloads(towers, preshower, bipad))

    def source(lane: int, crossing: int, bx: int):
        return frames.Frame(bx=bx, lane_id=lane, ftype=frames.input_type(Mode.ECAL, lane),
                            payload=images[crossing % len(images)][lane])

    for lane in range(NUM_LANES):
        env.serializer.setup(lane, lane_id=lane, latency=latencies[lane], active=lane in lanes)
        await bench.put(bench.map.lane(lane, regs.LANE_LATENCY), latency_register(latencies[lane]))
    env.serializer.set_source(source)
    await bench.setup_timing(delay, orbit, offset)

    banks = traffic_banks(rng)
    history = History()
    commits = []
    for offset_word, value in bank_register_words(bench, banks[0]).items():
        await bench.put(bench.map.shadow(offset_word), value, what="bank fill")
    await bench.bcr()
    env.serializer.start(env.timeline.locate(env.cycle)[0] + 1)

    # three commits, the last two under traffic
    for index, bank in enumerate(banks):
        if index:
            await env.cycles(6 * PHASES)
            for offset_word, value in bank_register_words(bench, bank).items():
                await bench.put(bench.map.shadow(offset_word), value, what="bank fill")
        crossing = bench.crossing_ahead(40)
        commit_bx = await bench.arm(crossing)
        arm_cycle = bench.apb.accesses[-1].last
        commits.append(Commit(arm_cycle=arm_cycle - origin, commit_bx=commit_bx))
        history.add(crossing, Settings(bank.chip_mode, tuple(bank.out_lane_id)))
        await env.until(bench.fire_cycle(crossing) + 1)
        await bench.wait_status(SHADOW_FREE | ARMED, SHADOW_FREE, bench.free_wait(),
                                f"commit {index + 1}")
    last = crossing + 12
    await env.until(env.header_cycle(OutLane.MAXIMA, last) + FRAME_WORDS + 2)

    # reference model from the pins
    setup = SetupConfig(orbit_len=orbit, bcr_offset=offset, h_left=delay.h_left,
                        h_down=delay.h_down, align=delay.align, release_phase=delay.phase,
                        lane_latency=list(latencies))
    model = ChipModel(setup, {epoch + 1: bank for epoch, bank in enumerate(banks)}, commits)
    words, valid, bcr = model_inputs(pins.cycles, origin, env.cycle, idle=(0, 0, 0))
    result = model.run(words, valid, bcr)

    first = history.changes[1][0]
    for lane in OUT_LANES:
        received = {item.cycle: item for item in env.monitors[lane].frames}
        problems = []
        for crossing_index in range(first, last + 1):
            cycle = env.header_cycle(lane, crossing_index)
            want = result.frame_at(lane, cycle - origin)
            got = received.get(cycle)
            if want is None:
                problems.append(f"model has no frame at cycle {cycle}")
            elif got is None:
                problems.append(f"no frame at cycle {cycle} (BX {want.bx})")
            elif got.words != want.words:
                seen = got.frame
                header = frames.Header.unpack(want.words[0])
                fields = (seen.bx, seen.epoch, seen.lane_id, seen.ftype, seen.degraded)
                expected = (header.bx, header.epoch, header.lane_id, header.ftype, header.degraded)
                problems.append(
                    f"cycle {cycle} BX {want.bx}: header (BX, epoch, lane ID, type, degraded) "
                    f"{fields}, model {expected}"
                    + (", payload differs" if got.words[1:9] != want.words[1:9] else ""))
        if problems:
            bench.note(f"{OutLane(lane).name} lane: {len(problems)} of {last - first + 1} "
                       f"frames differ from the model: " + "; ".join(problems[:4]))

    # one bank per crossing, whatever the model says
    for crossing_index in range(first, last + 1):
        epoch, settings = history.at(crossing_index)
        seen = []
        for lane in OUT_LANES:
            for item in env.monitors[lane].frames:
                if item.cycle == env.header_cycle(lane, crossing_index):
                    seen.append((item.frame.epoch, item.frame.lane_id))
        want = [(epoch, settings.lane_ids[lane]) for lane in OUT_LANES]
        if seen != want:
            bench.note(f"BX {env.timeline.bx(crossing_index)}: (epoch, lane ID) per output "
                       f"lane {seen}, expected {want}")
    bench.check(result.commit_cycles and len(result.commit_cycles) == 3,
                f"the model fired {len(result.commit_cycles)} commits, expected 3")
    bench.finish()


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "commit_at_bx",
    "commit_at_bx_release_phase",
    "commit_ring_across_wrap",
    "commit_ring_full_depth",
    "commit_down_next_to_align",
    "commit_on_orbit_wrap",
    "disarm_cancels",
    "requests_meet_at_commit",
    "many_commits",
    "mode_change_under_traffic",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_commit(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)
