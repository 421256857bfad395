"""Spare repair, both spares with reversal, the third lane and a class whose credits stop."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import kor_regs as regs
from kor_env import Bench
from kor_flit import BEATS, KIND_DATA, MSG_MAP_REQ, decode_words
from kor_lanes import gather_flit, is_training_word, map_fn, rx_map
from kor_link import weight_shares
from kor_regs import map_words
from kor_repair import FLIT_MOD, MapTaker, late_switch
from kor_wire import Wire
from test_link import SKEW_SPREAD, bring_up

INT_ACK_NEEDED = 1 << 2
INT_SWITCHED = 1 << 3
INT_THRESHOLD = 1 << 5
REPAIR_LIMIT = 4000


def saturate(bench: Bench, name: str):
    return [bench.keep_busy(name, cls, 64, 1518, depth=12) for cls in ("cell0", "cell1")]


def stop(flags) -> None:
    for flag in flags:
        flag["run"] = False


async def wait_irq(bench: Bench, name: str, timeout: int) -> int:
    irq = getattr(bench.dut, f"{name}_irq")
    start = int(bench.dut.cycle.value)
    while not int(irq.value):
        await FallingEdge(bench.dut.clk)
        assert int(bench.dut.cycle.value) - start < timeout, f"no interrupt from {name}"
    return int(bench.dut.cycle.value)


async def next_delivery(bench: Bench, name: str, timeout: int) -> int:
    start_bytes = bench.counter(name, "m", "cell0") + bench.counter(name, "m", "cell1")
    start = int(bench.dut.cycle.value)
    while bench.counter(name, "m", "cell0") + bench.counter(name, "m", "cell1") == start_bytes:
        await FallingEdge(bench.dut.clk)
        assert int(bench.dut.cycle.value) - start < timeout, f"no delivery at {name}"
    return int(bench.dut.cycle.value)


async def repair_lane(bench: Bench, wire: int) -> int:
    """Kill one wire of A to B under traffic and return the repair time in cycles."""
    await bench.write("b", regs.INT_STATUS, 0x1FF)
    await bench.write("b", regs.INT_ENABLE, INT_THRESHOLD)
    mask = bench.dut.ab_dead_mask
    bench.channel("ab", dead=int(mask.value) | 1 << wire)
    event = await wait_irq(bench, "b", 2000)
    await bench.write("b", regs.INT_ENABLE, INT_SWITCHED)
    await bench.write("b", regs.INT_STATUS, INT_THRESHOLD)
    await wait_irq(bench, "b", REPAIR_LIMIT)
    resumed = await next_delivery(bench, "b", REPAIR_LIMIT)
    await bench.write("b", regs.INT_ENABLE, 0)
    return resumed - event


async def check_maps(bench: Bench, failed: int, half: bool, reversed_link: bool) -> None:
    tx_words = map_words(map_fn(failed, half, bench.num_lanes))
    rx_words = map_words(rx_map(failed, half, reversed_link, bench.num_lanes))
    assert await bench.read("a", regs.TX_MASK) == failed
    assert await bench.read("b", regs.RX_MASK) == failed
    for index in range(3):
        got = await bench.read("a", regs.TX_MAP0 + 4 * index)
        assert got == tx_words[index], f"A TX_MAP{index} {got:#x}, model {tx_words[index]:#x}"
        got = await bench.read("b", regs.RX_MAP0 + 4 * index)
        assert got == rx_words[index], f"B RX_MAP{index} {got:#x}, model {rx_words[index]:#x}"


@cocotb.test()
async def test_spare_repair_dead_lane(dut):
    bench = Bench(dut, seed=201)
    await bring_up(bench)
    flags = saturate(bench, "a") + saturate(bench, "b")
    await ClockCycles(dut.clk, 500)
    repair = await repair_lane(bench, 5)
    dut._log.info("lane 5 dead: traffic on the spare %d cycles after the threshold event", repair)
    await ClockCycles(dut.clk, 500)
    stop(flags)
    await bench.drain(timeout=40000)
    bench.check()
    await check_maps(bench, 1 << 5, False, False)
    for name in ("a", "b"):
        assert await bench.read(name, regs.RETRAINS) == 0, f"{name} retrained"
    assert repair <= REPAIR_LIMIT


@cocotb.test()
async def test_reversal_with_both_spares(dut):
    bench = Bench(dut, seed=202)
    await bring_up(bench, reversed_link=True, skew=SKEW_SPREAD)
    flags = saturate(bench, "a")
    await ClockCycles(dut.clk, 300)
    first = await repair_lane(bench, 2)
    await ClockCycles(dut.clk, 300)
    second = await repair_lane(bench, 9)
    dut._log.info("reversed link, lanes 2 and 9 dead: repairs took %d and %d cycles", first, second)
    await ClockCycles(dut.clk, 500)
    stop(flags)
    await bench.drain(timeout=40000)
    bench.check()
    await check_maps(bench, 1 << 2 | 1 << 9, False, True)
    for name in ("a", "b"):
        assert await bench.read(name, regs.RETRAINS) == 0, f"{name} retrained"
    assert first <= REPAIR_LIMIT and second <= REPAIR_LIMIT


@cocotb.test()
async def test_third_lane_waits_for_ack(dut):
    bench = Bench(dut, seed=203)
    await bring_up(bench)
    flags = saturate(bench, "a") + saturate(bench, "b")
    await ClockCycles(dut.clk, 300)
    await repair_lane(bench, 3)
    await repair_lane(bench, 9)
    await ClockCycles(dut.clk, 300)

    # The third dead lane needs half width, which waits for the acknowledgement
    await bench.write("b", regs.INT_STATUS, 0x1FF)
    await bench.write("b", regs.INT_ENABLE, INT_ACK_NEEDED)
    bench.channel("ab", dead=1 << 3 | 1 << 9 | 1 << 12)
    await wait_irq(bench, "b", 4000)
    status = await bench.read("b", regs.STATUS)
    assert status & regs.STATUS_ACK_PENDING, f"B STATUS {status:#x}"
    await ClockCycles(dut.clk, 200)
    stalled_ab = bench.counter("b", "m", "cell0") + bench.counter("b", "m", "cell1")
    reverse = bench.counter("a", "m", "cell0") + bench.counter("a", "m", "cell1")
    await ClockCycles(dut.clk, 2000)
    moved_ab = bench.counter("b", "m", "cell0") + bench.counter("b", "m", "cell1") - stalled_ab
    reverse_rate = (bench.counter("a", "m", "cell0") + bench.counter("a", "m", "cell1")
                    - reverse) / (2000 * 64)
    dut._log.info("waiting for the acknowledgement: %d bytes A to B, B to A at %.4f of the link",
                  moved_ab, reverse_rate)
    assert moved_ab == 0, f"{moved_ab} bytes crossed a direction with a dead lane and no spare"
    assert reverse_rate >= 0.95, f"reverse direction at {reverse_rate:.4f} while waiting"
    for name in ("a", "b"):
        assert await bench.read(name, regs.RETRAINS) == 0, f"{name} retrained while waiting"

    # Acknowledge, then run at half width
    await bench.write("b", regs.INT_ENABLE, 0)
    await bench.write("b", regs.MGMT_ACK, 1)
    await next_delivery(bench, "b", 4000)
    await ClockCycles(dut.clk, 1000)
    stop(flags)
    await bench.drain(timeout=60000)
    bench.check()
    failed = 1 << 3 | 1 << 9 | 1 << 12
    await check_maps(bench, failed, True, False)
    assert await bench.read("a", regs.STATUS) & regs.STATUS_TX_HALF
    assert await bench.read("b", regs.STATUS) & regs.STATUS_RX_HALF
    assert not await bench.read("b", regs.STATUS) & regs.STATUS_ACK_PENDING
    capture, mapping, flits = await bench.capture_flits("ab", 256, failed, True)
    assert flits and all(decoded.accepted for _, decoded in flits), "half-width flits on the lanes"


@cocotb.test()
async def test_stalled_class_leaves_full_share(dut):
    bench = Bench(dut, seed=204)
    await bring_up(bench)
    bench.sides["b"].sinks["cell1"].pause = True
    flags = saturate(bench, "a")
    await ClockCycles(dut.clk, 2000)
    start = bench.counter("b", "m", "cell0")
    await ClockCycles(dut.clk, 4000)
    rate = (bench.counter("b", "m", "cell0") - start) / (4000 * 64)
    dut._log.info("cell 1 stalled at the egress: cell 0 gets %.4f of the link", rate)
    stop(flags)
    bench.sides["b"].sinks["cell1"].pause = False
    await bench.drain(timeout=60000)
    bench.check()
    assert rate >= 0.95, f"cell 0 at {rate:.4f} of the link while cell 1 has no credit"


@cocotb.test()
async def test_repairs_in_both_directions(dut):
    """Marginal lanes in both directions: each MAP_REQ rides the other, still healthy, direction."""
    bench = Bench(dut, seed=205)
    await bring_up(bench)
    flags = saturate(bench, "a") + saturate(bench, "b")
    await ClockCycles(dut.clk, 500)
    for name in ("a", "b"):
        await bench.write(name, regs.INT_STATUS, 0x1FF)
    rates = [0.0] * bench.num_lanes
    rates[7] = 0.02
    bench.channel("ab", ber=rates, seed=0xA11CE)
    rates = [0.0] * bench.num_lanes
    rates[11] = 0.02
    bench.channel("ba", ber=rates, seed=0xB0B)
    await ClockCycles(dut.clk, 6000)
    stop(flags)
    await bench.drain(timeout=40000)
    bench.check()
    assert await bench.read("a", regs.TX_MASK) == 1 << 7
    assert await bench.read("b", regs.RX_MASK) == 1 << 7
    assert await bench.read("b", regs.TX_MASK) == 1 << 11
    assert await bench.read("a", regs.RX_MASK) == 1 << 11
    for name in ("a", "b"):
        assert await bench.read(name, regs.RETRAINS) == 0, f"{name} retrained"
        assert await bench.read(name, regs.INT_STATUS) & INT_SWITCHED


@cocotb.test()
async def test_dead_lanes_in_both_directions(dut):
    """With every flit rejected both ways no MAP_REQ can be accepted, so the link must
    recover through a warm retrain that applies the requested masks, losing nothing."""
    bench = Bench(dut, seed=211)
    await bring_up(bench)
    flags = saturate(bench, "a") + saturate(bench, "b")
    await ClockCycles(dut.clk, 500)
    bench.channel("ab", dead=1 << 7)
    bench.channel("ba", dead=1 << 11)
    await ClockCycles(dut.clk, 4000)
    stop(flags)
    await bench.drain(timeout=40000)
    bench.check()
    retrains = [await bench.read(name, regs.RETRAINS) for name in ("a", "b")]
    dut._log.info("dead lanes both ways: retrains %s", retrains)
    assert await bench.read("a", regs.TX_MASK) == 1 << 7
    assert await bench.read("b", regs.RX_MASK) == 1 << 7
    assert await bench.read("b", regs.TX_MASK) == 1 << 11
    assert await bench.read("a", regs.RX_MASK) == 1 << 11


@cocotb.test()
async def test_fairness_weights(dut):
    bench = Bench(dut, seed=206)
    await bring_up(bench)
    weights = (3, 1)
    await bench.write("a", regs.WEIGHT, weights[0] | weights[1] << 8)
    await bench.write("a", regs.BUCKET_RATE, 0x0400)
    flags = saturate(bench, "a")
    flags.append(bench.keep_busy("a", "ctrl", 64, 64, depth=4))
    await ClockCycles(dut.clk, 1000)
    start = [bench.counter("b", "m", cls) for cls in ("cell0", "cell1")]
    await ClockCycles(dut.clk, 40000)
    slots = [(bench.counter("b", "m", cls) - begin) / 64
             for cls, begin in zip(("cell0", "cell1"), start)]
    stop(flags)
    shares = [count / sum(slots) for count in slots]
    targets = weight_shares(*weights)
    dut._log.info("weights %s over 10,000 flits: cell slot shares %.4f and %.4f, targets %.4f and "
                  "%.4f", weights, shares[0], shares[1], targets[0], targets[1])
    await bench.drain(timeout=60000)
    bench.check()
    for share, target in zip(shares, targets):
        assert abs(share - target) <= 0.02 * target, f"share {share:.4f} against {target:.4f}"


@cocotb.test()
async def test_marginal_lane_swapped_for_spare(dut):
    bench = Bench(dut, seed=207)
    await bring_up(bench)
    flags = saturate(bench, "a")
    await ClockCycles(dut.clk, 500)
    await bench.write("b", regs.INT_STATUS, 0x1FF)
    rates = [0.0] * bench.num_lanes
    rates[10] = 0.02
    bench.channel("ab", ber=rates, seed=0xBEEF)
    await ClockCycles(dut.clk, 6000)
    stop(flags)
    await bench.drain(timeout=40000)
    bench.check()
    status = await bench.read("b", regs.INT_STATUS)
    assert status & INT_THRESHOLD and status & INT_SWITCHED, f"B INT_STATUS {status:#x}"
    await check_maps(bench, 1 << 10, False, False)
    for name in ("a", "b"):
        assert await bench.read(name, regs.RETRAINS) == 0, f"{name} retrained"


@cocotb.test()
async def test_lane_without_lock_at_training(dut):
    bench = Bench(dut, seed=208)
    for direction in ("ab", "ba"):
        bench.channel(direction, skew=SKEW_SPREAD[:bench.num_lanes])
    bench.channel("ab", lock_loss=1 << 4)
    await bench.reset()
    await bench.wait_link_up()
    await check_maps(bench, 1 << 4, False, False)
    errors = await bench.read("b", regs.LANE_ERR0 + 4 * 4)
    assert errors > 0, "no lifetime errors on a lane without lock"
    flags = saturate(bench, "a")
    await ClockCycles(dut.clk, 1000)
    stop(flags)
    await bench.drain(timeout=40000)
    bench.check()


async def switch_flit_cycle(bench: Bench, timeout: int = 3000) -> tuple[int, int]:
    """Wait for B's MAP_REQ on the lanes and return its switch flit and the harness cycle
    in which beat 0 of that flit leaves A."""
    start = int(bench.dut.cycle.value)
    switch = None
    while switch is None:
        assert int(bench.dut.cycle.value) - start < timeout, "no MAP_REQ seen"
        _, _, flits = await bench.capture_flits("ba", 64)
        for _, decoded in flits:
            message = decoded.flit.sideband
            if decoded.accepted and message.msg_type == MSG_MAP_REQ:
                switch = message.switch_flit
                break

    # Capture index i holds the word of harness cycle capture_start + 1 + i
    _, _, flits = await bench.capture_flits("ab", 64)
    offset, decoded = flits[0]
    first_cycle = int(bench.dut.ab_capture_start.value) + 1 + offset
    distance = (switch - decoded.flit.flit_count) & 0xFFFF
    assert 0 < distance < 0x8000, f"switch flit {switch} already passed"
    return switch, first_cycle + 4 * distance


@cocotb.test()
async def test_burst_on_switch_flit(dut):
    bench = Bench(dut, seed=209)
    await bring_up(bench)
    flags = saturate(bench, "a")
    await ClockCycles(dut.clk, 500)
    bench.channel("ab", dead=1 << 5)
    switch, switch_cycle = await switch_flit_cycle(bench)
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        now = int(dut.cycle.value)
        assert now < switch_cycle, "missed the switch flit"
        if now == switch_cycle - 1:
            break
    await FallingEdge(dut.clk)
    bench.burst("ab", 0b111 << 12, 4)
    dut.ab_capture_cycles.value = 8
    dut.ab_capture_go.value = 1 - int(dut.ab_capture_go.value)
    dut._log.info("burst over wires 12 to 14 on switch flit %d, cycles %d to %d", switch,
                  switch_cycle, switch_cycle + 3)
    await ClockCycles(dut.clk, 12)

    # The capture must show flit N on the new map with exactly the burst lanes failing.
    # Wires 12 to 14 carry logical lanes 11 to 13 once lane 5 is out, away from the header.
    capture = bench._read_capture("ab", 8)
    words = gather_flit(capture[:4], map_fn(1 << 5, False, bench.num_lanes), False)
    decoded = decode_words(words)
    assert decoded.flit.flit_count == switch, f"flit {decoded.flit.flit_count} under the burst"
    assert [lane for lane, good in enumerate(decoded.lane_ok) if not good] == [11, 12, 13]
    await ClockCycles(dut.clk, 2000)
    stop(flags)
    await bench.drain(timeout=40000)
    bench.check()
    await check_maps(bench, 1 << 5, False, False)
    for name in ("a", "b"):
        assert await bench.read(name, regs.RETRAINS) == 0, f"{name} retrained"


@cocotb.test()
async def test_late_width_change_request(dut):
    """Jam B to A until just before B's switch flit, so the half-width MAP_REQ reaches A late."""
    bench = Bench(dut, seed=210)
    await bring_up(bench)
    flags = saturate(bench, "a") + saturate(bench, "b")
    await ClockCycles(dut.clk, 300)
    await repair_lane(bench, 3)
    await repair_lane(bench, 9)
    await bench.write("b", regs.INT_STATUS, 0x1FF)
    await bench.write("b", regs.INT_ENABLE, INT_ACK_NEEDED)
    bench.channel("ab", dead=1 << 3 | 1 << 9 | 1 << 12)
    await wait_irq(bench, "b", 4000)
    await bench.write("b", regs.INT_ENABLE, 0)

    # Wires 10 to 15 fail every B to A flit, while its header lanes stay readable
    await bench.write("a", regs.RETRAIN_LIMIT, 1000)
    bench.burst("ba", 0b111111 << 10, 0xFFFF)
    await bench.write("b", regs.MGMT_ACK, 1)
    switch = None
    while switch is None:
        _, _, flits = await bench.capture_flits("ba", 64)
        for _, decoded in flits:
            message = decoded.flit.sideband
            if message.msg_type == MSG_MAP_REQ and message.half:
                switch = message.switch_flit
    _, _, flits = await bench.capture_flits("ab", 64, 1 << 3 | 1 << 9)
    offset, decoded = flits[0]
    first_cycle = int(dut.ab_capture_start.value) + 1 + offset
    arrival = first_cycle + 4 * ((switch - decoded.flit.flit_count) & 0xFFFF) + 16
    while int(dut.cycle.value) < arrival - 12:
        await RisingEdge(dut.clk)
    bench.burst("ba", 0, 0)
    _, _, flits = await bench.capture_flits("ba", 64)
    late = [decoded for _, decoded in flits
            if decoded.accepted and decoded.flit.sideband.msg_type == MSG_MAP_REQ]
    dut._log.info("switch flit %d; %d MAP_REQ flits got through after the jam", switch, len(late))
    assert late, "no MAP_REQ got through after the jam"

    await ClockCycles(dut.clk, 4000)
    stop(flags)
    await bench.drain(timeout=60000)
    bench.check()
    failed = 1 << 3 | 1 << 9 | 1 << 12
    await check_maps(bench, failed, True, False)
    assert await bench.read("a", regs.STATUS) & regs.STATUS_TX_HALF
    assert await bench.read("b", regs.STATUS) & regs.STATUS_RX_HALF


