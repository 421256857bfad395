"""Errors and limits: length cut, a pipeline that ignores pause, a full buffer, port enable
and configuration written under traffic."""

import cocotb
from cocotb.triggers import ClockCycles

from tm_env import (CTRL, CUT_CELLS, DROPPED_CELLS, EXHAUST_EVENTS, FLAG_IRQ, HEADROOM_POOL,
                    HEADROOM_USED, INT_CUT, INT_DROP, INT_ENABLE, INT_EXHAUST, INT_STATUS,
                    MAX_LENGTH, PG_CFG, PG_CUT, PG_DROPPED, PG_HEADROOM, PG_HYST, PG_MIN, PG_USE,
                    PORTS, PRIORITIES, Q_CFG, Q_CUT, Q_MIN, Q_USE, RESERVE, SHARED_SIZE,
                    SHARED_USED, TmEnv, headroom_units, pg, pg_reg, q_reg)


@cocotb.test()
async def test_length_cut(dut):
    env = TmEnv(dut, seed=301)
    await env.start()
    problems = []
    await env.set_lossless([pg(1, 4)])
    await env.write(MAX_LENGTH, 1000)
    await env.write(INT_ENABLE, INT_CUT)
    await ClockCycles(dut.clk, 4)
    env.egress_ready(0.8)

    # Cells at and over the limit, from both ports, lossy and lossless
    cases = [(0, 0, 1, 1000), (0, 1, 2, 1001), (1, 0, 4, 1024), (1, 1, 4, 1025),
             (0, 0, 6, 3000), (1, 0, 3, 999), (0, 1, 1, 1), (1, 1, 4, 1000),
             (0, 1, 7, 9216), (1, 0, 0, 65)]
    cut_groups = {}
    cut_queues = {}
    for port, dest, prio, length in cases:
        env.send(port, dest, prio, env.rng.randbytes(length))
        if length > 1000:
            cut_groups[pg(port, prio)] = cut_groups.get(pg(port, prio), 0) + 1
            cut_queues[pg(dest, prio)] = cut_queues.get(pg(dest, prio), 0) + 1
    await env.drain()
    cut = sum(cut_groups.values())
    if await env.read(CUT_CELLS) != cut:
        problems.append(f"CUT_CELLS is not {cut}")
    for group, count in cut_groups.items():
        got = await env.read(pg_reg(group, PG_CUT))
        if got != count:
            problems.append(f"PG_CUT of PG {group} is {got}, expected {count}")
    for queue, count in cut_queues.items():
        got = await env.read(q_reg(queue, Q_CUT))
        if got != count:
            problems.append(f"Q_CUT of queue {queue} is {got}, expected {count}")
    if not await env.read(INT_STATUS) & INT_CUT:
        problems.append("cut bit not set")
    if not env.flags & FLAG_IRQ:
        problems.append("irq low with the cut bit set and enabled")
    for port in range(PORTS):
        for prio, data, first in env.egress[port].delivered:
            if len(data) > 1000:
                problems.append(f"a cell of {len(data)} bytes left egress {port}")

    # The limit is the one in force at the first beat. Long cells are started, and the limit
    # is changed once the first beat has been taken.
    for before, after, length in ((9216, 1000, 4000), (1000, 9216, 4000)):
        await env.write(MAX_LENGTH, before)
        await ClockCycles(dut.clk, 4)
        env.send(0, 0, 5, env.rng.randbytes(length))
        while env.ingress[0].received is None:
            await ClockCycles(dut.clk, 1)
        await env.write(MAX_LENGTH, after)
        await env.drain()
    delivered = [len(data) for prio, data, first in env.egress[0].delivered if prio == 5]
    if delivered != [4000]:
        problems.append(f"cells of priority 5 delivered with lengths {delivered}, expected "
                        "only the one started under the higher limit")

    # 0 is taken as 1
    await env.write(MAX_LENGTH, 0)
    await ClockCycles(dut.clk, 4)
    env.send(1, 1, 2, b"\x5a")
    env.send(1, 1, 2, b"\x5a\xa5")
    await env.drain()
    lengths = [len(data) for prio, data, first in env.egress[1].delivered if prio == 2]
    if lengths != [1]:
        problems.append(f"with MAX_LENGTH 0 the cells of 1 and 2 bytes left as {lengths}")
    await env.finish()
    env.check(problems)


