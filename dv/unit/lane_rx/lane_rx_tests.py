# ============================================================================
# lane_rx_tests.py : cocotb tests of epc_lane_rx
# ============================================================================
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from bench import (CLEAR_BX, CLEAR_CRC, CLEAR_LOCK, CLOCK_PS, PHASES, Bench, default_setup,
                   frame_at, locked_from, valid_cycles)
from model.lanepath import (CNT_MAX, CONFIRM, HUNT, LOCKED, MARKER, SLOTS, build_frame,
                            frame_crc, header_word, latency_register)
from tb.cases import seed_of


# The receiver takes the PHY word through one input register, so the sync
# state of a pin cycle shows at the port one cycle later.
STATE_LAG = 1


def start_clock(dut):
    Clock(dut.clk, CLOCK_PS, unit="ps").start()


def checked(bench):
    """Model comparison, with the sync state at its own lag."""
    trace = bench.check()
    lag = bench.state_lag
    assert lag == STATE_LAG, f"sync state trails the model by {lag} cycles, not {STATE_LAG}"
    return trace


def flip(words, index, bit):
    words = list(words)
    words[index] ^= 1 << bit
    return words


def with_marker(words, marker):
    words = list(words)
    words[0] = (words[0] & 0x01FFFFFF) | (marker << 25)
    return words


def with_bx(words, bx, fix_crc=True):
    words = list(words)
    words[0] = (words[0] & ~(0xFFF << 13)) | ((bx & 0xFFF) << 13)
    if fix_crc:
        words[9] = frame_crc(words[:9])
    return words


def first_phase(bench, after, phase):
    """First cycle at or after ``after`` with the given timer phase."""
    for t in range(after, bench.cycles):
        if bench.timeline.phase[t] == phase:
            return t
    raise ValueError("no such cycle")


def quiet_garbage(rng, count):
    """Valid words that never carry the marker."""
    words = []
    for _ in range(count):
        word = rng.getrandbits(32)
        if word >> 25 == MARKER:
            word ^= 1 << 31
        words.append(word)
    return words


# ----------------------------------------------------------------------------
# Frame sync
# ----------------------------------------------------------------------------
@cocotb.test()
async def sync_hunt_confirm_lock(dut):
    """Lock after two good frames, and every way of falling back to hunt while confirming."""
    start_clock(dut)
    rng = random.Random(seed_of("lane_rx_tests", "sync_hunt_confirm_lock"))

    # after garbage, the third frame is the first one written
    bench = Bench(dut, default_setup(), 200)
    bench.put(10, quiet_garbage(rng, 10))
    bench.stream(30, 15)
    await bench.run()
    trace = checked(bench)
    assert locked_from(trace) == 50 and trace.state[31] == CONFIRM
    assert frame_at(trace, 50).accepted and frame_at(trace, 40) is None

    # a lone marker word fails on the first invalid word
    bench = Bench(dut, default_setup(), 200)
    bench.put(10, [header_word(0, 5, 1)])
    bench.stream(30, 15)
    await bench.run()
    trace = checked(bench)
    assert trace.state[11] == CONFIRM and trace.state[12] == HUNT
    assert locked_from(trace) == 50

    # bad CRC in the candidate frame, then in the second frame
    for bad, lock in ((30, 60), (40, 70)):
        bench = Bench(dut, default_setup(), 220)
        bench.stream(30, 16)
        bench.put(bad, flip(bench.frame(bad), 4, 7))
        await bench.run()
        trace = checked(bench)
        assert locked_from(trace) == lock, f"CRC error at {bad}: lock at {locked_from(trace)}"

    # second header without the marker
    bench = Bench(dut, default_setup(), 220)
    bench.stream(30, 16)
    bench.put(40, with_marker(bench.frame(40), 0x58))
    await bench.run()
    trace = checked(bench)
    assert trace.state[41] == HUNT and locked_from(trace) == 70

    # a marker pattern inside a payload word starts a false candidate
    bench = Bench(dut, default_setup(), 220)
    bench.stream(20, 17)
    words = bench.frame(20)
    words[6] = (MARKER << 25) | 0x123456
    words[9] = frame_crc(words[:9])
    bench.put(25, words[5:])
    bench.valid[20:25] = [0] * 5
    await bench.run()
    trace = checked(bench)
    assert trace.state[27] == CONFIRM and locked_from(trace) == 60


