"""Netlist of adapter A started from unknown values: control outputs known after reset."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from kor_env import CLASSES, Bench, random_cells

# Both resets are held from time zero for this many rising edges. That is longer than the
# channel delay and skew, so A sees only words that B sent while in reset.
RESET_CYCLES = 64


@cocotb.test()
async def test_x_start_outputs_known(dut):
    bench = Bench(dut, seed=41)
    checker = dut.u_known_checker_a
    await ClockCycles(dut.clk, RESET_CYCLES)
    assert int(checker.unknown_at_start.value) == 1, \
        "the outputs of A were known before the first clock edge, so A did not start from X"
    assert int(checker.cycles_checked.value) == 0
    await FallingEdge(dut.clk)
    for name in ("a", "b"):
        bench.sides[name].reset.value = 1

    link_up = await bench.wait_link_up()
    for name in ("a", "b"):
        for cls in CLASSES:
            high = 200 if cls == "ctrl" else 1518
            for cell in random_cells(bench.rng, 16, 1, high):
                bench.send(name, cls, cell)
    await bench.drain()
    await ClockCycles(dut.clk, 256)
    bench.check()

    await RisingEdge(dut.clk)
    cycles = int(checker.cycles_checked.value)
    unknown = int(checker.unknown_cycles.value)
    bench.log.info("outputs of A checked in %d cycles after reset (link up after %d), "
                   "%d with an unknown", cycles, link_up, unknown)
    assert unknown == 0, f"{unknown} cycles with an unknown control output of A"
    assert cycles > link_up + 256
