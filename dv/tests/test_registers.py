# ============================================================================
# test_registers.py : APB register map, access rules and reset
# ============================================================================
import random
from dataclasses import dataclass
from typing import Dict, List, Optional

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge

import sim
from model import frames
from model.frames import FrameType, Mode, OutLane
from tb.env import BCR_EFFECT, Delay, Env
from tb.serializer import Fault

# ----------------------------------------------------------------------------
# Values of the interface specification
# ----------------------------------------------------------------------------
ID_VALUE        = 0x45504330
VERSION_VALUE   = 0x00010100
STATUS_RESET    = 0x00000002
ORBIT_RESET     = 3564
DELAY_RESET     = 0x00040201
SPARE_RESET     = 0x17
ADJ_RESET       = 0xFFFFFFFF
ORBIT_MIN       = 64
NUM_LANES       = 24
SEL_SLOTS       = 3
ROUTE_WORDS     = 32
ADJ_WORDS       = 32
PID_WORDS       = 16
HLUT_SLOTS      = 4
HLUT_ROWS       = 128
ECAL_LANE0      = 18
WAIT_STATES     = 1
WINDOW_WAITS    = (2, 11)
SPY_WAITS       = 2
RESET_SYNC      = 2
PHASES          = frames.PHASES
MAIN_TO_HEADER  = 32
WORD            = 0xFFFFFFFF

# CONTROL
ARM             = 1 << 0
DISARM          = 1 << 1
PARITY_INJECT   = 1 << 2
FAILOVER_CLEAR  = 1 << 3
COUNTER_CLEAR   = 1 << 4

# STATUS
ARMED           = 1 << 0
SHADOW_FREE     = 1 << 1
ACTIVE_BANK     = 1 << 2
BX_SYNCED       = 1 << 3
EPOCH_SHIFT     = 4
OUT_EPOCH_SHIFT = 8
INJECT_PENDING  = 1 << 12

# IRQ_STATUS and IRQ_ENABLE
IRQ_PARITY      = 1 << 0
IRQ_BCR_ERROR   = 1 << 1
IRQ_LOCK_LOSS   = 1 << 2
IRQ_COMMIT      = 1 << 3
IRQ_ALL         = 0xF

# LANE_STATUS sync field
SYNC_HUNT       = 0
SYNC_CONFIRM    = 1
SYNC_LOCKED     = 2

# output frame type per output lane and chip mode
OUT_TYPES = {
    Mode.ECAL:     (FrameType.MAXIMA, FrameType.HALO_ROW, FrameType.HALO_COL, FrameType.UNERASED),
    Mode.HCAL:     (FrameType.MAXIMA, FrameType.HALO_ROW, FrameType.HALO_COL, FrameType.IDLE),
    Mode.SELECTOR: (FrameType.CANDIDATES, FrameType.IDLE, FrameType.IDLE, FrameType.CANDIDATES),
}


def status_word(armed=0, free=1, epoch=0, synced=1, out_epoch=0, pending=0) -> int:
    return (armed * ARMED | free * SHADOW_FREE | (epoch & 1) * ACTIVE_BANK | synced * BX_SYNCED
            | (epoch & 0xF) << EPOCH_SHIFT | (out_epoch & 0xF) << OUT_EPOCH_SHIFT
            | pending * INJECT_PENDING)


# ----------------------------------------------------------------------------
# Register map
# ----------------------------------------------------------------------------
@dataclass(frozen=True)
class Register:
    name: str
    address: int
    reset: int = 0
    access: str = "RW"


class RegisterMap:
    """Every register of the specification at the addresses of the register header."""

    def __init__(self, regs):
        self.regs = regs
        self.globals = [
            Register("ID",            regs.REG_ID,             ID_VALUE,      "RO"),
            Register("VERSION",       regs.REG_VERSION,        VERSION_VALUE, "RO"),
            Register("CONTROL",       regs.REG_CONTROL,        0,             "W1P"),
            Register("STATUS",        regs.REG_STATUS,         STATUS_RESET,  "RO"),
            Register("COMMIT_BX",     regs.REG_COMMIT_BX,      0,             "RW"),
            Register("ORBIT_LEN",     regs.REG_ORBIT_LEN,      ORBIT_RESET,   "RW"),
            Register("BCR_OFFSET",    regs.REG_BCR_OFFSET,     0,             "RW"),
            Register("DELAY",         regs.REG_DELAY,          DELAY_RESET,   "RW"),
            Register("IRQ_STATUS",    regs.REG_IRQ_STATUS,     0,             "W1C"),
            Register("IRQ_ENABLE",    regs.REG_IRQ_ENABLE,     0,             "RW"),
            Register("PARITY_STATUS", regs.REG_PARITY_STATUS,  0,             "W1C"),
            Register("BCR_ERRORS",    regs.REG_BCR_ERRORS,     0,             "WC"),
        ]

        # spy and monitor, answered through the window port
        spy = [("SPY_CTRL", regs.REG_SPY_CTRL, "RW"),
               ("SPY_TRIGGER_BX", regs.REG_SPY_TRIGGER_BX, "RW"),
               ("SPY_POST", regs.REG_SPY_POST, "RW"), ("SPY_INJECT", regs.REG_SPY_INJECT, "RW"),
               ("SPY_ADDR", regs.REG_SPY_ADDR, "RW"), ("SPY_STATUS", regs.REG_SPY_STATUS, "RO"),
               ("SPY_CRC_KEEP", regs.REG_SPY_CRC_KEEP, "RW"), ("SPY_GAP", regs.REG_SPY_GAP, "RW"),
               ("MON_CTRL", regs.REG_MON_CTRL, "W1P"),
               ("MON_THRESHOLD", regs.REG_MON_THRESHOLD, "RW")]
        spy += [(f"SPY_DATA{index}", regs.REG_SPY_DATA0 + 4 * index, "RW") for index in range(8)]
        spy += [(f"MON_COUNT{index}", regs.REG_MON_COUNT0 + 4 * index, "RO") for index in range(8)]
        self.spy = [Register(name, address, 0, access) for name, address, access in spy]

        # HCAL match LUT rows, a few per slot in each view
        self.window = []
        for view, base, access in (("SHADOW", regs.HLUT_SHADOW_BASE, "RW"),
                                   ("ACTIVE", regs.HLUT_ACTIVE_BASE, "RO")):
            for slot in range(HLUT_SLOTS):
                for row in (0, 1, HLUT_ROWS - 1):
                    self.window.append(Register(f"HLUT_{view}_{slot}_{row}",
                                                self.hlut(base, slot, row), 0, access))

        lane_layout = [("LANE_LATENCY",  regs.LANE_LATENCY,       "RW"),
                       ("LANE_CTRL",     regs.LANE_CTRL,          "W1P"),
                       ("LANE_STATUS",   regs.LANE_STATUS,        "RO"),
                       ("CNT_CRC",       regs.LANE_CNT_CRC,       "WC"),
                       ("CNT_BX",        regs.LANE_CNT_BX,        "WC"),
                       ("CNT_LOCK_LOSS", regs.LANE_CNT_LOCK_LOSS, "WC"),
                       ("CNT_FAILOVER",  regs.LANE_CNT_FAILOVER,  "WC")]
        self.lanes = [[Register(f"{name}[{lane}]", self.lane(lane, offset), 0, access)
                       for name, offset, access in lane_layout] for lane in range(NUM_LANES)]

        bank = [("MODE", regs.BK_MODE, 0), ("FRACTION", regs.BK_FRACTION, 0),
                ("LANE_ENABLE", regs.BK_LANE_ENABLE, 0), ("SPARE", regs.BK_SPARE, SPARE_RESET),
                ("OUT_LANE_ID", regs.BK_OUT_LANE_ID, 0), ("SOURCE_KIND", regs.BK_SOURCE_KIND, 0)]
        bank += [(f"SEL_SLOT{slot}", regs.BK_SEL_SLOT0 + 4 * slot, 0) for slot in range(SEL_SLOTS)]
        bank += [("PI0_CTRL", regs.BK_PI0_CTRL, 0), ("PI0_MASS_LO", regs.BK_PI0_MASS_LO, 0),
                 ("PI0_MASS_HI", regs.BK_PI0_MASS_HI, 0)]
        bank += [(f"REMAP{lane}", regs.BK_REMAP0 + 4 * lane, lane) for lane in range(NUM_LANES)]
        bank += [(f"ROUTE{word}", regs.BK_ROUTE0 + 4 * word, 0) for word in range(ROUTE_WORDS)]
        bank += [(f"ADJ{row}", regs.BK_ADJ0 + 4 * row, ADJ_RESET) for row in range(ADJ_WORDS)]
        bank += [(f"PID_LUT{word}", regs.BK_PID_LUT0 + 4 * word, 0) for word in range(PID_WORDS)]
        self.bank = [Register(name, offset, reset) for name, offset, reset in bank]
        self.bank_by_name = {register.name: register for register in self.bank}

        self.names = {register.address: register.name
                      for register in self.globals + self.spy + self.window
                      + [item for lane in self.lanes for item in lane]}
        for register in self.bank:
            self.names[self.shadow(register.address)] = f"shadow {register.name}"
            self.names[self.active(register.address)] = f"active {register.name}"

    # ------------------------------------------------------------------------
    # Addresses
    # ------------------------------------------------------------------------
    def lane(self, lane: int, offset: int) -> int:
        return self.regs.REG_LANE_BASE + self.regs.REG_LANE_STRIDE * lane + offset

    def shadow(self, offset: int) -> int:
        return self.regs.BANK_SHADOW_BASE + offset

    def active(self, offset: int) -> int:
        return self.regs.BANK_ACTIVE_BASE + offset

    def hlut(self, base: int, slot: int, row: int) -> int:
        return base + self.regs.HLUT_SLOT_STRIDE * slot + 4 * row

    def window_wait(self, address: int, write: bool) -> bool:
        """Accesses that wait for a free LUT RAM cycle, all but active-view writes."""
        regs = self.regs
        shadow = regs.HLUT_SHADOW_BASE <= address < regs.HLUT_SHADOW_BASE + regs.HLUT_SIZE
        active = regs.HLUT_ACTIVE_BASE <= address < regs.HLUT_ACTIVE_BASE + regs.HLUT_SIZE
        return shadow or (active and not write)

    def spy_wait(self, address: int, write: bool) -> bool:
        """Spy and monitor accesses, two wait states except writes to read-only ones."""
        register = next((item for item in self.spy if item.address == address & ~3), None)
        return register is not None and not (write and register.access == "RO")

    def offset(self, name: str) -> int:
        return self.bank_by_name[name].address

    def name(self, address: int) -> str:
        return self.names.get(address, f"0x{address:04x}")

    def unmapped(self) -> List[int]:
        """Word addresses that the map does not define, gaps and empty regions."""
        regs = self.regs
        used = {register.address for register in self.globals + self.spy}
        addresses = [address for address in range(0, regs.REG_LANE_BASE, 4) if address not in used]
        lane_used = {register.address - self.lane(0, 0) for register in self.lanes[0]}
        for lane in range(NUM_LANES):
            addresses += [self.lane(lane, offset) for offset in range(0, regs.REG_LANE_STRIDE, 4)
                          if offset not in lane_used]
        bank_used = {register.address for register in self.bank}
        for offset in range(0, regs.BANK_SIZE, 4):
            if offset not in bank_used:
                addresses += [self.shadow(offset), self.active(offset)]
        addresses += [0x0400, 0x0800, 0x0FFC, 0x1400, 0x1800, 0x1FFC, 0x2400, 0x3000, 0x3FFC,
                      0x4800, 0x5000, 0x5FFC, 0x6800, 0x7000, 0x7FFC, 0x8000, 0xA000, 0xC000,
                      0xE000, 0xFFFC]
        return addresses


