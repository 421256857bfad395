"""Register map of the traffic manager: reset values, access types, errors and collisions."""

import cocotb
from cocotb.triggers import ClockCycles

from tm_env import (BLOCK_WORDS, BUFFER_UNITS, BUILD, CTRL, DROPPED_CELLS,
                    EXHAUST_EVENTS, FLAG_IRQ, FLUSH, FLUSHED_CELLS, FREE_LOW, FREE_UNITS,
                    GLOBAL_REGISTERS, HEADROOM_POOL, HEADROOM_USED, ID, INT_CUT, INT_DROP,
                    INT_ENABLE, INT_EXHAUST, INT_FLUSH_DONE, INT_STATUS, MAX_LENGTH,
                    PAUSE_STATUS, PG_BYTES_HI, PG_BYTES_LO, PG_CELLS, PG_CFG,
                    PG_HEADROOM, PG_HYST, PG_MIN, PG_PAUSED, PG_USE, PG_WATERMARK,
                    PG_XOFF, PORTS, PRIORITIES, Q_BYTES_HI, Q_BYTES_LO, Q_CELLS, Q_CFG,
                    Q_MIN, Q_SENT, Q_SENT_BYTES_HI, Q_SENT_BYTES_LO, Q_USE, Q_WATERMARK,
                    RESERVE, SHARED_SIZE, SHARED_USED, STATUS, VERSION, TmEnv, headroom_units,
                    pg, pg_reg, q_reg)

GROUPS = PORTS * PRIORITIES
WIDTH_11 = 0x7FF

# Writable fields, from the register tables
RW_MASKS = {CTRL: 0x3, MAX_LENGTH: 0x3FFF, HEADROOM_POOL: WIDTH_11, RESERVE: WIDTH_11,
            INT_ENABLE: 0x1F}
PG_RW_MASKS = {PG_CFG: 0x71, PG_MIN: WIDTH_11, PG_HEADROOM: WIDTH_11, PG_HYST: WIDTH_11}
Q_RW_MASKS = {Q_CFG: 0xFF71, Q_MIN: WIDTH_11}
READ_ONLY = [ID, VERSION, BUILD, STATUS, SHARED_SIZE, SHARED_USED, HEADROOM_USED, FREE_UNITS,
             PAUSE_STATUS]


def reset_values(pause_response: int) -> dict[int, int]:
    """Every register after reset, written out from the register tables."""
    headroom = headroom_units(pause_response)
    values = {addr: 0 for addr in GLOBAL_REGISTERS}
    values.update({
        ID: 0x4B544D47,
        VERSION: 0x00010000,
        BUILD: BUFFER_UNITS | pause_response << 16,
        CTRL: 0x3,
        MAX_LENGTH: 0x2400,
        HEADROOM_POOL: 2 * headroom,
        RESERVE: 0x90,
        SHARED_SIZE: max(0, BUFFER_UNITS - GROUPS * 8 - 2 * headroom - 0x90),
        FREE_UNITS: BUFFER_UNITS,
        FREE_LOW: BUFFER_UNITS,
    })
    for group in range(GROUPS):
        for word in range(BLOCK_WORDS):
            values[pg_reg(group, 4 * word)] = 0
        values[pg_reg(group, PG_CFG)] = 0x40
        values[pg_reg(group, PG_MIN)] = 8
        values[pg_reg(group, PG_HEADROOM)] = headroom
        values[pg_reg(group, PG_HYST)] = 8
    for queue in range(GROUPS):
        for word in range(BLOCK_WORDS):
            values[q_reg(queue, 4 * word)] = 0
        values[q_reg(queue, Q_CFG)] = 0x140
    return values


def unmapped_addresses() -> list[int]:
    addresses = [0x054, 0x058, 0x0FC, 0x100, 0x200, 0x3FC, 0xC00, 0xD40, 0xFFC,
                 0x001, 0x002, 0x00E, 0x01B, 0x403, 0x80A, 0x831]
    for block in (0, 7, 15):
        for offset in (0x34, 0x38, 0x3C):
            addresses += [pg_reg(block, offset), q_reg(block, offset)]
    return addresses


async def wait_irq(env: TmEnv, level: bool, cycles: int = 8) -> bool:
    for _ in range(cycles):
        if bool(env.flags & FLAG_IRQ) == level:
            return True
        await ClockCycles(env.dut.clk, 1)
    return bool(env.flags & FLAG_IRQ) == level