# A map acknowledgement takes one trip back through A, well inside the 128-cycle round trip
MAP_ACK_LIMIT = 128


@cocotb.test()
async def test_map_request_answered_in_time(dut):
    """Wire 5 dies under saturation. A's link records, read from flits that B rejects,
    must carry the map acknowledgement of B's MAP_REQ within one round trip."""
    bench = Bench(dut, seed=903)
    await bring_up(bench)
    flags = saturate(bench, "a") + saturate(bench, "b")
    await ClockCycles(dut.clk, 300)
    await bench.write("b", regs.INT_STATUS, 0x1FF)
    await bench.write("b", regs.INT_ENABLE, INT_THRESHOLD)
    bench.channel("ab", dead=1 << 5)
    await wait_irq(bench, "b", 2000)
    (_, _, ab_flits), (_, _, ba_flits) = await bench.capture_both(1000)
    requests = [(start, decoded.flit.sideband) for start, decoded in ba_flits
                if decoded.accepted and decoded.flit.sideband.msg_type == MSG_MAP_REQ]
    assert requests, "no MAP_REQ from B in the capture"
    first, message = requests[0]
    answers = [start for start, decoded in ab_flits
               if start > first and (record := decoded.usable_record()) is not None
               and record.map_ack_valid and record.map_ack_id == message.req_id]
    dut._log.info("MAP_REQ %d (mask %#x, switch flit %d) first at capture cycle %d; first "
                  "answer at %s", message.req_id, message.mask, message.switch_flit, first,
                  answers[:1])
    stop(flags)
    await bench.drain(timeout=40000)
    bench.check()
    assert message.mask == 1 << 5 and not message.half, f"MAP_REQ {message}"
    assert answers, f"A never acknowledged MAP_REQ {message.req_id}"
    assert answers[0] - first <= MAP_ACK_LIMIT, \
        f"answer {answers[0] - first} cycles after the request"
    await check_maps(bench, 1 << 5, False, False)


