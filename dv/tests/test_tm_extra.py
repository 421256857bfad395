"""Port and reset rules of the traffic manager that the other runs do not reach."""

import random

import cocotb
from cocotb.triggers import ClockCycles

from test_tm_registers import reset_values
from tm_env import (BEAT_BYTES, CTRL, CUT_CELLS, DROPPED_CELLS, FLUSH, INT_DROP, INT_STATUS,
                    MAX_LENGTH, PG_CFG, PG_CUT, PG_DROPPED, PORTS, PRIORITIES, Q_CFG, Q_CUT,
                    Q_DROPPED, RESERVE, TmEnv, pg, pg_reg, q_reg)

PAUSE_IN_LIMIT = 16


def scramble_late_fields(ingress, rng: random.Random) -> dict:
    """Drive random tdest and tuser on every beat of a cell but the first. A beat keeps its
    values until it is taken, so only a newly offered beat gets new ones."""
    step = ingress.step
    last = {"offered": None, "beats": 0}

    def scrambled_step(edge: int, flags: int, reset_high: bool) -> None:
        step(edge, flags, reset_high)
        offered = ingress.offered
        if offered is not None and offered is not last["offered"] and ingress.offset > BEAT_BYTES:
            ingress.tdest.value = rng.randrange(PORTS)
            ingress.tuser.value = rng.randrange(PRIORITIES)
            last["beats"] += 1
        last["offered"] = offered

    ingress.step = scrambled_step
    return last


@cocotb.test()
async def test_late_beat_fields_ignored(dut):
    """tdest and tuser are read on the first beat only. The model files each cell under the
    values of its first beat, so a cell that follows a later beat shows up in the wrong
    queue or leaves the wrong port."""
    env = TmEnv(dut, seed=601)
    await env.start()
    await env.set_lossless([pg(0, 2), pg(1, 5)])
    env.egress_ready(0.7)
    scrambled = []
    for ingress in env.ingress:
        scrambled.append(scramble_late_fields(ingress, random.Random(env.rng.getrandbits(32))))
        ingress.beat_gap = 0.05
    for port in range(PORTS):
        env.send_random(port, 150, max_length=3000)
    await env.wait_sent()
    await env.finish()
    beats = [count["beats"] for count in scrambled]
    assert min(beats) > 500, f"only {beats} later beats driven with other fields"


@cocotb.test()
async def test_dropped_long_cell(dut):
    """A lossy cell over MAX_LENGTH that admission drops is counted as dropped only."""
    env = TmEnv(dut, seed=602)
    await env.start()
    problems = []
    group, queue = pg(0, 2), pg(1, 2)

    # No shared pool, so admission drops every lossy cell
    await env.write(RESERVE, 0x7FF)
    await env.write(MAX_LENGTH, 1000)
    await ClockCycles(dut.clk, 4)
    env.send(0, 1, 2, env.rng.randbytes(3000))
    env.send(0, 1, 2, env.rng.randbytes(1001))
    await env.wait_sent()
    await ClockCycles(dut.clk, 20)

    expected = {DROPPED_CELLS: 2, CUT_CELLS: 0, pg_reg(group, PG_DROPPED): 2,
                pg_reg(group, PG_CUT): 0, q_reg(queue, Q_DROPPED): 2, q_reg(queue, Q_CUT): 0,
                INT_STATUS: INT_DROP}
    for addr, want in expected.items():
        got = await env.read(addr)
        if got != want:
            problems.append(f"{addr:#05x} reads {got:#x}, expected {want:#x}")
    if env.egress[1].delivered:
        problems.append("a dropped cell left egress 1")
    await env.write(RESERVE, 0x90)
    await env.write(MAX_LENGTH, 9216)
    await env.finish()
    env.check(problems)