@cocotb.test()
async def test_reset_values(dut):
    env = TmEnv(dut, seed=201)
    await env.start()
    expected = reset_values(env.pause_response)
    problems = []
    for addr, want in expected.items():
        value = await env.read(addr)
        if value != want:
            problems.append(f"{addr:#05x}: {value:#x} after reset, expected {want:#x}")
    env.check(problems)


@cocotb.test()
async def test_read_write_types(dut):
    env = TmEnv(dut, seed=202)
    await env.start()
    rng = env.rng
    problems = []
    written = {}

    # RW round trips with every reserved bit set
    for addr, mask in RW_MASKS.items():
        for value in (0xFFFFFFFF, rng.getrandbits(32) | ~mask & 0xFFFFFFFF, 0):
            await env.write(addr, value)
            got = await env.read(addr)
            if got != value & mask:
                problems.append(f"{addr:#05x}: wrote {value:#x}, read {got:#x}")
        value = rng.getrandbits(32)
        if addr == CTRL:
            value |= 0x3
        await env.write(addr, value)
        written[addr] = value & mask
    for block in range(GROUPS):
        for offset, mask in PG_RW_MASKS.items():
            value = rng.getrandbits(32)
            await env.write(pg_reg(block, offset), value)
            written[pg_reg(block, offset)] = value & mask
        for offset, mask in Q_RW_MASKS.items():
            value = rng.getrandbits(32)
            await env.write(q_reg(block, offset), value)
            written[q_reg(block, offset)] = value & mask
    for addr, want in written.items():
        got = await env.read(addr)
        if got != want:
            problems.append(f"{addr:#05x}: read {got:#x} after writing {want:#x}")

    # Shared size follows the minimums, the headroom pool and the reserve
    minimum_sum = sum(written[pg_reg(block, PG_MIN)] for block in range(GROUPS))
    shared = max(0, BUFFER_UNITS - minimum_sum - written[HEADROOM_POOL] - written[RESERVE])
    got = await env.read(SHARED_SIZE)
    if got != shared:
        problems.append(f"SHARED_SIZE {got} with the written values, expected {shared}")
    await env.write(RESERVE, 0)
    await env.write(HEADROOM_POOL, 100)
    for block in range(GROUPS):
        await env.write(pg_reg(block, PG_MIN), 4)
    got = await env.read(SHARED_SIZE)
    if got != BUFFER_UNITS - 64 - 100:
        problems.append(f"SHARED_SIZE {got}, expected {BUFFER_UNITS - 164}")

    # Read-only registers ignore writes
    before = {addr: await env.read(addr) for addr in READ_ONLY}
    for addr in READ_ONLY:
        await env.write(addr, 0xFFFFFFFF)
    for addr in READ_ONLY:
        got = await env.read(addr)
        if got != before[addr]:
            problems.append(f"read-only {addr:#05x} changed from {before[addr]:#x} to {got:#x}")
    for block in (0, 9, 15):
        for addr in (pg_reg(block, PG_USE), q_reg(block, Q_USE)):
            await env.write(addr, 0xFFFFFFFF)
            if await env.read(addr) != 0:
                problems.append(f"read-only {addr:#05x} took a write")

    # FLUSH reads 0, and the watermark restarts from the free count
    if await env.read(FLUSH) != 0:
        problems.append("FLUSH does not read 0")
    await env.write(FREE_LOW, 0)
    got = await env.read(FREE_LOW)
    if got != BUFFER_UNITS:
        problems.append(f"FREE_LOW {got} after a write with an empty buffer")
    env.check(problems)


@cocotb.test()
async def test_address_errors(dut):
    env = TmEnv(dut, seed=203)
    await env.start()
    problems = []
    for addr in unmapped_addresses():
        if env.model.address_in_map(addr):
            problems.append(f"the model maps {addr:#05x}")
        value = await env.read(addr, error=True)
        if value != 0:
            problems.append(f"unmapped {addr:#05x} read {value:#x}")
        await env.write(addr, 0xFFFFFFFF, error=True)

    # Writes to misaligned addresses near registers change nothing
    for addr in (0x00D, 0x019, 0x03D, 0x405, 0x806):
        await env.write(addr, 0, error=True)
    expected = reset_values(env.pause_response)
    for addr in (CTRL, MAX_LENGTH, INT_ENABLE, pg_reg(0, PG_MIN), q_reg(0, Q_MIN), q_reg(0, Q_CFG)):
        got = await env.read(addr)
        if got != expected[addr]:
            problems.append(f"{addr:#05x} reads {got:#x} after misaligned writes")
    env.check(problems)


