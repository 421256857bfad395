"""Directed traffic manager cases for events that the other runs seldom bring together."""

import cocotb
from cocotb.triggers import ClockCycles

from tm_env import (CUT_CELLS, DROPPED_CELLS, FLUSHED_CELLS, FREE_LOW, FREE_UNITS,
                    HEADROOM_POOL, INT_DROP, INT_STATUS, MAX_LENGTH, PG_CFG, PG_DROPPED,
                    PG_HEADROOM, PG_MIN, PG_XOFF, PORTS, PRIORITIES, Q_CFG, Q_DROPPED, STATUS,
                    STATUS_DISCARD, TmEnv, pg, pg_reg, q_reg)

CUT_LIMIT = 128


async def discard_idle(env: TmEnv, limit: int = 4000) -> bool:
    start = env.now()
    while env.now() - start < limit:
        if not await env.read(STATUS) & STATUS_DISCARD:
            return True
        await ClockCycles(env.dut.clk, 8)
    return False


# Events on the discard list

async def flush_trial(env: TmEnv, kind: str, offset: int) -> list[str]:
    """Egress 1 holds a long cell on priority 0 and short ones on the others behind pause_in.
    Two cut cells, a cut cell and a cell for egress 1, or two cells for one queue of egress 1
    arrive offset cycles around the flush of egress 1, so that their appends meet its relinks
    and the walker's starts."""
    problems = []
    await env.write(MAX_LENGTH, 9216)
    env.pause_in(1, 0xFF)
    env.send(0, 1, 0, env.rng.randbytes(1024))
    for prio in range(1, PRIORITIES):
        for index in range(2):
            env.send(index, 1, prio, env.rng.randbytes(64))
    await env.wait_sent()
    await env.write(MAX_LENGTH, CUT_LIMIT)
    await ClockCycles(env.dut.clk, 4)

    start = env.now() + 16
    cut = [env.rng.randbytes(3 * 64) for _ in range(PORTS)]
    if kind == "both":
        env.send(0, 0, 4, cut[0], not_before=start + offset)
        env.send(1, 0, 4, cut[1], not_before=start + offset)
    elif kind == "port0":
        env.send(0, 0, 4, cut[0], not_before=start + offset)
        env.send(1, 1, 3, env.rng.randbytes(64), not_before=start + offset)
    elif kind == "port1":
        env.send(0, 1, 5, env.rng.randbytes(64), not_before=start + offset)
        env.send(1, 0, 4, cut[1], not_before=start + offset)
    else:
        env.send(0, 1, 3, env.rng.randbytes(64), not_before=start + offset)
        env.send(1, 1, 3, env.rng.randbytes(64), not_before=start + offset)
    await env.until_edge(start)
    await env.flush(1 << 1)
    await env.wait_sent()
    if not await discard_idle(env):
        problems.append(f"{kind} at {offset}: the discard walker did not finish")
    env.pause_in(1, 0)
    await env.drain(timeout=4000)
    for port in range(PORTS):
        for prio, data, first in env.egress[port].delivered:
            if any(cell[:len(data)] == data for cell in cut):
                problems.append(f"{kind} at {offset}: a cut cell left egress {port}")
    return problems


@cocotb.test()
async def test_discard_events(dut):
    env = TmEnv(dut, seed=701)
    await env.start()
    problems = []
    offsets = range(-10, 22)
    kinds = {"both": 2, "port0": 1, "port1": 1, "queue": 0}
    for kind in kinds:
        for offset in offsets:
            problems += await flush_trial(env, kind, offset)
    trials = len(kinds) * len(offsets)
    cut_cells = sum(kinds.values()) * len(offsets)
    got = await env.read(CUT_CELLS)
    if got != cut_cells:
        problems.append(f"CUT_CELLS is {got} after {cut_cells} cut cells")

    # Every cell held behind pause_in is flushed, and of the cells sent to egress 1 around
    # the flush, those not flushed leave it
    held = 15 * trials
    flushed = await env.read(FLUSHED_CELLS)
    late = 2 * trials - cut_cells
    if not held <= flushed <= held + late:
        problems.append(f"FLUSHED_CELLS is {flushed}, expected {held} to {held + late}")
    if flushed + env.board.cells_out != held + late:
        problems.append(f"{flushed} cells flushed and {env.board.cells_out} sent of {held + late}")
    await env.write(MAX_LENGTH, 9216)
    problems += await env.check_empty()
    await env.finish()
    env.check(problems)


# Two frees and a charge on one PG