def map_acks(flits) -> list[tuple[int, int]]:
    return [(decoded.flit.record.map_ack_valid, decoded.flit.record.map_ack_id)
            for _, decoded in flits if decoded.accepted]


@cocotb.test()
async def test_map_ack_cleared_by_training(dut):
    """After a spare repair A acknowledges B's MAP_REQ in every link record. A warm
    retrain must end that, so the first records after link-up carry no acknowledgement."""
    bench = Bench(dut, seed=905)
    await bring_up(bench)
    flags = saturate(bench, "a") + saturate(bench, "b")
    await ClockCycles(dut.clk, 300)
    await repair_lane(bench, 5)
    await ClockCycles(dut.clk, 200)
    _, _, flits = await bench.capture_flits("ab", 400, failed=1 << 5)
    before = map_acks(flits)
    assert len(before) >= 50, f"only {len(before)} accepted A to B flits before the retrain"
    assert all(valid for valid, _ in before), f"A to B records before the retrain {before}"
    assert len(set(before)) == 1, f"map acknowledgement ids before the retrain {set(before)}"

    # Warm retrain by command on A, the dead wire stays dead
    await bench.write("a", regs.RETRAINS, 0)
    await bench.write("a", regs.CTRL, 0x3)
    start = int(dut.cycle.value)
    while await bench.read("a", regs.RETRAINS) == 0:
        assert int(dut.cycle.value) - start < 400, "A did not retrain"
    await ClockCycles(dut.clk, 64)
    await bench.wait_link_up(timeout=20000)
    _, _, flits = await bench.capture_flits("ab", 400, failed=1 << 5)
    after = map_acks(flits)
    dut._log.info("map acknowledgement %s in %d records before the retrain, %d records "
                  "after it with the flag set", before[0], len(before),
                  sum(valid for valid, _ in after))
    assert len(after) >= 50, f"only {len(after)} accepted A to B flits after the retrain"
    assert not any(valid for valid, _ in after), \
        f"A still acknowledges after training: {[ack for ack in after if ack[0]][:4]}"

    stop(flags)
    await bench.drain(timeout=60000)
    bench.check()
    await check_maps(bench, 1 << 5, False, False)
    for name in ("a", "b"):
        assert await bench.read(name, regs.DROPPED) == 0, f"{name} dropped flits"