def random_bank_value(name: str, rng: random.Random) -> int:
    """A value that every refusal rule accepts, with every defined field random."""
    if name == "MODE":
        return rng.randrange(3) | rng.randrange(16) << 2
    if name == "FRACTION":
        return rng.randrange(64)
    if name == "LANE_ENABLE":
        return rng.getrandbits(24)
    if name == "SPARE":
        return rng.randrange(NUM_LANES) | rng.randrange(2) << 8
    if name == "OUT_LANE_ID":
        return sum(rng.randrange(32) << (8 * lane) for lane in range(4))
    if name == "SOURCE_KIND":
        return rng.getrandbits(16)
    if name.startswith("SEL_SLOT"):
        return rng.randrange(1024) | rng.randrange(4) << 16 | rng.randrange(5) << 20
    if name == "PI0_CTRL":
        return rng.randrange(1024) | rng.randrange(2) << 16
    if name.startswith("PI0_MASS"):
        return rng.getrandbits(31)
    if name.startswith("REMAP"):
        return rng.randrange(NUM_LANES)
    if name.startswith("ROUTE"):
        return sum(rng.randrange(64) << (8 * slot) for slot in range(4))
    return rng.getrandbits(32)


def random_bank(bank: List[Register], rng: random.Random, avoid=()) -> Dict[int, int]:
    """Offset to value for every banked register, each differing from ``avoid``."""
    values = {}
    for register in bank:
        while True:
            value = random_bank_value(register.name, rng)
            if value != register.reset and all(value != other.get(register.address)
                                               for other in avoid):
                break
        values[register.address] = value
    return values


# ----------------------------------------------------------------------------
# APB master
# ----------------------------------------------------------------------------
@dataclass
class Access:
    """One completed APB transfer.

    ``first`` is the first access cycle, in which read data are taken, and
    ``last`` the cycle with PREADY high, at whose end a write takes effect.
    """

    address: int
    write: bool
    wdata: int
    strobe: int
    data: int
    error: bool
    waits: int
    first: int
    last: int


class Apb:
    """Cycle-exact APB4 master on the pins of epc_top.

    Every transfer starts with a setup cycle right after a rising edge and
    drops PSEL after the completing edge. A transfer whose wait states differ
    from the specification's one is recorded in :attr:`problems`.
    """

    MAX_WAITS = 40

    def __init__(self, env: Env, names=None, window=None, spy=None):
        self.env = env
        self.dut = env.dut
        self.names = names
        self.window = window
        self.spy = spy
        self.strict = True
        self.problems = []
        self.accesses = []

    def idle(self):
        dut = self.dut
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_pstrb.value = 0
        dut.apb_pwdata.value = 0

    async def begin(self, write: bool, address: int, wdata: int = 0, strobe: int = 0xF,
                    now: bool = False):
        """Setup phase and PENABLE, left on the bus from the first access cycle on."""
        dut = self.dut
        if not now:
            await RisingEdge(dut.clk)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = address
        dut.apb_pwdata.value = wdata & WORD if write else 0
        dut.apb_pstrb.value = strobe if write else 0
        dut.apb_pprot.value = 0
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1

    async def transfer(self, write: bool, address: int, wdata: int = 0, strobe: int = 0xF,
                       setup: Optional[int] = None, now: bool = False) -> Access:
        """One transfer. ``setup`` names the cycle of the setup phase, else the next one.

        With ``now`` the caller has just seen a rising edge and the setup phase
        is the cycle that it started.
        """
        dut, env = self.dut, self.env
        if setup is not None:
            if setup <= env.cycle:
                raise ValueError(f"setup cycle {setup} is not after cycle {env.cycle}")
            await env.until(setup)
        elif not now:
            await RisingEdge(dut.clk)
        await self.begin(write, address, wdata, strobe, now=True)

        first = None
        waits = 0
        while True:
            await ReadOnly()
            if first is None:
                first = env.cycle
            if int(dut.apb_pready.value):
                data = dut.apb_prdata.value.to_unsigned()
                error = bool(int(dut.apb_pslverr.value))
                last = env.cycle
                break
            waits += 1
            if waits > self.MAX_WAITS:
                await RisingEdge(dut.clk)
                self.idle()
                raise AssertionError(f"APB access to 0x{address:04x} had no PREADY in "
                                     f"{self.MAX_WAITS} cycles")
            await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        self.idle()

        access = Access(address, write, wdata, strobe, data, error, waits, first, last)
        self.accesses.append(access)
        in_window = self.window is not None and self.window(address, write)
        in_spy = self.spy is not None and self.spy(address, write)
        low, high = WINDOW_WAITS if in_window else (WAIT_STATES, WAIT_STATES)
        if in_spy:
            low, high = SPY_WAITS, SPY_WAITS
        if self.strict and not low <= waits <= high:
            name = self.names(address) if self.names else f"0x{address:04x}"
            kind = "write" if write else "read"
            expected = f"{low} to {high}" if in_window else f"{high}"
            self.problems.append(f"{kind} of {name} in cycle {first}: {waits} wait states, "
                                 f"expected {expected}")
        if setup is not None and first != setup + 1:
            raise AssertionError(f"setup in cycle {setup} but first access cycle {first}")
        return access


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------
class Bench:
    """Environment, APB master, register map and the problems found in one test."""

    def __init__(self, dut, seed: Optional[int] = None):
        self.dut = dut
        self.seed = cocotb.RANDOM_SEED if seed is None else seed
        self.rng = random.Random(self.seed)
        self.env = Env(dut, seed=self.seed)
        self.map = None
        self.apb = None
        self.problems = []
        self.irq_trace = {}
        self.pready_trace = {}

    async def start(self):
        env = self.env
        await env.start()
        self.map = RegisterMap(env.regs)
        self.apb = Apb(env, self.map.name, self.map.window_wait, self.map.spy_wait)
        env.add_sampler(self._sample)
        await env.reset()

    def _sample(self, cycle: int):
        dut = self.dut
        self.irq_trace[cycle] = int(dut.irq.value)
        self.pready_trace[cycle] = int(dut.apb_pready.value)

    @property
    def regs(self):
        return self.env.regs

    # ------------------------------------------------------------------------
    # Problems
    # ------------------------------------------------------------------------
    def note(self, text: str):
        self.problems.append(text)

    def check(self, condition: bool, text: str):
        if not condition:
            self.note(text)

    def finish(self):
        problems = self.problems + (self.apb.problems if self.apb else [])
        assert not problems, f"{len(problems)} problems:\n" + "\n".join(problems[:80])

    # ------------------------------------------------------------------------
    # Register access
    # ------------------------------------------------------------------------
    async def read(self, address: int, setup: Optional[int] = None) -> Access:
        return await self.apb.transfer(False, address, setup=setup)

    async def write(self, address: int, value: int, strobe: int = 0xF,
                    setup: Optional[int] = None) -> Access:
        return await self.apb.transfer(True, address, value, strobe, setup=setup)

    async def expect(self, address: int, value: int, error: bool = False, mask: int = WORD,
                     what: str = "", setup: Optional[int] = None) -> Access:
        """Read and compare data and PSLVERR."""
        access = await self.read(address, setup=setup)
        if access.error != error or (access.data & mask) != (value & mask):
            note = f" ({what})" if what else ""
            self.note(f"read {self.map.name(address)}{note} in cycle {access.first}: "
                      f"seen 0x{access.data & mask:08x} PSLVERR {int(access.error)}, "
                      f"expected 0x{value & mask:08x} PSLVERR {int(error)}")
        return access

    async def put(self, address: int, value: int, error: bool = False, strobe: int = 0xF,
                  what: str = "", setup: Optional[int] = None) -> Access:
        """Write and compare PSLVERR."""
        access = await self.write(address, value, strobe, setup=setup)
        if access.error != error:
            note = f" ({what})" if what else ""
            self.note(f"write 0x{value & WORD:08x} strobe 0x{strobe:x} to "
                      f"{self.map.name(address)}{note} in cycle {access.last}: "
                      f"PSLVERR {int(access.error)}, expected {int(error)}")
        return access

    async def refuse(self, address: int, value: int, keep: int, strobe: int = 0xF,
                     what: str = ""):
        """A write that must complete with PSLVERR and leave ``keep`` in place."""
        await self.put(address, value, error=True, strobe=strobe, what=what)
        await self.expect(address, keep, what=f"after refused 0x{value & WORD:08x} {what}".strip())

    async def status(self) -> Access:
        return await self.read(self.regs.REG_STATUS)

    # ------------------------------------------------------------------------
    # Timing setup and BCR
    # ------------------------------------------------------------------------
    async def setup_timing(self, delay: Optional[Delay] = None, orbit: Optional[int] = None,
                           offset: Optional[int] = None):
        """DELAY, ORBIT_LEN and BCR_OFFSET, mirrored into the environment's timeline."""
        env, regs = self.env, self.regs
        if orbit is not None:
            if env.timeline.offset >= orbit:
                await self.put(regs.REG_BCR_OFFSET, 0)
                env.timeline.offset = 0
            await self.put(regs.REG_ORBIT_LEN, orbit)
            env.timeline.orbit = orbit
        if offset is not None:
            await self.put(regs.REG_BCR_OFFSET, offset)
            env.timeline.offset = offset
        if delay is not None:
            await self.put(regs.REG_DELAY, delay.pack())
            env.delay = delay

    async def bcr(self, cycle: Optional[int] = None) -> int:
        """BCR in ``cycle``, or as soon as possible."""
        env = self.env
        if cycle is not None:
            await env.until(cycle - 1)
        driven = await env.bcr()
        if cycle is not None and driven != cycle:
            raise AssertionError(f"BCR driven in cycle {driven}, due in {cycle}")
        return driven

    async def sync(self) -> int:
        """First BCR with crossing 0 after its window (Env.sync), through this bench's APB."""
        async def write(address: int, value: int):
            await self.put(address, value, what="BCR_OFFSET around the first BCR")
        return await self.env.sync(write)

    async def bad_bcr(self, phase: int = 5) -> int:
        """A BCR whose restart acts in ``phase``, not 0, which the block must count as an error."""
        env = self.env
        cycle = env.cycle + 3
        while env.timeline.locate(cycle + BCR_EFFECT)[1] != phase:
            cycle += 1
        return await self.bcr(cycle)

    # ------------------------------------------------------------------------
    # Commit timing
    # ------------------------------------------------------------------------
    def fire_cycle(self, crossing: int) -> int:
        """Offset-0 cycle of the schedule crossing whose left point reads ``crossing``."""
        env = self.env
        return env.timeline.start(crossing + env.delay.h_left) + env.delay.phase

    def maxima_header(self, crossing: int) -> int:
        env = self.env
        return env.timeline.start(crossing + env.delay.align) + env.delay.phase + MAIN_TO_HEADER

    def crossing_ahead(self, lead: int) -> int:
        """First crossing whose commit comparison comes ``lead`` or more cycles from now."""
        env = self.env
        crossing = env.timeline.locate(env.cycle)[0] - env.delay.h_left
        while self.fire_cycle(crossing) < env.cycle + lead:
            crossing += 1
        return crossing

    async def arm(self, crossing: int, error: bool = False) -> int:
        """COMMIT_BX for ``crossing`` and ARM. Returns the BX ID."""
        regs = self.regs
        bx = self.env.timeline.bx(crossing)
        await self.put(regs.REG_COMMIT_BX, bx, what="commit setup")
        access = await self.put(regs.REG_CONTROL, ARM, error=error, what="arm")
        if not error and access.last >= self.fire_cycle(crossing):
            raise AssertionError(f"ARM completed in cycle {access.last}, after the comparison "
                                 f"in cycle {self.fire_cycle(crossing)}")
        return bx

    async def wait_status(self, mask: int, value: int, cycles: int, what: str) -> Optional[Access]:
        """Poll STATUS until the masked bits equal ``value``."""
        end = self.env.cycle + cycles
        while self.env.cycle < end:
            access = await self.status()
            if access.data & mask == value:
                return access
        self.note(f"STATUS bits 0x{mask:x} not 0x{value:x} within {cycles} cycles ({what}), "
                  f"last 0x{access.data:08x}")
        return None

    def free_wait(self) -> int:
        """Cycles from a commit until the shadow bank must be free again."""
        delay = self.env.delay
        return PHASES * (delay.align - delay.h_left + 2) + MAIN_TO_HEADER + 40

    async def commit(self, lead: int = 40, wait_free: bool = True) -> int:
        """Arm a commit ``lead`` cycles ahead and wait for it. Returns its crossing."""
        crossing = self.crossing_ahead(lead)
        await self.arm(crossing)
        await self.env.until(self.fire_cycle(crossing) + 1)
        if wait_free:
            await self.wait_status(SHADOW_FREE | ARMED, SHADOW_FREE, self.free_wait(),
                                   "shadow bank free after a commit")
        return crossing

    # ------------------------------------------------------------------------
    # Reset
    # ------------------------------------------------------------------------
    async def reset_sequence(self, cycles: int, hold_apb: int = 0):
        """Hold rst_n low and check PREADY, outputs and irq until the block leaves reset.

        An APB access left on the bus by the caller is dropped after ``hold_apb`` cycles.
        """
        env, dut = self.env, self.dut
        dut.rst_n.value = 0
        for monitor in env.monitors:
            monitor.reset()
        for count in range(cycles):
            await ReadOnly()
            self.quiet_check(env.cycle, "rst_n low")
            await RisingEdge(dut.clk)
            if count + 1 == hold_apb:
                self.apb.idle()
        self.apb.idle()
        dut.rst_n.value = 1

        # the next edge samples rst_n high, and the block leaves reset two cycles later
        for _ in range(RESET_SYNC + 1):
            await ReadOnly()
            self.quiet_check(env.cycle, "reset synchronization")
            await RisingEdge(dut.clk)
        env.reset_release = env.cycle

    def quiet_check(self, cycle: int, what: str):
        dut = self.dut
        seen = (int(dut.apb_pready.value), dut.out_valid.value.to_unsigned(),
                dut.out_data.value.to_unsigned(), int(dut.irq.value))
        if seen != (0, 0, 0, 0):
            self.note(f"cycle {cycle} ({what}): PREADY {seen[0]}, out_valid 0x{seen[1]:x}, "
                      f"out_data 0x{seen[2]:032x}, irq {seen[3]}, expected all zero")


