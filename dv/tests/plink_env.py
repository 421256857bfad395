"""Package link testbench environment: both sides' ports, the channel controls and the scoreboard."""

import logging
import os
import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ClockCycles, Event, FallingEdge, First, RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame

from kor_axis import StreamSink, StreamSource, TakenBeat

CLASSES = ("cell0", "cell1", "ctrl")
CELL_CLASSES = ("cell0", "cell1")
SIDES = ("a", "b")
PARTNER = {"a": "b", "b": "a"}
DIRECTION = {"a": "ab", "b": "ba"}
LANES = 4
RULES = 4
FLIT_CYCLES = 4
FLIT_PAYLOAD_BYTES = 256
LINK_BYTES_PER_CYCLE = FLIT_PAYLOAD_BYTES // FLIT_CYCLES
BEAT_BYTES = {"cell0": 64, "cell1": 64, "ctrl": 8}
CELL_LENGTHS = (64, 1518)
CTRL_LENGTHS = (1, 64)

# Register map
ID = 0x000
VERSION = 0x004
CTRL = 0x008
STATUS = 0x00C
INT_STATUS = 0x010
INT_ENABLE = 0x014
LANE_STATUS = 0x018
WEIGHT = 0x01C
BUCKET_RATE = 0x020
BUCKET_DEPTH = 0x024
REQUEST_TIMEOUT = 0x028
REPLAY_TIMEOUT = 0x02C
RETRAIN_LIMIT = 0x030
WINDOW = 0x034
THRESHOLD = 0x038
UNCORRECTABLE = 0x100
RX_FLITS = 0x104
CRC_REJECTS = 0x108
FEC_REJECTS = 0x10C
TX_DATA = 0x110
TX_REPLAYS = 0x114
RX_DATA = 0x118
RX_DUPLICATES = 0x11C
REQ_SENT = 0x120
REQ_QUEUED = 0x124
REQ_DROPPED = 0x128
REQ_TIMEOUTS = 0x12C
REPLAY_TIMEOUTS = 0x130
RETRAINS = 0x134
COLD_RESTARTS = 0x138
FLUSH_DROPPED = 0x13C
ACK_ERRORS = 0x140
REQ_ERRORS = 0x144
SEQ_ERRORS = 0x148
PLACE_ERRORS = 0x14C
CREDIT_ERRORS = 0x150
ERROR_COUNTERS = {"ACK_ERRORS": ACK_ERRORS, "REQ_ERRORS": REQ_ERRORS, "SEQ_ERRORS": SEQ_ERRORS,
                  "PLACE_ERRORS": PLACE_ERRORS, "CREDIT_ERRORS": CREDIT_ERRORS}

ID_VALUE = 0x4B504C4B
CTRL_ENABLE = 1 << 0
CTRL_RETRAIN = 1 << 1
CTRL_CLEAR_COUNTERS = 1 << 2
STATUS_LINK_UP = 1 << 3
STATUS_RX_REVERSED = 1 << 4
STATUS_RX_TRAINED = 1 << 5

# Training sets
LANE_BITS = 160
TS_MARKER_WORD = int("4B7ED2C5" * 5, 16)
TS_INVERTED_WORD = TS_MARKER_WORD ^ ((1 << LANE_BITS) - 1)
TS_TRAINING = 1
TS_READY = 2
TS_COUNTDOWN = 3
SET_CYCLES = 4


def lane_corrected(lane: int) -> int:
    return 0x080 + 4 * lane


def lane_window(lane: int) -> int:
    return 0x090 + 4 * lane


def resolved(signal) -> int:
    """Value of a signal, or 0 before time zero has assigned it."""
    value = signal.value
    return int(value) if value.is_resolvable else 0


def pause_pattern(rng: random.Random, probability: float):
    while True:
        yield rng.random() < probability


# Injection rules, in the field order of pl_tb_rule_t from its most significant end
RULE_FIELDS = (("every", 1), ("by_count", 1), ("count", 32), ("kind_en", 1), ("kind", 1),
               ("seq_en", 1), ("seq", 10), ("replay_en", 1), ("replay", 1), ("skip", 16),
               ("lose", 1), ("byte_en", 4), ("byte_lane", 8), ("byte_q", 28),
               ("byte_value", 32), ("burst_en", 1), ("burst_lane", 2), ("burst_offset", 10),
               ("burst_length", 10), ("burst_random", 1))
