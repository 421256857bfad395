"""Package link registers: reset values, access types, counters, interrupts and collisions."""

from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from cocotb.utils import get_sim_time

from kor_plink_checker import FlitRecord, check_flit_log
from kor_plink_model import content_to_lanes, crc64_xz, decode_flit, symbol_position
from plink_env import CELL_CLASSES, LANES, PARTNER, SIDES, PlinkEnv, Rule, resolved
import plink_regs

REGS = plink_regs.load()
IRQ = plink_regs.interrupt_bits()
FIELDS = plink_regs.field_bits()
ALL_IRQ = REGS["INT_STATUS"].mask
STATE_MASK = FIELDS[("STATUS", "STATE")]
LINK_UP = FIELDS[("STATUS", "LINK_UP")]
ENABLE = FIELDS[("CTRL", "ENABLE")]
RETRAIN = FIELDS[("CTRL", "RETRAIN")]
CLEAR_COUNTERS = FIELDS[("CTRL", "CLEAR_COUNTERS")]
COUNTERS = [name for name, register in REGS.items() if register.access == "WC"]
STATE_DISABLED = 0
STATE_FLIT = 4
LINK_UP_TIMEOUT = 5000
UNMAPPED = (0x03C, 0x040, 0x07C, 0x0A0, 0x0FC, 0x154, 0x200, 0x800, 0xFFC)
MISALIGNED = (0x001, 0x002, 0x003, 0x01D, 0x036, 0x105, 0x153)
BACKPRESSURE = 0.3
CLOCK_PS = 2500


def reg(name: str) -> int:
    return REGS[name].address


def irq_bit(name: str) -> int:
    return 1 << IRQ[name]


@dataclass
class Access:
    cycle: int
    address: int
    data: int | None
    prdata: int
    pslverr: int
    pready: int


class Bus:
    """Our own APB master, so that the access cycle of every transfer is exact."""

    def __init__(self, dut, name: str):
        self.dut = dut
        self.name = name
        self.clk = dut.clk
        for signal in ("psel", "penable", "pwrite", "paddr", "pwdata", "prdata", "pready",
                       "pslverr", "irq"):
            setattr(self, signal, getattr(dut, f"{name}_{signal}"))

    def now(self) -> int:
        return resolved(self.dut.cycle)

    async def falling(self, cycle: int) -> None:
        """Resume at the falling edge inside the given cycle, or stay if already there."""
        if self.now() == cycle and get_sim_time("ps") % CLOCK_PS == 0:
            return
        await FallingEdge(self.clk)
        if cycle - self.now() > 3:
            await ClockCycles(self.clk, cycle - self.now() - 2)
            await FallingEdge(self.clk)
        while self.now() < cycle:
            await FallingEdge(self.clk)
        assert self.now() == cycle, f"{self.name.upper()}: access planned for {cycle} at {self.now()}"

    async def run(self, items: list, access: int | None = None) -> list:
        """Back-to-back transfers of (address, data or None), the first with its access
        cycle given, each next one two cycles later."""
        if access is None:
            await FallingEdge(self.clk)
        else:
            await self.falling(access - 1)
        results = []
        for address, data in items:
            self.psel.value = 1
            self.penable.value = 0
            self.paddr.value = address
            self.pwrite.value = int(data is not None)
            self.pwdata.value = 0 if data is None else data
            await FallingEdge(self.clk)
            self.penable.value = 1
            await Timer(200, "ps")
            results.append(Access(self.now(), address, data, resolved(self.prdata),
                                  resolved(self.pslverr), resolved(self.pready)))
            await FallingEdge(self.clk)
        self.psel.value = 0
        self.penable.value = 0
        self.pwrite.value = 0
        self.paddr.value = 0
        self.pwdata.value = 0
        for result in results:
            assert result.pready, f"{self.name.upper()}: pready low in access cycle {result.cycle}"
        return results

    async def read(self, address: int, access: int | None = None, error: bool = False) -> int:
        result = (await self.run([(address, None)], access))[0]
        assert result.pslverr == int(error), \
            f"{self.name.upper()}: read {address:#05x} pslverr {result.pslverr}"
        return result.prdata

    async def write(self, address: int, data: int, access: int | None = None,
                    error: bool = False) -> int:
        result = (await self.run([(address, data)], access))[0]
        assert result.pslverr == int(error), \
            f"{self.name.upper()}: write {address:#05x} pslverr {result.pslverr}"
        return result.cycle

    async def reads(self, names) -> dict:
        results = await self.run([(reg(name), None) for name in names])
        for result in results:
            assert not result.pslverr
        return {name: result.prdata for name, result in zip(names, results)}


def figure(env: PlinkEnv, name: str, value, target: str, passed: bool) -> None:
    env.log.info("FIGURE %s %s %s", name, value, target)
    assert passed, f"figure {name}: {value} misses {target}"


# Link set-up
async def start(dut, delay: int = 16) -> tuple:
    env = PlinkEnv(dut)
    for channel in env.channels.values():
        channel.set_delay(delay)
    buses = {name: Bus(dut, name) for name in SIDES}
    await env.reset()
    env.timeouts = {"request": [256], "replay": [1024]}
    return env, buses


async def wait_up(env: PlinkEnv, buses: dict, names=SIDES, timeout: int = LINK_UP_TIMEOUT) -> None:
    begin = buses["a"].now()
    pending = set(names)
    while pending:
        for name in sorted(pending):
            if await buses[name].read(reg("STATUS")) & LINK_UP:
                pending.discard(name)
        assert buses["a"].now() - begin < timeout, \
            f"link not up on {sorted(pending)} within {timeout} cycles"
        if pending:
            await ClockCycles(env.dut.clk, 16)


async def wait_down(env: PlinkEnv, bus: Bus, timeout: int = 2000) -> None:
    begin = bus.now()
    while await bus.read(reg("STATUS")) & LINK_UP:
        assert bus.now() - begin < timeout, f"{bus.name.upper()} link still up"
        await ClockCycles(env.dut.clk, 4)


def run_traffic(env: PlinkEnv, names=SIDES, classes=None, depth: int = 2) -> list:
    return [env.saturate(name, cls, depth=depth) for name in names
            for cls in (classes or env.classes())]


async def finish(env: PlinkEnv, flags: list) -> None:
    """Stop the sources, deliver everything, and check it with the flit log, judged with the
    smallest timeouts the test has set."""
    for flag in flags:
        flag["run"] = False
    env.no_backpressure()
    await env.drain(timeout=60000)
    await ClockCycles(env.dut.clk, 200)
    env.report()
    env.check(flit_log=False)
    # The reset of one side writes a restart line, and with one present the checker infers
    # no warm retrain, so we leave restarts of both kinds to its inference
    records = flit_lines(env)
    report = check_flit_log(records, delay=env.channels["ab"].delay(),
                            depths=(env.cell_slots, env.cell_slots, env.ctrl_slots),
                            ctrl_en=env.ctrl_en, request_timeout=min(env.timeouts["request"]),
                            replay_timeout=min(env.timeouts["replay"]))
    env.log.info("flit log: %d records, %s", len(records), report.counts)
    assert report.ok, "flit log:\n" + "\n".join(report.violations[:20])


def flit_lines(env: PlinkEnv) -> list:
    return [record for record in env.flit_records() if isinstance(record, FlitRecord)]


async def set_timeouts(env: PlinkEnv, bus: Bus, request: int | None = None,
                       replay: int | None = None) -> None:
    if request is not None:
        await bus.write(reg("REQUEST_TIMEOUT"), request)
        env.timeouts["request"].append(max(request, 1))
    if replay is not None:
        await bus.write(reg("REPLAY_TIMEOUT"), replay)
        env.timeouts["replay"].append(max(replay, 1))


# Chosen flits
def flit_cycle(env: PlinkEnv, direction: str, count: int) -> int:
    """Cycle of beat 0 of flit count on the sender's PHY, since flit mode began."""
    return env.channels[direction].count("mode_cycle") + 4 * count


def next_count(env: PlinkEnv, direction: str, ahead: int = 40) -> int:
    return env.channels[direction].count("flit_index") + ahead


def uncorrectable_codewords(codewords) -> list:
    """Equal bad bytes on symbols 0 and 1 of each codeword: S0 is 0 and S1 is not."""
    errors = []
    for codeword in codewords:
        for symbol in (0, 1):
            errors.append((*symbol_position(codeword, symbol), 0x5A))
    return errors


