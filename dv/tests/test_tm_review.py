"""Design review cases TM2, TM3, TM4, TM7 and TM9 at the top level."""

import cocotb
from cocotb.triggers import ClockCycles

from tm_env import (CTRL, CUT_CELLS, EXHAUST_EVENTS, FLUSHED_CELLS, MAX_LENGTH, PG_CFG,
                    PG_DROPPED, PORTS, PRIORITIES, Q_CFG, SHARED_SIZE, SHARED_USED, STATUS,
                    STATUS_DISCARD, TmEnv, pg, pg_reg, q_reg)


# TM2: both ports append to a queue in the cycle its only cell is started

async def appends_on_start(env: TmEnv, x_length: int, yz_length: int, offsets) -> list[str]:
    """Queue (0,5) holds one cell X behind pause_in. Y from port 0 and Z from port 1 arrive
    with their last beats in the same cycle E, and pause_in falls at E + offset."""
    problems = []
    prio = 5
    for offset in offsets:
        env.pause_in(0, 1 << prio)
        x, y, z = (env.rng.randbytes(x_length), env.rng.randbytes(yz_length),
                   env.rng.randbytes(yz_length))
        env.send(1, 0, prio, x)
        await env.wait_sent()
        await ClockCycles(env.dut.clk, 12)
        beats = -(-yz_length // 64)
        start = env.now() + 20
        env.send(0, 0, prio, y, not_before=start)
        env.send(1, 0, prio, z, not_before=start)
        await env.until_edge(start + beats - 1 + offset - 1)
        env.pause_in(0, 0)
        await env.drain(timeout=2000)
        got = [data for cell_prio, data, first in env.egress[0].delivered[-3:]]
        if got != [x, y, z]:
            problems.append(f"X {x_length} B, Y and Z {yz_length} B, pause_in released "
                            f"{offset} cycles after the appends: order or data wrong")
    return problems


@cocotb.test()
async def test_tm2_appends_on_start(dut):
    env = TmEnv(dut, seed=401)
    await env.start()
    problems = []
    problems += await appends_on_start(env, 64, 64, range(-6, 21))
    problems += await appends_on_start(env, 200, 128, range(-6, 21))
    problems += await appends_on_start(env, 130, 1, range(-6, 21))

    # X alone, no pause: Y and Z follow it at a sweep of distances
    for distance in range(1, 24):
        x, y, z = env.rng.randbytes(64), env.rng.randbytes(64), env.rng.randbytes(64)
        start = env.now() + 10
        env.send(1, 1, 2, x, not_before=start)
        env.send(0, 1, 2, y, not_before=start + distance)
        env.send(1, 1, 2, z, not_before=start + distance)
        await env.drain(timeout=2000)
        got = [data for prio, data, first in env.egress[1].delivered[-3:]]
        if got != [x, y, z]:
            problems.append(f"X then Y and Z {distance} cycles later: order or data wrong")
    problems += await env.check_empty()
    await env.finish()
    env.check(problems)


# TM3: lossy cells under the minimum while the shared pool is empty, then lossless traffic

@cocotb.test()
async def test_tm3_minimum_with_empty_pool(dut):
    env = TmEnv(dut, seed=402)
    await env.start()
    problems = []
    lossless = [pg(0, 6), pg(1, 6)]
    await env.set_lossless(lossless)
    env.stall(1)

    # Empty the shared pool behind the stalled port, with alpha at 8 so that the thresholds
    # let the pool run dry
    for prio in range(4):
        await env.write(q_reg(pg(1, prio), Q_CFG), 0x170)
        for port in range(PORTS):
            await env.write(pg_reg(pg(port, prio), PG_CFG), 0x70)
    await ClockCycles(dut.clk, 4)
    for index in range(40):
        env.send(index % PORTS, 1, index % 4, env.rng.randbytes(2048))
    await env.wait_sent()
    await ClockCycles(dut.clk, 20)
    used = await env.read(SHARED_USED)
    size = await env.read(SHARED_SIZE)
    if used < size:
        problems.append(f"shared pool not used up ({used} of {size})")

    # Maximum-length lossy cells of PGs still under their minimum
    for index in range(12):
        env.send(index % PORTS, 1, 4 + index % 2, env.rng.randbytes(9216))
    await env.wait_sent()
    await ClockCycles(dut.clk, 20)
    dropped = 0
    for port in range(PORTS):
        for prio in (4, 5):
            dropped += await env.read(pg_reg(pg(port, prio), PG_DROPPED))
    if dropped != 12:
        problems.append(f"{dropped} of 12 cells under the minimum dropped with the pool "
                        "overdrawn")

    # Lossless cells to the stalled port: they pause and finish, with tready never held
    paused = 0
    for index in range(60):
        env.send(index % PORTS, 1, 6, env.rng.randbytes(1024))
    for _ in range(150):
        await ClockCycles(dut.clk, 10)
        paused |= env.pause_out(0) | env.pause_out(1) << 8
    if paused != (1 << 6 | 1 << 14):
        problems.append(f"pause_out bits seen {paused:#06x}, expected priority 6 of both ports")
    for port in range(PORTS):
        if env.hold_cycles(port):
            problems.append(f"ingress {port} held tready for {env.hold_cycles(port)} cycles")
    if await env.read(EXHAUST_EVENTS):
        problems.append("headroom exhausted")

    env.stall(1, False)
    await env.wait_sent()
    for group in lossless:
        if await env.read(pg_reg(group, PG_DROPPED)):
            problems.append(f"lossless PG {group} dropped a cell")
    await env.finish()
    env.check(problems)


# TM4: flushes in mid-cell, with appends, with tready low and with lossless PGs paused

async def flush_and_check(env: TmEnv, port: int) -> list[str]:
    await env.flush(1 << port)
    for _ in range(400):
        if not await env.read(STATUS) & STATUS_DISCARD:
            return []
        await ClockCycles(env.dut.clk, 8)
    return ["the discard walker did not finish within 3,200 cycles"]


@cocotb.test()
async def test_tm4_flush_mid_cell(dut):
    env = TmEnv(dut, seed=403)
    await env.start()
    problems = []
    env.egress_ready(0.5)
    for index in range(30):
        env.send(index % PORTS, 0, env.rng.randrange(PRIORITIES),
                 env.rng.randbytes(env.rng.randint(3000, 9216)))
    while env.egress[0].frame is None or len(env.egress[0].frame["data"]) < 1024:
        await ClockCycles(dut.clk, 1)
    leaving = env.egress[0].frame["first"]
    problems += await flush_and_check(env, 0)
    await env.drain()
    if not any(first == leaving for prio, data, first in env.egress[0].delivered):
        problems.append("the cell leaving at the flush did not finish")
    problems += await env.check_empty()
    await env.finish()
    env.check(problems)


@cocotb.test()
async def test_tm4_flush_with_appends(dut):
    env = TmEnv(dut, seed=404)
    await env.start()
    problems = []
    await env.set_lossless([pg(1, 2)])
    env.egress_ready(0.3, ports=(0,))
    busy = [env.keep_busy(port, depth=4, max_length=300, dests=(0,)) for port in range(PORTS)]
    for _ in range(12):
        await ClockCycles(dut.clk, env.rng.randint(40, 200))
        problems += await flush_and_check(env, 0)
    for flag in busy:
        flag["run"] = False
    env.egress_ready(1.0)
    await env.drain()
    problems += await env.check_empty()
    await env.finish()
    env.check(problems)


@cocotb.test()
async def test_tm4_flush_tready_low(dut):
    env = TmEnv(dut, seed=405)
    await env.start()
    problems = []
    env.stall(0)
    for index in range(40):
        env.send(index % PORTS, 0, index % PRIORITIES, env.rng.randbytes(env.rng.randint(1, 2000)))
    await env.wait_sent()
    await ClockCycles(dut.clk, 20)
    problems += await flush_and_check(env, 0)
    flushed = await env.read(FLUSHED_CELLS)
    env.stall(0, False)
    await env.drain()
    if flushed + len(env.egress[0].delivered) != 40:
        problems.append(f"{flushed} cells flushed and {len(env.egress[0].delivered)} sent of 40")
    problems += await env.check_empty()
    await env.finish()
    env.check(problems)


@cocotb.test()
async def test_tm4_flush_lossless_paused(dut):
    env = TmEnv(dut, seed=406)
    await env.start()
    problems = []
    await env.set_lossless([pg(0, 2), pg(1, 2), pg(1, 7)])
    await ClockCycles(dut.clk, 4)
    env.stall(0)
    for index in range(120):
        env.send(index % PORTS, 0, 2 if index % 3 else 7, env.rng.randbytes(1024))
    for _ in range(300):
        await ClockCycles(dut.clk, 10)
        if env.pause_out(0) >> 2 & 1 and env.pause_out(1) >> 2 & 1:
            break
    else:
        problems.append("priority 2 never paused on both ports")

    # Stop the pipelines at a cell boundary, then flush the paused traffic away
    for ingress in env.ingress:
        ingress.hold = True
    while any(ingress.cell is not None or ingress.offered is not None for ingress in env.ingress):
        await ClockCycles(dut.clk, 1)
    await ClockCycles(dut.clk, 10)
    problems += await flush_and_check(env, 0)

    # The cell that the reader had started still holds its unread units until it leaves
    env.stall(0, False)
    await ClockCycles(dut.clk, 300)
    problems += await env.check_empty()
    for ingress in env.ingress:
        ingress.hold = False
        ingress.clear()
    await env.finish()
    env.check(problems)


# TM7: the threshold moves while a lossless PG is paused

@cocotb.test()
async def test_tm7_moving_threshold(dut):
    env = TmEnv(dut, seed=407)
    await env.start()
    problems = []
    group = pg(0, 3)
    await env.set_lossless([group])
    await ClockCycles(dut.clk, 4)
    lossless = env.keep_busy(0, depth=6, max_length=1500, dests=(0,), prios=(3,))
    lossy = env.keep_busy(1, depth=6, max_length=9216, dests=(1,), prios=(0, 1, 2))
    for round_index in range(16):
        env.pause_in(0, 1 << 3 if round_index % 4 != 3 else 0)
        env.stall(1, round_index % 2 == 0)
        await ClockCycles(dut.clk, env.rng.randint(300, 700))
    lossless["run"] = False
    lossy["run"] = False
    env.pause_in(0, 0)
    env.stall(1, False)
    await env.wait_sent()
    if env.hold_cycles(0):
        problems.append(f"ingress 0 held tready for {env.hold_cycles(0)} cycles")
    if await env.read(EXHAUST_EVENTS):
        problems.append("headroom exhausted")
    if await env.read(pg_reg(group, PG_DROPPED)):
        problems.append("the lossless PG dropped a cell")
    await env.finish()
    env.check(problems)


# TM9: reset of the manager alone in mid-traffic

@cocotb.test()
async def test_tm9_reset_alone(dut):
    env = TmEnv(dut, seed=408)
    await env.start()
    problems = []
    env.egress_ready(0.8)
    for trial in range(4):
        await env.set_lossless([pg(0, 1), pg(1, 1)])
        busy = [env.keep_busy(port, depth=4, max_length=4000) for port in range(PORTS)]
        await ClockCycles(dut.clk, env.rng.randint(800, 1500))
        for _ in range(2000):
            if env.egress[trial % 2].frame is not None and env.ingress[0].received is not None:
                break
            await ClockCycles(dut.clk, 1)
        joined_before = [len(egress.joined) for egress in env.egress]
        await env.reset(cycles=4 + trial, alone=True)

        # Counters that no new cell can move read 0 at once, and the configuration is back
        for addr, want in ((CUT_CELLS, 0), (FLUSHED_CELLS, 0), (EXHAUST_EVENTS, 0),
                           (CTRL, 3), (MAX_LENGTH, 9216), (pg_reg(pg(0, 1), PG_CFG), 0x40)):
            got = await env.read(addr)
            if got != want:
                problems.append(f"trial {trial}: {addr:#05x} reads {got:#x} after the reset")
        await ClockCycles(dut.clk, 1500)
        for flag in busy:
            flag["run"] = False
        await env.drain()

        # A cell cut at an egress port was joined to the next cell that left there
        sent = {port: [cell.data for ingress in env.ingress for cell in ingress.history
                       if cell.dest == port] for port in range(PORTS)}
        for port in range(PORTS):
            for prefix, whole in env.egress[port].joined[joined_before[port]:]:
                if not prefix or len(prefix) % 64:
                    problems.append(f"trial {trial}: egress {port} cut a cell after "
                                    f"{len(prefix)} bytes")
                if not whole.startswith(prefix) or \
                        not any(data.startswith(prefix) for data in sent[port]):
                    problems.append(f"trial {trial}: the cut part on egress {port} matches "
                                    "no cell sent there")
        if not any(len(egress.joined) > before
                   for egress, before in zip(env.egress, joined_before)):
            problems.append(f"trial {trial}: no cell was leaving at the reset")
    await env.finish()
    env.check(problems)
