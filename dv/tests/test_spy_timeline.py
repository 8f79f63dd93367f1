# ============================================================================
# test_spy_timeline.py : playback across BCRs and ORBIT_LEN writes
# ============================================================================
from dataclasses import dataclass, field, replace
from typing import Dict, List, Sequence

import cocotb
import pytest

import sim
from model import frames, showers, spy
from model.chip import OutFrame, RESTART_FIRST, RESTART_HALO_LAST, RESTART_MAIN_LAST
from model.config import SetupConfig
from model.frames import FrameType, Mode, OutLane, output_type
from model.lanepath import SetupWrite, Timeline as ModelTimeline, build_frame
from tb import spy as access
from tb.cases import seed_of
from tb.env import BCR_EFFECT, Delay, model_inputs
from tb.monitor import Received
from test_commit_traffic import ARM_LEAD, TrafficRun
from test_registers import PHASES, started
from test_silent_frames import timed_write

# ----------------------------------------------------------------------------
# Setup
# ----------------------------------------------------------------------------
MODULE        = "test_spy_timeline"
PLAYED_LANES  = tuple(range(2, 8))
PLAYED_MASK   = sum(1 << lane for lane in PLAYED_LANES)
ORBIT         = 211
BCR_OFFSET    = 9
STALE_BX      = 0x7A5
LOCK_FRAMES   = 5
SPACING       = 48
LANDINGS      = (-2, -1, 0, 1, 2)
SHORT_ORBIT   = 150
FRAME_WORDS   = frames.FRAME_WORDS
HALO_LANES    = (OutLane.HALO_LEFT, OutLane.HALO_DOWN)
POSITIONS     = tuple(range(FRAME_WORDS))
ROUND_LANDING = (3, -2)
WRITE_LEAD    = 2 * PHASES

# (name, new ORBIT_LEN, lowest and highest BX ID + 1 in the crossing of the write)
ORBIT_WRITES = (
    ("lowered above the BX ID", 150, 20, 100),
    ("lowered below the BX ID", 97, 110, 140),
    ("raised", ORBIT, 20, 80),
)

# The monitors drop the frame in progress when a BCR is driven, and the frames
# in flight when the timeline moves may be cut (section 5.1), so a model frame
# whose header falls from CUT_BEFORE cycles before the pulse to CUT_AFTER
# cycles after it may be missing.
CUT_BEFORE    = FRAME_WORDS - 1
CUT_AFTER     = RESTART_FIRST - 1


# ----------------------------------------------------------------------------
# Judging the output lanes
# ----------------------------------------------------------------------------
@dataclass
class Tally:
    equal: int = 0
    clean: int = 0
    played: int = 0
    flagged: int = 0
    cut: int = 0
    problems: List[str] = field(default_factory=list)


def restart_window(lane: int, pulse: int) -> tuple:
    last = RESTART_HALO_LAST if lane in HALO_LANES else RESTART_MAIN_LAST
    return pulse + RESTART_FIRST, pulse + last


def judge_lanes(expected: Sequence[Dict[int, OutFrame]], received: Sequence[Sequence[Received]],
                pulses: Sequence[int], lane_ids: Dict[int, List[int]], begin: int, end: int,
                played=lambda frame: False) -> Tally:
    """Every frame from ``begin`` to ``end`` against the model's frame in its cycle.

    ``expected[lane]`` maps a header cycle to the model's frame. ``pulses`` are
    the BCRs that move the timeline. A whole frame inside a restart window must
    be flagged and carry its lane ID and type, and every other frame must equal
    the model's, degraded bit included. ``lane_ids`` gives OUT_LANE_ID per epoch.
    """
    tally = Tally()
    for lane in range(len(expected)):
        windows = [restart_window(lane, pulse) for pulse in pulses]
        want = {cycle: frame for cycle, frame in expected[lane].items() if begin <= cycle <= end}
        seen = {item.cycle: item for item in received[lane] if begin <= item.cycle <= end}

        for cycle, item in sorted(seen.items()):
            frame = item.frame
            if any(first <= cycle <= last for first, last in windows):
                ids = lane_ids.get(frame.epoch)
                kind = output_type(Mode.ECAL, lane)
                if not frame.degraded or not item.crc_ok:
                    tally.problems.append(f"lane {lane}, cycle {cycle}: BX {frame.bx} in a "
                                          f"restart window, degraded {int(frame.degraded)}, "
                                          f"CRC good {int(item.crc_ok)}")
                elif ids is None or frame.lane_id != ids[lane] or frame.ftype != kind:
                    tally.problems.append(f"lane {lane}, cycle {cycle}: flagged frame with "
                                          f"lane ID {frame.lane_id} type {int(frame.ftype)} "
                                          f"epoch {frame.epoch}")
                else:
                    tally.flagged += 1
                continue

            model = want.get(cycle)
            if model is None:
                tally.problems.append(f"lane {lane}, cycle {cycle}: BX {frame.bx} where the "
                                      f"model sends no frame")
            elif model.words != item.words:
                part = "payload" if model.words[1:9] != item.words[1:9] else "header"
                tally.problems.append(f"lane {lane}, cycle {cycle}: BX {frame.bx} degraded "
                                      f"{int(frame.degraded)}, model BX {model.bx} degraded "
                                      f"{int(model.degraded)}, {part} differs")
            else:
                tally.equal += 1
                if not model.degraded:
                    tally.clean += 1
                    tally.played += played(model)

        for cycle, model in sorted(want.items()):
            if cycle in seen or any(first <= cycle <= last for first, last in windows):
                continue
            if any(pulse - CUT_BEFORE <= cycle <= pulse + CUT_AFTER for pulse in pulses):
                tally.cut += 1
                continue
            tally.problems.append(f"lane {lane}, cycle {cycle}: no frame where the model sends "
                                  f"BX {model.bx} degraded {int(model.degraded)}")
    return tally


