"""Package link: a reset of one side, with and without a gap in flight, and the first cycle
after reset."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiStreamFrame

from kor_plink_checker import FlitRecord, ProtocolChecker, check_flit_log
from kor_plink_model import KIND_DATA
from kor_plink_streams import legal_delivery
from plink_env import (COLD_RESTARTS, DIRECTION, FLUSH_DROPPED, ID, ID_VALUE, INT_ENABLE,
                       INT_STATUS, PARTNER, REQ_SENT, SIDES, TX_REPLAYS, PlinkEnv, Rule,
                       resolved)
from test_plink_link import bring_up, start
from test_plink_training import BACKPRESSURE, INT_LINK_UP, IRQ_LATENCY, irq_cycle

INT_COLD_RESTART = 1 << 4
BEAT_WIDTH = {"cell0": 64, "cell1": 64, "ctrl": 8}


class Streams:
    """Every cell offered and delivered per side and class, in order, for legal_delivery."""

    def __init__(self, env: PlinkEnv):
        self.offered = {key: [] for key in env.boards}
        self.delivered = {key: [] for key in env.boards}
        for key, board in env.boards.items():
            board.sent = self._wrap_sent(board.sent, self.offered[key])
            board.received = self._wrap_received(board.received, self.delivered[key])

    @staticmethod
    def _wrap_sent(method, frames: list):
        def sent(frame):
            frames.append(frame)
            method(frame)
        return sent

    @staticmethod
    def _wrap_received(method, cells: list):
        def received(frame):
            cells.append((bytes(frame.tdata), bool(getattr(frame, "truncated", False))))
            method(frame)
        return received

    def first_started_after(self, key, time) -> int:
        """Index of the first cell that its source took from its queue after time."""
        for index, frame in enumerate(self.offered[key]):
            if frame.sim_time_start is None or frame.sim_time_start > time:
                return index
        return len(self.offered[key])

    def check(self, key, restarts: int, first_unstarted=None) -> list:
        offered = [bytes(frame.tdata) for frame in self.offered[key]]
        ok, reason = legal_delivery(offered, self.delivered[key], first_unstarted, restarts)
        return [] if ok else [f"{key[0].upper()} to {PARTNER[key[0]].upper()} {key[1]}: "
                              f"{reason}"]

    def cuts(self, key) -> int:
        return sum(1 for _, cut in self.delivered[key] if cut)


def flit_segments(env: PlinkEnv, resets: list) -> list:
    """Flit records split at each reset: the reset side's flits at the reset, and the
    partner's at its first gap after it, where it leaves flit mode to train with the reset
    side and flush."""
    records = [record for record in env.flit_records() if isinstance(record, FlitRecord)]
    bounds = {name.upper(): [] for name in SIDES}
    for cycle, name in resets:
        bounds[name.upper()].append(cycle)
        partner = PARTNER[name].upper()
        cycles = [record.cycle for record in records
                  if record.side == partner and record.cycle > cycle]
        gap = next((later for earlier, later in zip(cycles, cycles[1:]) if later - earlier > 4),
                   None)
        assert gap is not None, f"{partner} never left flit mode after the reset of {name}"
        bounds[partner].append(gap)
    segments = [[] for _ in range(len(resets) + 1)]
    for record in records:
        segments[sum(1 for bound in bounds[record.side] if record.cycle >= bound)].append(record)
    return segments


def check_segments(env: PlinkEnv, resets: list) -> list:
    problems = []
    for number, records in enumerate(flit_segments(env, resets)):
        report = check_flit_log(records, delay=env.channels["ab"].delay(),
                                depths=(env.cell_slots, env.cell_slots, env.ctrl_slots),
                                ctrl_en=env.ctrl_en)
        env.log.info("flit log part %d: %d records, %s", number, len(records), report.counts)
        problems += [f"flit log part {number}: {text}" for text in report.violations]
    return problems


def expected_cuts(env: PlinkEnv, sender: str, until: int) -> dict:
    """Whether the receiver of `sender` must close a cell with tuser at its flush, per class.

    The receiver keeps the slots of a class up to its first gap. When the last kept slot
    does not end exactly on a cell end, the cell it was delivering can never be completed.
    """
    judge = ProtocolChecker(delay=env.channels[DIRECTION[sender]].delay())
    received = {cls: {} for cls in range(3)}
    for record in env.flit_records():
        if not isinstance(record, FlitRecord) or record.side != sender.upper():
            continue
        if record.cycle >= until or not judge._accepted(record):
            continue
        header = record.header
        if header.kind != KIND_DATA:
            continue
        for desc in header.descs:
            if desc.valid:
                received[desc.cls][desc.index] = desc
    cuts = {}
    for cls, slots in received.items():
        assert max(slots, default=0) < 4000, "slot indices wrapped before the reset"
        gap = 0
        while gap in slots:
            gap += 1
        last = slots.get(gap - 1)
        cuts[cls] = last is not None and not (last.has_end and last.end_pos == last.count - 1)
    return cuts


async def reset_alone(env: PlinkEnv, name: str, cycles: int = 8) -> tuple:
    """Reset one side as PlinkEnv.reset does, and give the cycle and time it began."""
    side = env.sides[name]
    await RisingEdge(env.dut.clk)
    side.reset.value = 0
    began = (env.cycle(), get_sim_time())
    await ClockCycles(env.dut.clk, cycles)
    await FallingEdge(env.dut.clk)
    side.reset.value = 1
    side.released = env.cycle()
    return began


async def lose_with_replays(env: PlinkEnv) -> int:
    """Lose one new DATA flit from A and every replay of it, so that B holds slots past a gap
    and A keeps unacknowledged flits."""
    ab = env.channels["ab"]
    target = (ab.count("last_seq") + 20) % 1024
    ab.arm(0, Rule(kind="data", seq=target, replay=False, lose=True))
    ab.arm(1, Rule(kind="data", seq=target, replay=True, lose=True, every=True))
    start_cycle = env.cycle()
    while ab.hits(0) == 0:
        assert env.cycle() - start_cycle < 3000, f"flit {target} was never sent"
        await ClockCycles(env.dut.clk, 8)
    return target


async def reset_with_gap(dut, reset_side: str) -> None:
    env = await start(dut, delay=32)
    await bring_up(env)
    streams = Streams(env)
    env.backpressure(BACKPRESSURE)
    flags = [env.saturate(name, cls, depth=2) for name in SIDES for cls in env.classes()]
    await ClockCycles(dut.clk, 400)

    target = await lose_with_replays(env)
    await ClockCycles(dut.clk, 300)
    requests = await env.read("b", REQ_SENT)
    replays = await env.read("a", TX_REPLAYS)
    assert requests and replays, f"B sent {requests} requests and A {replays} replays"
    partner = PARTNER[reset_side]
    cold_before = {name: await env.read(name, COLD_RESTARTS) for name in SIDES}
    await env.write(partner, INT_STATUS, 0x3FF)

    # Reset with flit `target` still missing at B
    env.allow_cuts(True)
    reset_cycle, reset_time = await reset_alone(env, reset_side)
    for index in (0, 1):
        env.channels["ab"].disarm(index)
    env.log.info("flit %d from A lost with its replays, %s reset at cycle %d", target,
                 reset_side.upper(), reset_cycle)
    await env.wait_link_up(timeout=12000)
    env.protect_from_now()
    await ClockCycles(dut.clk, 1500)
    for flag in flags:
        flag["run"] = False
    env.no_backpressure()
    await env.drain(timeout=60000)

    problems = []
    cuts = expected_cuts(env, reset_side, reset_cycle)
    for cls_number, cls in enumerate(env.classes()):
        # The reset side's own stream resumes exactly at the first cell it took after reset
        key = (reset_side, cls)
        resume = streams.first_started_after(key, reset_time)
        problems += streams.check(key, 1, [resume])
        if streams.cuts(key) != int(cuts[cls_number]):
            problems.append(f"{reset_side.upper()} to {partner.upper()} {cls}: "
                            f"{streams.cuts(key)} cells closed with tuser, expected "
                            f"{int(cuts[cls_number])}")
        key = (partner, cls)
        problems += streams.check(key, 1)
        if streams.cuts(key):
            problems.append(f"{partner.upper()} to {reset_side.upper()} {cls}: a cell closed "
                            "with tuser by the side that was reset")
    env.log.info("cells closed with tuser expected from the flit log: %s", cuts)

    cold = {name: await env.read(name, COLD_RESTARTS) - cold_before[name] for name in SIDES}
    dropped = await env.read(partner, FLUSH_DROPPED)
    interrupts = await env.read(partner, INT_STATUS)
    env.log.info("COLD_RESTARTS changes %s, %s FLUSH_DROPPED %d, INT_STATUS %#x", cold,
                 partner.upper(), dropped, interrupts)
    if cold != {reset_side: 0, partner: 1}:
        problems.append(f"COLD_RESTARTS changes {cold}, expected 1 at the partner only")
    if not interrupts & INT_COLD_RESTART:
        problems.append(f"{partner.upper()} INT_STATUS {interrupts:#x} without the cold restart")
    if partner == "a" and dropped == 0:
        problems.append("A dropped no unacknowledged flit at its flush")

    env.report()
    env.check(flit_log=False)
    problems += check_segments(env, [(reset_cycle, reset_side)])
    assert not problems, "\n".join(problems[:20])


@cocotb.test()
async def test_reset_a_with_gap(dut):
    """Reset A while B holds slots past a lost flit and A holds its unacknowledged flits."""
    await reset_with_gap(dut, "a")


@cocotb.test()
async def test_reset_b_with_gap(dut):
    """Reset B while it holds slots past a lost flit and A holds its unacknowledged flits."""
    await reset_with_gap(dut, "b")


@cocotb.test()
async def test_reset_one_side_in_traffic(dut):
    """Reset A alone and later B alone under saturated traffic both ways."""
    env = await start(dut, delay=24)
    await bring_up(env)
    streams = Streams(env)
    env.backpressure(BACKPRESSURE)
    flags = [env.saturate(name, cls, depth=2) for name in SIDES for cls in env.classes()]
    await ClockCycles(dut.clk, 500)

    resets = []
    for name in SIDES:
        env.allow_cuts(True)
        reset_cycle, _ = await reset_alone(env, name)
        resets.append((reset_cycle, name))
        ready = await env.wait_link_up(timeout=12000)
        env.log.info("%s reset alone, link up again: %s", name.upper(), ready)
        env.protect_from_now()
        await ClockCycles(dut.clk, 800)
    for flag in flags:
        flag["run"] = False
    env.no_backpressure()
    await env.drain(timeout=60000)

    problems = []
    for key in env.boards:
        if key[1] in env.classes():
            problems += streams.check(key, len(resets))
    env.report()
    env.check(flit_log=False)
    problems += check_segments(env, resets)
    assert not problems, "\n".join(problems[:20])


# First cycle after reset
async def apb_access(dut, name: str, address: int, write: bool, data: int = 0) -> tuple:
    """One APB transfer driven by hand from a falling edge: setup, access, and the pready,
    pslverr and prdata of the access cycle."""
    def pin(signal):
        return getattr(dut, f"{name}_{signal}")
    pin("paddr").value = address
    pin("pwrite").value = int(write)
    pin("pwdata").value = data
    pin("psel").value = 1
    pin("penable").value = 0
    await FallingEdge(dut.clk)
    pin("penable").value = 1
    await Timer(1, "ns")
    result = (resolved(pin("pready")), resolved(pin("pslverr")), resolved(pin("prdata")))
    await FallingEdge(dut.clk)

    # The library's master sets pwrite only for writes, so leave the bus as it leaves it
    for signal in ("psel", "penable", "pwrite", "pwdata", "paddr"):
        pin(signal).value = 0
    return result


def offer(dut, name: str, cls: str, data: bytes) -> None:
    prefix = f"{name}_s_{cls}"
    getattr(dut, f"{prefix}_tdata").value = int.from_bytes(data, "little")
    getattr(dut, f"{prefix}_tkeep").value = (1 << len(data)) - 1
    getattr(dut, f"{prefix}_tlast").value = 1
    getattr(dut, f"{prefix}_tvalid").value = 1


async def taken_cycle(env: PlinkEnv, name: str, cls: str) -> int:
    """Cycle whose rising edge took the first beat, from the harness byte counter."""
    before = env.port_bytes(name, "s", cls)
    while env.port_bytes(name, "s", cls) == before:
        await FallingEdge(env.dut.clk)
    return env.cycle()


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    """Beats on every ingress port from inside reset and APB accesses from the first cycle
    after it: nothing taken in reset, the beats wait in the ingress for the link, the
    accesses complete."""
    env = PlinkEnv(dut)
    classes = env.classes()
    early = []
    for round_number, (writer, reader) in enumerate((("a", "b"), ("b", "a"))):
        await RisingEdge(dut.clk)
        for side in env.sides.values():
            side.reset.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)

        # Single-beat cells offered in reset, outside the sources, which are idle
        frames = {}
        for name in SIDES:
            for cls in classes:
                length = env.rng.randint(1, BEAT_WIDTH[cls])
                frame = AxiStreamFrame(env.rng.randbytes(length))
                offer(dut, name, cls, bytes(frame.tdata))
                frames[(name, cls)] = frame
        before = {key: env.port_bytes(key[0], "s", key[1]) for key in frames}
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        for key, count in before.items():
            assert env.port_bytes(key[0], "s", key[1]) == count, f"{key} took a beat in reset"

        # Release, with an APB transfer in its setup phase in the first cycle after it
        for name, side in env.sides.items():
            side.reset.value = 1
            side.released = env.cycle()
        for key, frame in frames.items():
            env.boards[key].sent(frame)
        takers = {key: cocotb.start_soon(taken_cycle(env, *key)) for key in frames}
        write_task = cocotb.start_soon(apb_access(dut, writer, INT_ENABLE, True, INT_LINK_UP))
        read_result = await apb_access(dut, reader, ID, False)
        write_result = await write_task
        assert read_result == (1, 0, ID_VALUE), \
            f"round {round_number}: {reader.upper()} ID read in the first cycle gave " \
            f"(pready, pslverr, prdata) {read_result}"
        assert write_result[:2] == (1, 0), \
            f"round {round_number}: {writer.upper()} write in the first cycle gave {write_result}"
        read_result = await apb_access(dut, writer, ID, False)
        write_result = await apb_access(dut, reader, INT_ENABLE, True, INT_LINK_UP)
        assert read_result == (1, 0, ID_VALUE) and write_result[:2] == (1, 0), \
            f"round {round_number}: second accesses {read_result} {write_result}"
        for name in SIDES:
            value = await env.read(name, INT_ENABLE)
            assert value == INT_LINK_UP, f"{name.upper()} INT_ENABLE reads {value:#x}"

        # Every beat waits for the link
        up = {}
        for name in SIDES:
            seen = await irq_cycle(env, name, 5000)
            assert seen is not None, f"round {round_number}: {name.upper()} never came up"
            up[name] = seen - IRQ_LATENCY
        for key, task in takers.items():
            cycle = await task
            getattr(dut, f"{key[0]}_s_{key[1]}_tvalid").value = 0
            env.log.info("round %d: %s %s beat taken at cycle %d, link up at %d, reset "
                         "released at %d", round_number, key[0].upper(), key[1], cycle,
                         up[key[0]], env.sides[key[0]].released)
            # The ingress holds a few beats while the link is down, so a single beat may be
            # taken from the first cycle after reset, but never in reset
            if cycle < env.sides[key[0]].released:
                early.append(f"round {round_number}: {key[0].upper()} {key[1]} beat taken at "
                             f"cycle {cycle}, before reset was released at "
                             f"{env.sides[key[0]].released}")

        # Traffic after it
        env.backpressure(BACKPRESSURE)
        for name in SIDES:
            for cls in classes:
                env.send_random(name, cls, 3)
        await env.drain(timeout=20000)
        env.no_backpressure()
        for name in SIDES:
            await env.write(name, INT_ENABLE, 0)
    env.report()
    env.check()
    assert not early, "\n".join(early)
