"""Sources, meters and figure lines for the traffic manager's target runs."""

import random

import tm_env
from tm_env import BEAT_BYTES, PORTS, Cell, TmEnv

DEFAULT_MAX_LENGTH = tm_env.DEFAULT_MAX_LENGTH

# Cells carry a tag in their first 8 bytes (mark, source port, egress port, priority and a
# sequence number per flow), so a cell can be recognized wherever it shows up. Cells shorter
# than the tag carry only the low bytes of the sequence number.
TAG_MARK = 0xA5
TAG_BYTES = 8


def make_data(rng: random.Random, length: int, port: int, dest: int, prio: int, seq: int) -> bytes:
    if length < TAG_BYTES:
        # The sequence number alone, so that a flow that has a queue to itself still tells
        # its cells apart for a few hundred cells
        return (seq % (1 << 8 * length)).to_bytes(length, "little")
    tag = bytes((TAG_MARK, port, dest, prio)) + (seq & 0xFFFFFFFF).to_bytes(4, "little")
    return tag + rng.randbytes(length - TAG_BYTES)


def read_tag(data: bytes):
    if len(data) < TAG_BYTES or data[0] != TAG_MARK:
        return None
    return data[1], data[2], data[3], int.from_bytes(data[4:8], "little")


def queue_cfg(weight: int = 1, strict: bool = False, alpha_code: int = 4) -> int:
    return int(strict) | (alpha_code & 7) << 4 | (weight & 0xFF) << 8


def pg_cfg(lossless: bool = False, alpha_code: int = 4) -> int:
    return int(lossless) | (alpha_code & 7) << 4


def make_env(dut, seed: int, pause_response: int | None = None, egress_class=None) -> TmEnv:
    """The common environment, optionally with other devices behind the egress ports."""
    egress = tm_env.Egress
    if egress_class is not None:
        tm_env.Egress = egress_class
    try:
        return TmEnv(dut, seed=seed, pause_response=pause_response)
    finally:
        tm_env.Egress = egress


class Tracker:
    """Follows every cell in and out through the scoreboard: cells in flight per queue, the
    order of each flow, latency, and the cells seen at each egress in order."""

    def __init__(self, env: TmEnv, lossless=()):
        self.env = env
        self.lossless = set(lossless)
        self.next_seq: dict[tuple, int] = {}
        self.inflight: dict[tuple[int, int], int] = {}
        self.accepted: dict[tuple, int] = {}
        self.expected: dict[tuple, list] = {}
        self.latencies: list[int] = []
        self.out_cells: list[list[tuple[int, int, int]]] = [[] for _ in range(PORTS)]
        self.errors: list[str] = []
        self.lossless_missing = 0
        self.skipped = 0
        self.skipped_by_flow: dict[tuple, int] = {}
        self.record_latency = False
        board = env.board
        self._cell_in = board.cell_in
        self._cell_out = board.cell_out
        board.cell_in = self.cell_in
        board.cell_out = self.cell_out

    def new_cell(self, port: int, dest: int, prio: int, length: int, rng: random.Random,
                 not_before: int = 0) -> Cell:
        flow = (port, dest, prio)
        seq = self.next_seq.get(flow, 0)
        self.next_seq[flow] = seq + 1
        queue = (dest, prio)
        self.inflight[queue] = self.inflight.get(queue, 0) + 1
        return Cell(dest, prio, make_data(rng, length, port, dest, prio, seq), not_before)

    def cell_in(self, cell) -> None:
        tag = read_tag(cell.data)
        if tag is not None:
            self.accepted[tag] = cell.last_cycle
            self.expected.setdefault(tag[:3], []).append(tag[3])
        self._cell_in(cell)

    def cell_out(self, port: int, prio: int, data: bytes, first: int, last: int) -> None:
        queue = (port, prio)
        if self.inflight.get(queue, 0) > 0:
            self.inflight[queue] -= 1
        self.out_cells[port].append((prio, len(data), first))
        tag = read_tag(data)
        if tag is not None:
            self._check_order(port, prio, tag)
            accepted = self.accepted.pop(tag, None)
            if self.record_latency and accepted is not None:
                self.latencies.append(first - accepted)
        self._cell_out(port, prio, data, first, last)

    def _check_order(self, port: int, prio: int, tag) -> None:
        source, dest, tag_prio, seq = tag
        flow = (source, dest, tag_prio)
        if dest != port or tag_prio != prio:
            self.errors.append(f"cell {flow} seq {seq} left egress {port} as priority {prio}")
        pending = self.expected.get(flow, [])
        if seq not in pending:
            self.errors.append(f"cell {flow} seq {seq} not expected (repeated or never sent)")
            return
        index = pending.index(seq)
        if index:
            self.skipped += index
            self.skipped_by_flow[flow] = self.skipped_by_flow.get(flow, 0) + index
            if tag_prio in self.lossless:
                self.lossless_missing += index
                self.errors.append(f"lossless cells {flow} {pending[:index]} overtaken or lost")
        del pending[:index + 1]

    def outstanding(self, prios=None) -> int:
        return sum(len(seqs) for flow, seqs in self.expected.items()
                   if prios is None or flow[2] in prios)

    def missing(self, flow) -> int:
        """Cells of a flow accepted and never seen at the egress, once traffic has drained."""
        return self.skipped_by_flow.get(flow, 0) + len(self.expected.get(flow, []))


