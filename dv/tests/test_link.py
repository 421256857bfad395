"""Top-level link tests: bring-up, traffic on every port, utilization and the replay round trip."""

import cocotb
from cocotbext.axi import AxiStreamFrame
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import kor_regs as regs
from kor_cells import Realigner, packing_efficiency
from kor_env import CLASSES, LINK_BYTES_PER_CYCLE, Bench, check_flits, random_cells
from kor_flit import KIND_DATA
from kor_lanes import rx_map
from kor_link import RetryRx
from kor_regs import map_words

SKEW_SPREAD = [0, 8, 3, 5, 1, 7, 2, 6, 4, 8, 0, 5, 3, 7, 1, 6, 2, 4]


async def bring_up(bench: Bench, reversed_link: bool = False, skew=None) -> None:
    for direction in ("ab", "ba"):
        bench.channel(direction, reversed_link=reversed_link,
                      skew=(skew or [0] * 18)[:bench.num_lanes])
    await bench.reset()
    await bench.wait_link_up()


async def check_link_status(bench: Bench, reversed_link: bool) -> None:
    identity = map_words(list(range(16)))
    expected_rx = map_words(rx_map(0, False, reversed_link, bench.num_lanes))
    for name in ("a", "b"):
        status = await bench.read(name, regs.STATUS)
        assert bool(status & regs.STATUS_RX_REVERSED) == reversed_link, f"{name} STATUS {status:#x}"
        half = regs.STATUS_TX_HALF | regs.STATUS_RX_HALF
        assert not status & half, f"{name} STATUS {status:#x}"
        assert status & regs.STATUS_RX_FLIT and status & regs.STATUS_TX_FLIT
        assert await bench.read(name, regs.TX_MASK) == 0
        assert await bench.read(name, regs.RX_MASK) == 0
        for index in range(3):
            assert await bench.read(name, regs.TX_MAP0 + 4 * index) == identity[index]
            got = await bench.read(name, regs.RX_MAP0 + 4 * index)
            assert got == expected_rx[index], \
                f"{name} RX_MAP{index} {got:#x}, model {expected_rx[index]:#x}"


async def exchange_cells(bench: Bench, count: int = 12) -> None:
    for name in ("a", "b"):
        for cls in CLASSES if bench.ctrl_en else CLASSES[:2]:
            high = 200 if cls == "ctrl" else 1518
            for cell in random_cells(bench.rng, count, 1, high):
                bench.send(name, cls, cell)
    await bench.drain()
    bench.check()


async def check_capture(bench: Bench, direction: str, cycles: int = 256) -> dict:
    capture, mapping, flits = await bench.capture_flits(direction, cycles)
    kinds = check_flits(flits, capture, mapping, bench.num_lanes)
    bench.log.info("%s capture: %d flits, %d DATA, %d NOP", direction, len(flits), kinds["data"],
                   kinds["nop"])
    return kinds


@cocotb.test()
async def test_bring_up_straight_skewed(dut):
    bench = Bench(dut, seed=11)
    await bring_up(bench, reversed_link=False, skew=SKEW_SPREAD)
    await check_link_status(bench, False)
    await exchange_cells(bench)
    await check_capture(bench, "ab")
    await check_capture(bench, "ba")


@cocotb.test()
async def test_bring_up_reversed_skewed(dut):
    bench = Bench(dut, seed=12)
    await bring_up(bench, reversed_link=True, skew=list(reversed(SKEW_SPREAD)))
    await check_link_status(bench, True)
    await exchange_cells(bench)
    await check_capture(bench, "ab")


@cocotb.test()
async def test_all_ports_random_backpressure(dut):
    bench = Bench(dut, seed=21)
    await bring_up(bench, skew=SKEW_SPREAD)
    bench.backpressure(0.3)
    for name in ("a", "b"):
        for cell in random_cells(bench.rng, 60, 1, 700):
            bench.send(name, "cell0", cell)
        for cell in random_cells(bench.rng, 60, 1, 700):
            bench.send(name, "cell1", cell)
        for cell in random_cells(bench.rng, 80, 1, 100):
            bench.send(name, "ctrl", cell)
    await bench.drain(timeout=40000)
    bench.check()
    for name in ("a", "b"):
        assert await bench.read(name, regs.RX_REJECTED) == 0
        for index in range(3):
            assert await bench.read(name, regs.ING_ERR0 + 4 * index) == 0


@cocotb.test()
async def test_one_cell_port_alone(dut):
    bench = Bench(dut, seed=31)
    await bring_up(bench)
    others = bench.counter("b", "m", "cell0") + bench.counter("b", "m", "ctrl")
    bench.backpressure(0.2, names=("b",), classes=("cell1",))
    for cell in random_cells(bench.rng, 80, 1, 2000):
        bench.send("a", "cell1", cell)
    await bench.drain(timeout=40000)
    bench.check()
    assert bench.boards[("a", "cell1")].received_cells == 80
    assert bench.counter("b", "m", "cell0") + bench.counter("b", "m", "ctrl") == others