@cocotb.test()
async def test_pause_in_limit(dut):
    """pause_in bits rise and fall at random under backlogged queues with tready high. No
    cell of a paused queue may begin later than 16 cycles after its bit rises."""
    env = TmEnv(dut, seed=603)
    await env.start()
    problems = []
    rng = random.Random(env.rng.getrandbits(32))
    lossless = [pg(port, prio) for port in range(PORTS) for prio in (1, 6)]
    await env.set_lossless(lossless)
    for port in range(PORTS):
        await env.write(q_reg(pg(port, 7), Q_CFG), 0x141)
    busy = [env.keep_busy(port, depth=10, max_length=2500) for port in range(PORTS)]

    # Each record is (port, priority, cycle the bit was driven high, cycle it was driven low)
    intervals = []
    raised = [[None] * PRIORITIES for _ in range(PORTS)]
    state = {"run": True}

    def pulse(edge: int, flags: int) -> None:
        for port in range(PORTS):
            value = env.pause_in_value[port]
            for prio in range(PRIORITIES):
                since = raised[port][prio]
                if since is not None and (not state["run"] or rng.random() < 0.01):
                    value &= ~(1 << prio)
                    intervals.append((port, prio, since, edge))
                    raised[port][prio] = None
                elif since is None and state["run"] and rng.random() < 0.004:
                    value |= 1 << prio
                    raised[port][prio] = edge
            if value != env.pause_in_value[port]:
                env.pause_in(port, value)

    env.cycle_hooks.append(pulse)
    await ClockCycles(dut.clk, 20000)
    state["run"] = False
    for flag in busy:
        flag["run"] = False
    await ClockCycles(dut.clk, 2)

    # A bit driven at the falling edge of cycle r is first sampled in cycle r + 1, and a
    # first beat recorded at cycle e was taken in cycle e
    worst = 0
    late = 0
    for port in range(PORTS):
        for edge, prio in env.egress[port].first_beats:
            for pause_port, pause_prio, high, low in intervals:
                if pause_port != port or pause_prio != prio or not high < edge <= low:
                    continue
                delay = edge - (high + 1)
                worst = max(worst, delay)
                if delay > PAUSE_IN_LIMIT:
                    late += 1
                    if late <= 5:
                        problems.append(f"egress {port} began a cell of paused priority {prio} "
                                        f"at cycle {edge}, {delay} cycles after its bit rose")
    dut._log.info("%d pause_in pulses, latest start of a paused queue %d cycles after the rise",
                  len(intervals), worst)
    if len(intervals) < 200:
        problems.append(f"only {len(intervals)} pause_in pulses")
    if late > 5:
        problems.append(f"... {late} late starts in all")
    await env.finish()
    env.check(problems)


async def reset_two_cycles(env: TmEnv, alone: bool) -> list[str]:
    """Traffic on every port, then rst_n low for exactly 2 cycles, the shortest reset."""
    problems = []
    busy = [env.keep_busy(port, depth=6, max_length=4000) for port in range(PORTS)]
    await ClockCycles(env.dut.clk, env.rng.randint(800, 1500))
    for flag in busy:
        flag["run"] = False
    if not alone:
        for ingress in env.ingress:
            ingress.hold = True
            ingress.clear()
    await env.reset(cycles=2, alone=alone)
    if not alone:
        expected = reset_values(env.pause_response)
        for addr, want in expected.items():
            got = await env.read(addr)
            if got != want:
                problems.append(f"{addr:#05x} reads {got:#x} after a 2-cycle reset, "
                                f"expected {want:#x}")
        for ingress in env.ingress:
            ingress.hold = False
    return problems


@cocotb.test()
async def test_reset_two_cycles(dut):
    env = TmEnv(dut, seed=604)
    await env.start()
    problems = []
    env.egress_ready(0.8)
    for trial in range(4):
        await env.set_lossless([pg(0, 4), pg(1, 4)])
        problems += await reset_two_cycles(env, alone=trial % 2 == 1)
        await env.drain()
    await env.set_lossless([pg(0, 4), pg(1, 4)])
    for port in range(PORTS):
        env.send_random(port, 80, max_length=3000)
    await env.finish()
    env.check(problems)


@cocotb.test()
async def test_scheduler_start_after_reset(dut):
    """After reset no queue holds the turn and the search starts at priority 0, so with
    equal weights the lowest backlogged DRR queue sends first, whatever order the cells
    came in."""
    env = TmEnv(dut, seed=605)
    await env.start()
    problems = []
    await env.write(CTRL, 0b10)
    for prio in (6, 4, 1):
        for _ in range(3):
            env.send(1, 0, prio, env.rng.randbytes(64))
    await env.wait_sent()
    await ClockCycles(dut.clk, 20)
    if env.egress[0].delivered:
        problems.append("egress 0 sent a cell while disabled")
    await env.write(CTRL, 0b11)
    await env.drain()
    order = [prio for prio, data, first in env.egress[0].delivered]
    if not order or order[0] != 1:
        problems.append(f"egress 0 sent priorities {order}, expected priority 1 first")
    await env.finish()
    env.check(problems)


