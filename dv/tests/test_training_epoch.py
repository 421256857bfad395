"""Training epoch and echo of the training sets, read on the TX lanes of both adapters."""

from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import kor_regs as regs
from kor_env import PARTNER, Bench
from kor_flit import (TS_COUNTDOWN, TS_READY, TS_TRAIN, PartnerReady, TrainingSet,
                      next_epoch)
from kor_lanes import is_training_word
from test_replay import PinApb

WORD_MASK = (1 << 40) - 1

# From a partner set reaching our RX pins to the last of our sets that may still carry the
# echo from before it: deskew of up to 8 words, the RX pipeline and our next set boundary.
ECHO_LATENCY = 40

TRAINING_TIMEOUT = 8192


@dataclass
class Training:
    """One training of one side as its TX lanes show it, from its first TRAIN set."""
    start: int
    epoch: int
    sets: list = field(default_factory=list)

    def countdowns(self) -> list[list[tuple[int, TrainingSet]]]:
        """Runs of back-to-back COUNTDOWN sets."""
        runs = []
        previous = None
        for cycle, ts in self.sets:
            if ts.state == TS_COUNTDOWN:
                if previous is not None and previous[1].state == TS_COUNTDOWN \
                        and cycle == previous[0] + 4:
                    runs[-1].append((cycle, ts))
                else:
                    runs.append([(cycle, ts)])
            previous = (cycle, ts)
        return runs

    def returns_to_ready(self) -> list[int]:
        """Cycles of READY sets that follow a countdown set or a flit in this training."""
        found = []
        previous = None
        for cycle, ts in self.sets:
            if ts.state == TS_READY and previous is not None and (
                    previous[1].state == TS_COUNTDOWN or cycle != previous[0] + 4):
                found.append(cycle)
            previous = (cycle, ts)
        return found


STATE_LETTERS = {TS_TRAIN: "T", TS_READY: "R", TS_COUNTDOWN: "C"}


def describe(training: Training) -> str:
    """The training's sets in runs, such as T8/1 R6/1 C4/1 - R5/2, with each run's echo and
    a dash where flits or zero words come between sets."""
    runs = []
    previous = None
    for cycle, ts in training.sets:
        if previous is not None and cycle != previous + 4:
            runs.append(["-", 0, None])
        letter = STATE_LETTERS.get(ts.state, "?")
        if runs and runs[-1][0] == letter and runs[-1][2] == ts.echo:
            runs[-1][1] += 1
        else:
            runs.append([letter, 1, ts.echo])
        previous = cycle
    text = " ".join("-" if letter == "-" else f"{letter}{count}/{echo}"
                    for letter, count, echo in runs)
    return f"epoch {training.epoch} from {training.start}: {text}"


def within(cycle: int, spans: list[tuple[int, int | None]]) -> bool:
    return any(start <= cycle and (end is None or cycle <= end) for start, end in spans)


class SetMonitor:
    """Good training sets on TX lane 0 of one side, with the cycle of their word 0. Every
    other lane must carry a set in the same cycles, with the same state and word 2."""

    def __init__(self, bench: Bench, name: str):
        self.dut = bench.dut
        self.name = name
        self.num_lanes = bench.num_lanes
        self.signal = getattr(bench.dut, f"{name}_phy_tx_data")
        self.sets: list[tuple[int, TrainingSet]] = []
        self.resets: list[int] = []
        self.idle: list[tuple[int, int]] = []
        self.dead: list[tuple[int, int]] = []
        self.problems: list[str] = []
        self.window: list[int] = []
        cocotb.start_soon(self._run())

    def lane_words(self, value: int, lane: int) -> int:
        return (value >> (40 * lane)) & WORD_MASK

    async def _run(self) -> None:
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            self.window.append(self.signal.value.to_unsigned())
            if len(self.window) < 4:
                continue
            del self.window[:-4]
            first = self.window[0]
            if not is_training_word(first & WORD_MASK):
                continue
            words = [value & WORD_MASK for value in self.window]
            ts, good = TrainingSet.decode(words)
            if not good:
                continue
            cycle = int(self.dut.cycle.value) - 3
            self.sets.append((cycle, ts))
            for lane in range(1, self.num_lanes):
                other = [self.lane_words(value, lane) for value in self.window]
                lane_ts, lane_good = TrainingSet.decode(other)
                if not lane_good or lane_ts.state != ts.state or other[2] != words[2]:
                    self.problems.append(f"{self.name.upper()} cycle {cycle}: lane {lane} "
                                         f"carries {lane_ts} (good {lane_good}) beside {ts}")

    def trainings(self) -> list[Training]:
        """Split the sets into trainings. A TRAIN set starts one unless it follows another
        TRAIN set back to back with the same epoch and no reset between."""
        result = []
        previous = None
        for cycle, ts in self.sets:
            reset_between = previous is not None and any(
                previous[0] < mark <= cycle for mark in self.resets)
            continues = (previous is not None and not reset_between
                         and previous[1].state == TS_TRAIN and cycle == previous[0] + 4
                         and previous[1].epoch == ts.epoch)
            if ts.state == TS_TRAIN and not continues:
                result.append(Training(cycle, ts.epoch))
            if result:
                result[-1].sets.append((cycle, ts))
            previous = (cycle, ts)
        return result


