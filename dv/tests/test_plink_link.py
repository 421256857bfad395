"""Package link bring-up and first traffic through two kor_plink joined back to back."""

import cocotb
from cocotb.triggers import ClockCycles

from plink_env import (CELL_CLASSES, CRC_REJECTS, DIRECTION, ERROR_COUNTERS, FEC_REJECTS, ID,
                       ID_VALUE, LANES, PARTNER, RX_DATA, SIDES, STATUS, STATUS_LINK_UP,
                       RETRAINS, STATUS_RX_REVERSED, STATUS_RX_TRAINED, TX_DATA, TX_REPLAYS,
                       UNCORRECTABLE, PlinkEnv, Rule, lane_corrected)

# Link-up budget of a cold start, far above the 127 to 151 cycles seen in the specification's
# own runs, so that a slow but working bring-up is reported with its time rather than failed
LINK_UP_TIMEOUT = 5000
CELL_LENGTHS = (1, 63, 64, 65, 128, 200, 1518, 4000)
CTRL_LENGTHS = (1, 7, 8, 9, 64, 100)


async def start(dut, **channel) -> PlinkEnv:
    env = PlinkEnv(dut)
    for name in ("ab", "ba"):
        if "delay" in channel:
            env.channels[name].set_delay(channel["delay"])
        if "skew" in channel:
            env.channels[name].set_skew(channel["skew"])
        if "reversed_lanes" in channel:
            env.channels[name].set_reversed(channel["reversed_lanes"])
    await env.reset()
    env.base = {name: channel.counts() for name, channel in env.channels.items()}
    return env


async def bring_up(env: PlinkEnv, reversed_lanes: bool = False) -> dict:
    cycles = await env.wait_link_up(timeout=LINK_UP_TIMEOUT)
    for name in SIDES:
        status = await env.read(name, STATUS)
        assert status & STATUS_LINK_UP and status & STATUS_RX_TRAINED, \
            f"{name.upper()} STATUS {status:#x} after link up"
        assert bool(status & STATUS_RX_REVERSED) == reversed_lanes, \
            f"{name.upper()} STATUS {status:#x}: RX_REVERSED should be {int(reversed_lanes)}"
    for name, channel in env.channels.items():
        counts = channel.counts()
        sender = name[0]
        env.log.info("%s sends flit 0 %d cycles after its reset", sender.upper(),
                     counts["mode_cycle"] - env.sides[sender].released)
        assert counts["flit_mode"] and counts["mode_entries"] >= 1, \
            f"channel {name} never saw flit mode: {counts}"
    return cycles


async def check_no_errors(env: PlinkEnv) -> None:
    problems = []
    for name in SIDES:
        counters = await env.counters(name)
        for counter in ("CRC_REJECTS", "FEC_REJECTS", "UNCORRECTABLE", "TX_REPLAYS",
                        "RX_DUPLICATES", "REQ_SENT", "RETRAINS", "COLD_RESTARTS") + \
                tuple(ERROR_COUNTERS):
            if counters[counter]:
                problems.append(f"{name.upper()} {counter} = {counters[counter]} on a clean "
                                "channel")
    assert not problems, "\n".join(problems)


@cocotb.test()
async def test_bring_up(dut):
    """Reset both sides, bring the link up and report the cycles it took."""
    env = await start(dut)
    cycles = await bring_up(env)
    for name in SIDES:
        identity = await env.read(name, ID)
        assert identity == ID_VALUE, f"{name.upper()} ID reads {identity:#x}"

    # An idle link sends NOPs back to back
    before = {name: channel.counts() for name, channel in env.channels.items()}
    await ClockCycles(dut.clk, 400)
    for name, channel in env.channels.items():
        after = channel.counts()
        flits = after["flits"] - before[name]["flits"]
        assert 99 <= flits <= 101, f"channel {name}: {flits} flits in 400 cycles of flit mode"
        assert after["data_flits"] == before[name]["data_flits"], \
            f"channel {name}: DATA flits on an idle link"
    await check_no_errors(env)
    env.check()
    env.log.info("bring-up: cycles from reset to LINK_UP seen by polling: %s", cycles)