async def frees_meet_charge(env: TmEnv, pg_min: int, config: int, ignore: bool) -> list[str]:
    """PG (0,2) fills queues (0,2) and (1,2) behind pause_in. Egress 1 is flushed while
    egress 0 reads and ingress 0 goes on writing, so the walker's free, the reader's and a
    charge meet on the PG."""
    problems = []
    group = pg(0, 2)
    await env.write(pg_reg(group, PG_MIN), pg_min)
    await env.write(pg_reg(group, PG_CFG), config)
    env.ingress[0].pause_mode = "ignore" if ignore else "honour"
    await ClockCycles(env.dut.clk, 4)
    env.pause_in(0, 1 << 2)
    env.pause_in(1, 1 << 2)
    for index in range(24):
        env.send(0, index % PORTS, 2, env.rng.randbytes(1024))
    await ClockCycles(env.dut.clk, 24 * 16 + 64)
    for _ in range(12):
        env.send(0, 0, 2, env.rng.randbytes(env.rng.randint(129, 1024)))
    # A random tready keeps the reader's frees from locking to every other cycle, out of
    # step with the port's charges
    env.egress_ready(0.7, ports=(0,))
    env.pause_in(0, 0)
    await env.flush(1 << 1)
    if not await discard_idle(env):
        problems.append(f"PG_MIN {pg_min}: the discard walker did not finish")
    env.egress_ready(1.0, ports=(0,))
    env.pause_in(1, 0)
    await env.drain(timeout=20000)
    if config & 1 and await env.read(pg_reg(group, PG_DROPPED)):
        problems.append("the lossless PG dropped a cell")
    env.ingress[0].pause_mode = "honour"
    await env.write(pg_reg(group, PG_CFG), 0x40)
    await env.write(pg_reg(group, PG_MIN), 8)
    problems += await env.check_empty()
    return problems


@cocotb.test()
async def test_frees_meet_charge(dut):
    env = TmEnv(dut, seed=702)
    await env.start()
    problems = []
    problems += await frees_meet_charge(env, 400, 0x40, False)
    problems += await frees_meet_charge(env, 0, 0x70, False)
    problems += await frees_meet_charge(env, 0, 0x01, True)
    await env.finish()
    env.check(problems)


# Every PG lossless, paused and released

@cocotb.test()
async def test_xoff_every_pg(dut):
    env = TmEnv(dut, seed=703)
    await env.start()
    problems = []
    groups = range(PORTS * PRIORITIES)
    await env.write(HEADROOM_POOL, 600)
    for group in groups:
        await env.write(pg_reg(group, PG_MIN), 0)
    await env.set_lossless(groups, alpha_code=0)
    await ClockCycles(dut.clk, 4)
    seen = {"set": 0, "cleared": 0, "last": 0}

    def watch(edge: int, flags: int) -> None:
        paused = env.pause_out(0) | env.pause_out(1) << PRIORITIES
        seen["set"] |= paused
        seen["cleared"] |= seen["last"] & ~paused
        seen["last"] = paused

    env.cycle_hooks.append(watch)
    env.stall(0)
    env.stall(1)
    everything = (1 << PORTS * PRIORITIES) - 1
    for _ in range(40):
        for port in range(PORTS):
            for prio in range(PRIORITIES):
                env.send(port, (port + prio) % PORTS, prio, env.rng.randbytes(256))
        await ClockCycles(dut.clk, 64)
        if seen["set"] == everything:
            break
    if seen["set"] != everything:
        problems.append(f"PGs never paused: {everything & ~seen['set']:#06x}")
    for ingress in env.ingress:
        ingress.clear()
    env.stall(0, False)
    env.stall(1, False)
    await env.drain()
    await ClockCycles(dut.clk, 16)
    if seen["cleared"] != everything:
        problems.append(f"PGs never released: {everything & ~seen['cleared']:#06x}")
    for group in groups:
        if not await env.read(pg_reg(group, PG_XOFF)):
            problems.append(f"PG_XOFF of PG {group} is 0")
        if await env.read(pg_reg(group, PG_DROPPED)):
            problems.append(f"lossless PG {group} dropped a cell")
    problems += await env.check_empty()
    await env.finish()
    env.check(problems)


# DRR rounds of every size

@cocotb.test()
async def test_round_sizes(dut):
    """Two DRR queues of weight 1 on egress 0, one with cells of the maximum length and one
    with cells of 64 bytes to 8 KB, fed by both ports, so that new rounds need every k up
    to 8. High alphas keep every cell admitted."""
    env = TmEnv(dut, seed=705)
    await env.start()
    problems = []
    for prio in (0, 1):
        await env.write(q_reg(pg(0, prio), Q_CFG), 1 << 8 | 7 << 4)
        for port in range(PORTS):
            await env.write(pg_reg(pg(port, prio), PG_CFG), 7 << 4)
    await ClockCycles(dut.clk, 4)
    sent = {0: [], 1: []}
    for index in range(8):
        sent[0].append(env.rng.randbytes(9216))
        sent[1].append(env.rng.randbytes(64 << index))
        env.send(index % PORTS, 0, 0, sent[0][-1])
        env.send(index % PORTS, 0, 1, sent[1][-1])
    await env.drain()
    for prio in (0, 1):
        got = sorted(data for cell_prio, data, first in env.egress[0].delivered
                     if cell_prio == prio)
        if got != sorted(sent[prio]):
            problems.append(f"priority {prio}: {len(got)} of {len(sent[prio])} cells left whole")
    if await env.read(DROPPED_CELLS):
        problems.append("a cell was dropped")
    await env.finish()
    env.check(problems)