async def started(dut, seed: Optional[int] = None) -> Bench:
    bench = Bench(dut, seed)
    await bench.start()
    return bench


async def synced(dut, delay: Optional[Delay] = None, orbit: Optional[int] = None,
                 offset: Optional[int] = None, seed: Optional[int] = None) -> Bench:
    """Started bench with timing set and one BCR."""
    bench = await started(dut, seed)
    await bench.setup_timing(delay, orbit, offset)
    await bench.bcr()
    await bench.env.cycles(BCR_EFFECT + 1)
    return bench


# ----------------------------------------------------------------------------
# Checks shared by the tests
# ----------------------------------------------------------------------------
async def check_reset_values(bench: Bench, status: int = STATUS_RESET):
    """Every register at its reset value in both bank views."""
    reg_map = bench.map
    for register in reg_map.globals + reg_map.spy:
        expected = status if register.name == "STATUS" else register.reset
        await bench.expect(register.address, expected, what="reset value")
    for register in reg_map.window:
        await bench.expect(register.address, 0, what="LUT row not written since reset")
    for lane in reg_map.lanes:
        for register in lane:
            await bench.expect(register.address, register.reset, what="reset value")
    for register in reg_map.bank:
        await bench.expect(reg_map.shadow(register.address), register.reset, what="reset value")
        await bench.expect(reg_map.active(register.address), register.reset, what="reset value")


async def check_bank(bench: Bench, view: str, values: Dict[int, int], what: str):
    reg_map = bench.map
    place = reg_map.shadow if view == "shadow" else reg_map.active
    for register in reg_map.bank:
        await bench.expect(place(register.address), values[register.address], what=what)


def reset_bank(reg_map: RegisterMap) -> Dict[int, int]:
    return {register.address: register.reset for register in reg_map.bank}


async def write_bank(bench: Bench, values: Dict[int, int], what: str = "shadow fill"):
    for offset, value in values.items():
        await bench.put(bench.map.shadow(offset), value, what=what)


# ----------------------------------------------------------------------------
# Reset values and address decoding
# ----------------------------------------------------------------------------
@cocotb.test()
async def reset_values(dut):
    """Every register of sections 12.2 to 12.4 reads its reset value."""
    bench = await started(dut)
    await check_reset_values(bench)

    # address bits 1:0 are ignored
    regs = bench.regs
    for low in (1, 2, 3):
        await bench.expect(regs.REG_ID + low, ID_VALUE, what=f"address bits 1:0 = {low}")
        await bench.expect(bench.map.active(regs.BK_REMAP0 + 4 * 5) + low, 5,
                           what=f"address bits 1:0 = {low}")
    bench.finish()


@cocotb.test()
async def unmapped_addresses(dut):
    """Unmapped addresses complete with PSLVERR, read zero and change nothing."""
    bench = await started(dut)
    reg_map = bench.map
    targets = reg_map.unmapped()
    for address in targets:
        await bench.expect(address, 0, error=True, what="unmapped")
    for address in targets:
        await bench.put(address, WORD, error=True, what="unmapped")
    for address in targets:
        await bench.expect(address, 0, error=True, what="unmapped, after a write")

    # nothing mapped may alias an unmapped address
    await check_reset_values(bench)
    bench.finish()


# ----------------------------------------------------------------------------
# Bank views and commit
# ----------------------------------------------------------------------------
@cocotb.test()
async def bank_views(dut):
    """Shadow writes leave the active view alone until a commit swaps the banks."""
    bench = await synced(dut, orbit=ORBIT_MIN)
    reg_map, regs = bench.map, bench.regs
    initial = reset_bank(reg_map)
    first = random_bank(reg_map.bank, bench.rng)
    second = random_bank(reg_map.bank, bench.rng, avoid=(first,))

    await write_bank(bench, first)
    await check_bank(bench, "shadow", first, "written, before the commit")
    await check_bank(bench, "active", initial, "before the commit")
    await bench.expect(regs.REG_STATUS, status_word(epoch=0))

    await bench.commit()
    await bench.expect(regs.REG_STATUS, status_word(epoch=1, out_epoch=1), what="first commit")
    await check_bank(bench, "active", first, "after the first commit")
    await check_bank(bench, "shadow", initial, "old bank after the first commit")

    await write_bank(bench, second)
    await check_bank(bench, "shadow", second, "written, before the second commit")
    await check_bank(bench, "active", first, "before the second commit")

    await bench.commit()
    await bench.expect(regs.REG_STATUS, status_word(epoch=2, out_epoch=2), what="second commit")
    await check_bank(bench, "active", second, "after the second commit")
    await check_bank(bench, "shadow", first, "old bank after the second commit")
    bench.finish()


# ----------------------------------------------------------------------------
# Refused writes
# ----------------------------------------------------------------------------
@cocotb.test()
async def refused_values(dut):
    """Every value rule of section 12.5 refuses the write and keeps the old value."""
    bench = await synced(dut)
    reg_map, regs = bench.map, bench.regs
    shadow = reg_map.shadow

    # read-only registers
    read_only = [register for register in reg_map.globals + reg_map.lanes[0] + reg_map.lanes[23]
                 if register.access == "RO"]
    for register in read_only:
        keep = status_word() if register.name == "STATUS" else register.reset
        await bench.refuse(register.address, WORD, keep, what="read-only")
        await bench.refuse(register.address, 0, keep, what="read-only")

    # active view, every register
    for register in reg_map.bank:
        value = random_bank_value(register.name, bench.rng)
        await bench.put(reg_map.active(register.address), value, error=True, what="active view")
    await check_bank(bench, "active", reset_bank(reg_map), "after active-view writes")
    await check_bank(bench, "shadow", reset_bank(reg_map), "after active-view writes")

    # banked value rules
    mode = shadow(regs.BK_MODE)
    await bench.put(mode, 0x2A)
    for value in (0x03, 0x3F, 0x07, 0x23):
        await bench.refuse(mode, value, 0x2A, what="chip mode 3")
    spare = shadow(regs.BK_SPARE)
    await bench.put(spare, 0x105)
    for value in (24, 31, 0x118, 0x11F):
        await bench.refuse(spare, value, 0x105, what="spare lane above 23")
    await bench.put(spare, 0x117, what="spare lane 23")
    await bench.expect(spare, 0x117)
    for lane in (0, 7, 23):
        remap = shadow(regs.BK_REMAP0 + 4 * lane)
        for value in (24, 25, 31):
            await bench.refuse(remap, value, lane, what="remap lane above 23")
        await bench.put(remap, 23, what="remap lane 23")
        await bench.expect(remap, 23)
    for slot in range(SEL_SLOTS):
        address = shadow(regs.BK_SEL_SLOT0 + 4 * slot)
        for value in (3 << 16, 1 | 3 << 16 | 2 << 20, 0x3FF | 3 << 16 | 4 << 20):
            await bench.put(address, value, what="type 3, count 0 to 4")
            await bench.expect(address, value, what="type 3")
        keep = 0x3FF | 3 << 16 | 4 << 20
        for value in (5 << 20, 6 << 20, 7 << 20, 2 << 16 | 5 << 20, 3 << 16 | 5 << 20,
                      0x3FF | 3 << 16 | 7 << 20):
            await bench.refuse(address, value, keep, what="count above 4")

    # COMMIT_BX against ORBIT_LEN
    commit_bx = regs.REG_COMMIT_BX
    await bench.put(commit_bx, ORBIT_RESET - 1, what="last BX of the orbit")
    await bench.expect(commit_bx, ORBIT_RESET - 1)
    for value in (ORBIT_RESET, ORBIT_RESET + 1, 0xFFF):
        await bench.refuse(commit_bx, value, ORBIT_RESET - 1, what="at or above ORBIT_LEN")
    await bench.put(commit_bx, 0)

    # ORBIT_LEN minimum, against BCR_OFFSET and COMMIT_BX
    orbit = regs.REG_ORBIT_LEN
    for value in (0, 1, ORBIT_MIN - 1):
        await bench.refuse(orbit, value, ORBIT_RESET, what="below 64")
    await bench.put(orbit, ORBIT_MIN, what="64")
    await bench.expect(orbit, ORBIT_MIN)
    await bench.put(orbit, ORBIT_RESET)
    await bench.put(regs.REG_BCR_OFFSET, 100)
    for value in (99, 100):
        await bench.refuse(orbit, value, ORBIT_RESET, what="at or below BCR_OFFSET 100")
    await bench.put(orbit, 101, what="above BCR_OFFSET")
    await bench.expect(orbit, 101)
    await bench.put(orbit, ORBIT_RESET)
    await bench.put(regs.REG_BCR_OFFSET, 0)
    await bench.put(commit_bx, 200)
    for value in (150, 200):
        await bench.refuse(orbit, value, ORBIT_RESET, what="at or below COMMIT_BX 200")
    await bench.put(orbit, 201, what="above COMMIT_BX")
    await bench.expect(orbit, 201)
    await bench.put(orbit, 4095, what="largest orbit")
    await bench.expect(orbit, 4095)
    await bench.put(orbit, ORBIT_RESET)
    await bench.put(commit_bx, 0)

    # BCR_OFFSET against ORBIT_LEN
    offset = regs.REG_BCR_OFFSET
    for value in (ORBIT_RESET, ORBIT_RESET + 1, 0xFFF):
        await bench.refuse(offset, value, 0, what="at or above ORBIT_LEN")
    await bench.put(offset, ORBIT_RESET - 1, what="last BX of the orbit")
    await bench.expect(offset, ORBIT_RESET - 1)
    await bench.put(offset, 0)

    # DELAY ordering and release phase
    delay = regs.REG_DELAY
    refused = [Delay(1, 4, 4, 0), Delay(1, 5, 4, 0), Delay(1, 31, 4, 0), Delay(3, 2, 4, 0),
               Delay(5, 4, 6, 0), Delay(0, 0, 0, 0), Delay(1, 2, 4, 10), Delay(1, 2, 4, 15),
               Delay(31, 31, 31, 0)]
    for value in refused:
        await bench.refuse(delay, value.pack(), DELAY_RESET, what=str(value))
    for value in (Delay(2, 2, 3, 9), Delay(0, 0, 1, 0), Delay(0, 30, 31, 5), Delay(29, 30, 31, 1)):
        await bench.put(delay, value.pack(), what=str(value))
        await bench.expect(delay, value.pack())
    await bench.put(delay, DELAY_RESET)

    # LANE_LATENCY cycles field
    for lane in (0, 11, 23):
        address = reg_map.lane(lane, regs.LANE_LATENCY)
        await bench.put(address, 63 << 4 | 9, what="63 crossings, 9 cycles")
        await bench.expect(address, 63 << 4 | 9)
        for cycles in (10, 12, 15):
            await bench.refuse(address, 5 << 4 | cycles, 63 << 4 | 9, what="cycles above 9")
        await bench.put(address, 0)
    bench.finish()