@cocotb.test()
async def test_bring_up_reversed_skewed(dut):
    """Bring the link up through reversed lanes with every lane skewed differently."""
    skew = [0, 8, 3, 5]
    env = await start(dut, skew=skew, reversed_lanes=True, delay=40)
    await bring_up(env, reversed_lanes=True)
    for cls in env.classes():
        for name in SIDES:
            env.send_random(name, cls, 3)
    await env.drain(timeout=20000)
    await check_no_errors(env)
    env.check()


@cocotb.test()
async def test_one_cell_each_way(dut):
    """One cell at a time each way on each cell port, and one control message, over lengths."""
    env = await start(dut)
    await bring_up(env)
    for length in CELL_LENGTHS:
        for cls in CELL_CLASSES:
            for name in SIDES:
                env.send(name, cls, env.rng.randbytes(length))
            await env.drain(timeout=5000)
    if env.ctrl_en:
        for length in CTRL_LENGTHS:
            for name in SIDES:
                env.send(name, "ctrl", env.rng.randbytes(length))
            await env.drain(timeout=5000)

    # Every DATA flit that left a side was taken as new by the other, with no replay
    await ClockCycles(dut.clk, 200)
    for name in SIDES:
        channel = env.channels[DIRECTION[name]]
        sent = await env.read(name, TX_DATA)
        taken = await env.read(PARTNER[name], RX_DATA)
        base = env.base[DIRECTION[name]]
        seen = (channel.count("data_flits") - base["data_flits"]
                - channel.count("replay_flits") + base["replay_flits"])
        assert sent == seen == taken, (f"{name.upper()} TX_DATA {sent}, channel {seen} new "
                                       f"DATA flits, {PARTNER[name].upper()} RX_DATA {taken}")
    await check_no_errors(env)
    env.report()
    env.check()


@cocotb.test()
async def test_mixed_traffic(dut):
    """All three classes both ways with random lengths and random backpressure on every port."""
    target_flits = 3000
    env = await start(dut)
    await bring_up(env)
    await env.clear_latency()
    env.backpressure(0.3)
    flags = [env.saturate(name, cls) for name in SIDES for cls in env.classes()]

    channels = env.channels.values()
    begin = {channel.name: channel.count("flits") for channel in channels}
    start_cycle = env.cycle()
    utilization = {name: 0.0 for name in SIDES}
    while min(channel.count("flits") - begin[channel.name] for channel in channels) < target_flits:
        for name in SIDES:
            utilization[name] = await env.utilization(name, 1000)
        assert env.cycle() - start_cycle < 8 * target_flits, "traffic did not move"
    for flag in flags:
        flag["run"] = False
    env.no_backpressure()
    await env.drain(timeout=50000)

    for name in SIDES:
        channel = env.channels[DIRECTION[name]]
        env.log.info("%s to %s: %d flits, %d DATA; utilization of the last window %.3f; "
                     "control latency %s", name.upper(), PARTNER[name].upper(),
                     channel.count("flits") - begin[channel.name], channel.count("data_flits"),
                     utilization[PARTNER[name]], env.latency(DIRECTION[name]))
    for name in SIDES:
        assert await env.read(name, TX_REPLAYS) == 0
        assert await env.read(name, CRC_REJECTS) == 0
        assert await env.read(name, FEC_REJECTS) == 0
    await check_no_errors(env)
    env.report()
    env.check()


async def wait_hits(env: PlinkEnv, direction: str, index: int, hits: int, timeout: int) -> int:
    channel = env.channels[direction]
    await ClockCycles(env.dut.clk, 2)
    start = env.cycle()
    while channel.hits(index) < hits:
        assert env.cycle() - start < timeout, \
            f"rule {index} of channel {direction} hit {channel.hits(index)} of {hits} times"
        await ClockCycles(env.dut.clk, 8)
    return channel.hit_cycle(index)