def forged_header(difference: int) -> list:
    """Bad bytes that change the header by an XOR and leave a flit the decoder corrects
    into a valid one.

    CRC-64 and the check symbols are linear over a fixed length, so the change they need does
    not depend on the flit. We inject every changed byte but one in each codeword and leave
    that one to the decoder.
    """
    body = bytearray(difference.to_bytes(40, "little")) + bytearray(256)
    crc = crc64_xz(bytes(body)) ^ crc64_xz(bytes(len(body)))
    lanes = content_to_lanes(bytes(body) + crc.to_bytes(8, "little"))
    errors = []
    for codeword in range(8):
        changed = [(lane, q, lanes[lane][q]) for lane, q in
                   (symbol_position(codeword, symbol) for symbol in range(40)) if lanes[lane][q]]
        errors += changed[1:]
    return errors


async def fresh_rules(env: PlinkEnv, direction: str) -> None:
    """Disarm every rule of a channel and let the harness see it. A disarm and an arm of the
    same rule in one time step toggle its go bit twice, and the new rule is never armed."""
    for index in range(4):
        env.channels[direction].disarm(index)
    await ClockCycles(env.dut.clk, 2)


def arm_bytes(env: PlinkEnv, direction: str, count: int, errors: list) -> None:
    """Spread up to 16 bad bytes over the four rules, all on one flit."""
    assert len(errors) <= 16, f"{len(errors)} bad bytes do not fit the rules"
    channel = env.channels[direction]
    for index in range(4):
        part = errors[4 * index:4 * index + 4]
        if part:
            channel.arm(index, Rule(count=count, bad_bytes=part))
        else:
            channel.disarm(index)


async def until_cycle(env: PlinkEnv, cycle: int) -> None:
    while env.cycle() < cycle:
        await ClockCycles(env.dut.clk, max(1, min(64, cycle - env.cycle())))


# Landing cycles
async def landing_offset(env: PlinkEnv, bus: Bus, address: int, mask: int, direction: str,
                         inject, before=None, tries: int = 2) -> int:
    """Cycles from beat 0 of a chosen flit on the sender's PHY to the cycle at the end of
    which its result lands in a register.

    Each try reads the register back to back, every second cycle, with the two tries on
    opposite parities, so the two candidate pairs share exactly one offset.
    """
    candidates = None
    for parity in range(tries):
        if before:
            await before()
        count = next_count(env, direction)
        first = flit_cycle(env, direction, count)
        inject(count)
        old = await bus.read(address) & mask
        results = await bus.run([(address, None)] * 60, access=first + parity)
        channel = env.channels[direction]
        assert channel.hit_cycle(0) == first, \
            f"flit {count} of {direction} was hit at {channel.hit_cycle(0)}, not {first}"
        previous = None
        for result in results:
            if result.prdata & mask != old:
                assert previous is not None, f"{address:#05x} changed before the flit was sent"
                found = {previous.cycle - first, previous.cycle + 1 - first}
                break
            previous = result
        else:
            raise AssertionError(f"register {address:#05x} did not change within "
                                 f"{results[-1].cycle - first} cycles of the flit")
        candidates = found if candidates is None else candidates & found
        await fresh_rules(env, direction)
    assert candidates and len(candidates) == 1, \
        f"register {address:#05x}: landing offsets {candidates} are not one cycle"
    return candidates.pop()


async def periodic_phase(bus: Bus, address: int) -> int:
    """Cycle modulo 4 in which a counter that steps once a flit lands."""
    candidates = set(range(4))
    for parity in range(2):
        begin = bus.now() + 4
        begin += (parity - begin) % 2
        results = await bus.run([(address, None)] * 8, access=begin)
        for earlier, later in zip(results, results[1:]):
            landed = {earlier.cycle % 4, (earlier.cycle + 1) % 4}
            if later.prdata != earlier.prdata:
                assert later.prdata == earlier.prdata + 1, \
                    f"{address:#05x} stepped from {earlier.prdata} to {later.prdata} in 2 cycles"
                candidates &= landed
            else:
                candidates -= landed
    assert len(candidates) == 1, f"{address:#05x}: step phases {candidates}"
    return candidates.pop()


# Reset values and access types
async def check_reset_values(env: PlinkEnv, bus: Bus, problems: list) -> None:
    name = bus.name.upper()
    order = [register for register in REGS.values() if register.access == "WC"]
    order += [register for register in REGS.values() if register.access != "WC"]
    results = await bus.run([(register.address, None) for register in order], access=None)
    for register, result in zip(order, results):
        if result.pslverr:
            problems.append(f"{name} {register.name}: pslverr on a mapped address")
        if register.reset is not None and result.prdata != register.reset:
            problems.append(f"{name} {register.name} reads {result.prdata:#010x} at cycle "
                            f"{result.cycle}, reset value {register.reset:#010x}")
        if result.prdata & ~register.mask:
            problems.append(f"{name} {register.name}: reserved bits read "
                            f"{result.prdata & ~register.mask:#010x}")
    status = results[order.index(REGS["STATUS"])].prdata
    if status & STATE_MASK in (6,) or status & LINK_UP:
        problems.append(f"{name} STATUS {status:#x} right after reset")


async def check_access_types(env: PlinkEnv, bus: Bus, problems: list) -> None:
    name = bus.name.upper()

    # With the link held disabled no event can land between a write and its read-back
    await bus.write(reg("CTRL"), 0)
    await ClockCycles(env.dut.clk, 20)
    await bus.write(reg("INT_STATUS"), ALL_IRQ)

    # Read-only and write-one-to-clear
    for register in REGS.values():
        if register.access == "RO" and register.name != "STATUS":
            before = await bus.read(register.address)
            await bus.write(register.address, ~before & 0xFFFFFFFF)
            after = await bus.read(register.address)
            if after != before:
                problems.append(f"{name} {register.name} ({register.access}) changed from "
                                f"{before:#x} to {after:#x} by a write")
        elif register.access == "W1C":
            await bus.write(register.address, 0xFFFFFFFF)
            value = await bus.read(register.address)
            if value:
                problems.append(f"{name} {register.name} reads {value:#x} after a write of ones "
                                "with no event")

    # Read-write: defined bits only, then back to reset
    for register in REGS.values():
        if register.access != "RW" or register.name == "CTRL":
            continue
        for pattern in (0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, 0):
            await bus.write(register.address, pattern)
            value = await bus.read(register.address)
            if value != pattern & register.mask:
                problems.append(f"{name} {register.name}: wrote {pattern:#010x}, read "
                                f"{value:#010x}, expected {pattern & register.mask:#010x}")
        await bus.write(register.address, register.reset)

    # Unmapped and misaligned addresses: error, read 0, write nothing
    for address in UNMAPPED + MISALIGNED:
        result = (await bus.run([(address, None)]))[0]
        if not result.pslverr or result.prdata:
            problems.append(f"{name} read of {address:#05x}: pslverr {result.pslverr}, prdata "
                            f"{result.prdata:#x}")
        result = (await bus.run([(address, 0xFFFFFFFF)]))[0]
        if not result.pslverr:
            problems.append(f"{name} write of {address:#05x} without pslverr")
    for register in REGS.values():
        if register.access == "RW" and register.name != "CTRL":
            value = await bus.read(register.address)
            if value != register.reset:
                problems.append(f"{name} {register.name} reads {value:#x} after writes to "
                                f"unmapped addresses, reset value {register.reset:#x}")

    # CTRL: commands read 0, reserved bits ignored, enable held
    for pattern, expected in ((0xFFFFFFF8, 0), (0xFFFFFFF9, ENABLE), (0x0, 0),
                              (CLEAR_COUNTERS, 0), (ENABLE | CLEAR_COUNTERS, ENABLE)):
        await bus.write(reg("CTRL"), pattern)
        value = await bus.read(reg("CTRL"))
        if value != expected:
            problems.append(f"{name} CTRL: wrote {pattern:#x}, read {value:#x}, expected "
                            f"{expected:#x}")


