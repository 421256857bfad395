"""Target figures of the package link, each printed on a FIGURE line."""

import itertools

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from kor_plink_checker import FlitRecord
from kor_plink_link import simulate, uncorrectable_flit_rate
from kor_plink_model import (CLASS_CTRL, CODEWORD_SYMBOLS, CODEWORDS, decode_flit,
                             symbol_position)
from plink_env import (BUCKET_RATE, CELL_CLASSES, CLASSES, CRC_REJECTS, FEC_REJECTS,
                       FLIT_CYCLES, LANES, REQ_SENT, RX_DATA, RX_DUPLICATES, TX_DATA,
                       TX_REPLAYS, UNCORRECTABLE, WEIGHT, PlinkEnv, Rule, lane_corrected,
                       resolved)

SLOTS = 4
SLOT_BYTES = 64
BUCKET_UNITS = 256
UTILIZATION_TARGET = 0.95
LOSS_UTILIZATION_TARGET = 0.90
FAIR_TOLERANCE = 0.02
WARMUP_CYCLES = 1200
MEASURE_FLITS = 2000
FAIR_FLITS = 10000
MODEL_FLITS = 20000
LINK_UP_TIMEOUT = 5000

# Control at 10% of the link, 1638 / 256 bytes a cycle out of 64
CTRL_CAP_RATE = 1638
CTRL_CAP = CTRL_CAP_RATE / BUCKET_UNITS / SLOT_BYTES

# Slots of a flit that reach the egress before a replay behind them: placement, buffer and
# realigner latency with some room
EGRESS_MARGIN = 24


def figure(env: PlinkEnv, name: str, value: str, target: str, passed: bool) -> None:
    env.log.info("FIGURE | %s | %s | target %s | %s", name, value, target,
                 "PASS" if passed else "FAIL")


async def start(dut, delay: int = 16) -> PlinkEnv:
    env = PlinkEnv(dut)
    for channel in env.channels.values():
        channel.set_delay(delay)
    await env.reset()
    await env.wait_link_up(timeout=LINK_UP_TIMEOUT)
    return env


def feed(env: PlinkEnv, name: str, cls: str, low=None, high=None, depth: int = 16) -> dict:
    """Keep a source queue filled with random cells until the returned flag is cleared.

    The queue is topped up every 16 cycles rather than every cycle, which saves a fifth of
    the run time of a saturated port.
    """
    flag = {"run": True}

    async def feeder():
        source = env.sides[name].sources[cls]
        while flag["run"]:
            while source.count() < depth:
                env.send_random(name, cls, 1, low, high)
            await ClockCycles(env.dut.clk, 16)

    cocotb.start_soon(feeder())
    return flag


def stop(flags: list) -> None:
    for flag in flags:
        flag["run"] = False


def never_ready(env: PlinkEnv, name: str, cls: str) -> None:
    sink = env.sides[name].sinks[cls]
    sink.set_pause_generator(itertools.repeat(True))


def release(env: PlinkEnv, name: str, cls: str) -> None:
    sink = env.sides[name].sinks[cls]
    sink.clear_pause_generator()
    sink.pause = False


def reverse_pressure(env: PlinkEnv, probability: float = 0.3) -> None:
    """Random backpressure on A's egress ports, which the A to B figures do not measure."""
    env.backpressure(probability, names=("a",), sources=False)


async def light_reverse_traffic(env: PlinkEnv, flag: dict) -> None:
    """A few cells and control messages from B to A, so that A's egress ports see traffic
    under their backpressure."""
    while flag["run"]:
        for cls in env.classes():
            if env.sides["b"].sources[cls].count() < 2:
                env.send_random("b", cls, 1, high=256 if cls != "ctrl" else None)
        await ClockCycles(env.dut.clk, 64)


async def finish(env: PlinkEnv, flags: list, timeout: int = 60000) -> None:
    stop(flags)
    env.no_backpressure()
    await env.drain(timeout=timeout)
    env.report()
    env.check()