RULE_BITS = sum(width for _, width in RULE_FIELDS)
NEVER_COUNT = 0xFFFFFFFF


@dataclass
class Rule:
    """Which flit of a channel to hit, and how.

    A flit is chosen by its count since flit mode began (count), or by its header: kind
    ("data" or "nop"), sequence number and replay flag, each left out when None. The first
    skip matches pass untouched. The chosen flit can be lost (two equal bad bytes in codeword
    0, always uncorrectable), get up to four bad bytes (lane, lane byte q, XOR value) and a
    burst (lane, bit offset in the lane's 640 flit bits, length, random inner bits). With
    every set, every later match is hit as well.
    """
    count: int | None = None
    kind: str | None = None
    seq: int | None = None
    replay: bool | None = None
    skip: int = 0
    every: bool = False
    lose: bool = False
    bad_bytes: list = field(default_factory=list)
    burst: tuple | None = None

    def fields(self) -> dict:
        assert len(self.bad_bytes) <= 4, "a rule takes at most four bad bytes"
        values = {name: 0 for name, _ in RULE_FIELDS}
        values["every"] = int(self.every)
        if self.count is not None:
            values["by_count"] = 1
            values["count"] = self.count
        if self.kind is not None:
            assert self.kind in ("data", "nop")
            values["kind_en"] = 1
            values["kind"] = int(self.kind == "data")
        if self.seq is not None:
            values["seq_en"] = 1
            values["seq"] = self.seq % 1024
        if self.replay is not None:
            values["replay_en"] = 1
            values["replay"] = int(self.replay)
        values["skip"] = self.skip
        values["lose"] = int(self.lose)
        for index, (lane, q, value) in enumerate(self.bad_bytes):
            assert 0 <= lane < LANES and 0 <= q < 80 and 0 < value < 256
            values["byte_en"] |= 1 << index
            values["byte_lane"] |= lane << (2 * index)
            values["byte_q"] |= q << (7 * index)
            values["byte_value"] |= value << (8 * index)
        if self.burst is not None:
            lane, offset, length, random_inside = self.burst
            assert 0 <= lane < LANES and 0 <= offset < 640 and 1 <= length <= 640 - offset
            values.update(burst_en=1, burst_lane=lane, burst_offset=offset,
                          burst_length=length, burst_random=int(random_inside))
        return values

    def pack(self) -> int:
        values = self.fields()
        word = 0
        for name, width in RULE_FIELDS:
            assert 0 <= values[name] < 1 << width, f"rule field {name} out of range"
            word = (word << width) | values[name]
        return word