async def watch_prdata(bus: Bus, problems: list, flag: dict) -> None:
    """prdata is 0 outside the access cycle of a read of a mapped address, and pready high."""
    mapped = {register.address for register in REGS.values()}
    while flag["run"]:
        await FallingEdge(bus.clk)
        await Timer(300, "ps")
        reading = (resolved(bus.psel) and resolved(bus.penable) and not resolved(bus.pwrite)
                   and resolved(bus.paddr) in mapped)
        if not reading and resolved(bus.prdata):
            problems.append(f"{bus.name.upper()} prdata {resolved(bus.prdata):#x} in cycle "
                            f"{bus.now()} outside a read")
        if not resolved(bus.pready):
            problems.append(f"{bus.name.upper()} pready low in cycle {bus.now()}")


@cocotb.test()
async def test_reset_values_and_access(dut):
    """Every register on both sides right after reset: reset value, reserved bits, access
    type, and pslverr on unmapped and misaligned addresses, then traffic over the link."""
    env = PlinkEnv(dut)
    buses = {name: Bus(dut, name) for name in SIDES}
    env.timeouts = {"request": [256], "replay": [1024]}
    problems = []
    watch = {"run": True}

    # The first transfer has its setup phase in the first cycle out of reset
    await env.reset()
    first = buses["a"].now() + 1
    first_reads = [cocotb.start_soon(buses[name].run([(reg("ID"), None), (reg("VERSION"), None)],
                                                     access=first)) for name in SIDES]
    for name, task in zip(SIDES, first_reads):
        identity, version = await task
        if identity.prdata != REGS["ID"].reset or version.prdata != REGS["VERSION"].reset:
            problems.append(f"{name.upper()} first reads after reset: ID {identity.prdata:#x} "
                            f"VERSION {version.prdata:#x}")
    for name in SIDES:
        cocotb.start_soon(watch_prdata(buses[name], problems, watch))
    tasks = [cocotb.start_soon(check_reset_values(env, buses[name], problems)) for name in SIDES]
    for task in tasks:
        await task
    link_cycle = env.channels["ab"].count("mode_cycle")
    env.log.info("reset values read by cycle %d, flit mode of A began at cycle %d",
                 buses["a"].now(), link_cycle)

    tasks = [cocotb.start_soon(check_access_types(env, buses[name], problems)) for name in SIDES]
    for task in tasks:
        await task
    watch["run"] = False
    await ClockCycles(dut.clk, 2)
    assert not problems, "\n".join(problems[:30])

    # CTRL was cleared and set again above, so the link trains once more
    await wait_up(env, buses)
    env.backpressure(BACKPRESSURE)
    for name in SIDES:
        for cls in env.classes():
            env.send_random(name, cls, 6)
    await finish(env, [])


# Configuration registers
async def class_share(env: PlinkEnv, receiver: str, cycles: int) -> float:
    before = {cls: env.port_bytes(receiver, "m", cls) for cls in CELL_CLASSES}
    await ClockCycles(env.dut.clk, cycles)
    delivered = {cls: env.port_bytes(receiver, "m", cls) - before[cls] for cls in CELL_CLASSES}
    return delivered["cell0"] / max(1, sum(delivered.values()))


async def requests_for(env: PlinkEnv, side: str, seq: int, since: int) -> list:
    """Cycles of the flits of one side whose newest request is a new one for seq."""
    cycles = []
    last = None
    for record in flit_lines(env):
        if record.side != side.upper() or record.cycle < since:
            continue
        request = record.header.req0
        if request.valid and (last is None or request.number != last):
            last = request.number
            if request.seq == seq:
                cycles.append(record.cycle)
    return cycles


async def lose_with_replays(env: PlinkEnv, every_replay: bool) -> int:
    """Lose a new DATA flit of A, and its first replay or every replay. Gives its seq."""
    channel = env.channels["ab"]
    seq = (channel.count("last_seq") + 20) % 1024
    channel.arm(0, Rule(kind="data", seq=seq, replay=False, lose=True))
    channel.arm(1, Rule(kind="data", seq=seq, replay=True, lose=True, every=every_replay))
    begin = env.cycle()
    while channel.hits(0) == 0:
        assert env.cycle() - begin < 4000, f"seq {seq} was never sent"
        await ClockCycles(env.dut.clk, 8)
    return seq


def last_request_cycle(env: PlinkEnv, side: str) -> int:
    """Cycle of the last flit of one side that carried a new request, or -1."""
    last_cycle, last = -1, None
    for record in flit_lines(env):
        if record.side != side.upper():
            continue
        request = record.header.req0
        if request.valid and request.number != last:
            last_cycle, last = record.cycle, request.number
    return last_cycle


async def requests_settle(env: PlinkEnv, side: str, quiet: int) -> None:
    """Wait until a side has made no new request for quiet cycles."""
    begin = env.cycle()
    while env.cycle() - max(last_request_cycle(env, side), begin) < quiet:
        assert env.cycle() - begin < 20000, f"{side.upper()} kept making requests"
        await ClockCycles(env.dut.clk, 32)


