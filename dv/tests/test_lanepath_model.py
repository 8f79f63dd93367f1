# ============================================================================
# test_lanepath_model.py : slot validity of the receiver model
# ============================================================================

import pytest

from model.config import SetupConfig
from model.lanepath import (PHASES, RX_VALID_LAT, Timeline, build_frame, run_receiver)

ORBIT_LEN    = 200
REPEATED_BX  = 29
BCR_CYCLE    = 297
CYCLES       = 600
LANE         = 0
FRAME_TYPE   = 1
CRC_POSITION = PHASES - 1


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def repeated_bx_lane(release_phase: int, latency: int, corrupt=()):
    """One lane sending the BX ID its latency asks for, across a BCR error that repeats BX 29.

    The restart acts in cycle 300 on BX ID 29 again, so the lane sends two
    frames with that BX ID ten cycles apart. ``corrupt`` names header cycles
    whose CRC word is spoiled.
    """
    setup = SetupConfig(orbit_len=ORBIT_LEN, bcr_offset=REPEATED_BX, release_phase=release_phase)
    timeline = Timeline(setup, CYCLES, bcr=[BCR_CYCLE])
    words = [0] * CYCLES
    for start in range(latency, CYCLES - PHASES, PHASES):
        late = 1 if timeline.phase[start] < latency else 0
        bx = (timeline.bx[start] - late) % ORBIT_LEN
        frame = build_frame(bx, LANE, FRAME_TYPE, [start + word for word in range(8)])
        if start in corrupt:
            frame[CRC_POSITION] ^= 1
        words[start:start + PHASES] = frame
    trace = run_receiver(timeline, words, [1] * CYCLES, latency, keep_valid=True)
    return trace


def twin_frames(trace):
    """The two accepted frames with the repeated BX ID, which share a slot."""
    twins = [frame for frame in trace.frames if frame.accepted and frame.bx == REPEATED_BX]
    assert len(twins) == 2, f"accepted frames with BX {REPEATED_BX}: {len(twins)}"
    first, second = twins
    assert second.header_cycle - first.header_cycle == PHASES
    assert first.slot == second.slot
    return first, second


def valid_cycles(trace, slot, begin, end):
    return [t for t in range(begin, end) if (trace.slot_valid[t] >> slot) & 1]


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
CASES = [(release_phase, latency) for release_phase in (6, 7, 9) for latency in (0, 2)]


@pytest.mark.parametrize("release_phase,latency", CASES)
def test_second_frame_sets_valid_at_its_own_crc(release_phase, latency):
    trace = repeated_bx_lane(release_phase, latency)
    first, second = twin_frames(trace)
    second_seen = second.header_cycle + CRC_POSITION + RX_VALID_LAT
    seen = valid_cycles(trace, second.slot, first.header_cycle, second_seen + 1)
    assert seen == [second_seen]
    assert (second_seen, second.slot) in trace.valid_sets


@pytest.mark.parametrize("release_phase,latency", CASES)
def test_failed_first_crc_leaves_second_frame(release_phase, latency):
    trace = repeated_bx_lane(release_phase, latency)
    first, _ = twin_frames(trace)
    spoiled = repeated_bx_lane(release_phase, latency, corrupt={first.header_cycle})
    first, second = twin_frames(spoiled)
    assert first.crc_good is False and second.crc_good is True
    second_seen = second.header_cycle + CRC_POSITION + RX_VALID_LAT
    assert valid_cycles(spoiled, second.slot, first.header_cycle, second_seen + 1) \
        == [second_seen]


@pytest.mark.parametrize("release_phase,latency", CASES)
def test_failed_second_crc_keeps_slot_invalid(release_phase, latency):
    trace = repeated_bx_lane(release_phase, latency)
    _, second = twin_frames(trace)
    spoiled = repeated_bx_lane(release_phase, latency, corrupt={second.header_cycle})
    first, second = twin_frames(spoiled)
    assert first.crc_good is True and second.crc_good is False
    assert valid_cycles(spoiled, second.slot, first.header_cycle, CYCLES) == []
    assert all(slot != second.slot or cycle < first.header_cycle
               for cycle, slot in spoiled.valid_sets)
