"""Weight shares at several ratios, control latency per message length, a class without
credits next to two busy ones, and traffic at half width."""

import math

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import kor_regs as regs
from kor_env import CLASSES, Bench, check_flits, random_cells
from kor_lanes import map_fn
from kor_link import weight_shares
from kor_wire import slot_census
from test_link import bring_up, check_capture
from test_repair import check_maps, saturate, stop

FLITS = 10000
CYCLES_PER_FLIT = 4
BUCKET_RATE_DEFAULT = 0x0800
LATENCY_LIMIT = 48


async def fairness_case(dut, seed: int, weights: tuple[int, int]) -> None:
    """Both cell ports of A saturated and control offered above its bucket rate. Slots are
    counted from the descriptors of the flits on the wire."""
    bench = Bench(dut, seed=seed)
    await bring_up(bench)
    await bench.write("a", regs.WEIGHT, weights[0] | weights[1] << 8)
    flags = saturate(bench, "a")
    flags.append(bench.keep_busy("a", "ctrl", 64, 64, depth=4))
    await ClockCycles(dut.clk, 1000)
    census = await slot_census(bench, "ab", FLITS, map_fn(0, False, bench.num_lanes))
    stop(flags)

    slots = census["slots"]
    shares = [slots[0] / (slots[0] + slots[1]), slots[1] / (slots[0] + slots[1])]
    targets = weight_shares(*weights)
    control = slots[2] / (census["flits"] * 4)
    bucket = BUCKET_RATE_DEFAULT / 256 / 64
    dut._log.info("weights %d:%d over %d flits: cell slot shares %.4f and %.4f (targets %.4f "
                  "and %.4f), full slots %s of %s, control %.4f of the slots (bucket %.4f)",
                  weights[0], weights[1], census["flits"], shares[0], shares[1], targets[0],
                  targets[1], census["full"], slots, control, bucket)
    await bench.drain(timeout=80000)
    bench.check()
    assert census["bad"] == 0
    for index in range(2):
        assert abs(shares[index] - targets[index]) <= 0.02 * targets[index], \
            f"cell {index} share {shares[index]:.4f} against {targets[index]:.4f}"
    assert abs(control - bucket) <= 0.02 * bucket, f"control at {control:.4f} of the slots"


@cocotb.test()
async def test_fairness_1_to_1(dut):
    await fairness_case(dut, 601, (1, 1))


@cocotb.test()
async def test_fairness_3_to_1(dut):
    await fairness_case(dut, 602, (3, 1))


@cocotb.test()
async def test_fairness_1_to_4(dut):
    await fairness_case(dut, 603, (1, 4))


@cocotb.test()
async def test_fairness_7_to_2(dut):
    await fairness_case(dut, 604, (7, 2))


def keep_busy_recorded(bench: Bench, name: str, cls: str, lengths: list[int]):
    """As Bench.keep_busy with cells of 64 to 1,518 bytes, noting every length queued."""
    flag = {"run": True}

    async def feeder():
        source = bench.sides[name].sources[cls]
        while flag["run"]:
            while source.count() < 12:
                cell = bench.rng.randbytes(bench.rng.randint(64, 1518))
                lengths.append(len(cell))
                bench.send(name, cls, cell)
            await RisingEdge(bench.dut.clk)

    cocotb.start_soon(feeder())
    return flag


def beat_fill(lengths: list[int]) -> float:
    """Bytes per ingress beat over 64, the fraction of the link one 512-bit port can offer."""
    return sum(lengths) / (64 * sum(math.ceil(length / 64) for length in lengths))


@cocotb.test()
async def test_fairness_255_to_1(dut):
    """Weights 255:1, both cell ports saturated with cells of 64 to 1,518 bytes and no
    control. A port takes one beat a cycle and the last beat of a cell is part empty, so
    cell 0 can offer less than the link. Its slot share must be within 2% of the smaller
    of its weight share and the rate port 0 offers alone."""
    bench = Bench(dut, seed=609)
    await bring_up(bench)
    mapping = map_fn(0, False, bench.num_lanes)

    # Port 0 alone
    alone_lengths = []
    flags = [keep_busy_recorded(bench, "a", "cell0", alone_lengths)]
    await ClockCycles(dut.clk, 1000)
    first_cell = len(alone_lengths)
    start_bytes = bench.counter("b", "m", "cell0")
    start_cycle = int(dut.cycle.value)
    census = await slot_census(bench, "ab", FLITS, mapping)
    alone_rate = (bench.counter("b", "m", "cell0") - start_bytes) \
        / (64 * (int(dut.cycle.value) - start_cycle))
    alone_slots = census["slots"][0] / (4 * census["flits"])
    alone_offer = beat_fill(alone_lengths[first_cell:])
    stop(flags)
    await bench.drain(timeout=80000)
    assert census["bad"] == 0

    # Both ports at 255:1
    await bench.write("a", regs.WEIGHT, 255 | 1 << 8)
    lengths = []
    flags = [keep_busy_recorded(bench, "a", "cell0", lengths),
             bench.keep_busy("a", "cell1", 64, 1518, depth=12)]
    await ClockCycles(dut.clk, 1000)
    first_cell = len(lengths)
    census = await slot_census(bench, "ab", FLITS, mapping)
    offer = beat_fill(lengths[first_cell:])
    stop(flags)
    slots = census["slots"]
    share = slots[0] / (slots[0] + slots[1])
    weight_share = weight_shares(255, 1)[0]
    bound = min(weight_share, offer)
    dut._log.info("port 0 alone over %d flits: offered %.4f of the link from %d cells driven, "
                  "%.4f measured in delivered bytes, %.4f of the slots", census["flits"],
                  alone_offer, len(alone_lengths) - first_cell, alone_rate, alone_slots)
    dut._log.info("weights 255:1 over %d flits: cell 0 slot share %.4f (slots %s, full %s); "
                  "weight share %.4f, port 0 offered %.4f from %d cells, bound %.4f",
                  census["flits"], share, slots, census["full"], weight_share, offer,
                  len(lengths) - first_cell, bound)
    await bench.drain(timeout=80000)
    bench.check()
    assert census["bad"] == 0 and slots[2] == 0
    assert abs(alone_slots - alone_offer) <= 0.02 * alone_offer, \
        f"port 0 alone fills {alone_slots:.4f} of the slots against {alone_offer:.4f} offered"
    assert abs(share - bound) <= 0.02 * bound, \
        f"cell 0 share {share:.4f} against min({weight_share:.4f}, {offer:.4f})"