@cocotb.test()
async def refused_while_armed(dut):
    """An armed commit freezes the shadow bank, COMMIT_BX and ORBIT_LEN until DISARM."""
    bench = await synced(dut)
    reg_map, regs = bench.map, bench.regs
    initial = reset_bank(reg_map)

    crossing = bench.crossing_ahead(PHASES * 2000)
    bx = await bench.arm(crossing)
    await bench.expect(regs.REG_STATUS, ARMED, mask=ARMED, what="armed")
    for register in reg_map.bank:
        value = random_bank_value(register.name, bench.rng)
        await bench.put(reg_map.shadow(register.address), value, error=True, what="while armed")
    await check_bank(bench, "shadow", initial, "after writes while armed")
    await bench.refuse(regs.REG_COMMIT_BX, (bx + 7) % ORBIT_RESET, bx, what="while armed")
    await bench.refuse(regs.REG_ORBIT_LEN, 4000, ORBIT_RESET, what="while armed")
    delay = (await bench.read(regs.REG_DELAY)).data
    moved = delay + (1 << 16) if (delay >> 16) & 0x1F < 31 else delay - (1 << 16)
    await bench.refuse(regs.REG_DELAY, moved, delay, what="ALIGN while armed")
    await bench.expect(regs.REG_STATUS, ARMED | BX_SYNCED, mask=ARMED | BX_SYNCED | 0xF0,
                       what="still armed, epoch 0")

    await bench.put(regs.REG_CONTROL, DISARM, what="disarm")
    await bench.expect(regs.REG_STATUS, status_word(), what="disarmed")
    await bench.put(reg_map.shadow(regs.BK_FRACTION), 17, what="after DISARM")
    await bench.expect(reg_map.shadow(regs.BK_FRACTION), 17)
    await bench.put(regs.REG_COMMIT_BX, 5, what="after DISARM")
    await bench.expect(regs.REG_COMMIT_BX, 5)
    await bench.put(regs.REG_ORBIT_LEN, 4000, what="after DISARM")
    await bench.expect(regs.REG_ORBIT_LEN, 4000)
    bench.finish()


@cocotb.test()
async def refused_while_in_use(dut):
    """After a commit the old bank refuses writes and ARM until its crossings have left."""
    delay = Delay(1, 2, 31, 0)
    bench = await synced(dut, delay=delay)
    reg_map, regs = bench.map, bench.regs
    initial = reset_bank(reg_map)
    first = random_bank(reg_map.bank, bench.rng)
    await write_bank(bench, first)

    crossing = await bench.commit(wait_free=False)
    header = bench.maxima_header(crossing)
    await bench.expect(regs.REG_STATUS, status_word(epoch=1, free=0), mask=0xFF,
                       what="bank in use")
    names = ["MODE", "FRACTION", "LANE_ENABLE", "REMAP3", "ROUTE9", "ADJ7", "PID_LUT15"]
    for name in names:
        value = random_bank_value(name, bench.rng)
        access = await bench.put(reg_map.shadow(reg_map.offset(name)), value, error=True,
                                 what="shadow bank in use")
        if access.last >= header:
            raise AssertionError("the in-use window closed before the test finished")
    access = await bench.put(regs.REG_CONTROL, ARM, error=True, what="ARM while in use")
    await bench.expect(regs.REG_STATUS, status_word(epoch=1, free=0), mask=0xFF,
                       what="ARM refused")
    access = await bench.put(regs.REG_DELAY, Delay(1, 2, 30, 0).pack(), error=True,
                             what="ALIGN while in use")
    if access.last >= header:
        raise AssertionError("the in-use window closed before the test finished")
    await bench.expect(regs.REG_DELAY, delay.pack(), what="after DELAY refused while in use")
    if access.last >= header:
        raise AssertionError("the in-use window closed before the test finished")
    for name in names:
        register = reg_map.bank_by_name[name]
        await bench.expect(reg_map.shadow(register.address), initial[register.address],
                           what="after writes while in use")

    await bench.wait_status(SHADOW_FREE, SHADOW_FREE, bench.free_wait(), "bank free again")
    await bench.put(reg_map.shadow(regs.BK_FRACTION), 33, what="bank free again")
    await bench.expect(reg_map.shadow(regs.BK_FRACTION), 33)
    bench.finish()


# ----------------------------------------------------------------------------
# Byte strobes and wait states
# ----------------------------------------------------------------------------
@cocotb.test()
async def strobe_merge(dut):
    """Bytes with PSTRB low keep their value, and the refusal rules see the merged word."""
    bench = await synced(dut)
    reg_map, regs = bench.map, bench.regs
    shadow = reg_map.shadow

    # plain byte merge
    adj = shadow(regs.BK_ADJ0 + 4 * 3)
    await bench.put(adj, 0x12345678, strobe=0b0101)
    await bench.expect(adj, 0xFF34FF78, what="strobe 0101")
    pid = shadow(regs.BK_PID_LUT0 + 4 * 9)
    await bench.put(pid, 0xAABBCCDD, strobe=0b1010)
    await bench.expect(pid, 0xAA00CC00, what="strobe 1010")
    await bench.put(pid, 0x11223344, strobe=0b0001)
    await bench.expect(pid, 0xAA00CC44, what="strobe 0001")
    await bench.put(pid, 0x55667788, strobe=0)
    await bench.expect(pid, 0xAA00CC44, what="strobe 0000")
    route = shadow(regs.BK_ROUTE0 + 4 * 30)
    await bench.put(route, 0x3F2A1B0C, strobe=0b1100)
    await bench.expect(route, 0x3F2A0000, what="strobe 1100")
    latency = reg_map.lane(6, regs.LANE_LATENCY)
    await bench.put(latency, 0xFFFFFF35, strobe=0b0001)
    await bench.expect(latency, 0x035, what="strobe 0001")
    await bench.put(latency, 0x00000200, strobe=0b0010)
    await bench.expect(latency, 0x235, what="strobe 0010")
    enable = regs.REG_IRQ_ENABLE
    await bench.put(enable, 0xFFFFFF05, strobe=0b0001)
    await bench.expect(enable, 0x5, what="strobe 0001")
    await bench.put(enable, 0)

    # refusal rules on the merged value
    delay = regs.REG_DELAY
    await bench.put(delay, 0x0F000300, strobe=0b0010, what="H_DOWN 3, phase byte not strobed")
    await bench.expect(delay, 0x00040301)
    await bench.refuse(delay, 0x00000500, 0x00040301, strobe=0b0010, what="H_DOWN 5 >= ALIGN 4")
    await bench.put(delay, 0x00080000, strobe=0b0100, what="ALIGN 8")
    await bench.expect(delay, 0x00080301)
    await bench.put(delay, 0x00000500, strobe=0b0010, what="H_DOWN 5 < ALIGN 8")
    await bench.expect(delay, 0x00080501)
    await bench.refuse(delay, 0x0A000000, 0x00080501, strobe=0b1000, what="phase 10")
    await bench.refuse(delay, 0x00000006, 0x00080501, strobe=0b0001, what="H_LEFT 6 > H_DOWN 5")
    await bench.put(delay, 0x09000000, strobe=0b1000, what="phase 9")
    await bench.expect(delay, 0x09080501)
    await bench.put(delay, DELAY_RESET)

    commit_bx = regs.REG_COMMIT_BX
    await bench.put(commit_bx, 0xFFFFFF34, strobe=0b0001)
    await bench.expect(commit_bx, 0x034)
    await bench.put(commit_bx, 0x00000500, strobe=0b0010)
    await bench.expect(commit_bx, 0x534)
    await bench.refuse(commit_bx, 0x00000F00, 0x534, strobe=0b0010, what="merged 0xF34 >= 3564")
    await bench.put(commit_bx, 0)

    mode = shadow(regs.BK_MODE)
    await bench.refuse(mode, 0x00000003, 0, strobe=0b0001, what="chip mode 3")
    await bench.put(mode, 0x00000302, strobe=0b0001, what="chip mode 2, byte 1 not strobed")
    await bench.expect(mode, 0x02)
    slot = shadow(regs.BK_SEL_SLOT0 + 4)
    await bench.put(slot, 0x00310000, strobe=0b0100, what="type 1, count 3")
    await bench.expect(slot, 0x00310000)
    await bench.refuse(slot, 0x00700000, 0x00310000, strobe=0b0100, what="count 7")
    await bench.put(slot, 0x000003FF, strobe=0b0011, what="MIN_ET")
    await bench.expect(slot, 0x003103FF)
    remap = shadow(regs.BK_REMAP0 + 4 * 2)
    await bench.refuse(remap, 0xFFFFFF18, 2, strobe=0b0001, what="lane 24")
    await bench.put(remap, 0xFFFFFF17, strobe=0b0001, what="lane 23")
    await bench.expect(remap, 23)
    bench.finish()


