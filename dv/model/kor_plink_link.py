"""Selective replay, slot placement and credits of the package link, and a link simulator."""

import random
from collections import deque
from dataclasses import dataclass, field

from kor_plink_model import (CLASS_CTRL, CLASSES, CREDIT_MOD, INDEX_MOD, KIND_DATA, KIND_NOP,
                             REQ_NUMBER_MOD, SEQ_MOD, SLOT_BYTES, SLOTS, WINDOW, Header,
                             Request, SlotDescriptor)

REQUEST_QUEUE_DEPTH = 8
REQUEST_TIMEOUT = 256
REPLAY_TIMEOUT = 1024

ERROR_ACK = "ack of a flit never sent"
ERROR_REQUEST = "request for a flit never sent"
ERROR_SEQ = "sequence number out of range"
ERROR_PLACEMENT = "slot into a valid entry"
ERROR_CREDIT = "credit beyond the buffer"


def seq_ahead(seq: int, base: int) -> int:
    return (seq - base) % SEQ_MOD


# Sender
@dataclass
class StoredFlit:
    seq: int
    descs: list
    payload: bytes = b""


class ReplaySender:
    def __init__(self):
        self.errors: list = []
        self.counts = dict(new=0, replayed=0, nops=0, skipped=0, dropped_full=0,
                           dropped_acked=0, copies=0, flushed=0)
        self._reset_state()

    def _reset_state(self):
        self.next_seq = 0
        self.oldest = 0
        self.last_request = 0
        self.queue: deque = deque()
        self.entries: dict = {}

    @property
    def outstanding(self) -> int:
        return seq_ahead(self.next_seq, self.oldest)

    def is_unacked(self, seq: int) -> bool:
        return seq_ahead(seq, self.oldest) < self.outstanding

    def take_ack(self, ack: int) -> None:
        step = seq_ahead(ack + 1, self.oldest)
        if step > self.outstanding:
            self.errors.append(f"{ERROR_ACK}: ack {ack}, oldest {self.oldest}, "
                               f"next {self.next_seq}")
            return
        for offset in range(step):
            self.entries.pop((self.oldest + offset) % WINDOW, None)
        self.oldest = (ack + 1) % SEQ_MOD

    def take_request(self, request: Request) -> None:
        if not request.valid:
            return
        if request.number == self.last_request:
            self.counts["copies"] += 1
            return
        self.last_request = request.number
        if self.is_unacked(request.seq):
            if len(self.queue) >= REQUEST_QUEUE_DEPTH:
                self.counts["dropped_full"] += 1
            else:
                self.queue.append(request.seq)
        elif 1 <= seq_ahead(self.oldest, request.seq) <= WINDOW:
            self.counts["dropped_acked"] += 1
        else:
            self.errors.append(f"{ERROR_REQUEST}: seq {request.seq}, oldest {self.oldest}, "
                               f"next {self.next_seq}")

    def take_header(self, header: Header) -> None:
        self.take_ack(header.ack)
        # Headers arrive in order, so any number but the last one taken is new, and the older
        # request is new only when the newest one is
        if header.req0.valid and header.req0.number == self.last_request:
            if header.req1.valid:
                self.counts["copies"] += 1
        else:
            self.take_request(header.req1)
        self.take_request(header.req0)

    def choose(self, have_slots: bool) -> tuple:
        """('replay', seq), ('new', seq) or ('nop', None) for the next flit time."""
        while self.queue and not self.is_unacked(self.queue[0]):
            self.queue.popleft()
            self.counts["skipped"] += 1
        if self.queue:
            return "replay", self.queue.popleft()
        if have_slots and self.outstanding < WINDOW:
            return "new", self.next_seq
        return "nop", None

    def store(self, descs: list, payload: bytes = b"") -> int:
        seq = self.next_seq
        self.entries[seq % WINDOW] = StoredFlit(seq, list(descs), payload)
        self.next_seq = (seq + 1) % SEQ_MOD
        self.counts["new"] += 1
        return seq

    def replay(self, seq: int) -> StoredFlit:
        self.counts["replayed"] += 1
        return self.entries[seq % WINDOW]

    def cold_flush(self) -> None:
        self.counts["flushed"] += self.outstanding
        self._reset_state()

    def warm_retrain(self) -> None:
        self.queue.clear()


