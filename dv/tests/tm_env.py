"""Traffic manager testbench environment: pipelines, egress devices, APB and the scoreboard."""

import logging
import os
import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, Event, FallingEdge, Lock
from cocotbext.apb import ApbBus, ApbMaster

from kor_tm_model import TmCell, TmModel

PORTS = 2
PRIORITIES = 8
BEAT_BYTES = 64
UNIT_BYTES = 128
BUFFER_UNITS = 1024
DEFAULT_MAX_LENGTH = 9216

# Global registers
ID = 0x000
VERSION = 0x004
BUILD = 0x008
CTRL = 0x00C
FLUSH = 0x010
STATUS = 0x014
MAX_LENGTH = 0x018
HEADROOM_POOL = 0x01C
RESERVE = 0x020
SHARED_SIZE = 0x024
SHARED_USED = 0x028
HEADROOM_USED = 0x02C
FREE_UNITS = 0x030
FREE_LOW = 0x034
INT_STATUS = 0x038
INT_ENABLE = 0x03C
PAUSE_STATUS = 0x040
CUT_CELLS = 0x044
FLUSHED_CELLS = 0x048
EXHAUST_EVENTS = 0x04C
DROPPED_CELLS = 0x050
GLOBAL_REGISTERS = list(range(ID, DROPPED_CELLS + 4, 4))

# PG block at 0x400 + 0x40 * g
PG_CFG = 0x00
PG_MIN = 0x04
PG_HEADROOM = 0x08
PG_HYST = 0x0C
PG_USE = 0x10
PG_WATERMARK = 0x14
PG_CELLS = 0x18
PG_BYTES_LO = 0x1C
PG_BYTES_HI = 0x20
PG_DROPPED = 0x24
PG_CUT = 0x28
PG_XOFF = 0x2C
PG_PAUSED = 0x30

# Queue block at 0x800 + 0x40 * q
Q_CFG = 0x00
Q_MIN = 0x04
Q_USE = 0x08
Q_WATERMARK = 0x0C
Q_CELLS = 0x10
Q_BYTES_LO = 0x14
Q_BYTES_HI = 0x18
Q_DROPPED = 0x1C
Q_CUT = 0x20
Q_FLUSHED = 0x24
Q_SENT = 0x28
Q_SENT_BYTES_LO = 0x2C
Q_SENT_BYTES_HI = 0x30
BLOCK_WORDS = 13

# Interrupt bits
INT_CUT = 1 << 0
INT_EXHAUST = 1 << 1
INT_DROP = 1 << 2
INT_FLUSH_DONE = (1 << 3, 1 << 4)

STATUS_DISCARD = 1 << 2

# Bits of the harness flag word
FLAG_IN_TAKEN = (1 << 0, 1 << 1)
FLAG_OUT_TAKEN = (1 << 2, 1 << 3)
FLAG_IRQ = 1 << 4
FLAG_PREADY = 1 << 5
FLAG_RESET_HIGH = 1 << 6
PAUSE_SHIFT = (8, 16)


def resolved(signal) -> int:
    """Value of a signal, or 0 before time zero has assigned it."""
    value = signal.value
    return int(value) if value.is_resolvable else 0


def pg(port: int, prio: int) -> int:
    return PRIORITIES * port + prio


def pg_reg(group: int, offset: int) -> int:
    return 0x400 + 0x40 * group + offset


def q_reg(queue: int, offset: int) -> int:
    return 0x800 + 0x40 * queue + offset


def mapped_addresses() -> list[int]:
    """Every address of the register map, in ascending order."""
    addresses = list(GLOBAL_REGISTERS)
    for block in range(PORTS * PRIORITIES):
        addresses += [pg_reg(block, 4 * word) for word in range(BLOCK_WORDS)]
    for block in range(PORTS * PRIORITIES):
        addresses += [q_reg(block, 4 * word) for word in range(BLOCK_WORDS)]
    return addresses