# The whole buffer in use

@cocotb.test()
async def test_buffer_full(dut):
    """A lossless PG with headroom for the whole buffer and a pipeline that ignores pause
    fills every unit behind a stalled port. The port waits for a unit and loses nothing."""
    env = TmEnv(dut, seed=706)
    await env.start()
    problems = []
    group = pg(0, 1)
    await env.write(HEADROOM_POOL, 1024)
    await env.write(pg_reg(group, PG_HEADROOM), 1024)
    await env.set_lossless([group])
    await ClockCycles(dut.clk, 4)
    env.ingress[0].pause_mode = "ignore"
    env.stall(0)
    cells = 140
    for _ in range(cells):
        env.send(0, 0, 1, env.rng.randbytes(1024))
    await ClockCycles(dut.clk, 2600)
    if await env.read(FREE_UNITS) != 0:
        problems.append("the buffer is not full behind the stalled port")
    if env.hold_cycles(0) == 0:
        problems.append("ingress 0 never held tready with the buffer full")
    env.stall(0, False)
    await env.drain()
    if await env.read(FREE_LOW) != 0:
        problems.append("FREE_LOW did not reach 0")
    sent = sum(1 for prio, data, first in env.egress[0].delivered if prio == 1)
    if sent != cells:
        problems.append(f"{sent} of {cells} lossless cells left egress 0")
    env.ingress[0].pause_mode = "honour"

    # With no shared pool the threshold is 0 and XOFF holds, so the pool is given back first
    await env.write(HEADROOM_POOL, 2 * env.model.expected_headroom())
    await ClockCycles(dut.clk, 8)
    if env.pause_out(0) >> 1 & 1:
        problems.append("PG 1 still paused with the buffer empty")
    problems += await env.check_empty()
    await env.finish()
    env.check(problems)


# Lossy drops by each rule

async def drop_case(env: TmEnv, group: int, queue: int, pg_alpha: int, queue_alpha: int,
                    filler: bool, clears: bool) -> int:
    """Cells of PG group for queue queue behind a stalled port; returns the cells dropped.
    With filler, a lossy cell of the maximum length from the other port first overdraws the
    shared pool while PG group is still under its minimum. With clears, the drop interrupt
    is cleared again and again while the cells arrive, so that a clear meets a drop."""
    port, prio = divmod(group, PRIORITIES)
    dest = queue // PRIORITIES
    await env.write(pg_reg(group, PG_MIN), 8 if filler else 0)
    await env.write(pg_reg(group, PG_CFG), pg_alpha << 4)
    await env.write(q_reg(queue, Q_CFG), 1 << 8 | queue_alpha << 4)
    await ClockCycles(env.dut.clk, 4)
    before = await env.read(q_reg(queue, Q_DROPPED))
    env.stall(dest)
    if filler:
        await env.write(HEADROOM_POOL, 700)
        for _ in range(2):
            env.send(1 - port, dest, 0, env.rng.randbytes(9216))
        await env.wait_sent()
        await ClockCycles(env.dut.clk, 16)
    for _ in range(48):
        env.send(port, dest, prio, env.rng.randbytes(512))
    while clears and not env.ingress[port].idle():
        await env.write(INT_STATUS, INT_DROP)
        await ClockCycles(env.dut.clk, env.rng.randrange(4))
    await env.wait_sent()
    await ClockCycles(env.dut.clk, 16)
    dropped = await env.read(q_reg(queue, Q_DROPPED)) - before
    env.stall(dest, False)
    await env.drain()
    await env.write(pg_reg(group, PG_CFG), 0x40)
    await env.write(pg_reg(group, PG_MIN), 8)
    await env.write(q_reg(queue, Q_CFG), 0x140)
    return dropped


@cocotb.test()
async def test_drop_rules(dut):
    env = TmEnv(dut, seed=704)
    await env.start()
    problems = []
    pool = await env.read(HEADROOM_POOL)
    cases = (("PG threshold", pg(1, 5), pg(0, 5), 0, 7, False, True),
             ("queue threshold", pg(0, 6), pg(1, 6), 7, 0, False, False),
             ("overdrawn pool", pg(1, 1), pg(1, 1), 7, 7, True, False))
    for name, group, queue, pg_alpha, queue_alpha, filler, clears in cases:
        dropped = await drop_case(env, group, queue, pg_alpha, queue_alpha, filler, clears)
        dut._log.info("%s: %d of 48 cells dropped", name, dropped)
        if dropped == 0:
            problems.append(f"{name}: no cell dropped")
    await env.write(HEADROOM_POOL, pool)
    total = await env.read(DROPPED_CELLS)
    if total == 0:
        problems.append("DROPPED_CELLS is 0")
    if not await env.read(INT_STATUS) & INT_DROP:
        problems.append("drop bit clear after the last drop")
    problems += await env.check_empty()
    await env.finish()
    env.check(problems)