@cocotb.test()
async def test_half_width_switch_on_clean_channel(dut):
    """Both spares in use, then a short burst on wire 12 asks for half width. After
    MGMT_ACK both ends switch at the same flit, so a clean channel rejects no flit."""
    bench = Bench(dut, seed=904)
    await bring_up(bench)
    flags = saturate(bench, "a") + saturate(bench, "b")
    await ClockCycles(dut.clk, 300)
    await repair_lane(bench, 3)
    await repair_lane(bench, 9)
    await ClockCycles(dut.clk, 300)

    # The burst pushes wire 12 over its threshold, and the wire is clean after it
    await bench.write("b", regs.INT_STATUS, 0x1FF)
    await bench.write("b", regs.INT_ENABLE, INT_ACK_NEEDED)
    bench.burst("ab", 1 << 12, 64)
    await wait_irq(bench, "b", 4000)
    status = await bench.read("b", regs.STATUS)
    assert status & regs.STATUS_ACK_PENDING, f"B STATUS {status:#x}"
    await ClockCycles(dut.clk, 200)
    await bench.write("b", regs.RX_REJECTED, 0)
    await bench.write("b", regs.INT_STATUS, 0x1FF)
    await bench.write("b", regs.INT_ENABLE, INT_SWITCHED)
    await bench.write("b", regs.MGMT_ACK, 1)
    await wait_irq(bench, "b", 4000)
    await bench.write("b", regs.INT_ENABLE, 0)
    await ClockCycles(dut.clk, 1000)
    rejected = await bench.read("b", regs.RX_REJECTED)
    status = await bench.read("b", regs.STATUS)
    dut._log.info("half-width switch on a clean channel: %d flits rejected, B STATUS %#x",
                  rejected, status)
    stop(flags)
    await bench.drain(timeout=40000)
    bench.check()
    failed = 1 << 3 | 1 << 9 | 1 << 12
    await check_maps(bench, failed, True, False)
    assert status & regs.STATUS_RX_HALF, f"B STATUS {status:#x}"
    assert rejected == 0, f"{rejected} flits rejected across the switch"
    for name in ("a", "b"):
        assert await bench.read(name, regs.RETRAINS) == 0, f"{name} retrained"


@cocotb.test()
async def test_third_lane_on_record_copy_b(dut):
    """With lanes 3 and 9 replaced, wire 8 carries logical lane 7, so a dead wire 8 spoils
    copy B of every A to B link record. B must read acks and credits from copy A while
    it waits for MGMT_ACK, so B to A keeps its full rate."""
    bench = Bench(dut, seed=212)
    await bring_up(bench)
    flags = saturate(bench, "a") + saturate(bench, "b")
    await ClockCycles(dut.clk, 300)
    await repair_lane(bench, 3)
    await repair_lane(bench, 9)
    await ClockCycles(dut.clk, 300)
    await bench.write("b", regs.INT_STATUS, 0x1FF)
    await bench.write("b", regs.INT_ENABLE, INT_ACK_NEEDED)
    failed = 1 << 3 | 1 << 9 | 1 << 8
    bench.channel("ab", dead=failed)
    await wait_irq(bench, "b", 4000)
    await bench.write("b", regs.INT_ENABLE, 0)
    await ClockCycles(dut.clk, 200)
    reverse = bench.counter("a", "m", "cell0") + bench.counter("a", "m", "cell1")
    await ClockCycles(dut.clk, 2000)
    rate = (bench.counter("a", "m", "cell0") + bench.counter("a", "m", "cell1")
            - reverse) / (2000 * 64)
    dut._log.info("dead wire 8 while waiting for the acknowledgement: B to A at %.4f of the "
                  "link", rate)
    assert rate >= 0.95, f"B to A at {rate:.4f} of the link while waiting"
    await bench.write("b", regs.MGMT_ACK, 1)
    await next_delivery(bench, "b", 4000)
    await ClockCycles(dut.clk, 1000)
    stop(flags)
    await bench.drain(timeout=60000)
    bench.check()
    await check_maps(bench, failed, True, False)
    for name in ("a", "b"):
        assert await bench.read(name, regs.RETRAINS) == 0, f"{name} retrained"


async def log_repair_interrupts(bench: Bench, name: str, switches: int, timeout: int):
    """Stamp each threshold and switch interrupt of one side, clearing it as it is read,
    until the given number of switches or the timeout. Returns (cycle, bits, RX_MASK).
    An event set between the read and the clear is lost, and shows up as a missing count."""
    irq = getattr(bench.dut, f"{name}_irq")
    events = []
    start = int(bench.dut.cycle.value)
    while sum(1 for _, bits, _ in events if bits & INT_SWITCHED) < switches:
        await RisingEdge(bench.dut.clk)
        cycle = int(bench.dut.cycle.value)
        if cycle - start >= timeout:
            break
        if not int(irq.value):
            continue
        bits = await bench.read(name, regs.INT_STATUS) & (INT_THRESHOLD | INT_SWITCHED)
        if not bits:
            continue
        await bench.write(name, regs.INT_STATUS, bits)
        mask = await bench.read(name, regs.RX_MASK) if bits & INT_SWITCHED else None
        events.append((cycle, bits, mask))
    return events


def watch_deliveries(bench: Bench, name: str):
    """Record every cycle in which a cell egress port of one side delivers bytes."""
    cycles = []
    flag = {"run": True}

    async def watcher():
        last = bench.counter(name, "m", "cell0") + bench.counter(name, "m", "cell1")
        while flag["run"]:
            await RisingEdge(bench.dut.clk)
            now = bench.counter(name, "m", "cell0") + bench.counter(name, "m", "cell1")
            if now != last:
                cycles.append(int(bench.dut.cycle.value))
                last = now

    cocotb.start_soon(watcher())
    return cycles, flag