@cocotb.test()
async def lock_loss_after_four_misses(dut):
    """Three missed markers keep the lock, the fourth loses it."""
    start_clock(dut)

    bench = Bench(dut, default_setup(), 320)
    bench.stream(30, 27)
    bench.valid[80] = 0
    bench.put(90, with_marker(bench.frame(90), 0x58))
    bench.put(100, [0] * 10, [0] * 10)
    for start in (130, 140, 150, 160):
        bench.put(start, [0] * 10, [0] * 10)
    bench.put(140, with_marker(bench.frame(140), 0x19), [1] * 10)
    await bench.run()
    trace = checked(bench)
    assert all(state == LOCKED for state in trace.state[50:161])
    assert trace.lock_events == [160] and trace.state[161] == HUNT
    assert locked_from(trace, 161) == 190 and frame_at(trace, 190).accepted
    assert not trace.crc_events

    # misses that are not consecutive never lose the lock
    bench = Bench(dut, default_setup(), 260)
    bench.stream(30, 22)
    for start in (80, 90, 100, 120, 130, 140):
        bench.valid[start] = 0
    await bench.run()
    trace = checked(bench)
    assert not trace.lock_events and all(s == LOCKED for s in trace.state[50:])


@cocotb.test()
async def force_hunt(dut):
    """FORCE_HUNT drops the frame of the PHY word one cycle before the strobe, uncounted, and
    hunts from the strobe cycle's word, locked or confirming."""
    start_clock(dut)

    bench = Bench(dut, default_setup(), 260)
    bench.stream(30, 22)
    bench.put(60, flip(bench.frame(60), 9, 0))
    bench.force_hunt |= {65, 95, 112}
    await bench.run()
    trace = checked(bench)
    assert trace.state[66] == HUNT and not trace.crc_events
    assert trace.state[96] == HUNT and trace.state[113] == HUNT
    assert locked_from(trace, 113) == 140 and frame_at(trace, 140).accepted


# ----------------------------------------------------------------------------
# CRC, valid and marker errors
# ----------------------------------------------------------------------------
@cocotb.test()
async def crc_error_every_word(dut):
    """A flipped bit in any word fails the frame and counts once."""
    start_clock(dut)

    bench = Bench(dut, default_setup(), 320)
    bench.stream(30, 28)
    faulty = []
    for word in range(10):
        start = 60 + 20 * word
        bit = 0 if word == 0 else (7 * word + 3) % 32
        bench.put(start, flip(bench.frame(start), word, bit))
        faulty.append(start)
    # a header BX bit, which also fails the latency check
    bench.put(270, flip(bench.frame(270), 0, 13))
    await bench.run()
    trace = checked(bench)
    assert len(trace.crc_events) == 11 and len(trace.bx_events) == 1
    for start in faulty:
        frame = frame_at(trace, start)
        assert frame.accepted and frame.crc_good is False
    assert frame_at(trace, 70).crc_good and valid_cycles(trace, frame_at(trace, 70).slot)


@cocotb.test()
async def valid_drop_every_word(dut):
    """phy_valid low on any word: a missed marker on the header, a CRC error elsewhere."""
    start_clock(dut)

    bench = Bench(dut, default_setup(), 300)
    bench.stream(30, 26)
    for word in range(10):
        bench.valid[60 + 20 * word + word] = 0
    await bench.run()
    trace = checked(bench)
    assert len(trace.crc_events) == 9 and not trace.lock_events
    assert frame_at(trace, 60) is None

    # while confirming, any invalid word returns to hunt
    for position in range(1, 20):
        bench = Bench(dut, default_setup(), 130)
        bench.stream(30, 10)
        bench.valid[30 + position] = 0
        await bench.run()
        trace = checked(bench)
        expected = 60 if position < PHASES else 70
        assert locked_from(trace) == expected, f"drop at {position}: lock {locked_from(trace)}"