@cocotb.test()
async def wait_states(dut):
    """Random reads and writes over the whole map with the wait states of section 1.3."""
    bench = await synced(dut)
    reg_map, regs = bench.map, bench.regs
    addresses = ([register.address for register in reg_map.globals + reg_map.spy
                  + reg_map.window]
                 + [register.address for lane in reg_map.lanes for register in lane]
                 + [reg_map.shadow(register.address) for register in reg_map.bank]
                 + [reg_map.active(register.address) for register in reg_map.bank]
                 + reg_map.unmapped())
    harmless = {regs.REG_CONTROL, regs.REG_ORBIT_LEN, regs.REG_BCR_OFFSET, regs.REG_DELAY,
                regs.REG_SPY_CTRL}
    for _ in range(300):
        address = bench.rng.choice(addresses)
        if bench.rng.random() < 0.5 and address not in harmless:
            await bench.write(address, bench.rng.getrandbits(32), bench.rng.randrange(16))
        else:
            await bench.read(address)
        await bench.env.cycles(bench.rng.choice((0, 0, 1, 3)))
    bench.check(len(bench.apb.accesses) >= 300, "fewer accesses than planned")
    bench.finish()


# ----------------------------------------------------------------------------
# HCAL match LUT window
# ----------------------------------------------------------------------------
def lut_cells(rng: random.Random, count: int):
    """``count`` distinct (slot, row) pairs."""
    cells = set()
    while len(cells) < count:
        cells.add((rng.randrange(HLUT_SLOTS), rng.randrange(HLUT_ROWS)))
    return sorted(cells)


@cocotb.test()
async def lut_window(dut):
    """LUT rows through both views, byte strobes, the shadow refusal rules and PARITY_INJECT."""
    bench = await synced(dut, orbit=ORBIT_MIN)
    reg_map, regs, rng = bench.map, bench.regs, bench.rng

    def shadow(cell):
        return reg_map.hlut(regs.HLUT_SHADOW_BASE, *cell)

    def active(cell):
        return reg_map.hlut(regs.HLUT_ACTIVE_BASE, *cell)

    cells = lut_cells(rng, 25)
    written = {cell: rng.getrandbits(32) for cell in cells[:24]}
    for cell, value in written.items():
        await bench.put(shadow(cell), value, what="shadow LUT row")
    for cell, value in written.items():
        await bench.expect(shadow(cell), value, what="shadow LUT row read back")
        await bench.expect(active(cell), 0, what="active view before the commit")

    # byte strobes, on a written row and on a row not written since reset
    cell = cells[0]
    await bench.put(shadow(cell), 0xA1B2C3D4, strobe=0b0101)
    written[cell] = (written[cell] & 0xFF00FF00) | 0x00B200D4
    await bench.expect(shadow(cell), written[cell], what="strobe 0101")
    await bench.put(shadow(cell), 0x11223344, strobe=0)
    await bench.expect(shadow(cell), written[cell], what="strobe 0000")
    fresh = cells[24]
    await bench.put(shadow(fresh), 0xCAFEF00D, strobe=0b1000)
    written[fresh] = 0xCA000000
    await bench.expect(shadow(fresh), written[fresh], what="byte write to an unwritten row")

    # the active view is read-only and refuses at once
    access = await bench.put(active(cell), WORD, error=True, what="active view write")
    bench.check(access.waits == WAIT_STATES,
                f"active view write refused after {access.waits} wait states")
    await bench.expect(active(cell), 0, what="after a refused active view write")

    # a commit swaps the views
    await bench.commit()
    for cell, value in written.items():
        await bench.expect(active(cell), value, what="active view after the commit")
        await bench.expect(shadow(cell), 0, what="old bank after the commit")

    # armed, the shadow view refuses full and byte writes
    await bench.arm(bench.crossing_ahead(PHASES * 2000))
    await bench.put(shadow(cell), 0x5A5A5A5A, error=True, what="LUT write while armed")
    await bench.put(shadow(cell), 0x5A5A5A5A, error=True, strobe=0b0011,
                    what="LUT byte write while armed")
    await bench.expect(shadow(cell), 0, what="after LUT writes while armed")

    # a refused LUT write leaves an injection pending, the next LUT write uses it
    await bench.put(regs.REG_CONTROL, PARITY_INJECT)
    await bench.put(shadow(cell), 0x0F0F0F0F, error=True, what="LUT write while armed")
    await bench.expect(regs.REG_STATUS, INJECT_PENDING, mask=INJECT_PENDING,
                       what="injection kept by a refused LUT write")
    await bench.put(regs.REG_CONTROL, DISARM)
    await bench.put(shadow(cell), 0x0F0F0F0F, what="LUT write with injection")
    await bench.expect(regs.REG_STATUS, 0, mask=INJECT_PENDING, what="injection used")
    await bench.expect(shadow(cell), 0x0F0F0F0F, what="match bits kept by the injected parity")

    # in use after the second commit, the old bank refuses LUT writes
    crossing = await bench.commit(wait_free=False)
    header = bench.maxima_header(crossing)
    other = cells[1]
    access = await bench.put(shadow(other), 0x77777777, error=True,
                             what="LUT write while the bank is in use")
    if access.last >= header:
        raise AssertionError("the in-use window closed before the test finished")
    await bench.expect(shadow(other), written[other], what="after a write while in use")
    await bench.wait_status(SHADOW_FREE, SHADOW_FREE, bench.free_wait(), "bank free again")
    await bench.put(shadow(other), 0x77777777, what="bank free again")
    await bench.expect(shadow(other), 0x77777777, what="bank free again")
    await bench.expect(active(other), 0, what="active bank untouched")
    bench.finish()


async def hcal_lookup_traffic(bench: Bench, crossings: int):
    """HCAL traffic and an active bank in which every block makes a lookup in every slot.

    Every tower is 10 and every ECAL maximum has ET 20.
    """
    env, reg_map, regs = bench.env, bench.map, bench.regs
    shadow = reg_map.shadow
    lanes = frames.used_lanes(Mode.HCAL)
    latency = 2
    env.serializer.setup_mode(Mode.HCAL, latencies=latency)
    for lane in lanes:
        await bench.put(reg_map.lane(lane, regs.LANE_LATENCY), latency)
    first = env.timeline.locate(env.cycle)[0] + 1
    for crossing in range(first, first + crossings):
        for lane in lanes:
            word = 20 if lane >= ECAL_LANE0 else 0x0A0A0A0A
            env.serializer.set_payload(lane, crossing, [word] * frames.PAYLOAD_WORDS)
    env.serializer.start(first, first + crossings - 1)

    await bench.put(shadow(regs.BK_MODE), int(Mode.HCAL))
    await bench.put(shadow(regs.BK_LANE_ENABLE), sum(1 << lane for lane in lanes))
    for word in range(ROUTE_WORDS):
        await bench.put(shadow(regs.BK_ROUTE0 + 4 * word), 0x23222120)
    await bench.commit()
    await wait_locked(bench, lanes)
    return first


@cocotb.test()
async def lut_window_under_lookups(dut):
    """Window accesses against HCAL lookups in every block and slot keep the wait-state bound."""
    bench = await synced(dut, orbit=ORBIT_MIN)
    env, reg_map, regs, rng = bench.env, bench.map, bench.regs, bench.rng
    crossings = 120
    first = await hcal_lookup_traffic(bench, crossings)

    # accesses spread over every cycle of the crossing, every slot and both views
    waits = []
    written = {}
    while env.cycle < env.timeline.start(first + crossings - 10):
        slot, row = rng.randrange(HLUT_SLOTS), rng.randrange(HLUT_ROWS)
        choice = rng.randrange(3)
        if choice == 0:
            value = rng.getrandbits(32)
            strobe = rng.choice((0xF, 0xF, 0x3, 0x8))
            address = reg_map.hlut(regs.HLUT_SHADOW_BASE, slot, row)
            access = await bench.put(address, value, strobe=strobe, what="under lookups")
            old = written.get((slot, row), 0)
            mask = sum(0xFF << (8 * byte) for byte in range(4) if strobe >> byte & 1)
            written[(slot, row)] = (old & ~mask) | (value & mask)
        elif choice == 1:
            address = reg_map.hlut(regs.HLUT_SHADOW_BASE, slot, row)
            access = await bench.expect(address, written.get((slot, row), 0),
                                        what="under lookups")
        else:
            address = reg_map.hlut(regs.HLUT_ACTIVE_BASE, slot, row)
            access = await bench.expect(address, 0, what="active view under lookups")
        waits.append(access.waits)
        await env.cycles(rng.randrange(PHASES))

    # the lookups must really have held the RAMs
    bench.check(len(waits) >= 50, f"only {len(waits)} window accesses")
    bench.check(max(waits) >= 9, f"longest wait {max(waits)} cycles, lookups never blocked "
                                 f"an access for eight cycles")
    bench.finish()


@cocotb.test()
async def lut_write_across_commit(dut):
    """A LUT write that waits for a free RAM cycle while a commit fires is refused."""
    bench = await synced(dut, orbit=ORBIT_MIN)
    reg_map, regs = bench.map, bench.regs
    await hcal_lookup_traffic(bench, 200)

    # both banks make lookups, so the RAMs stay busy across every commit
    lanes = frames.used_lanes(Mode.HCAL)
    await bench.put(reg_map.shadow(regs.BK_MODE), int(Mode.HCAL))
    await bench.put(reg_map.shadow(regs.BK_LANE_ENABLE), sum(1 << lane for lane in lanes))
    for word in range(ROUTE_WORDS):
        await bench.put(reg_map.shadow(regs.BK_ROUTE0 + 4 * word), 0x23222120)

    def shadow(cell):
        return reg_map.hlut(regs.HLUT_SHADOW_BASE, *cell)

    def active(cell):
        return reg_map.hlut(regs.HLUT_ACTIVE_BASE, *cell)

    # the first access cycle falls one and three cycles before the commit fires, while the lookups
    # of the last crossings of the old bank hold the RAMs
    for lead, cell in ((1, (1, 5)), (3, (2, 77))):
        await bench.put(shadow(cell), 0x11111111 * (cell[0] + 1), what="before the commit")
        crossing = bench.crossing_ahead(60)
        await bench.arm(crossing)
        fire = bench.fire_cycle(crossing)
        access = await bench.put(shadow(cell), 0x5A5A5A5A, error=True, setup=fire - lead - 1,
                                 what=f"first access cycle {lead} before the commit fires")
        bench.check(access.last > fire,
                    f"write meant to wait across the commit in cycle {fire} completed in cycle "
                    f"{access.last}")
        await bench.wait_status(SHADOW_FREE | ARMED, SHADOW_FREE, bench.free_wait(),
                                "shadow bank free after the commit")
        await bench.expect(active(cell), 0x11111111 * (cell[0] + 1),
                           what="old shadow bank, now active, kept its row")
        await bench.expect(shadow(cell), 0, what="old active bank not written")
    bench.finish()