@cocotb.test()
async def test_control_latency_per_length(dut):
    """Messages of 1 to 8 beats under saturated cells, worst latency per length."""
    bench = Bench(dut, seed=605)
    await bring_up(bench)
    flags = saturate(bench, "a")
    await ClockCycles(dut.clk, 1000)
    worst = {}
    for beats in range(1, 9):
        dut.ab_latency_clear.value = 1
        await RisingEdge(dut.clk)
        dut.ab_latency_clear.value = 0
        for _ in range(16):
            size = bench.rng.randint(8 * beats - 7, 8 * beats)
            bench.send("a", "ctrl", bench.rng.randbytes(size))
            await ClockCycles(dut.clk, bench.rng.randint(40, 70))
        await ClockCycles(dut.clk, 100)
        count = int(dut.ab_latency_count.value)
        assert count == 16, f"latency measured for {count} of 16 messages of {beats} beats"
        worst[beats] = int(dut.ab_latency_max.value)
    stop(flags)
    dut._log.info("worst control latency by message length in beats: %s; max over the run %d "
                  "cycles", worst, max(worst.values()))
    await bench.drain(timeout=40000)
    bench.check()
    assert max(worst.values()) <= LATENCY_LIMIT, f"control latency {worst}"


@cocotb.test()
async def test_starved_class_beside_two_busy(dut):
    """Cell 1 credits never return (its egress at B is stalled). Cell 0 and control,
    offered above its bucket rate, must keep their full shares."""
    bench = Bench(dut, seed=606)
    await bring_up(bench)
    bench.sides["b"].sinks["cell1"].pause = True
    flags = [bench.keep_busy("a", cls, 64, 1518, depth=12) for cls in ("cell0", "cell1")]
    flags.append(bench.keep_busy("a", "ctrl", 64, 64, depth=4))
    await ClockCycles(dut.clk, 2000)
    await ReadOnly()
    start = [bench.counter("b", "m", cls) for cls in CLASSES]
    window = 8000
    await ClockCycles(dut.clk, window)
    await ReadOnly()
    slots = [(bench.counter("b", "m", cls) - begin) / 64 / window
             for cls, begin in zip(CLASSES, start)]
    await RisingEdge(dut.clk)
    bucket = BUCKET_RATE_DEFAULT / 256 / 64
    dut._log.info("cell 1 without credit: cell 0 %.4f, cell 1 %.4f, control %.4f of the slots",
                  *slots)
    stop(flags)
    bench.sides["b"].sinks["cell1"].pause = False
    await bench.drain(timeout=80000)
    bench.check()
    assert slots[1] == 0, "cell 1 delivered while its egress was stalled"
    assert abs(slots[2] - bucket) <= 0.02 * bucket, f"control at {slots[2]:.4f}"
    assert slots[0] >= 0.95 * (1 - slots[2]), f"cell 0 at {slots[0]:.4f} beside control"


@cocotb.test()
async def test_half_width_random_lengths(dut):
    """A link trained with three dead lanes runs at half width. Random cells on every port
    with backpressure, and the half-width flits checked against the model on the wire."""
    bench = Bench(dut, seed=607)
    failed = 1 << 2 | 1 << 7 | 1 << 13
    bench.channel("ab", dead=failed)
    await bench.reset()
    await bench.wait_link_up()
    await check_maps(bench, failed, True, False)
    status = await bench.read("a", regs.STATUS)
    assert status & regs.STATUS_TX_HALF and not status & regs.STATUS_RX_HALF, f"A {status:#x}"
    bench.backpressure(0.2)
    for name in ("a", "b"):
        for cls in CLASSES:
            high = 200 if cls == "ctrl" else 1518
            for cell in random_cells(bench.rng, 40, 1, high):
                bench.send(name, cls, cell)
    capture, mapping, flits = await bench.capture_flits("ab", 512, failed, True)
    kinds = check_flits(flits, capture, mapping, bench.num_lanes, half=True)
    dut._log.info("half width: %d flits on the wire, %d DATA", len(flits), kinds["data"])
    assert kinds["data"] > 0
    await bench.drain(timeout=80000)
    bench.check()

    # Saturated, the half-width direction carries half the full rate
    bench.backpressure(0.0)
    flags = saturate(bench, "a")
    await ClockCycles(dut.clk, 1000)
    start = bench.counter("b", "m", "cell0") + bench.counter("b", "m", "cell1")
    await ClockCycles(dut.clk, 8000)
    rate = (bench.counter("b", "m", "cell0") + bench.counter("b", "m", "cell1") - start) / 8000
    stop(flags)
    dut._log.info("half width saturated: %.2f bytes a cycle", rate)
    await bench.drain(timeout=80000)
    bench.check()
    assert rate >= 0.95 * 32, f"half-width rate {rate:.2f} bytes a cycle"
    assert map_fn(failed, True, bench.num_lanes) == mapping
    await check_capture(bench, "ba")
