"""Directed cases for cover points that the other tests leave unhit."""

import cocotb
from cocotb.triggers import ClockCycles

import kor_regs as regs
from kor_env import Bench
from kor_lanes import map_fn
from kor_wire import Wire, flit_cycles, rebuild
from test_link import bring_up
from test_repair import saturate, stop
from test_review import INT_PARTNER_COLD, INT_PROTOCOL, INT_RETRAIN, wait_counter_step

RELINK_LIMIT = 20000
FLIT_COUNT = 14
CREDIT_SHIFT = 24
CREDIT_MASK = 0xFFF


async def clear_counts(bench: Bench) -> None:
    for name in ("a", "b"):
        for addr in (regs.PROTO_ERR, regs.RETRAINS, regs.DROPPED):
            await bench.write(name, addr, 0)
        await bench.write(name, regs.INT_STATUS, 0x1FF)


async def next_accepted(wire: Wire, phase: int, mapping: list[int]):
    while True:
        first, _, decoded = await wire.next_flit(phase, mapping)
        if decoded.accepted:
            return first, decoded


async def counts_of(bench: Bench) -> dict:
    return {name: {label: await bench.read(name, addr)
                   for label, addr in (("PROTO_ERR", regs.PROTO_ERR),
                                       ("RETRAINS", regs.RETRAINS),
                                       ("DROPPED", regs.DROPPED),
                                       ("INT_STATUS", regs.INT_STATUS))}
            for name in ("a", "b")}


async def send_and_drain(bench: Bench, cells: int, high: int) -> None:
    for name in ("a", "b"):
        for cls in ("cell0", "cell1", "ctrl"):
            top = 200 if cls == "ctrl" else high
            for _ in range(cells):
                bench.send(name, cls, bench.rng.randbytes(bench.rng.randint(1, top)))
    await bench.drain(timeout=40000)
    bench.check()


@cocotb.test()
async def test_flit_count_mismatch_retrains_warm(dut):
    """One accepted A to B flit carries a wrong flit count with valid CRCs. B must retrain
    warm, A must follow, nothing is flushed, and every byte arrives once and in order."""
    bench = Bench(dut, seed=801)
    await bring_up(bench)
    flags = saturate(bench, "a") + saturate(bench, "b")
    await ClockCycles(dut.clk, 600)
    await clear_counts(bench)

    wire = Wire(bench, "ab")
    mapping = map_fn(0, False, bench.num_lanes)
    phase = await wire.frame(mapping)
    first, decoded = await next_accepted(wire, phase, mapping)
    content = bytearray(decoded.content)
    wrong = (decoded.flit.flit_count + 0x155) & 0xFFFF
    content[FLIT_COUNT:FLIT_COUNT + 2] = wrong.to_bytes(2, "little")
    content = rebuild(bytes(content))
    await wire.patch(first, flit_cycles(content, mapping, False, bench.num_lanes))
    dut._log.info("A to B flit %d at cycle %d sent with count %d", decoded.flit.flit_count,
                  first, wrong)

    await wait_counter_step(bench, "b", regs.RETRAINS, 0, 400)
    await ClockCycles(dut.clk, 64)
    await bench.wait_link_up(timeout=RELINK_LIMIT)
    await ClockCycles(dut.clk, 1000)
    stop(flags)
    await bench.drain(timeout=60000)
    bench.check()

    counts = await counts_of(bench)
    dut._log.info("after the wrong flit count: %s", counts)
    for name in ("a", "b"):
        assert counts[name]["RETRAINS"] == 1, f"{name} retrained {counts[name]['RETRAINS']} times"
        assert counts[name]["INT_STATUS"] & INT_RETRAIN, f"{name} set no retrain interrupt"
        assert counts[name]["DROPPED"] == 0, f"{name} flushed on a warm retrain"
        assert counts[name]["PROTO_ERR"] == 0, f"{name} counted a protocol error"
        assert not counts[name]["INT_STATUS"] & INT_PARTNER_COLD, f"{name} saw a cold partner"