async def register_deltas(env: PlinkEnv, name: str, addresses: dict, before: dict | None):
    values = {key: await env.read(name, address) for key, address in addresses.items()}
    if before is None:
        return values
    return {key: values[key] - before[key] for key in values}


@cocotb.test()
async def test_channel_injections(dut):
    """Chosen-flit loss, single bad bytes, a 57-bit burst, a miscorrection and random bit
    errors on the A to B channel under cell traffic both ways, each seen at B's counters."""
    from kor_plink_model import miscorrected_pair

    env = await start(dut, delay=32)
    await bring_up(env)
    flags = [env.saturate(name, cls) for name in SIDES for cls in CELL_CLASSES]
    ab = env.channels["ab"]
    watched = {"FEC_REJECTS": FEC_REJECTS, "CRC_REJECTS": CRC_REJECTS,
               "UNCORRECTABLE": UNCORRECTABLE}
    watched.update({f"LANE{lane}": lane_corrected(lane) for lane in range(LANES)})
    await ClockCycles(dut.clk, 200)

    async def hit(rule: Rule, expect: dict, replayed: bool) -> None:
        target = (ab.count("last_seq") + 30) % 1024
        rule.kind, rule.seq, rule.replay = "data", target, False
        before_b = await register_deltas(env, "b", watched, None)
        replays_a = await env.read("a", TX_REPLAYS)
        ab.arm(0, rule)
        ab.arm(1, Rule(kind="data", seq=target, replay=True))
        sent = await wait_hits(env, "ab", 0, 1, 2000)
        await ClockCycles(dut.clk, 3 * ab.delay() + 200)
        deltas = await register_deltas(env, "b", watched, before_b)
        deltas["TX_REPLAYS"] = await env.read("a", TX_REPLAYS) - replays_a
        deltas["replays seen"] = ab.hits(1)
        if replayed and ab.hits(1):
            env.log.info("seq %d lost at cycle %d, replay sent at cycle %d", target, sent,
                         ab.hit_cycle(1))
        wrong = {key: (deltas[key], value) for key, value in expect.items()
                 if deltas[key] != value}
        assert not wrong, f"{rule}: counter (seen, expected) {wrong}, all changes {deltas}"

    # A lost flit is rejected by the FEC and replayed once
    await hit(Rule(lose=True), {"FEC_REJECTS": 1, "CRC_REJECTS": 0, "UNCORRECTABLE": 1,
                                "TX_REPLAYS": 1, "replays seen": 1}, True)

    # One bad byte in each of four codewords, one on each lane, is corrected in place
    bad = [(lane, (8 * lane + lane) % 80, 0xA5) for lane in range(LANES)]
    await hit(Rule(bad_bytes=bad), {"FEC_REJECTS": 0, "CRC_REJECTS": 0, "UNCORRECTABLE": 0,
                                    "LANE0": 1, "LANE1": 1, "LANE2": 1, "LANE3": 1,
                                    "TX_REPLAYS": 0, "replays seen": 0}, False)

    # 57 bits from bit 100 of lane 2 cover lane bytes 12 to 19, one in each codeword
    await hit(Rule(burst=(2, 100, 57, False)),
              {"FEC_REJECTS": 0, "CRC_REJECTS": 0, "UNCORRECTABLE": 0, "LANE2": 8,
               "TX_REPLAYS": 0, "replays seen": 0}, False)

    # Two bad bytes that look like one elsewhere pass the FEC and fail the CRC-64
    errors, _ = miscorrected_pair(3)
    await hit(Rule(bad_bytes=errors), {"FEC_REJECTS": 0, "CRC_REJECTS": 1, "UNCORRECTABLE": 0,
                                       "TX_REPLAYS": 1, "replays seen": 1}, True)

    # Random bit errors on every lane are corrected without loss
    before_b = await register_deltas(env, "b", watched, None)
    errors_before = sum(ab.error_bits(lane) for lane in range(LANES))
    ab.set_ber(2e-5)
    await ClockCycles(dut.clk, 3000)
    ab.set_ber(0)
    await ClockCycles(dut.clk, 3 * ab.delay() + 200)
    deltas = await register_deltas(env, "b", watched, before_b)
    injected = sum(ab.error_bits(lane) for lane in range(LANES)) - errors_before
    corrected = sum(deltas[f"LANE{lane}"] for lane in range(LANES))
    env.log.info("random bit errors: %d injected, %d bytes corrected, changes %s", injected,
                 corrected, deltas)
    assert injected > 0, "no random bit error was injected"
    assert corrected == injected or deltas["FEC_REJECTS"] + deltas["CRC_REJECTS"] > 0, \
        f"{injected} single bit errors but {corrected} corrected bytes and no rejected flit"

    # Random flit loss: every lost flit is rejected by the FEC at B
    before_b = await register_deltas(env, "b", watched, None)
    lost_before = ab.count("lost_flits")
    ab.set_loss_rate(0.02)
    await ClockCycles(dut.clk, 2000)
    ab.set_loss_rate(0)
    await ClockCycles(dut.clk, 3 * ab.delay() + 200)
    deltas = await register_deltas(env, "b", watched, before_b)
    lost = ab.count("lost_flits") - lost_before
    assert lost > 0 and deltas["FEC_REJECTS"] == lost, \
        f"{lost} flits lost at random, B counted {deltas}"

    # Choice by count since flit mode, and every match after the first two
    target = ab.count("flit_index") + 40
    ab.arm(2, Rule(count=target))
    ab.arm(3, Rule(kind="data", skip=2, every=True))
    await wait_hits(env, "ab", 2, 1, 1000)
    await ClockCycles(dut.clk, 40)
    assert ab.count("flit_index") >= target and ab.hits(2) == 1
    assert ab.hits(3) >= 5, f"the every rule hit {ab.hits(3)} times"
    ab.disarm(3)

    for flag in flags:
        flag["run"] = False
    await env.drain(timeout=50000)
    env.report()
    env.check()