@cocotb.test()
async def test_two_lanes_cross_in_one_window(dut):
    """Wires 4 and 7 of A to B turn marginal together, so the second threshold event
    arrives while the first switch is pending. B must remember it and take the second
    spare after the first switch flit, without a retrain."""
    wires = (4, 7)
    lead = 128
    failed = 1 << wires[0] | 1 << wires[1]
    bench = Bench(dut, seed=213)
    await bring_up(bench)
    flags = saturate(bench, "a") + saturate(bench, "b")
    await ClockCycles(dut.clk, 500)
    deliveries, watching = watch_deliveries(bench, "b")

    # The two crossings are spread over a few hundred cycles, so we double LEAD to keep
    # the first switch pending long enough for the second event to land inside it
    await bench.write("b", regs.LEAD, lead)
    await bench.write("b", regs.INT_STATUS, 0x1FF)
    await bench.write("b", regs.INT_ENABLE, INT_THRESHOLD | INT_SWITCHED)

    # About one flit in ten fails on each wire, four words a flit
    rates = [0.0] * bench.num_lanes
    for wire in wires:
        rates[wire] = 1 - 0.9 ** 0.25
    bench.channel("ab", ber=rates, seed=(0x4747_0000 ^ cocotb.RANDOM_SEED) & (2**64 - 1))
    events = await log_repair_interrupts(bench, "b", 2, 4000 + 2 * REPAIR_LIMIT)
    await bench.write("b", regs.INT_ENABLE, 0)
    trace = ", ".join(f"{cycle}:{bits:#x}" + ("" if mask is None else f" mask {mask:#x}")
                      for cycle, bits, mask in events)
    thresholds = [cycle for cycle, bits, _ in events if bits & INT_THRESHOLD]
    switches = [(cycle, mask) for cycle, bits, mask in events if bits & INT_SWITCHED]
    assert len(thresholds) == 2, f"threshold interrupts at B: {trace}"
    if len(switches) < 2:
        mask = await bench.read("b", regs.RX_MASK)
        retrains = await bench.read("b", regs.RETRAINS)
        raise AssertionError(f"switches at B: {trace}, RX_MASK {mask:#x}, RETRAINS {retrains}")

    # The second event must land before the first switch, or the case was not made
    assert thresholds[1] < switches[0][0], f"stimulus missed the collision: {trace}"
    assert switches[0][1] in (1 << wires[0], 1 << wires[1]), f"first switch: {trace}"
    assert switches[1][1] == failed, f"second switch: {trace}"
    assert switches[1][0] - switches[0][0] >= 4 * lead - 16, \
        f"second lane switched less than LEAD flits after the first switch: {trace}"

    await ClockCycles(dut.clk, 1000)
    bench.channel("ab", ber=[0.0] * bench.num_lanes)
    repairs = []
    for event, (switched, _) in zip(thresholds, switches):
        resumed = next((cycle for cycle in deliveries if cycle > switched), None)
        assert resumed is not None, f"no delivery at B after the switch at {switched}"
        repairs.append(resumed - event)
    watching["run"] = False
    first = (switches[0][1] & -switches[0][1]).bit_length() - 1
    dut._log.info("wires %d and %d marginal: threshold events at %d and %d, switches at %d "
                  "(wire %d first) and %d, repair times %d and %d cycles", wires[0], wires[1],
                  thresholds[0], thresholds[1], switches[0][0], first, switches[1][0],
                  repairs[0], repairs[1])

    stop(flags)
    await bench.drain(timeout=40000)
    bench.check()
    await check_maps(bench, failed, False, False)
    tx_map = []
    for index in range(3):
        word = await bench.read("a", regs.TX_MAP0 + 4 * index)
        tx_map += [(word >> (5 * lane)) & 0x1F for lane in range(6)]
    in_use = set(tx_map[:16])
    assert {16, 17} <= in_use and not in_use & set(wires), f"A TX map {tx_map[:16]}"
    for name in ("a", "b"):
        assert await bench.read(name, regs.RETRAINS) == 0, f"{name} retrained"
    assert all(repair <= REPAIR_LIMIT for repair in repairs), f"repair times {repairs}"


# Channel delays of the switch flit sweep. A's RX completes a flit a fixed number of cycles
# after B hands it off plus the delay, so four delays in a row give every phase of that
# completion against A's hand-off. The sweep checks from the lanes that they did.
SWITCH_DELAYS = range(16, 24)
SWITCH_WIRE = 12
TRAINED_OUT = 1 << 3 | 1 << 9


async def map_request(bench: Bench, half: bool, timeout: int = 1000):
    """First MAP_REQ of the given width on B to A, and the cycle its flit entered the line."""
    start = int(bench.dut.cycle.value)
    while int(bench.dut.cycle.value) - start < timeout:
        _, _, flits = await bench.capture_flits("ba", 64)
        base = int(bench.dut.ba_capture_start.value) + 1
        for offset, decoded in flits:
            message = decoded.flit.sideband
            if decoded.accepted and message.msg_type == MSG_MAP_REQ and message.half == half:
                return message, base + offset
    raise AssertionError(f"no MAP_REQ from B within {timeout} cycles")


async def flit_start(bench: Bench, failed: int) -> tuple[int, int]:
    """Flit count and first cycle of an accepted A to B flit."""
    _, _, flits = await bench.capture_flits("ab", 64, failed)
    base = int(bench.dut.ab_capture_start.value) + 1
    offset, decoded = next((offset, decoded) for offset, decoded in flits if decoded.accepted)
    return decoded.flit.flit_count, base + offset


async def capture_from(bench: Bench, direction: str, first: int, cycles: int):
    """Capture the words of harness cycles first .. first + cycles - 1."""
    dut = bench.dut
    await FallingEdge(dut.clk)
    assert int(dut.cycle.value) < first - 1, f"capture of cycle {first} asked too late"
    while int(dut.cycle.value) < first - 1:
        await FallingEdge(dut.clk)
    capture = await bench.capture(direction, cycles)
    start = int(getattr(dut, f"{direction}_capture_start").value) + 1
    assert start == first, f"capture started at cycle {start}, not {first}"
    return capture


def flit_on(capture, index: int, mapping, half: bool):
    period = 8 if half else 4
    return decode_words(gather_flit(capture[index:index + period], mapping, half))


async def train_without(bench: Bench, delay: int, failed: int) -> None:
    """Reset both sides over a channel of the given delay, with the A to B wires in failed
    out of lock until the link is up."""
    for direction in ("ab", "ba"):
        bench.channel(direction, delay=delay)
    bench.channel("ab", lock_loss=failed)
    await bench.reset()
    await bench.wait_link_up()
    bench.channel("ab", lock_loss=0)
    assert await bench.read("a", regs.TX_MASK) == failed, "mask after training"


