"""Protocol checker of the package link, fed with the flits seen on the channel."""

from dataclasses import dataclass, field

from kor_plink_model import (CLASS_CTRL, CLASSES, CREDIT_MOD, INDEX_MOD, KIND_DATA, SEQ_MOD,
                             SLOTS, WINDOW, Header, decode_flit, reserved_bits)
from kor_plink_link import REQUEST_QUEUE_DEPTH, REQUEST_TIMEOUT, REPLAY_TIMEOUT

FLIT_CYCLES = 4
# The earliest flit time that can answer a request, from the arrival of its header's last beat
# at the PHY input: two cycles to the deskew output, two more before the request takes effect,
# and the flit kind is chosen a cycle ahead. We allow one cycle less for the arrival stamp.
REQUEST_LAG = 4

SIDES = ("A", "B")
NEVER = float("inf")


@dataclass
class FlitRecord:
    cycle: int
    side: str
    header_word: int
    accepted: bool = None
    rx_cycle: int = None
    rx_beats: list = None
    tx_beats: list = None
    injection: str = ""

    @property
    def header(self) -> Header:
        return Header.decode(self.header_word)


@dataclass
class RestartRecord:
    cycle: int
    cold: bool


def _beats(text: str) -> list:
    parts = text.split(":")
    if len(parts) != 4:
        raise ValueError("four beats expected")
    return [int(part, 16) for part in parts]


def parse_line(line: str):
    words = line.split()
    if not words or words[0].startswith("#"):
        return None
    if words[0] == "R":
        return RestartRecord(int(words[1]), words[2] == "cold")
    if words[0] != "F":
        raise ValueError(f"unknown record: {line.strip()}")
    if len(words[3]) != 80:
        raise ValueError(f"header must be 80 hex digits: {line.strip()}")
    record = FlitRecord(int(words[1]), words[2], int(words[3], 16))
    for word in words[4:]:
        key, _, value = word.partition("=")
        if key == "acc":
            record.accepted = value == "1"
        elif key == "rxc":
            record.rx_cycle = int(value)
        elif key == "rx":
            record.rx_beats = _beats(value)
        elif key == "tx":
            record.tx_beats = _beats(value)
        elif key == "inj":
            record.injection = value
    return record


def read_flit_log(source) -> list:
    """Records from a file name or from an iterable of lines."""
    if isinstance(source, str):
        with open(source, encoding="ascii") as handle:
            lines = handle.readlines()
    else:
        lines = list(source)
    records = [parse_line(line) for line in lines]
    return [record for record in records if record is not None]


@dataclass
class CheckReport:
    violations: list = field(default_factory=list)
    counts: dict = field(default_factory=dict)

    @property
    def ok(self) -> bool:
        return not self.violations


def _new_counts() -> dict:
    return dict(tx_new=0, tx_replayed=0, tx_nops=0, rx_accepted=0, rx_rejected=0, rx_new=0,
                rx_duplicates=0, rx_nops=0, requests_sent=0, re_requests=0, requests_taken=0,
                request_copies=0, requests_for_acked=0, acks_taken=0, cold_restarts=0,
                warm_retrains=0, tx_unsent=0)


class _SideState:
    """What one side has sent, and what it has accepted from the other side."""

    def __init__(self, name: str):
        self.name = name
        self.counts = _new_counts()
        self.restart()

    def restart(self):
        # as a sender
        self.sent = 0
        self.seq_to_abs: dict = {}
        self.descs: dict = {}
        self.indices = [0, 0, 0]
        self.acked = 0
        self.ack_times: list = []
        self.credits_seen = [None, None, None]
        self.pending: list = []
        self.queue_overflow = False
        self.replays_of: dict = {}
        self.last_request_number = 0
        # unsent flits of warm retrains, and the slot indices skipped over them
        self.may_skip_flit = False
        self.unsent: dict = {}
        self.skipped = [set(), set(), set()]
        self.held: list = []
        # as a receiver
        self.received_at: dict = {}
        self.expected = 0
        self.expected_moves: list = [(-1, 0)]
        self.frontier_events: list = []
        self.placed = [0, 0, 0]
        self.credit_base = [None, None, None]
        self.credit_abs = [0, 0, 0]
        self.ack_sent = 0
        self.previous_requests = None
        self.requested_at: dict = {}
        self.retrained_at = -1
        self.first_after_training = False

    def frontier_at(self, cycle: float) -> int:
        value = 0
        for when, frontier in self.frontier_events:
            if when <= cycle:
                value = max(value, frontier)
        return value

    def expected_at(self, cycle: float) -> int:
        return max((expected for when, expected in self.expected_moves if when <= cycle),
                   default=0)

    def acked_at(self, cycle: float) -> int:
        return max((acked for when, acked in self.ack_times if when <= cycle), default=0)

    def held_position(self, absolute: int) -> int:
        for number, (_, record, header, _) in enumerate(self.held):
            if header.kind == KIND_DATA and record.absolute == absolute:
                return number
        return None


