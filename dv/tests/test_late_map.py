"""A spare repair whose map requests are all lost until B's RX has passed the switch flit."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import kor_regs as regs
from kor_env import Bench
from kor_flit import decode_words
from kor_lanes import gather_flit, is_training_word, map_fn
from kor_repair import dead_lane_repair
from kor_wire import Wire, wipe_map_requests
from test_link import bring_up
from test_repair import INT_SWITCHED, INT_THRESHOLD, REPAIR_LIMIT, check_maps, stop, wait_irq
from test_reset import saturate_all
from test_review import RELINK_LIMIT, cell_bytes

DEAD_WIRE = 5

# B's RX has completed flit N at most 6 cycles after its beat 3 reaches B's pins (PHY
# register and deskew, lane checks, CRC verdict). B builds a header 2 cycles before its
# beat 0 leaves, so a B to A flit that starts 12 cycles after that beat is surely later.
PASSED_MARGIN = 12

# Cycles of receive stages in each direction, for the model's delays in whole flits
RECEIVE_STAGES = 12

# From beat 3 of a flit at B's pins to B's training sets on the lanes when that flit starts
# a retrain: PHY register and deskew, lane checks and CRC verdict (6), the wait for the
# next flit boundary (4) and the hand-off to the lanes (2)
VERDICT_TO_TRAINING = 12


async def watch_ab(wire: Wire, old_map, new_map, state: dict) -> None:
    """Note when flit N is stored on A to B and the first flit accepted on the new map."""
    phase = await wire.frame(old_map)
    while state["run"]:
        first, cycles, decoded = await wire.next_flit(phase, old_map)
        count = decoded.flit.flit_count
        if state["switch"] is not None and count == state["switch"] and state["release"] is None:
            state["switch_stored"] = first
            state["release"] = first + 3 + wire.delay + PASSED_MARGIN
        if state["a_switch"] is None and state["release"] is not None:
            moved = decode_words(gather_flit(cycles, new_map, False))
            if moved.accepted:
                record = moved.flit.record
                state["a_switch"] = (first, moved.flit.flit_count, record.map_ack_valid,
                                     record.map_ack_id)


def until_passed(state: dict):
    """Wipe every MAP_REQ sent before B's RX has passed flit N, or every one when
    ``state["forever"]`` is set."""
    def wipe(first: int, fields: tuple) -> bool:
        state["switch"] = fields[3]
        lost = state["forever"] or state["release"] is None or first < state["release"]
        state["wiped" if lost else "passed"].append((first, fields))
        return lost
    return wipe


async def watch_training(wire: Wire, state: dict) -> None:
    """Note the first cycle in which a training set marker enters the line."""
    while state["training"] is None:
        await RisingEdge(wire.dut.clk)
        await ReadOnly()
        newest = wire.now() - 1
        if any(is_training_word(word) for word in wire.read(newest, 1)[0]):
            state["training"] = newest


async def watch_deliveries(bench, state: dict) -> None:
    """Cycles in which B's cell egress counters moved."""
    last = cell_bytes(bench, "b")
    while state["run"]:
        await FallingEdge(bench.dut.clk)
        now = cell_bytes(bench, "b")
        if now != last:
            state["deliveries"].append(int(bench.dut.cycle.value))
            last = now