class Channel:
    """Controls and counts of one channel direction, "ab" (A sends) or "ba".

    Lane numbers are the sender's TX lanes. Every control acts from the next clock edge, and
    the delay and skew should be set before the link trains.
    """

    COUNTS = ("flit_mode", "mode_entries", "mode_cycle", "flit_index", "flits", "data_flits",
              "replay_flits", "nop_flits", "lost_flits", "hit_flits", "last_seq")

    def __init__(self, dut, name: str):
        self.dut = dut
        self.name = name
        self.go = resolved(self.signal("rule_go"))
        self.rule_words = resolved(self.signal("rules"))

    def signal(self, name: str):
        return getattr(self.dut, f"{self.name}_{name}")

    def count(self, name: str) -> int:
        assert name in self.COUNTS
        return resolved(self.signal(name))

    def counts(self) -> dict:
        return {name: self.count(name) for name in self.COUNTS}

    def set_delay(self, cycles: int) -> None:
        assert 2 <= cycles <= 900
        self.signal("delay").value = cycles

    def delay(self) -> int:
        return resolved(self.signal("delay"))

    def set_skew(self, words: list) -> None:
        value = 0
        for lane, skew in enumerate(words):
            assert 0 <= skew < 64
            value |= skew << (6 * lane)
        self.signal("skew").value = value

    def set_reversed(self, reversed_lanes: bool) -> None:
        self.signal("reversed").value = int(reversed_lanes)

    def set_seed(self, seed: int) -> None:
        self.signal("seed").value = seed & (2**64 - 1)

    def set_ber(self, rates) -> None:
        """Random bit error rate per lane, or one rate for all lanes."""
        if not isinstance(rates, (list, tuple)):
            rates = [rates] * LANES
        value = 0
        for lane, rate in enumerate(rates):
            value |= min(round(rate * 2**32), 2**32 - 1) << (32 * lane)
        self.signal("ber").value = value

    def set_loss_rate(self, probability: float) -> None:
        """Share of flits made uncorrectable at random."""
        self.signal("loss_rate").value = min(round(probability * 2**32), 2**32 - 1)

    def set_dead(self, mask: int, frozen: bool = False) -> None:
        """Dead lanes: random data with lock low, or data frozen at its last value."""
        self.signal("dead_mask").value = 0 if frozen else mask
        self.signal("freeze_mask").value = mask if frozen else 0

    def set_lock_low(self, mask: int) -> None:
        self.signal("lock_low").value = mask

    def drop_lock(self, mask: int, cycles: int) -> None:
        self.signal("lock_drop_mask").value = mask
        self.signal("lock_drop_cycles").value = cycles
        go = self.signal("lock_drop_go")
        go.value = 1 - resolved(go)

    def error_bits(self, lane: int) -> int:
        return resolved(self.signal("error_bits")) >> (32 * lane) & 0xFFFFFFFF

    def arm(self, index: int, rule: Rule) -> None:
        """Load rule index and arm it: its matches are counted from now on."""
        assert 0 <= index < RULES
        # A write lands at the end of the time step, so the words are kept here rather
        # than read back
        mask = (1 << RULE_BITS) - 1
        self.rule_words = (self.rule_words & ~(mask << (RULE_BITS * index))
                           | rule.pack() << (RULE_BITS * index))
        self.signal("rules").value = self.rule_words
        self.go ^= 1 << index
        self.signal("rule_go").value = self.go

    def disarm(self, index: int) -> None:
        self.arm(index, Rule(count=NEVER_COUNT))

    def hits(self, index: int) -> int:
        return resolved(self.signal("rule_hits")) >> (16 * index) & 0xFFFF

    def hit_cycle(self, index: int) -> int:
        return resolved(self.signal("rule_cycle")) >> (64 * index) & (2**64 - 1)


@dataclass
class TrainingSet:
    cycle: int
    state: int
    countdown: int
    cold: bool
    epoch: int = 0
    echo: int = 0


def set_fields(word: int) -> TrainingSet | None:
    """Fields of a training-set word 1, or None when its check byte or state is wrong."""
    data = word & 0xFFFFFFFF
    check = (data ^ data >> 8 ^ data >> 16 ^ data >> 24 ^ 0xA5) & 0xFF
    state = word >> 16 & 7
    if word >> 32 & 0xFF != check or not TS_TRAINING <= state <= TS_COUNTDOWN:
        return None
    return TrainingSet(0, state, word >> 20 & 0xF, bool(word >> 19 & 1), word >> 4 & 3,
                       word >> 6 & 3)


class SetWatch:
    def __init__(self, predicate):
        self.predicate = predicate
        self.found: TrainingSet | None = None
        self.event = Event()

    async def wait(self, clock, timeout: int) -> TrainingSet | None:
        """The set caught, or None after timeout cycles."""
        await First(self.event.wait(), ClockCycles(clock, timeout))
        return self.found