@cocotb.test()
async def test_reset_during_flush(dut):
    """A reset that lands while a flush relinks the queues or the walker frees them leaves
    no flush, no discard list and no unit behind, and the next flush works."""
    env = TmEnv(dut, seed=606)
    await env.start()
    problems = []
    expected = reset_values(env.pause_response)
    for trial, delay in enumerate((0, 2, 5, 60)):
        env.stall(0)
        for index in range(60):
            env.send(index % PORTS, 0, index % PRIORITIES,
                     env.rng.randbytes(env.rng.randint(64, 2000)))
        await env.wait_sent()
        await ClockCycles(dut.clk, 20)

        # The flush goes around the model, which drops every held cell at the reset anyway
        async with env.apb_lock:
            await env.apb.write(FLUSH, 1)
        await ClockCycles(dut.clk, delay)
        for ingress in env.ingress:
            ingress.hold = True
        await env.reset(cycles=2 + trial)
        env.stall(0, False)
        for addr, want in expected.items():
            got = await env.read(addr)
            if got != want:
                problems.append(f"flush reset after {delay} cycles: {addr:#05x} reads "
                                f"{got:#x}, expected {want:#x}")
        for ingress in env.ingress:
            ingress.hold = False

    env.stall(0)
    for port in range(PORTS):
        env.send_random(port, 40, max_length=2000, dests=(0,))
    await env.wait_sent()
    await ClockCycles(dut.clk, 20)
    await env.flush(1)
    env.stall(0, False)
    for port in range(PORTS):
        env.send_random(port, 40, max_length=2000)
    await env.drain()
    problems += await env.check_empty()
    await env.finish()
    env.check(problems)


@cocotb.test()
async def test_mixed_events(dut):
    """Random traffic with flushes, port enables, stalls, configuration writes, pause_in and
    resets of the manager alone, all at random times, checked cell by cell."""
    env = TmEnv(dut, seed=607)
    await env.start()
    rng = env.rng
    await env.set_lossless([pg(0, 3), pg(1, 3), pg(1, 6)])
    env.egress_ready(0.8)
    busy = [env.keep_busy(port, depth=6, max_length=4000) for port in range(PORTS)]
    pulses = env.random_pause_in(probability=0.001, hold=(16, 300))
    stalled = [False, False]
    for step in range(80):
        await ClockCycles(dut.clk, rng.randint(30, 400))
        choice = rng.randrange(7)
        if choice == 0:
            await env.write(FLUSH, rng.choice([1, 2, 3]))
        elif choice == 1:
            await env.write(CTRL, rng.choice([0, 1, 2, 3, 3]))
        elif choice == 2:
            port = rng.randrange(PORTS)
            stalled[port] = not stalled[port]
            env.stall(port, stalled[port])
        elif choice == 3:
            await env.write(pg_reg(rng.randrange(2 * PRIORITIES), PG_CFG),
                            rng.randrange(8) << 4 | rng.randrange(2))
        elif choice == 4:
            await env.write(q_reg(rng.randrange(2 * PRIORITIES), Q_CFG),
                            rng.randrange(256) << 8 | rng.randrange(8) << 4 | rng.randrange(2))
        elif choice == 5:
            await env.write(MAX_LENGTH, rng.randint(1500, 9216))
        else:
            # No APB access may be open across the reset
            async with env.apb_lock:
                await env.reset(cycles=rng.randint(2, 6), alone=True)
            await env.set_lossless([pg(0, 3), pg(1, 3), pg(1, 6)])

    for flag in busy:
        flag["run"] = False
    pulses["run"] = False
    await env.write(CTRL, 0x3)
    for port in range(PORTS):
        env.stall(port, False)
    await env.finish()
    env.check()
    assert env.board.cells_out >= 400, f"only {env.board.cells_out} cells left the egress"