@cocotb.test()
async def marker_errors(dut):
    """Each single-bit marker error is a missed marker."""
    start_clock(dut)

    bench = Bench(dut, default_setup(), 300)
    bench.stream(30, 26)
    markers = [MARKER ^ (1 << bit) for bit in range(7)]
    starts = [60, 70, 80, 100, 110, 120, 130]
    for start, marker in zip(starts, markers):
        bench.put(start, with_marker(bench.frame(start), marker))
    await bench.run()
    trace = checked(bench)
    assert trace.lock_events == [130] and not trace.crc_events
    assert all(frame_at(trace, start) is None for start in starts)


# ----------------------------------------------------------------------------
# Header checks
# ----------------------------------------------------------------------------
LATENCY_CASES = [
    # (crossings q, cycles r, header phase f, orbit, BCR offset)
    (0, 0, 0, 3564, 100),
    (0, 5, 4, 3564, 100),
    (0, 5, 5, 3564, 100),
    (2, 9, 9, 3564, 100),
    (2, 9, 8, 3564, 100),
    (63, 9, 0, 3564, 3562),
    (1, 1, 0, 64, 60),
    (5, 0, 7, 64, 62),
    (7, 4, 2, 100, 97),
    # below the register's range, where the tag address still follows the slot
    (2, 3, 1, 40, 38),
]


@cocotb.test()
async def bx_latency_check(dut):
    """Only the BX ID of the arrival time minus the lane latency is accepted."""
    start_clock(dut)
    wrapped = 0

    for q, r, phase, orbit, offset in LATENCY_CASES:
        latency = PHASES * q + r
        borrow = 1 if phase < r else 0
        align = 4 + q + borrow + (1 if phase >= 8 else 0)
        setup = default_setup(latency, orbit_len=orbit, bcr_offset=offset, align=align)
        bench = Bench(dut, setup, 200)
        first = first_phase(bench, 20, phase)
        starts = bench.stream(first, 14)
        good = starts[3:]
        for start, delta in ((starts[4], 1), (starts[6], -1), (starts[8], 2)):
            wrong = (bench.expected_bx(start) + delta) % orbit
            bench.put(start, with_bx(bench.frame(start), wrong))
            good.remove(start)
        await bench.run()
        trace = checked(bench)

        case = f"q {q} r {r} phase {phase}"
        for start in starts[3:]:
            frame = frame_at(trace, start)
            assert frame.accepted == (start in good), f"{case}: header at {start}"
            assert frame.accepted or frame.latency_ok is False
            if start in good:
                local = bench.timeline.bx[start]
                assert frame.bx == (local - q - borrow) % orbit
                wrapped += local - q - borrow < 0
        assert len(trace.bx_events) == 3, case
    assert wrapped, "no case wrapped around the orbit"


@cocotb.test()
async def window_boundaries(dut):
    """Distances 0 and 32 are refused, 1 is accepted but never valid, 2 and 31 are released."""
    start_clock(dut)

    for distance in (0, 1, 2, 31, 32):
        bench = Bench(dut, default_setup(0, align=distance), 160)
        starts = bench.stream(first_phase(bench, 20, 3), 12)
        await bench.run()
        trace = checked(bench)

        for start in starts[2:10]:
            frame = frame_at(trace, start)
            assert frame.distance == distance, f"distance {frame.distance}"
            assert frame.accepted == (1 <= distance <= 31)
            if frame.accepted:
                seen = [c for c in valid_cycles(trace, frame.slot)
                        if frame.header_cycle + 14 <= c <= frame.header_cycle + 24]
                assert bool(seen) == (distance >= 2), f"distance {distance}: valid {seen}"
        refused = 0 if 1 <= distance <= 31 else 10
        assert len(trace.bx_events) == refused


@cocotb.test()
async def pending_and_main_clear(dut):
    """A slot is valid only when its CRC word is five cycles ahead of its main check."""
    start_clock(dut)

    # (release phase, distance, cycles the slot is seen valid)
    for release, distance, visible in ((2, 1, 0), (3, 2, 0), (4, 2, 1), (5, 2, 2)):
        bench = Bench(dut, default_setup(0, align=1, release_phase=release), 160)
        starts = bench.stream(first_phase(bench, 20, 0), 12)
        await bench.run()
        trace = checked(bench)

        for start in starts[2:10]:
            frame = frame_at(trace, start)
            assert frame.accepted and frame.distance == distance
            seen = [c for c in valid_cycles(trace, frame.slot) if start < c <= start + 30]
            assert len(seen) == visible, f"release phase {release}: valid in {seen}"
            if visible:
                assert seen[0] == start + 9 + 5