def delivered(env: PlinkEnv, name: str) -> dict:
    return {cls: env.port_bytes(name, "m", cls) for cls in CLASSES}


async def registers(env: PlinkEnv, name: str, addresses: dict) -> dict:
    return {key: await env.read(name, address) for key, address in addresses.items()}


def subtract(after: dict, before: dict) -> dict:
    return {key: after[key] - before[key] for key in after}


# Flit log views
def sent_records(env: PlinkEnv, since: int = 0, side: str = "A") -> list:
    return [record for record in env.flit_records()
            if isinstance(record, FlitRecord) and record.side == side and record.cycle >= since]


def slot_counts(records: list) -> list:
    """Slots of each class in the new DATA flits of the records (replays carry slots that
    were already counted)."""
    counts = [0, 0, 0]
    for record in records:
        header = record.header
        if not header.kind or header.replay:
            continue
        for desc in header.descs:
            if desc.valid:
                counts[desc.cls] += 1
    return counts


def class_bytes(header) -> list:
    counts = [0, 0, 0]
    for desc in header.descs:
        if desc.valid:
            counts[desc.cls] += desc.count
    return counts


# Utilization
async def steady_utilization(env: PlinkEnv, classes=CELL_CLASSES,
                             flits: int = MEASURE_FLITS) -> tuple:
    """Utilization at B over a window of flits, after the credit loop has settled."""
    ab = env.channels["ab"]
    await ClockCycles(env.dut.clk, WARMUP_CYCLES)
    first = ab.count("flits")
    value = await env.utilization("b", FLIT_CYCLES * flits, classes)
    return value, ab.count("flits") - first


async def utilization_run(dut, delay: int, classes: tuple, low: int, high: int, name: str):
    env = await start(dut, delay)

    # B's egress ports never stall here, because a stall would be counted against the link
    reverse_pressure(env)
    flags = [feed(env, "a", cls, low, high) for cls in classes]
    value, flits = await steady_utilization(env, classes)
    passed = value >= UTILIZATION_TARGET
    figure(env, name, f"{value:.4f} over {flits} flits", f">= {UTILIZATION_TARGET}", passed)

    # A lone port cannot offer more than its cells fill of their beats
    if len(classes) == 1:
        beats = resolved(getattr(dut, f"a_s_{classes[0]}_beats"))
        env.log.info("port %s filled %.4f of its beats", classes[0],
                     env.port_bytes("a", "s", classes[0]) / (SLOT_BYTES * beats))
    await finish(env, flags)
    assert await env.read("a", TX_REPLAYS) == 0, "replays on a clean channel"
    assert passed, f"{name}: {value:.4f} is below {UTILIZATION_TARGET}"


@cocotb.test()
async def test_utilization_16_random(dut):
    """Both cell ports of A saturated with 64 to 1,518-byte cells over a 16-cycle channel."""
    await utilization_run(dut, 16, CELL_CLASSES, 64, 1518,
                          "utilization, both cell ports, random 64 to 1,518 bytes, channel 16")


@cocotb.test()
async def test_utilization_16_cells_65(dut):
    """Both cell ports of A saturated with 65-byte cells over a 16-cycle channel."""
    await utilization_run(dut, 16, CELL_CLASSES, 65, 65,
                          "utilization, both cell ports, 65-byte cells, channel 16")


@cocotb.test()
async def test_utilization_64_random(dut):
    """Both cell ports of A saturated with 64 to 1,518-byte cells over a 64-cycle channel."""
    await utilization_run(dut, 64, CELL_CLASSES, 64, 1518,
                          "utilization, both cell ports, random 64 to 1,518 bytes, channel 64")


@cocotb.test()
async def test_utilization_one_port_64(dut):
    """Cell port 0 of A alone, saturated, over a 64-cycle channel."""
    await utilization_run(dut, 64, ("cell0",), 64, 1518,
                          "utilization, cell port 0 alone, random 64 to 1,518 bytes, channel 64")