async def switch_case(bench: Bench, delay: int, half: bool) -> tuple[list[str], int]:
    """One spare or width switch requested by B over a channel of the given delay. Returns
    what went wrong and the phase of B's flits at A against A's own flits."""
    dut = bench.dut
    problems = []
    old = TRAINED_OUT if half else 0
    new = old | 1 << SWITCH_WIRE

    # Lanes 3 and 9 without lock at training use both spares, so wire 12 needs half width
    await train_without(bench, delay, old)
    flags = saturate(bench, "a") + saturate(bench, "b")
    await ClockCycles(dut.clk, 300)

    # A short burst on wire 12 takes it over its threshold, and the channel is clean after it
    await bench.write("b", regs.INT_STATUS, 0x1FF)
    await bench.write("b", regs.INT_ENABLE, INT_ACK_NEEDED if half else INT_THRESHOLD)
    bench.burst("ab", 1 << SWITCH_WIRE, 64)
    await wait_irq(bench, "b", 4000)
    await bench.write("b", regs.INT_ENABLE, 0)
    if half:
        assert await bench.read("b", regs.STATUS) & regs.STATUS_ACK_PENDING, "no ack pending"
        await ClockCycles(dut.clk, 200)
        await bench.write("b", regs.RX_REJECTED, 0)
        await bench.write("b", regs.NAKS, 0)
        await bench.write("b", regs.MGMT_ACK, 1)
    request, request_cycle = await map_request(bench, half)
    count, first = await flit_start(bench, old)
    switch = request.switch_flit
    switch_cycle = first + 4 * ((switch - count) & 0xFFFF)
    phase = (request_cycle + delay - first) % 4

    # The burst's losses have been replayed by now, while flit N has still to reach B
    if not half:
        await bench.write("b", regs.RX_REJECTED, 0)
        await bench.write("b", regs.NAKS, 0)
    assert int(dut.cycle.value) + 24 < switch_cycle, \
        f"flit N = {switch} leaves A at cycle {switch_cycle}, too soon to capture"
    assert request.mask == new, f"MAP_REQ {request}"

    # Flit N - 1 on the old map and flits N and N + 1 on the new one, read from the lanes
    old_map = map_fn(old, False, bench.num_lanes)
    new_map = map_fn(new, half, bench.num_lanes)
    period = 8 if half else 4
    capture = await capture_from(bench, "ab", switch_cycle - 4, 4 + 2 * period)
    before = flit_on(capture, 0, old_map, False)
    at_switch = flit_on(capture, 4, new_map, half)
    after = flit_on(capture, 4 + period, new_map, half)
    if not (before.accepted and before.flit.flit_count == (switch - 1) & 0xFFFF):
        problems.append(f"flit N - 1 = {switch - 1} not on the old map")
    if not (at_switch.accepted and at_switch.flit.flit_count == switch):
        seen = flit_on(capture, 4, old_map, False)
        problems.append(f"flit N = {switch} not on the new map" + (
            ", it left on the old map" if seen.accepted and seen.flit.flit_count == switch else ""))
    if not (after.accepted and after.flit.flit_count == (switch + 1) & 0xFFFF):
        problems.append(f"flit N + 1 = {switch + 1} not on the new map")

    await ClockCycles(dut.clk, 400)
    rejected = await bench.read("b", regs.RX_REJECTED)
    naks = await bench.read("b", regs.NAKS)
    retrains = [await bench.read(name, regs.RETRAINS) for name in ("a", "b")]
    if rejected or naks:
        problems.append(f"B rejected {rejected} flits and opened {naks} NAK epochs")
    if any(retrains):
        problems.append(f"RETRAINS {retrains}")
    stop(flags)
    await bench.drain(timeout=40000)
    bench.check()
    try:
        await check_maps(bench, new, half, False)
    except AssertionError as error:
        problems.append(f"maps after the switch: {error}")
    dut._log.info("delay %d, %s width request %s: phase %d, %s", delay,
                  "half" if half else "full", request, phase, problems or "flit N on the new map")
    return [f"delay {delay}: {problem}" for problem in problems], phase


async def switch_sweep(dut, seed: int, half: bool) -> None:
    bench = Bench(dut, seed=seed)
    assert bench.num_lanes == 18, "the case needs both spares"
    problems = []
    phases = set()
    for delay in SWITCH_DELAYS:
        found, phase = await switch_case(bench, delay, half)
        problems += found
        phases.add(phase)
    assert not problems, "\n".join(problems)
    assert phases == {0, 1, 2, 3}, f"phases of B's flits at A {sorted(phases)}"


@cocotb.test()
async def test_switch_flit_at_every_phase(dut):
    """B asks for a spare for wire 12 over channels of 16 to 23 cycles. A must send flit N
    as the first flit on the new map, so B rejects nothing and nobody retrains."""
    await switch_sweep(dut, 214, False)


@cocotb.test()
async def test_half_width_switch_at_every_phase(dut):
    """With both spares used at training, wire 12 needs half width after MGMT_ACK. Flit N
    must be the first 8-cycle flit on the new map at every phase, with no retrain."""
    await switch_sweep(dut, 215, True)


# Switch flit distance sweep. At a 16-cycle channel B's N is about LEAD - 14 flits past F
# at full width and LEAD - 7 at half width, so LEAD 4 to 22 runs from late requests whose N
# has passed, through D = 0 and 1, to requests in time. The second delay moves B's flits
# against A's hand-off.
LEAD_DELAYS = (16, 19)
LEADS = range(4, 23)
LEAD_THRESHOLD = 2
LEAD_BURST_FLITS = 3

# Lanes out at training, the wire that crosses the threshold, and the width before and
# after the switch. Wires 10, 12 and 14 out leave the low half whole, so wire 5 can be
# replaced at half width.
LEAD_KINDS = {
    "spare": (0, SWITCH_WIRE, False, False),
    "half-width spare": (1 << 10 | 1 << 12 | 1 << 14, 5, True, True),
    "width change": (TRAINED_OUT, SWITCH_WIRE, False, True),
}

# Upper bounds from the receive stages: beat 3 of a B to A flit at A's pins to A taking
# its MAP_REQ (PHY register and deskew, lane checks, CRC-32 verdict, the take), and a
# hand-off to beat 0 on the lanes
TAKE_STAGES = 7
HAND_OFF_TO_LANES = 2

# Flits read to find the flit boundaries of a wire
FRAME_FLITS = 12

# Flits after A's switch in which the flits B rejected must be resent
REPLAY_WINDOW = 40


def frame_flit(wire: Wire, first: int, maps: dict, order: list[str]):
    """Decode the flit that starts in harness cycle first on the first map in order that
    accepts it. Returns None until its cycles are stored, "training" for training sets, or
    (map name, period, decode), the name None when every map rejects it."""
    now = wire.now()
    rejected = None
    for name in order:
        mapping, half = maps[name]
        period = 2 * BEATS if half else BEATS
        if first + period > now:
            return None
        cycles = wire.read(first, period)
        decoded = decode_words(gather_flit(cycles, mapping, half))
        if decoded.accepted:
            return name, period, decoded
        if rejected is None:
            rejected = (None, period, decoded, cycles)
    if any(sum(is_training_word(word) for word in cycle) >= 4 for cycle in rejected[3]):
        return "training"
    return rejected[:3]