@cocotb.test()
async def test_interrupts(dut):
    """Every status bit raised by its event, masked by INT_ENABLE and cleared by a 1."""
    env = TmEnv(dut, seed=204)
    await env.start()
    problems = []

    # Drop: no shared pool at all, so every lossy cell is dropped
    await env.write(RESERVE, WIDTH_11)
    await ClockCycles(dut.clk, 4)
    for count in range(3):
        env.send(1, 1, 5, env.rng.randbytes(100))
    await env.wait_sent()
    await ClockCycles(dut.clk, 20)
    status = await env.read(INT_STATUS)
    if status != INT_DROP:
        problems.append(f"INT_STATUS {status:#x} after three drops")
    if not await wait_irq(env, False):
        problems.append("irq high with INT_ENABLE at 0")
    await env.write(INT_ENABLE, INT_DROP)
    if not await wait_irq(env, True):
        problems.append("irq low with the drop bit set and enabled")
    await env.write(INT_STATUS, 0x1F & ~INT_DROP)
    if await env.read(INT_STATUS) != INT_DROP:
        problems.append("writing 0 to the drop bit cleared it")
    await env.write(INT_STATUS, INT_DROP)
    if await env.read(INT_STATUS) != 0:
        problems.append("writing 1 to the drop bit left it set")
    if not await wait_irq(env, False):
        problems.append("irq high after the status was cleared")
    dropped = await env.read(DROPPED_CELLS)
    if dropped != 3:
        problems.append(f"DROPPED_CELLS {dropped} after three lossy cells with no shared pool")
    await env.write(RESERVE, 0x90)

    # Cut
    await env.write(MAX_LENGTH, 100)
    await ClockCycles(dut.clk, 4)
    env.send(0, 0, 2, env.rng.randbytes(200))
    await env.wait_sent()
    await ClockCycles(dut.clk, 20)
    if await env.read(INT_STATUS) != INT_CUT:
        problems.append("cut bit not set alone after a cut")
    await env.write(MAX_LENGTH, 9216)

    # Flush done of both ports
    await env.flush(0x3)
    await ClockCycles(dut.clk, 4)
    status = await env.read(INT_STATUS)
    if status != INT_CUT | INT_FLUSH_DONE[0] | INT_FLUSH_DONE[1]:
        problems.append(f"INT_STATUS {status:#x} after a flush of both ports")

    # Exhaust: PG (0,2) lossless with no minimum and no shared pool. Cell A waits at a
    # stalled egress, its headroom limit is then lowered to what A holds, and B finds no
    # room until A leaves. B is kept smaller than A, or it could never be placed.
    group = pg(0, 2)
    await env.write(RESERVE, WIDTH_11)
    await env.write(pg_reg(group, PG_MIN), 0)
    await env.set_lossless([group])
    await ClockCycles(dut.clk, 4)
    env.stall(0)
    env.send(0, 0, 2, env.rng.randbytes(20 * 128))
    await env.wait_sent()
    await ClockCycles(dut.clk, 20)
    held = (await env.read(pg_reg(group, PG_USE))) >> 16 & WIDTH_11
    if held == 0:
        problems.append("cell A took no headroom with the XOFF state set")
    await env.write(pg_reg(group, PG_HEADROOM), held)
    env.ingress[0].pause_mode = "ignore"
    env.send(0, 0, 2, env.rng.randbytes(4 * 128))
    await ClockCycles(dut.clk, 100)
    if env.hold_cycles(0) == 0:
        problems.append("ingress 0 never held tready with its headroom exhausted")
    if await env.read(EXHAUST_EVENTS) != 1:
        problems.append("EXHAUST_EVENTS is not 1 during one wait")
    status = await env.read(INT_STATUS)
    if not status & INT_EXHAUST:
        problems.append(f"exhaust bit not set ({status:#x})")
    await env.write(INT_ENABLE, 0x1F)
    if not await wait_irq(env, True):
        problems.append("irq low with every bit enabled")
    env.stall(0, False)
    await env.wait_sent()
    env.ingress[0].pause_mode = "honour"
    await env.write(RESERVE, 0x90)
    await env.write(INT_STATUS, 0x1F)
    if await env.read(INT_STATUS) != 0:
        problems.append("INT_STATUS not cleared by writing ones")
    if not await wait_irq(env, False):
        problems.append("irq high after every bit was cleared")
    await env.finish()
    env.check(problems)


