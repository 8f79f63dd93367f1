# ============================================================================
# chain_bench.py : chain of four ECAL chips, HCAL chip and selector
# ============================================================================
from __future__ import annotations

import heapq
import logging
import struct
from dataclasses import dataclass, field, replace
from typing import Dict, List, Optional

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import Event, ReadOnly, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

from model import frames, showers
from model.chip import ChipModel, Commit
from model.config import BankConfig, SetupConfig
from model.frames import Frame, FrameType, Mode, OutLane
from model.lanepath import BCR_DISTURB, SetupWrite, latency_register
from tb import regs as register_map
from tb.env import BCR_EFFECT, Delay, Timeline
from tb.serializer import Serializer

# ----------------------------------------------------------------------------
# Chips and links of epc_chain
# ----------------------------------------------------------------------------
CHIPS      = ("a", "b", "c", "d", "hcal", "sel")
ECAL_CHIPS = ("a", "b", "c", "d")
APB_CHIP   = {name: index for index, name in enumerate(CHIPS)}
MODE       = {"a": Mode.ECAL, "b": Mode.ECAL, "c": Mode.ECAL, "d": Mode.ECAL,
              "hcal": Mode.HCAL, "sel": Mode.SELECTOR}

# global (column, row) of tower (0, 0) of each ECAL chip
ORIGIN     = {"a": (0, 0), "b": (16, 0), "c": (0, 32), "d": (16, 32)}
RIGHT_OF   = {"a": "b", "c": "d"}
ABOVE      = {"a": "c", "b": "d"}
GLOBAL_COLUMNS = 33
GLOBAL_ROWS    = 65

# selector source lane of each chip's maxima
SOURCE_LANE = {"a": 0, "b": 1, "c": 2, "d": 3, "hcal": 4}


@dataclass(frozen=True)
class Link:
    sender: str
    out_lane: int
    receiver: str
    lane: int
    delay: int


# default delays, in the order of the bytes of link_delay in epc_chain.sv
LINK_DELAY_MAX = 127
LINKS = (
    Link("c", OutLane.HALO_DOWN, "a", 16, 3),
    Link("d", OutLane.HALO_DOWN, "b", 16, 4),
    Link("b", OutLane.HALO_LEFT, "a", 17, 2),
    Link("d", OutLane.HALO_LEFT, "c", 17, 5),
    Link("a", OutLane.CANDIDATES, "hcal", 18, 6),
    Link("b", OutLane.CANDIDATES, "hcal", 19, 7),
    Link("c", OutLane.CANDIDATES, "hcal", 20, 4),
    Link("d", OutLane.CANDIDATES, "hcal", 21, 5),
    Link("a", OutLane.MAXIMA, "sel", 0, 3),
    Link("b", OutLane.MAXIMA, "sel", 1, 2),
    Link("c", OutLane.MAXIMA, "sel", 2, 5),
    Link("d", OutLane.MAXIMA, "sel", 3, 4),
    Link("hcal", OutLane.MAXIMA, "sel", 4, 6),
)

# Edge halo lanes driven from Python come from a neighbour outside the chain,
# with the chain's own ECAL settings and this link delay.
EDGE_LINK_DELAY = 3
EDGE_LANES = {"b": (17,), "c": (16,), "d": (16, 17)}

# ----------------------------------------------------------------------------
# Timing of the interface specification
# ----------------------------------------------------------------------------
CLOCK_PERIOD_PS = 2500
PHASES          = frames.PHASES
RESET_SYNC      = 2
HALO_TO_HEADER  = 14
MAIN_TO_HEADER  = 32
CRC_TO_CHECK    = 5
CRC_POSITION    = frames.FRAME_WORDS - 1
CHECK_OFFSET    = {"main": 0, "left": 1, "down": 8}
ORBIT_LEN       = 3564
BCR_OFFSET      = 3550
FIRST_WINDOW    = BCR_DISTURB
FIRST_OFFSET    = (BCR_OFFSET - FIRST_WINDOW) % ORBIT_LEN
CYCLE_LIMIT     = 1_000_000

