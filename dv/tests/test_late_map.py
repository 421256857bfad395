"""Spare repairs whose map requests are lost in flight."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import kor_regs as regs
from kor_env import Bench
from kor_flit import BEATS, decode_words
from kor_lanes import gather_flit, is_training_word, map_fn
from kor_repair import FLIT_MOD, HOLD_FLITS, REQUEST_IDS, dead_lane_repair
from kor_wire import Wire, wipe_map_requests
from test_link import bring_up
from test_repair import INT_SWITCHED, INT_THRESHOLD, REPAIR_LIMIT, check_maps, stop, wait_irq
from test_reset import saturate_all
from test_review import RELINK_LIMIT, cell_bytes

DEAD_WIRE = 5

# Wires of A to B that die one after the other in the newer request case
FIRST_WIRE = 5
SECOND_WIRE = 11

# Cycles from the first threshold event until A has been on the final map for 250 flits
NEWER_LIMIT = 8000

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
    keep sending the request, A must take it late and switch two flits after it takes it,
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


def tx_map_of(cycles, maps: dict):
    """Name of the map an A to B flit was sent on, with the flit decoded on the map without
    both wires. Lanes that carry no logical lane copy physical lane 0, which carries logical
    lane 0 on every map here, so the old map copies it on lanes 16 and 17 and the map
    without the first wire on lane 17 alone."""
    decoded = decode_words(gather_flit(cycles, maps["both"], False))
    if decoded.accepted:
        return "both", decoded
    copies = {lane for lane in (16, 17) if all(cycle[lane] == cycle[0] for cycle in cycles)}
    if copies == {16, 17}:
        return "old", decoded
    if copies == {17}:
        return "first", decoded
    return "other", decoded


async def watch_tx_maps(wire: Wire, maps: dict, state: dict) -> None:
    """Map, flit count and map acknowledgement of every A to B flit."""
    phase = await wire.frame(maps["old"])
    while state["run"]:
        first, cycles, _ = await wire.next_flit(phase, maps["old"])
        if any(is_training_word(word) for word in cycles[0]):
            state["training"].append(first)
            continue
        name, decoded = tx_map_of(cycles, maps)
        record = decoded.usable_record()
        ack = None if record is None else (record.map_ack_valid, record.map_ack_id)
        state["flits"].append((first, decoded.flit.flit_count, name, ack))


def first_request(state: dict, mask: int):
    """Log every MAP_REQ, and wipe every one with the id of the first request for this
    mask."""
    def wipe(first: int, fields: tuple) -> bool:
        state["requests"].append((first, fields))
        if state["first_id"] is None and fields[1] == mask:
            state["first_id"] = fields[0]
        return fields[0] == state["first_id"]
    return wipe


@cocotb.test()
async def test_newer_request_replaces_unanswered_one(dut):
    """Wire 5 of A to B dies under traffic on every port, and wire 11 dies as soon as B has
    decided on wire 5, so that its threshold event comes while that switch is pending or
    held and is remembered. Every MAP_REQ with the first request's id is wiped for good.
    When the hold of the first request ends, B must replace it with a request for both
    wires under the next id, which gets through. A must never apply the first request and
    must switch to the map without both wires at the second switch flit, B must stop the
    request once it is acknowledged, and the link must neither retrain nor lose a byte."""
    bench = Bench(dut, seed=1109)
    assert bench.num_lanes == 18, "the case needs both spares"
    await bring_up(bench)
    flags = saturate_all(bench)
    await ClockCycles(dut.clk, 500)
    for name in ("a", "b"):
        for addr in (regs.RETRAINS, regs.DROPPED, regs.MULTI_ERR):
            await bench.write(name, addr, 0)
        await bench.write(name, regs.INT_STATUS, 0x1FF)
    lead = await bench.read("b", regs.LEAD) or 1

    first_mask = 1 << FIRST_WIRE
    both_mask = first_mask | 1 << SECOND_WIRE
    maps = {"old": map_fn(0, False, 18), "first": map_fn(first_mask, False, 18),
            "both": map_fn(both_mask, False, 18)}
    ab = Wire(bench, "ab")
    ba = Wire(bench, "ba")
    state = {"run": True, "flits": [], "training": [], "requests": [], "first_id": None,
             "deliveries": []}
    cocotb.start_soon(watch_tx_maps(ab, maps, state))
    cocotb.start_soon(wipe_map_requests(ba, maps["old"], state, first_request(state, first_mask)))
    cocotb.start_soon(watch_deliveries(bench, state))
    await ClockCycles(dut.clk, 64)

    # Wire 11 dies only once wire 5 is in B's mask, because a flit in which two lanes fail
    # charges no window
    await bench.write("b", regs.INT_ENABLE, INT_THRESHOLD)
    bench.channel("ab", dead=first_mask)
    first_event = await wait_irq(bench, "b", 2000)
    bench.channel("ab", dead=both_mask)
    await bench.write("b", regs.INT_STATUS, INT_THRESHOLD)
    await ClockCycles(dut.clk, 4)
    assert not int(dut.b_irq.value), "threshold interrupt of wire 5 not cleared"
    second_event = await wait_irq(bench, "b", 2000)
    await bench.write("b", regs.INT_ENABLE, 0)

    while int(dut.cycle.value) - first_event < NEWER_LIMIT:
        if sum(1 for flit in state["flits"] if flit[2] == "both") >= 250:
            break
        await ClockCycles(dut.clk, 16)
    stop(flags)
    try:
        await bench.drain(timeout=60000)
        undelivered = None
    except AssertionError as error:
        undelivered = error
    state["run"] = False
    await ClockCycles(dut.clk, 8)
    retrains = {name: await bench.read(name, regs.RETRAINS) for name in ("a", "b")}
    dropped = {name: await bench.read(name, regs.DROPPED) for name in ("a", "b")}
    multiple = await bench.read("b", regs.MULTI_ERR)

    # What the wires showed
    flits = state["flits"]
    stored = {}
    for first, count, _, _ in flits:
        stored.setdefault(count, first)
    requests = state["requests"]
    first_id = state["first_id"]
    wiped = [first for first, fields in requests if fields[0] == first_id]
    newer = [first for first, fields in requests if fields[0] != first_id]
    distinct = sorted({fields for _, fields in requests})
    by_id = {fields[0]: fields for fields in distinct}
    old_switch = by_id[first_id][3] if first_id in by_id else None
    second_id = None if first_id is None else (first_id + 1) % REQUEST_IDS
    new_switch = by_id[second_id][3] if second_id in by_id else None

    def at_b(count):
        """Cycle by which B's RX has surely completed this A to B flit."""
        first = stored.get(count % FLIT_MOD)
        return None if first is None else first + 3 + ab.delay + PASSED_MARGIN

    old_passed = None if old_switch is None else at_b(old_switch)
    hold_end = None if old_switch is None else at_b(old_switch + HOLD_FLITS)
    repeats = [first for first in wiped if old_passed is not None and first >= old_passed]
    unheld = None
    if old_switch is not None and new_switch is not None:
        unheld = (new_switch - lead - (old_switch + HOLD_FLITS + 1)) % FLIT_MOD
    names = [name for _, _, name, _ in flits]
    switch_index = names.index("both") if "both" in names else None
    acks = sorted({ack for _, _, _, ack in flits if ack is not None and ack[0]})
    acked = next((first for first, _, _, ack in flits if ack == (1, second_id)), None)
    gaps = sorted({later - earlier for (earlier, _), (later, _) in zip(requests, requests[1:])})
    resumed = None
    if new_switch is not None and at_b(new_switch) is not None:
        resumed = next((cycle for cycle in state["deliveries"] if cycle > at_b(new_switch)), None)

    dut._log.info("threshold events at cycles %d (wire %d) and %d (wire %d); B's RX passes "
                  "the first switch flit by cycle %s and the end of its hold by %s; MULTI_ERR "
                  "at B %d", first_event, FIRST_WIRE, second_event, SECOND_WIRE, old_passed,
                  hold_end, multiple)
    dut._log.info("requests (id, mask, width, N) seen on B to A: %s; %d headers wiped, %d of "
                  "them after B's RX passed flit %s, the last at cycle %s; %d headers of the "
                  "newer request from cycle %s; header gaps %s cycles", distinct, len(wiped),
                  len(repeats), old_switch, wiped[-1] if wiped else None, len(newer),
                  newer[0] if newer else None, gaps)
    dut._log.info("newer request decided %s flits after B's RX completed flit N + %d "
                  "(RETRAIN_LIMIT applies to these); A's flits by map: %s; first flit on the "
                  "final map %s", unheld, HOLD_FLITS,
                  {name: names.count(name) for name in sorted(set(names))},
                  None if switch_index is None else flits[switch_index][:2])
    dut._log.info("map acknowledgements from A (valid, id): %s, the newer id first stored at "
                  "cycle %s and reaching B by %s; last MAP_REQ at cycle %s",
                  acks, acked, None if acked is None else acked + 3 + ab.delay + PASSED_MARGIN,
                  requests[-1][0] if requests else None)
    dut._log.info("traffic on the final map %s cycles after the first threshold event and %s "
                  "after the second; RETRAINS %s, DROPPED %s, training sets on A to B at %s",
                  None if resumed is None else resumed - first_event,
                  None if resumed is None else resumed - second_event, retrains, dropped,
                  state["training"][:4])

    # The case was made
    assert first_id is not None and wiped, "no MAP_REQ for wire 5 was wiped"
    assert newer, "B made no second request"
    assert hold_end is not None, f"flit N + {HOLD_FLITS} of the first request never seen"
    assert second_event < hold_end, "wire 11's event came after the first hold had ended"

    # Requests of B
    assert by_id[first_id][1:3] == (first_mask, 0), f"first request {by_id[first_id]}"
    assert len(distinct) == 2 and new_switch is not None, f"requests {distinct}"
    assert by_id[second_id][1:3] == (both_mask, 0), f"newer request {by_id[second_id]}"
    assert repeats, "B stopped the first request at its switch flit"
    assert max(wiped) < min(newer), "B sent the first request again after the newer one"
    assert gaps == [BEATS], "B sent headers without MAP_REQ while a request was unanswered"
    assert unheld is not None and unheld < FLIT_MOD // 2, \
        "the newer request was decided before the first hold had ended"

    # A's map and acknowledgements
    assert "first" not in names, "A sent flits on the map of the first request"
    assert "other" not in names, "A sent flits on an unknown map"
    assert switch_index is not None, "A never switched to the map without both wires"
    assert flits[switch_index][1] == new_switch, \
        f"A switched at flit {flits[switch_index][1]}, not at N = {new_switch}"
    assert set(names[:switch_index]) == {"old"} and set(names[switch_index:]) == {"both"}, \
        "A left the final map again"
    assert acks == [(1, second_id)], f"map acknowledgements {acks}"
    assert requests[-1][0] < acked + 3 + ab.delay + PASSED_MARGIN, \
        "B sent MAP_REQ after the acknowledgement reached it"

    # No retrain, nothing lost
    assert not state["training"], "training sets on A to B"
    assert retrains == {"a": 0, "b": 0}, f"retrains {retrains}"
    assert dropped == {"a": 0, "b": 0}, f"dropped {dropped}"
    assert resumed is not None, "B delivered nothing after the switch"
    assert undelivered is None, str(undelivered)
    bench.check()
    await check_maps(bench, both_mask, False, False)