@cocotb.test()
async def test_byte_counters(dut):
    """48-bit counters: low word, high word from the shadow, cleared by a write to either."""
    env = TmEnv(dut, seed=205)
    await env.start()
    problems = []
    lengths = [1, 64, 65, 300, 1000]
    for length in lengths:
        env.send(1, 0, 4, env.rng.randbytes(length))
    await env.drain()
    group, queue = pg(1, 4), 4
    pairs = [(pg_reg(group, PG_BYTES_LO), pg_reg(group, PG_BYTES_HI)),
             (q_reg(queue, Q_BYTES_LO), q_reg(queue, Q_BYTES_HI)),
             (q_reg(queue, Q_SENT_BYTES_LO), q_reg(queue, Q_SENT_BYTES_HI))]
    for low, high in pairs:
        got = await env.read(low)
        if got != sum(lengths):
            problems.append(f"{low:#05x}: {got} bytes, expected {sum(lengths)}")
        if await env.read(high) != 0:
            problems.append(f"{high:#05x} not 0 below 4 GB")
    for name, addr, want in (("PG_CELLS", pg_reg(group, PG_CELLS), 5),
                             ("Q_CELLS", q_reg(queue, Q_CELLS), 5),
                             ("Q_SENT", q_reg(queue, Q_SENT), 5)):
        got = await env.read(addr)
        if got != want:
            problems.append(f"{name} {got}, expected {want}")

    # A write to the high word clears the low word too, and the other way round
    await env.write(pairs[0][1], 0x1234)
    await env.write(pairs[1][0], 0x5678)
    for low, high in pairs[:2]:
        if await env.read(low) != 0 or await env.read(high) != 0:
            problems.append(f"{low:#05x}/{high:#05x} not cleared by a write")
    if await env.read(pairs[2][0]) != sum(lengths):
        problems.append("clearing one counter changed another")
    await env.finish()
    env.check(problems)