DELAYS = {
    "a":    Delay(h_left=2, h_down=5, align=9, phase=4),
    "b":    Delay(h_left=2, h_down=5, align=9, phase=4),
    "c":    Delay(h_left=2, h_down=5, align=9, phase=4),
    "d":    Delay(h_left=2, h_down=5, align=9, phase=4),
    "hcal": Delay(h_left=2, h_down=2, align=14, phase=9),
    "sel":  Delay(h_left=1, h_down=1, align=20, phase=3),
}

# OUT_LANE_ID: maxima, halo down, halo left, candidates
OUT_LANE_IDS = {
    "a":    (0, 16, 17, 18),
    "b":    (1, 16, 17, 19),
    "c":    (2, 16, 17, 20),
    "d":    (3, 16, 17, 21),
    "hcal": (4, 16, 17, 0),
    "sel":  (30, 0, 0, 31),
}


def out_latency(chip: str, out_lane: int, delays=None) -> int:
    """Cycles from the start of a crossing to the header of its frame on an output lane."""
    delay = (delays or DELAYS)[chip]
    if out_lane == OutLane.HALO_LEFT:
        return PHASES * delay.h_left + delay.phase + HALO_TO_HEADER
    if out_lane == OutLane.HALO_DOWN:
        return PHASES * delay.h_down + delay.phase + HALO_TO_HEADER
    return PHASES * delay.align + delay.phase + MAIN_TO_HEADER


def edge_latency(lane: int, delays=None) -> int:
    out_lane = OutLane.HALO_DOWN if lane == 16 else OutLane.HALO_LEFT
    return out_latency("a", out_lane, delays) + EDGE_LINK_DELAY


def python_latency(chip: str, lane: int) -> int:
    """Serializer latency of a tower, preshower or HCAL tower lane."""
    return (3 * lane + 7 * APB_CHIP[chip]) % PHASES


def points_of(mode: int, lane: int) -> List[str]:
    """Read points whose checks a logical lane decides."""
    points = ["main"]
    if mode != Mode.SELECTOR:
        if lane == 0:
            points.append("left")
        if lane < 16 or lane == 17:
            points.append("down")
    return points


# ----------------------------------------------------------------------------
# Stimulus of one crossing
# ----------------------------------------------------------------------------
@dataclass
class Scene:
    """Towers and preshower bits of one crossing over the whole chain.

    ``ecal[row, column]`` covers global rows 0 to 64 and columns 0 to 32, where
    row 64 and column 32 belong to the neighbours outside the chain.
    ``preshower`` and ``bipad`` are indexed ``[row, column + 1]`` over global
    columns -1 to 33. ``hcal`` is the 33 x 17 image of the HCAL chip.
    """

    ecal: np.ndarray
    hcal: np.ndarray
    preshower: np.ndarray
    bipad: np.ndarray

    @classmethod
    def empty(cls) -> "Scene":
        return cls(np.zeros((GLOBAL_ROWS, GLOBAL_COLUMNS), dtype=np.int64),
                   np.zeros((33, 17), dtype=np.int64),
                   np.zeros((GLOBAL_ROWS, GLOBAL_COLUMNS + 2), dtype=np.int64),
                   np.zeros((GLOBAL_ROWS, GLOBAL_COLUMNS + 2), dtype=np.int64))

    def chip_towers(self, chip: str) -> np.ndarray:
        column, row = ORIGIN[chip]
        return self.ecal[row:row + 33, column:column + 17]

    def payloads(self, chip: str) -> List[List[int]]:
        if chip in ECAL_CHIPS:
            column, row = ORIGIN[chip]
            preshower = self.preshower[row:row + 33, column:column + 19]
            bipad = self.bipad[row:row + 33, column:column + 19]
            return showers.crossing_payloads(self.chip_towers(chip), preshower, bipad)
        if chip == "hcal":
            return showers.crossing_payloads(self.hcal)
        return [[0] * frames.PAYLOAD_WORDS for _ in range(frames.NUM_LANES)]


