"""Package link training, lane faults and retrains under traffic."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, First, RisingEdge, Timer

from plink_env import (COLD_RESTARTS, CTRL, CTRL_ENABLE, CTRL_RETRAIN, DIRECTION, ERROR_COUNTERS,
                       FEC_REJECTS, INT_ENABLE, INT_STATUS, PARTNER, RETRAIN_LIMIT, RETRAINS,
                       SET_CYCLES, SIDES, STATUS, STATUS_LINK_UP, STATUS_RX_REVERSED,
                       STATUS_RX_TRAINED, TS_COUNTDOWN, TS_TRAINING, PlinkEnv, Rule, TxSets,
                       resolved)
from test_plink_link import bring_up, start

INT_LINK_UP = 1 << 0
INT_LINK_DOWN = 1 << 1
INT_TRAIN_FAILED = 1 << 2
INT_RETRAIN = 1 << 3
STATE_DOWN = 7
BACKPRESSURE = 0.3

# Seen in the specification's own runs at a 16-cycle channel with skews of 0 to 8 words
BRING_UP_CYCLES = (127, 151)
# irq follows a link event two cycles later (registered event, then INT_STATUS)
IRQ_LATENCY = 2
# We count from the falling edge that releases rst_n and infer link_ready from irq, so our
# count can differ from the specification's by the edge and the event register
BRING_UP_TOLERANCE = 2
# A failed training waits 2,048 cycles, then searches for at most 256
RETRY_WAIT = 2048
SEARCH_CYCLES = 256
RETRY_SLACK = 96

# TX word on phy_tx_data to the partner's beat output, less the channel and skew
RECEIVE_LATENCY = 2
# Cycles the link must stay up, with no training set on any lane, after a recovery
HOLD_CYCLES = 400

# Skew in words per TX lane and reversal, for A to B and then B to A
SKEW_PATTERNS = [
    ([0, 0, 0, 0], False, [8, 0, 0, 0], True),
    ([0, 8, 3, 5], True, [5, 3, 8, 0], False),
    ([8, 8, 8, 0], False, [0, 1, 2, 8], True),
    ([2, 4, 6, 8], True, [8, 6, 4, 2], False),
    ([8, 0, 8, 0], False, [0, 8, 0, 8], False),
    ([7, 8, 1, 0], True, [1, 1, 1, 1], True),
]


def figure(env: PlinkEnv, name: str, value: str, target: str) -> None:
    env.log.info("FIGURE %s: %s (target %s)", name, value, target)


async def irq_cycle(env: PlinkEnv, name: str, timeout: int) -> int | None:
    """Cycle at which irq of one side is first seen high, or None after timeout cycles."""
    signal = getattr(env.dut, f"{name}_irq")
    if not resolved(signal):
        await First(RisingEdge(signal), Timer(2.5 * timeout, "ns"))
    await FallingEdge(env.dut.clk)
    return env.cycle() if resolved(signal) else None


async def saturate_all(env: PlinkEnv) -> list:
    env.backpressure(BACKPRESSURE)
    return [env.saturate(name, cls, depth=2) for name in SIDES for cls in env.classes()]


async def finish(env: PlinkEnv, flags: list) -> None:
    for flag in flags:
        flag["run"] = False
    env.no_backpressure()
    await env.drain(timeout=60000)
    env.report()
    env.check()


async def no_protocol_errors(env: PlinkEnv) -> None:
    for name in SIDES:
        for counter, address in list(ERROR_COUNTERS.items()) + [("COLD_RESTARTS",
                                                                   COLD_RESTARTS)]:
            value = await env.read(name, address)
            assert value == 0, f"{name.upper()} {counter} = {value}"


async def wait_mode_entry(env: PlinkEnv, direction: str, entries: int, timeout: int) -> None:
    channel = env.channels[direction]
    start_cycle = env.cycle()
    while channel.count("mode_entries") <= entries:
        assert env.cycle() - start_cycle < timeout, \
            f"channel {direction} did not enter flit mode again within {timeout} cycles"
        await ClockCycles(env.dut.clk, 16)


@cocotb.test()
async def test_training_skew_and_order(dut):
    """Skew up to DESKEW_MAX on every lane, straight and reversed, each direction on its own."""
    env = PlinkEnv(dut)
    times = []
    for number, (skew_ab, reversed_ab, skew_ba, reversed_ba) in enumerate(SKEW_PATTERNS):
        env.channels["ab"].set_skew(skew_ab)
        env.channels["ab"].set_reversed(reversed_ab)
        env.channels["ba"].set_skew(skew_ba)
        env.channels["ba"].set_reversed(reversed_ba)
        await env.reset()
        for name in SIDES:
            await env.write(name, INT_ENABLE, INT_LINK_UP)

        # Link up time from the irq of the link-up event
        watchers = {name: cocotb.start_soon(irq_cycle(env, name, 5000)) for name in SIDES}
        for name in SIDES:
            seen = await watchers[name]
            assert seen is not None, f"pattern {number}: {name.upper()} never came up"
            cycles = seen - IRQ_LATENCY - env.sides[name].released
            times.append(cycles)
            env.log.info("pattern %d: %s link up %d cycles after reset (A to B skew %s%s, "
                         "B to A skew %s%s)", number, name.upper(), cycles, skew_ab,
                         " reversed" if reversed_ab else "", skew_ba,
                         " reversed" if reversed_ba else "")
        for name in SIDES:
            status = await env.read(name, STATUS)
            expect_reversed = reversed_ba if name == "a" else reversed_ab
            assert status & STATUS_LINK_UP and status & STATUS_RX_TRAINED, \
                f"pattern {number}: {name.upper()} STATUS {status:#x}"
            assert bool(status & STATUS_RX_REVERSED) == expect_reversed, \
                f"pattern {number}: {name.upper()} STATUS {status:#x}, reversed should be " \
                f"{int(expect_reversed)}"
            assert status >> 8 & 0xF == 0, f"pattern {number}: {name.upper()} lane fail bits"
            await env.write(name, INT_ENABLE, 0)
            await env.write(name, INT_STATUS, 0x3FF)

        # A few cells of every class each way through the skewed lanes
        env.backpressure(BACKPRESSURE)
        for name in SIDES:
            for cls in env.classes():
                env.send_random(name, cls, 4)
        await env.drain(timeout=20000)
        env.no_backpressure()
        await no_protocol_errors(env)

    low, high = BRING_UP_CYCLES
    figure(env, "bring-up, 16-cycle channel, skew 0 to 8 words",
           f"{min(times)} to {max(times)} cycles over {len(SKEW_PATTERNS)} patterns",
           f"{low} to {high}, within {BRING_UP_TOLERANCE} cycles of counting")
    env.report()
    env.check()
    assert max(times) <= high + BRING_UP_TOLERANCE, f"bring-up took up to {max(times)} cycles"


@cocotb.test()
async def test_dead_lane(dut):
    """A dead lane holds the link down with the failure reported, training retries, and the
    link comes back up with the lane."""
    env = await start(dut, delay=24)
    await bring_up(env)
    await env.write("b", INT_ENABLE, INT_TRAIN_FAILED)
    flags = await saturate_all(env)
    ab = env.channels["ab"]
    await ClockCycles(dut.clk, 300)

    # TX lane 2 of A lands on RX lane 2 of B
    ab.set_dead(1 << 2)
    failures = []
    while len(failures) < 2:
        seen = await irq_cycle(env, "b", 8000)
        assert seen is not None, f"B reported {len(failures)} training failures, expected 2"
        assert resolved(dut.b_irq), "irq low with the training-failed bit set and enabled"
        failures.append(seen)
        status = await env.read("b", STATUS)
        interrupts = await env.read("b", INT_STATUS)
        env.log.info("B training failed at cycle %d: STATUS %#x INT_STATUS %#x", seen, status,
                     interrupts)
        assert not status & STATUS_LINK_UP, f"B STATUS {status:#x} with a dead lane"
        assert status >> 8 & 0xF == 1 << 2, f"B LANE_FAIL {status >> 8 & 0xF:#x}, expected 0x4"
        assert status & 7 == STATE_DOWN, f"B state {status & 7} after a failed training"
        assert interrupts & INT_TRAIN_FAILED and interrupts & INT_LINK_DOWN, \
            f"B INT_STATUS {interrupts:#x}"
        await env.write("b", INT_STATUS, INT_TRAIN_FAILED)
        await ClockCycles(dut.clk, 2)
        assert not resolved(dut.b_irq), "irq still high after the status bit was cleared"

    interval = failures[1] - failures[0]
    low = RETRY_WAIT + SEARCH_CYCLES
    figure(env, "training retry interval with a dead lane", f"{interval} cycles",
           f"{low} to {low + RETRY_SLACK}")

    # The lane returns
    ab.set_dead(0)
    await env.wait_link_up(timeout=RETRY_WAIT + 4000)
    status = await env.read("b", STATUS)
    assert status >> 8 & 0xF == 0, f"B LANE_FAIL {status >> 8 & 0xF:#x} after a pass"
    await ClockCycles(dut.clk, 600)
    await no_protocol_errors(env)
    await finish(env, flags)
    assert low <= interval <= low + RETRY_SLACK, f"training retried after {interval} cycles"


@cocotb.test()
async def test_lock_loss_in_traffic(dut):
    """Lock lost on one lane in mid-traffic: one warm retrain each side, nothing lost."""
    env = await start(dut, delay=32)
    await bring_up(env)
    flags = await saturate_all(env)
    await ClockCycles(dut.clk, 400)
    before = {name: await env.read(name, RETRAINS) for name in SIDES}
    for name in SIDES:
        await env.write(name, INT_STATUS, 0x3FF)
    entries = env.channels["ab"].count("mode_entries")

    lost_at = env.cycle()
    env.channels["ab"].drop_lock(1 << 0, 40)
    await wait_mode_entry(env, "ab", entries, 6000)
    await env.wait_link_up(timeout=6000)
    env.log.info("link back up %d cycles after the lock loss", env.cycle() - lost_at)
    await ClockCycles(dut.clk, 1000)

    for name in SIDES:
        retrains = await env.read(name, RETRAINS) - before[name]
        interrupts = await env.read(name, INT_STATUS)
        assert retrains == 1, f"{name.upper()} counted {retrains} retrains for one lock loss"
        assert interrupts & INT_RETRAIN, f"{name.upper()} INT_STATUS {interrupts:#x}"
    await no_protocol_errors(env)
    await finish(env, flags)


async def lose_run(env: PlinkEnv, length: int) -> None:
    """Make `length` flits in a row on the A to B channel uncorrectable."""
    ab = env.channels["ab"]
    first = ab.count("flit_index") + 24
    for index in range(length):
        ab.arm(index, Rule(count=first + index, lose=True))
    start_cycle = env.cycle()
    while ab.hits(length - 1) == 0:
        assert env.cycle() - start_cycle < 2000, "the run of lost flits was never sent"
        await ClockCycles(env.dut.clk, 4)
    for index in range(length):
        assert ab.hits(index) == 1, f"rule {index} hit {ab.hits(index)} times"
        ab.disarm(index)


@cocotb.test()
async def test_retrain_limit(dut):
    """RETRAIN_LIMIT rejected flits in a row start a retrain, one fewer does not."""
    limit = 4
    env = await start(dut, delay=16)
    await bring_up(env)
    await env.write("b", RETRAIN_LIMIT, limit)
    assert await env.read("b", RETRAIN_LIMIT) == limit
    flags = await saturate_all(env)
    await ClockCycles(dut.clk, 300)
    delay = env.channels["ab"].delay()

    for length, retrains in ((limit - 1, 0), (limit, 1)):
        before = {name: await env.read(name, RETRAINS) for name in SIDES}
        rejects = await env.read("b", FEC_REJECTS)
        entries = {name: channel.count("mode_entries")
                   for name, channel in env.channels.items()}
        await lose_run(env, length)
        if retrains:
            await wait_mode_entry(env, "ab", entries["ab"], 4000)
            await env.wait_link_up(timeout=4000)
        await ClockCycles(dut.clk, 3 * delay + 300)

        seen = await env.read("b", RETRAINS) - before["b"]
        counted = await env.read("b", FEC_REJECTS) - rejects
        env.log.info("%d lost flits in a row: B counted %d FEC rejects and %d retrains", length,
                     counted, seen)
        assert counted == length, f"B rejected {counted} of {length} lost flits"
        assert seen == retrains, f"{length} rejected flits with RETRAIN_LIMIT {limit}: B " \
                                 f"counted {seen} retrains, expected {retrains}"
        if not retrains:
            for name, channel in env.channels.items():
                assert channel.count("mode_entries") == entries[name], \
                    f"channel {name} left flit mode after {length} rejected flits"
    await no_protocol_errors(env)
    await finish(env, flags)


@cocotb.test()
async def test_management_retrain(dut):
    """A retrain written to CTRL under traffic, first on A and then on B: nothing lost."""
    env = await start(dut, delay=24)
    await bring_up(env)
    flags = await saturate_all(env)
    await ClockCycles(dut.clk, 400)

    for name in SIDES:
        before = {side: await env.read(side, RETRAINS) for side in SIDES}
        entries = env.channels[DIRECTION[name]].count("mode_entries")
        await env.write(name, CTRL, CTRL_ENABLE | CTRL_RETRAIN)
        assert await env.read(name, CTRL) == CTRL_ENABLE, "CTRL does not read back 0x1"
        await wait_mode_entry(env, DIRECTION[name], entries, 4000)
        await env.wait_link_up(timeout=4000)
        await ClockCycles(dut.clk, 600)
        for side in SIDES:
            retrains = await env.read(side, RETRAINS) - before[side]
            assert retrains == 1, (f"retrain written on {name.upper()}: {side.upper()} counted "
                                   f"{retrains}, expected 1 ({PARTNER[name].upper()} follows "
                                   "the training sets it sees)")
    await no_protocol_errors(env)
    await finish(env, flags)


def retrain_bound(delay: int) -> int:
    """Cycles from a retrain command to the link up on both sides. One bring-up as the
    specification measured it, plus the partner's reaction to our training sets (channel,
    receive latency, and a set boundary on each side). We allow all of that twice, so that a
    side may restart once more while the two countdowns settle."""
    follow = delay + RECEIVE_LATENCY + 2 * SET_CYCLES
    return 2 * (BRING_UP_CYCLES[1] + follow)


def is_countdown(number: int):
    return lambda found: found.state == TS_COUNTDOWN and found.countdown == number


async def retrain(env: PlinkEnv, name: str) -> int:
    """Write the retrain command, and give the cycle in which the write completed."""
    await env.write(name, CTRL, CTRL_ENABLE | CTRL_RETRAIN)
    return env.cycle()


async def wait_both_up(env: PlinkEnv, lanes: dict, since: int, bound: int) -> int:
    """Poll STATUS on both sides until both show LINK_UP in one round, and give the cycle of
    that round. Fails once bound cycles have passed since the command."""
    while True:
        up = [bool(await env.read(name, STATUS) & STATUS_LINK_UP) for name in SIDES]
        if all(up):
            return env.cycle()
        if env.cycle() - since > bound:
            states = {name.upper(): hex(await env.read(name, STATUS)) for name in SIDES}
            started = {name.upper(): sum(1 for found in lanes[name].since(since)
                                         if found.countdown == 7 and found.state == TS_COUNTDOWN)
                       for name in SIDES}
            entries = {direction: env.channels[direction].count("mode_entries")
                       for direction in ("ab", "ba")}
            raise AssertionError(
                f"link not up on both sides {env.cycle() - since} cycles after the retrain "
                f"written at cycle {since}, bound {bound}: STATUS {states}, countdowns started "
                f"since {started}, flit mode entries of the channels {entries}")


async def check_cut(env: PlinkEnv, lanes: TxSets, after: int) -> None:
    """The side went to training within two set boundaries of the command."""
    await ClockCycles(env.dut.clk, 4 * SET_CYCLES)
    seen = lanes.since(after - SET_CYCLES)
    states = [(found.state, found.countdown) for found in seen[:3]]
    training = [found for found in seen[:3] if found.state == TS_TRAINING]
    assert training, (f"{lanes.name.upper()} sent no training set within two sets of the "
                      f"retrain at cycle {after}: sets {states}")
    env.log.info("%s retrain at cycle %d: sets on its lanes from then %s", lanes.name.upper(),
                 after, states)


async def check_stays_up(env: PlinkEnv, lanes: dict, up_cycle: int) -> None:
    entries = {direction: channel.count("mode_entries")
               for direction, channel in env.channels.items()}
    await ClockCycles(env.dut.clk, HOLD_CYCLES)
    for name in SIDES:
        status = await env.read(name, STATUS)
        assert status & STATUS_LINK_UP, \
            f"{name.upper()} STATUS {status:#x} {HOLD_CYCLES} cycles after the link came up"
        sets = lanes[name].since(up_cycle)
        assert not sets, (f"{name.upper()} sent {len(sets)} training sets after the link came "
                          f"up at cycle {up_cycle}, the first at cycle {sets[0].cycle}")
    for direction, channel in env.channels.items():
        assert channel.count("mode_entries") == entries[direction], \
            f"channel {direction} entered flit mode again after the link came up"


async def no_link_errors(env: PlinkEnv) -> None:
    for name in SIDES:
        for counter, address in ERROR_COUNTERS.items():
            value = await env.read(name, address)
            assert value == 0, f"{name.upper()} {counter} = {value}"


@cocotb.test()
async def test_retrain_in_countdown_from_reset(dut):
    """A retrain written on B in the first set of its first countdown after reset: the link
    comes up within the retrain bound, stays up, and carries traffic."""
    env = PlinkEnv(dut)
    lanes = {name: TxSets(env, name) for name in SIDES}
    watch = lanes["b"].watch(is_countdown(7))
    await env.reset()
    bound = retrain_bound(env.channels["ab"].delay())
    found = await watch.wait(dut.clk, 5000)
    assert found is not None, "B never started a countdown after reset"

    written = await retrain(env, "b")
    env.log.info("B countdown 7 on its lanes at cycle %d, retrain written at cycle %d",
                 found.cycle, written)
    await check_cut(env, lanes["b"], found.cycle + SET_CYCLES)
    up_cycle = await wait_both_up(env, lanes, written, bound)
    figure(env, "link up after a retrain in the first countdown set from reset",
           f"{up_cycle - written} cycles", f"at most {bound}")
    await check_stays_up(env, lanes, up_cycle)

    # Both sides are still cold at the command, so traffic starts once the link is up
    env.backpressure(BACKPRESSURE)
    for name in SIDES:
        for cls in env.classes():
            env.send_random(name, cls, 6)
    await env.drain(timeout=20000)
    env.no_backpressure()
    await no_link_errors(env)
    env.report()
    env.check()


@cocotb.test()
async def test_second_retrain_in_partner_countdown(dut):
    """Under traffic, a retrain written on A, and a second one while B counts down after the
    first: the link comes up within the retrain bound, stays up, and nothing is lost."""
    env = await start(dut, delay=16)
    lanes = {name: TxSets(env, name) for name in SIDES}
    bound = retrain_bound(env.channels["ab"].delay())
    await bring_up(env)
    flags = await saturate_all(env)
    await ClockCycles(dut.clk, 300)

    # The bound holds for a retrain written in flit mode
    written = await retrain(env, "a")
    await check_cut(env, lanes["a"], written)
    up_cycle = await wait_both_up(env, lanes, written, bound)
    figure(env, "link up after a retrain in flit mode", f"{up_cycle - written} cycles",
           f"at most {bound}")
    await ClockCycles(dut.clk, 300)

    first = await retrain(env, "a")
    watch = lanes["b"].watch(is_countdown(7))
    found = await watch.wait(dut.clk, bound)
    assert found is not None, f"B started no countdown within {bound} cycles of the retrain"
    written = await retrain(env, "a")
    env.log.info("retrain on A at cycle %d, B countdown 7 on its lanes at cycle %d, second "
                 "retrain written at cycle %d", first, found.cycle, written)
    await check_cut(env, lanes["a"], written)
    up_cycle = await wait_both_up(env, lanes, written, bound)
    figure(env, "link up after a second retrain in the partner's countdown",
           f"{up_cycle - written} cycles", f"at most {bound}")
    await check_stays_up(env, lanes, up_cycle)
    await no_protocol_errors(env)
    await finish(env, flags)


# Channel delays at which a second retrain placed late in the partner's first countdown set
# lands as our own countdown ends
LONG_DELAYS = range(18, 25)
# Cycles from the partner's countdown-7 set seen on its lanes to the start of the write
LATE_WRITE = 4


@cocotb.test()
async def test_second_retrain_late_in_partner_countdown(dut):
    """At channel delays of 18 to 24 cycles, a retrain written on A, and a second one late in
    the first set of B's countdown after it: the link comes up within the retrain bound, stays
    up, and cells sent across the retrains arrive once and in order."""
    env = PlinkEnv(dut)
    lanes = {name: TxSets(env, name) for name in SIDES}
    for delay in LONG_DELAYS:
        for channel in env.channels.values():
            channel.set_delay(delay)
        await env.reset()
        bound = retrain_bound(delay)
        await bring_up(env)
        for name in SIDES:
            for cls in env.classes():
                env.send_random(name, cls, 3)
        await ClockCycles(dut.clk, 200)

        first = await retrain(env, "a")
        watch = lanes["b"].watch(is_countdown(7))
        found = await watch.wait(dut.clk, bound)
        assert found is not None, \
            f"delay {delay}: B started no countdown within {bound} cycles of the retrain"
        await ClockCycles(dut.clk, LATE_WRITE)
        written = await retrain(env, "a")
        env.log.info("delay %d: retrain on A at cycle %d, B countdown 7 on its lanes at cycle "
                     "%d, second retrain written at cycle %d", delay, first, found.cycle, written)
        await check_cut(env, lanes["a"], written)
        up_cycle = await wait_both_up(env, lanes, written, bound)
        figure(env, f"link up after a late second retrain, {delay}-cycle channel",
               f"{up_cycle - written} cycles", f"at most {bound}")
        await check_stays_up(env, lanes, up_cycle)
        await env.drain(timeout=20000)
        await no_protocol_errors(env)
    env.report()
    env.check()