# ----------------------------------------------------------------------------
# Pulse, clear and interrupt registers
# ----------------------------------------------------------------------------
@cocotb.test()
async def control_pulses(dut):
    """CONTROL and LANE_CTRL read zero, ARM and DISARM, PARITY_INJECT pending until a LUT write."""
    bench = await synced(dut)
    reg_map, regs = bench.map, bench.regs
    control = regs.REG_CONTROL

    crossing = bench.crossing_ahead(PHASES * 2000)
    await bench.arm(crossing)
    await bench.expect(control, 0, what="after ARM")
    await bench.expect(regs.REG_STATUS, status_word(armed=1), mask=ARMED | 0xF0, what="armed")
    await bench.put(control, DISARM, what="disarm")
    await bench.expect(control, 0, what="after DISARM")
    await bench.expect(regs.REG_STATUS, status_word(), what="disarmed")

    await bench.put(control, FAILOVER_CLEAR, what="failover clear")
    await bench.expect(control, 0, what="after FAILOVER_CLEAR")
    await bench.expect(regs.REG_STATUS, status_word(), what="after FAILOVER_CLEAR")
    await bench.put(control, 0, what="no bit set")
    await bench.expect(regs.REG_STATUS, status_word(), what="after a zero write")

    # parity injection waits for the next LUT write
    await bench.put(control, PARITY_INJECT, what="parity inject")
    await bench.expect(control, 0, what="after PARITY_INJECT")
    await bench.expect(regs.REG_STATUS, status_word(pending=1), what="injection pending")
    await bench.put(reg_map.shadow(regs.BK_MODE), 0x01, what="not a LUT write")
    await bench.expect(regs.REG_STATUS, status_word(pending=1), what="after a MODE write")
    await bench.put(reg_map.shadow(regs.BK_PID_LUT0 + 4 * 5), 0x12345678, what="LUT write")
    await bench.expect(regs.REG_STATUS, status_word(pending=0), what="after the LUT write")
    await bench.expect(reg_map.shadow(regs.BK_PID_LUT0 + 4 * 5), 0x12345678,
                       what="flags unchanged by the injected parity")

    for lane in (0, 13, 23):
        await bench.put(reg_map.lane(lane, regs.LANE_CTRL), 1, what="force hunt")
        await bench.expect(reg_map.lane(lane, regs.LANE_CTRL), 0, what="after FORCE_HUNT")
    bench.finish()


def sent_lanes(env: Env, lanes, latency: int):
    """Physical lane l sends logical lane l of ECAL mode at ``latency`` cycles."""
    for lane in range(NUM_LANES):
        env.serializer.setup(lane, lane_id=lane, ftype=frames.input_type(Mode.ECAL, lane) or 0,
                             latency=latency, active=lane in lanes)


async def wait_locked(bench: Bench, lanes, cycles: int = 200):
    end = bench.env.cycle + cycles
    pending = set(lanes)
    while pending and bench.env.cycle < end:
        for lane in sorted(pending):
            access = await bench.read(bench.map.lane(lane, bench.regs.LANE_STATUS))
            if access.data & 0x3 == SYNC_LOCKED:
                pending.discard(lane)
    bench.check(not pending, f"lanes {sorted(pending)} not locked within {cycles} cycles")


@cocotb.test()
async def counters_and_clears(dut):
    """Lane counters count injected errors, any write clears one, COUNTER_CLEAR clears all."""
    bench = await synced(dut)
    env, reg_map, regs = bench.env, bench.map, bench.regs
    lane_reg = reg_map.lane

    # two BCR errors, the first one cleared by a write
    await bench.bad_bcr()
    await env.cycles(2 * PHASES)
    await bench.expect(regs.REG_BCR_ERRORS, 1, what="one BCR error")
    await bench.put(regs.REG_BCR_ERRORS, 0x1234, what="clear")
    await bench.expect(regs.REG_BCR_ERRORS, 0, what="after a write")
    await bench.bad_bcr(phase=1)
    await env.cycles(2 * PHASES)
    await bench.expect(regs.REG_BCR_ERRORS, 1, what="second BCR error")

    # traffic on four lanes
    lanes = [0, 1, 2, 3]
    latency = 3
    sent_lanes(env, lanes, latency)
    for lane in lanes:
        await bench.put(lane_reg(lane, regs.LANE_LATENCY), latency)
    start = env.timeline.locate(env.cycle)[0] + 1
    env.serializer.start(start)
    await wait_locked(bench, lanes)
    for lane in lanes:
        for offset in (regs.LANE_CNT_CRC, regs.LANE_CNT_BX, regs.LANE_CNT_LOCK_LOSS):
            await bench.expect(lane_reg(lane, offset), 0, what="clean traffic")

    # errors on frames still to come
    now = env.timeline.locate(env.cycle)[0] + 3
    crc_frames = [now, now + 3, now + 6]
    for crossing in crc_frames:
        env.serializer.inject(0, crossing, Fault.crc(word=4, bit=7))
    env.serializer.inject(1, now + 1, Fault.bx(delta=1))
    env.serializer.inject(1, now + 5, Fault.bx(delta=-2))
    for crossing in range(now, now + 4):
        env.serializer.inject(2, crossing, Fault.silence())
    env.serializer.inject(3, now + 2, Fault.crc(word=9, bit=0))
    env.serializer.inject(3, now + 8, Fault.bx(delta=3))
    await env.until(env.timeline.start(now + 12))
    await wait_locked(bench, lanes)

    expected = {0: (3, 0, 0), 1: (0, 2, 0), 2: (0, 0, 1), 3: (1, 1, 0)}
    names = ("CNT_CRC", "CNT_BX", "CNT_LOCK_LOSS")
    offsets = (regs.LANE_CNT_CRC, regs.LANE_CNT_BX, regs.LANE_CNT_LOCK_LOSS)
    for lane, counts in expected.items():
        for name, offset, count in zip(names, offsets, counts):
            await bench.expect(lane_reg(lane, offset), count, what=f"{name} after injection")
        await bench.expect(lane_reg(lane, regs.LANE_CNT_FAILOVER), 0, what="failover not built")

    # write clears of one counter each
    await bench.put(lane_reg(0, regs.LANE_CNT_CRC), 0, what="clear with zero")
    await bench.expect(lane_reg(0, regs.LANE_CNT_CRC), 0, what="after a write")
    await bench.put(lane_reg(1, regs.LANE_CNT_BX), WORD, what="clear with ones")
    await bench.expect(lane_reg(1, regs.LANE_CNT_BX), 0, what="after a write")
    await bench.put(lane_reg(3, regs.LANE_CNT_CRC), 0, strobe=0b0001, what="byte write")
    await bench.expect(lane_reg(3, regs.LANE_CNT_CRC), 0, what="after a byte write")
    await bench.expect(lane_reg(3, regs.LANE_CNT_BX), 1, what="other counter kept")
    await bench.expect(lane_reg(2, regs.LANE_CNT_LOCK_LOSS), 1, what="other lane kept")
    await bench.expect(regs.REG_BCR_ERRORS, 1, what="kept by lane clears")

    # FORCE_HUNT drops lock without counting
    await bench.put(lane_reg(3, regs.LANE_CTRL), 1, what="force hunt")
    access = await bench.read(lane_reg(3, regs.LANE_STATUS))
    bench.check(access.data & 0x3 in (SYNC_HUNT, SYNC_CONFIRM),
                f"LANE_STATUS[3] 0x{access.data:08x} right after FORCE_HUNT, expected hunt "
                f"or confirm")
    await wait_locked(bench, [3])
    await bench.expect(lane_reg(3, regs.LANE_CNT_LOCK_LOSS), 0, what="FORCE_HUNT not counted")
    await bench.expect(lane_reg(3, regs.LANE_CNT_CRC), 0, what="FORCE_HUNT not counted")

    # COUNTER_CLEAR clears every lane and BCR_ERRORS
    await bench.put(regs.REG_CONTROL, COUNTER_CLEAR, what="counter clear")
    for lane in range(NUM_LANES):
        for offset in (*offsets, regs.LANE_CNT_FAILOVER):
            await bench.expect(lane_reg(lane, offset), 0, what="after COUNTER_CLEAR")
    await bench.expect(regs.REG_BCR_ERRORS, 0, what="after COUNTER_CLEAR")
    bench.finish()


async def expect_irq(bench: Bench, level: int, what: str):
    """The irq pin from the cycle after the last APB access on, for a few cycles."""
    since = bench.apb.accesses[-1].last + 1
    await bench.env.cycles(3)
    seen = {cycle: bench.irq_trace.get(cycle) for cycle in range(since, bench.env.cycle)}
    wrong = [cycle for cycle, value in seen.items() if value != level]
    bench.check(not wrong, f"irq not {level} in cycles {wrong} after the access completing in "
                           f"cycle {since - 1} ({what})")


@cocotb.test()
async def interrupts(dut):
    """IRQ_STATUS events, W1C clears, IRQ_ENABLE masking and the irq pin."""
    bench = await synced(dut, delay=Delay(2, 3, 5, 0), orbit=ORBIT_MIN)
    env, reg_map, regs = bench.env, bench.map, bench.regs
    irq_status, irq_enable = regs.REG_IRQ_STATUS, regs.REG_IRQ_ENABLE

    for value in (0xF, 0x5, 0xA, 0x0):
        await bench.put(irq_enable, value)
        await bench.expect(irq_enable, value, what="IRQ_ENABLE read back")
    await bench.expect(irq_status, 0, what="no event yet")
    await expect_irq(bench, 0, "no event")

    # commit event
    await bench.commit()
    await bench.expect(irq_status, IRQ_COMMIT, what="after a commit")
    await expect_irq(bench, 0, "COMMIT set, nothing enabled")

    # BCR error event
    await bench.bad_bcr()
    await env.cycles(2 * PHASES)
    await bench.expect(irq_status, IRQ_COMMIT | IRQ_BCR_ERROR, what="after a BCR error")

    # lock loss event
    sent_lanes(env, [0], 0)
    await bench.put(reg_map.lane(0, regs.LANE_LATENCY), 0)
    env.serializer.start(env.timeline.locate(env.cycle)[0] + 1)
    await wait_locked(bench, [0])
    await bench.expect(irq_status, IRQ_COMMIT | IRQ_BCR_ERROR, what="lane locked")
    env.serializer.stop()
    await env.cycles(6 * PHASES)
    await bench.expect(irq_status, IRQ_COMMIT | IRQ_BCR_ERROR | IRQ_LOCK_LOSS,
                       what="after a lock loss")
    await bench.expect(reg_map.lane(0, regs.LANE_CNT_LOCK_LOSS), 1, what="lock loss counted")

    # masking, one bit at a time
    for bit in (IRQ_COMMIT, IRQ_BCR_ERROR, IRQ_LOCK_LOSS, IRQ_PARITY):
        await bench.put(irq_enable, bit)
        await expect_irq(bench, 1 if bit != IRQ_PARITY else 0, f"IRQ_ENABLE 0x{bit:x}")
    await bench.put(irq_enable, IRQ_ALL)
    await expect_irq(bench, 1, "all enabled")

    # W1C
    await bench.put(irq_status, 0, what="zero write")
    await bench.expect(irq_status, IRQ_COMMIT | IRQ_BCR_ERROR | IRQ_LOCK_LOSS,
                       what="after a zero write")
    await bench.put(irq_status, IRQ_BCR_ERROR, what="clear BCR_ERROR")
    await bench.expect(irq_status, IRQ_COMMIT | IRQ_LOCK_LOSS, what="after clearing BCR_ERROR")
    await bench.put(irq_enable, IRQ_BCR_ERROR)
    await expect_irq(bench, 0, "enabled bit cleared")
    await bench.put(irq_enable, IRQ_ALL)
    await expect_irq(bench, 1, "other bits set")
    await bench.put(irq_status, IRQ_COMMIT | IRQ_LOCK_LOSS | IRQ_PARITY, what="clear the rest")
    await bench.expect(irq_status, 0, what="all cleared")
    await expect_irq(bench, 0, "all cleared")
    await bench.expect(reg_map.lane(0, regs.LANE_CNT_LOCK_LOSS), 1, what="kept by the IRQ clear")
    await bench.expect(regs.REG_BCR_ERRORS, 1, what="kept by the IRQ clear")
    bench.finish()