async def measure_utilization(bench: Bench, low: int, high: int, warmup: int = 1000,
                              window: int = 10000) -> float:
    """Cell bytes delivered at B per cycle of the window, over 64 bytes per cycle."""
    flags = [bench.keep_busy("a", cls, low, high, depth=12) for cls in ("cell0", "cell1")]
    await ClockCycles(bench.dut.clk, warmup)
    await ReadOnly()
    start = bench.counter("b", "m", "cell0") + bench.counter("b", "m", "cell1")
    await ClockCycles(bench.dut.clk, window)
    await ReadOnly()
    delivered = bench.counter("b", "m", "cell0") + bench.counter("b", "m", "cell1") - start
    await RisingEdge(bench.dut.clk)
    for flag in flags:
        flag["run"] = False
    return delivered / (window * LINK_BYTES_PER_CYCLE)


async def utilization_case(dut, seed: int, low: int, high: int) -> None:
    bench = Bench(dut, seed=seed)
    await bring_up(bench)
    utilization = await measure_utilization(bench, low, high)
    sample = random_cells(bench.rng, 2000, low, high)
    bench.log.info("utilization A to B at %d..%d byte cells: %.4f (model packing bound %.4f)",
                   low, high, utilization, packing_efficiency(sample))
    await check_capture(bench, "ab")
    await bench.drain(timeout=40000)
    bench.check()
    assert utilization >= 0.95, f"utilization {utilization:.4f}"


@cocotb.test()
async def test_utilization_65_byte_cells(dut):
    await utilization_case(dut, 41, 65, 65)


@cocotb.test()
async def test_utilization_random_cells(dut):
    await utilization_case(dut, 42, 64, 1518)


# Stages of the round trip that the channel taps cannot see: hand-off to beat 0 on the
# lanes at the sender (2), and at the receiver of the ack, beats 1 to 3 (3), PHY register
# and deskew (2), lane checks and remap (2), CRC verdict (2) and the ack taking effect (1).
HIDDEN_ROUND_TRIP_CYCLES = 12


async def round_trip_run(dut, delay_ab: int, delay_ba: int, seed: int) -> dict:
    bench = Bench(dut, seed=seed)
    bench.channel("ab", delay=delay_ab)
    bench.channel("ba", delay=delay_ba)
    await bench.reset()
    await bench.wait_link_up()
    flags = [bench.keep_busy("a", cls, 64, 1518, depth=12) for cls in ("cell0", "cell1")]
    await ClockCycles(dut.clk, 1000)
    start_bytes = bench.counter("b", "m", "cell0") + bench.counter("b", "m", "cell1")
    captures = await bench.capture_both(1024)
    delivered = bench.counter("b", "m", "cell0") + bench.counter("b", "m", "cell1") - start_bytes
    for flag in flags:
        flag["run"] = False
    (ab_capture, ab_map, ab_flits), (ba_capture, ba_map, ba_flits) = captures
    kinds = check_flits(ab_flits, ab_capture, ab_map, bench.num_lanes)
    check_flits(ba_flits, ba_capture, ba_map, bench.num_lanes)

    # For every DATA flit, the first B to A flit whose record acknowledges it
    trips = []
    for start, decoded in ab_flits:
        if decoded.flit.kind != KIND_DATA:
            continue
        seq = decoded.flit.seq
        for ack_start, ack_flit in ba_flits:
            record = ack_flit.usable_record()
            if ack_start >= start and record is not None and (record.ack - seq) % 256 < 128:
                trips.append(ack_start - start + delay_ba + HIDDEN_ROUND_TRIP_CYCLES)
                break
    assert len(trips) > 100, f"only {len(trips)} flits acknowledged in the capture"
    await bench.drain(timeout=40000)
    bench.check()
    return {"round_trip": max(trips), "nop": kinds["nop"], "data": kinds["data"],
            "utilization": delivered / ((1024 + 3) * LINK_BYTES_PER_CYCLE)}