@cocotb.test()
async def test_pause_ignored(dut):
    """A pipeline that ignores pause runs the headroom out and is held, and loses nothing."""
    env = TmEnv(dut, seed=302)
    await env.start()
    problems = []
    group = pg(0, 3)
    await env.set_lossless([group])
    await env.write(INT_ENABLE, INT_EXHAUST)
    await ClockCycles(dut.clk, 4)
    env.ingress[0].pause_mode = "ignore"
    env.stall(0)
    lossless = 90
    for index in range(lossless):
        env.send(0, 0, 3, env.rng.randbytes(1024))
        if index % 3 == 0:
            env.send(0, 1, 1, env.rng.randbytes(env.rng.randint(1, 600)))
    env.send_random(1, 100, max_length=2000, dests=(1,))
    await ClockCycles(dut.clk, 4000)

    if env.hold_cycles(0) == 0:
        problems.append("ingress 0 never held tready with the headroom exhausted")
    if await env.read(EXHAUST_EVENTS) == 0:
        problems.append("EXHAUST_EVENTS is 0")
    if not await env.read(INT_STATUS) & INT_EXHAUST:
        problems.append("exhaust bit not set")
    if not env.flags & FLAG_IRQ:
        problems.append("irq low with the exhaust bit set and enabled")
    if env.hold_cycles(1):
        problems.append(f"ingress 1 held tready for {env.hold_cycles(1)} cycles")

    env.stall(0, False)
    await env.wait_sent()
    await env.drain()
    if await env.read(pg_reg(group, PG_DROPPED)) != 0:
        problems.append("a lossless cell was dropped")
    sent = sum(1 for prio, data, first in env.egress[0].delivered if prio == 3)
    if sent != lossless:
        problems.append(f"{sent} of {lossless} lossless cells left egress 0")
    await env.finish()
    env.check(problems)


@cocotb.test()
async def test_pause_behind_exhausted_headroom(dut):
    """A unit held behind an exhausted PG takes another PG of its port to its threshold. It is
    charged only when the wait ends, so pause_out is timed from the later of its completing beat
    and the first cycle after the wait, which the pins show as ingress 0 taking beats again."""
    env = TmEnv(dut, seed=304)
    await env.start()
    problems = []
    held, crossing = pg(0, 5), pg(0, 3)
    await env.set_lossless([held, crossing], alpha_code=0)
    await env.write(pg_reg(held, PG_HEADROOM), 4)
    await ClockCycles(dut.clk, 4)
    env.ingress[0].pause_mode = "ignore"
    env.stall(0)
    env.stall(1)
    unit = 128

    # Priority 5 to egress 1 until it is paused
    while not env.pause_out(0) >> 5 & 1:
        env.send(0, 1, 5, env.rng.randbytes(unit))
        await ClockCycles(dut.clk, 3)
    while not env.ingress[0].idle():
        await ClockCycles(dut.clk, 1)
    await ClockCycles(dut.clk, 16)

    # Priority 3 to egress 0, one unit at a time, until one more unit reaches its threshold
    minimum = await env.read(pg_reg(crossing, PG_MIN))
    for _ in range(200):
        used = await env.read(pg_reg(crossing, PG_USE))
        size = await env.read(SHARED_SIZE)
        pool = await env.read(SHARED_USED)
        shared = used - minimum
        if used >= minimum and shared + 1 >= max(size - pool - 1, 0) >> 4:
            break
        env.send(0, 0, 3, env.rng.randbytes(unit))
        await ClockCycles(dut.clk, 12)
    if env.pause_out(0) >> 3 & 1:
        problems.append("priority 3 paused before the held unit")

    # Priority 5 runs out of headroom on its last unit, and a unit of priority 3 waits behind it
    seen = {}
    board_cell_in = env.board.cell_in

    def note_cell(cell):
        if cell.prio == 3:
            seen["last"] = cell.last_cycle
        board_cell_in(cell)

    env.board.cell_in = note_cell
    room = 4 - await env.read(HEADROOM_USED)
    for _ in range(room + 1):
        env.send(0, 1, 5, env.rng.randbytes(unit))
    env.send(0, 0, 3, env.rng.randbytes(unit))
    await ClockCycles(dut.clk, 60)

    # Egress 1 frees priority 5's units, so the held units are charged
    rise = {}
    held = {}

    def note_rise(edge, flags):
        if "edge" not in rise:
            if not int(dut.s_in0_tready.value):
                held["last"] = edge
            if env.pause_out(0) >> 3 & 1:
                rise["edge"] = edge

    env.cycle_hooks.append(note_rise)
    env.stall(1, False)
    await ClockCycles(dut.clk, 100)
    if "last" not in seen or "edge" not in rise:
        problems.append("the held unit of priority 3 did not take it to XOFF")
    elif "last" not in held or held["last"] < seen["last"]:
        problems.append("ingress 0 never held tready after the crossing unit, so it did not wait")
    else:
        start = max(seen["last"], held["last"] + 1)
        dut._log.info(f"pause_out rose {rise['edge'] - seen['last']} cycles after the beat that "
                      f"completed the crossing unit and {rise['edge'] - start} after the wait")
        if rise["edge"] - start > 6:
            problems.append(f"pause_out rose {rise['edge'] - start} cycles after the end of the "
                            "wait, more than 6")

    env.stall(0, False)
    await env.wait_sent()
    await env.drain()
    await env.finish()
    env.check(problems)