# ----------------------------------------------------------------------------
# Played pattern
# ----------------------------------------------------------------------------
def pattern(rng) -> Dict[int, List[int]]:
    """25 shower frames per played lane, stored with a stale BX ID and a wrong CRC word."""
    stored = {lane: [] for lane in PLAYED_LANES}
    for _ in range(spy.PLAY_ROWS // FRAME_WORDS):
        payloads = showers.crossing_payloads(showers.shower_image(rng))
        for lane in PLAYED_LANES:
            words = frames.Frame(bx=STALE_BX, lane_id=lane, ftype=frames.input_type(Mode.ECAL, lane),
                                 payload=payloads[lane]).words()
            words[-1] ^= 0x1
            stored[lane] += words
    return stored


class PlayRun(TrafficRun):
    """ECAL traffic on every used lane but the played ones, which the spy replaces."""

    def __init__(self, bench, seed: int):
        super().__init__(bench, Mode.ECAL, seed, ORBIT, BCR_OFFSET, natural_bcr=False)
        base = self.delay
        self.delay = Delay(base.h_left + 1, base.h_down + 1, base.align + 1, base.phase)
        self.stored = pattern(self.rng)
        self.play_write = None
        self.first_play = None
        self.bank = None
        self.presented = {}

    def _watch(self, cycle: int):
        # played words meet the receiver after its pin flop, so they belong to the cycle before
        dut = self.env.dut
        data = dut.spy_play_data.value.to_unsigned()
        select, valid = int(dut.spy_play_sel.value), int(dut.spy_play_valid.value)
        self.presented[cycle - 1] = {lane: (select >> lane & 1, valid >> lane & 1,
                                            data >> 32 * lane & frames.WORD_MASK)
                                     for lane in PLAYED_LANES}

    def header_after(self, cycle: int) -> int:
        """First played header cycle at or after ``cycle``. Playback never realigns."""
        return cycle + (self.first_play - cycle) % PHASES

    async def start_playing(self):
        """Lanes, timing, shadow bank and pattern, then playback on the timer from reset."""
        bench, env, regs = self.bench, self.env, self.regs
        # the timer leaves reset one cycle before the environment counts the release
        self.origin = env.reset_release - 1
        env.add_sampler(self._sample)
        env.add_sampler(self._watch)
        await self.setup_lanes(silent=PLAYED_LANES)
        self.bank = self.initial_bank()
        await self.write_shadow(self.bank)

        await access.store_pattern(env, self.stored, spy.PLAY_ROWS)
        await bench.put(regs.REG_SPY_INJECT, PLAYED_MASK, what="inject mask")
        done = await bench.put(regs.REG_SPY_CTRL, regs.SPY_CTRL_PLAYBACK_MASK, what="playback")

        # the timer runs from reset at phase 0 in the release cycle
        self.play_write = done.last - 1
        self.first_play = spy.first_play_cycle(self.play_write,
                                               lambda cycle: (cycle - self.origin) % PHASES)

    async def first_bcr(self, landing: int):
        """First BCR acting ``landing`` cycles after a played header, then traffic and a commit."""
        bench, env = self.bench, self.env
        header = self.header_after(self.first_play + LOCK_FRAMES * FRAME_WORDS)
        while landing == 0 and (header - self.origin) // PHASES % ORBIT == BCR_OFFSET:
            header += FRAME_WORDS
        await bench.bcr(header + landing - BCR_EFFECT)
        env.serializer.start(env.timeline.locate(env.cycle)[0] + 1)
        await env.cycles(3 * PHASES)
        await self.arm(bench.crossing_ahead(ARM_LEAD), self.bank)

    async def bcr_error(self, landing: int) -> int:
        """A BCR that moves the timeline, acting ``landing`` cycles after a played header."""
        env = self.env
        header = self.header_after(env.cycle + 2 * PHASES)
        while not env.moves_timeline(header + landing - BCR_EFFECT):
            header += FRAME_WORDS
        return await self.bench.bcr(header + landing - BCR_EFFECT)

    async def orbit_write(self, orbit: int, position: int) -> int:
        """ORBIT_LEN completing ``position`` cycles after a played header."""
        completes = self.header_after(self.env.cycle + WRITE_LEAD) + position
        return await self.orbit_at(orbit, completes)

    def position_cycle(self, position: int, low: int, high: int, lead: int) -> int:
        """First cycle ``position`` cycles after a played header, at least ``lead`` cycles
        ahead, in a crossing whose BX ID is from ``low`` to ``high - 1``."""
        timeline = self.env.timeline

        def fits(cycle: int) -> bool:
            crossing, _ = timeline.locate(cycle)
            return ((cycle - self.first_play) % FRAME_WORDS == position
                    and low <= timeline.bx(crossing) < high)

        return self.env.next_cycle(fits, lead)

    async def orbit_at(self, orbit: int, completes: int) -> int:
        """ORBIT_LEN for the block and the senders alike.

        The tb timeline takes the new length from the first step in cycle w + 2 or
        later, so a write in phase 9 leaves the step of cycle w + 1 on the old length.
        """
        timeline = self.env.timeline
        done = await timed_write(self, self.regs.REG_ORBIT_LEN, orbit,
                                 SetupWrite(0, orbit_len=orbit), completes)
        timeline.set_orbit(orbit, timeline.locate(done + 1)[0] + 1)
        self.orbit = orbit
        return done

    # ------------------------------------------------------------------------
    # Model
    # ------------------------------------------------------------------------
    def play_into_pins(self):
        """Put the played words on the recorded pins of the played lanes."""
        env = self.env
        origin = self.origin
        setup = SetupConfig(orbit_len=self.start_orbit, bcr_offset=self.start_offset,
                            h_left=self.delay.h_left, h_down=self.delay.h_down,
                            align=self.delay.align, release_phase=self.delay.phase,
                            lane_latency=list(self.latencies))
        words, _, bcr = model_inputs(self.pins, origin, env.cycle - 1, idle=(0, 0, 0))
        writes = [replace(write, cycle=write.cycle - origin) for write in self.setup_writes]
        timeline = ModelTimeline(setup, len(words), bcr, writes)

        def bx_of(cycle):
            return timeline.bx[cycle - origin]

        def phase_of(cycle):
            return timeline.phase[cycle - origin]

        first = spy.first_play_cycle(self.play_write, phase_of)
        self.bench.check(first == self.first_play, f"row 0 played in cycle {first}, "
                         f"{self.first_play} expected from the timer after reset")
        count = env.cycle - first
        orbits = sorted(set(timeline.rx_orbit[max(first - origin - 1, 0):]))

        # The header takes its BX ID modulo the orbit length that its receiver checked with in
        # the cycle before, because the spy's copy takes a write one cycle late.
        wrong = []
        for lane in PLAYED_LANES:
            plays = {orbit: spy.play_lane(self.stored[lane], first, count, bx_of, phase_of,
                                          self.latencies[lane], orbit) for orbit in orbits}
            for cycle in range(first, first + count):
                header = cycle - (cycle - first) % spy.PLAY_ROWS % FRAME_WORDS
                word = plays[timeline.rx_orbit[max(header - origin - 1, 0)]][cycle]
                if self.presented.get(cycle, {}).get(lane) != (1, 1, word):
                    wrong.append((cycle, lane, (cycle - first) % spy.PLAY_ROWS, hex(word),
                                  self.presented.get(cycle, {}).get(lane)))
                data, valid, pulse = self.pins.get(cycle, (0, 0, 0))[:3]
                data = data & ~(frames.WORD_MASK << 32 * lane) | word << 32 * lane
                self.pins[cycle] = (data, valid | 1 << lane, pulse)
        wrong.sort()
        self.bench.check(not wrong, f"{len(wrong)} played words differ from the model, "
                         f"(cycle, lane, row, model, presented) {wrong[:12]}")

    def judge(self) -> Tally:
        env, origin = self.env, self.origin
        self.play_into_pins()
        self.run_model()
        expected = [{frame.header_cycle + origin: frame for frame in lane_frames}
                    for lane_frames in self.result.frames]
        pulses = [pulse + origin for pulse in self.result.timeline.jumps]
        lane_ids = {epoch: bank.out_lane_id for epoch, bank in enumerate(self.banks)}

        def played(frame):
            rel = frame.release
            return rel is not None and any(any(rel.lanes[lane]) for lane in PLAYED_LANES)

        return judge_lanes(expected, [monitor.frames for monitor in env.monitors], pulses,
                           lane_ids, pulses[0] + RESTART_FIRST, env.cycle - FRAME_WORDS - 1,
                           played)


# ----------------------------------------------------------------------------
# Scenario
# ----------------------------------------------------------------------------
async def play_through(dut, name: str, first_landing: int, landings: Sequence[int],
                       position: int):
    """Playback from reset through a first BCR, BCR errors and two ORBIT_LEN writes.

    A landing counts the cycles from a played header to the cycle in which the
    restart acts (phase 0 of the moved timeline). The ORBIT_LEN writes complete
    ``position`` cycles after a played header, the first above the BX ID and
    the second below it.
    """
    bench = await started(dut, seed_of(MODULE, name))
    run = PlayRun(bench, seed_of(MODULE, name))
    env, regs = run.env, run.regs
    await run.start_playing()
    await run.first_bcr(first_landing)
    await env.cycles(SPACING * PHASES)

    for landing in landings:
        await run.bcr_error(landing)
        await env.cycles(SPACING * PHASES)

    await run.orbit_write(SHORT_ORBIT, position)
    await env.cycles(SPACING * PHASES)
    bx = env.timeline.bx(env.timeline.locate(env.cycle + 3 * PHASES)[0])
    bench.check(bx > 64 + 4, f"BX {bx} too low for an ORBIT_LEN below it")
    await run.orbit_write(64 + (bx - 64) // 2, position)
    await env.cycles(SPACING * PHASES)
    await close_run(run, name, len(landings))


async def orbit_rounds(dut, name: str, position: int):
    """Playback through a first BCR and one BCR error, with three ORBIT_LEN writes after each
    completing ``position`` cycles after a played header.

    The two restarts put the played headers at different timer phases, so every
    position is written at two phases.
    """
    bench = await started(dut, seed_of(MODULE, name))
    run = PlayRun(bench, seed_of(MODULE, name))
    env = run.env
    await run.start_playing()

    for index, landing in enumerate(ROUND_LANDING):
        if index == 0:
            await run.first_bcr(landing)
        else:
            await run.bcr_error(landing)
        await env.cycles(SPACING * PHASES)

        for label, orbit, low, high in ORBIT_WRITES:
            completes = run.position_cycle(position, low, high, WRITE_LEAD)
            crossing, phase = env.timeline.locate(completes)
            bx = env.timeline.bx(crossing)
            main_bx = env.timeline.bx(crossing - run.delay.align)
            offset = env.schedule_offset(completes)
            env.dut._log.info(f"ORBIT_LEN {run.orbit} to {orbit}, {label}, at played position "
                              f"{position}, phase {phase}, schedule offset {offset}, BX {bx}, "
                              f"main BX {main_bx}")

            # the timer, receivers and spy subtract the new length only once
            bench.check(2 * orbit > max(bx, main_bx),
                        f"ORBIT_LEN {orbit} at BX {bx}, main BX {main_bx}, is at or below half")

            await run.orbit_at(orbit, completes)
            await env.cycles(SPACING * PHASES)

    await close_run(run, name, len(ROUND_LANDING) - 1)


async def close_run(run: PlayRun, name: str, bcr_errors: int):
    """Counters and lock, then every frame and played word against the models."""
    bench, env, regs = run.bench, run.env, run.regs
    run.running = False

    await bench.expect(regs.REG_BCR_ERRORS, bcr_errors, what="one error per moving BCR")
    for lane in PLAYED_LANES:
        await bench.expect(bench.map.lane(lane, regs.LANE_STATUS), 2, mask=3,
                           what=f"lane {lane} locked on the pattern")

    tally = run.judge()
    env.dut._log.info(f"{name}: {tally.equal} frames equal to the model, {tally.clean} of them "
                      f"clean and {tally.played} clean with played data, {tally.flagged} "
                      f"flagged in restart windows, {tally.cut} cut, {len(tally.problems)} "
                      "problems")
    for text in tally.problems[:30]:
        bench.note(text)
    for cycle, text in env.monitor_errors()[:8]:
        bench.note(f"monitor, cycle {cycle}: {text}")
    bench.check(tally.played >= 200, f"only {tally.played} clean frames with played data")
    bench.check(tally.flagged >= 5 * (bcr_errors + 1),
                f"only {tally.flagged} flagged frames in restart windows")
    bench.finish()


@cocotb.test()
async def first_bcr_on_header(dut):
    """First BCR acting on a played header, BCR errors from two before to two after."""
    await play_through(dut, "first_bcr_on_header", 0, LANDINGS, 0)


@cocotb.test()
async def first_bcr_after_header(dut):
    """First BCR acting one cycle after a played header, ORBIT_LEN on the CRC word."""
    await play_through(dut, "first_bcr_after_header", 1, LANDINGS[::-1], FRAME_WORDS - 1)


@cocotb.test()
async def first_bcr_before_header(dut):
    """First BCR acting two cycles before a played header, ORBIT_LEN within the payload."""
    await play_through(dut, "first_bcr_before_header", -2, LANDINGS[2:] + LANDINGS[:2], 4)


def position_name(position: int) -> str:
    return f"orbit_at_position_{position}"


def _position_case(position: int):
    async def case(dut):
        await orbit_rounds(dut, position_name(position), position)

    where = {0: "on a played header", FRAME_WORDS - 1: "on the CRC word, the cycle before a header"}
    case.__name__ = case.__qualname__ = position_name(position)
    case.__doc__ = (f"ORBIT_LEN lowered above and below the BX ID and raised, "
                    f"{where.get(position, f'on payload word {position}')}, at two timer phases.")
    return cocotb.test()(case)


for _position in POSITIONS:
    globals()[position_name(_position)] = _position_case(_position)


# ----------------------------------------------------------------------------
# Checks of the judge
# ----------------------------------------------------------------------------
def probe_frames(degraded: int = 0) -> tuple:
    payload = [0x155 << 10 | 0x3F] + [0] * 7
    words = build_frame(40, 6, FrameType.MAXIMA, payload, degraded, 1)
    model = OutFrame(lane=OutLane.MAXIMA, header_cycle=300, words=words, bx=40,
                     frame_type=FrameType.MAXIMA, degraded=bool(degraded), epoch=1)
    return model, Received(300, frames.parse_frame(words).frame, True, words)


def probe_judge(model, item, pulses=()) -> Tally:
    expected = [{}, {}, {}, {}]
    received = [[], [], [], []]
    if model is not None:
        expected[OutLane.MAXIMA][model.header_cycle] = model
    if item is not None:
        received[OutLane.MAXIMA].append(item)
    return judge_lanes(expected, received, pulses, {1: [6, 6, 6, 6]}, 0, 1000)


def test_judge_passes_equal_frame():
    model, item = probe_frames()
    tally = probe_judge(model, item)
    assert tally.problems == [] and tally.clean == 1


def test_judge_catches_wrong_or_missing_frame():
    model, item = probe_frames()
    words = list(item.words)
    words[2] ^= 1 << 3
    wrong = Received(item.cycle, frames.parse_frame(words).frame, True, words)
    assert len(probe_judge(model, wrong).problems) == 1
    flagged_model, _ = probe_frames(degraded=1)
    assert len(probe_judge(flagged_model, item).problems) == 1
    assert len(probe_judge(model, None).problems) == 1
    assert len(probe_judge(None, item).problems) == 1


def test_judge_catches_clean_frame_in_window():
    _, item = probe_frames()
    pulse = item.cycle - RESTART_FIRST
    assert len(probe_judge(None, item, [pulse]).problems) == 1
    _, flagged = probe_frames(degraded=1)
    assert probe_judge(None, flagged, [pulse]).problems == []


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "first_bcr_on_header",
    "first_bcr_after_header",
    "first_bcr_before_header",
] + [position_name(position) for position in POSITIONS]


@pytest.mark.parametrize("testcase", TESTS)
def test_spy_timeline(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)