@cocotb.test()
async def test_round_trip_128_cycles(dut):
    """Run the link at a round trip of exactly 128 cycles and look for NOPs.

    First the B to A delay is set so that the round trip, measured from the channel taps
    plus the stage latencies of the specification for the parts the taps cannot see, is
    128 cycles. The design may be faster than those stages, so the delay is then raised
    one cycle at a time until the 32-entry buffer first stalls. The last delay without a
    NOP is where the true round trip is exactly 128 cycles, and one cycle more must cost
    about one flit in 33.
    """
    delay_ab = 16
    delay_ba = 16
    result = None
    for attempt in range(5):
        result = await round_trip_run(dut, delay_ab, delay_ba, 51 + attempt)
        dut._log.info("channel delays %d and %d: specified round trip %d cycles, %d NOP in %d "
                      "flits", delay_ab, delay_ba, result["round_trip"], result["nop"],
                      result["nop"] + result["data"])
        if result["round_trip"] == 128:
            break
        delay_ba += 128 - result["round_trip"]
        assert 1 <= delay_ba <= 100, f"B to A delay {delay_ba} out of range"
    assert result["round_trip"] == 128, "no channel delay gave a 128-cycle round trip"
    assert result["nop"] == 0, f"{result['nop']} NOPs at a 128-cycle round trip"

    slack = 0
    while True:
        longer = await round_trip_run(dut, delay_ab, delay_ba + 1, 60 + slack)
        dut._log.info("channel delays %d and %d: specified round trip %d cycles, %d NOP in %d "
                      "flits, utilization %.4f", delay_ab, delay_ba + 1, longer["round_trip"],
                      longer["nop"], longer["nop"] + longer["data"], longer["utilization"])
        if longer["nop"]:
            break
        result = longer
        delay_ba += 1
        slack += 1
        assert slack <= 12, "no stall even 12 cycles past the specified round trip"
    dut._log.info("round trip of exactly 128 cycles at channel delays %d and %d, %d cycles "
                  "faster than the specified stages; utilization %.4f", delay_ab, delay_ba, slack,
                  result["utilization"])
    assert result["nop"] == 0
    assert result["utilization"] >= 0.95, f"utilization {result['utilization']:.4f}"
    flits = longer["nop"] + longer["data"]
    assert abs(longer["nop"] - flits / 33) <= 2, f"{longer['nop']} NOPs in {flits} flits at 129"


async def first_cycle_access(bench: Bench, names) -> None:
    """Drive every port of the named adapters in the first cycle after their reset."""
    dut = bench.dut
    cells = {}
    for name in names:
        for cls in CLASSES:
            width = 64 if cls != "ctrl" else 8
            cells[(name, cls)] = bench.rng.randbytes(width if bench.ctrl_en or cls != "ctrl" else 0)

    async def hold_until_taken(name: str, cls: str) -> bool:
        # The port counter tells when the beat was taken, and a beat taken twice shows up
        # as an unexpected cell
        counter = getattr(dut, f"{name}_s_{cls}_beats")
        start = int(counter.value)
        for _ in range(4000):
            await FallingEdge(dut.clk)
            if int(counter.value) > start:
                getattr(dut, f"{name}_s_{cls}_tvalid").value = 0
                return True
        return False

    await RisingEdge(dut.clk)
    for name in names:
        bench.sides[name].reset.value = 0
    await ClockCycles(dut.clk, 8)
    await FallingEdge(dut.clk)
    for name in names:
        for cls in CLASSES:
            for signal in ("tvalid", "tlast", "tuser"):
                value = str(getattr(dut, f"{name}_m_{cls}_{signal}").value)
                assert value == "0", f"{name}_m_{cls}_{signal} is {value} after reset"
    holders = {}
    for name in names:
        bench.sides[name].reset.value = 1
        for cls in CLASSES:
            data = cells[(name, cls)]
            if not data:
                continue
            getattr(dut, f"{name}_s_{cls}_tdata").value = int.from_bytes(data, "little")
            getattr(dut, f"{name}_s_{cls}_tkeep").value = (1 << len(data)) - 1
            getattr(dut, f"{name}_s_{cls}_tlast").value = 1
            getattr(dut, f"{name}_s_{cls}_tvalid").value = 1
            bench.boards[(name, cls)].sent(AxiStreamFrame(data))
            holders[(name, cls)] = cocotb.start_soon(hold_until_taken(name, cls))
            getattr(dut, f"{name}_m_{cls}_tready").value = 1
        getattr(dut, f"{name}_psel").value = 1
        getattr(dut, f"{name}_penable").value = 0
        getattr(dut, f"{name}_pwrite").value = 0
        getattr(dut, f"{name}_paddr").value = regs.ID
    await RisingEdge(dut.clk)
    for name in names:
        getattr(dut, f"{name}_penable").value = 1
    await RisingEdge(dut.clk)
    await ReadOnly()
    for name in names:
        assert int(getattr(dut, f"{name}_pready").value) == 1
        assert int(getattr(dut, f"{name}_pslverr").value) == 0
        value = int(getattr(dut, f"{name}_prdata").value)
        assert value == 0x4B443244, f"{name} ID read {value:#x} in the first cycle after reset"
    await FallingEdge(dut.clk)
    for name in names:
        getattr(dut, f"{name}_psel").value = 0
        getattr(dut, f"{name}_penable").value = 0
    pending = [key for key, holder in holders.items() if not await holder]
    assert not pending, f"first-cycle beats never accepted: {pending}"


