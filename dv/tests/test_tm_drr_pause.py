"""DRR shares of egress 0 with pause_in pulses and with a queue that empties between cells."""

import os
import random
import time
from collections import deque

import cocotb

from tm_env import HEADROOM_POOL, PG_CFG, PG_DROPPED, Q_CFG, UNIT_BYTES, pg, pg_reg, q_reg
from tm_measure import (FlowSource, Tracker, figure, lengths_of, make_env, pg_cfg,
                        queue_cfg)

OUTPUT_FIFO_UNITS = 4
APPEND_CYCLES = 8
OPEN_ALPHA = 7
TOLERANCE = 0.02
SHARE_CELLS = 10000
WARM_CELLS = 300


def units_of(length: int) -> int:
    return -(-length // UNIT_BYTES)


# Shares and backlog

class PortWatch:
    """Cells of egress 0 in the order they leave, and the backlog of each watched queue at
    every cell end.

    A queue counts as backlogged at a cell end when enough of its cells have been accepted
    and have not left that one whole cell is surely waiting in it. The reader may have
    started cells that hold up to OUTPUT_FIFO_UNITS units beyond the cell that is leaving,
    and a cell whose last beat was accepted in the last APPEND_CYCLES cycles may not be
    appended yet."""

    def __init__(self, env, tracker, prios, shortest: int):
        self.env = env
        self.prios = list(prios)
        self.started = -(-OUTPUT_FIFO_UNITS // units_of(shortest))
        self.accepted = {prio: 0 for prio in self.prios}
        self.recent = {prio: deque() for prio in self.prios}
        self.out = {prio: 0 for prio in self.prios}
        self.cells: list[tuple[int, int, int]] = []
        self.short: list[tuple[int, ...]] = []
        self.on_cell_out = []
        self._cell_in = tracker.cell_in
        self._cell_out = tracker.cell_out
        env.board.cell_in = self.cell_in
        env.board.cell_out = self.cell_out

    def cell_in(self, cell) -> None:
        if cell.dest == 0 and cell.prio in self.accepted:
            self.accepted[cell.prio] += 1
            self.recent[cell.prio].append(cell.last_cycle)
        self._cell_in(cell)

    def _backlogged(self, prio: int, edge: int) -> bool:
        recent = self.recent[prio]
        while recent and recent[0] < edge - APPEND_CYCLES:
            recent.popleft()
        return self.accepted[prio] - self.out[prio] >= self.started + len(recent) + 1

    def cell_out(self, port: int, prio: int, data: bytes, first: int, last: int) -> None:
        if port == 0:
            if prio in self.out:
                self.out[prio] += 1
            self.cells.append((prio, len(data), last))
            self.short.append(tuple(queue for queue in self.prios
                                    if not self._backlogged(queue, last)))
            for hook in self.on_cell_out:
                hook(prio, last)
        self._cell_out(port, prio, data, first, last)

    async def wait_cells(self, count: int, cycles_per_cell: int) -> None:
        start = self.env.now()
        while len(self.cells) < count:
            assert self.env.now() - start < cycles_per_cell * count, \
                f"only {len(self.cells)} of {count} cells out at egress 0"
            await self.env.cycles(128)

    def window(self, first: int, count: int):
        """Bytes per priority over cells first to first + count - 1, the cycles they span,
        and the cell ends at which each queue was not surely backlogged."""
        cells = self.cells[first:first + count]
        assert len(cells) == count, f"{len(cells)} cells in the window, not {count}"
        sent = {prio: 0 for prio in self.prios}
        for prio, size, _ in cells:
            sent[prio] = sent.get(prio, 0) + size
        short = {prio: 0 for prio in self.prios}
        for names in self.short[first:first + count]:
            for prio in names:
                short[prio] += 1
        return sent, (cells[0][2], cells[-1][2]), short


def byte_shares(sent: dict, prios) -> dict:
    """Each queue's bytes over the bytes that the port's DRR queues sent in the window."""
    total = sum(sent[prio] for prio in prios)
    return {prio: sent[prio] / total for prio in prios}


def weight_shares(env, weights: dict) -> dict:
    prios = sorted(weights)
    shares = env.model.drr_shares([weights[prio] for prio in prios])
    return dict(zip(prios, shares))


def share_text(shares: dict, targets: dict) -> str:
    return ", ".join(f"q{prio} {shares[prio]:.4f}/{targets[prio]:.4f}" for prio in sorted(shares))


async def configure_drr(env, weights: dict, groups) -> None:
    """Lossy PGs and DRR queues of egress 0 with alpha at its largest, so that the queue
    limits of the sources, not the thresholds, bound the backlog."""
    for group in groups:
        await env.write(pg_reg(group, PG_CFG), pg_cfg(False, OPEN_ALPHA))
    for prio, weight in weights.items():
        await env.write(q_reg(prio, Q_CFG), queue_cfg(weight, False, OPEN_ALPHA))


async def close(env, tracker, groups) -> list[str]:
    await env.wait_sent(timeout=400000)
    dropped = [await env.read(pg_reg(group, PG_DROPPED), check=False) for group in groups]
    await env.finish(timeout=400000)
    problems = list(tracker.errors)
    if any(dropped):
        problems.append(f"cells dropped by admission {dropped}, so a queue may have run dry")
    return problems


def cells_text(kind) -> str:
    if isinstance(kind, tuple):
        return f"random {kind[0]:,} to {kind[1]:,}-byte"
    return f"{kind:,}-byte"


def shortest_of(kind) -> int:
    return kind[0] if isinstance(kind, tuple) else kind


def elapsed(start: float) -> str:
    return f"{time.monotonic() - start:.0f} s"


# TM10: the weight-1 queue paused for 20 cycles as each of its cells ends

TM10_LOW = 2
TM10_HIGH = 5
TM10_WEIGHTS = {TM10_LOW: 1, TM10_HIGH: 8}
TM10_LENGTH = 9216
TM10_PAUSE = 20
TM10_WARM = 20
# 10,000 cells of 9,216 bytes take 1.44 million cycles. This run measures 800 cells, about
# 115,000 cycles or two minutes of simulation. TM10_CELLS overrides the count.
TM10_CELLS = int(os.environ.get("TM10_CELLS", "800"))


@cocotb.test()
async def test_tm10_pause_after_each_cell(dut):
    """Weights 1 and 8 on egress 0 with 9,216-byte cells, both backlogged, ingress 0 feeding
    the weight-1 queue and ingress 1 the weight-8 queue. pause_in rises for the weight-1
    queue for 20 cycles each time one of its cells ends at the egress. The weight-8 queue's
    byte share must be within 2% of 8/9 (relative) and the weight-1 queue's no more than
    1/9 + 0.02."""
    wall = time.monotonic()
    env = make_env(dut, seed=2001)
    await env.start()
    # No lossless PG here, so the headroom pool goes to the shared pool and nine cells of
    # 9,216 bytes fit under every threshold
    await env.write(HEADROOM_POOL, 0)
    groups = [pg(0, TM10_LOW), pg(1, TM10_HIGH)]
    await configure_drr(env, TM10_WEIGHTS, groups)
    tracker = Tracker(env)
    watch = PortWatch(env, tracker, TM10_WEIGHTS, TM10_LENGTH)
    sources = [
        FlowSource(env, tracker, 0, [(0, TM10_LOW, 1)], TM10_LENGTH, queue_limit=3, depth=1),
        FlowSource(env, tracker, 1, [(0, TM10_HIGH, 1)], TM10_LENGTH, queue_limit=6, depth=1),
    ]

    release = {"edge": None}
    pulses = {"count": 0, "run": True}

    def pause_on_end(prio: int, last: int) -> None:
        if prio == TM10_LOW and pulses["run"]:
            env.pause_in(0, 1 << TM10_LOW)
            release["edge"] = last + TM10_PAUSE
            pulses["count"] += 1

    def pause_off(edge: int, flags: int) -> None:
        if release["edge"] is not None and edge >= release["edge"]:
            env.pause_in(0, 0)
            release["edge"] = None

    watch.on_cell_out.append(pause_on_end)
    env.cycle_hooks.append(pause_off)
    await watch.wait_cells(TM10_WARM + TM10_CELLS, 400)
    pulses["run"] = False
    for source in sources:
        source.run = False
    sent, (first, last), short = watch.window(TM10_WARM, TM10_CELLS)

    shares = byte_shares(sent, TM10_WEIGHTS)
    targets = weight_shares(env, TM10_WEIGHTS)
    high_error = shares[TM10_HIGH] / targets[TM10_HIGH] - 1
    passed = (abs(high_error) <= TOLERANCE
              and shares[TM10_LOW] <= targets[TM10_LOW] + TOLERANCE)
    figure(dut._log, "TM10, weights 1 and 8, 9,216-byte cells, weight-1 queue paused 20 "
           "cycles after each of its cells",
           f"{share_text(shares, targets)}, weight-8 share {high_error:+.2%} off, over "
           f"{TM10_CELLS} cells and {last - first} cycles, {pulses['count']} pulses, "
           f"cell ends not surely backlogged {short}, {elapsed(wall)}",
           "weight 8 within 2% of 8/9, weight 1 at most 1/9 + 0.02", passed)
    problems = await close(env, tracker, groups)
    problems += [f"q{prio} not surely backlogged at {count} cell ends"
                 for prio, count in short.items() if count]
    assert not problems, "\n".join(problems[:20])
    assert abs(high_error) <= TOLERANCE, \
        f"weight-8 share {shares[TM10_HIGH]:.4f} against {targets[TM10_HIGH]:.4f}"
    assert shares[TM10_LOW] <= targets[TM10_LOW] + TOLERANCE, \
        f"weight-1 share {shares[TM10_LOW]:.4f} against {targets[TM10_LOW]:.4f}"


# Random pause_in pulses on one DRR queue

DUTIES = (0.1, 0.3, 0.6)
PULSE_CYCLES = (2, 32)


class PausePulses:
    """Random pulses on one pause_in bit of egress 0 with a given duty cycle. Each pulse
    lasts 2 to 32 cycles and the gaps are drawn so that the bit is high for about duty of
    the cycles."""

    def __init__(self, env, prio: int, duty: float):
        self.env = env
        self.prio = prio
        self.rng = random.Random(env.rng.getrandbits(32))
        self.gap_mean = sum(PULSE_CYCLES) / 2 * (1 - duty) / duty
        self.high = False
        self.change = self._gap(0)
        self.rises: list[int] = []
        self.falls: list[int] = []
        self.run = True
        env.cycle_hooks.append(self.hook)

    def _gap(self, edge: int) -> int:
        return edge + 1 + int(self.rng.expovariate(1 / self.gap_mean))

    def hook(self, edge: int, flags: int) -> None:
        if self.high and (edge >= self.change or not self.run):
            self.high = False
            self.falls.append(edge)
            self.change = self._gap(edge)
        elif not self.high and self.run and edge >= self.change:
            self.high = True
            self.rises.append(edge)
            self.change = edge + self.rng.randint(*PULSE_CYCLES)
        bits = self.env.pause_in_value[0] & ~(1 << self.prio) | int(self.high) << self.prio
        if bits != self.env.pause_in_value[0]:
            self.env.pause_in(0, bits)

    def duty(self, first: int, last: int) -> float:
        """Fraction of the cycles first to last with the bit high."""
        high = 0
        falls = self.falls + [last] * (len(self.rises) - len(self.falls))
        for rise, fall in zip(self.rises, falls):
            high += max(0, min(fall, last) - max(rise, first))
        return high / max(1, last - first)


async def pause_case(dut, seed: int, weights: dict, paused: int, duty: float, kind) -> list[str]:
    wall = time.monotonic()
    env = make_env(dut, seed=seed)
    await env.start()
    prios = sorted(weights)
    groups = [pg(port, prio) for port in range(2) for prio in prios]
    await configure_drr(env, weights, groups)
    tracker = Tracker(env)
    watch = PortWatch(env, tracker, prios, shortest_of(kind))
    limit = 32 if kind == 64 else 16
    flows = [(0, prio, 1) for prio in prios]
    sources = [FlowSource(env, tracker, port, flows, lengths_of(kind), queue_limit=limit)
               for port in range(2)]
    pulses = PausePulses(env, paused, duty)

    await watch.wait_cells(WARM_CELLS + SHARE_CELLS, 40)
    pulses.run = False
    for source in sources:
        source.run = False
    sent, (first, last), short = watch.window(WARM_CELLS, SHARE_CELLS)
    seen_duty = pulses.duty(first, last)

    shares = byte_shares(sent, prios)
    targets = weight_shares(env, weights)
    low = [prio for prio in prios if prio != paused
           and shares[prio] < targets[prio] - TOLERANCE]
    over = shares[paused] > targets[paused] + TOLERANCE
    passed = not low and not over
    name = ":".join(str(weights[prio]) for prio in prios)
    figure(dut._log, f"DRR {name} with q{paused} paused {duty:.0%} of the time, "
           f"{cells_text(kind)} cells",
           f"{share_text(shares, targets)} over {SHARE_CELLS} cells and {last - first} cycles, "
           f"pause high {seen_duty:.1%} in {len(pulses.rises)} pulses, cell ends not surely "
           f"backlogged {short}, {elapsed(wall)}",
           "others at least share - 0.02, paused at most share + 0.02", passed)
    problems = await close(env, tracker, groups)
    problems += [f"q{prio} not surely backlogged at {count} cell ends"
                 for prio, count in short.items() if count]
    if low:
        problems.append(f"duty {duty:.0%}: queues {low} under their share - 0.02: "
                        f"{share_text(shares, targets)}")
    if over:
        problems.append(f"duty {duty:.0%}: paused q{paused} over its share + 0.02: "
                        f"{share_text(shares, targets)}")
    return problems


async def pause_cases(dut, seed: int, weights: dict, paused: int, kind) -> None:
    """Every backlogged DRR queue that is not paused gets at least its weight share less
    0.02 of the bytes, and the paused one no more than its weight share plus 0.02. A share
    is a queue's bytes over the bytes sent by all the port's DRR queues in the 10,000 cells
    of the window, and a weight share is the queue's weight over the sum of the weights of
    all those queues, the paused one included."""
    problems = []
    for index, duty in enumerate(DUTIES):
        problems += await pause_case(dut, seed + index, weights, paused, duty, kind)
    assert not problems, "\n".join(problems[:20])


RANDOM_CELLS = (64, 512)


@cocotb.test()
async def test_pause_pulses_short_1_2_4_8(dut):
    await pause_cases(dut, 2101, {0: 1, 2: 2, 4: 4, 6: 8}, 0, 64)


@cocotb.test()
async def test_pause_pulses_short_2_3_5(dut):
    await pause_cases(dut, 2111, {1: 2, 3: 3, 5: 5}, 5, 64)


@cocotb.test()
async def test_pause_pulses_short_1_1_1_1(dut):
    await pause_cases(dut, 2121, {3: 1, 4: 1, 5: 1, 7: 1}, 4, 64)


@cocotb.test()
async def test_pause_pulses_random_1_2_4_8(dut):
    await pause_cases(dut, 2131, {0: 1, 2: 2, 4: 4, 6: 8}, 0, RANDOM_CELLS)


@cocotb.test()
async def test_pause_pulses_random_2_3_5(dut):
    await pause_cases(dut, 2141, {1: 2, 3: 3, 5: 5}, 5, RANDOM_CELLS)


@cocotb.test()
async def test_pause_pulses_random_1_1_1_1(dut):
    await pause_cases(dut, 2151, {3: 1, 4: 1, 5: 1, 7: 1}, 4, RANDOM_CELLS)


# A queue whose cells arrive just in time

JIT_PRIO = 1
BACKLOG_PRIO = 6
JIT_GAP = (0, 8)
JIT_LEAST = 10


class JustInTime:
    """Ingress 0 sends the next cell of one queue when the first beat of its previous cell
    leaves egress 0, after a gap of 0 to 8 cycles. With tready high the new cell's last beat
    is then accepted just after the previous cell has left, so the queue holds no whole
    cell between its cells."""

    def __init__(self, env, tracker, length):
        self.env = env
        self.tracker = tracker
        self.length = length
        self.rng = random.Random(env.rng.getrandbits(32))
        self.seen = 0
        self.run = True
        self.cells = 0
        self._send(0)
        env.cycle_hooks.append(self.hook)

    def _send(self, not_before: int) -> None:
        ingress = self.env.ingress[0]
        ingress.send(self.tracker.new_cell(0, 0, JIT_PRIO, self.length(self.rng), self.rng,
                                           not_before=not_before))
        self.cells += 1

    def hook(self, edge: int, flags: int) -> None:
        beats = self.env.egress[0].first_beats
        while self.seen < len(beats):
            _, prio = beats[self.seen]
            self.seen += 1
            if prio == JIT_PRIO and self.run:
                self._send(edge + 1 + self.rng.randint(*JIT_GAP))


async def just_in_time_case(dut, seed: int, jit_weight: int, backlog_weight: int, jit_kind,
                            backlog_kind) -> None:
    """The just-in-time queue takes no more than its weight share plus 0.02 of the bytes
    that the two DRR queues sent over 10,000 cells of egress 0. Its weight share is its
    weight over the sum of both weights."""
    wall = time.monotonic()
    env = make_env(dut, seed=seed)
    await env.start()
    weights = {JIT_PRIO: jit_weight, BACKLOG_PRIO: backlog_weight}
    groups = [pg(0, JIT_PRIO), pg(1, BACKLOG_PRIO)]
    await configure_drr(env, weights, groups)
    tracker = Tracker(env)
    watch = PortWatch(env, tracker, [BACKLOG_PRIO], shortest_of(backlog_kind))
    source = FlowSource(env, tracker, 1, [(0, BACKLOG_PRIO, 1)], lengths_of(backlog_kind),
                        queue_limit=32)
    jit = JustInTime(env, tracker, lengths_of(jit_kind))

    await watch.wait_cells(WARM_CELLS + SHARE_CELLS, 40)
    jit.run = False
    source.run = False
    sent, (first, last), short = watch.window(WARM_CELLS, SHARE_CELLS)
    shares = byte_shares(sent, sorted(weights))
    targets = weight_shares(env, weights)
    jit_cells = sum(1 for prio, _, _ in watch.cells[WARM_CELLS:WARM_CELLS + SHARE_CELLS]
                    if prio == JIT_PRIO)
    passed = shares[JIT_PRIO] <= targets[JIT_PRIO] + TOLERANCE and jit_cells >= JIT_LEAST
    figure(dut._log, f"DRR {jit_weight}:{backlog_weight}, just-in-time q{JIT_PRIO} "
           f"({cells_text(jit_kind)}) against backlogged q{BACKLOG_PRIO} "
           f"({cells_text(backlog_kind)})",
           f"{share_text(shares, targets)} over {SHARE_CELLS} cells ({jit_cells} just in time) "
           f"and {last - first} cycles, cell ends with q{BACKLOG_PRIO} not surely backlogged "
           f"{short[BACKLOG_PRIO]}, {elapsed(wall)}",
           "just-in-time queue at most its share + 0.02", passed)
    problems = await close(env, tracker, groups)
    if short[BACKLOG_PRIO]:
        problems.append(f"q{BACKLOG_PRIO} not surely backlogged at {short[BACKLOG_PRIO]} "
                        "cell ends")
    assert not problems, "\n".join(problems[:20])
    assert jit_cells >= JIT_LEAST, f"only {jit_cells} just-in-time cells in the window"
    assert passed, f"just-in-time share {shares[JIT_PRIO]:.4f} against {targets[JIT_PRIO]:.4f}"


@cocotb.test()
async def test_just_in_time_short(dut):
    await just_in_time_case(dut, 2201, 1, 8, 1024, 64)


@cocotb.test()
async def test_just_in_time_random(dut):
    await just_in_time_case(dut, 2202, 1, 3, (512, 2048), RANDOM_CELLS)