class TxSets:
    """Training sets on TX lane 0 of one side, as phy_tx_data carries them.

    A set is reported to the waiters at its word 1, so that a test can act while the set is
    still on the lanes, and kept in sets, stamped with the cycle of word 1, once words 2 and 3
    confirm it. This reads the lanes every cycle, so it suits runs of a few thousand cycles.
    """

    def __init__(self, env: "PlinkEnv", name: str):
        self.env = env
        self.name = name
        self.data = getattr(env.dut, f"{name}_phy_tx_data")
        self.sets: list[TrainingSet] = []
        self.waiters: list = []
        cocotb.start_soon(self._run())

    def watch(self, predicate) -> "SetWatch":
        """Catch the first set from now on for which predicate holds."""
        watch = SetWatch(predicate)
        self.waiters.append(watch)
        return watch

    def since(self, cycle: int) -> list:
        return [found for found in self.sets if found.cycle >= cycle]

    async def _run(self) -> None:
        mask = (1 << LANE_BITS) - 1
        words = deque(maxlen=4)
        while True:
            await FallingEdge(self.env.dut.clk)
            words.append(resolved(self.data) & mask)
            if len(words) >= 2 and words[-2] == TS_MARKER_WORD:
                found = set_fields(words[-1])
                if found is not None:
                    found.cycle = self.env.cycle()
                    for watch in [item for item in self.waiters if item.predicate(found)]:
                        self.waiters.remove(watch)
                        watch.found = found
                        watch.event.set()
            if len(words) == 4 and words[0] == TS_MARKER_WORD and words[2] == TS_INVERTED_WORD \
                    and words[3] == words[1]:
                found = set_fields(words[1])
                if found is not None:
                    found.cycle = self.env.cycle() - 2
                    self.sets.append(found)