@cocotb.test()
async def refused_headers_write_nothing(dut):
    """Headers refused by either rule leave every slot and both RAMs alone."""
    start_clock(dut)

    bench = Bench(dut, default_setup(3, align=6), 330)
    starts = bench.stream(first_phase(bench, 20, 3), 30)

    # the previous crossing's BX, whose slot is valid, with and without a good CRC
    bench.put(starts[5], with_bx(bench.frame(starts[5]), bench.expected_bx(starts[5]) - 1))
    bench.put(starts[8], with_bx(bench.frame(starts[8]), bench.expected_bx(starts[8]) - 1,
                                 fix_crc=False))

    # latency moved by 40 crossings: the BX passes but lies outside the window
    bench.set_latency(starts[12] - 3, 403)
    bench.set_latency(starts[16] - 3, 3)
    for start in starts[12:16]:
        bench.put(start, bench.frame(start, bx=bench.expected_bx(start, 403)))
    await bench.run()
    trace = checked(bench)

    refused = [starts[5], starts[8], *starts[12:16]]
    for start in refused:
        assert not frame_at(trace, start).accepted
    assert len(trace.bx_events) == 6 and len(trace.crc_events) == 1
    previous = frame_at(trace, starts[4])
    assert previous.accepted and valid_cycles(trace, previous.slot)


@cocotb.test()
async def tags_and_rows(dut):
    """Random header fields and payloads land in the tag RAM and buffer rows of their slot."""
    start_clock(dut)
    rng = random.Random(seed_of("lane_rx_tests", "tags_and_rows"))

    for align in (3, 17, 31):
        bench = Bench(dut, default_setup(13, align=align + 1), 900)
        first = first_phase(bench, 20, 3)
        for k in range(86):
            start = first + PHASES * k
            payload = [rng.getrandbits(32) for _ in range(8)]
            bench.put(start, bench.frame(start, lane=rng.randrange(32),
                                         frame_type=rng.randrange(8), payload=payload,
                                         degraded=rng.randrange(2), epoch=rng.randrange(16)))
        await bench.run()
        trace = checked(bench)
        slots = {frame.slot for frame in trace.frames if frame.accepted}
        assert len(slots) == SLOTS, f"align {align}: slots {sorted(slots)}"


@cocotb.test()
async def lane_status_latency(dut):
    """The observed latency reads back in the LANE_LATENCY layout."""
    start_clock(dut)

    for latency, phase in ((23, 3), (0, 0), (49, 9), (96, 6)):
        q, r = divmod(latency, PHASES)
        bench = Bench(dut, default_setup(latency, align=q + 4), 200)
        starts = bench.stream(first_phase(bench, 20, phase), 15)
        mismatch = starts[9]
        delta = 1 if q else -1
        bench.put(mismatch, with_bx(bench.frame(mismatch), bench.expected_bx(mismatch) + delta))
        await bench.run()
        checked(bench)

        after_good = bench.record.latency[starts[8] + 8]
        assert after_good == latency_register(latency), f"status {after_good:04x}"
        after_mismatch = bench.record.latency[mismatch + 8]
        assert after_mismatch == latency_register(latency - PHASES * delta)