@cocotb.test()
async def test_credit_count_out_of_range_trains_cold(dut):
    """The cell 0 credit count of one accepted B to A flit is raised by 1,024, CRCs kept
    valid, so that it would give A more credit than B's buffer holds. A must count a credit
    protocol error and retrain cold, both sides flush, and the link carries traffic again."""
    bench = Bench(dut, seed=802)
    await bring_up(bench)
    flags = saturate(bench, "a") + saturate(bench, "b")
    await ClockCycles(dut.clk, 600)
    await clear_counts(bench)

    wire = Wire(bench, "ba")
    mapping = map_fn(0, False, bench.num_lanes)
    phase = await wire.frame(mapping)
    first, decoded = await next_accepted(wire, phase, mapping)
    record = decoded.flit.record
    bad_count = (record.credits[0] + 1024) & CREDIT_MASK
    word = record.word() & ~(CREDIT_MASK << CREDIT_SHIFT) | bad_count << CREDIT_SHIFT
    content = rebuild(decoded.content, word)
    await wire.patch(first, flit_cycles(content, mapping, False, bench.num_lanes))
    dut._log.info("B to A flit %d at cycle %d: cell 0 credit count %d rewritten to %d",
                  decoded.flit.flit_count, first, record.credits[0], bad_count)
    bench.allow_losses()

    await wait_counter_step(bench, "a", regs.RETRAINS, 0, 400)
    await ClockCycles(dut.clk, 64)
    await bench.wait_link_up(timeout=RELINK_LIMIT)
    bench.protect_from_now()
    await ClockCycles(dut.clk, 2000)
    stop(flags)
    await bench.drain(timeout=60000)
    bench.check()

    counts = await counts_of(bench)
    dut._log.info("after the bad credit count: %s", counts)
    assert counts["a"]["PROTO_ERR"] >= 1, "A counted no protocol error"
    assert counts["a"]["INT_STATUS"] & INT_PROTOCOL, "A set no protocol error interrupt"
    assert counts["b"]["INT_STATUS"] & INT_PARTNER_COLD, "B did not see A train cold"
    for name in ("a", "b"):
        assert 1 <= counts[name]["RETRAINS"] <= 2, f"{name} retrained {counts[name]['RETRAINS']} times"
        assert counts[name]["DROPPED"] > 0, f"{name} did not flush its replay buffer"

    # The protocol error bit clears on a write of 1 and stays clear without a new error
    await bench.write("a", regs.INT_STATUS, INT_PROTOCOL)
    await ClockCycles(dut.clk, 100)
    status = await bench.read("a", regs.INT_STATUS)
    assert not status & INT_PROTOCOL, f"A INT_STATUS {status:#x} after clearing bit 8"
    assert await bench.read("a", regs.PROTO_ERR) == counts["a"]["PROTO_ERR"]


@cocotb.test()
async def test_write_to_status_is_ignored(dut):
    """STATUS is read only, so a write of all ones completes without PSLVERR and changes
    nothing: the register and the link stay as they were."""
    bench = Bench(dut, seed=803)
    await bring_up(bench)
    for name in ("a", "b"):
        before = await bench.read(name, regs.STATUS)
        await bench.write(name, regs.STATUS, 0xFFFFFFFF)
        await bench.write(name, regs.STATUS, 0)
        after = await bench.read(name, regs.STATUS)
        assert after == before, f"{name} STATUS {before:#x} became {after:#x} after writes"
    await send_and_drain(bench, 10, 300)


@cocotb.test()
async def test_control_credits_never_return(dut):
    """Control at B's egress is stalled while A offers control messages and saturates both
    cell ports. Control must stop on its credit pool and the cell classes share the whole
    link between them. Once the egress runs again every message arrives."""
    bench = Bench(dut, seed=805)
    await bring_up(bench)
    bench.sides["b"].sinks["ctrl"].pause = True
    flags = saturate(bench, "a")
    flags.append(bench.keep_busy("a", "ctrl", 64, 64, depth=4))
    await ClockCycles(dut.clk, 2000)
    start = [bench.counter("b", "m", cls) for cls in ("cell0", "cell1")]
    window = 3000
    await ClockCycles(dut.clk, window)
    cells = sum(bench.counter("b", "m", cls) - begin
                for cls, begin in zip(("cell0", "cell1"), start)) / 64 / window
    control = bench.counter("b", "m", "ctrl")
    dut._log.info("control stalled: cells take %.4f of the slots", cells)
    stop(flags)
    bench.sides["b"].sinks["ctrl"].pause = False
    await bench.drain(timeout=60000)
    bench.check()
    assert control == 0, "control delivered while its egress was stalled"
    assert cells >= 0.95, f"cell classes at {cells:.4f} of the link beside a stalled control"