@cocotb.test()
async def test_first_cycle_after_reset(dut):
    bench = Bench(dut, seed=71)
    await first_cycle_access(bench, ("a", "b"))
    await bench.wait_link_up()
    await bench.drain()
    bench.check()
    await exchange_cells(bench, 4)


@cocotb.test()
async def test_first_cycle_after_reset_of_a(dut):
    bench = Bench(dut, seed=72)
    await bring_up(bench)
    await exchange_cells(bench, 4)
    await first_cycle_access(bench, ("a",))
    await bench.wait_link_up()
    await bench.drain()
    bench.check()
    await exchange_cells(bench, 4)


@cocotb.test()
async def test_first_cycle_after_reset_of_b(dut):
    bench = Bench(dut, seed=73)
    await bring_up(bench)
    await exchange_cells(bench, 4)
    await first_cycle_access(bench, ("b",))
    await bench.wait_link_up()
    await bench.drain()
    bench.check()
    await exchange_cells(bench, 4)


@cocotb.test()
async def test_control_latency(dut):
    bench = Bench(dut, seed=61)
    await bring_up(bench)
    flags = [bench.keep_busy("a", cls, 64, 1518, depth=12) for cls in ("cell0", "cell1")]
    await ClockCycles(dut.clk, 1000)
    dut.ab_latency_clear.value = 1
    await RisingEdge(dut.clk)
    dut.ab_latency_clear.value = 0
    for _ in range(100):
        bench.send("a", "ctrl", bench.rng.randbytes(bench.rng.randint(8, 64)))
        await ClockCycles(dut.clk, bench.rng.randint(30, 50))
    for flag in flags:
        flag["run"] = False
    await bench.drain(timeout=40000)
    bench.check()
    count = int(dut.ab_latency_count.value)
    worst = int(dut.ab_latency_max.value)
    mean = int(dut.ab_latency_total.value) / max(count, 1)
    dut._log.info("control latency over %d messages: worst %d cycles, mean %.1f", count, worst,
                  mean)
    assert count == 100, f"latency measured for {count} of 100 messages"
    assert worst <= 48, f"control latency {worst} cycles"


@cocotb.test()
async def test_wire_format_matches_model(dut):
    """Decode A's flits from the lanes and rebuild each class stream with the model."""
    bench = Bench(dut, seed=13)
    await bring_up(bench, skew=SKEW_SPREAD)
    sent = {cls: [] for cls in CLASSES}
    for cls in CLASSES:
        high = 100 if cls == "ctrl" else 700
        count = 40 if cls == "ctrl" else 30
        for cell in random_cells(bench.rng, count, 1, high):
            sent[cls].append(cell)
            bench.send("a", cls, cell)
    capture, mapping, flits = await bench.capture_flits("ab", 1024)
    check_flits(flits, capture, mapping, bench.num_lanes)
    receiver = RetryRx()
    realigners = {index: Realigner(index) for index in range(3)}
    for _, decoded in flits:
        if receiver.receive(decoded) != "delivered":
            continue
        for desc, body in decoded.flit.slots:
            if desc.valid:
                assert desc.cls in realigners, f"slot of class {desc.cls}"
                realigners[desc.cls].push(desc, body)
    assert receiver.naks_opened == 0
    for index, cls in enumerate(CLASSES):
        realigner = realigners[index]
        assert not realigner.errors, realigner.errors[:5]
        assert realigner.cells == sent[cls], f"{cls}: {len(realigner.cells)} cells rebuilt"
        assert not realigner.current, f"{cls}: {len(realigner.current)} bytes after the last end"
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_control_port_alone_at_full_rate(dut):
    """With nothing else on the link, the 64-bit control egress is the narrowest point, so
    back-to-back 64-byte messages must leave B at close to 8 bytes a cycle."""
    bench = Bench(dut, seed=902)
    await bring_up(bench)
    for _ in range(400):
        bench.send("a", "ctrl", bench.rng.randbytes(64))
    start = int(dut.cycle.value)
    while bench.counter("b", "m", "ctrl") < 4096:
        await RisingEdge(dut.clk)
        assert int(dut.cycle.value) - start < 5000, "control messages do not reach B"
    await ReadOnly()
    begin = bench.counter("b", "m", "ctrl")
    window = 1000
    await ClockCycles(dut.clk, window)
    await ReadOnly()
    rate = (bench.counter("b", "m", "ctrl") - begin) / window
    await RisingEdge(dut.clk)
    dut._log.info("control port alone: %.3f bytes a cycle at B's egress", rate)
    await bench.drain()
    bench.check()
    assert bench.boards[("a", "ctrl")].received_cells == 400
    assert rate >= 0.9 * 8, f"control egress at {rate:.3f} bytes a cycle"