@cocotb.test()
async def test_lane_faults(dut):
    """A short lock loss retrains the link warm, and a dead or frozen lane holds it down
    until the lane returns. No cell is lost or repeated through any of them."""
    env = await start(dut, delay=24)
    await bring_up(env)
    flags = [env.saturate(name, cls, depth=2) for name in SIDES for cls in env.classes()]
    ab = env.channels["ab"]
    await ClockCycles(dut.clk, 300)

    # Lock loss on one lane for 64 cycles
    retrains = await env.read("b", RETRAINS)
    entries = ab.count("mode_entries")
    ab.drop_lock(1 << 1, 64)
    await ClockCycles(dut.clk, 200)
    await env.wait_link_up(timeout=10000)
    assert await env.read("b", RETRAINS) > retrains, "B did not count a retrain after lock loss"
    assert ab.count("mode_entries") > entries, "A never left flit mode after B lost lock"
    await ClockCycles(dut.clk, 300)

    # A dead lane, then a frozen one, each for long enough to fail training
    for frozen in (False, True):
        ab.set_dead(1 << 3, frozen=frozen)
        start_cycle = env.cycle()
        failed = False
        while env.cycle() - start_cycle < 12000 and not failed:
            await ClockCycles(dut.clk, 256)
            status = await env.read("b", STATUS)
            failed = not status & STATUS_LINK_UP and status >> 8 & 0xF == 1 << 3
        assert failed, (f"B never reported RX lane 3 failing with a "
                        f"{'frozen' if frozen else 'dead'} lane: STATUS {status:#x}")
        ab.set_dead(0)
        await env.wait_link_up(timeout=10000)
        await ClockCycles(dut.clk, 300)

    for flag in flags:
        flag["run"] = False
    await env.drain(timeout=50000)
    env.report()
    env.check()