def tower_frame(column_value: int):
    """Lane 0 tower payload with one nonzero tower in row 5."""
    payload = [0] * frames.PAYLOAD_WORDS
    payload[1] = column_value << 8
    return payload


@cocotb.test()
async def parity_interrupt(dut):
    """A LUT entry written with injected parity raises PARITY with its LUT, bank and address."""
    bench = await synced(dut, delay=Delay(2, 3, 5, 0), orbit=ORBIT_MIN)
    env, reg_map, regs = bench.env, bench.map, bench.regs
    shadow = reg_map.shadow

    # bank 1: ECAL, lane 0 only, entries 0 to 15 with inverted parity
    await bench.put(regs.REG_CONTROL, PARITY_INJECT)
    await bench.put(shadow(regs.BK_PID_LUT0), 0x00000001)
    await bench.expect(regs.REG_STATUS, status_word(), what="injection used")
    await bench.put(shadow(regs.BK_LANE_ENABLE), 1)
    await bench.put(regs.REG_IRQ_ENABLE, IRQ_PARITY)
    await bench.commit()
    await bench.expect(regs.REG_PARITY_STATUS, 0, what="no LUT read yet")
    await bench.put(regs.REG_IRQ_STATUS, IRQ_COMMIT)

    sent_lanes(env, [0], 0)
    await bench.put(reg_map.lane(0, regs.LANE_LATENCY), 0)
    first = env.timeline.locate(env.cycle)[0] + 1
    for crossing in range(first, first + 20):
        env.serializer.set_payload(0, crossing, tower_frame(40))
    env.serializer.start(first, first + 19)
    await env.until(bench.maxima_header(first + 12))

    # tower (0, 5) is block 0, address {5, 0}, and no preshower bit is set: LUT address 0
    bank = 1
    parity = 1 | 0 << 1 | bank << 4 | 0 << 8
    await bench.expect(regs.REG_PARITY_STATUS, parity, what="parity error")
    await bench.expect(regs.REG_IRQ_STATUS, IRQ_PARITY, what="parity error")
    await expect_irq(bench, 1, "PARITY enabled")

    # no more LUT reads once the lane stops
    await env.until(bench.maxima_header(first + 24))
    await bench.put(regs.REG_PARITY_STATUS, 0x0000FFFE, what="bit 0 not set")
    await bench.expect(regs.REG_PARITY_STATUS, parity, what="write without bit 0")
    await bench.put(regs.REG_PARITY_STATUS, 1, what="clear")
    await bench.expect(regs.REG_PARITY_STATUS, 0, what="cleared")
    await bench.put(regs.REG_IRQ_STATUS, IRQ_PARITY, what="clear")
    await bench.expect(regs.REG_IRQ_STATUS, IRQ_LOCK_LOSS, what="PARITY cleared, lane 0 stopped")
    await expect_irq(bench, 0, "PARITY cleared")
    bench.finish()


def maxima_word(et: int, address: int, flags: int, x: int = 0, y: int = 0) -> int:
    return et | address << 10 | flags << 16 | (x & 0xF) << 18 | (y & 0xF) << 22


@cocotb.test()
async def hcal_lut_parity(dut):
    """An HCAL lookup with bad parity gives no match and records its slot, bank and row."""
    bench = await synced(dut, delay=Delay(2, 3, 5, 0), orbit=ORBIT_MIN)
    env, reg_map, regs = bench.env, bench.map, bench.regs
    shadow = reg_map.shadow
    lanes = frames.used_lanes(Mode.HCAL)

    # HCAL tower (0, 5) of 40: the block 0 maximum is the 2x2 anchored at (0, 4), ET 40 at
    # address {4, 0} = 32, quadrant {1, 0} = 2. ECAL maximum 0 has ET 25 at address 43
    # (row 65, bit 11) and ECAL maximum 1 has ET 30 at address 7 (row 64, bit 7). All the
    # energy sits in column c and row r + 1 of the anchor, so X = -4 and Y = +4.
    env.serializer.setup_mode(Mode.HCAL, latencies=0)
    first = env.timeline.locate(env.cycle)[0] + 1
    crossings = 60
    for crossing in range(first, first + crossings):
        env.serializer.set_payload(0, crossing, tower_frame(40))
        env.serializer.set_payload(ECAL_LANE0, crossing,
                                   [25 | 43 << 10, 30 | 7 << 10] + [0] * 6)
    env.serializer.start(first, first + crossings - 1)

    def hlut(slot, row):
        return reg_map.hlut(regs.HLUT_SHADOW_BASE, slot, row)

    async def program(slot1_parity_bad: bool):
        await bench.put(shadow(regs.BK_MODE), int(Mode.HCAL))
        await bench.put(shadow(regs.BK_LANE_ENABLE), sum(1 << lane for lane in lanes))
        await bench.put(shadow(regs.BK_ROUTE0 + 4 * 2), 0x00202120)
        await bench.put(hlut(0, 65), 1 << 11)
        await bench.put(hlut(2, 65), ~(1 << 11) & WORD)
        if slot1_parity_bad:
            await bench.put(regs.REG_CONTROL, PARITY_INJECT)
        await bench.put(hlut(1, 64), 1 << 7)

    # bank 1: slot 1 row 64 stored with inverted parity
    await program(True)
    await bench.put(regs.REG_IRQ_ENABLE, IRQ_PARITY)
    crossing = await bench.commit()
    await bench.put(regs.REG_IRQ_STATUS, IRQ_COMMIT)
    await wait_locked(bench, lanes)
    checked = bench.env.timeline.locate(env.cycle)[0] + 1
    await env.until(bench.maxima_header(checked) + 12)

    received = env.monitors[OutLane.MAXIMA].by_bx().get(env.timeline.bx(checked))
    expected = [maxima_word(65, 32, 1, -4, 4)] + [0] * 7
    bench.check(received is not None, f"no maxima frame for crossing {checked}")
    if received is not None:
        bench.check(received.payload == expected and received.frame.degraded == 1,
                    f"bad parity in slot 1: payload {[hex(word) for word in received.payload]} "
                    f"degraded {received.frame.degraded}, expected {[hex(w) for w in expected]} "
                    f"degraded 1")
    parity = 1 | 2 << 1 | 1 << 4 | 64 << 8
    await bench.expect(regs.REG_PARITY_STATUS, parity, what="HCAL slot 1, bank 1, row 64")
    await bench.expect(regs.REG_IRQ_STATUS, IRQ_PARITY, what="HCAL parity error")

    # bank 0: good parity everywhere, slot 1 brings the highest ECAL ET
    await program(False)
    crossing = await bench.commit()
    await bench.put(regs.REG_PARITY_STATUS, 1, what="clear")
    await bench.put(regs.REG_IRQ_STATUS, IRQ_ALL, what="clear")
    checked = crossing + 2
    await env.until(bench.maxima_header(checked) + 12)
    received = env.monitors[OutLane.MAXIMA].by_bx().get(env.timeline.bx(checked))
    expected = [maxima_word(70, 32, 1, -4, 4)] + [0] * 7
    bench.check(received is not None, f"no maxima frame for crossing {checked}")
    if received is not None:
        bench.check(received.payload == expected and received.frame.degraded == 0,
                    f"good parity: payload {[hex(word) for word in received.payload]} "
                    f"degraded {received.frame.degraded}, expected {[hex(w) for w in expected]} "
                    f"degraded 0")
    await bench.expect(regs.REG_PARITY_STATUS, 0, what="no error with good parity")
    bench.finish()


# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
async def busy_state(bench: Bench):
    """Traffic, a committed bank, counters, pending interrupts and an armed commit."""
    env, reg_map, regs = bench.env, bench.map, bench.regs
    await bench.setup_timing(Delay(2, 3, 6, 4), orbit=ORBIT_MIN * 2, offset=17)
    await bench.bcr()
    lanes = frames.used_lanes(Mode.ECAL)
    sent_lanes(env, lanes, 4)
    for lane in lanes:
        await bench.put(reg_map.lane(lane, regs.LANE_LATENCY), 4)
    env.serializer.start(env.timeline.locate(env.cycle)[0] + 1)

    values = random_bank(reg_map.bank, bench.rng)
    values[regs.BK_MODE] = 0
    values[regs.BK_LANE_ENABLE] = sum(1 << lane for lane in lanes)
    values.update({regs.BK_REMAP0 + 4 * lane: lane for lane in range(NUM_LANES)})
    values[regs.BK_OUT_LANE_ID] = 0x1D0B1407
    await write_bank(bench, values)
    await bench.put(regs.REG_IRQ_ENABLE, IRQ_ALL)
    await bench.commit()
    await write_bank(bench, random_bank(reg_map.bank, bench.rng), "second fill")
    now = env.timeline.locate(env.cycle)[0]
    for crossing in (now + 2, now + 4, now + 6):
        env.serializer.inject(5, crossing, Fault.crc(word=2))
    await env.cycles(12 * PHASES)
    await bench.expect(reg_map.lane(5, regs.LANE_CNT_CRC), 3, what="before the reset")

    await bench.arm(bench.crossing_ahead(PHASES * 60))
    await bench.put(regs.REG_CONTROL, PARITY_INJECT)
    await bench.bad_bcr()
    await env.cycles(PHASES)

    # the state really differs from reset
    status = await bench.status()
    bench.check(status.data & ARMED and status.data & INJECT_PENDING,
                f"STATUS 0x{status.data:08x} before the reset, expected armed and pending")
    await bench.expect(regs.REG_BCR_ERRORS, 1, what="before the reset")
    bench.check(int(bench.dut.irq.value) == 1, "irq low before the reset")
    bench.check(len(env.monitors[0].frames) > 5, "no output frames before the reset")


@cocotb.test()
async def reset_mid_traffic(dut):
    """rst_n falls under traffic with an APB write in its access phase."""
    bench = await started(dut)
    env, regs = bench.env, bench.regs
    await busy_state(bench)

    # rst_n falls with the first access cycle of a write
    await bench.apb.begin(True, regs.REG_IRQ_ENABLE, 0x3)
    env.serializer.stop()
    await bench.reset_sequence(40, hold_apb=5)
    bench.check(env.serializer.idle(), "lane words still pending after the reset")

    await check_reset_values(bench)

    # rst_n falls in the completing cycle of a write, which must not take effect
    await bench.setup_timing(orbit=ORBIT_MIN * 3)
    await bench.put(regs.REG_IRQ_ENABLE, 0x6)
    await bench.apb.begin(True, regs.REG_IRQ_ENABLE, 0x9)
    await RisingEdge(dut.clk)
    await bench.reset_sequence(6, hold_apb=1)
    await bench.expect(regs.REG_IRQ_ENABLE, 0, what="write cut by the reset")
    await bench.expect(regs.REG_ORBIT_LEN, ORBIT_RESET, what="after the second reset")
    bench.finish()