async def rerequest_gap(env: PlinkEnv, bus_b: Bus, timeout: int) -> None:
    """Lose a flit and its first replay, and time B's second request for it."""
    effective = max(timeout, 1)
    await set_timeouts(env, bus_b, request=timeout)
    # REQ_TIMEOUTS also counts the marks of flits still missing from an earlier step, such as
    # those lost when A was disabled, so we start only once B has nothing left to ask for. A
    # missing flit is asked for again within three timer ticks, so a quiet spell longer than
    # that shows that no mark is left. The extra 64 cycles cover the request latency and the
    # channel delay before a flit reaches the log.
    await requests_settle(env, "b", 3 * max(effective // 2, 1) + 64)
    before = await bus_b.read(reg("REQ_TIMEOUTS"))
    since = env.cycle()
    seq = await lose_with_replays(env, every_replay=False)
    await ClockCycles(env.dut.clk, 3 * max(timeout, 1) + 400)
    cycles = await requests_for(env, "b", seq, since)
    assert len(cycles) >= 2, f"seq {seq} requested at {cycles} with REQUEST_TIMEOUT {timeout}"
    gap = cycles[1] - cycles[0]
    low = effective - 3
    high = 3 * max(effective // 2, 1) + 8
    figure(env, f"rerequest_gap_timeout_{timeout}", gap, f"{low}..{high}", low <= gap <= high)
    # Every re-request follows a tick that cleared the mark, and a mark can also expire while
    # the replay that makes a re-request unneeded is on its way, at most twice here (after the
    # last request and after the one before it, whose replay the test loses)
    counted = await bus_b.read(reg("REQ_TIMEOUTS")) - before
    rerequests = len(cycles) - 1
    assert rerequests <= counted <= rerequests + 2, \
        f"REQ_TIMEOUTS rose by {counted}, {rerequests} re-requests in the flit log"


async def bucket_burst(env: PlinkEnv, bus_a: Bus, depth: int, messages: int) -> int:
    """Cycles to deliver a burst of 64-byte control messages after the bucket has filled."""
    await bus_a.write(reg("BUCKET_DEPTH"), depth)
    await ClockCycles(env.dut.clk, 2500)
    before = env.port_bytes("b", "m", "ctrl")
    begin = env.cycle()
    for _ in range(messages):
        env.send("a", "ctrl", env.rng.randbytes(64))
    while env.port_bytes("b", "m", "ctrl") - before < 64 * messages:
        assert env.cycle() - begin < 20000, "control burst not delivered"
        await ClockCycles(env.dut.clk, 4)
    return env.cycle() - begin


@cocotb.test()
async def test_configuration(dut):
    """Weights, bucket rate and depth, both timeouts, the retrain limit, the retrain command
    and the enable each change what the link does.

    The weight and bucket figures need ports that never stall, so they run without
    backpressure. The rest runs with random backpressure on every port."""
    env, buses = await start(dut, delay=16)
    bus_a, bus_b = buses["a"], buses["b"]
    await wait_up(env, buses)

    # Weights, with both cell ports of A saturated
    flags = run_traffic(env, names=("a",), classes=CELL_CLASSES, depth=4)
    for weight in (0x0301, 0x0103, 0x0000, 0x0107):
        cell0 = weight & 0xFF or 1
        cell1 = weight >> 8 or 1
        share = cell0 / (cell0 + cell1)
        await bus_a.write(reg("WEIGHT"), weight)
        assert await bus_a.read(reg("WEIGHT")) == weight
        await ClockCycles(dut.clk, 1000)
        measured = await class_share(env, "b", 8000)
        figure(env, f"cell0_share_weight_{weight:04x}", f"{measured:.4f}",
               f"{share:.4f}+-0.02", abs(measured - share) <= 0.02)
    await bus_a.write(reg("WEIGHT"), REGS["WEIGHT"].reset)

    # Control rate under saturated cells
    if env.ctrl_en:
        flags.append(env.saturate("a", "ctrl", low=64, high=64, depth=4))
        # The control port takes at most 8 bytes a cycle, so rates stay below 0x800
        for rate in (0x800, 0x400, 0x600):
            await bus_a.write(reg("BUCKET_RATE"), rate)
            await ClockCycles(dut.clk, 1000)
            before = env.port_bytes("b", "m", "ctrl")
            await ClockCycles(dut.clk, 6000)
            measured = (env.port_bytes("b", "m", "ctrl") - before) / 6000
            target = rate / 256
            figure(env, f"ctrl_bytes_per_cycle_rate_{rate:03x}", f"{measured:.3f}",
                   f"{target:.3f}+-5%", abs(measured - target) <= 0.05 * target)
        flags[-1]["run"] = False
        await bus_a.write(reg("BUCKET_RATE"), REGS["BUCKET_RATE"].reset)

        # A deep bucket lets a burst through at the port's 8 bytes a cycle, a shallow one at
        # the token rate, which is set well below the port for the difference to show
        await ClockCycles(dut.clk, 500)
        messages = 48
        rate = 0x200
        await bus_a.write(reg("BUCKET_RATE"), rate)
        for depth in (64, 4096):
            cycles = await bucket_burst(env, bus_a, depth, messages)
            expected = max(64 * messages / 8, (64 * messages - depth) / (rate / 256))
            figure(env, f"ctrl_burst_cycles_depth_{depth}", cycles,
                   f"{expected:.0f}-50..+150", expected - 50 <= cycles <= expected + 150)
        await bus_a.write(reg("BUCKET_RATE"), REGS["BUCKET_RATE"].reset)
        await bus_a.write(reg("BUCKET_DEPTH"), REGS["BUCKET_DEPTH"].reset)
    for flag in flags:
        flag["run"] = False
    await env.drain()

    # The rest runs with traffic both ways and backpressure
    env.backpressure(BACKPRESSURE)
    flags = run_traffic(env)
    await ClockCycles(dut.clk, 300)

    # Request timeout: a lost replay is asked for again after REQUEST_TIMEOUT
    for timeout in (64, 256):
        await rerequest_gap(env, bus_b, timeout)
    await set_timeouts(env, bus_b, request=REGS["REQUEST_TIMEOUT"].reset)

    # Replay timeout: every replay lost, no request timer, the map is cleared every
    # REPLAY_TIMEOUT cycles that E stands still
    await set_timeouts(env, bus_b, request=0xFFFF, replay=300)
    before = await bus_b.read(reg("REPLAY_TIMEOUTS"))
    since = env.cycle()
    seq = await lose_with_replays(env, every_replay=True)
    await ClockCycles(dut.clk, 1100)
    env.channels["ab"].disarm(1)
    await ClockCycles(dut.clk, 600)
    cycles = await requests_for(env, "b", seq, since)
    gaps = [later - earlier for earlier, later in zip(cycles, cycles[1:])]
    counted = await bus_b.read(reg("REPLAY_TIMEOUTS")) - before
    assert gaps, f"seq {seq} requested at {cycles} with REPLAY_TIMEOUT 300"
    figure(env, "rerequest_gap_replay_timeout_300", gaps[0], "300+-16", abs(gaps[0] - 300) <= 16)
    assert counted == len(gaps), f"REPLAY_TIMEOUTS rose by {counted}, {len(gaps)} maps cleared " \
                                 f"in the flit log (requests at {cycles})"
    await set_timeouts(env, bus_b, request=REGS["REQUEST_TIMEOUT"].reset,
                       replay=REGS["REPLAY_TIMEOUT"].reset)
    await ClockCycles(dut.clk, 300)

    # Retrain limit: rejected flits in a row
    for limit, lost, retrain in ((4, 3, False), (4, 4, True), (16, 8, False), (0, 1, True)):
        await bus_b.write(reg("RETRAIN_LIMIT"), limit)
        assert await bus_b.read(reg("RETRAIN_LIMIT")) == limit
        before = await bus_b.read(reg("RETRAINS"))
        await fresh_rules(env, "ab")
        count = next_count(env, "ab")
        channel = env.channels["ab"]
        # Rules 0 to 3 lose single flits, and rule 3 carries on with every NOP for longer runs
        for index in range(min(lost, 4)):
            channel.arm(index, Rule(count=count + index, lose=True))
        extra = lost - 4
        if extra > 0:
            await until_cycle(env, flit_cycle(env, "ab", count + 3) - 8)
            channel.disarm(3)
            await ClockCycles(dut.clk, 1)
            channel.arm(3, Rule(lose=True, every=True))
            await until_cycle(env, flit_cycle(env, "ab", count + 3 + extra))
            channel.disarm(3)
        await until_cycle(env, flit_cycle(env, "ab", count + lost) + 200)
        for index in range(4):
            channel.disarm(index)
        await wait_up(env, buses)
        counted = await bus_b.read(reg("RETRAINS")) - before
        env.log.info("RETRAIN_LIMIT %d, %d flits lost in a row: %d retrains", limit, lost, counted)
        assert counted == int(retrain), \
            f"RETRAIN_LIMIT {limit} with {lost} flits lost in a row gave {counted} retrains"
        await ClockCycles(dut.clk, 200)
    await bus_b.write(reg("RETRAIN_LIMIT"), REGS["RETRAIN_LIMIT"].reset)

    # Retrain command
    before = await bus_b.read(reg("RETRAINS"))
    await bus_b.write(reg("CTRL"), ENABLE | RETRAIN)
    await ClockCycles(dut.clk, 100)
    await wait_up(env, buses)
    assert await bus_b.read(reg("RETRAINS")) - before == 1, "the retrain command was not counted"
    assert await bus_b.read(reg("CTRL")) == ENABLE

    # Enable: A disabled sends zeros and its state reads disabled
    await bus_a.write(reg("CTRL"), 0)
    await ClockCycles(dut.clk, 40)
    status = await bus_a.read(reg("STATUS"))
    assert status & STATE_MASK == STATE_DISABLED and not status & LINK_UP, \
        f"A STATUS {status:#x} after the enable was cleared"
    await wait_down(env, bus_b)
    flits = env.channels["ab"].count("flits")
    await ClockCycles(dut.clk, 400)
    assert env.channels["ab"].count("flits") == flits, "A sent flits while disabled"
    assert resolved(dut.a_phy_tx_data) == 0, "A drives its PHY while disabled"
    await bus_a.write(reg("CTRL"), ENABLE)
    await wait_up(env, buses)
    status = await bus_a.read(reg("STATUS"))
    assert status & STATE_MASK == STATE_FLIT, f"A STATUS {status:#x} after the enable returned"

    # A REQUEST_TIMEOUT of 0 acts as 1
    await rerequest_gap(env, bus_b, 0)
    await set_timeouts(env, bus_b, request=REGS["REQUEST_TIMEOUT"].reset)

    await finish(env, flags)


# Interrupts
async def clear_interrupts(buses: dict) -> None:
    for bus in buses.values():
        await bus.write(reg("INT_ENABLE"), 0)
        await bus.write(reg("INT_STATUS"), ALL_IRQ)
        await bus.write(reg("LANE_STATUS"), REGS["LANE_STATUS"].mask)


async def check_interrupt(env: PlinkEnv, bus: Bus, bit: int, allowed: int, event: str) -> int:
    """The bit is set, only bits the event can explain are set with it, irq follows
    INT_ENABLE and a write of 1 clears the bit alone."""
    name = bus.name.upper()
    status = await bus.read(reg("INT_STATUS"))
    assert status & bit, f"{name} INT_STATUS {status:#05x} after {event}: bit {bit:#05x} not set"
    assert not status & ~(allowed | bit), \
        f"{name} INT_STATUS {status:#05x} after {event}: bits beyond {allowed | bit:#05x}"
    await ClockCycles(env.dut.clk, 2)
    assert not resolved(bus.irq), f"{name} irq high with INT_ENABLE 0 after {event}"

    await bus.write(reg("INT_ENABLE"), bit)
    await ClockCycles(env.dut.clk, 2)
    assert resolved(bus.irq), f"{name} irq low with bit {bit:#05x} set and enabled"
    await bus.write(reg("INT_ENABLE"), ALL_IRQ & ~status)
    await ClockCycles(env.dut.clk, 2)
    assert not resolved(bus.irq) or await bus.read(reg("INT_STATUS")) & ~status, \
        f"{name} irq high with only disabled bits set"

    await bus.write(reg("INT_ENABLE"), bit)
    await bus.write(reg("INT_STATUS"), bit)
    after = await bus.read(reg("INT_STATUS"))
    assert not after & bit, f"{name} INT_STATUS bit {bit:#05x} still set after W1C"
    assert after & status & ~bit == status & ~bit, \
        f"{name} W1C of {bit:#05x} cleared other bits: {status:#05x} to {after:#05x}"
    await ClockCycles(env.dut.clk, 2)
    assert not resolved(bus.irq), f"{name} irq high after the only enabled bit was cleared"
    await bus.write(reg("INT_ENABLE"), 0)
    env.log.info("%s: INT_STATUS %#05x, bit %#05x raised by %s", name, status, bit, event)
    return status


@cocotb.test()
async def test_interrupts(dut):
    """Each INT_STATUS bit raised by its own event under traffic with backpressure."""
    env, buses = await start(dut, delay=16)
    bus_a, bus_b = buses["a"], buses["b"]
    link = irq_bit("Link up") | irq_bit("Link down")
    await wait_up(env, buses)
    for bus in buses.values():
        await check_interrupt(env, bus, irq_bit("Link up"), 0, "link up")
    env.backpressure(BACKPRESSURE)
    flags = run_traffic(env)
    await ClockCycles(dut.clk, 300)

    # Uncorrectable flit
    await clear_interrupts(buses)
    count = next_count(env, "ab")
    env.channels["ab"].arm(0, Rule(count=count, lose=True))
    await until_cycle(env, flit_cycle(env, "ab", count) + 200)
    await check_interrupt(env, bus_b, irq_bit("Uncorrectable"), 0, "a lost flit")
    assert not await bus_a.read(reg("INT_STATUS")), "A raised an interrupt for B's lost flit"

    # Request timeout
    await clear_interrupts(buses)
    await set_timeouts(env, bus_b, request=64)
    await lose_with_replays(env, every_replay=False)
    await ClockCycles(dut.clk, 500)
    await check_interrupt(env, bus_b, irq_bit("Request timeout"), irq_bit("Uncorrectable"),
                          "a lost replay")
    await set_timeouts(env, bus_b, request=REGS["REQUEST_TIMEOUT"].reset)

    # Replay timeout
    await clear_interrupts(buses)
    await set_timeouts(env, bus_b, request=0xFFFF, replay=200)
    await lose_with_replays(env, every_replay=True)
    await ClockCycles(dut.clk, 500)
    env.channels["ab"].disarm(1)
    await ClockCycles(dut.clk, 300)
    await check_interrupt(env, bus_b, irq_bit("Replay timeout"), irq_bit("Uncorrectable"),
                          "every replay lost")
    await set_timeouts(env, bus_b, request=REGS["REQUEST_TIMEOUT"].reset,
                       replay=REGS["REPLAY_TIMEOUT"].reset)
    await ClockCycles(dut.clk, 300)

    # Lane threshold
    await clear_interrupts(buses)
    await bus_b.write(reg("WINDOW"), 1)
    await bus_b.write(reg("THRESHOLD"), 1)
    count = next_count(env, "ab")
    env.channels["ab"].arm(0, Rule(count=count, bad_bytes=[(2, 5, 0x81)]))
    await until_cycle(env, flit_cycle(env, "ab", count) + 200)
    await check_interrupt(env, bus_b, irq_bit("Threshold"), 0, "a corrected byte on lane 2")
    lanes = await bus_b.read(reg("LANE_STATUS"))
    assert lanes == 1 << 2, f"LANE_STATUS {lanes:#x} after lane 2 reached THRESHOLD 1"
    await bus_b.write(reg("WINDOW"), REGS["WINDOW"].reset)
    await bus_b.write(reg("THRESHOLD"), REGS["THRESHOLD"].reset)

    # Retrain, with the link going down and up again
    await clear_interrupts(buses)
    await bus_b.write(reg("CTRL"), ENABLE | RETRAIN)
    await ClockCycles(dut.clk, 50)
    await wait_up(env, buses)
    await ClockCycles(dut.clk, 50)
    status = await check_interrupt(env, bus_b, irq_bit("Retrain"), link, "the retrain command")
    assert status & link == link, f"B INT_STATUS {status:#05x}: link down and up not both seen"
    await check_interrupt(env, bus_b, irq_bit("Link down"), irq_bit("Link up"), "the retrain")

    # Training failure with a dead lane
    await clear_interrupts(buses)
    env.channels["ab"].set_dead(1 << 1)
    begin = env.cycle()
    while not await bus_b.read(reg("INT_STATUS")) & irq_bit("Training failed"):
        assert env.cycle() - begin < 8000, "B never reported a training failure"
        await ClockCycles(dut.clk, 64)
    status = await bus_b.read(reg("STATUS"))
    assert status >> 8 & 0xF == 1 << 1, f"B STATUS {status:#x} with TX lane 1 dead"
    await check_interrupt(env, bus_b, irq_bit("Training failed"),
                          link | irq_bit("Retrain"), "a dead lane")
    env.channels["ab"].set_dead(0)
    await wait_up(env, buses, timeout=10000)

    # Cold restart of B after a reset of A
    await clear_interrupts(buses)
    env.allow_cuts()
    before = await bus_b.read(reg("COLD_RESTARTS"))
    await env.reset(["a"])
    await wait_up(env, buses)
    env.protect_from_now()
    await check_interrupt(env, bus_b, irq_bit("Cold restart"),
                          link | irq_bit("Retrain") | irq_bit("Training failed") | irq_bit("Uncorrectable"),
                          "a reset of A")
    assert await bus_b.read(reg("COLD_RESTARTS")) - before == 1
    assert not await bus_a.read(reg("COLD_RESTARTS")), "A counts a cold restart of its own reset"

    # Protocol error: a forged next field, 512 ahead of what B expects
    await clear_interrupts(buses)
    before = {name: await bus_b.read(reg(name)) for name in COUNTERS}
    env.allow_cuts()
    count = next_count(env, "ab")
    arm_bytes(env, "ab", count, forged_header(0x200 << 24))
    await until_cycle(env, flit_cycle(env, "ab", count) + 100)
    for index in range(4):
        env.channels["ab"].disarm(index)
    await wait_up(env, buses)
    env.protect_from_now()
    after = {name: await bus_b.read(reg(name)) for name in COUNTERS}
    errors = {name: after[name] - before[name] for name in
              ("ACK_ERRORS", "REQ_ERRORS", "SEQ_ERRORS", "PLACE_ERRORS", "CREDIT_ERRORS")}
    assert errors == {"ACK_ERRORS": 0, "REQ_ERRORS": 0, "SEQ_ERRORS": 1, "PLACE_ERRORS": 0,
                      "CREDIT_ERRORS": 0}, f"B error counters after a forged next field: {errors}"
    await check_interrupt(env, bus_b, irq_bit("Protocol error"),
                          link | irq_bit("Retrain") | irq_bit("Cold restart")
                          | irq_bit("Training failed") | irq_bit("Uncorrectable"),
                          "a next field out of range")

    await clear_interrupts(buses)
    await finish(env, flags)


# Lane statistics
async def window_flits(env: PlinkEnv, bus: Bus, offset: int, count: int, flits: int,
                       plan: dict | None, reads=("LANE_WINDOW[0]",),
                       read_flits: int | None = None) -> list:
    """Arm bad bytes on flits count to count + flits - 1 and read up to two registers after
    each of the first read_flits lands, before the next one does."""
    assert len(reads) <= 2
    if plan is not None:
        await arm_plan(env, count, plan)
    values = []
    for index in range(flits if read_flits is None else read_flits):
        landing = flit_cycle(env, "ab", count + index) + offset
        result = await bus.run([(reg(name), None) for name in reads], access=landing + 2)
        values.append([access.prdata for access in result])
    return values


async def arm_plan(env: PlinkEnv, count: int, plan: dict) -> None:
    await fresh_rules(env, "ab")
    rules = [index for index in sorted(plan) if plan[index]]
    assert len(rules) <= 4, "a window plan takes at most four rules"
    for rule, index in enumerate(rules):
        if isinstance(plan[index], tuple):
            env.channels["ab"].arm(rule, Rule(count=count + index, burst=plan[index]))
        else:
            env.channels["ab"].arm(rule, Rule(count=count + index, bad_bytes=plan[index]))


def lane_burst(lane: int) -> tuple:
    """57 bits from the start of a lane: one bad byte in each of the 8 codewords."""
    return (lane, 0, 57, False)


def lane_bytes(lane: int, number: int) -> list:
    """number bad bytes on one lane, each in its own codeword."""
    return [(lane, q, 0x3C) for q in range(number)]


async def align_window(env: PlinkEnv, bus: Bus, offset: int, window: int,
                       plan: dict | None = None) -> int:
    """Make every flit end a window, then start windows of the given length so that the
    first one begins with a flit we know, and arm the plan from that flit on. Gives that
    flit's count."""
    await bus.write(reg("WINDOW"), 1)
    count = next_count(env, "ab", 30)
    if plan:
        await arm_plan(env, count, plan)
    landing = flit_cycle(env, "ab", count) + offset
    # The write lands two cycles before that flit's result, well clear of the one before it
    await bus.write(reg("WINDOW"), window, access=landing - 2)
    return count


@cocotb.test()
async def test_lane_threshold(dut):
    """Windows, thresholds and the lane event, one event per lane per window."""
    env, buses = await start(dut, delay=16)
    bus_b = buses["b"]
    await wait_up(env, buses)
    env.backpressure(BACKPRESSURE)
    flags = run_traffic(env)
    await ClockCycles(dut.clk, 200)

    offset = await landing_offset(env, bus_b, reg("LANE_WINDOW[0]"), 0xFFFF, "ab",
                                  lambda count: env.channels["ab"].arm(
                                      0, Rule(count=count, bad_bytes=[(0, 9, 0x11)])),
                                  before=lambda: bus_b.write(reg("WINDOW"), 0x100000))
    env.log.info("lane statistics land %d cycles after beat 0 of the flit on A's PHY", offset)
    base = {lane: await bus_b.read(reg(f"LANE_CORRECTED[{lane}]")) for lane in range(LANES)}

    # The worked example: 3, 3, 3 and 1 bytes on lane 0, WINDOW 4, THRESHOLD 10
    await clear_interrupts(buses)
    await bus_b.write(reg("THRESHOLD"), 10)
    plan = {0: lane_bytes(0, 3), 1: lane_bytes(0, 3), 2: lane_bytes(0, 3), 3: lane_bytes(0, 1)}
    count = await align_window(env, bus_b, offset, 4, plan)
    values = await window_flits(env, bus_b, offset, count, 4, None,
                                reads=("LANE_WINDOW[0]", "LANE_STATUS"))
    windows = [value[0] for value in values]
    statuses = [value[1] for value in values]
    assert windows == [3, 6, 9, 0], f"LANE_WINDOW[0] read {windows}, expected [3, 6, 9, 0]"
    assert statuses == [0, 0, 0, 1], f"LANE_STATUS read {statuses}, expected [0, 0, 0, 1]"
    assert await bus_b.read(reg("INT_STATUS")) & irq_bit("Threshold"), \
        "INT_STATUS threshold bit not set"
    corrected = await bus_b.read(reg("LANE_CORRECTED[0]")) - base[0]
    assert corrected == 10, f"LANE_CORRECTED[0] rose by {corrected}, 10 bytes corrected"

    # 8 bytes a flit: one event at the second flit, none later in the window
    await clear_interrupts(buses)
    burst = lane_burst(1)
    count = await align_window(env, bus_b, offset, 4, {index: burst for index in range(4)})
    values = await window_flits(env, bus_b, offset, count, 4, None,
                                reads=("LANE_WINDOW[1]", "LANE_STATUS"))
    assert [value[0] for value in values] == [8, 16, 24, 0], \
        f"LANE_WINDOW[1] read {[value[0] for value in values]}"
    assert [value[1] for value in values] == [0, 2, 2, 2], \
        f"LANE_STATUS read {[value[1] for value in values]}"
    await bus_b.write(reg("LANE_STATUS"), 2)
    values = await window_flits(env, bus_b, offset, next_count(env, "ab", 20), 1, None,
                                reads=("LANE_STATUS",))
    assert values[0][0] == 0, "LANE_STATUS bit 1 back without a new event"

    # Cleared in mid-window: no second event in the same window, one in the next
    await clear_interrupts(buses)
    await bus_b.write(reg("THRESHOLD"), 8)
    eight = lane_burst(3)
    count = await align_window(env, bus_b, offset, 4, {0: eight, 1: eight, 4: eight})
    landing = flit_cycle(env, "ab", count) + offset
    results = await bus_b.run([(reg("LANE_STATUS"), None), (reg("LANE_STATUS"), 8)],
                              access=landing + 2)
    assert results[0].prdata == 8, f"LANE_STATUS {results[0].prdata:#x} after 8 bytes on lane 3"
    values = []
    for index in (1, 4):
        landing = flit_cycle(env, "ab", count + index) + offset
        values.append(await bus_b.read(reg("LANE_STATUS"), access=landing + 2))
    assert values == [0, 8], f"LANE_STATUS read {values} at the second flit of the window and " \
                             "the first of the next, expected [0, 8]"

    # Every lane in one window, each once
    await clear_interrupts(buses)
    await bus_b.write(reg("THRESHOLD"), 4)
    plan = {index: [(lane, 8 * index + lane, 0x77) for lane in range(LANES)]
            for index in range(4)}
    count = await align_window(env, bus_b, offset, 4, plan)
    values = await window_flits(env, bus_b, offset, count, 4, None,
                                reads=("LANE_STATUS", "LANE_WINDOW[2]"))
    assert [value[0] for value in values] == [0, 0, 0, 0xF], \
        f"LANE_STATUS read {[value[0] for value in values]} with one byte a flit on every lane"

    # WINDOW written below the flits already counted ends the window with the next flit
    await clear_interrupts(buses)
    await bus_b.write(reg("THRESHOLD"), 100)
    plan = {index: lane_bytes(2, 2) for index in range(3)}
    count = await align_window(env, bus_b, offset, 8, plan)
    values = await window_flits(env, bus_b, offset, count, 3, None, reads=("LANE_WINDOW[2]",),
                                read_flits=2)
    landing = flit_cycle(env, "ab", count + 2) + offset
    results = await bus_b.run([(reg("WINDOW"), 2), (reg("LANE_WINDOW[2]"), None),
                               (reg("LANE_WINDOW[2]"), None)], access=landing + 2)
    values = [value[0] for value in values] + [results[1].prdata, results[2].prdata]
    assert values == [2, 4, 6, 0], \
        f"LANE_WINDOW[2] read {values} with WINDOW written to 2 after the third flit of 8"

    # THRESHOLD written at or below a lane's count raises it with the next flit
    count = await align_window(env, bus_b, offset, 8, {0: lane_bytes(1, 4)})
    values = await window_flits(env, bus_b, offset, count, 1, None,
                                reads=("LANE_WINDOW[1]", "LANE_STATUS"))
    assert values == [[4, 0]], f"LANE_WINDOW[1] and LANE_STATUS read {values}"
    landing = flit_cycle(env, "ab", count + 1) + offset
    results = await bus_b.run([(reg("THRESHOLD"), 4), (reg("LANE_STATUS"), None),
                               (reg("LANE_STATUS"), None)], access=landing + 2)
    lanes = [results[1].prdata, results[2].prdata]
    assert lanes == [0, 2], f"LANE_STATUS read {lanes} around the flit after THRESHOLD was " \
                            "written down to 4"

    await bus_b.write(reg("WINDOW"), REGS["WINDOW"].reset)
    await bus_b.write(reg("THRESHOLD"), REGS["THRESHOLD"].reset)
    await clear_interrupts(buses)
    await finish(env, flags)


# Collisions
async def clear_race(env: PlinkEnv, bus: Bus, offset: int, inject, write, read_name: str,
                     shift: int) -> int:
    """Inject on a chosen flit, write in the landing cycle plus shift, and read afterwards."""
    count = next_count(env, "ab")
    landing = flit_cycle(env, "ab", count) + offset
    inject(count)
    address, data = write
    await bus.write(address, data, access=landing + shift)
    value = await bus.read(reg(read_name), access=landing + shift + 2)
    for index in range(4):
        env.channels["ab"].disarm(index)
    await ClockCycles(env.dut.clk, 40)
    return value


@cocotb.test()
async def test_collisions(dut):
    """Register accesses in the cycle an event lands, timed through the channel."""
    env, buses = await start(dut, delay=16)
    bus_b = buses["b"]
    await wait_up(env, buses)
    env.backpressure(BACKPRESSURE)
    flags = run_traffic(env)
    await ClockCycles(dut.clk, 200)
    ab = env.channels["ab"]

    # RX_FLITS steps once a flit: a clear in its landing cycle leaves that step
    phase = await periodic_phase(bus_b, reg("RX_FLITS"))
    env.log.info("RX_FLITS lands in cycles %d modulo 4", phase)
    for shift, expected in ((-1, 1), (0, 1), (1, 0), (2, 0)):
        for write in ((reg("RX_FLITS"), 0), (reg("CTRL"), ENABLE | CLEAR_COUNTERS)):
            landing = bus_b.now() + 12
            landing += (phase - landing) % 4
            await bus_b.write(write[0], write[1], access=landing + shift)
            value = await bus_b.read(reg("RX_FLITS"), access=landing + shift + 2)
            assert value == expected, \
                f"RX_FLITS reads {value} after a write of {write[1]:#x} to {write[0]:#05x} " \
                f"{shift:+d} cycles from its landing, expected {expected}"
    landing = bus_b.now() + 12
    landing += (phase - landing) % 4
    old = await bus_b.read(reg("RX_FLITS"), access=landing)
    new = await bus_b.read(reg("RX_FLITS"), access=landing + 2)
    assert new == old + 1, f"RX_FLITS read {old} in its landing cycle and {new} after"

    # UNCORRECTABLE: eight codewords of one flit land at once
    unc = await landing_offset(env, bus_b, reg("UNCORRECTABLE"), 0xFFFFFFFF, "ab",
                               lambda count: ab.arm(0, Rule(count=count, lose=True)))
    env.log.info("UNCORRECTABLE lands %d cycles after beat 0 on A's PHY", unc)
    eight = lambda count: arm_bytes(env, "ab", count, uncorrectable_codewords(range(8)))
    before = await bus_b.read(reg("UNCORRECTABLE"))
    count = next_count(env, "ab")
    eight(count)
    landing = flit_cycle(env, "ab", count) + unc
    reads = await bus_b.run([(reg("UNCORRECTABLE"), None)] * 2, access=landing)
    assert [access.prdata - before for access in reads] == [0, 8], \
        f"UNCORRECTABLE read {[access.prdata - before for access in reads]} around the landing " \
        "of a flit with 8 uncorrectable codewords"
    for index in range(4):
        ab.disarm(index)
    await ClockCycles(dut.clk, 40)
    for shift, expected in ((0, 8), (1, 0)):
        for write in ((reg("UNCORRECTABLE"), 0x1234), (reg("CTRL"), ENABLE | CLEAR_COUNTERS)):
            value = await clear_race(env, bus_b, unc, eight, write, "UNCORRECTABLE", shift)
            assert value == expected, f"UNCORRECTABLE reads {value} after a clear {shift:+d} " \
                                      f"cycles from a landing of 8, expected {expected}"

    # LANE_CORRECTED: a 57-bit burst on lane 2 corrects 8 bytes in one flit
    lane = await landing_offset(env, bus_b, reg("LANE_CORRECTED[2]"), 0xFFFFFFFF, "ab",
                                lambda count: ab.arm(0, Rule(count=count,
                                                             bad_bytes=[(2, 3, 0x40)])))
    burst = lambda count: ab.arm(0, Rule(count=count, burst=(2, 100, 57, False)))
    for shift, expected in ((0, 8), (1, 0), (-1, 8)):
        value = await clear_race(env, bus_b, lane, burst, (reg("LANE_CORRECTED[2]"), 0),
                                 "LANE_CORRECTED[2]", shift)
        assert value == expected, f"LANE_CORRECTED[2] reads {value} after a clear {shift:+d} " \
                                  f"cycles from the landing of 8 bytes, expected {expected}"

    # INT_STATUS: a W1C in the cycle the bit is set leaves it set
    bit = irq_bit("Uncorrectable")
    clear_bit = lambda: bus_b.write(reg("INT_STATUS"), ALL_IRQ)
    status = await landing_offset(env, bus_b, reg("INT_STATUS"), bit, "ab",
                                  lambda count: ab.arm(0, Rule(count=count, lose=True)),
                                  before=clear_bit)
    for shift, expected in ((0, bit), (1, 0), (-1, bit)):
        await clear_bit()
        value = await clear_race(env, bus_b, status,
                                 lambda count: ab.arm(0, Rule(count=count, lose=True)),
                                 (reg("INT_STATUS"), bit), "INT_STATUS", shift)
        assert value & bit == expected, f"INT_STATUS {value:#05x} after a W1C {shift:+d} " \
                                        "cycles from its event"

    # LANE_STATUS: the same with every flit its own window
    await bus_b.write(reg("WINDOW"), 1)
    await bus_b.write(reg("THRESHOLD"), 1)
    clear_lanes = lambda: bus_b.write(reg("LANE_STATUS"), 0xF)
    one_byte = lambda count: ab.arm(0, Rule(count=count, bad_bytes=[(1, 12, 0x09)]))
    lanes = await landing_offset(env, bus_b, reg("LANE_STATUS"), 0x2, "ab", one_byte,
                                 before=clear_lanes)
    for shift, expected in ((0, 2), (1, 0), (-1, 2)):
        await clear_lanes()
        value = await clear_race(env, bus_b, lanes, one_byte, (reg("LANE_STATUS"), 2),
                                 "LANE_STATUS", shift)
        assert value == expected, f"LANE_STATUS {value:#x} after a W1C {shift:+d} cycles " \
                                  "from its event"
    await bus_b.write(reg("WINDOW"), REGS["WINDOW"].reset)
    await bus_b.write(reg("THRESHOLD"), REGS["THRESHOLD"].reset)
    await bus_b.write(reg("INT_STATUS"), ALL_IRQ)
    await bus_b.write(reg("LANE_STATUS"), 0xF)
    env.log.info("landing offsets after beat 0 on A's PHY: UNCORRECTABLE %d, LANE_CORRECTED "
                 "%d, INT_STATUS %d, LANE_STATUS %d", unc, lane, status, lanes)
    await finish(env, flags)


# Counters against the model
def expected_decode(records: list, sender: str) -> dict:
    """FEC and CRC results at the receiver of every flit the sender put on the channel."""
    totals = {"UNCORRECTABLE": 0, "FEC_REJECTS": 0, "CRC_REJECTS": 0}
    totals.update({f"LANE_CORRECTED[{lane}]": 0 for lane in range(LANES)})
    for record in records:
        if record.side != sender.upper() or record.rx_beats is None:
            continue
        decoded = decode_flit(record.rx_beats)
        totals["UNCORRECTABLE"] += decoded.uncorrectable
        if decoded.uncorrectable:
            totals["FEC_REJECTS"] += 1
        elif not decoded.crc_ok:
            totals["CRC_REJECTS"] += 1
        for lane in range(LANES):
            totals[f"LANE_CORRECTED[{lane}]"] += decoded.lane_corrected[lane]
    return totals


@cocotb.test()
async def test_counters_against_model(dut):
    """Traffic both ways with chosen errors on both channels; every counter against the
    injections and the protocol checker run on the flit log."""
    from kor_plink_model import miscorrected_pair

    env, buses = await start(dut, delay=32)
    await wait_up(env, buses)
    env.backpressure(BACKPRESSURE)
    flags = run_traffic(env)
    await set_timeouts(env, buses["b"], request=24)
    await ClockCycles(dut.clk, 300)

    # Chosen errors, one flit at a time on each channel
    plans = {
        "ab": [Rule(bad_bytes=[(0, 1, 0x10), (1, 10, 0x20), (2, 19, 0x30), (3, 28, 0x40)]),
               Rule(lose=True), Rule(burst=(3, 200, 57, True)),
               Rule(bad_bytes=miscorrected_pair(2)[0]), Rule(lose=True),
               Rule(bad_bytes=uncorrectable_codewords((3, 5))),
               Rule(bad_bytes=[(2, 72, 0x01), (3, 79, 0x80)]),
               Rule(bad_bytes=miscorrected_pair(6)[0]), Rule(lose=True)],
        "ba": [Rule(lose=True), Rule(bad_bytes=[(1, 40, 0xFF), (1, 41, 0xFF)]),
               Rule(bad_bytes=miscorrected_pair(4)[0]), Rule(lose=True),
               Rule(burst=(0, 320, 30, False))],
    }
    for step in range(max(len(plan) for plan in plans.values())):
        counts = {}
        for direction, plan in plans.items():
            if step < len(plan):
                rule = plan[step]
                rule.count = next_count(env, direction, 30)
                env.channels[direction].arm(0, rule)
                counts[direction] = rule.count
        for direction, count in counts.items():
            await until_cycle(env, flit_cycle(env, direction, count) + 8)
            assert env.channels[direction].hits(0) == 1, f"rule of step {step} missed"
        await ClockCycles(dut.clk, 400)

    # A short spell of random bit errors on both channels
    for channel in env.channels.values():
        channel.set_ber(1e-5)
    await ClockCycles(dut.clk, 2000)
    for channel in env.channels.values():
        channel.set_ber(0)

    for flag in flags:
        flag["run"] = False
    env.no_backpressure()
    await env.drain(timeout=60000)
    await ClockCycles(dut.clk, 500)

    # Read everything, then judge it against the log of the same span
    values = {}
    read_cycle = {}
    for name in SIDES:
        results = await buses[name].run([(reg(counter), None) for counter in COUNTERS])
        values[name] = {counter: result.prdata for counter, result in zip(COUNTERS, results)}
        read_cycle[name] = results[COUNTERS.index("RX_FLITS")].cycle
    records = flit_lines(env)
    report = check_flit_log(records, delay=env.channels["ab"].delay(),
                            depths=(env.cell_slots, env.cell_slots, env.ctrl_slots),
                            ctrl_en=env.ctrl_en, request_timeout=24, replay_timeout=1024)
    problems = [f"flit log: {violation}" for violation in report.violations[:10]]
    matched = 0
    compared = 0
    delays = {}
    for name in SIDES:
        partner = PARTNER[name]
        mine = report.counts[name.upper()]
        theirs = report.counts[partner.upper()]
        expected = expected_decode(records, partner)
        expected.update({
            "TX_DATA": mine["tx_new"], "TX_REPLAYS": mine["tx_replayed"],
            "RX_DATA": mine["rx_new"], "RX_DUPLICATES": mine["rx_duplicates"],
            "REQ_SENT": mine["requests_sent"],
            "REQ_QUEUED": mine["requests_taken"] - mine["requests_for_acked"],
            "REQ_DROPPED": mine["requests_for_acked"],
            "REPLAY_TIMEOUTS": 0, "RETRAINS": 0, "COLD_RESTARTS": 0, "FLUSH_DROPPED": 0,
            "ACK_ERRORS": 0, "REQ_ERRORS": 0, "SEQ_ERRORS": 0, "PLACE_ERRORS": 0,
            "CREDIT_ERRORS": 0,
        })
        assert mine["rx_accepted"] + mine["rx_rejected"] >= theirs["tx_new"]

        # REQ_TIMEOUTS counts the timer ticks that cleared a requested mark. One tick can
        # clear several marks, and a flit can arrive between its tick and its re-request, so
        # the log bounds the count without fixing it.
        compared += 1
        timeouts = values[name]["REQ_TIMEOUTS"]
        if mine["re_requests"] == 0:
            within = timeouts == 0 or timeouts <= mine["requests_sent"]
        else:
            within = 1 <= timeouts <= mine["requests_sent"]
        if within:
            matched += 1
        else:
            problems.append(f"{name.upper()} REQ_TIMEOUTS reads {timeouts}, with "
                            f"{mine['re_requests']} re-requests of {mine['requests_sent']} "
                            "requests in the flit log")
        for counter, value in expected.items():
            compared += 1
            if values[name][counter] == value:
                matched += 1
            else:
                problems.append(f"{name.upper()} {counter} reads {values[name][counter]}, "
                                f"model {value}")

        # RX_FLITS moves with every NOP, and the specification gives no delay from the PHY to
        # its count, so we look for one fixed delay that explains the value read
        arrived = sorted(record.rx_cycle for record in records if record.side == partner.upper())
        fits = [delay for delay in range(0, 64)
                if sum(1 for cycle in arrived if cycle + delay < read_cycle[name])
                == values[name]["RX_FLITS"]]
        delays[name] = set(fits)
        if not fits:
            problems.append(f"{name.upper()} RX_FLITS reads {values[name]['RX_FLITS']}, "
                            f"{len(arrived)} flits logged")
        env.log.info("%s counters %s; model decode %s; RX_FLITS fits a delay of %s cycles",
                     name.upper(), values[name], expected_decode(records, partner), fits[:3])
    # Both sides are the same design on the same channel, so one delay must fit both
    compared += 1
    if delays["a"] & delays["b"]:
        matched += 1
    else:
        problems.append(f"RX_FLITS fits a delay of {sorted(delays['a'])} cycles at A and "
                        f"{sorted(delays['b'])} at B, so one side counts flits the other does "
                        "not")

    # B asks again for every flit whose replay took longer than REQUEST_TIMEOUT 24 allows
    limit = 3 * (24 // 2) + 16
    asked = {}
    for record in records:
        if record.side == "B" and record.header.req0.valid:
            asked.setdefault(record.header.req0.number, (record.cycle, record.header.req0.seq))
    first_asked = {}
    for cycle, seq in sorted(asked.values()):
        first_asked.setdefault(seq, []).append(cycle)
    for seq, cycles in first_asked.items():
        replays = [record.rx_cycle for record in records if record.side == "A"
                   and record.header.kind and record.header.replay and record.header.seq == seq
                   and record.cycle > cycles[0]]
        if replays and replays[0] - cycles[0] > limit and len(cycles) < 2:
            problems.append(f"B asked for seq {seq} once at cycle {cycles[0]}, and its replay "
                            f"reached B {replays[0] - cycles[0]} cycles later with "
                            "REQUEST_TIMEOUT 24")
    compared += 1
    if not any("REQUEST_TIMEOUT 24" in problem for problem in problems):
        matched += 1

    injected = {"ab": sum(1 for record in records if record.side == "A" and record.rx_beats),
                "ba": sum(1 for record in records if record.side == "B" and record.rx_beats)}
    env.log.info("flits with injections: %s", injected)
    for problem in problems:
        env.log.error("%s", problem)
    figure(env, "counters_matching_model", f"{matched}/{compared}", f"{compared}/{compared}",
           matched == compared and not report.violations)

    # WC: a write of any data clears, and the clear command clears all
    for name in SIDES:
        bus = buses[name]
        for counter in COUNTERS:
            if counter != "RX_FLITS" and values[name][counter]:
                await bus.write(reg(counter), 0xDEADBEEF)
                value = await bus.read(reg(counter))
                assert value == 0, f"{name.upper()} {counter} reads {value} after a write"
        await bus.write(reg("RX_FLITS"), 0)
        assert await bus.read(reg("RX_FLITS")) <= 1
        await ClockCycles(dut.clk, 400)
        assert await bus.read(reg("RX_FLITS")) >= 99
        await bus.write(reg("CTRL"), ENABLE | CLEAR_COUNTERS)
        after = await bus.reads(COUNTERS)
        assert after["RX_FLITS"] <= 4 and all(value == 0 for counter, value in after.items()
                                               if counter != "RX_FLITS"), \
            f"{name.upper()} counters after the clear command: {after}"
        assert await bus.read(reg("CTRL")) == ENABLE

    await finish(env, [])