async def hold_xoff(env: TmEnv, group: int, dest: int) -> None:
    """Set the XOFF state of a lossless PG and keep it set with a paused queue."""
    await env.write(RESERVE, WIDTH_11)
    await env.write(pg_reg(group, PG_MIN), 0)
    await env.set_lossless([group])
    await ClockCycles(env.dut.clk, 4)
    prio = group % PRIORITIES
    env.pause_in(dest, 1 << prio)
    env.send(group // PRIORITIES, dest, prio, env.rng.randbytes(256))
    await env.wait_sent()
    await ClockCycles(env.dut.clk, 20)


@cocotb.test()
async def test_counter_collisions(dut):
    """A clear that meets an increment keeps the increment, and a read sees the old value.

    PG_PAUSED counts every cycle of a held XOFF state, so after a write in access cycle W,
    a read in access cycle R must return R - W exactly.
    """
    env = TmEnv(dut, seed=206)
    await env.start()
    problems = []
    group = pg(0, 5)
    await hold_xoff(env, group, 1)
    if not env.pause_out(0) >> 5 & 1:
        problems.append("pause_out0 bit 5 not set by the XOFF state")
    if await env.read(pg_reg(group, PG_XOFF)) != 1:
        problems.append("PG_XOFF is not 1")
    status = await env.read(PAUSE_STATUS)
    if status != 1 << group:
        problems.append(f"PAUSE_STATUS {status:#x}")
    addr = pg_reg(group, PG_PAUSED)
    for gap in range(4):
        write_edge = await env.write(addr, 0)
        await ClockCycles(dut.clk, gap)
        value = await env.read(addr)
        expected = env.last_read_edge - write_edge
        if value != expected:
            problems.append(f"PG_PAUSED read {value} {expected} cycles after its clear")
    first = await env.read(addr)
    first_edge = env.last_read_edge
    second = await env.read(addr)
    if second - first != env.last_read_edge - first_edge:
        problems.append(f"PG_PAUSED moved by {second - first} over "
                        f"{env.last_read_edge - first_edge} cycles")

    # Watermark restart while the buffer holds the cell
    free = await env.read(FREE_UNITS)
    await env.write(FREE_LOW, 0)
    if await env.read(FREE_LOW) != free:
        problems.append("FREE_LOW did not restart from FREE_UNITS")
    used = (await env.read(pg_reg(group, PG_USE))) & WIDTH_11
    await env.write(pg_reg(group, PG_WATERMARK), 0)
    if await env.read(pg_reg(group, PG_WATERMARK)) != used:
        problems.append("PG_WATERMARK did not restart from pg_used")
    await env.write(q_reg(8 + 5, Q_WATERMARK), 0)
    if await env.read(q_reg(8 + 5, Q_WATERMARK)) != used:
        problems.append("Q_WATERMARK did not restart from queue_used")

    env.pause_in(1, 0)
    await env.write(RESERVE, 0x90)
    await env.finish()
    env.check(problems)


async def flush_length(env: TmEnv, second_write: bool) -> tuple[int, int]:
    """Flush eight cells waiting for port 0. Returns the cycles from the write to the fall
    of the STATUS bit, polled at every access, and the cells that the flush took."""
    delivered = env.egress[0].cells
    env.stall(0)
    for prio in range(PRIORITIES):
        env.send(1, 0, prio, env.rng.randbytes(130))
    await env.wait_sent()
    await ClockCycles(env.dut.clk, 30)
    start = await env.write(FLUSH, 1)
    if second_write:
        await env.write(FLUSH, 1)
    while (await env.read(STATUS, check=False)) & 1:
        pass
    end = env.last_read_edge
    while env.flushing[0]:
        await ClockCycles(env.dut.clk, 4)
    env.stall(0, False)
    await env.drain()
    return end - start, PRIORITIES - (env.egress[0].cells - delivered)


@cocotb.test()
async def test_flush_collisions(dut):
    env = TmEnv(dut, seed=207)
    await env.start()
    problems = []

    # FLUSH written again while that port flushes is ignored
    single, flushed = await flush_length(env, False)
    await env.write(INT_STATUS, 0x1F)
    repeated, flushed_again = await flush_length(env, True)
    if repeated != single:
        problems.append(f"a flush took {single} cycles alone and {repeated} written twice")
    await ClockCycles(dut.clk, 50)
    if await env.read(STATUS) != 0:
        problems.append("a flush is running after the repeated write")
    got = await env.read(FLUSHED_CELLS)
    if got != flushed + flushed_again:
        problems.append(f"FLUSHED_CELLS {got}, {flushed + flushed_again} cells not delivered")

    # CTRL clears a port while it flushes: the flush ends, the port stays stopped
    await env.write(INT_STATUS, 0x1F)
    env.stall(0)
    env.send(0, 0, 1, env.rng.randbytes(64))
    await env.wait_sent()
    await ClockCycles(dut.clk, 20)
    await env.write(FLUSH, 1)
    await env.write(CTRL, 0x2)
    while env.flushing[0]:
        await ClockCycles(dut.clk, 4)
    if not await env.read(INT_STATUS) & INT_FLUSH_DONE[0]:
        problems.append("flush done 0 not set with the port disabled during the flush")
    # The cell that the reader had already started may still leave, but no other
    env.stall(0, False)
    env.send(1, 0, 6, env.rng.randbytes(64))
    await env.wait_sent()
    mark = env.now()
    await ClockCycles(dut.clk, 300)
    if any(prio == 6 for edge, prio in env.egress[0].first_beats if edge > mark):
        problems.append("a disabled port sent a cell after its flush")
    await env.write(CTRL, 0x3)

    # Both bits: each port flushes on its own
    env.stall(1)
    env.send(0, 1, 3, env.rng.randbytes(64))
    await env.wait_sent()
    await ClockCycles(dut.clk, 20)
    await env.write(INT_STATUS, 0x1F)
    await env.flush(0x3)
    status = await env.read(INT_STATUS)
    if status & (INT_FLUSH_DONE[0] | INT_FLUSH_DONE[1]) != INT_FLUSH_DONE[0] | INT_FLUSH_DONE[1]:
        problems.append(f"INT_STATUS {status:#x} after a flush of both ports")
    env.stall(1, False)
    await env.finish()
    env.check(problems)