async def first_access(bench: Bench, lag: int, write: bool, address: int,
                       value: int = 0) -> Access:
    """rst_n rises for cycle r and an APB setup phase follows in cycle r + lag."""
    env, dut = bench.env, bench.dut
    dut.rst_n.value = 0
    for monitor in env.monitors:
        monitor.reset()
    await env.cycles(6)

    # the edge after cycle r samples rst_n high, and the block leaves reset two cycles later
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.apb.strict = False
    if lag == 0:
        access = await bench.apb.transfer(write, address, value, now=True)
        rise = access.first - 1
    else:
        await ReadOnly()
        rise = env.cycle
        access = await bench.apb.transfer(write, address, value, setup=rise + lag)
    bench.apb.strict = True
    out_of_reset = rise + 1 + RESET_SYNC
    env.reset_release = out_of_reset

    kind = "write" if write else "read"
    early = [cycle for cycle in range(rise, out_of_reset) if bench.pready_trace.get(cycle)]
    bench.check(not early, f"{kind} of {bench.map.name(address)} set up {lag} cycles after "
                           f"rst_n rose in cycle {rise}: PREADY high in cycles {early}, before "
                           f"the block left reset in cycle {out_of_reset}")
    bench.check(out_of_reset <= access.last <= out_of_reset + 3,
                f"{kind} of {bench.map.name(address)} set up {lag} cycles after rst_n rose in "
                f"cycle {rise}: completed in cycle {access.last}, block out of reset from "
                f"cycle {out_of_reset}")
    return access


@cocotb.test()
async def access_after_reset(dut):
    """An access set up as rst_n rises completes once the block is out of reset."""
    bench = await started(dut)
    reg_map, regs = bench.map, bench.regs
    for lag in (0, 1, 2):
        await bench.put(regs.REG_COMMIT_BX, 77)
        access = await first_access(bench, lag, False, regs.REG_COMMIT_BX)
        bench.check((access.data, access.error) == (0, False),
                    f"COMMIT_BX read set up {lag} cycles after rst_n rose: 0x{access.data:08x} "
                    f"PSLVERR {int(access.error)}, expected the reset value 0")

        access = await first_access(bench, lag, False, regs.REG_ID)
        bench.check((access.data, access.error) == (ID_VALUE, False),
                    f"ID read set up {lag} cycles after rst_n rose: 0x{access.data:08x} "
                    f"PSLVERR {int(access.error)}")

        access = await first_access(bench, lag, True, regs.REG_IRQ_ENABLE, 0x9)
        bench.check(not access.error,
                    f"IRQ_ENABLE write set up {lag} cycles after rst_n rose: PSLVERR")
        await bench.expect(regs.REG_IRQ_ENABLE, 0x9, what=f"written {lag} cycles after rst_n rose")

        shadow_mode = reg_map.shadow(regs.BK_MODE)
        access = await first_access(bench, lag, True, shadow_mode, 0x12)
        bench.check(not access.error,
                    f"shadow MODE write set up {lag} cycles after rst_n rose: PSLVERR")
        await bench.expect(shadow_mode, 0x12, what=f"written {lag} cycles after rst_n rose")
        await bench.expect(regs.REG_IRQ_ENABLE, 0, what="cleared by the last reset")

    await bench.reset_sequence(8)
    await check_reset_values(bench)
    bench.finish()


# ----------------------------------------------------------------------------
# Field widths
# ----------------------------------------------------------------------------
def stored_fields(regs) -> List[tuple]:
    """(name, address, written, expected) for every register that stores its fields.

    Each value sets every field to a value the refusal rules accept and every
    bit outside the header's fields to 1, and the read must return exactly the
    fields.
    """
    orbit_max = regs.ORBIT_LEN_MASK
    delay_fields = (regs.DELAY_H_LEFT_MASK | regs.DELAY_H_DOWN_MASK | regs.DELAY_ALIGN_MASK
                    | regs.DELAY_RELEASE_PHASE_MASK)
    delay = (29 << regs.DELAY_H_LEFT_SHIFT | 30 << regs.DELAY_H_DOWN_SHIFT
             | 31 << regs.DELAY_ALIGN_SHIFT | (PHASES - 1) << regs.DELAY_RELEASE_PHASE_SHIFT)
    latency = regs.LANE_LATENCY_CROSSINGS_MASK | (PHASES - 1) << regs.LANE_LATENCY_CYCLES_SHIFT
    latency_fields = regs.LANE_LATENCY_CROSSINGS_MASK | regs.LANE_LATENCY_CYCLES_MASK
    entries = [
        ("ORBIT_LEN", regs.REG_ORBIT_LEN, WORD, orbit_max),
        ("COMMIT_BX", regs.REG_COMMIT_BX, WORD ^ 1, orbit_max - 1),
        ("BCR_OFFSET", regs.REG_BCR_OFFSET, WORD ^ 1, orbit_max - 1),
        ("DELAY", regs.REG_DELAY, delay | (WORD & ~delay_fields), delay),
        ("IRQ_ENABLE", regs.REG_IRQ_ENABLE, WORD, regs.IRQ_ENABLE_MASK),
        ("SPY_TRIGGER_BX", regs.REG_SPY_TRIGGER_BX, WORD, regs.SPY_TRIGGER_BX_MASK),
        ("SPY_POST", regs.REG_SPY_POST, WORD, regs.SPY_POST_MASK),
        ("SPY_INJECT", regs.REG_SPY_INJECT, WORD, regs.SPY_INJECT_MASK),
        ("SPY_ADDR", regs.REG_SPY_ADDR, WORD, regs.SPY_ADDR_ROW_MASK | regs.SPY_ADDR_RAM_MASK),
        ("SPY_CRC_KEEP", regs.REG_SPY_CRC_KEEP, WORD, regs.SPY_CRC_KEEP_MASK),
        ("SPY_GAP", regs.REG_SPY_GAP, WORD, regs.SPY_GAP_FIRST_MASK | regs.SPY_GAP_LAST_MASK
         | regs.SPY_GAP_LANE_MASK | regs.SPY_GAP_ENABLE_MASK),
        ("MON_THRESHOLD", regs.REG_MON_THRESHOLD, WORD, regs.MON_THRESHOLD_MASK),
    ]
    for index in range(regs.SPY_DATA_WORDS):
        entries.append((f"SPY_DATA{index}", regs.REG_SPY_DATA0 + 4 * index, WORD, WORD))
    lane_base = regs.REG_LANE_BASE + regs.LANE_LATENCY
    for lane in range(NUM_LANES):
        entries.append((f"LANE_LATENCY[{lane}]", lane_base + regs.REG_LANE_STRIDE * lane,
                        latency | (WORD & ~latency_fields), latency))

    mode_flags = (regs.BK_MODE_CLUSTER_3X3_MASK | regs.BK_MODE_ERASE_MASK
                  | regs.BK_MODE_MAGNET_POLARITY_MASK | regs.BK_MODE_FAILOVER_EN_MASK)
    mode = regs.CHIP_MODE_SELECTOR << regs.BK_MODE_CHIP_SHIFT | mode_flags
    mode_fields = regs.BK_MODE_CHIP_MASK | mode_flags
    spare = (NUM_LANES - 1) << regs.BK_SPARE_LANE_SHIFT | regs.BK_SPARE_EN_MASK
    spare_fields = regs.BK_SPARE_LANE_MASK | regs.BK_SPARE_EN_MASK
    out_ids = (regs.BK_OUT_LANE_ID_MAXIMA_MASK | regs.BK_OUT_LANE_ID_HALO_DOWN_MASK
               | regs.BK_OUT_LANE_ID_HALO_LEFT_MASK | regs.BK_OUT_LANE_ID_CANDIDATES_MASK)
    slot = (regs.BK_SEL_SLOT_MIN_ET_MASK | regs.TYPE_PI0 << regs.BK_SEL_SLOT_TYPE_SHIFT
            | regs.SEL_SLOT_COUNT_MAX << regs.BK_SEL_SLOT_COUNT_SHIFT)
    slot_fields = (regs.BK_SEL_SLOT_MIN_ET_MASK | regs.BK_SEL_SLOT_TYPE_MASK
                   | regs.BK_SEL_SLOT_COUNT_MASK)
    route_entry = regs.BK_ROUTE_VALID_MASK | regs.BK_ROUTE_INDEX_MASK
    route = sum(route_entry << (regs.BK_ROUTE_SLOT_BITS * index) for index in range(HLUT_SLOTS))
    remap = NUM_LANES - 1
    bank = [
        ("MODE", regs.BK_MODE, mode | (WORD & ~mode_fields), mode),
        ("FRACTION", regs.BK_FRACTION, WORD, regs.BK_FRACTION_MASK),
        ("LANE_ENABLE", regs.BK_LANE_ENABLE, WORD, regs.BK_LANE_ENABLE_MASK),
        ("SPARE", regs.BK_SPARE, spare | (WORD & ~spare_fields), spare),
        ("OUT_LANE_ID", regs.BK_OUT_LANE_ID, WORD, out_ids),
        ("SOURCE_KIND", regs.BK_SOURCE_KIND, WORD, regs.BK_SOURCE_KIND_MASK),
    ]
    bank += [(f"SEL_SLOT{index}", regs.BK_SEL_SLOT0 + 4 * index, slot | (WORD & ~slot_fields),
              slot) for index in range(SEL_SLOTS)]
    pion = regs.BK_PI0_CTRL_MIN_ET_MASK | regs.BK_PI0_CTRL_ENABLE_MASK
    bank += [("PI0_CTRL", regs.BK_PI0_CTRL, WORD, pion),
             ("PI0_MASS_LO", regs.BK_PI0_MASS_LO, WORD, regs.BK_PI0_MASS_LO_MASK),
             ("PI0_MASS_HI", regs.BK_PI0_MASS_HI, WORD, regs.BK_PI0_MASS_HI_MASK)]
    bank += [(f"REMAP{index}", regs.BK_REMAP0 + 4 * index,
              remap | (WORD & ~regs.BK_REMAP_LANE_MASK), remap) for index in range(NUM_LANES)]
    bank += [(f"ROUTE{index}", regs.BK_ROUTE0 + 4 * index, WORD, route)
             for index in range(ROUTE_WORDS)]
    bank += [(f"ADJ{index}", regs.BK_ADJ0 + 4 * index, WORD, regs.BK_ADJ_JOIN_RIGHT_MASK
              | regs.BK_ADJ_JOIN_UP_MASK) for index in range(ADJ_WORDS)]
    bank += [(f"PID_LUT{index}", regs.BK_PID_LUT0 + 4 * index, WORD, WORD)
             for index in range(PID_WORDS)]
    entries += [(f"shadow {name}", regs.BANK_SHADOW_BASE + offset, written, expected)
                for name, offset, written, expected in bank]
    return entries


@cocotb.test()
async def field_widths(dut):
    """Every stored field holds the width of the header, and no other bit is stored."""
    bench = await synced(dut)
    regs = bench.regs
    entries = stored_fields(regs)
    for name, address, written, expected in entries:
        await bench.put(address, written, what=f"{name}, reserved bits set")
        await bench.expect(address, expected, what=f"{name}, fields only")

    # the active bank is untouched until a commit
    for register in bench.map.bank:
        await bench.expect(bench.map.active(register.address), register.reset,
                           what="active view after shadow writes")
    bench.finish()


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "reset_values",
    "unmapped_addresses",
    "bank_views",
    "refused_values",
    "refused_while_armed",
    "refused_while_in_use",
    "strobe_merge",
    "wait_states",
    "lut_window",
    "lut_window_under_lookups",
    "lut_write_across_commit",
    "control_pulses",
    "counters_and_clears",
    "interrupts",
    "parity_interrupt",
    "hcal_lut_parity",
    "reset_mid_traffic",
    "access_after_reset",
    "field_widths",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_registers(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)