class EpochBench:
    def __init__(self, dut, seed: int):
        self.bench = Bench(dut, seed=seed)
        self.dut = dut
        self.delay = self.bench.default_delay
        self.monitors = {name: SetMonitor(self.bench, name) for name in ("a", "b")}

    async def reset(self, names=("a", "b")) -> None:
        await self.bench.reset(names)
        for name in names:
            self.monitors[name].resets.append(int(self.dut.cycle.value))

    async def enable(self, name: str, on: bool) -> None:
        """Clear or set CTRL bit 0. The RX reads no set while the side is disabled."""
        await self.bench.write(name, regs.CTRL, int(on))
        now = int(self.dut.cycle.value)
        idle = self.monitors[name].idle
        if on:
            idle[-1] = (idle[-1][0], now)
        else:
            idle.append((now, None))

    def kill(self, name: str, on: bool) -> None:
        """Zero every wire from one side, or give them back. Its sets sent meanwhile never
        reach the partner."""
        direction = name + PARTNER[name]
        self.bench.channel(direction, dead=(1 << self.bench.num_lanes) - 1 if on else 0)
        now = int(self.dut.cycle.value)
        dead = self.monitors[name].dead
        if on:
            dead.append((now, None))
        else:
            dead[-1] = (dead[-1][0], now)

    async def link_up(self, timeout: int = 30000) -> None:
        await self.bench.wait_link_up(timeout=timeout)
        await ClockCycles(self.dut.clk, 64)

    async def retrain(self, name: str) -> None:
        """Command a retrain, and wait for the side to leave flit mode and the link to come
        back."""
        await self.bench.write(name, regs.CTRL, 0x3)
        start = int(self.dut.cycle.value)
        while (await self.bench.read(name, regs.STATUS)) & 7 == regs.STATE_FLIT:
            assert int(self.dut.cycle.value) - start < 100, f"{name.upper()} did not retrain"
        await self.link_up()

    async def wait_sets(self, name: str, test, since: int, timeout: int, what: str):
        """Wait for a set of one side from cycle since on that passes test."""
        monitor = self.monitors[name]
        index = 0
        while True:
            while index < len(monitor.sets):
                cycle, ts = monitor.sets[index]
                if cycle >= since and test(ts):
                    return cycle, ts
                index += 1
            assert int(self.dut.cycle.value) - since < timeout, \
                f"{name.upper()}: no {what} within {timeout} cycles"
            await RisingEdge(self.dut.clk)

    def check(self, expected: dict[str, list[int]]) -> dict[str, list[Training]]:
        """Check every set logged against the epoch and echo rules, and the epoch of each
        side's trainings in order against the expected list."""
        problems = []
        trainings = {}
        for name, monitor in self.monitors.items():
            problems += monitor.problems
            trainings[name] = monitor.trainings()
            epochs = [training.epoch for training in trainings[name]]
            if epochs != expected[name]:
                problems.append(f"{name.upper()}: trainings with epochs {epochs}, "
                                f"expected {expected[name]}")
        for name in ("a", "b"):
            problems += self._check_side(name, trainings[name])
        if problems:
            for name in ("a", "b"):
                problems += [f"{name.upper()} {describe(training)}"
                             for training in trainings[name]]
        assert not problems, f"{len(problems)} problems:\n" + "\n".join(problems[:40])
        return trainings

    def _arrivals(self, name: str, after: int) -> list[tuple[int, TrainingSet]]:
        """The partner's sets as they reach our RX pins, from our last reset at or before
        the given cycle on, leaving out those that come while we are disabled and those sent
        on dead wires."""
        monitor = self.monitors[name]
        resets = [mark for mark in monitor.resets if mark <= after]
        since = resets[-1] if resets else 0
        partner = self.monitors[PARTNER[name]]
        arrivals = []
        for cycle, ts in partner.sets:
            when = cycle + self.delay
            if when >= since and not within(when, monitor.idle) \
                    and not within(cycle, partner.dead):
                arrivals.append((when, ts))
        return arrivals

    def _check_side(self, name: str, trainings: list[Training]) -> list[str]:
        side = name.upper()
        problems = []
        monitor = self.monitors[name]

        # Epoch 0 after reset and one more at every later entry
        for index, training in enumerate(trainings):
            after_reset = index == 0 or any(trainings[index - 1].start < mark <= training.start
                                            for mark in monitor.resets)
            want = 0 if after_reset else next_epoch(trainings[index - 1].epoch)
            if training.epoch != want:
                problems.append(f"{side} training at {training.start}: epoch {training.epoch}, "
                                f"{want} expected")
            for cycle, ts in training.sets:
                if ts.epoch != training.epoch:
                    problems.append(f"{side} cycle {cycle}: set {ts} in the training of epoch "
                                    f"{training.epoch}")

        # TRAIN and READY sets echo the partner's last epoch read
        unchecked = 0
        for training in trainings:
            for cycle, ts in training.sets:
                if ts.state == TS_COUNTDOWN:
                    continue
                arrivals = [(when, other) for when, other in self._arrivals(name, cycle)
                            if when <= cycle]
                if not arrivals:
                    unchecked += 1
                    continue
                older = [other.epoch for when, other in arrivals if when < cycle - ECHO_LATENCY]
                if not older:
                    unchecked += 1
                    continue
                allowed = {other.epoch for when, other in arrivals
                           if when >= cycle - ECHO_LATENCY} | set(older[-1:])
                if ts.echo not in allowed:
                    problems.append(f"{side} cycle {cycle}: {ts} echoes {ts.echo}, partner "
                                    f"epochs read by then {sorted(allowed)}")

        # Each countdown echoes one partner epoch, the one that made the partner ready
        for training in trainings:
            for run in training.countdowns():
                values = [ts.countdown for _, ts in run]
                if values != list(range(7, 7 - len(run), -1)):
                    problems.append(f"{side} countdown at {run[0][0]}: values {values}")
                echoes = {ts.echo for _, ts in run}
                if len(echoes) != 1:
                    problems.append(f"{side} countdown at {run[0][0]}: echoes {echoes}")
                    continue
                echo = echoes.pop()
                if echo not in self._ready_epochs(name, training, run[0][0]):
                    problems.append(f"{side} countdown at {run[0][0]} echoes {echo}, which no "
                                    "run of 4 partner sets that echo our epoch carries")
        if unchecked:
            self.dut._log.info("%s: echo not checked in %d sets sent before any partner set "
                            "could be read", side, unchecked)
        return problems

    def _ready_epochs(self, name: str, training: Training, start: int) -> set[int]:
        """Partner epochs that the model's ready count holds at some arrival in the
        ECHO_LATENCY cycles before our countdown starts."""
        count = PartnerReady(training.epoch)
        held = set()
        for when, other in self._arrivals(name, start):
            if when < training.start:
                continue
            if when > start:
                break
            count.take(other)
            if when >= start - ECHO_LATENCY and count.ready:
                held.add(count.partner_epoch)
        if count.ready:
            held.add(count.partner_epoch)
        return held

    async def retrains(self) -> list[int]:
        return [await self.bench.read(name, regs.RETRAINS) for name in ("a", "b")]