class ProtocolChecker:
    def __init__(self, delay: int = 64, depths: tuple = (512, 512, 128), ctrl_en: bool = True,
                 slack: int = 16, request_timeout: int = REQUEST_TIMEOUT,
                 replay_timeout: int = REPLAY_TIMEOUT, infer_restarts: bool = True):
        self.delay = delay
        self.infer_restarts = infer_restarts
        self.depths = depths
        self.ctrl_en = ctrl_en
        self.slack = slack
        self.request_timeout = request_timeout
        self.replay_timeout = replay_timeout
        self.sides = {name: _SideState(name) for name in SIDES}
        self.violations: list = []

    def _fail(self, record: FlitRecord, text: str) -> None:
        self.violations.append(f"cycle {record.cycle} side {record.side}: {text}")

    # Log preparation
    def _accepted(self, record: FlitRecord) -> bool:
        if record.accepted is not None:
            return record.accepted
        if record.rx_beats is not None:
            return decode_flit(record.rx_beats).accepted
        return record.injection in ("", "none")

    def _arrival(self, record: FlitRecord) -> int:
        return record.rx_cycle if record.rx_cycle is not None else record.cycle + 3 + self.delay

    @staticmethod
    def _looks_cold(header: Header) -> bool:
        fresh = header.next == 0 or (header.kind == KIND_DATA and header.seq == 0
                                     and header.next == 1)
        return fresh and header.ack == SEQ_MOD - 1 and not header.req0.valid

    def _infer_restarts(self, flits: list, logged: list = ()) -> list:
        """Restarts from the gaps in each side's flits, leaving out a gap that holds a logged
        restart."""
        events = []
        last = {}
        for record in flits:
            previous = last.get(record.side)
            if previous is not None and record.cycle - previous > 4:
                if not any(previous <= restart.cycle <= record.cycle for restart in logged):
                    events.append((record.cycle - 1, record.side,
                                   self._looks_cold(record.header)))
            last[record.side] = record.cycle

        # Both ends retrain together, so the gaps of the two sides are one event
        merged = []
        for cycle, side, cold in events:
            close = cycle - merged[-1][0].cycle <= 2 * self.delay + 64 if merged else False
            if close and merged[-1][1] != side:
                merged[-1][0].cold = merged[-1][0].cold or cold
                merged[-1][1] = side
            else:
                merged.append([RestartRecord(cycle, cold), side])
        return [event for event, _ in merged]

    # Sender side rules
    def _check_reserved(self, record: FlitRecord, header: Header) -> None:
        if reserved_bits(record.header_word):
            self._fail(record, f"reserved header bits set: {reserved_bits(record.header_word):x}")
        for request in (header.req0, header.req1):
            if not request.valid and request.encode() != 0:
                self._fail(record, "invalid request with nonzero fields")

    def _check_descriptors(self, record: FlitRecord, header: Header, side: _SideState,
                           other: _SideState, new: bool) -> None:
        valid = [desc.valid for desc in header.descs]
        if valid != sorted(valid, reverse=True):
            self._fail(record, "empty slot before a valid one")
        for slot, desc in enumerate(header.descs):
            if not desc.valid:
                continue
            if desc.cls == 3 or (desc.cls == CLASS_CTRL and not self.ctrl_en):
                self._fail(record, f"slot {slot} of class {desc.cls}")
                continue
            if desc.has_end and desc.end_pos >= desc.count:
                self._fail(record, f"slot {slot} end position {desc.end_pos} past its count")
            if not new:
                continue
            cls = desc.cls
            jump = (desc.index - side.indices[cls]) % INDEX_MOD
            if jump and jump <= self._skip_room(side):
                side.skipped[cls].update((side.indices[cls] + step) % INDEX_MOD
                                         for step in range(jump))
            elif jump:
                self._fail(record, f"class {cls} index {desc.index}, expected {side.indices[cls]}")
            count = side.credits_seen[cls]
            available = 0 if count is None else (count - desc.index) % INDEX_MOD
            if not 1 <= available <= self.depths[cls]:
                self._fail(record, f"class {cls} slot {desc.index} sent without credit "
                                   f"(last count {count})")
            side.indices[cls] = (desc.index + 1) % INDEX_MOD

    @staticmethod
    def _skip_room(side: _SideState) -> int:
        """Slots that new flits may still jump over for the unsent flits not yet replayed."""
        return SLOTS * len(side.unsent) - sum(len(skipped) for skipped in side.skipped)

    def _take_unsent(self, record: FlitRecord, header: Header, side: _SideState,
                     kind: str) -> None:
        """The flit ticked just before a warm restart is not sent but keeps its sequence
        number, so the first flit after training may show one more in next (or in seq)."""
        side.may_skip_flit = False
        shown = header.seq if kind == "new" else header.next
        if shown != (side.sent + 1) % SEQ_MOD:
            return
        side.seq_to_abs[side.sent % SEQ_MOD] = side.sent
        side.descs[side.sent] = None
        side.unsent[side.sent] = record.cycle
        side.counts["tx_unsent"] += 1
        side.sent += 1

    def _resolve_unsent(self, record: FlitRecord, header: Header, side: _SideState,
                        absolute: int) -> None:
        """The first replay of an unsent flit shows its slots, which must be exactly the
        indices that later new flits jumped over, or the next indices of their class."""
        del side.unsent[absolute]
        side.descs[absolute] = header.encode() >> 160
        if not any(desc.valid for desc in header.descs):
            self._fail(record, f"replay of unsent flit {header.seq} without a slot")
        for desc in header.descs:
            if not desc.valid or desc.cls >= CLASSES:
                continue
            cls = desc.cls
            if desc.index in side.skipped[cls]:
                side.skipped[cls].discard(desc.index)
            elif desc.index == side.indices[cls] and not side.skipped[cls]:
                side.indices[cls] = (desc.index + 1) % INDEX_MOD
            else:
                self._fail(record, f"unsent flit {header.seq} holds class {cls} index "
                                   f"{desc.index}, which later flits did not leave out")
        if not side.unsent and any(side.skipped):
            leftover = {cls: sorted(skipped) for cls, skipped in enumerate(side.skipped)
                        if skipped}
            self._fail(record, f"indices {leftover} left out by new flits but held by no "
                               "unsent flit")
            side.skipped = [set(), set(), set()]

    def _pending_due(self, side: _SideState, cycle: int) -> list:
        acked = side.acked_at(cycle)
        return [item for item in side.pending
                if item[0] <= cycle - self.slack and item[1] >= acked]

    def _check_send(self, record: FlitRecord, header: Header, side: _SideState,
                    other: _SideState) -> None:
        cycle = record.cycle
        self._check_reserved(record, header)
        kind = "nop"
        if header.kind == KIND_DATA:
            kind = "replay" if header.replay else "new"
        first = side.first_after_training
        if first and kind != "nop":
            self._fail(record, "first flit after training is not a NOP")
        side.first_after_training = False
        if side.may_skip_flit:
            self._take_unsent(record, header, side, kind)

        if kind == "nop":
            side.counts["tx_nops"] += 1
            if header.seq or header.replay or any(desc.valid for desc in header.descs):
                self._fail(record, "NOP with a sequence number, replay flag or descriptor")

        if kind in ("nop", "new") and not side.queue_overflow and not first:
            due = self._pending_due(side, cycle)
            if due:
                self._fail(record, f"{kind} sent while a replay of {due[0][1] % SEQ_MOD} "
                                   f"was due since cycle {due[0][0]}")

        if kind == "new":
            side.counts["tx_new"] += 1
            if header.seq != side.sent % SEQ_MOD:
                self._fail(record, f"new flit seq {header.seq}, expected {side.sent % SEQ_MOD}")
            if side.sent - side.acked_at(cycle) >= WINDOW:
                self._fail(record, f"new flit {header.seq} beyond the 128-flit window")
            if not any(desc.valid for desc in header.descs):
                self._fail(record, "DATA flit without a slot")
            self._check_descriptors(record, header, side, other, True)
            side.seq_to_abs[header.seq] = side.sent
            side.descs[side.sent] = header.encode() >> 160
            side.sent += 1

        if kind == "replay":
            side.counts["tx_replayed"] += 1
            self._check_descriptors(record, header, side, other, False)
            absolute = side.seq_to_abs.get(header.seq)
            if absolute is None or absolute < side.sent - WINDOW:
                self._fail(record, f"replay of {header.seq}, a flit never sent")
            else:
                if absolute in side.unsent:
                    self._resolve_unsent(record, header, side, absolute)
                if side.descs[absolute] != header.encode() >> 160:
                    self._fail(record, f"replay of {header.seq} with other descriptors")
                if absolute < side.acked_at(cycle - self.slack):
                    self._fail(record, f"replay of {header.seq}, already acknowledged")
                due = [item for item in side.pending if item[0] + REQUEST_LAG <= cycle]
                match = [item for item in due if item[1] == absolute]
                if not match and side.held:
                    self._judge_held_by_replay(side, header.seq, cycle)
                    due = [item for item in side.pending if item[0] + REQUEST_LAG <= cycle]
                    match = [item for item in due if item[1] == absolute]
                if match:
                    # Requests are served in arrival order, and only one whose flit was
                    # acknowledged in the meantime is skipped
                    acked = side.acked_at(cycle)
                    ahead = [item for item in due[:due.index(match[0])] if item[1] >= acked]
                    if ahead and not side.queue_overflow:
                        self._fail(record, f"replay of {header.seq} ahead of "
                                           f"{ahead[0][1] % SEQ_MOD}, whose request arrived "
                                           f"first, at cycle {ahead[0][0]}")
                    side.pending.remove(match[0])
                else:
                    self._fail(record, f"replay of {header.seq} that no request asked for")
            if not side.pending:
                side.queue_overflow = False

        if header.next != side.sent % SEQ_MOD:
            self._fail(record, f"next {header.next}, expected {side.sent % SEQ_MOD}")

    # Receiver side rules, seen in the headers this side sends
    def _check_receiver_fields(self, record: FlitRecord, header: Header, side: _SideState,
                               other: _SideState) -> None:
        cycle = record.cycle
        step = (header.ack + 1 - side.ack_sent) % SEQ_MOD
        if side.held:
            self._judge_held_by_ack(record, side, side.ack_sent + (step if step <= WINDOW else 0))
        expected = side.expected_at(cycle)
        if side.ack_sent + step > expected:
            self._fail(record, f"ack {header.ack} beyond the flits received in order "
                               f"(E {expected % SEQ_MOD})")
        else:
            side.ack_sent += step

        for cls in range(CLASSES):
            value = header.credits[cls]
            if cls == CLASS_CTRL and not self.ctrl_en:
                if value:
                    self._fail(record, f"control credit return {value} without a control class")
                continue
            if side.credit_base[cls] is None:
                side.credit_base[cls] = value
                side.credit_abs[cls] = value
                if value > self.depths[cls]:
                    self._fail(record, f"class {cls} first credit return {value} over the depth")
                continue
            step = (value - side.credit_abs[cls]) % CREDIT_MOD
            if step >= CREDIT_MOD // 2:
                self._fail(record, f"class {cls} credit return went back to {value}")
                continue
            side.credit_abs[cls] += step
            freed = side.credit_abs[cls] - self.depths[cls]
            while freed > side.placed[cls] and side.held and side.held[0][0] <= cycle:
                self._take_held(side, 1)
            if freed > side.placed[cls]:
                self._fail(record, f"class {cls} credit return {value} frees {freed} slots, "
                                   f"only {side.placed[cls]} placed")

        self._check_requests(record, header, side, other, cycle)

    def _check_requests(self, record, header, side, other, cycle) -> None:
        previous = side.previous_requests
        current = (header.req0, header.req1)
        side.previous_requests = current
        if previous is not None and current == previous:
            return
        old_newest = previous[0] if previous else None
        if not header.req0.valid:
            if old_newest is not None and old_newest.valid:
                self._fail(record, "request fields dropped")
            elif header.req1.valid:
                self._fail(record, "req1 without req0")
            return
        if old_newest is None or not old_newest.valid:
            if header.req0.number != 1 or header.req1.valid:
                self._fail(record, f"first request numbered {header.req0.number}")
        elif (side.first_after_training and side.retrained_at >= 0 and header.req1.valid
              and header.req1.number == (old_newest.number + 1) % 256
              and header.req0.number == (old_newest.number + 2) % 256):
            # The flit ticked just before a warm restart is not sent, and its header can be
            # the only one that carried the request before the newest. Both requests were
            # made before the restart.
            self._take_request(record, side, header.req1, cycle, side.retrained_at)
            self._take_request(record, side, header.req0, cycle, side.retrained_at)
            return
        else:
            if header.req0.number != (old_newest.number + 1) % 256:
                self._fail(record, f"request number {header.req0.number} after "
                                   f"{old_newest.number}")
            if header.req1 != old_newest:
                self._fail(record, "req1 is not the previous newest request")
        self._take_request(record, side, header.req0, cycle, cycle)

    def _take_request(self, record, side, request, cycle, made) -> None:
        side.counts["requests_sent"] += 1
        if side.held:
            self._judge_held_by_request(side, request.seq, cycle)
        reference = side.expected_at(cycle - self.slack)
        absolute = reference + (request.seq - reference) % SEQ_MOD
        if absolute - reference >= WINDOW or absolute >= side.frontier_at(cycle):
            self._fail(record, f"request for {request.seq}, not known to be sent")
            return
        if side.received_at.get(absolute, NEVER) <= cycle - self.slack:
            self._fail(record, f"request for {request.seq}, already received")
        for older in range(side.expected_at(cycle), absolute):
            if side.received_at.get(older, NEVER) > cycle and older not in side.requested_at:
                self._fail(record, f"request for {request.seq} before the older missing "
                                   f"{older % SEQ_MOD}")
                break
        if absolute in side.requested_at:
            side.counts["re_requests"] += 1
            last = side.requested_at[absolute]
            stalled = cycle - max(when for when, _ in side.expected_moves)
            if (last > side.retrained_at
                    and cycle - last < self.request_timeout - self.slack
                    and stalled < self.replay_timeout // 2 - self.slack):
                self._fail(record, f"request for {request.seq} again after "
                                   f"{cycle - last} cycles")
        side.requested_at[absolute] = made

    def _receiver_windows(self, flits: list, restarts: list) -> dict:
        """For each side and warm restart, the last flit the side sent before it and the
        first after it. A receiver stops taking flits somewhere near its own TX stop, a few
        cycles before it when it loses lock and a few after when it sees the partner's sets,
        and the log shows neither, so flits that reach it around its stop are held and judged
        later from what its headers show."""
        windows = {name: [] for name in SIDES}
        for restart in restarts:
            if restart.cold:
                continue
            for name in SIDES:
                before = [record.cycle for record in flits
                          if record.side == name and record.cycle <= restart.cycle]
                after = [record.cycle for record in flits
                         if record.side == name and record.cycle > restart.cycle]
                if before:
                    windows[name].append((max(before), min(after, default=NEVER),
                                          restart.cycle))
        return windows

    def _receiver_verdict(self, receiver: str, record: FlitRecord, arrival: int,
                          windows: dict) -> tuple:
        for stop, resume, restart in windows[receiver]:
            # The partner counts down only once our receiver is trained, so its flits after
            # training are taken even when our own TX starts later
            if record.cycle > restart:
                continue
            if stop - self.slack <= arrival < resume:
                return ("held" if arrival <= stop + 2 * FLIT_CYCLES else "rejected"), stop
        return "accepted", None

    # Held flits, taken in arrival order: the receiver took some first part of them
    def _take_held(self, side: _SideState, count: int, requests: bool = False) -> None:
        """Their requests are left out, because the warm retrain clears the request queue.
        Their numbers are left out too, since newer headers may have been taken already."""
        taken = side.held[:count]
        del side.held[:count]
        for when, record, header, _ in taken:
            self._arrive(record, header, when, requests=requests)

    def _judge_held_by_replay(self, side: _SideState, seq: int, cycle: int) -> None:
        """A replay sent before the restart that answers a request of a held flit shows that
        the flit and those before it were taken, requests included."""
        for number, (when, _, header, _) in enumerate(side.held):
            if when + REQUEST_LAG > cycle:
                break
            if any(request.valid and request.seq == seq
                   for request in (header.req0, header.req1)):
                self._take_held(side, number + 1, requests=True)
                return

    @staticmethod
    def _drop_held(side: _SideState, first: int) -> None:
        side.counts["rx_rejected"] += len(side.held) - first
        del side.held[first:]

    def _judge_held_by_ack(self, record: FlitRecord, side: _SideState, covered: int) -> None:
        """An ack that covers a held flit shows that it was taken. After training the ack is
        settled, so a held flit at E shows that it and the flits behind it were not."""
        last = -1
        for number, (when, held, header, _) in enumerate(side.held):
            if header.kind == KIND_DATA and 0 <= held.absolute < covered \
                    and when <= record.cycle:
                last = number
        self._take_held(side, last + 1)
        if side.held and record.cycle > side.held[0][3] and covered == side.expected:
            first = side.held_position(side.expected)
            if first is not None:
                self._drop_held(side, first)

    def _judge_held_by_request(self, side: _SideState, seq: int, cycle: int) -> None:
        """A request names the oldest missing flit that is not marked, so the held flits
        older than it that are neither received nor marked were taken, and the requested
        one and those behind it were not."""
        reference = side.expected_at(cycle)
        absolute = reference + (seq - reference) % SEQ_MOD
        first = side.held_position(absolute)
        if first is not None:
            self._drop_held(side, first)
        last = -1
        beyond = absolute >= side.frontier_at(cycle)
        for number, (when, held, header, _) in enumerate(side.held):
            if when > cycle:
                break
            missing = (header.kind == KIND_DATA and reference <= held.absolute < absolute
                       and held.absolute not in side.received_at
                       and held.absolute not in side.requested_at)
            if missing or (beyond and held.sent_after > absolute):
                last = number
        self._take_held(side, last + 1)

    # Arrival of an accepted flit at the far side
    def _arrive(self, record: FlitRecord, header: Header, when: int,
                requests: bool = True) -> None:
        receiver = self.sides[SIDES[1 - SIDES.index(record.side)]]
        receiver.counts["rx_accepted"] += 1

        # ack, then the older request, then the newer
        step = (header.ack + 1 - receiver.acked) % SEQ_MOD
        if step and receiver.acked + step <= receiver.sent:
            receiver.acked += step
            receiver.ack_times.append((when, receiver.acked))
            receiver.counts["acks_taken"] += 1
        # A copy always carries the last number taken, and the older request is a copy too
        # when the newest one carries it
        last = receiver.last_request_number
        for request in (header.req1, header.req0):
            if not request.valid or not requests:
                continue
            if request.number == last or header.req0.number == last:
                receiver.counts["request_copies"] += 1
                continue
            receiver.last_request_number = request.number
            receiver.counts["requests_taken"] += 1
            absolute = receiver.seq_to_abs.get(request.seq)
            if absolute is None or absolute >= receiver.sent:
                continue
            if absolute < receiver.acked:
                receiver.counts["requests_for_acked"] += 1
                continue
            receiver.pending.append((when, absolute))
            if len(receiver.pending) > REQUEST_QUEUE_DEPTH:
                receiver.queue_overflow = True
        for cls in range(CLASSES):
            seen = receiver.credits_seen[cls]
            if seen is None or (header.credits[cls] - seen) % CREDIT_MOD < CREDIT_MOD // 2:
                receiver.credits_seen[cls] = header.credits[cls]

        receiver.frontier_events.append((when, record.sent_after))
        if header.kind != KIND_DATA:
            receiver.counts["rx_nops"] += 1
            return
        absolute = record.absolute
        if absolute in receiver.received_at:
            receiver.counts["rx_duplicates"] += 1
            return
        receiver.counts["rx_new"] += 1
        receiver.received_at[absolute] = when
        for desc in header.descs:
            if desc.valid:
                receiver.placed[desc.cls] += 1
        while receiver.expected in receiver.received_at:
            receiver.expected += 1
        receiver.expected_moves.append((when, receiver.expected))

    def _check_unsent_replayed(self, flits: list) -> None:
        """An unsent flit must be asked for and replayed like a lost one, which takes a
        round trip, or a few request timeouts when the channel loses more."""
        budget = 4 * self.delay + 3 * self.request_timeout + 256
        for name, side in self.sides.items():
            last = max((record.cycle for record in flits if record.side == name), default=0)
            for absolute, cycle in side.unsent.items():
                if last - cycle > budget:
                    self.violations.append(
                        f"cycle {cycle} side {name}: unsent flit {absolute % SEQ_MOD} of a warm "
                        f"retrain not replayed by cycle {last}")

    def run(self, records: list) -> CheckReport:
        flits = [record for record in records if isinstance(record, FlitRecord)]
        restarts = [record for record in records if isinstance(record, RestartRecord)]
        if self.infer_restarts:
            restarts = sorted(restarts + self._infer_restarts(flits, restarts),
                              key=lambda restart: restart.cycle)
        events = []
        for record in flits:
            events.append((record.cycle, 1, "send", record))
        for restart in restarts:
            events.append((restart.cycle, 0, "restart", restart))
        events.sort(key=lambda item: (item[0], item[1]))
        windows = self._receiver_windows(flits, restarts)

        arrivals = []
        epoch = 0
        for cycle, _, kind, item in events:
            while arrivals and arrivals[0][0] <= cycle:
                when, _, record, header, record_epoch = arrivals.pop(0)
                if record_epoch != epoch:
                    continue
                receiver = SIDES[1 - SIDES.index(record.side)]
                verdict, stop = self._receiver_verdict(receiver, record, when, windows)
                if verdict == "accepted":
                    self._arrive(record, header, when)
                elif verdict == "held":
                    self.sides[receiver].held.append((when, record, header, stop))
                else:
                    self.sides[receiver].counts["rx_rejected"] += 1
            if kind == "restart":
                epoch += 1
                for side in self.sides.values():
                    if item.cold:
                        self._drop_held(side, 0)
                        counts = side.counts
                        side.restart()
                        side.counts = counts
                        counts["cold_restarts"] += 1
                    else:
                        side.pending = []
                        side.queue_overflow = False
                        side.retrained_at = cycle
                        side.may_skip_flit = True
                        side.counts["warm_retrains"] += 1
                    side.first_after_training = True
                continue
            record = item
            side = self.sides[record.side]
            other = self.sides[SIDES[1 - SIDES.index(record.side)]]
            header = record.header
            self._check_receiver_fields(record, header, side, other)
            self._check_send(record, header, side, other)
            if header.kind == KIND_DATA:
                record.absolute = side.seq_to_abs.get(header.seq, -1)
            record.sent_after = side.sent
            if self._accepted(record):
                arrival = self._arrival(record)
                arrivals.append((arrival, record.cycle, record, header, epoch))
                arrivals.sort(key=lambda item: (item[0], item[1]))
            else:
                other.counts["rx_rejected"] += 1
        for when, _, record, header, record_epoch in arrivals:
            if record_epoch == epoch:
                self._arrive(record, header, when)
        for side in self.sides.values():
            self._drop_held(side, 0)
        self._check_unsent_replayed(flits)
        return CheckReport(self.violations, {name: side.counts for name, side in
                                             self.sides.items()})


def check_flit_log(records, delay: int = 64, depths: tuple = (512, 512, 128),
                   ctrl_en: bool = True, slack: int = 16,
                   request_timeout: int = REQUEST_TIMEOUT,
                   replay_timeout: int = REPLAY_TIMEOUT,
                   infer_restarts: bool = True) -> CheckReport:
    """Check a flit log (records or a file name) against the replay and credit rules."""
    if isinstance(records, str):
        records = read_flit_log(records)
    checker = ProtocolChecker(delay, depths, ctrl_en, slack, request_timeout, replay_timeout,
                              infer_restarts)
    return checker.run(records)


def record_from_header(cycle: int, side: str, header: Header, accepted: bool = True,
                       rx_cycle: int = None) -> FlitRecord:
    return FlitRecord(cycle, side, header.encode(), accepted, rx_cycle)


def records_from_simulation(log: list) -> list:
    """Flit records from the link simulator's log."""
    return [FlitRecord(cycle, side, header.encode(), accepted, last_beat)
            for cycle, side, header, accepted, last_beat in log]


def format_record(record) -> str:
    if isinstance(record, RestartRecord):
        return f"R {record.cycle} {'cold' if record.cold else 'warm'}"
    text = f"F {record.cycle} {record.side} {record.header_word:080x}"
    if record.accepted is not None:
        text += f" acc={int(record.accepted)}"
    if record.rx_cycle is not None:
        text += f" rxc={record.rx_cycle}"
    if record.injection:
        text += f" inj={record.injection}"
    return text