async def watch_switch(wire: Wire, maps: dict, state: dict) -> None:
    """Every A to B flit until the first training set: (first cycle, flit count, map
    name, usable link record, kind, sequence number)."""
    # Frame on accepted flits, because at half width the lane checks alone also pass at a
    # phase 4 cycles off
    mapping, half = maps["old"]
    period = 2 * BEATS if half else BEATS
    await RisingEdge(wire.dut.clk)
    await ReadOnly()
    start = wire.now() - FRAME_FLITS * period
    cycles = wire.read(start, FRAME_FLITS * period)
    accepted = [0] * period
    for index in range(len(cycles) - period + 1):
        decoded = decode_words(gather_flit(cycles[index:index + period], mapping, half))
        accepted[index % period] += decoded.accepted
    assert max(accepted) >= FRAME_FLITS // 2, f"no flits framed on {wire.direction}"
    first = start + accepted.index(max(accepted))
    current = "old"
    while state["run"]:
        await RisingEdge(wire.dut.clk)
        await ReadOnly()
        while True:
            order = [current] + [name for name in maps if name != current]
            found = frame_flit(wire, first, maps, order)
            if found is None:
                break
            if found == "training":
                state["training"] = first
                return
            name, period, decoded = found
            state["flits"].append((first, decoded.flit.flit_count, name,
                                   decoded.usable_record(), decoded.flit.kind,
                                   decoded.flit.seq))
            current = name or current
            first += period


async def watch_requests(wire: Wire, state: dict) -> None:
    """First cycle and sideband of the first accepted B to A flit with a MAP_REQ."""
    mapping = map_fn(0, False, wire.num_lanes)
    phase = await wire.frame(mapping)
    while state["run"] and state["request"] is None:
        first, _, decoded = await wire.next_flit(phase, mapping)
        if decoded.accepted and decoded.flit.sideband.msg_type == MSG_MAP_REQ:
            state["request"] = (first, decoded.flit.sideband)


def after(count: int, flit: int) -> bool:
    """Whether flit count is flit or later."""
    return (count - flit) % FLIT_MOD < FLIT_MOD // 2


async def lead_case(bench: Bench, kind: str, delay: int, lead: int):
    """One switch of the given kind with B's LEAD set to lead. Returns what went wrong,
    D = (N - F) mod 65536 and the model's outcome for F."""
    dut = bench.dut
    trained, wire_number, old_half, new_half = LEAD_KINDS[kind]
    new = trained | 1 << wire_number
    maps = {"old": (map_fn(trained, old_half, bench.num_lanes), old_half),
            "new": (map_fn(new, new_half, bench.num_lanes), new_half)}
    period = 2 * BEATS if old_half else BEATS
    problems = []

    await train_without(bench, delay, trained)
    status = await bench.read("a", regs.STATUS)
    assert bool(status & regs.STATUS_TX_HALF) == old_half, f"A STATUS {status:#x} at link-up"
    flags = saturate(bench, "a") + saturate(bench, "b")
    await bench.write("b", regs.LEAD, lead)
    await bench.write("b", regs.THRESHOLD, LEAD_THRESHOLD)
    for name in ("a", "b"):
        await bench.write(name, regs.INT_STATUS, 0x1FF)
    await ClockCycles(dut.clk, 300)

    state = {"run": True, "flits": [], "training": None, "request": None}
    cocotb.start_soon(watch_switch(Wire(bench, "ab"), maps, state))
    cocotb.start_soon(watch_requests(Wire(bench, "ba"), state))
    await ClockCycles(dut.clk, 64)

    # A burst of three flit periods takes the wire to the threshold of 2, with a spare flit
    # because a spoiled share passes its check byte one time in 256. The channel is clean
    # until then, so B's count of rejected flits starts with the flits watched.
    await bench.write("b", regs.RX_REJECTED, 0)
    counted_from = 0
    await bench.write("b", regs.INT_ENABLE,
                      INT_ACK_NEEDED if kind == "width change" else INT_THRESHOLD)
    bench.burst("ab", 1 << wire_number, LEAD_BURST_FLITS * period)
    await wait_irq(bench, "b", 2000)
    await bench.write("b", regs.INT_ENABLE, 0)
    if kind == "width change":
        assert await bench.read("b", regs.STATUS) & regs.STATUS_ACK_PENDING, "no ack pending"
        await ClockCycles(dut.clk, 200)
        await bench.write("b", regs.RX_REJECTED, 0)
        await bench.write("b", regs.NAKS, 0)
        counted_from = int(dut.cycle.value)
        await bench.write("b", regs.MGMT_ACK, 1)
    start = int(dut.cycle.value)
    while state["request"] is None:
        assert int(dut.cycle.value) - start < 1000, "no MAP_REQ from B"
        await ClockCycles(dut.clk, 4)
    await ClockCycles(dut.clk, 400)
    if state["training"] is not None:
        await bench.wait_link_up()
        await ClockCycles(dut.clk, 200)
    state["run"] = False
    rejected = await bench.read("b", regs.RX_REJECTED)
    naks = await bench.read("b", regs.NAKS)
    retrains = [await bench.read(name, regs.RETRAINS) for name in ("a", "b")]
    switched = [bool(await bench.read(name, regs.INT_STATUS) & INT_SWITCHED)
                for name in ("a", "b")]
    status = [await bench.read(name, regs.STATUS) for name in ("a", "b")]
    stop(flags)
    await bench.drain(timeout=40000)
    bench.check()
    try:
        await check_maps(bench, new, new_half, False)
    except AssertionError as error:
        problems.append(f"maps at the end: {error}")
    if bool(status[0] & regs.STATUS_TX_HALF) != new_half \
            or bool(status[1] & regs.STATUS_RX_HALF) != new_half:
        problems.append(f"STATUS {status[0]:#x} at A and {status[1]:#x} at B")

    # F from A's link records, or the flit A would have sent next when it retrained
    request_first, message = state["request"]
    switch = message.switch_flit
    if message.mask != new or bool(message.half) != new_half:
        problems.append(f"MAP_REQ {message}")
    flits = state["flits"]
    acked = next((flit for flit in flits if flit[3] is not None and flit[3].map_ack_valid
                  and flit[3].map_ack_id == message.req_id), None)
    if acked is not None:
        next_flit = acked[1]
    elif state["training"] is not None and flits:
        next_flit = (flits[-1][1] + 1) % FLIT_MOD
    else:
        return problems + ["no A to B record acknowledges the request"], None, None
    distance = (switch - next_flit) % FLIT_MOD
    outcome = MapTaker(old_half).take(message, next_flit)
    arrival = request_first + BEATS - 1 + delay
    taken_by = arrival + TAKE_STAGES
    summary = (f"N {switch}, F {next_flit}, D {distance}, {outcome}; MAP_REQ first on B to A "
               f"at cycle {request_first}, A taking it by cycle {taken_by}")

    if outcome == "retrain":
        if acked is not None:
            problems.append(f"flit {acked[1]} carries the acknowledgement of a late width "
                            "change")
        if state["training"] is None:
            problems.append("A sent no training sets")
        else:
            last = flits[-1][0]
            summary += f"; last flit at cycle {last}, training sets from {state['training']}"
            if last > taken_by + HAND_OFF_TO_LANES or state["training"] > last + period:
                problems.append(f"A sent flit {flits[-1][1]} at cycle {last} and training "
                                f"sets from cycle {state['training']}, not at once")
        if any(flit[2] == "new" for flit in flits):
            problems.append("A sent flits on the new map before it retrained")
        if retrains != [1, 1]:
            problems.append(f"RETRAINS {retrains}")
    elif acked is None:
        problems.append(f"A retrained at cycle {state['training']} instead of switching")
    else:
        applied = switch if outcome == "switch" else late_switch(next_flit, old_half) % FLIT_MOD
        if not arrival < acked[0] <= taken_by + HAND_OFF_TO_LANES + period:
            problems.append(f"flit F at cycle {acked[0]}, outside the receive stages")
        if state["training"] is not None:
            problems.append(f"training sets on A to B from cycle {state['training']}")
        moved = next((flit for flit in flits if flit[2] == "new"), None)
        summary += (f", F at cycle {acked[0]}; A's first flit on the new map "
                    f"{None if moved is None else moved[1]}")
        if moved is None or moved[1] != applied:
            problems.append(f"A's first flit on the new map is "
                            f"{None if moved is None else moved[1]}, model {applied}")
        wrong = [flit[1] for flit in flits if flit[2] is not None
                 and (flit[2] == "new") != after(flit[1], applied)]
        if wrong:
            problems.append(f"flits {wrong[:8]} on the wrong map of A")
        if sum(1 for flit in flits if after(flit[1], applied)) < 16:
            problems.append("fewer than 16 flits watched after the switch")

        # B switches at N whatever A does, so it rejects the flits spoiled by the burst and
        # those between N and A's switch
        expected = sum(1 for flit in flits if flit[0] >= counted_from
                       and flit[2] != ("new" if after(flit[1], switch) else "old"))
        summary += f"; B rejected {rejected}, model {expected}"
        if rejected != expected:
            problems.append(f"B rejected {rejected} flits, {expected} expected from the wire")
        if kind == "width change" and naks:
            problems.append(f"B opened {naks} NAK epochs")
        lost = [flit for flit in flits if flit[2] == "old" and after(flit[1], switch)]
        resent = {flit[5] for flit in flits if flit[2] == "new" and flit[4] == KIND_DATA
                  and (flit[1] - applied) % FLIT_MOD < REPLAY_WINDOW}
        missing = [flit[5] for flit in lost if flit[4] == KIND_DATA and flit[5] not in resent]
        if missing:
            problems.append(f"DATA flits {missing[:8]} rejected at B and not resent")
        if retrains != [0, 0]:
            problems.append(f"RETRAINS {retrains}")
        if switched != [True, True]:
            problems.append(f"repair switched interrupt at A and B {switched}")
    dut._log.info("%s, delay %d, LEAD %d: %s; %s", kind, delay, lead, summary,
                  problems or "as the model")
    return problems, distance, outcome