# FEC
FEC_WATCHED = {"FEC_REJECTS": FEC_REJECTS, "CRC_REJECTS": CRC_REJECTS,
               "UNCORRECTABLE": UNCORRECTABLE, "RX_DUPLICATES": RX_DUPLICATES,
               "REQ_SENT": REQ_SENT, "RX_DATA": RX_DATA}
FEC_WATCHED.update({f"LANE{lane}": lane_corrected(lane) for lane in range(LANES)})


async def inject_batch(env: PlinkEnv, rules: list) -> None:
    """Arm one rule per entry on flits chosen by count a little ahead, and wait for all."""
    ab = env.channels["ab"]
    target = ab.count("flit_index") + 8
    for index, (offset, rule) in enumerate(rules):
        rule.count = target + offset
        ab.arm(index, rule)
    await ClockCycles(env.dut.clk, FLIT_CYCLES * (8 + max(offset for offset, _ in rules)) + 8)
    for index in range(len(rules)):
        while ab.hits(index) < 1:
            assert ab.count("flit_index") < target + 64, f"rule {index} never hit"
            await ClockCycles(env.dut.clk, 4)


def burst_bytes(offset: int, length: int) -> int:
    return (offset + length - 1) // 8 - offset // 8 + 1


async def fec_run(env: PlinkEnv, inject) -> tuple:
    flags = [feed(env, "a", cls) for cls in env.classes()]
    back = {"run": True}
    cocotb.start_soon(light_reverse_traffic(env, back))
    env.backpressure(0.2, sources=False)
    await ClockCycles(env.dut.clk, 400)

    before_b = await registers(env, "b", FEC_WATCHED)
    before_a = await registers(env, "a", {"TX_REPLAYS": TX_REPLAYS, "TX_DATA": TX_DATA})
    replays_before = env.channels["ab"].count("replay_flits")
    expected, flits = await inject(env)
    await ClockCycles(env.dut.clk, 3 * env.channels["ab"].delay() + 200)
    seen = subtract(await registers(env, "b", FEC_WATCHED), before_b)
    sent = subtract(await registers(env, "a", {"TX_REPLAYS": TX_REPLAYS, "TX_DATA": TX_DATA}),
                    before_a)
    replays = env.channels["ab"].count("replay_flits") - replays_before

    corrected = [seen[f"LANE{lane}"] for lane in range(LANES)]
    problems = [f"{key} {seen[key]}" for key in ("FEC_REJECTS", "CRC_REJECTS", "UNCORRECTABLE",
                                                 "RX_DUPLICATES", "REQ_SENT") if seen[key]]
    if sent["TX_REPLAYS"] or replays:
        problems.append(f"TX_REPLAYS {sent['TX_REPLAYS']}, {replays} replays on the channel")
    if corrected != expected:
        problems.append(f"corrected bytes per lane {corrected}, injected {expected}")
    env.log.info("%d flits hit, corrected %s, injected %s, B took %d new DATA flits of A's %d",
                 flits, corrected, expected, seen["RX_DATA"], sent["TX_DATA"])
    back["run"] = False
    await finish(env, flags)
    return problems, corrected, expected, flits