# Receiver
class ReplayReceiver:
    def __init__(self, request_timeout: int = REQUEST_TIMEOUT,
                 replay_timeout: int = REPLAY_TIMEOUT):
        self.request_timeout = request_timeout
        self.replay_timeout = replay_timeout
        self.errors: list = []
        self.counts = dict(received=0, duplicates=0, nops=0, requests=0, request_timeouts=0,
                           replay_timeouts=0)
        self._reset_state(0)

    def _reset_state(self, now: int):
        self.expected = 0
        self.frontier = 0
        self.received: set = set()
        self.requested: dict = {}
        self.request_number = 0
        self.newest = Request()
        self.before = Request()
        self.newest_sent = True
        self.moved_at = now

    @property
    def ack(self) -> int:
        return (self.expected - 1) % SEQ_MOD

    def missing(self) -> list:
        span = seq_ahead(self.frontier, self.expected)
        return [(self.expected + offset) % SEQ_MOD for offset in range(span)
                if (self.expected + offset) % SEQ_MOD not in self.received]

    def _move_frontier(self, past: int) -> None:
        if seq_ahead(past, self.expected) > seq_ahead(self.frontier, self.expected):
            self.frontier = past

    def accept(self, header: Header, now: int = 0) -> str:
        """Classify an accepted flit: 'new', 'duplicate', 'nop' or 'error'."""
        if seq_ahead(header.next, self.expected) > WINDOW:
            self.errors.append(f"{ERROR_SEQ}: next {header.next}, E {self.expected}")
            return "error"
        ahead = seq_ahead(header.seq, self.expected)
        behind = seq_ahead(self.expected, header.seq)
        if header.kind == KIND_DATA and ahead >= WINDOW and not 1 <= behind <= WINDOW:
            self.errors.append(f"{ERROR_SEQ}: seq {header.seq}, E {self.expected}")
            return "error"
        self._move_frontier(header.next)
        if header.kind != KIND_DATA:
            self.counts["nops"] += 1
            return "nop"
        if ahead < WINDOW and header.seq not in self.received:
            self.received.add(header.seq)
            self.requested.pop(header.seq, None)
            self._move_frontier((header.seq + 1) % SEQ_MOD)
            self.counts["received"] += 1
            while self.expected in self.received:
                self.received.discard(self.expected)
                self.expected = (self.expected + 1) % SEQ_MOD
                self.moved_at = now
            return "new"
        self.counts["duplicates"] += 1
        return "duplicate"

    def tick(self, now: int) -> None:
        # The request timer ticks every half timeout, and a mark expires at the third tick
        half = max(self.request_timeout // 2, 1)
        missing = self.missing()
        for seq in list(self.requested):
            if seq in missing and now >= (self.requested[seq] // half + 3) * half:
                del self.requested[seq]
                self.counts["request_timeouts"] += 1
        if not missing:
            self.moved_at = now
        elif now - self.moved_at >= self.replay_timeout:
            self.requested.clear()
            self.moved_at = now
            self.counts["replay_timeouts"] += 1

    def header_requests(self, now: int) -> tuple:
        """req0 and req1 of the next header, making a new request when one is due."""
        if self.newest_sent:
            for seq in self.missing():
                if seq not in self.requested:
                    self.request_number = (self.request_number + 1) % REQ_NUMBER_MOD
                    self.before = self.newest
                    self.newest = Request(1, self.request_number, seq)
                    self.requested[seq] = now
                    self.newest_sent = False
                    self.counts["requests"] += 1
                    break
        if self.newest.valid:
            self.newest_sent = True
        return self.newest, self.before

    def cold_flush(self, now: int = 0) -> None:
        self._reset_state(now)

    def warm_retrain(self, now: int = 0) -> None:
        self.requested.clear()
        self.moved_at = now


# Receive buffers and credits
class ClassBuffer:
    def __init__(self, depth: int):
        self.depth = depth
        self.base = 0
        self.read_entry = 0
        self.entries: dict = {}
        self.credit = depth % CREDIT_MOD
        self.errors: list = []

    def place(self, index: int, slot=True) -> bool:
        entry = (index + self.base) % self.depth
        if entry in self.entries:
            self.errors.append(f"{ERROR_PLACEMENT}: index {index}, entry {entry}")
            return False
        self.entries[entry] = slot
        return True

    def ready(self) -> bool:
        return self.read_entry in self.entries

    def read(self):
        slot = self.entries.pop(self.read_entry)
        self.read_entry = (self.read_entry + 1) % self.depth
        self.credit = (self.credit + 1) % CREDIT_MOD
        return slot

    def kept_run(self) -> int:
        run = 0
        while run < self.depth and (self.read_entry + run) % self.depth in self.entries:
            run += 1
        return run

    def cold_flush(self) -> int:
        """Keep the run before the first gap, drop the rest, return how many were dropped."""
        kept = self.kept_run()
        keep = {(self.read_entry + offset) % self.depth for offset in range(kept)}
        dropped = len(self.entries) - kept
        self.entries = {entry: slot for entry, slot in self.entries.items() if entry in keep}
        self.base = (self.read_entry + kept) % self.depth
        self.credit = (self.depth - kept) % CREDIT_MOD
        return dropped


class TxCredit:
    def __init__(self, depth: int):
        self.depth = depth
        self.count = 0
        self.index = 0
        self.errors: list = []

    def available(self) -> int:
        return (self.count - self.index) % INDEX_MOD

    def take(self, count: int) -> None:
        if (count - self.index) % INDEX_MOD > self.depth:
            self.errors.append(f"{ERROR_CREDIT}: count {count}, next index {self.index}")
            return
        self.count = count

    def send(self) -> int:
        if self.available() == 0:
            raise AssertionError("slot sent without credit")
        index = self.index
        self.index = (index + 1) % INDEX_MOD
        return index

    def cold_flush(self) -> None:
        self.count = 0
        self.index = 0


# Flit-level link simulator
@dataclass
class SimConfig:
    delay: int = 64
    flits: int = 10000
    warmup: int = 500
    loss: float = 0.0
    reverse_loss: float = None
    offered: tuple = (True, True, False)
    weights: tuple = (1, 1)
    ctrl_rate: float = 0.0
    ctrl_bucket: float = 4.0
    depths: tuple = (512, 512, 128)
    ctrl_drain_cycles: int = 8
    tx_latency: int = 5
    rx_latency: int = 7
    egress_latency: int = 4
    request_timeout: int = REQUEST_TIMEOUT
    replay_timeout: int = REPLAY_TIMEOUT
    seed: int = 1
    lose: object = None


@dataclass
class SimResult:
    utilization: float
    class_slots: list
    class_share: list
    replays: int
    nops: int
    losses: int
    recovery: list = field(default_factory=list)
    window_stalls: int = 0
    errors: list = field(default_factory=list)


class _Side:
    def __init__(self, config: SimConfig):
        self.sender = ReplaySender()
        self.receiver = ReplayReceiver(config.request_timeout, config.replay_timeout)
        self.buffers = [ClassBuffer(depth) for depth in config.depths]
        self.credits = [TxCredit(depth) for depth in config.depths]
        self.deficit = [0, 0]
        self.turn = 0
        self.tokens = config.ctrl_bucket
        self.ready_at: dict = {}
        self.drained = [0, 0, 0]
        self.ctrl_busy = 0


class LinkSimulator:
    """Two ends exchanging flits every four cycles over a channel of a set delay.

    Traffic flows from side 0 to side 1 and is measured there. Side 1 sends NOPs, which carry
    acks, requests and credit returns back.
    """

    def __init__(self, config: SimConfig):
        self.config = config
        self.rng = random.Random(config.seed)
        self.sides = [_Side(config), _Side(config)]
        self.in_flight: list = []
        self.sent_count = [0, 0]
        self.log: list = []

    def _lost(self, direction: int, number: int, header: Header) -> bool:
        if self.config.lose is not None:
            return self.config.lose(direction, number, header)
        rate = self.config.loss
        if direction == 1 and self.config.reverse_loss is not None:
            rate = self.config.reverse_loss
        return self.rng.random() < rate

    def _eligible(self, side: _Side, cls: int) -> bool:
        return self.config.offered[cls] and side.credits[cls].available() > 0

    def _pick_class(self, side: _Side):
        if self._eligible(side, CLASS_CTRL) and side.tokens >= 1:
            side.tokens -= 1
            return CLASS_CTRL
        cells = [cls for cls in (0, 1) if self._eligible(side, cls)]
        for cls in (0, 1):
            if cls not in cells:
                side.deficit[cls] = 0
        if not cells:
            if self._eligible(side, CLASS_CTRL) and self.config.ctrl_rate > 0 and side.tokens > 0:
                side.tokens = 0
                return CLASS_CTRL
            return None
        if side.turn not in cells or side.deficit[side.turn] <= 0:
            other = 1 - side.turn
            if other in cells:
                side.turn = other
            side.deficit[side.turn] += self.config.weights[side.turn]
        if side.turn in cells:
            choice = side.turn
        else:
            choice = cells[0]
        side.deficit[choice] = max(side.deficit[choice] - 1, -256)
        return choice

    def _build(self, index: int, now: int) -> tuple:
        side = self.sides[index]
        side.receiver.tick(now)
        descs = [SlotDescriptor() for _ in range(SLOTS)]
        classes = []
        if index == 0:
            side.tokens = min(side.tokens + 4 * self.config.ctrl_rate, self.config.ctrl_bucket)
        kind, seq = side.sender.choose(index == 0 and any(
            self._eligible(side, cls) for cls in range(CLASSES)))
        replay = 0
        if kind == "new":
            for slot in range(SLOTS):
                cls = self._pick_class(side)
                if cls is None:
                    break
                descs[slot] = SlotDescriptor(1, cls, 0, 0, SLOT_BYTES, side.credits[cls].send())
                classes.append(cls)
            if not classes:
                kind = "nop"
            else:
                seq = side.sender.store(descs)
        if kind == "replay":
            descs = side.sender.replay(seq).descs
            replay = 1
        if kind == "nop":
            side.sender.counts["nops"] += 1
            if index == 0 and side.sender.outstanding >= WINDOW:
                self.window_stalls += 1
        req0, req1 = side.receiver.header_requests(now)
        header = Header(kind=KIND_DATA if kind != "nop" else KIND_NOP, replay=replay,
                        seq=seq if kind != "nop" else 0, next=side.sender.next_seq,
                        ack=side.receiver.ack, req0=req0, req1=req1,
                        credits=[buffer.credit for buffer in side.buffers], descs=descs)
        return header

    def _deliver(self, index: int, header: Header, now: int) -> None:
        side = self.sides[index]
        side.sender.take_header(header)
        for cls in range(CLASSES):
            side.credits[cls].take(header.credits[cls])
        verdict = side.receiver.accept(header, now)
        if verdict == "new":
            for desc in header.descs:
                if desc.valid:
                    side.buffers[desc.cls].place(desc.index, now + self.config.egress_latency)

    def _drain(self, index: int, now: int, cycles: int) -> None:
        side = self.sides[index]
        for cls, buffer in enumerate(side.buffers):
            budget = cycles
            while budget > 0 and buffer.ready() and buffer.entries[buffer.read_entry] <= now:
                if cls == CLASS_CTRL:
                    if side.ctrl_busy > now:
                        break
                    side.ctrl_busy = now + self.config.ctrl_drain_cycles
                buffer.read()
                if self.measuring:
                    side.drained[cls] += 1
                budget -= 1

    def run(self) -> SimResult:
        config = self.config
        self.window_stalls = 0
        self.measuring = False
        lost_pending: dict = {}
        recovery = []
        losses = 0
        total = config.flits + config.warmup
        for step in range(total + (config.delay + 400) // 4):
            now = 4 * step
            self.measuring = config.warmup <= step < total
            arrived = [item for item in self.in_flight if item[0] <= now]
            self.in_flight = [item for item in self.in_flight if item[0] > now]
            for verdict_at, direction, header, lost, last_beat in sorted(arrived,
                                                                          key=lambda x: x[0]):
                if lost:
                    continue
                if direction == 0:
                    for seq, (lost_beat, good_beat) in list(lost_pending.items()):
                        if header.kind == KIND_DATA and header.seq == seq and header.replay:
                            del lost_pending[seq]
                            if good_beat is not None:
                                recovery.append(last_beat - good_beat)
                        elif good_beat is None and last_beat > lost_beat:
                            lost_pending[seq] = (lost_beat, last_beat)
                self._deliver(1 - direction, header, verdict_at)
            for index in range(2):
                self._drain(index, now, 4)
            if step >= total:
                continue
            for direction in range(2):
                header = self._build(direction, now)
                send_at = now + config.tx_latency
                last_beat = send_at + 3 + config.delay
                lost = self._lost(direction, self.sent_count[direction], header)
                self.sent_count[direction] += 1
                if lost and direction == 0 and header.kind == KIND_DATA:
                    losses += 1
                    lost_pending.setdefault(header.seq, (last_beat, None))
                self.in_flight.append((last_beat + config.rx_latency, direction, header, lost,
                                       last_beat))
                self.log.append((send_at, "AB"[direction], header, not lost, last_beat))
        drained = self.sides[1].drained
        capacity = config.flits * SLOTS
        cell_total = drained[0] + drained[1]
        errors = []
        for side in self.sides:
            errors += side.sender.errors + side.receiver.errors
            for part in side.buffers + side.credits:
                errors += part.errors
        return SimResult(
            utilization=sum(drained) / capacity,
            class_slots=list(drained),
            class_share=[drained[0] / cell_total if cell_total else 0.0,
                         drained[1] / cell_total if cell_total else 0.0],
            replays=self.sides[0].sender.counts["replayed"],
            nops=self.sides[0].sender.counts["nops"],
            losses=losses, recovery=recovery, window_stalls=self.window_stalls,
            errors=errors)


def simulate(**settings) -> SimResult:
    return LinkSimulator(SimConfig(**settings)).run()


def uncorrectable_flit_rate(bit_error_rate: float) -> float:
    """Chance that a flit has a codeword with two or more bad bytes, random bit errors."""
    byte_rate = 1 - (1 - bit_error_rate) ** 8
    clean = (1 - byte_rate) ** 40
    single = 40 * byte_rate * (1 - byte_rate) ** 39
    return 1 - (clean + single) ** 8