class ClassScoreboard:
    """Cells of one class in one direction: each delivered once, in order and whole.

    A cell closed with tuser set is allowed only while cuts are allowed (around a cold
    restart of either side), and must then be a strict prefix of the cell sent. In lossy mode
    cells that their source started before the protection time may be lost.
    """

    def __init__(self, name: str, beat_bytes: int):
        self.name = name
        self.beat_bytes = beat_bytes
        self.expected: deque[AxiStreamFrame] = deque()
        self.sent_cells = 0
        self.sent_bytes = 0
        self.received_cells = 0
        self.received_bytes = 0
        self.lost_cells = 0
        self.cut_cells = 0
        self.cuts_allowed = False
        self.lossy = False
        self.protect_time = None
        self.errors: list[str] = []

    def sent(self, frame: AxiStreamFrame) -> None:
        self.expected.append(frame)
        self.sent_cells += 1
        self.sent_bytes += len(frame.tdata)

    def _may_lose(self, frame: AxiStreamFrame) -> bool:
        if not self.lossy:
            return False
        if self.protect_time is None:
            return True
        return frame.sim_time_start is not None and frame.sim_time_start < self.protect_time

    def received(self, frame: AxiStreamFrame) -> None:
        data = bytes(frame.tdata)
        cut = getattr(frame, "truncated", False)
        index = self.received_cells
        self.received_cells += 1
        self.received_bytes += len(data)

        # tuser on the last beat only, and tkeep zero only on an empty closing beat
        # The library compacts a tuser that is the same on every byte into one value
        beats = max(1, -(-len(data) // self.beat_bytes))
        if isinstance(frame.tuser, int):
            early_user = bool(frame.tuser) and beats > 1
        else:
            early_user = any(frame.tuser[:(len(frame.tuser) // self.beat_bytes - 1)
                                         * self.beat_bytes])
        if early_user:
            self.errors.append(f"{self.name}: cell {index} has tuser before its last beat")
        if cut and not self.cuts_allowed:
            self.errors.append(f"{self.name}: cell {index} of {len(data)} bytes closed with "
                               "tuser without a cold restart")

        while self.expected:
            want = bytes(self.expected[0].tdata)
            if not cut and data == want:
                self.expected.popleft()
                return
            if cut and self.cuts_allowed and len(data) < len(want) and want.startswith(data):
                self.expected.popleft()
                self.cut_cells += 1
                return
            if not self._may_lose(self.expected[0]):
                break
            self.expected.popleft()
            self.lost_cells += 1
        if not self.expected:
            self.errors.append(f"{self.name}: unexpected cell {index} of {len(data)} bytes")
            return
        want = bytes(self.expected.popleft().tdata)
        first = next((i for i, (x, y) in enumerate(zip(data, want)) if x != y),
                     min(len(data), len(want)))
        self.errors.append(f"{self.name}: cell {index} differs (got {len(data)} bytes"
                           f"{' with tuser' if cut else ''}, expected {len(want)}, first "
                           f"difference at byte {first})")


class Side:
    def __init__(self, env: "PlinkEnv", name: str):
        dut = env.dut
        self.name = name
        self.reset = getattr(dut, f"rst_{name}_n")
        self.released = 0
        logging.getLogger(f"cocotb.apb_host.{name}").setLevel(logging.WARNING)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, name), dut.clk)
        self.apb.log.setLevel(logging.WARNING)
        self.sources = {}
        self.sinks = {}
        for cls in CLASSES:
            for port in ("s", "m"):
                logging.getLogger(f"cocotb.{dut._name}.{name}_{port}_{cls}").setLevel(
                    logging.WARNING)
            source = StreamSource(AxiStreamBus.from_prefix(dut, f"{name}_s_{cls}"), dut.clk,
                                  self.reset, TakenBeat(dut, f"{name}_s_{cls}"),
                                  reset_active_level=False)
            sink = StreamSink(AxiStreamBus.from_prefix(dut, f"{name}_m_{cls}"), dut.clk,
                              self.reset, TakenBeat(dut, f"{name}_m_{cls}"),
                              reset_active_level=False)
            source.log.setLevel(logging.ERROR)
            sink.log.setLevel(logging.WARNING)
            self.sources[cls] = source
            self.sinks[cls] = sink


class PlinkEnv:
    def __init__(self, dut, seed: int | None = None):
        self.dut = dut
        self.log = logging.getLogger("cocotb.plink")
        self.rng = random.Random(cocotb.RANDOM_SEED if seed is None else seed)
        self.ctrl_en = os.environ.get("PLINK_CTRL_EN", "1") != "0"
        self.cell_slots = int(os.environ.get("PLINK_RX_CELL_SLOTS", "512"))
        self.ctrl_slots = int(os.environ.get("PLINK_RX_CTRL_SLOTS", "128"))
        # At time zero Verilator still holds a random counter, because its initial blocks have
        # not run yet, and no flit can have been logged then
        self.start_cycle = self.cycle() if get_sim_time() else 0
        limit = os.environ.get("PLINK_CYCLE_LIMIT")
        if limit:
            dut.cycle_limit.value = int(limit)
        self.sides = {name: Side(self, name) for name in SIDES}
        self.channels = {name: Channel(dut, name) for name in ("ab", "ba")}
        default_delay = int(cocotb.plusargs.get("CHANNEL_DELAY", 16))
        for channel in self.channels.values():
            channel.set_delay(default_delay)
            channel.set_skew([0] * LANES)
            channel.set_reversed(False)
            channel.set_ber(0)
            channel.set_loss_rate(0)
            channel.set_dead(0)
            channel.set_lock_low(0)
            for index in range(RULES):
                channel.disarm(index)
        self.boards = {(name, cls): ClassScoreboard(f"{name.upper()} to "
                                                    f"{PARTNER[name].upper()} {cls}",
                                                    BEAT_BYTES[cls])
                       for name in SIDES for cls in CLASSES}
        for name in SIDES:
            for cls in CLASSES:
                sink = self.sides[PARTNER[name]].sinks[cls]
                cocotb.start_soon(self._collect(sink, self.boards[(name, cls)]))
        assert len(dut.ab_rules) == RULES * RULE_BITS, "rule layout differs from the harness"

    async def _collect(self, sink: StreamSink, board: ClassScoreboard) -> None:
        while True:
            frame = await sink.recv()
            board.received(frame)

    def cycle(self) -> int:
        return resolved(self.dut.cycle)

    # Reset and link
    async def reset(self, names=SIDES, cycles: int = 8) -> None:
        await RisingEdge(self.dut.clk)
        for name in names:
            self.sides[name].reset.value = 0
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)
        for name in names:
            self.sides[name].reset.value = 1
            self.sides[name].released = self.cycle()

    async def read(self, name: str, address: int, error: bool = False) -> int:
        data = await self.sides[name].apb.read(address, error_expected=error)
        return int.from_bytes(data, "little")

    async def write(self, name: str, address: int, value: int, error: bool = False) -> None:
        await self.sides[name].apb.write(address, value, error_expected=error)

    async def link_up(self, name: str) -> bool:
        return bool(await self.read(name, STATUS) & STATUS_LINK_UP)

    async def wait_link_up(self, names=SIDES, timeout: int = 20000) -> dict:
        """Poll STATUS until LINK_UP is set on every side named, and give the cycles from each
        side's reset release to the poll that saw it up."""
        start = self.cycle()
        seen = {}
        while True:
            for name in names:
                if name not in seen and await self.link_up(name):
                    seen[name] = self.cycle() - self.sides[name].released
            if len(seen) == len(names):
                self.log.info("link up: %s", ", ".join(f"{name.upper()} after {cycles} cycles"
                                                       for name, cycles in seen.items()))
                return seen
            if self.cycle() - start > timeout:
                states = {name: hex(await self.read(name, STATUS)) for name in names}
                modes = {name: channel.counts()["flit_mode"]
                         for name, channel in self.channels.items()}
                raise AssertionError(f"link not up within {timeout} cycles: STATUS {states}, "
                                     f"channel flit mode {modes}")
            await ClockCycles(self.dut.clk, 16)

    # Traffic
    def send(self, name: str, cls: str, data: bytes) -> AxiStreamFrame:
        frame = AxiStreamFrame(data)
        self.sides[name].sources[cls].send_nowait(frame)
        self.boards[(name, cls)].sent(frame)
        return frame

    def random_length(self, cls: str, low: int | None = None, high: int | None = None) -> int:
        default = CTRL_LENGTHS if cls == "ctrl" else CELL_LENGTHS
        return self.rng.randint(low or default[0], high or default[1])

    def send_random(self, name: str, cls: str, count: int = 1, low=None, high=None) -> None:
        for _ in range(count):
            self.send(name, cls, self.rng.randbytes(self.random_length(cls, low, high)))

    def saturate(self, name: str, cls: str, low=None, high=None, depth: int = 4) -> dict:
        """Keep a source queue filled with random cells until the returned flag is cleared."""
        flag = {"run": True}

        async def feeder():
            source = self.sides[name].sources[cls]
            while flag["run"]:
                while source.count() < depth:
                    self.send_random(name, cls, 1, low, high)
                await RisingEdge(self.dut.clk)

        cocotb.start_soon(feeder())
        return flag

    def classes(self) -> tuple:
        return CLASSES if self.ctrl_en else CELL_CLASSES

    def backpressure(self, probability: float, names=SIDES, classes=CLASSES,
                     sources: bool = True) -> None:
        """Random tready low at the egress ports, and random gaps at the ingress ports."""
        for name in names:
            for cls in classes:
                side = self.sides[name]
                side.sinks[cls].set_pause_generator(pause_pattern(self.rng, probability))
                if sources:
                    side.sources[cls].set_pause_generator(pause_pattern(self.rng, probability))

    def no_backpressure(self) -> None:
        # The library leaves pause at the generator's last value when it is cleared
        for side in self.sides.values():
            for port in list(side.sinks.values()) + list(side.sources.values()):
                port.clear_pause_generator()
                port.pause = False

    def allow_cuts(self, allowed: bool = True) -> None:
        """Around a cold restart, cells may be cut short with tuser and started cells lost."""
        for board in self.boards.values():
            board.cuts_allowed = allowed
            board.lossy = allowed
            board.protect_time = None

    def protect_from_now(self) -> None:
        """Cells that their source starts from now on must all arrive whole."""
        now = get_sim_time()
        for board in self.boards.values():
            board.protect_time = now

    async def drain(self, timeout: int = 50000) -> None:
        start = self.cycle()
        while any(board.expected for board in self.boards.values()):
            if self.cycle() - start > timeout:
                raise AssertionError(f"cells not delivered within {timeout} cycles:\n"
                                     + "\n".join(self._stuck()))
            await ClockCycles(self.dut.clk, 32)

    def _stuck(self) -> list:
        """Where the cells still expected are: not taken at the ingress, or taken and not
        delivered."""
        lines = []
        for (name, cls), board in self.boards.items():
            if not board.expected:
                continue
            partner = PARTNER[name]
            source = self.sides[name].sources[cls]
            taken = self.port_bytes(name, "s", cls)
            delivered = self.port_bytes(partner, "m", cls)
            lines.append(
                f"{board.name}: {len(board.expected)} cells waiting, {source.count()} of them "
                f"not yet offered; ingress took {taken} bytes of {board.sent_bytes}, egress "
                f"delivered {delivered}; s_tvalid {resolved(getattr(self.dut, f'{name}_s_{cls}_tvalid'))} "
                f"s_tready {resolved(getattr(self.dut, f'{name}_s_{cls}_tready'))} "
                f"m_tvalid {resolved(getattr(self.dut, f'{partner}_m_{cls}_tvalid'))}")
        return lines

    # Measurements
    def port_bytes(self, name: str, port: str, cls: str) -> int:
        return resolved(getattr(self.dut, f"{name}_{port}_{cls}_bytes"))

    def delivered_bytes(self, name: str, classes=CLASSES) -> int:
        """Bytes delivered at the egress ports of one side."""
        return sum(self.port_bytes(name, "m", cls) for cls in classes)

    async def utilization(self, receiver: str, cycles: int, classes=CLASSES) -> float:
        """Payload bytes delivered at one side's egress over the link capacity in a window."""
        before = self.delivered_bytes(receiver, classes)
        await ClockCycles(self.dut.clk, cycles)
        return (self.delivered_bytes(receiver, classes) - before) / (cycles *
                                                                     LINK_BYTES_PER_CYCLE)

    async def clear_latency(self) -> None:
        for direction in ("ab", "ba"):
            getattr(self.dut, f"{direction}_latency_clear").value = 1
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        for direction in ("ab", "ba"):
            getattr(self.dut, f"{direction}_latency_clear").value = 0

    def latency(self, direction: str) -> dict:
        """Control messages measured from the last beat taken to the first beat offered."""
        count = resolved(getattr(self.dut, f"{direction}_latency_count"))
        total = resolved(getattr(self.dut, f"{direction}_latency_total"))
        return {"count": count, "max": resolved(getattr(self.dut, f"{direction}_latency_max")),
                "mean": total / count if count else 0.0}

    async def counters(self, name: str) -> dict:
        names = ("RX_FLITS", "CRC_REJECTS", "FEC_REJECTS", "UNCORRECTABLE", "TX_DATA",
                 "TX_REPLAYS", "RX_DATA", "RX_DUPLICATES", "REQ_SENT", "RETRAINS",
                 "COLD_RESTARTS") + tuple(ERROR_COUNTERS)
        return {counter: await self.read(name, globals()[counter]) for counter in names}

    # Checks
    def flit_records(self) -> list:
        """Flit log lines of both directions since this environment began, by cycle."""
        from kor_plink_checker import read_flit_log
        records = []
        for direction in ("ab", "ba"):
            records += read_flit_log(f"flits_{direction}.log")
        return sorted((record for record in records if record.cycle >= self.start_cycle),
                      key=lambda record: record.cycle)

    def check_flit_log(self) -> list:
        from kor_plink_checker import check_flit_log
        records = self.flit_records()
        if not records:
            return ["flit log: no flit was logged"]
        report = check_flit_log(records, delay=self.channels["ab"].delay(),
                                depths=(self.cell_slots, self.cell_slots, self.ctrl_slots),
                                ctrl_en=self.ctrl_en)
        self.log.info("flit log: %d records, %s", len(records), report.counts)
        return [f"flit log: {violation}" for violation in report.violations]

    def check(self, flit_log: bool = True) -> None:
        problems = []
        for board in self.boards.values():
            problems += board.errors
        violations = resolved(self.dut.protocol_violations)
        if violations:
            problems.append(f"{violations} port rule violations in the harness checkers")
        if flit_log:
            problems += self.check_flit_log()
        assert not problems, "\n".join(problems[:20])

    def report(self) -> None:
        for board in self.boards.values():
            if board.sent_cells:
                self.log.info("%s: %d cells (%d bytes) sent, %d received, %d lost, %d cut",
                              board.name, board.sent_cells, board.sent_bytes,
                              board.received_cells, board.lost_cells, board.cut_cells)
        for name, channel in self.channels.items():
            self.log.info("channel %s: %s", name, channel.counts())
