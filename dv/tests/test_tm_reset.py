"""Reset: every port in the first cycle after reset, and a reset in mid-traffic."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from test_tm_registers import reset_values
from tm_env import (FLAG_IN_TAKEN, FLAG_PREADY, FLAG_RESET_HIGH, ID, INT_ENABLE, PORTS,
                    TmEnv, pg)


async def reset_with_first_access(env: TmEnv, write: bool) -> list[str]:
    """Reset, with a beat on each ingress port and an APB access phase in the first cycle
    with rst_n high (edge E). The APB setup phase is in the last cycle of reset."""
    dut = env.dut
    problems = []
    await FallingEdge(dut.clk)

    # pause_out is all ones in reset, and an honouring pipeline would wait for it to fall
    for ingress in env.ingress:
        ingress.abort()
        ingress.pause_mode = "ignore"
    dut.rst_n.value = 0
    env.lossless = 0
    release = env.now() + 7
    cells = [env.rng.randbytes(64), env.rng.randbytes(30)]
    env.send(0, 1, 2, cells[0], not_before=release)
    env.send(1, 0, 7, cells[1], not_before=release)

    await env.until_edge(release - 2)
    if env.pause_out(0) != 0xFF or env.pause_out(1) != 0xFF:
        problems.append("pause_out not all ones in reset")
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = int(write)
    dut.paddr.value = INT_ENABLE if write else ID
    dut.pwdata.value = 0x15
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.penable.value = 1
    env.model.reset(release)
    await FallingEdge(dut.clk)
    edge = env.now()
    flags = int(dut.seen_flags.value)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    if edge != release:
        problems.append(f"first cycle at {edge}, planned for {release}")
    if not flags & FLAG_RESET_HIGH:
        problems.append("rst_n not seen high in the first cycle")
    if not flags & FLAG_PREADY:
        problems.append("pready low in the first cycle after reset")
    if int(dut.pslverr_seen.value):
        problems.append("pslverr in the first cycle after reset")
    if write:
        env.model.write_reg(INT_ENABLE, 0x15, cycle=edge)
    else:
        value = int(dut.prdata_seen.value)
        env.model.expect_read(ID)
        if value != 0x4B544D47:
            problems.append(f"ID read {value:#x} in the first cycle after reset")
    for port in range(PORTS):
        if not flags & FLAG_IN_TAKEN[port]:
            problems.append(f"ingress {port} took no beat in the first cycle after reset")
    pause = (flags >> 8 & 0xFF, flags >> 16 & 0xFF)
    if pause != (0, 0):
        problems.append(f"pause_out {pause[0]:#04x} {pause[1]:#04x} in the first cycle after "
                        "reset, expected 0")
    for ingress in env.ingress:
        ingress.pause_mode = "honour"
    await env.drain()
    delivered = [data for egress in env.egress for prio, data, first in egress.delivered[-1:]]
    if sorted(delivered) != sorted(cells):
        problems.append("the cells sent in the first cycle did not arrive whole")
    if write and await env.read(INT_ENABLE) != 0x15:
        problems.append("the write in the first cycle after reset was lost")
    return problems


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    env = TmEnv(dut, seed=501)
    await env.start()
    problems = []
    problems += await reset_with_first_access(env, write=True)
    problems += await reset_with_first_access(env, write=False)
    await env.finish()
    env.check(problems)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """The pipelines and the egress devices are reset with the manager."""
    env = TmEnv(dut, seed=502)
    await env.start()
    problems = []
    env.egress_ready(0.7)
    for trial in range(3):
        await env.set_lossless([pg(0, 5), pg(1, 0)])
        for ingress in env.ingress:
            ingress.hold = False
        busy = [env.keep_busy(port, depth=6, max_length=6000) for port in range(PORTS)]
        await ClockCycles(dut.clk, env.rng.randint(1000, 2500))
        for flag in busy:
            flag["run"] = False
        for ingress in env.ingress:
            ingress.hold = True
            ingress.clear()
        await env.reset(cycles=3 + 4 * trial)

        # Nothing is held and every register is back to its reset value
        expected = reset_values(env.pause_response)
        for addr, want in expected.items():
            got = await env.read(addr)
            if got != want:
                problems.append(f"trial {trial}: {addr:#05x} reads {got:#x} after the reset, "
                                f"expected {want:#x}")
        if env.egress[0].frame is not None or env.egress[1].frame is not None:
            problems.append(f"trial {trial}: a cell left after the reset")
    for ingress in env.ingress:
        ingress.hold = False
    await env.set_lossless([pg(1, 3)])
    for port in range(PORTS):
        env.send_random(port, 100, max_length=3000)
    await env.finish()
    env.check(problems)
