"""Transaction-level reference model of the traffic manager."""

from bisect import bisect_right, insort
from dataclasses import dataclass, field

UNITS = 1024
UNIT_BYTES = 128
BEAT_BYTES = 64
PORTS = 2
PRIORITIES = 8
GROUPS = PORTS * PRIORITIES
QUEUES = PORTS * PRIORITIES
CELL_LIMIT = (1 << 32) - 1
BYTE_LIMIT = (1 << 48) - 1
NEVER = 1 << 62

# Timing slack of the checks, in cycles. Admission sees counts up to two cycles old and the
# register stage adds one. A charge lands within CHARGE_DELAY of the beat that completes its
# unit. Counter events land within EVENT_SLACK of the cycle the testbench sees.
COUNT_AGE = 3
CHARGE_DELAY = 4
EVENT_SLACK = 6
FLUSH_SLACK = 12

# Units of one port that the reader may hold read but not wholly sent
OUTPUT_FIFO_UNITS = 4
BANK_UNITS = 256

# Interrupt bits
INT_CUT = 0
INT_EXHAUST = 1
INT_DROP = 2
INT_FLUSH_DONE = 3


def units_of(length: int) -> int:
    """Units taken by a cell of length bytes."""
    return -(-length // UNIT_BYTES)


def beats_of(length: int) -> int:
    return -(-length // BEAT_BYTES)


def threshold(free_shared: int, alpha_code: int) -> int:
    """Dynamic threshold: free_shared times 2^(alpha_code - 4), as a shift."""
    if alpha_code >= 4:
        return free_shared << (alpha_code - 4)
    return free_shared >> (4 - alpha_code)


def headroom_units(pause_response: int, max_length: int = 9216) -> int:
    return pause_response + 8 + units_of(max(max_length, 1))


def cut_units(max_length: int) -> int:
    """Units stored for a cell cut at max_length: up to the beat that crossed it."""
    beats = max(max_length, 1) // BEAT_BYTES + 1
    return -(-beats // 2)


@dataclass
class TmCell:
    """One cell seen at an ingress port.

    port is the ingress port, dest the egress port (tdest) and prio the priority (tuser),
    both as sampled on the first beat. first_cycle is the cycle in which the first beat was
    accepted and last_cycle the one of the beat with tlast.
    """
    port: int
    dest: int
    prio: int
    data: bytes
    first_cycle: int
    last_cycle: int

    @property
    def group(self) -> int:
        return PRIORITIES * self.port + self.prio

    @property
    def queue(self) -> int:
        return PRIORITIES * self.dest + self.prio


# Register map
@dataclass(frozen=True)
class RegSpec:
    name: str
    offset: int
    access: str
    reset: int | str
    mask: int = 0xFFFFFFFF
    kind: str = "plain"


GLOBAL_REGS = [
    RegSpec("ID", 0x000, "RO", 0x4B544D47),
    RegSpec("VERSION", 0x004, "RO", 0x00010000),
    RegSpec("BUILD", 0x008, "RO", "build", 0x00FFFFFF),
    RegSpec("CTRL", 0x00C, "RW", 0x3, 0x3),
    RegSpec("FLUSH", 0x010, "WO", 0, 0x3),
    RegSpec("STATUS", 0x014, "RO", 0, 0x7, "live"),
    RegSpec("MAX_LENGTH", 0x018, "RW", 0x2400, 0x3FFF),
    RegSpec("HEADROOM_POOL", 0x01C, "RW", "2H", 0x7FF),
    RegSpec("RESERVE", 0x020, "RW", 0x90, 0x7FF),
    RegSpec("SHARED_SIZE", 0x024, "RO", 528, 0x7FF, "shared_size"),
    RegSpec("SHARED_USED", 0x028, "RO", 0, 0x7FF, "live"),
    RegSpec("HEADROOM_USED", 0x02C, "RO", 0, 0x7FF, "live"),
    RegSpec("FREE_UNITS", 0x030, "RO", UNITS, 0x7FF, "live"),
    RegSpec("FREE_LOW", 0x034, "WM", UNITS, 0x7FF, "live"),
    RegSpec("INT_STATUS", 0x038, "W1C", 0, 0x1F, "live"),
    RegSpec("INT_ENABLE", 0x03C, "RW", 0, 0x1F),
    RegSpec("PAUSE_STATUS", 0x040, "RO", 0, 0xFFFF, "live"),
    RegSpec("CUT_CELLS", 0x044, "WC", 0, kind="counter"),
    RegSpec("FLUSHED_CELLS", 0x048, "WC", 0, kind="counter"),
    RegSpec("EXHAUST_EVENTS", 0x04C, "WC", 0, kind="counter"),
    RegSpec("DROPPED_CELLS", 0x050, "WC", 0, kind="counter"),
]

PG_BASE = 0x400
PG_REGS = [
    RegSpec("PG_CFG", 0x00, "RW", 0x40, 0x71),
    RegSpec("PG_MIN", 0x04, "RW", 8, 0x7FF),
    RegSpec("PG_HEADROOM", 0x08, "RW", "H", 0x7FF),
    RegSpec("PG_HYST", 0x0C, "RW", 8, 0x7FF),
    RegSpec("PG_USE", 0x10, "RO", 0, 0x07FF07FF, "live"),
    RegSpec("PG_WATERMARK", 0x14, "WM", 0, 0x7FF, "live"),
    RegSpec("PG_CELLS", 0x18, "WC", 0, kind="counter"),
    RegSpec("PG_BYTES_LO", 0x1C, "WC", 0, kind="bytes_lo"),
    RegSpec("PG_BYTES_HI", 0x20, "WC", 0, 0xFFFF, "bytes_hi"),
    RegSpec("PG_DROPPED", 0x24, "WC", 0, kind="counter"),
    RegSpec("PG_CUT", 0x28, "WC", 0, kind="counter"),
    RegSpec("PG_XOFF", 0x2C, "WC", 0, kind="counter"),
    RegSpec("PG_PAUSED", 0x30, "WC", 0, kind="counter"),
]

QUEUE_BASE = 0x800
QUEUE_REGS = [
    RegSpec("Q_CFG", 0x00, "RW", 0x140, 0xFF71),
    RegSpec("Q_MIN", 0x04, "RW", 0, 0x7FF),
    RegSpec("Q_USE", 0x08, "RO", 0, 0x07FF07FF, "live"),
    RegSpec("Q_WATERMARK", 0x0C, "WM", 0, 0x7FF, "live"),
    RegSpec("Q_CELLS", 0x10, "WC", 0, kind="counter"),
    RegSpec("Q_BYTES_LO", 0x14, "WC", 0, kind="bytes_lo"),
    RegSpec("Q_BYTES_HI", 0x18, "WC", 0, 0xFFFF, "bytes_hi"),
    RegSpec("Q_DROPPED", 0x1C, "WC", 0, kind="counter"),
    RegSpec("Q_CUT", 0x20, "WC", 0, kind="counter"),
    RegSpec("Q_FLUSHED", 0x24, "WC", 0, kind="counter"),
    RegSpec("Q_SENT", 0x28, "WC", 0, kind="counter"),
    RegSpec("Q_SENT_BYTES_LO", 0x2C, "WC", 0, kind="bytes_lo"),
    RegSpec("Q_SENT_BYTES_HI", 0x30, "WC", 0, 0xFFFF, "bytes_hi"),
]

BLOCK_BYTES = 0x40


def reg_address(name: str, index: int | None = None) -> int:
    """Byte address of a register by name, with the PG or queue index for block registers."""
    for spec in GLOBAL_REGS:
        if spec.name == name:
            return spec.offset
    for base, table in ((PG_BASE, PG_REGS), (QUEUE_BASE, QUEUE_REGS)):
        for spec in table:
            if spec.name == name:
                return base + BLOCK_BYTES * index + spec.offset
    raise KeyError(name)


def decode_address(addr: int) -> tuple[RegSpec, int | None] | None:
    """Register and block index at addr, or None outside the map."""
    if addr & 3:
        return None
    for spec in GLOBAL_REGS:
        if spec.offset == addr:
            return spec, None
    for base, table in ((PG_BASE, PG_REGS), (QUEUE_BASE, QUEUE_REGS)):
        if base <= addr < base + BLOCK_BYTES * 16:
            index, offset = divmod(addr - base, BLOCK_BYTES)
            for spec in table:
                if spec.offset == offset:
                    return spec, index
    return None


class TmAccounting:
    """Exact counters of the admission unit, driven one charge or free at a time.

    charge() and free() follow the part rules of the specification (minimum, headroom,
    shared; frees take headroom, then shared, then minimum). lossy_admit(), xoff_update()
    and unit_allowed() evaluate the rules on the current counts.
    """

    def __init__(self, pause_response: int = 32):
        head = headroom_units(pause_response)
        self.pg_min = [8] * GROUPS
        self.pg_headroom_limit = [head] * GROUPS
        self.pg_hyst = [8] * GROUPS
        self.pg_lossless = [False] * GROUPS
        self.pg_alpha = [4] * GROUPS
        self.q_alpha = [4] * QUEUES
        self.q_min = [0] * QUEUES
        self.headroom_pool = 2 * head
        self.reserve = 144

        self.pg_used = [0] * GROUPS
        self.pg_min_used = [0] * GROUPS
        self.pg_headroom = [0] * GROUPS
        self.queue_used = [0] * QUEUES
        self.xoff = [False] * GROUPS

    def shared_size(self) -> int:
        """1024 - sum(PG_MIN) - HEADROOM_POOL - RESERVE, or 0."""
        return max(0, UNITS - sum(self.pg_min) - self.headroom_pool - self.reserve)

    def pg_shared(self, group: int) -> int:
        return self.pg_used[group] - self.pg_min_used[group] - self.pg_headroom[group]

    def shared_used(self) -> int:
        return sum(self.pg_shared(group) for group in range(GROUPS))

    def headroom_used(self) -> int:
        return sum(self.pg_headroom)

    def free_shared(self) -> int:
        return max(0, self.shared_size() - self.shared_used())

    def queue_shared(self, queue: int) -> int:
        return max(0, self.queue_used[queue] - self.q_min[queue])

    def lossy_admit(self, group: int, queue: int) -> bool:
        """Verdict of the lossy rule for a cell of group to queue under the current counts."""
        if self.shared_used() >= self.shared_size():
            return False
        if self.pg_min_used[group] < self.pg_min[group]:
            return True
        free = self.free_shared()
        return (self.pg_shared(group) < threshold(free, self.pg_alpha[group])
                and self.queue_shared(queue) < threshold(free, self.q_alpha[queue]))

    def unit_allowed(self, group: int) -> bool:
        """False while a lossless PG in XOFF has neither minimum nor headroom room."""
        if not (self.pg_lossless[group] and self.xoff[group]):
            return True
        if self.pg_min_used[group] < self.pg_min[group]:
            return True
        return (self.pg_headroom[group] < self.pg_headroom_limit[group]
                and self.headroom_used() < self.headroom_pool)

    def charge(self, group: int, queue: int) -> str:
        """Charge one unit; returns the part it went to ('min', 'headroom' or 'shared')."""
        if not self.unit_allowed(group):
            raise ValueError(f"PG {group} has exhausted its headroom")
        if self.pg_min_used[group] < self.pg_min[group]:
            part = "min"
            self.pg_min_used[group] += 1
        elif self.pg_lossless[group] and self.xoff[group]:
            part = "headroom"
            self.pg_headroom[group] += 1
        else:
            part = "shared"
        self.pg_used[group] += 1
        self.queue_used[queue] += 1
        return part

    def free(self, group: int, queue: int) -> str:
        """Free one unit; returns the part it came from."""
        if self.pg_used[group] == 0 or self.queue_used[queue] == 0:
            raise ValueError(f"free of PG {group} queue {queue} with nothing charged")
        if self.pg_headroom[group]:
            part = "headroom"
            self.pg_headroom[group] -= 1
        elif self.pg_shared(group):
            part = "shared"
        else:
            part = "min"
            self.pg_min_used[group] -= 1
        self.pg_used[group] -= 1
        self.queue_used[queue] -= 1
        return part

    def xoff_update(self) -> list[int]:
        """Apply the XOFF and XON compares to every PG; returns the PGs whose state rose."""
        free = self.free_shared()
        risen = []
        for group in range(GROUPS):
            if not self.pg_lossless[group]:
                self.xoff[group] = False
                continue
            shared = self.pg_shared(group)
            limit = threshold(free, self.pg_alpha[group])
            if not self.xoff[group]:
                if shared >= limit and shared > 0:
                    self.xoff[group] = True
                    risen.append(group)
            elif self.pg_headroom[group] == 0 and shared + self.pg_hyst[group] <= limit:
                self.xoff[group] = False
        return risen


class DrrScheduler:
    """Strict priority and byte-granular DRR over the eight queues of one egress port."""

    def __init__(self, weights: list[int], strict: list[bool] | None = None):
        padded = list(weights) + [1] * (PRIORITIES - len(weights))
        self.weights = [max(weight, 1) for weight in padded]
        self.strict = list(strict or []) + [False] * (PRIORITIES - len(strict or []))
        self.deficit = [0] * PRIORITIES
        self.holder = PRIORITIES - 1
        self.rounds = 0

    def quantum(self, queue: int) -> int:
        return 64 * self.weights[queue]

    def emptied(self, queue: int) -> None:
        """The queue held no whole cell and none of its cells was being read."""
        self.deficit[queue] = min(self.deficit[queue], 0)

    def stop(self) -> None:
        """The port is disabled or being flushed."""
        self.deficit = [0] * PRIORITIES

    def _pass_turn(self, eligible: list[bool]) -> int | None:
        for step in range(1, PRIORITIES + 1):
            queue = (self.holder + step) % PRIORITIES
            if eligible[queue] and not self.strict[queue] and self.deficit[queue] > 0:
                return queue
        return None

    def pick(self, held: list[bool], paused: list[bool] | None = None,
             enabled: bool = True) -> int | None:
        """Queue from which the next cell starts, or None when no queue is eligible.

        held[q] says that queue q holds a whole cell, paused[q] that its pause_in bit is
        high. A paused queue keeps its deficit and takes no part in a round."""
        if not enabled:
            self.stop()
            return None
        paused = list(paused or []) + [False] * (PRIORITIES - len(paused or []))
        for queue in range(PRIORITIES):
            if not held[queue]:
                self.emptied(queue)
        eligible = [held[queue] and not paused[queue] for queue in range(PRIORITIES)]

        for queue in reversed(range(PRIORITIES)):
            if eligible[queue] and self.strict[queue]:
                return queue

        drr = [queue for queue in range(PRIORITIES) if eligible[queue] and not self.strict[queue]]
        if not drr:
            return None
        holder = self.holder
        if holder in drr and self.deficit[holder] > 0:
            return holder

        chosen = self._pass_turn(eligible)
        while chosen is None:
            for scale in range(9):
                if any(self.deficit[queue] + (self.quantum(queue) << scale) > 0 for queue in drr):
                    break
            for queue in drr:
                self.deficit[queue] += self.quantum(queue) << scale
            self.rounds += 1
            chosen = self._pass_turn(eligible)
        self.holder = chosen
        return chosen

    def charge(self, queue: int, length: int) -> None:
        """Charge a whole cell of length bytes (its units in turn) to the queue's deficit."""
        if not self.strict[queue]:
            self.deficit[queue] -= length

    def run(self, sources: list, cells: int, paused=None) -> list[int]:
        """Send cells from always backlogged queues; sources[q]() gives the next length of
        queue q (None for a queue with no traffic), and paused(step), if given, the paused
        queues at each decision. Returns the bytes sent per queue."""
        sources = list(sources) + [None] * (PRIORITIES - len(sources))
        sent = [0] * PRIORITIES
        held = [source is not None for source in sources]
        for step in range(cells):
            queue = self.pick(held, paused(step) if paused else None)
            if queue is None:
                if paused:
                    continue
                break
            length = sources[queue]()
            self.charge(queue, length)
            sent[queue] += length
        return sent


# Configuration history
@dataclass
class _Write:
    early: int
    late: int
    value: int


class _History:
    """Values written to one register, each with the span of cycles in which it may take
    effect."""

    def __init__(self, reset: int):
        self.reset = reset
        self.writes: list[_Write] = []

    def values(self, start: int, end: int) -> set[int]:
        """Every value that may be in effect at some cycle of [start, end]."""
        values = {self.reset}
        for write in self.writes:
            if write.late < start:
                values = {write.value}
            elif write.early <= end:
                values.add(write.value)
        return values


# Step functions over cycles
class _Steps:
    def __init__(self):
        self.events: list[tuple[int, int]] = []
        self.times: list[int] = []
        self.levels: list[int] = []
        self.zero_time: list[int] = []

    def add(self, time: int, delta: int) -> None:
        if delta and time < NEVER:
            self.events.append((time, delta))

    def build(self, start: int) -> None:
        merged: dict[int, int] = {}
        for time, delta in self.events:
            merged[time] = merged.get(time, 0) + delta
        level = 0
        last_zero = start
        for time in sorted(merged):
            level += merged[time]
            if level == 0:
                last_zero = time
            self.times.append(time)
            self.levels.append(level)
            self.zero_time.append(last_zero)

    def at(self, time: int) -> int:
        index = bisect_right(self.times, time) - 1
        return self.levels[index] if index >= 0 else 0

    def last_zero(self, time: int) -> int:
        """Latest cycle up to time at which the level was 0."""
        index = bisect_right(self.times, time) - 1
        if index < 0 or self.levels[index] == 0:
            return time
        return self.zero_time[index]

    def peak_between(self, start: int, end: int) -> int:
        peak = self.at(start)
        for index in range(bisect_right(self.times, start), bisect_right(self.times, end)):
            peak = max(peak, self.levels[index])
        return peak

    def peak_from(self, time: int) -> int:
        index = bisect_right(self.times, time) - 1
        peak = self.levels[index] if index >= 0 else 0
        for level in self.levels[index + 1:]:
            peak = max(peak, level)
        return peak


@dataclass
class _Window:
    port: int
    start: int
    done: int | None = None


@dataclass
class _Record:
    cell: TmCell
    serial: int
    group: int
    queue: int
    length: int
    beats: int
    lossless: set
    max_lengths: set
    fate: str | None = None
    out_first: int = 0
    out_last: int = 0
    skip_cycle: int = 0
    fates: set = field(default_factory=set)
    flush_window: _Window | None = None

    @property
    def key(self) -> tuple[int, int, int]:
        return (self.cell.last_cycle, self.cell.port, self.serial)

    @property
    def cut_possible(self) -> bool:
        return any(self.length > limit for limit in self.max_lengths)

    @property
    def cut_sure(self) -> bool:
        return all(self.length > limit for limit in self.max_lengths)

    @property
    def lossy_possible(self) -> bool:
        return False in self.lossless

    @property
    def lossless_possible(self) -> bool:
        return True in self.lossless

    def stored_units(self) -> tuple[int, int]:
        options = [cut_units(limit) for limit in self.max_lengths if self.length > limit]
        if not self.cut_sure:
            options.append(units_of(self.length))
        return min(options), max(options)


@dataclass
class _Event:
    amount: int
    early: int
    late: int
    sure: bool


class _Counter:
    """Contributions to one counter register, each with the cycles in which it may land."""

    def __init__(self):
        self.events: list[_Event] = []
        self.clears: list[tuple[int, int]] = []

    def bounds(self) -> tuple[int, int]:
        clear_early, clear_late = self.clears[-1] if self.clears else (-NEVER, -NEVER)
        low = high = 0
        for event in self.events:
            if event.late < clear_early:
                continue
            if event.early > clear_late and event.sure:
                low += event.amount
            high += event.amount
        return low, high


class TmModel:
    """Reference model of kor_tm for a testbench.

    Call write_reg() for every APB write and expect_read() for every APB read, in order
    (expect_read also follows the 48-bit shadow). Writes made before the first cell after a
    reset need no cycle. Pass cycle= (the access cycle) to write_reg() for writes made once
    traffic has started. Without it the model takes the write to land anywhere between the
    latest cycle it has seen and the cycle of its next call, and accepts either value for
    cells in that span.
    Call cell_in() at the acceptance of every cell's last beat, cell_out() at every egress
    cell's last beat, flush_started()/flush_done() for each flush, reset() for a reset of the
    manager alone, and finish() once traffic has stopped and the egress has drained.
    Ordering, data and length cut are checked at cell_out(); admission bands, fates that are
    only known at the end and every counter are checked by finish().
    """

    def __init__(self, pause_response: int = 32):
        if not 1 <= pause_response <= 255:
            raise ValueError("PAUSE_RESPONSE must be 1 to 255")
        self.pause_response = pause_response
        self.headroom = headroom_units(pause_response)
        self.errors: list[str] = []
        self.now = 0
        self.lost_cells = 0
        self._start_epoch(0)

    def _start_epoch(self, cycle: int) -> None:
        self.epoch_start = cycle
        self.reset_cycle = cycle
        self.regs: dict[int, int] = {}
        self.history: dict[int, _History] = {}
        for addr, spec, _ in self._all_registers():
            if spec.access == "RW":
                self.regs[addr] = self._reset_value(spec)
        self.records: list[_Record] = []
        self.pending: list[list[_Record]] = [[] for _ in range(QUEUES)]
        self.windows: list[_Window] = []
        self.clears: dict[int, list[tuple[int, int]]] = {}
        self.int_clears: list[list[tuple[int, int]]] = [[] for _ in range(5)]
        self.open_stamps: list = []
        self.quiet = True
        self.shadow: int | None = 0

    # Registers
    def _all_registers(self):
        for spec in GLOBAL_REGS:
            yield spec.offset, spec, None
        for base, table in ((PG_BASE, PG_REGS), (QUEUE_BASE, QUEUE_REGS)):
            for index in range(16):
                for spec in table:
                    yield base + BLOCK_BYTES * index + spec.offset, spec, index

    def _reset_value(self, spec: RegSpec) -> int:
        if spec.reset == "H":
            return self.headroom
        if spec.reset == "2H":
            return 2 * self.headroom
        if spec.reset == "build":
            return UNITS | self.pause_response << 16
        return spec.reset

    def reset_value(self, addr: int) -> int | None:
        """Reset value of the register at addr (0 for WO), or None outside the map."""
        decoded = decode_address(addr)
        if decoded is None:
            return None
        spec, _ = decoded
        if spec.kind == "shared_size":
            return max(0, UNITS - GROUPS * 8 - 2 * self.headroom - 0x90)
        return self._reset_value(spec)

    def address_in_map(self, addr: int) -> bool:
        """True for an address of the register map (pslverr low)."""
        return decode_address(addr) is not None

    def _config(self, name: str, index: int | None = None) -> int:
        return self.regs[reg_address(name, index)]

    def shared_size(self) -> int:
        total = sum(self._config("PG_MIN", group) for group in range(GROUPS))
        size = UNITS - total - self._config("HEADROOM_POOL") - self._config("RESERVE")
        return max(0, size)

    def _seen(self, cycle: int) -> None:
        self.now = max(self.now, cycle)
        for close in self.open_stamps:
            close(cycle)
        self.open_stamps.clear()

    def write_reg(self, addr: int, data: int, cycle: int | None = None) -> None:
        """Apply one APB write (cycle: its access cycle, if known)."""
        decoded = decode_address(addr)
        if decoded is None:
            return
        spec, _ = decoded
        data &= 0xFFFFFFFF

        if spec.access == "RW":
            value = data & spec.mask
            self.regs[addr] = value
            history = self.history.setdefault(addr, _History(self._reset_value(spec)))
            write = _Write(0, 0, value)
            if cycle is None and self.quiet:
                write.early = write.late = self.epoch_start
            elif cycle is not None:
                self._seen(cycle)
                # MAX_LENGTH acts exactly from the next first beat, the rest may take 2 cycles
                settle = 1 if spec.name == "MAX_LENGTH" else 3
                write.early, write.late = cycle + 1, cycle + settle
            else:
                write.early, write.late = self.now + 1, NEVER
                self.open_stamps.append(lambda seen: setattr(write, "late", seen + 3))
            history.writes.append(write)
        elif spec.name == "FLUSH":
            start = cycle if cycle is not None else self.now
            for port in range(PORTS):
                if data >> port & 1:
                    self.flush_started(port, start)
        elif spec.access == "W1C":
            stamp = self._stamp_pair(cycle)
            for bit in range(5):
                if data >> bit & 1:
                    self.int_clears[bit].append(stamp)
        elif spec.access in ("WC", "WM"):
            stamp = self._stamp_pair(cycle)
            self.clears.setdefault(self._counter_address(addr, spec), []).append(stamp)

    def _stamp_pair(self, cycle: int | None) -> list[int]:
        if cycle is None and self.quiet:
            return [self.epoch_start, self.epoch_start]
        if cycle is not None:
            self._seen(cycle)
            return [cycle, cycle]
        stamp = [self.now, NEVER]
        self.open_stamps.append(lambda seen: stamp.__setitem__(1, seen))
        return stamp

    @staticmethod
    def _counter_address(addr: int, spec: RegSpec) -> int:
        return addr - 4 if spec.kind == "bytes_hi" else addr

    def expect_read(self, addr: int) -> int | None:
        """Value an APB read of addr must return, or None when the model cannot know it
        exactly (live counters and state under traffic). Unmapped addresses return 0.
        Note that SHARED_SIZE follows a write of PG_MIN, HEADROOM_POOL or RESERVE within
        2 cycles, so a read right behind such a write may still see the old size."""
        decoded = decode_address(addr)
        if decoded is None:
            return 0
        spec, _ = decoded
        if spec.access == "RW":
            return self.regs[addr]
        if spec.access == "WO":
            return 0
        if spec.kind == "shared_size":
            return self.shared_size()
        if spec.kind == "plain":
            return self._reset_value(spec)
        if spec.kind == "bytes_hi":
            return self.shadow
        if not self.quiet:
            if spec.kind == "bytes_lo":
                self.shadow = None
            return None
        if spec.kind == "bytes_lo":
            self.shadow = 0
        return self._reset_value(spec)

    # Traffic
    def _max_lengths(self, cycle: int) -> set[int]:
        addr = reg_address("MAX_LENGTH")
        history = self.history.get(addr)
        values = history.values(cycle, cycle) if history else {self.regs[addr]}
        return {max(value, 1) for value in values}

    def _values(self, name: str, index: int | None, start: int, end: int) -> set[int]:
        addr = reg_address(name, index)
        history = self.history.get(addr)
        return history.values(start, end) if history else {self.regs[addr]}

    def cell_in(self, cell: TmCell) -> None:
        """A cell whose last beat was just accepted."""
        self._seen(cell.last_cycle)
        if cell.first_cycle < self.reset_cycle or not cell.data:
            self.lost_cells += 1
            return
        self.quiet = False
        group, queue = cell.group, cell.queue
        flags = {value & 1 for value in self._values("PG_CFG", group, cell.first_cycle - COUNT_AGE,
                                                       cell.first_cycle)}
        record = _Record(cell=cell, serial=len(self.records), group=group, queue=queue,
                         length=len(cell.data), beats=beats_of(len(cell.data)),
                         lossless={bool(flag) for flag in flags},
                         max_lengths=self._max_lengths(cell.first_cycle))
        self.records.append(record)
        insort(self.pending[queue], record, key=lambda item: item.key)

    def _flush_window(self, record: _Record, cycle: int) -> _Window | None:
        for window in self.windows:
            if window.port != record.cell.dest or window.start > cycle:
                continue
            if window.done is None or record.cell.last_cycle <= window.done + FLUSH_SLACK:
                return window
        return None

    def _skip(self, record: _Record, cycle: int) -> str | None:
        record.fate = "skipped"
        record.skip_cycle = cycle
        record.flush_window = self._flush_window(record, cycle)
        if record.lossy_possible or record.cut_possible or record.flush_window is not None:
            return None
        return (f"lossless cell of PG {record.group} to queue {record.queue} "
                f"(length {record.length}, last beat at {record.cell.last_cycle}) was skipped")

    def cell_out(self, port: int, prio: int, data: bytes, first_cycle: int,
                 last_cycle: int) -> str | None:
        """A cell that left egress port port; returns None or an error string.

        A cell whose first beat left before a reset of the manager and whose last beat
        came after it is taken as the cut remainder joined to the next cell."""
        self._seen(last_cycle)
        if last_cycle < self.reset_cycle:
            return None
        if first_cycle < self.reset_cycle:
            return self._joined_out(port, data, first_cycle, last_cycle)
        return self._match(PRIORITIES * port + prio, data, first_cycle, last_cycle, exact=True)

    def _match(self, queue: int, data: bytes, first_cycle: int, last_cycle: int,
               exact: bool) -> str | None:
        pending = self.pending[queue]
        found = None
        oversize = None
        for index, record in enumerate(pending):
            body = record.cell.data
            same = body == data if exact else (
                data.endswith(body) and (len(data) - len(body)) % BEAT_BYTES == 0)
            if not same:
                continue
            if record.cut_sure:
                oversize = oversize or record
                continue
            found = index
            break
        if found is None:
            if oversize is not None:
                return (f"queue {queue}: a cell of {oversize.length} bytes over MAX_LENGTH "
                        f"{max(oversize.max_lengths)} came out at {last_cycle}")
            return (f"queue {queue}: cell of {len(data)} bytes at {first_cycle} matches no "
                    f"pending cell ({len(pending)} pending)")

        error = None
        for record in pending[:found]:
            problem = self._skip(record, first_cycle)
            if problem and error is None:
                error = f"queue {queue}: {problem}"
        record = pending[found]
        record.fate = "sent"
        record.out_first = first_cycle
        record.out_last = last_cycle
        del pending[:found + 1]
        if error:
            self.errors.append(error)
        return error

    def _joined_out(self, port: int, data: bytes, first_cycle: int, last_cycle: int) -> str | None:
        best = None
        for queue in range(PRIORITIES * port, PRIORITIES * (port + 1)):
            for record in self.pending[queue]:
                body = record.cell.data
                if data.endswith(body) and (len(data) - len(body)) % BEAT_BYTES == 0:
                    if best is None or record.key < best.key:
                        best = record
                    break
        if best is None:
            return f"port {port}: cell across the reset at {first_cycle} matches no pending cell"
        return self._match(best.queue, data, first_cycle, last_cycle, exact=False)

    def flush_started(self, port: int, cycle: int) -> None:
        """A flush of egress port port was written in cycle (ignored while one is open)."""
        self._seen(cycle)
        self.quiet = False
        for window in self.windows:
            if window.port == port and window.done is None:
                return
        self.windows.append(_Window(port, cycle))

    def flush_done(self, port: int, cycle: int) -> None:
        """STATUS bit port fell in cycle."""
        self._seen(cycle)
        for window in self.windows:
            if window.port == port and window.done is None:
                window.done = cycle
                return

    def reset(self, cycle: int) -> None:
        """A reset of the manager alone: cells held are lost, registers to reset values.

        cycle is the first cycle with rst_n high. Cells whose first beat came earlier are
        lost, and an egress cell that started earlier and ends later is the cut remainder
        joined to the next cell."""
        self._seen(cycle)
        for queue in range(QUEUES):
            self.lost_cells += len(self.pending[queue])
        self._start_epoch(cycle)

    # Reference figures
    def expected_headroom(self, max_length: int = 9216) -> int:
        """H = PAUSE_RESPONSE + 8 + ceil(MAX_LENGTH / 128)."""
        return headroom_units(self.pause_response, max_length)

    def settle_point(self, alpha_code: int, shared_size: int | None = None) -> int:
        """Shared units at which one congested lossy queue (PG and queue alpha both
        alpha_code) stops being admitted, by the shift rule."""
        size = self.shared_size() if shared_size is None else shared_size
        used = 0
        while used < size and used < threshold(size - used, alpha_code):
            used += 1
        return used

    def drr_shares(self, weights: list[int], strict_mask: int = 0) -> list[float]:
        """Byte share of each backlogged queue of one port (weights of queue 0 upwards)."""
        weights = [max(weight, 1) for weight in weights]
        for queue in reversed(range(len(weights))):
            if strict_mask >> queue & 1:
                return [1.0 if index == queue else 0.0 for index in range(len(weights))]
        total = sum(weights)
        return [weight / total for weight in weights]

    # End of test
    def finish(self, read_reg) -> list[str]:
        """Check fates, admission bands and every counter register through read_reg(addr).

        Call once, after the egress has drained and STATUS bit 2 has fallen. Returns the
        errors of the whole run, those already returned by cell_out() included."""
        errors = list(self.errors)
        self.errors.clear()
        self._seen(self.now)
        end = self.now + 1

        for queue in range(QUEUES):
            for record in self.pending[queue]:
                problem = self._skip(record, end)
                if problem:
                    errors.append(f"queue {queue}: {problem}, never sent")
            self.pending[queue] = []
        for record in self.records:
            record.fates = self._possible_fates(record)

        series = self._build_series(end)
        errors += self._check_bands(series)
        errors += self._check_counters(read_reg, series)
        return errors

    def _possible_fates(self, record: _Record) -> set[str]:
        if record.fate == "sent":
            return {"sent"}
        fates = set()
        if record.lossy_possible:
            fates.add("dropped")
        if record.cut_possible:
            fates.add("cut")
        if record.flush_window is not None and not record.cut_sure:
            fates.add("flushed")
        return fates

    def _flush_end(self, window: _Window) -> int:
        return NEVER if window.done is None else window.done + EVENT_SLACK

    def _reader_frees(self) -> dict[int, list[int]]:
        """Earliest free of every unit that the reader sent, by record serial.

        Each port reads its units in the order its cells leave, and a unit is read no
        earlier than the cycle in which the last beat of the unit OUTPUT_FIFO_UNITS places
        before it on the port is taken."""
        frees: dict[int, list[int]] = {}
        for port in range(PORTS):
            sent = sorted((record for record in self.records
                           if record.fate == "sent" and record.queue // PRIORITIES == port),
                          key=lambda record: record.out_last)
            taken: list[int] = []
            for record in sent:
                units = []
                for unit in range(units_of(record.length)):
                    position = len(taken)
                    earliest = self.epoch_start
                    if position >= OUTPUT_FIFO_UNITS:
                        earliest = taken[position - OUTPUT_FIFO_UNITS]
                    units.append(earliest)

                    # Beats before the last may be spread by tready gaps, so only the last
                    # beat of the cell has a known cycle
                    beat = min(2 * unit + 1, record.beats - 1)
                    if beat == record.beats - 1:
                        taken.append(record.out_last)
                    else:
                        taken.append(record.out_first + beat)
                frees[record.serial] = units
        return frees

    def _hold_possible(self, record: _Record, total_high: _Steps) -> bool:
        """True when the ingress port may hold units of the cell past its last beat."""
        port = record.cell.port
        for group in range(PRIORITIES * port, PRIORITIES * (port + 1)):
            if any(value & 1 for value in self._values("PG_CFG", group, self.epoch_start, NEVER)):
                return True
        end = record.cell.last_cycle
        return total_high.peak_between(end, end + CHARGE_DELAY + COUNT_AGE) >= 2 * BANK_UNITS

    def _charge_bounds(self, total_high: _Steps) -> dict[int, list[int]]:
        """Latest charge of every unit surely stored, by record serial.

        A unit is charged by the acceptance of the last beat of the unit two places after
        it on the same ingress port, since a port holds at most 2 units of accepted beats
        that are not yet charged. Where no hold is possible, the last units of a cell are
        charged within CHARGE_DELAY of its last beat."""
        bounds: dict[int, list[int]] = {}
        for port in range(PORTS):
            stored = sorted((record for record in self.records
                             if record.cell.port == port and record.fates
                             and "dropped" not in record.fates),
                            key=lambda record: record.key)
            accepted: list[int] = []
            places: list[tuple[_Record, int]] = []
            for record in stored:
                for unit in range(record.stored_units()[0]):
                    beat = min(2 * unit + 1, record.beats - 1)
                    accepted.append(record.cell.last_cycle - (record.beats - 1 - beat))
                    places.append((record, unit))

            for index, (record, unit) in enumerate(places):
                beat = min(2 * unit + 5, record.beats - 1)
                charged = record.cell.last_cycle - (record.beats - 1 - beat)
                if 2 * unit + 5 >= record.beats and self._hold_possible(record, total_high):
                    charged = accepted[index + 2] if index + 2 < len(accepted) else NEVER
                bounds.setdefault(record.serial, []).append(charged + CHARGE_DELAY + COUNT_AGE)
        return bounds

    def _build_series(self, end: int) -> dict:
        series = {
            "group_low": [_Steps() for _ in range(GROUPS)],
            "group_high": [_Steps() for _ in range(GROUPS)],
            "queue_low": [_Steps() for _ in range(QUEUES)],
            "queue_high": [_Steps() for _ in range(QUEUES)],
            "total_low": _Steps(),
            "total_high": _Steps(),
        }

        # Upper bounds
        for record in self.records:
            fates = record.fates
            if not fates or fates == {"dropped"}:
                continue
            high_units = record.stored_units()[1]
            high_lists = (series["group_high"][record.group], series["queue_high"][record.queue],
                          series["total_high"])
            release = -NEVER
            for fate in fates:
                if fate == "sent":
                    release = max(release, record.out_last + COUNT_AGE)
                elif fate != "dropped":
                    release = NEVER
            for unit in range(high_units):
                for steps in high_lists:
                    steps.add(record.cell.first_cycle + 2 * unit, 1)
            for steps in high_lists:
                steps.add(release, -high_units)
        for name in ("group_high", "queue_high"):
            for steps in series[name]:
                steps.build(self.epoch_start)
        series["total_high"].build(self.epoch_start)

        # Lower bounds
        reader_frees = self._reader_frees()
        charge_bounds = self._charge_bounds(series["total_high"])
        for record in self.records:
            fates = record.fates
            if not fates or "dropped" in fates:
                continue
            low_lists = (series["group_low"][record.group], series["queue_low"][record.queue],
                         series["total_low"])
            free_start = NEVER
            for fate in fates:
                if fate == "cut":
                    free_start = min(free_start, record.cell.last_cycle + 1)
                elif fate == "flushed":
                    free_start = min(free_start, record.flush_window.start)
            unit_frees = reader_frees.get(record.serial)
            for unit, charged in enumerate(charge_bounds[record.serial]):
                freed = free_start if unit_frees is None else unit_frees[unit]
                if charged < freed:
                    for steps in low_lists:
                        steps.add(charged, 1)
                        steps.add(freed, -1)
        for name in ("group_low", "queue_low"):
            for steps in series[name]:
                steps.build(self.epoch_start)
        series["total_low"].build(self.epoch_start)
        return series

    # Admission band
    def _band(self, record: _Record, series: dict) -> tuple[bool, bool]:
        """(must_admit, must_drop) for a lossy cell, from the count bounds at its first beat."""
        time = record.cell.first_cycle
        early = time - COUNT_AGE
        group, queue = record.group, record.queue

        min_sum_low = min_sum_high = 0
        shared_low_parts = 0
        nonmin_low_total = 0
        shared_high = 0
        own = {}
        for other in range(GROUPS):
            low = series["group_low"][other].at(time)
            high = series["group_high"][other].at(time)
            now_values = self._values("PG_MIN", other, early, time)
            min_sum_low += min(now_values)
            min_sum_high += max(now_values)
            zero = series["group_high"][other].last_zero(time)
            span = self._values("PG_MIN", other, zero, time) | now_values
            lossless = {bool(value & 1) for value in self._values("PG_CFG", other, zero, time)}
            cap = max(self._values("PG_HEADROOM", other, zero, time)) if True in lossless else 0
            nonmin_low = low - min(low, max(span))
            nonmin_low_total += nonmin_low
            shared_low_parts += max(0, nonmin_low - cap)
            shared_high += high - min(high, min(span))
            if other == group:
                own = {"low": low, "high": high, "span_low": min(span), "span_high": max(span),
                       "now_low": min(now_values), "now_high": max(now_values), "cap": cap}

        pools = self._values("HEADROOM_POOL", None, early, time)
        reserves = self._values("RESERVE", None, early, time)
        size_low = max(0, UNITS - min_sum_high - max(pools) - max(reserves))
        size_high = max(0, UNITS - min_sum_low - min(pools) - min(reserves))
        pool_span = max(self._values("HEADROOM_POOL", None, self.epoch_start, time))
        shared_low = max(shared_low_parts, nonmin_low_total - pool_span)

        pg_alphas = {value >> 4 & 7 for value in self._values("PG_CFG", group, early, time)}
        q_alphas = {value >> 4 & 7 for value in self._values("Q_CFG", queue, early, time)}
        q_mins = self._values("Q_MIN", queue, early, time)
        queue_low = series["queue_low"][queue].at(time)
        queue_high = series["queue_high"][queue].at(time)

        # Worst case for the cell: most units, smallest pool and alphas
        free_low = max(0, size_low - shared_high)
        min_used_high = min(own["high"], own["span_high"])
        pg_shared_high = own["high"] - min(own["high"], own["span_low"])
        queue_shared_high = max(0, queue_high - min(q_mins))
        worst = shared_high < size_low and (
            min_used_high < own["now_low"]
            or (pg_shared_high < threshold(free_low, min(pg_alphas))
                and queue_shared_high < threshold(free_low, min(q_alphas))))

        # Best case: fewest units, largest pool and alphas
        free_high = max(0, size_high - shared_low)
        min_used_low = min(max(0, own["low"] - own["cap"]), own["span_low"])
        pg_shared_low = max(0, own["low"] - min(own["low"], own["span_high"]) - own["cap"])
        queue_shared_low = max(0, queue_low - max(q_mins))
        best = shared_low < size_high and (
            min_used_low < own["now_high"]
            or (pg_shared_low < threshold(free_high, max(pg_alphas))
                and queue_shared_low < threshold(free_high, max(q_alphas))))

        must_admit = worst or not record.lossy_possible
        must_drop = not best and not record.lossless_possible
        return must_admit, must_drop

    def _check_bands(self, series: dict) -> list[str]:
        errors = []
        for record in self.records:
            if not record.lossy_possible:
                continue
            must_admit, must_drop = self._band(record, series)
            label = (f"lossy cell of PG {record.group} to queue {record.queue} "
                     f"(length {record.length}, first beat at {record.cell.first_cycle})")
            if record.fate == "sent" and must_drop:
                errors.append(f"{label} was admitted although the rule drops it under every "
                              f"count in its band")
            if record.fate == "skipped" and must_admit:
                if record.fates == {"dropped"}:
                    errors.append(f"{label} was dropped although the rule admits it under "
                                  f"every count in its band")
                else:
                    record.fates.discard("dropped")
            if record.fate == "skipped" and must_drop:
                record.fates &= {"dropped"}
        return errors

    # Counters
    def _counter(self, addr: int) -> _Counter:
        counter = self._counters.setdefault(addr, _Counter())
        return counter

    def _build_counters(self) -> None:
        self._counters: dict[int, _Counter] = {}
        globals_ = {name: reg_address(name) for name in
                    ("CUT_CELLS", "FLUSHED_CELLS", "DROPPED_CELLS", "EXHAUST_EVENTS")}
        for record in self.records:
            cell = record.cell
            fates = record.fates
            if not fates:
                continue
            sure = len(fates) == 1
            stored_late = cell.last_cycle + EVENT_SLACK
            group_base = PG_BASE + BLOCK_BYTES * record.group
            queue_base = QUEUE_BASE + BLOCK_BYTES * record.queue
            for fate in fates:
                contributions = []
                if fate in ("sent", "flushed"):
                    stored_sure = sure or fates <= {"sent", "flushed"}
                    for base, cells, data in ((group_base, 0x18, 0x1C), (queue_base, 0x10, 0x14)):
                        contributions.append((base + cells, 1, cell.last_cycle, stored_late,
                                              stored_sure))
                        contributions.append((base + data, record.length, cell.last_cycle,
                                              stored_late, stored_sure))
                if fate == "sent":
                    late = record.out_last + EVENT_SLACK
                    contributions.append((queue_base + 0x28, 1, record.out_last, late, True))
                    contributions.append((queue_base + 0x2C, record.length, record.out_last,
                                          late, True))
                elif fate == "flushed":
                    window = record.flush_window
                    late = self._flush_end(window)
                    for addr in (queue_base + 0x24, globals_["FLUSHED_CELLS"]):
                        contributions.append((addr, 1, window.start, late, sure))
                elif fate == "cut":
                    for addr in (group_base + 0x28, queue_base + 0x20, globals_["CUT_CELLS"]):
                        contributions.append((addr, 1, cell.first_cycle, stored_late, sure))
                elif fate == "dropped":
                    late = cell.first_cycle + EVENT_SLACK
                    for addr in (group_base + 0x24, queue_base + 0x1C, globals_["DROPPED_CELLS"]):
                        contributions.append((addr, 1, cell.first_cycle, late, sure))
                for addr, amount, early, late, certain in contributions:
                    self._counter(addr).events.append(
                        _Event(amount, early - EVENT_SLACK, late, certain))

        for addr, stamps in self.clears.items():
            self._counter(addr).clears = [tuple(stamp) for stamp in stamps]

    def _read48(self, read_reg, addr: int) -> int:
        low = read_reg(addr) & 0xFFFFFFFF
        high = read_reg(addr + 4) & 0xFFFF
        return high << 32 | low

    def _check_counters(self, read_reg, series: dict) -> list[str]:
        errors = []
        self._build_counters()

        def expect_range(name: str, addr: int, seen: int, low: int, high: int) -> None:
            if not low <= seen <= high:
                wanted = f"{low}" if low == high else f"{low} to {high}"
                errors.append(f"{name}: expected {wanted}, seen {seen}")

        def counter(name: str, addr: int, wide: bool = False) -> int:
            seen = self._read48(read_reg, addr) if wide else read_reg(addr) & 0xFFFFFFFF
            low, high = self._counter(addr).bounds()
            limit = BYTE_LIMIT if wide else CELL_LIMIT
            expect_range(name, addr, seen, min(low, limit), min(high, limit))
            return seen

        def cleared(*addrs: int) -> bool:
            return any(self.clears.get(addr) for addr in addrs)

        ever_lossless = {group for group in range(GROUPS)
                         if any(value & 1 for value in self._values(
                             "PG_CFG", group, self.epoch_start, NEVER))}

        # Global registers
        totals = {}
        for name in ("CUT_CELLS", "FLUSHED_CELLS", "DROPPED_CELLS"):
            totals[name] = counter(name, reg_address(name))
        if not ever_lossless:
            expect_range("EXHAUST_EVENTS", 0, read_reg(reg_address("EXHAUST_EVENTS")), 0, 0)
        for name, value in (("SHARED_USED", 0), ("HEADROOM_USED", 0), ("FREE_UNITS", UNITS),
                            ("STATUS", 0), ("PAUSE_STATUS", 0)):
            seen = read_reg(reg_address(name))
            if seen != value:
                errors.append(f"{name}: expected {value}, seen {seen}")
        stamp = self._last_clear(reg_address("FREE_LOW"))
        peak_high = series["total_high"].peak_from(stamp[0])
        peak_low = series["total_low"].peak_from(stamp[1])
        expect_range("FREE_LOW", 0, read_reg(reg_address("FREE_LOW")),
                     max(0, UNITS - peak_high), UNITS - peak_low)
        errors += self._check_interrupts(read_reg, ever_lossless)

        # PG and queue blocks
        sums = {"PG_CUT": 0, "Q_CUT": 0, "Q_DROPPED": 0, "PG_DROPPED": 0, "Q_FLUSHED": 0}
        arrivals_group = [0] * GROUPS
        arrivals_queue = [0] * QUEUES
        for record in self.records:
            arrivals_group[record.group] += 1
            arrivals_queue[record.queue] += 1
        for group in range(GROUPS):
            base = PG_BASE + BLOCK_BYTES * group
            cells = counter(f"PG_CELLS[{group}]", base + 0x18)
            counter(f"PG_BYTES[{group}]", base + 0x1C, wide=True)
            dropped = counter(f"PG_DROPPED[{group}]", base + 0x24)
            cut = counter(f"PG_CUT[{group}]", base + 0x28)
            sums["PG_CUT"] += cut
            sums["PG_DROPPED"] += dropped
            if not cleared(base + 0x18, base + 0x24, base + 0x28) and \
                    cells + dropped + cut != arrivals_group[group]:
                errors.append(f"PG {group}: PG_CELLS + PG_DROPPED + PG_CUT is "
                              f"{cells + dropped + cut}, expected {arrivals_group[group]} cells")
            if group not in ever_lossless:
                for name, offset in (("PG_XOFF", 0x2C), ("PG_PAUSED", 0x30)):
                    seen = read_reg(base + offset)
                    if seen:
                        errors.append(f"{name}[{group}]: expected 0 for a lossy PG, seen {seen}")
            seen = read_reg(base + 0x10)
            if seen:
                errors.append(f"PG_USE[{group}]: expected 0, seen {seen:#x}")
            errors += self._check_watermark(read_reg, f"PG_WATERMARK[{group}]", base + 0x14,
                                            series["group_low"][group], series["group_high"][group])

        for queue in range(QUEUES):
            base = QUEUE_BASE + BLOCK_BYTES * queue
            cells = counter(f"Q_CELLS[{queue}]", base + 0x10)
            counter(f"Q_BYTES[{queue}]", base + 0x14, wide=True)
            dropped = counter(f"Q_DROPPED[{queue}]", base + 0x1C)
            cut = counter(f"Q_CUT[{queue}]", base + 0x20)
            flushed = counter(f"Q_FLUSHED[{queue}]", base + 0x24)
            sent = counter(f"Q_SENT[{queue}]", base + 0x28)
            counter(f"Q_SENT_BYTES[{queue}]", base + 0x2C, wide=True)
            sums["Q_CUT"] += cut
            sums["Q_DROPPED"] += dropped
            sums["Q_FLUSHED"] += flushed
            if not cleared(base + 0x10, base + 0x1C, base + 0x20) and \
                    cells + dropped + cut != arrivals_queue[queue]:
                errors.append(f"queue {queue}: Q_CELLS + Q_DROPPED + Q_CUT is "
                              f"{cells + dropped + cut}, expected {arrivals_queue[queue]} cells")
            if not cleared(base + 0x10, base + 0x24, base + 0x28) and cells != sent + flushed:
                errors.append(f"queue {queue}: Q_CELLS {cells} is not Q_SENT {sent} + "
                              f"Q_FLUSHED {flushed}")
            seen = read_reg(base + 0x08)
            if seen:
                errors.append(f"Q_USE[{queue}]: expected 0, seen {seen:#x}")
            errors += self._check_watermark(read_reg, f"Q_WATERMARK[{queue}]", base + 0x0C,
                                            series["queue_low"][queue], series["queue_high"][queue])

        # Totals agree across the blocks
        block_clears = [PG_BASE + BLOCK_BYTES * index + offset
                        for index in range(16) for offset in (0x24, 0x28)]
        block_clears += [QUEUE_BASE + BLOCK_BYTES * index + offset
                         for index in range(16) for offset in (0x1C, 0x20, 0x24)]
        if not cleared(*block_clears, *(reg_address(name) for name in totals)):
            for total, parts in (("CUT_CELLS", ("PG_CUT", "Q_CUT")),
                                 ("DROPPED_CELLS", ("PG_DROPPED", "Q_DROPPED")),
                                 ("FLUSHED_CELLS", ("Q_FLUSHED",))):
                for part in parts:
                    if sums[part] != totals[total]:
                        errors.append(f"{total} {totals[total]} is not the sum of {part} "
                                      f"{sums[part]}")

        # Configuration reads back
        for addr, spec, index in self._all_registers():
            if spec.access in ("RW", "WO") or spec.kind in ("plain", "shared_size"):
                expected = self.expect_read(addr)
                seen = read_reg(addr)
                if seen != expected:
                    label = spec.name if index is None else f"{spec.name}[{index}]"
                    errors.append(f"{label}: expected {expected:#x}, seen {seen:#x}")
        return errors

    def _last_clear(self, addr: int) -> tuple[int, int]:
        stamps = self.clears.get(addr)
        if not stamps:
            return self.epoch_start, self.epoch_start
        early, late = stamps[-1]
        return early, min(late, NEVER - 1)

    def _check_watermark(self, read_reg, name: str, addr: int, low: _Steps,
                         high: _Steps) -> list[str]:
        stamp = self._last_clear(addr)
        floor = low.peak_from(stamp[1])
        ceiling = min(UNITS, high.peak_from(stamp[0]))
        seen = read_reg(addr)
        if not floor <= seen <= ceiling:
            return [f"{name}: expected {floor} to {ceiling}, seen {seen}"]
        return []

    def _check_interrupts(self, read_reg, ever_lossless: set) -> list[str]:
        seen = read_reg(reg_address("INT_STATUS"))
        events = {INT_CUT: [], INT_DROP: [], INT_FLUSH_DONE: [], INT_FLUSH_DONE + 1: []}
        for record in self.records:
            sure = len(record.fates) == 1
            if "cut" in record.fates:
                events[INT_CUT].append((record.cell.first_cycle - EVENT_SLACK,
                                        record.cell.last_cycle + EVENT_SLACK, sure))
            if "dropped" in record.fates:
                events[INT_DROP].append((record.cell.first_cycle - EVENT_SLACK,
                                         record.cell.first_cycle + EVENT_SLACK, sure))
        for window in self.windows:
            if window.done is not None:
                events[INT_FLUSH_DONE + window.port].append(
                    (window.done - EVENT_SLACK, window.done + EVENT_SLACK, True))
        errors = []
        names = {INT_CUT: "cut", INT_DROP: "drop", INT_FLUSH_DONE: "flush done 0",
                 INT_FLUSH_DONE + 1: "flush done 1"}
        for bit, spans in events.items():
            clears = self.int_clears[bit]
            clear_early, clear_late = clears[-1] if clears else (-NEVER, -NEVER)
            must = any(early > clear_late and sure for early, late, sure in spans)
            may = any(late >= clear_early for early, late, sure in spans)
            value = seen >> bit & 1
            if must and not value:
                errors.append(f"INT_STATUS bit {bit} ({names[bit]}): expected 1, seen 0")
            if not may and value:
                errors.append(f"INT_STATUS bit {bit} ({names[bit]}): expected 0, seen 1")
        if not ever_lossless and seen >> INT_EXHAUST & 1:
            errors.append("INT_STATUS bit 1 (exhaust): expected 0 with no lossless PG, seen 1")
        return errors