@cocotb.test()
async def test_lossy_fill(dut):
    """Lossy cells fill the buffer behind a stalled port: drops counted, nothing corrupted."""
    env = TmEnv(dut, seed=303)
    await env.start()
    problems = []
    await env.write(INT_ENABLE, INT_DROP)
    env.stall(0)
    for port in range(PORTS):
        env.send_random(port, 250, max_length=9216, dests=(0,), short_bias=0.3)
    await env.wait_sent()
    await ClockCycles(dut.clk, 50)
    dropped = await env.read(DROPPED_CELLS)
    if dropped == 0:
        problems.append("no cell dropped with the buffer full")
    if not await env.read(INT_STATUS) & INT_DROP:
        problems.append("drop bit not set")
    for port in range(PORTS):
        if env.hold_cycles(port):
            problems.append(f"ingress {port} held tready for {env.hold_cycles(port)} cycles "
                            "with lossy traffic only")
    dut._log.info("%d cells dropped", dropped)
    env.stall(0, False)
    env.egress_ready(0.5)
    await env.finish()
    env.check(problems)


@cocotb.test()
async def test_all_queues_backlogged(dut):
    env = TmEnv(dut, seed=304)
    await env.start()
    problems = []
    await env.set_lossless([pg(0, 2), pg(1, 5)])
    for port in range(PORTS):
        await env.write(q_reg(pg(port, 6), Q_CFG), 0x0140 | 1)
        await env.write(q_reg(pg(port, 1), Q_CFG), 0x0340)
    await ClockCycles(dut.clk, 4)
    env.stall(0)
    env.stall(1)
    per_queue = 4
    for dest in range(PORTS):
        for prio in range(PRIORITIES):
            for index in range(per_queue):
                env.send(index % PORTS, dest, prio, env.rng.randbytes(env.rng.randint(1, 300)))
    await env.wait_sent()
    await ClockCycles(dut.clk, 50)

    # Only the cells that a stalled port's reader has already started are out of the queues
    for dest in range(PORTS):
        waiting = 0
        for prio in range(PRIORITIES):
            cells = (await env.read(q_reg(pg(dest, prio), Q_USE))) >> 16 & 0x7FF
            if cells > per_queue:
                problems.append(f"queue {pg(dest, prio)} holds {cells} cells")
            waiting += cells
        if waiting < PRIORITIES * per_queue - 8:
            problems.append(f"egress {dest}: {waiting} cells waiting of {PRIORITIES * per_queue}")

    env.stall(0, False)
    env.stall(1, False)
    env.egress_ready(0.6)
    pulses = env.random_pause_in(probability=0.01, hold=(8, 60))
    await ClockCycles(dut.clk, 400)
    pulses["run"] = False
    await env.finish()
    env.check(problems)