@cocotb.test()
async def test_fec_bad_bytes(dut):
    """One bad byte at a random symbol of each of the eight codewords, on many flits."""
    env = await start(dut, 16)
    flit_count = 64

    async def inject(env: PlinkEnv):
        expected = [0] * LANES
        for _ in range(flit_count // 2):
            rules = []
            for flit in range(2):
                errors = []
                for codeword in range(CODEWORDS):
                    lane, q = symbol_position(codeword, env.rng.randrange(CODEWORD_SYMBOLS))
                    errors.append((lane, q, env.rng.randrange(1, 256)))
                    expected[lane] += 1
                # A rule takes four bytes, so two rules share the flit
                rules.append((2 * flit, Rule(bad_bytes=errors[:4])))
                rules.append((2 * flit, Rule(bad_bytes=errors[4:])))
            await inject_batch(env, rules)
        return expected, flit_count

    problems, corrected, expected, flits = await fec_run(env, inject)
    passed = not problems
    figure(env, "FEC, one bad byte in every codeword", f"{flits} flits, corrected "
           f"{sum(corrected)} of {sum(expected)} bytes, {len(problems)} faults",
           "no replay, corrections as injected", passed)
    assert passed, "; ".join(problems)


@cocotb.test()
async def test_fec_bursts(dut):
    """Bursts of every length from 1 to 57 bits on every lane at random bit offsets."""
    env = await start(dut, 16)

    async def inject(env: PlinkEnv):
        expected = [0] * LANES
        bursts = [(lane, length) for length in range(1, 58) for lane in range(LANES)]
        env.rng.shuffle(bursts)
        count = 0
        for batch in range(0, len(bursts), 4):
            rules = []
            for position, (lane, length) in enumerate(bursts[batch:batch + 4]):
                offset = env.rng.randrange(640 - length + 1)
                span = burst_bytes(offset, length)
                # Random inner bits could leave an inner byte clean, so they are used only
                # where every byte holds one of the two end bits
                rules.append((position, Rule(burst=(lane, offset, length, span <= 2))))
                expected[lane] += span
                count += 1
            await inject_batch(env, rules)
        return expected, count

    problems, corrected, expected, flits = await fec_run(env, inject)
    passed = not problems
    figure(env, "FEC, bursts of 1 to 57 bits on every lane", f"{flits} bursts, corrected "
           f"{sum(corrected)} of {sum(expected)} bytes, {len(problems)} faults",
           "no replay, corrections as injected", passed)
    assert passed, "; ".join(problems)


# Errors at random
async def lossy_run(dut, name: str, target: float, loss: float = 0.0, ber: float = 0.0,
                    flits: int = 3000):
    env = await start(dut, 64)
    for channel in env.channels.values():
        channel.set_seed(env.rng.getrandbits(64) | 1)
        channel.set_loss_rate(loss)
        channel.set_ber(ber)

    # B's egress ports never stall, because a stall would be counted against the link
    reverse_pressure(env)
    flags = [feed(env, "a", cls) for cls in CELL_CLASSES]
    ab = env.channels["ab"]
    lost_before = ab.count("lost_flits")
    errors_before = sum(ab.error_bits(lane) for lane in range(LANES))
    value, window = await steady_utilization(env, flits=flits)
    lost = ab.count("lost_flits") - lost_before
    bit_errors = sum(ab.error_bits(lane) for lane in range(LANES)) - errors_before
    for channel in env.channels.values():
        channel.set_loss_rate(0)
        channel.set_ber(0)

    # The model's own window is longer, because a loss near its end moves a short window
    # by a percent
    model_loss = loss + uncorrectable_flit_rate(ber)
    model = simulate(delay=64, flits=MODEL_FLITS, warmup=1000, loss=model_loss,
                     reverse_loss=model_loss,
                     offered=(True, True, False), seed=env.rng.getrandbits(32))
    passed = value >= target
    figure(env, name, f"{value:.4f} over {window} flits, model {model.utilization:.4f}",
           f">= {target}", passed)
    env.log.info("%d flits lost and %d bit errors on the A to B channel up to the end of the "
                 "window, A sent %d replays", lost, bit_errors,
                 await env.read("a", TX_REPLAYS))
    await finish(env, flags)
    assert lost or not loss, "no flit was lost"
    assert bit_errors or not ber, "no bit error was injected"
    assert passed, f"{name}: {value:.4f} is below {target}"
    return env


@cocotb.test()
async def test_uncorrectable_1_percent(dut):
    """1% of the flits of each direction made uncorrectable, both cell ports saturated."""
    await lossy_run(dut, "utilization, 1% uncorrectable flits, channel 64",
                    LOSS_UTILIZATION_TARGET, loss=0.01)


@cocotb.test()
async def test_random_bit_errors(dut):
    """Random bit errors at 1e-5 on every lane of both directions, both cell ports saturated."""
    env = await lossy_run(dut, "utilization, random bit errors 1e-5, channel 64",
                          UTILIZATION_TARGET, ber=1e-5, flits=MEASURE_FLITS)
    corrected = [await env.read("b", lane_corrected(lane)) for lane in range(LANES)]
    assert sum(corrected) > 0, "no corrected byte at B"


# Loss recovery
def replay_times(env: PlinkEnv, targets: list) -> list:
    """For each lost sequence number: (cycle at which the first good flit behind it reaches
    B, cycle at which its replay reaches B), from the flit log."""
    records = sent_records(env)
    times = []
    for seq in targets:
        lost = next(index for index, record in enumerate(records)
                    if record.header.kind and record.header.seq == seq
                    and not record.header.replay and "loss" in record.injection)
        good = next(record for record in records[lost + 1:]
                    if record.rx_beats is None or decode_flit(record.rx_beats).accepted)
        replay = next(record for record in records[lost + 1:]
                      if record.header.kind and record.header.replay
                      and record.header.seq == seq)
        times.append((seq, records[lost].cycle, good.rx_cycle, replay.rx_cycle))
    return times


async def recovery_run(dut, delay: int) -> None:
    env = await start(dut, delay)
    flags = [feed(env, "a", cls) for cls in env.classes()]
    back = {"run": True}
    cocotb.start_soon(light_reverse_traffic(env, back))
    env.backpressure(0.2, sources=False)
    ab = env.channels["ab"]
    await ClockCycles(dut.clk, 400)

    targets = []
    for _ in range(6):
        target = (ab.count("last_seq") + 20) % 1024
        ab.arm(0, Rule(kind="data", seq=target, replay=False, lose=True))
        ab.arm(1, Rule(kind="data", seq=target, replay=True))

        # The hit counts of the previous rules stay visible until the new ones are taken
        await ClockCycles(dut.clk, 2)
        start_cycle = env.cycle()
        while ab.hits(1) < 1:
            assert env.cycle() - start_cycle < 20 * delay + 4000, \
                f"seq {target} was lost and never replayed"
            await ClockCycles(dut.clk, 8)
        targets.append(target)
        await ClockCycles(dut.clk, 2 * delay + 200)
    back["run"] = False
    await finish(env, flags)

    limit = 2 * delay + 64
    times = replay_times(env, targets)
    for seq, lost_cycle, good, replay in times:
        env.log.info("seq %d lost at cycle %d: first good flit behind it at B in cycle %d, "
                     "replay at B in cycle %d, %d cycles", seq, lost_cycle, good, replay,
                     replay - good)
    worst = max(replay - good for _, _, good, replay in times)
    passed = worst <= limit
    figure(env, f"loss recovery, channel {delay}", f"worst {worst} cycles over {len(times)} "
           "losses", f"<= {limit}", passed)
    assert passed, f"a lost flit took {worst} cycles to arrive, over {limit}"


@cocotb.test()
async def test_recovery_16(dut):
    """Single losses over a 16-cycle channel, under traffic, each timed at the receiver."""
    await recovery_run(dut, 16)


@cocotb.test()
async def test_recovery_64(dut):
    """Single losses over a 64-cycle channel, under traffic, each timed at the receiver."""
    await recovery_run(dut, 64)


# Isolation
async def control_trickle(env: PlinkEnv, flag: dict, low: int, high: int,
                          max_length: int = 64) -> int:
    """Control messages of 1 to max_length bytes from A, one every low to high cycles."""
    count = 0
    while flag["run"]:
        env.send_random("a", "ctrl", 1, 1, max_length)
        count += 1
        await ClockCycles(env.dut.clk, env.rng.randint(low, high))
    return count


@cocotb.test()
async def test_isolation_loss(dut):
    """A lost flit that holds only cell 0 slots: cell 1 and control slots of the flits behind
    it are delivered before its replay arrives, while cell 0 waits for the replay."""
    delay = 64
    env = await start(dut, delay)

    # Cell 0 takes runs of 15 slots, so that many flits hold cell 0 slots alone
    await env.write("a", WEIGHT, 15 | 1 << 8)

    # B's egress ports never stall, so that a delay can only come from the loss
    reverse_pressure(env)
    flags = [feed(env, "a", cls) for cls in CELL_CLASSES]
    trickle = {"run": True}
    cocotb.start_soon(control_trickle(env, trickle, 16, 48))
    flags.append(trickle)
    ab = env.channels["ab"]
    base = delivered(env, "b")
    test_start = env.cycle()
    await ClockCycles(dut.clk, 600)

    trials = []
    for _ in range(8):
        target = (ab.count("last_seq") + 24) % 1024
        ab.arm(0, Rule(kind="data", seq=target, replay=False, lose=True))
        ab.arm(1, Rule(kind="data", seq=target, replay=True))
        await ClockCycles(dut.clk, 2)
        samples = {}
        arrival = None
        start_cycle = env.cycle()
        while arrival is None or env.cycle() <= arrival:
            await FallingEdge(dut.clk)
            samples[env.cycle()] = subtract(delivered(env, "b"), base)
            if arrival is None and ab.hits(1):
                arrival = ab.hit_cycle(1) + 3 + delay
            assert env.cycle() - start_cycle < 4000, f"seq {target} never replayed"
        trials.append((target, samples))
        await ClockCycles(dut.clk, 200)
    await finish(env, flags)

    records = sent_records(env, test_start)
    shown = 0
    problems = []
    for target, samples in trials:
        lost = next(index for index, record in enumerate(records)
                    if record.header.kind and record.header.seq == target
                    and not record.header.replay and "loss" in record.injection)
        replay = next(record for record in records[lost + 1:]
                      if record.header.kind and record.header.replay
                      and record.header.seq == target)
        lost_bytes = class_bytes(records[lost].header)
        if lost_bytes[1] or lost_bytes[2]:
            continue
        before = [0, 0, 0]
        for record in records[:lost]:
            if record.header.kind and not record.header.replay:
                before = [x + y for x, y in zip(before, class_bytes(record.header))]
        behind = [0, 0, 0]
        for record in records[lost + 1:]:
            if record.rx_cycle > replay.rx_cycle - EGRESS_MARGIN:
                break
            if record.header.kind and not record.header.replay and record.injection == "none":
                behind = [x + y for x, y in zip(behind, class_bytes(record.header))]
        at_replay = samples.get(replay.rx_cycle)
        if at_replay is None:
            problems.append(f"seq {target}: no sample at the replay's arrival")
            continue
        env.log.info("seq %d lost with %d cell 0 bytes: at the replay's arrival in cycle %d B "
                     "delivered %s bytes, flits before it held %s, flits behind it that "
                     "arrived %d cycles earlier held %s", target, lost_bytes[0],
                     replay.rx_cycle, [at_replay[cls] for cls in CLASSES], before,
                     EGRESS_MARGIN, behind)
        if at_replay["cell0"] > before[0]:
            problems.append(f"seq {target}: cell 0 delivered {at_replay['cell0']} bytes "
                            f"before the replay arrived, only {before[0]} were ahead of it")
        # A realigner can hold back the part of a cell beat that is not yet complete
        for cls, index in (("cell1", 1), ("ctrl", 2)):
            if at_replay[cls] < before[index] + behind[index] - SLOT_BYTES:
                problems.append(f"seq {target}: {cls} delivered {at_replay[cls]} bytes when "
                                f"the replay arrived, {before[index] + behind[index]} were "
                                "ahead of it or arrived behind the loss")
        if behind[1] and behind[2]:
            shown += 1

    passed = shown >= 1 and not problems
    figure(env, "isolation across a loss, channel 64", f"{shown} losses of cell 0 alone with "
           f"cell 1 and control delivered behind them, {len(problems)} faults",
           "cell 1 and control not delayed", passed)
    assert shown >= 1, "no trial lost a flit of cell 0 alone with other classes behind it"
    assert not problems, "\n".join(problems)


@cocotb.test()
async def test_isolation_stalled_class(dut):
    """B never takes cell 1, so its credits never return; cell 0 and control keep the link."""
    env = await start(dut, 16)
    await env.write("a", BUCKET_RATE, CTRL_CAP_RATE)

    # Cell 1 stalls at B's egress. Cell 0 and control never stall there, because their
    # share is the figure.
    reverse_pressure(env)
    never_ready(env, "b", "cell1")
    flags = [feed(env, "a", cls) for cls in CLASSES]
    await ClockCycles(dut.clk, 2000)

    taken_before = env.port_bytes("a", "s", "cell1")
    window_start = env.cycle()
    ab = env.channels["ab"]
    first = ab.count("flits")
    await ClockCycles(dut.clk, FLIT_CYCLES * MEASURE_FLITS)
    flits = ab.count("flits") - first
    taken = env.port_bytes("a", "s", "cell1") - taken_before
    slots = slot_counts(sent_records(env, window_start)[:flits])
    share = (slots[0] + slots[2]) / (SLOTS * flits)
    control = slots[2] / (SLOTS * flits)
    env.log.info("stalled cell 1: slots %s in %d flits, control %.4f, A took %d cell 1 bytes",
                 slots, flits, control, taken)

    # Cell 1 resumes once B takes it again
    release(env, "b", "cell1")
    await finish(env, flags)

    # Control may also take a slot that cell 0 cannot fill, so its cap is a floor here
    cell0 = slots[0] / (SLOTS * flits)
    floors = ((1 - FAIR_TOLERANCE) * (1 - CTRL_CAP), (1 - FAIR_TOLERANCE) * CTRL_CAP)
    passed = (share >= UTILIZATION_TARGET and cell0 >= floors[0] and control >= floors[1]
              and slots[1] == 0 and taken == 0)
    figure(env, "isolation, cell 1 without credit, channel 16",
           f"cell 0 and control {share:.4f} of the slots, cell 0 {cell0:.4f}, control "
           f"{control:.4f}, cell 1 {slots[1]} slots", f"cell 0 and control >= "
           f"{UTILIZATION_TARGET}, cell 0 >= {floors[0]:.4f}, control >= {floors[1]:.4f}, "
           "cell 1 none", passed)
    assert passed, f"slots {slots} over {flits} flits, A took {taken} cell 1 bytes"


# Fairness
def fair_figure(env: PlinkEnv, records: list, weights: tuple, name: str) -> bool:
    slots = slot_counts(records)
    cells = slots[0] + slots[1]
    shares = [slots[cls] / cells for cls in (0, 1)]
    wanted = [weights[cls] / sum(weights) for cls in (0, 1)]
    control = slots[CLASS_CTRL] / (SLOTS * len(records))
    replays = sum(1 for record in records if record.header.kind and record.header.replay)
    passed = (len(records) == FAIR_FLITS
              and all(abs(share - want) <= FAIR_TOLERANCE * want
                      for share, want in zip(shares, wanted))
              and abs(control - CTRL_CAP) <= FAIR_TOLERANCE * CTRL_CAP)
    env.log.info("%s: %d flits, slots %s, %d replays", name, len(records), slots, replays)
    figure(env, name, f"cell shares {shares[0]:.4f} / {shares[1]:.4f}, control {control:.4f} "
           f"over {len(records)} flits", f"{wanted[0]:.4f} / {wanted[1]:.4f} within 2%, "
           f"control {CTRL_CAP:.4f}", passed)
    return passed


async def fair_run(dut, weights: dict, loss: float) -> None:
    """Cells and control saturated from each side named in weights, with its own weights,
    and the shares counted in the slots of its flits over a window of FAIR_FLITS flits."""
    delay = 64 if loss else 16
    env = await start(dut, delay)
    for name, pair in weights.items():
        await env.write(name, WEIGHT, pair[0] | pair[1] << 8)
        await env.write(name, BUCKET_RATE, CTRL_CAP_RATE)
    for channel in env.channels.values():
        channel.set_seed(env.rng.getrandbits(64) | 1)
        channel.set_loss_rate(loss)

    # The egress ports of a measured direction never stall, since a stalled class would not
    # be backlogged
    if "b" not in weights:
        reverse_pressure(env)
    flags = [feed(env, name, cls) for name in weights for cls in CLASSES]
    await ClockCycles(dut.clk, WARMUP_CYCLES)
    window_start = env.cycle()
    first = {name: env.channels[name].count("flits") for name in ("ab", "ba")}
    while min(env.channels[name].count("flits") - first[name] for name in ("ab", "ba")) \
            < FAIR_FLITS:
        await ClockCycles(dut.clk, 1000)
    for channel in env.channels.values():
        channel.set_loss_rate(0)
    await finish(env, flags)

    results = []
    for name, pair in weights.items():
        records = sent_records(env, window_start, name.upper())[:FAIR_FLITS]
        label = (f"fairness {pair[0]}:{pair[1]}, {name.upper()} to "
                 f"{'B' if name == 'a' else 'A'}, control at {CTRL_CAP:.0%}, "
                 + (f"{loss:.0%} uncorrectable, channel {delay}" if loss
                    else f"no errors, channel {delay}"))
        results.append(fair_figure(env, records, pair, label))
    assert all(results), "a cell class is off its weight share or control off its cap"


@cocotb.test()
async def test_fair_1_to_1_and_3_to_1(dut):
    """Weights 1:1 from A and 3:1 from B, both directions saturated, control at its cap."""
    await fair_run(dut, {"a": (1, 1), "b": (3, 1)}, 0.0)


@cocotb.test()
async def test_fair_7_to_1_and_1_to_7(dut):
    """Weights 7:1 from A and 1:7 from B, both directions saturated, control at its cap."""
    await fair_run(dut, {"a": (7, 1), "b": (1, 7)}, 0.0)


@cocotb.test()
async def test_fair_7_to_1_loss(dut):
    """Weights 7:1 with control at its cap, 1% uncorrectable flits and a 64-cycle channel."""
    await fair_run(dut, {"a": (7, 1)}, 0.01)


@cocotb.test()
async def test_fair_1_to_7_loss(dut):
    """Weights 1:7 with control at its cap, 1% uncorrectable flits and a 64-cycle channel."""
    await fair_run(dut, {"a": (1, 7)}, 0.01)


# Control latency
async def latency_run(dut, delay: int) -> None:
    env = await start(dut, delay)

    # B's egress ports never stall: cells are saturated only with their far end taking every
    # beat, and a stalled control port would queue messages behind each other
    reverse_pressure(env)
    flags = [feed(env, "a", cls) for cls in CELL_CLASSES]
    await ClockCycles(dut.clk, 600)
    await env.clear_latency()

    # Control below its bucket rate, one message of 1 to 8 beats every 20 to 60 cycles
    trickle = {"run": True}
    task = cocotb.start_soon(control_trickle(env, trickle, 20, 60))
    await ClockCycles(dut.clk, 6000)
    trickle["run"] = False
    sent = await task
    await ClockCycles(dut.clk, 4 * delay + 200)
    measured = env.latency("ab")
    await finish(env, flags)

    limit = 32 + delay
    passed = measured["max"] <= limit and measured["count"] == sent
    figure(env, f"control latency, saturated cells, channel {delay}",
           f"worst {measured['max']} cycles, mean {measured['mean']:.1f}, "
           f"{measured['count']} messages", f"<= {limit}", passed)
    assert measured["count"] == sent, f"{sent} messages sent, {measured['count']} timed"
    assert passed, f"worst control latency {measured['max']} cycles, over {limit}"


@cocotb.test()
async def test_control_latency_16(dut):
    """Control messages below the bucket rate beside saturated cells, 16-cycle channel."""
    await latency_run(dut, 16)


@cocotb.test()
async def test_control_latency_64(dut):
    """Control messages below the bucket rate beside saturated cells, 64-cycle channel."""
    await latency_run(dut, 64)