# ----------------------------------------------------------------------------
# Run plan
# ----------------------------------------------------------------------------
@dataclass
class Plan:
    """Settings and stimulus of one chain run.

    ``scenes[k]`` is sent as crossing ``first + k`` after the BCR, where the
    commit of every chip lands, and earlier crossings carry zero towers.
    """

    scenes: List[Scene]
    banks: Dict[str, BankConfig]
    drive_edges: bool = True
    faults: Dict[tuple, list] = field(default_factory=dict)   # (chip, lane, scene) -> faults
    first: int = 10
    delays: Dict[str, Delay] = field(default_factory=lambda: dict(DELAYS))
    links: tuple = LINKS
    spares: Dict[str, int] = field(default_factory=dict)      # chip -> standby spare lane

    @property
    def crossings(self) -> int:
        return self.first + len(self.scenes)


def used_lanes(mode: int) -> List[int]:
    return frames.used_lanes(mode)


def linked_lanes(chip: str, links=None) -> Dict[int, Link]:
    return {link.lane: link for link in (links or LINKS) if link.receiver == chip}


def default_bank(chip: str, **changes) -> BankConfig:
    """Every used lane enabled, except the edge halo lanes when they are not driven."""
    mode = MODE[chip]
    enable = sum(1 << lane for lane in used_lanes(mode))
    if chip == "hcal":
        enable &= ~(1 << 16 | 1 << 17)
    if chip == "sel":
        enable = sum(1 << lane for lane in SOURCE_LANE.values())
    bank = BankConfig(chip_mode=int(mode), lane_enable=enable,
                      out_lane_id=list(OUT_LANE_IDS[chip]))
    if chip == "sel":
        bank.source_kind = 1 << SOURCE_LANE["hcal"]
    return replace(bank, **changes)


def lane_latency(chip: str, lane: int, delays=None, links=None) -> int:
    link = linked_lanes(chip, links).get(lane)
    if link is not None:
        return out_latency(link.sender, link.out_lane, delays) + link.delay
    if lane in EDGE_LANES.get(chip, ()):
        return edge_latency(lane, delays)
    return python_latency(chip, lane)


def check_timing(chip: str, bank: BankConfig, delays=None, links=None) -> List[str]:
    """Every enabled lane arrives in time for the read points that consume it,
    and inside the window of the main release point."""
    delay = (delays or DELAYS)[chip]
    problems = []
    read_delay = {"main": delay.align, "left": delay.h_left, "down": delay.h_down}
    for lane in used_lanes(MODE[chip]):
        if not bank.lane_enable >> lane & 1:
            continue
        latency = lane_latency(chip, lane, delays, links)
        for point in points_of(MODE[chip], lane):
            check = PHASES * read_delay[point] + delay.phase + CHECK_OFFSET[point]
            if latency + CRC_POSITION + CRC_TO_CHECK > check:
                problems.append(f"{chip} lane {lane}: CRC word at {latency + CRC_POSITION}, "
                                f"{point} check at {check}")
        schedule = (latency + 2 - delay.phase) // PHASES
        if not 1 <= delay.align - schedule <= 31:
            problems.append(f"{chip} lane {lane}: window distance {delay.align - schedule}")
    return problems


# ----------------------------------------------------------------------------
# Register helpers
# ----------------------------------------------------------------------------
def register_words(bank: BankConfig) -> Dict[int, int]:
    """Every banked register of a bank by its offset, the HCAL match LUT aside."""
    regs = register_map.load()
    words = {
        regs.BK_MODE: (bank.chip_mode | bank.cluster3 << 2 | bank.erase << 3
                       | bank.polarity << 4 | bank.failover_en << 5),
        regs.BK_FRACTION: bank.fraction,
        regs.BK_LANE_ENABLE: bank.lane_enable,
        regs.BK_SPARE: bank.spare_lane | bank.spare_en << 8,
        regs.BK_OUT_LANE_ID: sum(lane_id << (8 * index)
                                 for index, lane_id in enumerate(bank.out_lane_id)),
        regs.BK_SOURCE_KIND: bank.source_kind,
        regs.BK_PI0_CTRL: (bank.pi0_min_et << regs.BK_PI0_CTRL_MIN_ET_SHIFT
                           | bank.pi0_enable << regs.BK_PI0_CTRL_ENABLE_SHIFT),
        regs.BK_PI0_MASS_LO: bank.pi0_mass_lo,
        regs.BK_PI0_MASS_HI: bank.pi0_mass_hi,
    }
    for slot, (min_et, ptype, count) in enumerate(bank.sel_slots):
        words[regs.BK_SEL_SLOT0 + 4 * slot] = min_et | ptype << 16 | count << 20
    for lane, physical in enumerate(bank.remap):
        words[regs.BK_REMAP0 + 4 * lane] = physical
    for word, slots in enumerate(bank.route):
        words[regs.BK_ROUTE0 + 4 * word] = sum((0x20 | index) << (8 * slot)
                                               for slot, index in enumerate(slots)
                                               if index is not None)
    for row in range(32):
        words[regs.BK_ADJ0 + 4 * row] = sum(
            int(bank.join_right[row][column]) << column
            | int(bank.join_up[row][column]) << (16 + column) for column in range(16))
    for word in range(16):
        words[regs.BK_PID_LUT0 + 4 * word] = sum(
            (bank.pid_lut[16 * word + entry] & 3) << (2 * entry) for entry in range(16))
    return words