# ----------------------------------------------------------------------------
# Counters
# ----------------------------------------------------------------------------
@cocotb.test()
async def counter_clear(dut):
    """Each clear bit zeroes its own counter, which then counts again."""
    start_clock(dut)

    bench = Bench(dut, default_setup(), 720)
    bench.stream(30, 10)
    bench.put(60, flip(bench.frame(60), 3, 3))
    bench.put(80, flip(bench.frame(80), 9, 9))
    bench.put(100, with_bx(bench.frame(100), bench.expected_bx(100) + 3))
    bench.put(120, with_bx(bench.frame(120), bench.expected_bx(120) + 3))
    bench.stream(170, 8)
    bench.stream(290, 40)
    bench.put(500, flip(bench.frame(500), 2, 2))
    bench.put(520, with_bx(bench.frame(520), bench.expected_bx(520) + 5))
    bench.force_hunt.add(545)
    for start in [*range(560, 600, 10), *range(650, 690, 10)]:
        bench.put(start, [0] * 10, [0] * 10)
    bench.clear(405, CLEAR_CRC)
    bench.clear(425, CLEAR_BX)
    bench.clear(445, CLEAR_LOCK)
    await bench.run()
    trace = checked(bench)

    record = bench.record
    assert (record.cnt_crc[400], record.cnt_bx[400], record.cnt_lock[400]) == (2, 2, 2)
    assert (record.cnt_crc[415], record.cnt_bx[415], record.cnt_lock[415]) == (0, 2, 2)
    assert (record.cnt_crc[435], record.cnt_bx[435], record.cnt_lock[435]) == (0, 0, 2)
    assert (record.cnt_crc[455], record.cnt_bx[455], record.cnt_lock[455]) == (0, 0, 0)

    # one more event of each kind after the clears
    assert (record.cnt_crc[700], record.cnt_bx[700], record.cnt_lock[700]) == (1, 1, 1)
    assert trace.lock_events == [160, 280, 680]


async def hold(dut, cycles):
    """Wait ``cycles`` rising edges. The timer ends between edges to avoid a race with one."""
    await Timer(cycles * CLOCK_PS - CLOCK_PS // 2, unit="ps")
    await RisingEdge(dut.clk)


@cocotb.test()
async def counter_saturation(dut):
    """All three counters stop at 0xFFFF and clear back to zero."""
    start_clock(dut)
    bench = Bench(dut, default_setup(), 0)
    await bench.reset()

    # a static timer under which BX 200 passes both header checks
    dut.bxt_bx_i.value = 200
    dut.bxt_phase_i.value = 5
    dut.bxt_offset_i.value = 5
    dut.bxt_main_bx_i.value = 190
    dut.bxt_main_seq_i.value = 0

    # frames with one repeated payload word, so each takes three writes
    fill = 0x0F0F0F0F
    good = build_frame(200, 5, 1, [fill] * 8)
    bad = header_word(201, 5, 1)

    async def read():
        await RisingEdge(dut.clk)
        await ReadOnly()
        return (int(dut.rx_cnt_crc_o.value), int(dut.rx_cnt_bx_o.value),
                int(dut.rx_cnt_lock_o.value), int(dut.rx_sync_state_o.value))

    async def send(count):
        await RisingEdge(dut.clk)
        dut.phy_valid_i.value = 1
        for _ in range(count):
            dut.phy_data_i.value = good[0]
            await RisingEdge(dut.clk)
            dut.phy_data_i.value = fill
            await hold(dut, PHASES - 2)
            dut.phy_data_i.value = good[9]
            await RisingEdge(dut.clk)
        dut.phy_valid_i.value = 0

    async def bad_frames(count):
        """Lock, then headers failing the latency check with CRC words failing too."""
        await send(3)
        dut.phy_valid_i.value = 1
        dut.phy_data_i.value = bad
        await hold(dut, PHASES * count)
        dut.phy_valid_i.value = 0
        await hold(dut, 6 * PHASES)

    await bad_frames(CNT_MAX - 5)
    crc, bx, lock, _ = await read()
    assert (crc, bx, lock) == (CNT_MAX - 5, CNT_MAX - 5, 1), f"counters {crc} {bx} {lock}"

    await bad_frames(20)
    crc, bx, lock, _ = await read()
    assert (crc, bx, lock) == (CNT_MAX, CNT_MAX, 2), f"counters {crc} {bx} {lock}"

    # lock and lose it until CNT_LOCK_LOSS saturates
    for _ in range(CNT_MAX + 1):
        await send(2)
        await hold(dut, 4 * PHASES + 5)
    crc, bx, lock, state = await read()
    assert lock == CNT_MAX and state == HUNT, f"CNT_LOCK_LOSS {lock}, state {state}"

    await RisingEdge(dut.clk)
    dut.cfg_cnt_clear_i.value = CLEAR_CRC | CLEAR_BX | CLEAR_LOCK
    await RisingEdge(dut.clk)
    dut.cfg_cnt_clear_i.value = 0
    await hold(dut, 4)
    assert (await read())[:3] == (0, 0, 0)