class FlowSource:
    """Keeps one pipeline supplied from weighted flows (egress port, priority, weight), as a
    pipeline would: it always has a cell ready for every priority that it may start.

    A queue limit caps the cells of a queue in flight (sent and not yet out), which keeps
    the queues backlogged without ever reaching a threshold. A rate caps a flow at a fraction
    of one beat of bytes per cycle.
    """

    def __init__(self, env: TmEnv, tracker: Tracker, port: int, flows, length,
                 queue_limit: int | None = None, rates=None, depth: int = 2):
        self.env = env
        self.tracker = tracker
        self.port = port
        self.flows = list(flows)
        self.prios = sorted({flow[1] for flow in self.flows})
        self.length = length
        self.queue_limit = queue_limit
        self.rates = dict(rates or {})
        self.depth = depth
        self.rng = random.Random(env.rng.getrandbits(32))
        self.run = True
        self.start_edge = None
        self.sent_bytes: dict[tuple[int, int], int] = {}
        env.cycle_hooks.append(self.hook)

    def _flow_open(self, dest: int, prio: int, edge: int) -> bool:
        ingress = self.env.ingress[self.port]
        if not ingress._may_start(prio, edge):
            return False
        if self.queue_limit is not None and \
                self.tracker.inflight.get((dest, prio), 0) >= self.queue_limit:
            return False
        rate = self.rates.get((dest, prio))
        if rate is not None:
            allowed = rate * BEAT_BYTES * (edge - self.start_edge)
            if self.sent_bytes.get((dest, prio), 0) > allowed:
                return False
        return True

    def hook(self, edge: int, flags: int) -> None:
        if not self.run:
            return
        if self.start_edge is None:
            self.start_edge = edge
        ingress = self.env.ingress[self.port]
        next_pick = edge + 2
        ready = sum(len(ingress.queues[prio]) for prio in self.prios
                    if ingress._may_start(prio, next_pick))
        while ready < self.depth:
            open_flows = [flow for flow in self.flows if self._flow_open(flow[0], flow[1],
                                                                          next_pick)]
            if not open_flows:
                return
            total = sum(flow[2] for flow in open_flows)
            pick = self.rng.uniform(0, total)
            for dest, prio, weight in open_flows:
                pick -= weight
                if pick <= 0:
                    break
            length = self.length.get(prio) if isinstance(self.length, dict) else self.length
            length = length(self.rng) if callable(length) else length
            self.sent_bytes[(dest, prio)] = self.sent_bytes.get((dest, prio), 0) + length
            ingress.send(self.tracker.new_cell(self.port, dest, prio, length, self.rng))
            ready += 1


class Meter:
    """Counters of the harness at the pins, read between two points in time."""

    FIELDS = ("s_in{}_beats", "s_in{}_hold_cycles", "m_out{}_beats", "m_out{}_bytes",
              "m_out{}_cells")

    def __init__(self, env: TmEnv):
        self.env = env
        self.start = None

    def read(self) -> dict:
        dut = self.env.dut
        values = {"cycle": int(dut.cycle.value)}
        for name in self.FIELDS:
            for port in range(PORTS):
                key = name.format(port)
                values[key] = int(getattr(dut, key).value)
        return values

    def begin(self) -> None:
        self.start = self.read()

    def end(self) -> dict:
        now = self.read()
        return {key: now[key] - self.start[key] for key in now}


def figure(log, name: str, value: str, target: str, passed: bool) -> None:
    """One line per measured figure, for the results table."""
    log.info("FIGURE | %s | %s | target %s | %s", name, value, target,
             "PASS" if passed else "FAIL")


def lengths_of(kind) -> callable:
    """A fixed length, or 'random' for lengths drawn from 64 bytes to the maximum."""
    if kind == "random":
        return lambda rng: rng.randint(64, DEFAULT_MAX_LENGTH)
    if isinstance(kind, tuple):
        return lambda rng: rng.randint(*kind)
    return lambda rng: kind