def changed_words(old: BankConfig, new: BankConfig) -> Dict[int, int]:
    """Banked registers whose value in ``new`` differs from ``old``."""
    before = register_words(old)
    return {offset: value for offset, value in register_words(new).items()
            if before[offset] != value}


def bank_words(bank: BankConfig) -> Dict[int, int]:
    """Writes that load a bank into a shadow bank still at its reset values."""
    return changed_words(BankConfig(), bank)


class Pins:
    """The PHY ports of one chip as seen by a serializer bank."""

    def __init__(self, dut, chip: str):
        self.phy_data = getattr(dut, f"phy_{chip}_data")
        self.phy_valid = getattr(dut, f"phy_{chip}_valid")


# ----------------------------------------------------------------------------
# Chain environment
# ----------------------------------------------------------------------------
class Chain:
    """Clock, reset, BCR, shared APB bus, serializers and pin records of epc_chain."""

    def __init__(self, dut, plan: Plan, seed: int = 1, cycle_limit: int = CYCLE_LIMIT):
        self.dut = dut
        self.plan = plan
        self.cycle_limit = cycle_limit
        self.regs = register_map.load()
        self.cycle = 0
        self.timeline = Timeline(ORBIT_LEN, BCR_OFFSET)
        self.serializers = {chip: Serializer(Pins(dut, chip), self.timeline, seed + index)
                            for index, chip in enumerate(CHIPS)}
        self.pins = {chip: {} for chip in CHIPS}
        self.controls = {}
        self.arm_cycles = {}
        self.bcr_cycle = None
        self.commit_bx = None
        self.status = {}
        self.models = {}
        self.errors: List[str] = []
        self.delays = plan.delays
        self.links = plan.links
        self.source_hooks = {}
        self.model_commits = {}
        self.model_banks = {}
        self.setup_writes = {chip: [] for chip in CHIPS}
        self.failover_clears = {chip: [] for chip in CHIPS}
        self.final_epoch = 1
        self.apb = None
        self._handles = {}
        self._bcr_request = None
        self._bcr_high = False
        self._waiters = []
        self._payloads = {}

    def report(self, text: str):
        if len(self.errors) < 20:
            self.dut._log.error(text)
        self.errors.append(text)

    # ------------------------------------------------------------------------
    # Clock, reset and per-cycle work
    # ------------------------------------------------------------------------
    async def start(self):
        dut = self.dut
        dut.bcr.value = 0
        dut.apb_chip.value = 0
        assert all(1 <= link.delay <= LINK_DELAY_MAX for link in self.links), \
            f"link delays {[link.delay for link in self.links]} outside 1 to {LINK_DELAY_MAX}"
        dut.link_delay.value = sum(link.delay << (8 * index)
                                   for index, link in enumerate(self.links))
        for chip in CHIPS:
            getattr(dut, f"phy_{chip}_data").value = 0
            getattr(dut, f"phy_{chip}_valid").value = 0
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)
        # The host drops psel one edge after pready, so every access waits for
        # that edge before apb_chip may move the select to another chip.
        self.apb.intra_delay = 1
        for chip in CHIPS:
            self._handles[chip] = tuple(getattr(dut, f"chip_{chip}_{name}") for name in
                                        ("phy_data", "phy_valid", "out_data", "out_valid"))

        # rst_n may start low from random initial state, so it is raised
        # first to give the asynchronous reset a falling edge
        dut.rst_n.value = 1
        await Timer(CLOCK_PERIOD_PS // 2, unit="ps")
        dut.rst_n.value = 0
        await Timer(CLOCK_PERIOD_PS // 2, unit="ps")
        # The clock edge is set at once, because a deposited edge lands only
        # after an extra evaluation of all six chips that changes nothing.
        Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps", impl="gpi", set_action=Immediate).start()
        cocotb.start_soon(self._tick())
        await self.cycles(4)
        dut.rst_n.value = 1
        await self.cycles(1 + RESET_SYNC)

    async def _tick(self):
        dut = self.dut
        pins = self.pins
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            if cycle > self.cycle_limit:
                raise RuntimeError(f"chain still running after {self.cycle_limit} cycles")
            while self._waiters and self._waiters[0][0] <= cycle:
                heapq.heappop(self._waiters)[2].set()

            # drive
            if self._bcr_high:
                dut.bcr.value = 0
                self._bcr_high = False
            if self._bcr_request is not None:
                event, restart = self._bcr_request
                dut.bcr.value = 1
                self._bcr_high = True
                if restart:
                    self.bcr_cycle = cycle
                    self.timeline.restart(cycle)
                self._bcr_request = None
                event.set()
            for serializer in self.serializers.values():
                serializer.drive(cycle)

            # sample
            await ReadOnly()
            self.controls[cycle] = (int(dut.rst_n.value), int(dut.bcr.value))
            for chip, (phy_data, phy_valid, out_data, out_valid) in self._handles.items():
                pins[chip][cycle] = (phy_data.value.to_unsigned(), phy_valid.value.to_unsigned(),
                                     out_data.value.to_unsigned(), out_valid.value.to_unsigned())

    async def cycles(self, count: int = 1):
        await self.until(self.cycle + count)

    async def until(self, cycle: int):
        if cycle <= self.cycle:
            return
        event = Event()
        heapq.heappush(self._waiters, (cycle, id(event), event))
        await event.wait()

    async def bcr(self) -> int:
        event = Event()
        self._bcr_request = (event, True)
        await event.wait()
        return self.bcr_cycle

    async def bcr_at(self, cycle: int) -> int:
        """BCR pulse in ``cycle`` that leaves the testbench timeline as it runs.

        The senders keep their crossings, so the pulse is an error for every
        chip whose BCR_OFFSET does not name the crossing that follows.
        """
        await self.until(cycle - 1)
        event = Event()
        self._bcr_request = (event, False)
        await event.wait()
        assert self.cycle == cycle, f"BCR driven in cycle {self.cycle}, not {cycle}"
        return cycle

    # ------------------------------------------------------------------------
    # APB
    # ------------------------------------------------------------------------
    async def write(self, chip: str, address: int, value: int, error: bool = False):
        self.dut.apb_chip.value = APB_CHIP[chip]
        await self.apb.write(address, value & frames.WORD_MASK, strb=0xF, error_expected=error)

    async def read(self, chip: str, address: int, error: bool = False) -> int:
        self.dut.apb_chip.value = APB_CHIP[chip]
        return await self.apb.read(address, error_expected=error)

    def lane_address(self, lane: int, offset: int) -> int:
        return self.regs.REG_LANE_BASE + self.regs.REG_LANE_STRIDE * lane + offset

    # ------------------------------------------------------------------------
    # Setup
    # ------------------------------------------------------------------------
    def bank(self, chip: str) -> BankConfig:
        return self.plan.banks[chip]

    async def configure(self):
        """Setup registers and the shadow bank of every chip, serializers of the Python lanes."""
        regs = self.regs
        problems = [text for chip in CHIPS
                    for text in check_timing(chip, self.bank(chip), self.delays, self.links)]
        assert not problems, "chain timing does not close: " + "; ".join(problems)

        for chip in CHIPS:
            mode = MODE[chip]
            bank = self.bank(chip)
            spare = self.plan.spares.get(chip)
            await self.write(chip, regs.REG_BCR_OFFSET, FIRST_OFFSET)
            await self.write(chip, regs.REG_DELAY, self.delays[chip].pack())
            for lane in used_lanes(mode) + ([spare] if spare is not None else []):
                latency = self.lane_latency(chip, lane)
                if latency:
                    await self.write(chip, self.lane_address(lane, regs.LANE_LATENCY),
                                     latency_register(latency))

            # Python lanes, a spare sending idle frames as standby
            serializer = self.serializers[chip]
            linked = self.linked_lanes(chip)
            for lane in range(frames.NUM_LANES):
                ftype = frames.input_type(mode, lane)
                active = (ftype is not None and lane not in linked
                          and bank.lane_enable >> lane & 1
                          and (lane < 16 or lane > 17 or self.plan.drive_edges))
                serializer.setup(lane, lane_id=lane, ftype=ftype or FrameType.IDLE,
                                 latency=self.lane_latency(chip, lane),
                                 active=bool(active) or lane == spare)
            serializer.set_source(self._source(chip))

            for offset, value in bank_words(bank).items():
                await self.write(chip, regs.BANK_SHADOW_BASE + offset, value)
            if MODE[chip] == Mode.HCAL:
                for slot, rows in enumerate(bank.hcal_lut):
                    for row, value in enumerate(rows):
                        if value:
                            await self.write(chip, regs.HLUT_SHADOW_BASE
                                             + regs.HLUT_SLOT_STRIDE * slot + 4 * row, value)

        for (chip, lane, scene), faults in self.plan.faults.items():
            self.serializers[chip].inject(lane, self.plan.first + scene, *faults)

    def _source(self, chip: str):
        serializer = self.serializers[chip]

        def source(lane: int, crossing: int, bx: int) -> Optional[Frame]:
            setup = serializer.lanes[lane]
            frame = Frame(bx=bx, lane_id=setup.lane_id, ftype=setup.ftype,
                          payload=self.payload(chip, lane, crossing))
            hook = self.source_hooks.get(chip)
            return frame if hook is None else hook(lane, crossing, frame)

        return source

    def payload(self, chip: str, lane: int, crossing: int) -> List[int]:
        """Payload of a logical lane in a crossing, zero outside the scenes."""
        index = crossing - self.plan.first
        if not 0 <= index < len(self.plan.scenes):
            return [0] * frames.PAYLOAD_WORDS

        # a scene sent in many crossings is packed once
        scene = self.plan.scenes[index]
        key = (chip, id(scene))
        if key not in self._payloads:
            self._payloads[key] = scene.payloads(chip)
        return self._payloads[key][lane]

    async def run(self):
        """Configure, BCR, commit every chip at the first stimulus crossing and run to the end."""
        await self.begin()
        await self.end()

    async def begin(self):
        """Configure, BCR and arm every chip for the first stimulus crossing.

        The first BCR moves every chip's timeline, so the 32 schedule crossings
        that begin after it are degraded (section 5.1). It loads BCR_OFFSET less
        FIRST_WINDOW, BCR_OFFSET is written back after it, and crossing 0 is the
        first one after the window, with BX ID BCR_OFFSET.
        """
        regs = self.regs
        await self.configure()
        self.timeline.offset = FIRST_OFFSET
        await self.bcr()
        self.dut._log.info("BCR in cycle %d", self.bcr_cycle)
        numbered, start, offset = self.timeline.segments[-1]
        self.timeline.segments = [(numbered - FIRST_WINDOW, start, offset)]
        self.timeline.segment_orbits = {numbered - FIRST_WINDOW: ORBIT_LEN}

        # BCR_OFFSET is sampled in the cycle after the pulse
        await self.cycles(2)
        for chip in CHIPS:
            await self.write(chip, regs.REG_BCR_OFFSET, BCR_OFFSET)
            self.setup_writes[chip].append(SetupWrite(cycle=self.cycle, bcr_offset=BCR_OFFSET))
        self.timeline.offset = BCR_OFFSET
        await self.until(self.timeline.start(0) - BCR_EFFECT)
        for serializer in self.serializers.values():
            serializer.start(0, last=self.plan.crossings - 1)

        # every chip commits at the same BX ID, so no crossing mixes epochs along the chain
        self.commit_bx = self.timeline.bx(self.plan.first)
        for chip in CHIPS:
            await self.write(chip, regs.REG_COMMIT_BX, self.commit_bx)
            await self.write(chip, regs.REG_CONTROL, 1 << regs.CONTROL_ARM_SHIFT)
            self.arm_cycles[chip] = self.cycle
        latest = min(self.timeline.start(self.plan.first + self.delays[chip].h_left)
                     + self.delays[chip].phase for chip in CHIPS)
        assert self.cycle + 2 < latest, \
            f"ARM writes end in cycle {self.cycle}, the first commit is due in cycle {latest}"

    async def end(self):
        """Run to the selector frames of the last crossing and read the status registers."""
        regs = self.regs
        last = self.plan.crossings - 1
        await self.until(self.header_cycle("sel", OutLane.MAXIMA, last) + 2 * PHASES)
        for chip in CHIPS:
            status = await self.read(chip, regs.REG_STATUS)
            self.status[chip] = {"epoch": (status >> regs.STATUS_EPOCH_SHIFT) & 0xF,
                                 "armed": status >> regs.STATUS_ARMED_SHIFT & 1}
            self.status[chip]["lanes"] = {}
            for lane in self.linked_lanes(chip):
                value = await self.read(chip, self.lane_address(lane, regs.LANE_STATUS))
                self.status[chip]["lanes"][lane] = value
        await self.cycles(2)

    # ------------------------------------------------------------------------
    # Output timing
    # ------------------------------------------------------------------------
    def lane_latency(self, chip: str, lane: int) -> int:
        return lane_latency(chip, lane, self.delays, self.links)

    def linked_lanes(self, chip: str) -> Dict[int, Link]:
        return linked_lanes(chip, self.links)

    def header_cycle(self, chip: str, out_lane: int, crossing: int) -> int:
        return self.timeline.start(crossing) + out_latency(chip, out_lane, self.delays)

    def out_frame(self, chip: str, out_lane: int, crossing: int):
        """Parsed frame of a crossing on an output lane, from the recorded pins."""
        header = self.header_cycle(chip, out_lane, crossing)
        words = []
        for cycle in range(header, header + frames.FRAME_WORDS):
            pins = self.pins[chip].get(cycle)
            if pins is None or not (pins[3] >> out_lane) & 1:
                return None
            words.append((pins[2] >> (32 * out_lane)) & frames.WORD_MASK)
        return frames.parse_frame(words)

    def in_frame(self, chip: str, lane: int, crossing: int):
        """Parsed frame of a crossing at a chip's input lane, from the recorded pins."""
        header = self.timeline.start(crossing) + self.lane_latency(chip, lane)
        words = []
        for cycle in range(header, header + frames.FRAME_WORDS):
            pins = self.pins[chip].get(cycle)
            if pins is None or not (pins[1] >> lane) & 1:
                return None
            words.append((pins[0] >> (32 * lane)) & frames.WORD_MASK)
        return frames.parse_frame(words)

    def scene_crossing(self, scene: int) -> int:
        return self.plan.first + scene

    # ------------------------------------------------------------------------
    # Model run per chip
    # ------------------------------------------------------------------------
    def origin(self) -> int:
        """First cycle whose inputs the chips take after reset."""
        low = max(cycle for cycle, (rst_n, _) in self.controls.items() if not rst_n)
        return low + 1 + RESET_SYNC

    def setup_config(self, chip: str) -> SetupConfig:
        delay = self.delays[chip]
        setup = SetupConfig(orbit_len=ORBIT_LEN, bcr_offset=FIRST_OFFSET, h_left=delay.h_left,
                            h_down=delay.h_down, align=delay.align, release_phase=delay.phase)
        spare = self.plan.spares.get(chip)
        setup.lane_latency = [self.lane_latency(chip, lane)
                              if frames.input_type(MODE[chip], lane) is not None or lane == spare
                              else 0 for lane in range(frames.NUM_LANES)]
        return setup

    def run_models(self):
        origin = self.origin()
        last = max(self.controls)
        bcr = [cycle - origin for cycle in range(origin, last + 1) if self.controls[cycle][1]]
        unpack = struct.Struct(f"<{frames.NUM_LANES}I").unpack
        valid_rows = {}
        for chip in CHIPS:
            words, valid = [], []
            for cycle in range(origin, last + 1):
                data, lanes = self.pins[chip][cycle][:2]
                words.append(unpack(data.to_bytes(4 * frames.NUM_LANES, "little")))
                if lanes not in valid_rows:
                    valid_rows[lanes] = tuple((lanes >> lane) & 1
                                              for lane in range(frames.NUM_LANES))
                valid.append(valid_rows[lanes])
            commits = self.model_commits.get(chip) or [
                Commit(arm_cycle=self.arm_cycles[chip], commit_bx=self.commit_bx)]
            commits = [replace(commit, arm_cycle=commit.arm_cycle - origin) for commit in commits]
            banks = self.model_banks.get(chip) or {0: BankConfig(), 1: self.bank(chip)}
            writes = [replace(write, cycle=write.cycle - origin) for write in self.setup_writes[chip]]
            clears = [cycle - origin for cycle in self.failover_clears[chip]]
            model = ChipModel(self.setup_config(chip), banks, commits)
            self.models[chip] = model.run(words, valid, bcr, failover_clears=clears,
                                          setup_writes=writes)

    def compare_models(self) -> Dict[str, int]:
        """Every output frame of every chip after the BCR against its own model run."""
        origin = self.origin()
        start = self.bcr_cycle + BCR_EFFECT - origin
        end = max(self.controls) - origin - frames.FRAME_WORDS
        compared = {}
        for chip in CHIPS:
            result = self.models[chip]
            count = 0
            for out_lane in range(frames.NUM_OUT_LANES):
                problems = []
                for frame in result.frames[out_lane]:
                    if frame.release.check_cycle < start or frame.header_cycle > end:
                        continue
                    count += 1
                    header = frame.header_cycle + origin
                    seen = [(self.pins[chip][cycle][2] >> (32 * out_lane)) & frames.WORD_MASK
                            for cycle in range(header, header + frames.FRAME_WORDS)]
                    present = [(self.pins[chip][cycle][3] >> out_lane) & 1
                               for cycle in range(header, header + frames.FRAME_WORDS)]
                    if not all(present) or seen != frame.words:
                        problems.append(describe_difference(header, frame, seen, present))
                if problems:
                    self.report(f"chip {chip} lane {OutLane(out_lane).name}: {len(problems)} "
                                f"frames differ from the model, first {problems[:2]}")
            compared[chip] = count
            if not count:
                self.report(f"chip {chip}: no frame compared with the model")
        return compared

    # ------------------------------------------------------------------------
    # Lane status against the timing worked out from the specification
    # ------------------------------------------------------------------------
    def check_lane_status(self):
        regs = self.regs
        for chip in CHIPS:
            if self.status[chip]["epoch"] != self.final_epoch or self.status[chip]["armed"]:
                self.report(f"chip {chip}: STATUS {self.status[chip]} after the commit")
            for lane, value in self.status[chip]["lanes"].items():
                if not self.bank(chip).lane_enable >> lane & 1:
                    continue
                seen = (value >> regs.LANE_STATUS_DISTANCE_SHIFT, value >> 16 & 0xF)
                want = divmod(self.lane_latency(chip, lane), PHASES)
                if seen != want:
                    self.report(f"chip {chip} lane {lane}: LANE_STATUS distance and phase "
                                f"{seen}, timing worked out as {want}")


def describe_difference(header: int, frame, seen, present) -> str:
    if not all(present):
        return f"cycle {header} BX {frame.bx}: out_valid {present}"
    want, got = frames.parse_frame(frame.words), frames.parse_frame(seen)
    fields = []
    for name in ("bx", "lane_id", "ftype", "degraded", "epoch"):
        if getattr(want.frame, name) != getattr(got.frame, name):
            fields.append(f"{name} {getattr(got.frame, name)} not {getattr(want.frame, name)}")
    differ = [index + 1 for index, (a, b) in enumerate(zip(want.frame.payload, got.frame.payload))
              if a != b]
    if differ:
        fields.append(f"payload words {differ} differ: seen "
                      f"{[hex(got.frame.payload[i - 1]) for i in differ[:3]]}, expected "
                      f"{[hex(want.frame.payload[i - 1]) for i in differ[:3]]}")
    return f"cycle {header} BX {frame.bx}: " + ", ".join(fields or ["CRC word differs"])