@cocotb.test()
async def test_map_requests_lost_until_switch_flit(dut):
    """Wire 5 of A to B dies under traffic on every port, and every MAP_REQ is wiped from
    B's headers until B's RX has passed the switch flit N. B switches alone at N and must
    keep sending the request, A must take it late and switch at its next flit boundary,
    and the link must carry traffic on the spare with no retrain and no byte lost."""
    bench = Bench(dut, seed=1107)
    await bring_up(bench)
    flags = saturate_all(bench)
    await ClockCycles(dut.clk, 500)
    for name in ("a", "b"):
        for addr in (regs.RETRAINS, regs.DROPPED):
            await bench.write(name, addr, 0)
        await bench.write(name, regs.INT_STATUS, 0x1FF)
    retrain_limit = await bench.read("b", regs.RETRAIN_LIMIT)
    lead = await bench.read("b", regs.LEAD)

    old_map = map_fn(0, False, bench.num_lanes)
    new_map = map_fn(1 << DEAD_WIRE, False, bench.num_lanes)
    ab = Wire(bench, "ab")
    ba = Wire(bench, "ba")
    assert int(dut.cycle.value) == ab.now() == ba.now(), "harness and channel cycles differ"
    state = {"run": True, "forever": False, "switch": None, "switch_stored": None,
             "release": None, "a_switch": None, "wiped": [], "passed": [], "deliveries": []}
    cocotb.start_soon(watch_ab(ab, old_map, new_map, state))
    cocotb.start_soon(wipe_map_requests(ba, old_map, state, until_passed(state)))
    cocotb.start_soon(watch_deliveries(bench, state))
    await ClockCycles(dut.clk, 64)

    # The model's outcome for the same case, in whole flits
    expected = dead_lane_repair(lead=lead, retrain_limit=retrain_limit,
                                delay_ab=-(-(ab.delay + RECEIVE_STAGES) // 4),
                                delay_ba=-(-(ba.delay + RECEIVE_STAGES) // 4),
                                lost_until_switch=True, lost_for_good=False)
    assert expected["retrain"] is None and expected["a_applies"] > expected["switch"]

    await bench.write("b", regs.INT_ENABLE, INT_THRESHOLD)
    bench.channel("ab", dead=1 << DEAD_WIRE)
    event = await wait_irq(bench, "b", 2000)
    await bench.write("b", regs.INT_ENABLE, INT_SWITCHED)
    await bench.write("b", regs.INT_STATUS, INT_THRESHOLD)
    switched = await wait_irq(bench, "b", REPAIR_LIMIT)
    await bench.write("b", regs.INT_ENABLE, 0)
    while int(dut.cycle.value) - event < REPAIR_LIMIT:
        if any(cycle > switched for cycle in state["deliveries"]):
            break
        await ClockCycles(dut.clk, 16)
    resumed = next((cycle for cycle in state["deliveries"] if cycle > switched), None)
    idle_before = [cycle for cycle in state["deliveries"] if switched - 64 < cycle <= switched]
    await ClockCycles(dut.clk, 1000)
    retrains = {name: await bench.read(name, regs.RETRAINS) for name in ("a", "b")}
    state["run"] = False

    wiped = state["wiped"]
    passed = state["passed"]
    a_switch = state["a_switch"]
    repair = None if resumed is None else resumed - event
    dut._log.info("threshold event at cycle %d, B switched alone %d cycles later; %d MAP_REQ "
                  "headers wiped, the last sent at cycle %s; %d let through from cycle %s "
                  "(released at %s)", event, switched - event, len(wiped),
                  wiped[-1][0] if wiped else None, len(passed),
                  passed[0][0] if passed else None, state["release"])
    dut._log.info("request (id, mask, width, N) wiped %s, let through %s; A's first flit on "
                  "the new map (cycle, flit, map_ack_valid, map_ack_id) %s",
                  sorted({fields for _, fields in wiped}), sorted({fields for _, fields in passed}),
                  a_switch)
    dut._log.info("traffic on the spare %s cycles after the threshold event (model: A "
                  "applies %d flits after N); RETRAINS %s", repair,
                  expected["a_applies"] - expected["switch"], retrains)

    assert wiped, "no MAP_REQ was wiped, so the case was not exercised"
    requests = {fields for _, fields in wiped}
    assert len(requests) == 1, f"several requests wiped: {sorted(requests)}"
    request = requests.pop()
    assert request[1] == 1 << DEAD_WIRE and request[2] == 0, f"request {request}"
    assert state["release"] is not None, f"flit N = {request[3]} never seen on A to B"
    assert not idle_before, "B delivered in the 64 cycles before its switch"
    assert retrains == {"a": 0, "b": 0}, f"retrains {retrains}"
    assert passed, "B sent no MAP_REQ after its RX passed flit N"
    assert {fields for _, fields in passed} == {request}, \
        f"the request changed after flit N: {sorted({fields for _, fields in passed})}"
    assert a_switch is not None, "A never sent a flit on the new map"
    assert a_switch[1] != request[3] and (a_switch[1] - request[3]) % 65536 < 32768, \
        f"A switched at flit {a_switch[1]}, not after N = {request[3]}"
    assert a_switch[2] == 1 and a_switch[3] == request[0], f"map ack {a_switch[2:]}"
    assert repair is not None and repair <= REPAIR_LIMIT, f"repair time {repair} cycles"

    stop(flags)
    await bench.drain(timeout=60000)
    bench.check()
    await check_maps(bench, 1 << DEAD_WIRE, False, False)
    for name in ("a", "b"):
        assert await bench.read(name, regs.RETRAINS) == 0, f"{name} retrained"
        assert await bench.read(name, regs.DROPPED) == 0, f"{name} dropped flits"


@cocotb.test()
async def test_map_requests_lost_for_good_retrain_after_bound(dut):
    """As above, but every MAP_REQ is wiped for good. B must keep sending it after flit N,
    hold its rejected-flit count until its RX has completed flit N + 64, and then retrain
    after RETRAIN_LIMIT more rejected flits. Both sides count one warm retrain and the
    link comes back with the mask, losing nothing."""
    bench = Bench(dut, seed=1108)
    await bring_up(bench)
    flags = saturate_all(bench)
    await ClockCycles(dut.clk, 500)
    for name in ("a", "b"):
        for addr in (regs.RETRAINS, regs.DROPPED):
            await bench.write(name, addr, 0)
        await bench.write(name, regs.INT_STATUS, 0x1FF)
    retrain_limit = await bench.read("b", regs.RETRAIN_LIMIT)
    lead = await bench.read("b", regs.LEAD)

    old_map = map_fn(0, False, bench.num_lanes)
    new_map = map_fn(1 << DEAD_WIRE, False, bench.num_lanes)
    ab = Wire(bench, "ab")
    ba = Wire(bench, "ba")
    state = {"run": True, "forever": True, "switch": None, "switch_stored": None,
             "release": None, "a_switch": None, "wiped": [], "passed": [], "training": None}
    cocotb.start_soon(watch_ab(ab, old_map, new_map, state))
    cocotb.start_soon(wipe_map_requests(ba, old_map, state, until_passed(state)))
    await ClockCycles(dut.clk, 64)
    cocotb.start_soon(watch_training(ba, state))

    expected = dead_lane_repair(lead=lead, retrain_limit=retrain_limit,
                                delay_ab=-(-(ab.delay + RECEIVE_STAGES) // 4),
                                delay_ba=-(-(ba.delay + RECEIVE_STAGES) // 4),
                                lost_until_switch=False, lost_for_good=True)
    flits = expected["retrain"] - expected["switch"]

    bench.channel("ab", dead=1 << DEAD_WIRE)
    start = int(dut.cycle.value)
    while state["training"] is None:
        assert int(dut.cycle.value) - start < REPAIR_LIMIT, "B never retrained"
        await ClockCycles(dut.clk, 16)
    state["run"] = False
    assert state["switch_stored"] is not None, "flit N never seen on A to B"
    switch_at_b = state["switch_stored"] + 3 + ab.delay
    lag = state["training"] - switch_at_b
    earliest = 4 * (flits - 1)
    latest = 4 * (flits + 1) + VERDICT_TO_TRAINING
    after_switch = [first for first, _ in state["wiped"] if first >= state["release"]]
    dut._log.info("every MAP_REQ wiped (%d headers, %d after B's RX passed flit N); B's training "
                  "sets %d cycles after flit N reached B, model %d flits, so %d to %d cycles",
                  len(state["wiped"]), len(after_switch), lag, flits, earliest, latest)
    assert state["wiped"], "no MAP_REQ was wiped, so the case was not exercised"
    assert after_switch, "B sent no MAP_REQ after its RX passed flit N"
    assert earliest <= lag <= latest, f"B retrained {lag} cycles after flit N reached it"

    await ClockCycles(dut.clk, 64)
    await bench.wait_link_up(timeout=RELINK_LIMIT)
    moved = cell_bytes(bench, "b")
    await ClockCycles(dut.clk, 2000)
    assert cell_bytes(bench, "b") > moved, "A to B carries nothing after the retrain"
    stop(flags)
    await bench.drain(timeout=60000)
    bench.check()
    for name in ("a", "b"):
        assert await bench.read(name, regs.RETRAINS) == 1, f"{name} retrain count"
        assert await bench.read(name, regs.DROPPED) == 0, f"{name} dropped flits"
    await check_maps(bench, 1 << DEAD_WIRE, False, False)