@cocotb.test()
async def test_port_disable(dut):
    """CTRL stops a port after the cell in progress, and the other port runs on."""
    env = TmEnv(dut, seed=305)
    await env.start()
    problems = []
    await env.set_lossless([pg(0, 4), pg(1, 4)])
    busy = [env.keep_busy(port, max_length=2000) for port in range(PORTS)]
    await ClockCycles(dut.clk, 1500)
    for _ in range(3):
        stop = await env.write(CTRL, 0x2)
        cells_other = env.egress[1].cells
        await ClockCycles(dut.clk, 800)
        late = [edge for edge, prio in env.egress[0].first_beats if edge > stop + 2]
        if len(late) > 1:
            problems.append(f"egress 0 began {len(late)} cells after it was disabled")
        if env.egress[1].cells - cells_other < 20:
            problems.append("egress 1 slowed down while egress 0 was disabled")
        await env.write(CTRL, 0x3)
        await ClockCycles(dut.clk, 600)

    # Egress 1 disabled, then both
    stop = await env.write(CTRL, 0x1)
    await ClockCycles(dut.clk, 500)
    if len([edge for edge, prio in env.egress[1].first_beats if edge > stop + 2]) > 1:
        problems.append("egress 1 began cells after it was disabled")
    await env.write(CTRL, 0x0)
    await ClockCycles(dut.clk, 300)
    await env.write(CTRL, 0x3)
    for flag in busy:
        flag["run"] = False
    await env.finish()
    env.check(problems)


@cocotb.test()
async def test_config_under_traffic(dut):
    """Every configuration register written at random while traffic runs."""
    env = TmEnv(dut, seed=306)
    await env.start()
    rng = env.rng
    headroom = headroom_units(env.pause_response)
    await env.set_lossless([pg(0, 3), pg(1, 3), pg(1, 6)])
    env.egress_ready(0.8)
    busy = [env.keep_busy(port, max_length=2000) for port in range(PORTS)]

    for step in range(150):
        await ClockCycles(dut.clk, rng.randint(10, 60))
        group = rng.randrange(PORTS * PRIORITIES)
        choice = rng.randrange(10)
        if choice == 0:
            await env.write(pg_reg(group, PG_MIN), rng.randint(0, 16))
        elif choice == 1:
            await env.write(HEADROOM_POOL, rng.randint(2 * headroom, 300))
        elif choice == 2:
            await env.write(RESERVE, rng.randint(144, 200))
        elif choice == 3:
            await env.write(pg_reg(group, PG_CFG), rng.randrange(8) << 4 | rng.randrange(2))
        elif choice == 4:
            await env.write(pg_reg(group, PG_HYST), rng.randint(0, 16))
        elif choice == 5:
            await env.write(q_reg(group, Q_CFG),
                            rng.randrange(256) << 8 | rng.randrange(8) << 4 | rng.randrange(2))
        elif choice == 6:
            await env.write(q_reg(group, Q_MIN), rng.randint(0, 16))
        elif choice == 7:
            await env.write(MAX_LENGTH, rng.randint(2000, 9216))
        elif choice == 8:
            await env.write(pg_reg(group, PG_HEADROOM), rng.randint(headroom, 2 * headroom))
        else:
            await env.write(CTRL, rng.choice([0x1, 0x2, 0x3, 0x3]))

    for flag in busy:
        flag["run"] = False
    await env.write(CTRL, 0x3)
    await env.finish()
    env.check()