def headroom_units(pause_response: int, max_length: int = DEFAULT_MAX_LENGTH) -> int:
    return pause_response + 8 + -(-max_length // UNIT_BYTES)


def random_length(rng: random.Random, max_length: int, short_bias: float = 0.6) -> int:
    """Cell lengths that favour the beat and unit edges and short cells."""
    edges = [length for length in (1, 63, 64, 65, 127, 128, 129, 191, 192, 255, 256, 257,
                                   max_length - 1, max_length) if 1 <= length <= max_length]
    draw = rng.random()
    if draw < 0.15:
        return rng.choice(edges)
    if draw < 0.15 + short_bias:
        return rng.randint(1, min(max_length, 320))
    return rng.randint(1, max_length)


@dataclass
class Cell:
    """A cell that a pipeline has still to send."""
    dest: int
    prio: int
    data: bytes
    not_before: int = 0
    sequence: int = 0


class Ingress:
    """The pipeline feeding one ingress port.

    It starts no new cell of a paused priority later than its response delay after the
    pause bit rises, finishes a cell it has started, and can ignore pause altogether.
    Accepted beats are rebuilt into cells from the handshake alone. A source, where one is
    given, takes the place of the queues and names each cell as it starts.
    """

    def __init__(self, env: "TmEnv", port: int):
        dut = env.dut
        self.env = env
        self.port = port
        self.tdata = getattr(dut, f"s_in{port}_tdata")
        self.tkeep = getattr(dut, f"s_in{port}_tkeep")
        self.tlast = getattr(dut, f"s_in{port}_tlast")
        self.tvalid = getattr(dut, f"s_in{port}_tvalid")
        self.tdest = getattr(dut, f"s_in{port}_tdest")
        self.tuser = getattr(dut, f"s_in{port}_tuser")
        self.rng = random.Random(env.rng.getrandbits(32))
        self.queues = [deque() for _ in range(PRIORITIES)]
        self.history: list[Cell] = []
        self.pause_mode = "honour"
        self.gap = 0.0
        self.beat_gap = 0.0
        self.hold = False
        self.pause_bits = 0
        self.start_limit = [None] * PRIORITIES
        self.source = None
        self.cell: Cell | None = None
        self.offset = 0
        self.offered = None
        self.valid = False
        self.received = None
        self.sent_cells = 0
        self.late_starts = 0
        self.tvalid.value = 0

    def send(self, cell: Cell) -> None:
        self._record(cell)
        self.queues[cell.prio].append(cell)

    def _record(self, cell: Cell) -> None:
        self.env.sequence += 1
        cell.sequence = self.env.sequence
        self.history.append(cell)

    def pending(self) -> int:
        return sum(len(queue) for queue in self.queues) + (1 if self.cell else 0)

    def idle(self) -> bool:
        return self.cell is None and not any(self.queues)

    def clear(self) -> None:
        for queue in self.queues:
            queue.clear()

    def _response_delay(self) -> int:
        response = self.env.pause_response
        if self.pause_mode == "full":
            return response
        return self.rng.randint(1, response)

    def _update_pause(self, edge: int, bits: int) -> None:
        rising = bits & ~self.pause_bits
        for prio in range(PRIORITIES):
            if not bits >> prio & 1:
                self.start_limit[prio] = None
            elif rising >> prio & 1:
                self.start_limit[prio] = edge + self._response_delay()
        self.pause_bits = bits

    def _may_start(self, prio: int, edge: int) -> bool:
        if self.pause_mode == "ignore" or not self.pause_bits >> prio & 1:
            return True
        return edge <= self.start_limit[prio]

    def _next_cell(self, edge: int) -> Cell | None:
        best = None
        for prio in range(PRIORITIES):
            queue = self.queues[prio]
            if not queue:
                continue
            cell = queue[0]
            if cell.not_before > edge or not self._may_start(prio, edge):
                continue
            if best is None or cell.sequence < best.sequence:
                best = cell
        if best is not None:
            self.queues[best.prio].popleft()
        return best

    def abort(self) -> None:
        """The pipeline is reset with the manager: the cell in progress is given up."""
        self.cell = None
        self.offered = None
        self.received = None
        self._drive_idle()

    def _drive_idle(self) -> None:
        if self.valid:
            self.tvalid.value = 0
            self.tlast.value = 0
            self.valid = False

    def _accepted(self, edge: int) -> None:
        cell, chunk, last = self.offered
        if self.received is None:
            self.received = {"dest": cell.dest, "prio": cell.prio, "data": bytearray(),
                             "first": edge}
        self.received["data"] += chunk
        if last:
            received = self.received
            self.received = None
            self.env.board.cell_in(TmCell(self.port, received["dest"], received["prio"],
                                          bytes(received["data"]), received["first"], edge))

    def step(self, edge: int, flags: int, reset_high: bool) -> None:
        self._update_pause(edge, flags >> PAUSE_SHIFT[self.port] & 0xFF)
        if not reset_high:
            self.received = None
        if self.offered is not None:
            if not flags & FLAG_IN_TAKEN[self.port]:
                return
            self._accepted(edge)
            self.offered = None

        next_edge = edge + 1
        if self.cell is None:
            if self.hold or (self.gap and self.rng.random() < self.gap):
                self._drive_idle()
                return
            if self.source is None:
                self.cell = self._next_cell(next_edge)
            else:
                self.cell = self.source(next_edge)
                if self.cell is not None:
                    self._record(self.cell)
            self.offset = 0
            if self.cell is None:
                self._drive_idle()
                return
            if self.pause_bits >> self.cell.prio & 1 and self.pause_mode != "ignore":
                self.late_starts += 1
        elif self.beat_gap and self.rng.random() < self.beat_gap:
            self._drive_idle()
            return

        cell = self.cell
        chunk = cell.data[self.offset:self.offset + BEAT_BYTES]
        self.offset += len(chunk)
        last = self.offset >= len(cell.data)
        self.tdata.value = int.from_bytes(chunk, "little")
        self.tkeep.value = (1 << len(chunk)) - 1
        self.tlast.value = int(last)
        self.tdest.value = cell.dest
        self.tuser.value = cell.prio
        self.tvalid.value = 1
        self.valid = True
        self.offered = (cell, chunk, last)
        if last:
            self.cell = None
            self.sent_cells += 1


class Egress:
    """The device behind one egress port, with random tready."""

    def __init__(self, env: "TmEnv", port: int):
        dut = env.dut
        self.env = env
        self.port = port
        self.tready = getattr(dut, f"m_out{port}_tready")
        self.taken_tdata = getattr(dut, f"m_out{port}_taken_tdata")
        self.taken_tkeep = getattr(dut, f"m_out{port}_taken_tkeep")
        self.taken_tlast = getattr(dut, f"m_out{port}_taken_tlast")
        self.taken_tuser = getattr(dut, f"m_out{port}_taken_tuser")
        self.rng = random.Random(env.rng.getrandbits(32))
        self.ready_probability = 1.0
        self.stalled = False
        self.ready = None
        self.frame = None
        self.cut_prefix = None
        self.joined: list[tuple[bytes, bytes]] = []
        self.cells = 0
        self.last_beat_edge = 0
        self.first_beats: list[tuple[int, int]] = []
        self.delivered: list[tuple[int, bytes, int]] = []
        self._set_ready(0)

    def _set_ready(self, value: int) -> None:
        if value != self.ready:
            self.tready.value = value
            self.ready = value

    def _beat(self, edge: int) -> None:
        keep = int(self.taken_tkeep.value)
        count = keep.bit_length()
        data = int(self.taken_tdata.value).to_bytes(BEAT_BYTES, "little")[:count]
        prio = int(self.taken_tuser.value)
        last = bool(int(self.taken_tlast.value))
        self.last_beat_edge = edge
        if self.frame is None:
            self.frame = {"prio": prio, "data": bytearray(), "first": edge}
            self.first_beats.append((edge, prio))
        self.frame["data"] += data
        if not last:
            return
        frame = self.frame
        self.frame = None
        self.cells += 1
        data = bytes(frame["data"])
        if self.cut_prefix is not None:
            self.joined.append((self.cut_prefix, data))
            self.cut_prefix = None
        self.delivered.append((frame["prio"], data, frame["first"]))
        self.env.board.cell_out(self.port, frame["prio"], data, frame["first"], edge)

    def step(self, edge: int, flags: int, reset_high: bool) -> None:
        if not reset_high and self.frame is not None:
            # A reset of the manager alone leaves the device with a cell cut short, and
            # the next cell is seen joined to it
            if self.env.reset_alone:
                if self.cut_prefix is None:
                    self.cut_prefix = bytes(self.frame["data"])
            else:
                self.frame = None
        if flags & FLAG_OUT_TAKEN[self.port]:
            self._beat(edge)
        if self.stalled:
            self._set_ready(0)
        elif self.ready_probability >= 1.0:
            self._set_ready(1)
        else:
            self._set_ready(int(self.rng.random() < self.ready_probability))


class Scoreboard:
    """Feeds the model and keeps every error it reports."""

    def __init__(self, model: TmModel, log: logging.Logger):
        self.model = model
        self.log = log
        self.errors: list[str] = []
        self.model_errors: list[str] = []
        self.cells_in = 0
        self.cells_out = 0

    def error(self, text: str) -> None:
        if len(self.errors) < 10:
            self.log.error(text)
        self.errors.append(text)

    def cell_in(self, cell: TmCell) -> None:
        self.cells_in += 1
        self.model.cell_in(cell)

    def cell_out(self, port: int, prio: int, data: bytes, first: int, last: int) -> None:
        self.cells_out += 1
        problem = self.model.cell_out(port, prio, data, first, last)
        if problem:
            text = f"egress {port} cycle {last}: {problem}"
            if len(self.errors) + len(self.model_errors) < 10:
                self.log.error(text)
            self.model_errors.append(text)


class TmEnv:
    def __init__(self, dut, seed: int = 1, pause_response: int | None = None):
        self.dut = dut
        self.log = logging.getLogger("cocotb.tm")
        # SEED other than 1 varies the traffic as well as the start state, and seed 1 keeps
        # the traffic each test was written with
        variant = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
        if variant != 1:
            seed = seed * 7919 + variant
        self.rng = random.Random(seed)
        if pause_response is None:
            pause_response = int(os.environ.get("TM_PAUSE_RESPONSE", "32"))
        self.pause_response = pause_response
        self.model = TmModel(pause_response=pause_response)
        self.board = Scoreboard(self.model, self.log)
        self.sequence = 0
        self.reset_alone = False
        self.flushing = [False] * PORTS
        self.edge = 0
        self.flags = 0
        self.cycle_hooks = []
        self.reset_request = None
        self.last_read_edge = 0
        self.lossless = 0
        self.lossy_pause_reported = 0
        self.lossless_changed = [0] * (PORTS * PRIORITIES)
        self.cycle_hooks.append(self._check_lossy_pause)
        self.apb_lock = Lock()
        logging.getLogger("cocotb.apb_host").setLevel(logging.WARNING)
        self.apb = ApbMaster(ApbBus.from_entity(dut), dut.clk)
        self.apb.log.setLevel(logging.WARNING)
        self.ingress = [Ingress(self, port) for port in range(PORTS)]
        self.egress = [Egress(self, port) for port in range(PORTS)]
        dut.pause_in0.value = 0
        dut.pause_in1.value = 0
        self.pause_in_value = [0, 0]
        limit = os.environ.get("TM_CYCLE_LIMIT")
        if limit:
            dut.cycle_limit.value = int(limit)
        self._task = None
        # The harness counters run on across the tests of one simulation
        self.hold_base = [resolved(getattr(dut, f"s_in{port}_hold_cycles"))
                          for port in range(PORTS)]

    # Clock loop
    async def _run(self) -> None:
        dut = self.dut
        falling = FallingEdge(dut.clk)
        while True:
            await falling
            self.edge = edge = int(dut.cycle.value)
            self.flags = flags = int(dut.seen_flags.value)
            reset_high = bool(flags & FLAG_RESET_HIGH)
            for ingress in self.ingress:
                ingress.step(edge, flags, reset_high)
            for egress in self.egress:
                egress.step(edge, flags, reset_high)
            for hook in self.cycle_hooks:
                hook(edge, flags)
            if self.reset_request is not None:
                self._start_reset(edge)

    async def start(self, reset_cycles: int = 8) -> None:
        """Reset the manager and start the per-cycle loop."""
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, reset_cycles)
        await FallingEdge(self.dut.clk)
        # Under Verilator the first test begins before the harness has cleared its
        # counters, so the hold baseline is taken again here, in reset
        self.hold_base = [resolved(getattr(self.dut, f"s_in{port}_hold_cycles"))
                          for port in range(PORTS)]
        self.edge = int(self.dut.cycle.value)
        self._task = cocotb.start_soon(self._run())
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)

    async def cycles(self, count: int) -> None:
        await ClockCycles(self.dut.clk, count)
        await FallingEdge(self.dut.clk)

    async def until_edge(self, edge: int) -> None:
        """Wait for the falling edge at which the cycle counter reads edge."""
        while int(self.dut.cycle.value) < edge:
            await FallingEdge(self.dut.clk)

    def now(self) -> int:
        return int(self.dut.cycle.value)

    async def reset(self, cycles: int = 8, alone: bool = False) -> None:
        """Hold rst_n low for cycles cycles.

        With alone the pipelines and the egress devices keep going, as in a reset of the
        manager alone. Otherwise they are reset with it and give up the cells in progress.
        The clock loop asserts the reset after it has taken the beats of the current edge.
        """
        done = Event()
        self.reset_request = (cycles, alone, done)
        await done.wait()
        await FallingEdge(self.dut.clk)

    async def _hold_reset(self, cycles: int, done: Event) -> None:
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.model.reset(int(self.dut.cycle.value) + 1)
        done.set()

    def _start_reset(self, edge: int) -> None:
        cycles, alone, done = self.reset_request
        self.reset_request = None
        self.reset_alone = alone
        if not alone:
            for ingress in self.ingress:
                ingress.abort()
        self.dut.rst_n.value = 0
        self.flushing = [False] * PORTS
        self.lossless = 0
        cocotb.start_soon(self._hold_reset(cycles, done))

    # Registers
    async def write(self, addr: int, data: int, error: bool | None = None) -> int:
        """One APB write; returns the cycle of its access phase."""
        if error is None:
            error = not self.model.address_in_map(addr)
        async with self.apb_lock:
            await self.apb.write(addr, data, error_expected=error)
            edge = int(self.dut.cycle.value) + 1
            self.model.write_reg(addr, data, cycle=edge)
            self._note_config(addr, data, edge)
            if addr == FLUSH:
                for port in range(PORTS):
                    if data >> port & 1 and not self.flushing[port]:
                        self.flushing[port] = True
                        self.model.flush_started(port, edge)
                        cocotb.start_soon(self._watch_flush(port))
        return edge

    async def read(self, addr: int, error: bool | None = None, check: bool = True) -> int:
        """One APB read, compared with the model wherever it knows the value."""
        if error is None:
            error = not self.model.address_in_map(addr)
        async with self.apb_lock:
            data = await self.apb.read(addr, error_expected=error)
            self.last_read_edge = int(self.dut.cycle.value) + 1
            value = int.from_bytes(data, "little")
            expected = self.model.expect_read(addr)
        if check and expected is not None and expected != value:
            self.board.error(f"read {addr:#05x}: {value:#x}, model expects {expected:#x}")
        return value

    async def _watch_flush(self, port: int) -> None:
        while self.flushing[port]:
            await ClockCycles(self.dut.clk, 4)
            status = await self.read(STATUS)
            if not self.flushing[port]:
                return
            if not status >> port & 1:
                self.flushing[port] = False
                self.model.flush_done(port, int(self.dut.cycle.value))

    async def flush(self, mask: int, timeout: int = 20000) -> None:
        """Flush the ports in mask and wait until both the flush and the walker are done."""
        await self.write(FLUSH, mask)
        start = self.now()
        while any(self.flushing[port] for port in range(PORTS) if mask >> port & 1):
            if self.now() - start > timeout:
                raise AssertionError(f"flush of {mask:#x} not done in {timeout} cycles")
            await ClockCycles(self.dut.clk, 8)

    async def configure(self, values: dict[int, int]) -> None:
        for addr, data in values.items():
            await self.write(addr, data)

    async def set_lossless(self, groups, lossless: bool = True, alpha_code: int = 4) -> None:
        for group in groups:
            await self.write(pg_reg(group, PG_CFG), alpha_code << 4 | int(lossless))

    def _note_config(self, addr: int, data: int, edge: int) -> None:
        if 0x400 <= addr < 0x800 and addr & 0x3F == PG_CFG:
            group = (addr - 0x400) // 0x40
            if bool(self.lossless >> group & 1) != bool(data & 1):
                self.lossless ^= 1 << group
                self.lossless_changed[group] = edge

    def _check_lossy_pause(self, edge: int, flags: int) -> None:
        # A PG made lossy clears its XOFF state within a few cycles of the write
        if not flags & FLAG_RESET_HIGH:
            return
        paused = (flags >> PAUSE_SHIFT[0] & 0xFF) | (flags >> PAUSE_SHIFT[1] & 0xFF) << 8
        wrong = paused & ~self.lossless & ~self.lossy_pause_reported
        for group in range(PORTS * PRIORITIES):
            if wrong >> group & 1 and edge > self.lossless_changed[group] + 8:
                self.lossy_pause_reported |= 1 << group
                self.board.error(f"cycle {edge}: pause_out bit of lossy PG {group} set")

    # Traffic
    def send(self, port: int, dest: int, prio: int, data: bytes, not_before: int = 0) -> None:
        self.ingress[port].send(Cell(dest, prio, bytes(data), not_before))

    def send_random(self, port: int, count: int, max_length: int = DEFAULT_MAX_LENGTH,
                    dests=(0, 1), prios=range(PRIORITIES), short_bias: float = 0.6) -> None:
        for _ in range(count):
            length = random_length(self.rng, max_length, short_bias)
            self.send(port, self.rng.choice(list(dests)), self.rng.choice(list(prios)),
                      self.rng.randbytes(length))

    async def check_empty(self) -> list[str]:
        """Read the pool, PG and queue counters of an empty buffer; returns what is not 0."""
        problems = []
        for addr, want in ((FREE_UNITS, BUFFER_UNITS), (SHARED_USED, 0), (HEADROOM_USED, 0),
                           (PAUSE_STATUS, 0), (STATUS, 0)):
            got = await self.read(addr)
            if got != want:
                problems.append(f"{addr:#05x} reads {got:#x} with the buffer empty, not {want:#x}")
        for block in range(PORTS * PRIORITIES):
            for addr in (pg_reg(block, PG_USE), q_reg(block, Q_USE)):
                got = await self.read(addr)
                if got != 0:
                    problems.append(f"{addr:#05x} reads {got:#x} with the buffer empty")
        if self.pause_out(0) or self.pause_out(1):
            problems.append(f"pause_out {self.pause_out(0):#x} {self.pause_out(1):#x} with the "
                            "buffer empty")
        return problems

    def keep_busy(self, port: int, depth: int = 8, **kwargs):
        """Keep a pipeline's queue topped up with random cells until the flag is cleared."""
        flag = {"run": True}

        def top_up(edge: int, flags: int) -> None:
            if flag["run"] and self.ingress[port].pending() < depth:
                self.send_random(port, depth - self.ingress[port].pending(), **kwargs)

        self.cycle_hooks.append(top_up)
        return flag

    def pause_in(self, port: int, value: int) -> None:
        self.pause_in_value[port] = value & 0xFF
        getattr(self.dut, f"pause_in{port}").value = value & 0xFF

    def random_pause_in(self, probability: float = 0.002, hold=(16, 400), mask: int = 0xFF):
        """Pulse random pause_in bits: each cycle a bit may rise and stays up for a while."""
        flag = {"run": True}
        release = [[None] * PRIORITIES for _ in range(PORTS)]
        rng = random.Random(self.rng.getrandbits(32))

        def pulse(edge: int, flags: int) -> None:
            for port in range(PORTS):
                value = self.pause_in_value[port]
                for prio in range(PRIORITIES):
                    until = release[port][prio]
                    if until is not None and (edge >= until or not flag["run"]):
                        value &= ~(1 << prio)
                        release[port][prio] = None
                    elif until is None and flag["run"] and mask >> prio & 1 \
                            and rng.random() < probability:
                        value |= 1 << prio
                        release[port][prio] = edge + rng.randint(*hold)
                if value != self.pause_in_value[port]:
                    self.pause_in(port, value)

        self.cycle_hooks.append(pulse)
        return flag

    def egress_ready(self, probability: float, ports=(0, 1)) -> None:
        for port in ports:
            self.egress[port].ready_probability = probability

    def stall(self, port: int, stalled: bool = True) -> None:
        self.egress[port].stalled = stalled

    def pause_out(self, port: int) -> int:
        return self.flags >> PAUSE_SHIFT[port] & 0xFF

    def hold_cycles(self, port: int) -> int:
        """Cycles with tvalid high and tready low on an ingress port since the env began."""
        return int(getattr(self.dut, f"s_in{port}_hold_cycles").value) - self.hold_base[port]

    async def wait_sent(self, timeout: int = 200000) -> None:
        """Wait until every pipeline has sent all its cells."""
        start = self.now()
        while not all(ingress.idle() and ingress.offered is None for ingress in self.ingress):
            if self.now() - start > timeout:
                left = [ingress.pending() for ingress in self.ingress]
                raise AssertionError(f"pipelines still hold {left} cells after {timeout} cycles")
            await ClockCycles(self.dut.clk, 16)

    async def drain(self, timeout: int = 200000, quiet: int = 64) -> None:
        """Send everything, then wait until the egress has been quiet and the buffer is empty."""
        await self.wait_sent(timeout)
        start = self.now()
        while True:
            if self.now() - max(egress.last_beat_edge for egress in self.egress) >= quiet \
                    and not any(self.flushing):
                free = await self.read(FREE_UNITS, check=False)
                status = await self.read(STATUS, check=False)
                if free == BUFFER_UNITS and status == 0:
                    return
            if self.now() - start > timeout:
                raise AssertionError(f"buffer not empty {timeout} cycles after the last cell")
            await ClockCycles(self.dut.clk, 32)

    async def read_all(self) -> dict[int, int]:
        values = {}
        for addr in mapped_addresses():
            values[addr] = await self.read(addr)
        return values

    def check(self, extra: list[str] | None = None) -> None:
        """Fail on every error so far. finish() has taken the model's own errors over."""
        problems = list(self.board.errors) + list(self.board.model_errors) + list(extra or [])
        violations = int(self.dut.protocol_violations.value)
        if violations:
            problems.append(f"{violations} port rule violations, see the log")
        assert not problems, "\n".join(problems[:20]) + (
            f"\n... {len(problems)} problems in all" if len(problems) > 20 else "")

    async def finish(self, drain: bool = True, timeout: int = 200000) -> dict[int, int]:
        """Drain, read every register and let the model check fates and counters."""
        if drain:
            await self.drain(timeout)
        values = await self.read_all()

        def read_reg(addr: int) -> int:
            if addr not in values:
                raise KeyError(f"model asked for {addr:#05x}, which is not in the map")
            return values[addr]

        # finish() returns the errors of the whole run, cell_out() ones included
        self.board.model_errors = []
        errors = self.model.finish(read_reg)
        self.log.info("%d cells in, %d cells out", self.board.cells_in, self.board.cells_out)
        # A test may build another environment on the same harness, so this one stops here
        if self._task is not None:
            self._task.cancel()
            self._task = None
        self.check(errors)
        return values