async def command_at_pins(bench: Bench, name: str, value: int) -> int:
    """Write CTRL on the APB pins with the access phase in the next cycle but one, and return
    that cycle."""
    dut = bench.dut
    bus = PinApb(bench, name)
    await FallingEdge(dut.clk)
    bus.drive(psel=1, penable=0, paddr=regs.CTRL, pwrite=1, pwdata=value)
    await FallingEdge(dut.clk)
    bus.drive(penable=1)
    access = int(dut.cycle.value)
    await FallingEdge(dut.clk)
    bus.drive(psel=0, penable=0)
    return access


@cocotb.test()
async def test_epoch_at_every_entry_to_training(dut):
    """Epoch 0 after reset, and one more at a retrain command, at the partner's following
    of it, at a reset of one side and at a re-enable, which wraps from 3 to 0."""
    env = EpochBench(dut, seed=1201)
    bench = env.bench
    await env.reset()
    await env.link_up()

    # A retrain command to each side in turn
    for name in ("a", "b"):
        await env.retrain(name)
    counts = await env.retrains()
    assert counts == [2, 2], f"RETRAINS {counts} after a command to each side"

    # Reset of A alone, which B follows
    await env.reset(("a",))
    await env.link_up()

    # B disabled long enough for A to retrain on rejected flits, then enabled again
    await env.enable("b", False)
    await ClockCycles(dut.clk, 300)
    await env.enable("b", True)
    await env.link_up()

    counts = await env.retrains()
    trainings = env.check({"a": [0, 1, 2, 0, 1], "b": [0, 1, 2, 3, 0]})
    dut._log.info("trainings (start, epoch): A %s, B %s; RETRAINS %s",
                  [(t.start, t.epoch) for t in trainings["a"]],
                  [(t.start, t.epoch) for t in trainings["b"]], counts)

    # A counts one retrain since its reset, B its two follows and its own command
    assert counts == [1, 3], f"RETRAINS {counts}"


