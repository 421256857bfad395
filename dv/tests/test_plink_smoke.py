"""Package link smoke runs: the build without the control class, and the traffic manager in
front of a link pair."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamFrame

from plink_env import CELL_CLASSES, SIDES, STATUS, STATUS_LINK_UP, resolved
from test_plink_link import bring_up, start
from test_tm_pair import FarEgress
from tm_env import BEAT_BYTES, pg
from tm_measure import TAG_BYTES, FlowSource, Tracker, make_env

BACKPRESSURE = 0.3


@cocotb.test()
async def test_control_left_out(dut):
    """CTRL_EN = 0: cells flow both ways while the control ports stay shut, with control
    messages offered at both ingress ports the whole time."""
    env = await start(dut)
    assert not env.ctrl_en, "run this test on the CTRL_EN = 0 build (PLINK_CTRL_EN=0)"
    await bring_up(env)

    # Offered outside the scoreboard, since nothing may come out
    for name in SIDES:
        env.sides[name].sources["ctrl"].send_nowait(AxiStreamFrame(bytes(range(24))))
    shut = {"cycles": 0, "open": []}

    async def watch_control():
        while True:
            await FallingEdge(dut.clk)
            shut["cycles"] += 1
            for name in SIDES:
                for signal in (f"{name}_s_ctrl_tready", f"{name}_m_ctrl_tvalid"):
                    if resolved(getattr(dut, signal)) and len(shut["open"]) < 10:
                        shut["open"].append(f"{signal} high at cycle {env.cycle()}")

    watcher = cocotb.start_soon(watch_control())
    env.backpressure(BACKPRESSURE, classes=CELL_CLASSES)
    flags = [env.saturate(name, cls, depth=2) for name in SIDES for cls in CELL_CLASSES]
    await ClockCycles(dut.clk, 2000)
    for flag in flags:
        flag["run"] = False
    env.no_backpressure()
    await env.drain(timeout=30000)
    watcher.cancel()

    for name in SIDES:
        for port in ("s", "m"):
            count = env.port_bytes(name, port, "ctrl")
            assert count == 0, f"{name.upper()} {port}_ctrl moved {count} bytes"
        assert resolved(getattr(dut, f"{name}_s_ctrl_tvalid")), \
            f"{name.upper()} control message no longer offered"
    assert not shut["open"], "\n".join(shut["open"])
    env.log.info("control ports shut for %d cycles", shut["cycles"])
    env.report()
    env.check()


# The manager in front of link A. Ingress 0 sends to both egress ports, ingress 1 to egress 0
# only, each with a lossless priority and lossy ones.
LOSSLESS = (3, 6)
FLOWS = {
    0: [(0, 6, 2), (1, 6, 2), (0, 1, 3), (1, 2, 3)],
    1: [(0, 3, 1), (0, 0, 4)],
}
LINK_UP_TIMEOUT = 5000
RUN_CYCLES = 6000
FAR_READY = 0.7


async def pair_link_up(dut) -> int:
    masters = []
    for side in SIDES:
        master = ApbMaster(ApbBus.from_prefix(dut, side), dut.clk)
        master.log.setLevel("WARNING")
        masters.append(master)
    start_cycle = int(dut.cycle.value)
    while True:
        states = [int.from_bytes(await master.read(STATUS), "little") for master in masters]
        if all(state & STATUS_LINK_UP for state in states):
            return int(dut.cycle.value) - start_cycle
        assert int(dut.cycle.value) - start_cycle < LINK_UP_TIMEOUT, \
            "link pair not up, STATUS " + ", ".join(f"{state:#x}" for state in states)
        await ClockCycles(dut.clk, 32)


@cocotb.test()
async def test_manager_feeds_link_pair(dut):
    """The manager's two egress ports feed A's cell ports. Every cell that leaves B must be
    the next cell of its flow as it left the manager, and nothing lossless is lost."""
    env = make_env(dut, seed=7401, egress_class=FarEgress)
    dut.rst_a_n.value = 0
    dut.rst_b_n.value = 0
    await env.start()
    dut.rst_a_n.value = 1
    dut.rst_b_n.value = 1
    cycles = await pair_link_up(dut)
    dut._log.info("link pair up %d cycles after reset", cycles)

    await env.set_lossless([pg(port, prio) for port in range(2) for prio in LOSSLESS])
    tracker = Tracker(env, lossless=LOSSLESS)
    rng = random.Random(7402)
    # Cells of any length that still holds the tag, which FarEgress reads the priority from
    sources = [FlowSource(env, tracker, port, FLOWS[port],
                          lambda source_rng: source_rng.randint(TAG_BYTES, 16 * BEAT_BYTES))
               for port in range(2)]
    for egress in env.egress:
        egress.ready_probability = FAR_READY
        egress.rng = random.Random(rng.getrandbits(32))

    start_edge = env.now()
    bytes_before = [egress.bytes for egress in env.egress]
    await env.cycles(RUN_CYCLES)
    window = env.now() - start_edge
    delivered = sum(egress.bytes - before for egress, before in zip(env.egress, bytes_before))

    for source in sources:
        source.run = False
    for egress in env.egress:
        egress.ready_probability = 1.0
    await env.wait_sent()
    await env.drain(timeout=100000, quiet=600)
    await env.finish(drain=False)

    dut._log.info("%.2f bytes a cycle out of B over %d cycles, its egress ready %.0f%% of "
                  "cycles", delivered / window, window, 100 * FAR_READY)
    dut._log.info("cells at B: %d and %d, lossless missing %d, lossy not delivered %d",
                  env.egress[0].cells, env.egress[1].cells, tracker.lossless_missing,
                  tracker.outstanding() + tracker.skipped)
    problems = list(tracker.errors)
    for egress in env.egress:
        problems += egress.errors
    assert not problems, "\n".join(problems[:20])
    assert env.egress[0].cells and env.egress[1].cells, "no cell came out of B"
    assert tracker.lossless_missing == 0 and tracker.outstanding(set(LOSSLESS)) == 0, \
        f"lossless cells missing: {tracker.lossless_missing}, " \
        f"outstanding {tracker.outstanding(set(LOSSLESS))}"
