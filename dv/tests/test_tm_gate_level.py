"""Traffic manager netlist: mixed traffic, and control outputs known after a start from X."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import test_tm_traffic
from tm_env import PORTS, TmEnv, pg

# Rising edges with rst_n low from time zero
RESET_CYCLES = 16
CELLS_PER_PORT = 120


@cocotb.test()
async def test_traffic_mixed(dut):
    """Both ingress ports, every priority, cells of 1 to 2,000 bytes, random tready and pause_in.

    The netlist simulates at a few cycles per second, so this is a shorter run of the RTL
    traffic test."""
    await test_tm_traffic.mixed_traffic(dut, seed=602, cells=150, max_length=2000, ready=0.6,
                                        pause_probability=0.004)


@cocotb.test()
async def test_x_start_outputs_known(dut):
    checker = dut.u_known_checker
    env = TmEnv(dut, seed=601)
    await ClockCycles(dut.clk, 2)
    assert int(checker.unknown_at_start.value) == 1, \
        "the outputs were known before the first clock edge, so the netlist did not start from X"
    assert int(checker.cycles_checked.value) == 0
    await env.start(reset_cycles=RESET_CYCLES)
    first = env.now()

    # Both ports, every priority, lossless and lossy groups, random tready and pause_in
    await env.set_lossless([pg(0, 2), pg(1, 5)])
    env.egress_ready(0.6)
    for ingress in env.ingress:
        ingress.gap = 0.05
        ingress.beat_gap = 0.02
    pulses = env.random_pause_in(probability=0.002, hold=(16, 200))
    for port in range(PORTS):
        env.send_random(port, CELLS_PER_PORT, max_length=1500)
    await env.wait_sent()
    pulses["run"] = False
    env.egress_ready(1.0)
    await env.finish()

    await RisingEdge(dut.clk)
    cycles = int(checker.cycles_checked.value)
    unknown = int(checker.unknown_cycles.value)
    data_unknown = int(checker.data_unknown_cycles.value)
    dut._log.info("outputs checked in %d cycles after reset, %d with an unknown control output, "
                  "%d with unknown tdata, tkeep or prdata", cycles, unknown, data_unknown)
    assert unknown == 0, f"{unknown} cycles with an unknown control output"
    assert cycles >= env.now() - first