async def lead_sweep(dut, seed: int, kind: str) -> None:
    bench = Bench(dut, seed=seed)
    assert bench.num_lanes == 18, "the case needs both spares"
    problems = []
    cases = []
    for delay in LEAD_DELAYS:
        for lead in LEADS:
            found, distance, outcome = await lead_case(bench, kind, delay, lead)
            problems += [f"delay {delay}, LEAD {lead}, D {distance}: {problem}"
                         for problem in found]
            cases.append((delay, lead, distance, outcome))
    dut._log.info("%s cases (delay, LEAD, D, outcome): %s", kind, cases)
    assert not problems, "\n".join(problems)
    distances = {distance for _, _, distance, _ in cases}
    assert {0, 1, 2} <= distances and any(distance >= FLIT_MOD // 2 for distance in distances), \
        f"distances {sorted(distances)} miss the in-time bound"


@cocotb.test()
async def test_switch_lead_spare(dut):
    """B's LEAD of 4 to 22 puts a spare's switch flit on both sides of the in-time bound.
    A must switch at N when the request is in time, and at F + 2 when it is late, with the
    flits between rejected at B and replayed, and nobody retrains."""
    await lead_sweep(dut, 217, "spare")


@cocotb.test()
async def test_switch_lead_half_width_spare(dut):
    """The same for a lane repaired at half width, where a late request switches at F + 1."""
    await lead_sweep(dut, 218, "half-width spare")


@cocotb.test()
async def test_switch_lead_width_change(dut):
    """The same for the switch to half width after MGMT_ACK. A late request must start a
    retrain at once, and the link must come up with the requested mask and width."""
    await lead_sweep(dut, 219, "width change")


INT_LINK_DOWN = 1 << 1


async def watch_states(bench: Bench, state: dict) -> None:
    """Every link state and link-up bit that either side's STATUS shows, read every few cycles."""
    while state["run"]:
        for name in ("a", "b"):
            status = await bench.read(name, regs.STATUS)
            state["seen"].add((name, status & 7, bool(status & regs.STATUS_LINK_UP)))
    state["done"] = True


@cocotb.test()
async def test_threshold_event_without_spares(dut):
    """In the build without spares, wire 7 of A to B fails about one flit in twelve. B must
    raise threshold events and do nothing else, so the link stays up, B sends no MAP_REQ
    and replay delivers every byte."""
    bench = Bench(dut, seed=216)
    assert bench.num_lanes == 16, "the case needs the build without spares"
    await bring_up(bench)
    await bench.write("b", regs.THRESHOLD, 4)
    await bench.write("b", regs.WINDOW, 300)
    flags = saturate(bench, "a") + saturate(bench, "b")
    await ClockCycles(dut.clk, 300)
    for name in ("a", "b"):
        for addr in (regs.RX_REJECTED, regs.REPLAYS, regs.RETRAINS):
            await bench.write(name, addr, 0)
        await bench.write(name, regs.INT_STATUS, 0x1FF)

    state = {"run": True, "done": False, "seen": set()}
    cocotb.start_soon(watch_states(bench, state))
    rates = [0.0] * bench.num_lanes
    rates[7] = 1 - (11 / 12) ** 0.25
    bench.channel("ab", ber=rates, seed=0x5FA7E0)
    requests = []
    flits = 0
    for _ in range(4):
        _, _, captured = await bench.capture_flits("ba", 1024)
        flits += len(captured)
        requests += [decoded.flit.sideband for _, decoded in captured
                     if decoded.crc_ok and decoded.flit.sideband.msg_type == MSG_MAP_REQ]
    bench.channel("ab", ber=[0.0] * bench.num_lanes)
    await ClockCycles(dut.clk, 200)
    state["run"] = False
    while not state["done"]:
        await ClockCycles(dut.clk, 4)

    interrupts = {name: await bench.read(name, regs.INT_STATUS) for name in ("a", "b")}
    rejected = await bench.read("b", regs.RX_REJECTED)
    replays = await bench.read("a", regs.REPLAYS)
    retrains = [await bench.read(name, regs.RETRAINS) for name in ("a", "b")]
    dut._log.info("marginal wire 7 without spares: B rejected %d flits, A rewound %d times, "
                  "INT_STATUS %s, states seen %s, %d MAP_REQ in %d B to A flits", rejected,
                  replays, {name: f"{bits:#x}" for name, bits in interrupts.items()},
                  sorted(state["seen"]), len(requests), flits)
    assert interrupts["b"] & INT_THRESHOLD, "no threshold event at B"
    for name in ("a", "b"):
        assert not interrupts[name] & INT_LINK_DOWN, f"{name} went DOWN"
    assert state["seen"] == {(name, regs.STATE_FLIT, True) for name in ("a", "b")}, \
        f"link states seen {sorted(state['seen'])}"
    assert not requests, f"MAP_REQ sent: {requests[:4]}"
    assert flits > 900, f"only {flits} B to A flits checked"
    assert retrains == [0, 0], f"RETRAINS {retrains}"
    assert rejected > 0 and replays > 0, "the marginal wire cost no replay"
    for name in ("a", "b"):
        assert await bench.read(name, regs.TX_MASK) == 0, f"{name} TX_MASK"
        assert await bench.read(name, regs.RX_MASK) == 0, f"{name} RX_MASK"
    stop(flags)
    await bench.drain(timeout=40000)
    bench.check()
