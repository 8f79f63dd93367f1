# ============================================================================
# test_smoke.py : reset, register access and output framing
# ============================================================================

import cocotb

import sim
from model import frames
from model.frames import Mode, OutLane
from tb.env import BCR_EFFECT, Env

# ----------------------------------------------------------------------------
# Values from the interface specification
# ----------------------------------------------------------------------------
ID_VALUE        = 0x45504330
VERSION_VALUE   = 0x00010100
STATUS_RESET    = 0x00000002
SYNC_LOCKED     = 2
RUN_CROSSINGS   = 40


async def started(dut) -> Env:
    env = Env(dut, seed=cocotb.RANDOM_SEED)
    await env.start()
    await env.reset()
    return env


def check_frames(env: Env, since: int, crossings: int):
    """Every lane: one idle-configuration frame per crossing at its due cycle."""
    for monitor in env.monitors:
        lane = OutLane(monitor.lane)
        received = monitor.since(since)
        assert len(received) >= crossings, f"{lane.name}: {len(received)} frames"

        expected_type = frames.output_type(Mode.ECAL, lane)
        first = env.crossing_at(lane, received[0].cycle)
        for index, item in enumerate(received):
            crossing = first + index
            frame = item.frame
            assert item.cycle == env.header_cycle(lane, crossing), \
                f"{lane.name}: header in cycle {item.cycle}, due {env.header_cycle(lane, crossing)}"
            assert frame.bx == env.timeline.bx(crossing), f"{lane.name}: BX {frame.bx}"
            assert frame.ftype == expected_type, f"{lane.name}: type {frame.ftype}"
            assert frame.lane_id == 0 and frame.epoch == 0, f"{lane.name}: {frame.header}"
            assert frame.degraded == 0, f"{lane.name}: crossing {frame.bx} degraded"
            assert frame.payload == [0] * 8, f"{lane.name}: payload {frame.payload}"
        env.dut._log.info("%s: %d frames checked from crossing %d", lane.name, len(received), first)


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def quiet_in_reset(dut):
    """Outputs and PREADY stay low while rst_n is low."""
    env = Env(dut)
    await env.start()
    dut.apb_psel.value = 1
    for _ in range(8):
        await env.cycles(1)
        assert dut.out_valid.value.to_unsigned() == 0
        assert dut.out_data.value.to_unsigned() == 0
        assert int(dut.irq.value) == 0
        assert int(dut.apb_pready.value) == 0
    dut.apb_psel.value = 0


@cocotb.test()
async def identity_registers(dut):
    """ID, VERSION and STATUS read their reset values, ID refuses a write."""
    env = await started(dut)
    regs = env.regs
    assert await env.read(regs.REG_ID) == ID_VALUE
    assert await env.read(regs.REG_VERSION) == VERSION_VALUE
    assert await env.read(regs.REG_STATUS) == STATUS_RESET
    await env.write(regs.REG_ID, 0, error=True)
    assert await env.read(regs.REG_ID) == ID_VALUE
    assert await env.access(regs.REG_VERSION) == (VERSION_VALUE, False)
    assert await env.access(regs.REG_VERSION, 0) == (None, True)


@cocotb.test()
async def idle_frames(dut):
    """After the first BCR's window each output lane sends one frame per crossing on time."""
    env = await started(dut)
    bcr = await env.sync()
    await env.cycles(RUN_CROSSINGS * frames.PHASES + 60)

    assert await env.read(env.regs.REG_STATUS) & env.regs.STATUS_BX_SYNCED_MASK
    assert env.monitor_errors() == []
    check_frames(env, bcr + BCR_EFFECT + env.delay.phase + 32 + frames.PHASES, RUN_CROSSINGS)


@cocotb.test()
async def lanes_lock(dut):
    """Every used ECAL lane locks at its own skew with no CRC or BX error."""
    env = await started(dut)
    regs = env.regs
    env.serializer.setup_mode(Mode.ECAL)
    latencies = {lane: (3 * lane) % 8 for lane in frames.used_lanes(Mode.ECAL)}
    for lane, latency in latencies.items():
        await env.set_lane_latency(lane, latency)

    bcr = await env.sync()
    env.serializer.start(0)
    await env.cycles(RUN_CROSSINGS * frames.PHASES + 60)

    for lane, latency in latencies.items():
        status = await env.read(env.lane_address(lane, regs.LANE_STATUS))
        assert status & regs.LANE_STATUS_SYNC_MASK == SYNC_LOCKED, \
            f"lane {lane}: status 0x{status:08x}"
        assert status >> 16 == (latency // 10) << 4 | latency % 10, \
            f"lane {lane}: observed latency field 0x{status >> 16:04x}"
        for counter in ("LANE_CNT_CRC", "LANE_CNT_BX", "LANE_CNT_LOCK_LOSS"):
            value = await env.read(env.lane_address(lane, getattr(regs, counter)))
            assert value == 0, f"lane {lane}: {counter} {value}"

    # lanes stay disabled, so the outputs are unchanged
    assert env.monitor_errors() == []
    check_frames(env, bcr + BCR_EFFECT + env.delay.phase + 32 + frames.PHASES, RUN_CROSSINGS)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
def test_smoke():
    sim.run(sim.TOP, __file__)