@cocotb.test()
async def test_return_to_ready_keeps_epoch(dut):
    """A second command to A while both sides count down. B's countdown answered A's
    previous epoch, so B goes back to READY sets in the same training and epoch, and counts
    down again with the echo of A's new epoch."""
    env = EpochBench(dut, seed=1202)
    bench = env.bench
    await env.reset()
    await env.link_up()
    for name in ("a", "b"):
        await bench.write(name, regs.RETRAINS, 0)

    first = int(dut.cycle.value)
    await bench.write("a", regs.CTRL, 0x3)

    # The second command cuts A's countdown before its last sets, so that B's RX never
    # reaches flit mode on it
    await env.wait_sets("a", lambda ts: ts.state == TS_COUNTDOWN and ts.countdown == 4, first,
                        2000, "countdown set with value 4")
    access = await command_at_pins(bench, "a", 0x3)
    await env.link_up()

    counts = await env.retrains()
    trainings = env.check({"a": [0, 1, 2], "b": [0, 1]})
    b_training = trainings["b"][-1]
    runs = b_training.countdowns()
    returns = b_training.returns_to_ready()
    dut._log.info("second command to A at %d; B countdowns (start, echo, values) %s; B back "
                  "to READY at %s; RETRAINS %s", access,
                  [(run[0][0], run[0][1].echo, [ts.countdown for _, ts in run]) for run in runs],
                  returns, counts)
    cut = trainings["a"][1].countdowns()[-1]
    assert cut[-1][1].countdown > 0, "A's countdown was not cut by the second command"
    assert runs and runs[0][0][0] <= trainings["a"][2].start + env.delay, \
        "B did not count down before A's restart reached it"
    assert len(runs) == 2 and runs[0][0][1].echo == 1 and runs[1][0][1].echo == 2, \
        "B must count down once for epoch 1 of A and once for epoch 2"
    assert runs[1][-1][1].countdown == 0, "B's second countdown did not finish"
    assert len(returns) == 1 and runs[0][-1][0] < returns[0] < runs[1][0][0], \
        f"B back to READY at {returns}"
    assert counts == [2, 1], f"RETRAINS {counts}, the return to READY must not count"


@cocotb.test()
async def test_training_timeout_moves_epoch(dut):
    """With every A to B wire dead, neither side reaches flit mode after a command to B, and
    8192 cycles after each entry to training both start again with the next epoch."""
    env = EpochBench(dut, seed=1203)
    bench = env.bench
    await env.reset()
    await env.link_up()
    for name in ("a", "b"):
        await bench.write(name, regs.RETRAINS, 0)

    env.kill("a", True)
    await bench.write("b", regs.CTRL, 0x3)
    await ClockCycles(dut.clk, TRAINING_TIMEOUT + 400)
    env.kill("a", False)
    await env.link_up()

    counts = await env.retrains()
    trainings = env.check({"a": [0, 1, 2], "b": [0, 1, 2]})
    waits = {name: trainings[name][2].start - trainings[name][1].start for name in ("a", "b")}
    dut._log.info("training restarts after %s cycles; RETRAINS %s", waits, counts)
    for name, wait in waits.items():
        assert TRAINING_TIMEOUT - 8 <= wait <= TRAINING_TIMEOUT + 16, \
            f"{name.upper()} started training again {wait} cycles after entering it"
    assert counts == [2, 2], f"RETRAINS {counts}"
