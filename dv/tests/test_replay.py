"""Replay under exact flit faults, lost NAKs, marginal-lane repair time and retrains."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import kor_regs as regs
from kor_crc import crc8_autosar
from kor_env import CLASSES, Bench, check_flits
from kor_flit import KIND_DATA, MSG_MAP_REQ, TS_COUNTDOWN, TS_READY, TrainingSet
from kor_lanes import find_flits, is_training_word, map_fn
from kor_wire import Wire
from test_link import bring_up
from test_repair import (INT_SWITCHED, INT_THRESHOLD, REPAIR_LIMIT, check_maps, next_delivery,
                         saturate, stop, wait_irq)
from test_reset import reset_one_side, saturate_all
from test_review import MARGINAL_WORD_RATE, RELINK_LIMIT, cell_bytes, wait_counter_step

ALL_WIRES = (1 << 18) - 1


async def clear_counters(bench: Bench, name: str, addrs) -> None:
    for addr in addrs:
        await bench.write(name, addr, 0)


def lane_err(lane: int) -> int:
    return regs.LANE_ERR0 + 4 * lane


def share_ok(words: list[list[int]], lane: int) -> bool:
    """Lane check of one physical lane's 4-word share, as the lane monitor computes it."""
    content = b"".join(words[beat][lane].to_bytes(5, "little") for beat in range(3))
    content += (words[3][lane] & 0xFFFFFFFF).to_bytes(4, "little")
    return crc8_autosar(content) == words[3][lane] >> 32


@cocotb.test()
async def test_single_bit_errors_on_data_flits(dut):
    """Flip one bit in chosen DATA flits on the wire: each flip on a lane in use rejects
    exactly that flit, and every flip is charged to its own lane."""
    bench = Bench(dut, seed=501)
    await bring_up(bench)
    flags = saturate(bench, "a")
    await ClockCycles(dut.clk, 400)
    lanes = range(bench.num_lanes)
    await clear_counters(bench, "b", [regs.RX_REJECTED, regs.NAKS, regs.MULTI_ERR]
                         + [lane_err(lane) for lane in lanes])
    await clear_counters(bench, "a", [regs.REPLAYS])

    wire = Wire(bench, "ab")
    mapping = map_fn(0, False, bench.num_lanes)
    phase = await wire.frame(mapping)
    hits = [0] * bench.num_lanes
    order = list(lanes) * 2
    bench.rng.shuffle(order)
    for lane in order:
        while True:
            first, cycles, decoded = await wire.next_flit(phase, mapping)
            if decoded.accepted and decoded.flit.kind == KIND_DATA:
                break
        beat = bench.rng.randrange(4)
        cycles[beat][lane] ^= 1 << bench.rng.randrange(40)
        await wire.patch(first, cycles)
        hits[lane] += 1
        await ClockCycles(dut.clk, bench.rng.randint(20, 120))
    await ClockCycles(dut.clk, 200)

    rejected = await bench.read("b", regs.RX_REJECTED)
    charged = [await bench.read("b", lane_err(lane)) for lane in lanes]
    naks = await bench.read("b", regs.NAKS)
    replays = await bench.read("a", regs.REPLAYS)
    multi = await bench.read("b", regs.MULTI_ERR)
    in_use = sum(hits[lane] for lane in mapping)
    dut._log.info("%d single-bit flips, %d on lanes in use: %d rejected, %d NAK epochs, "
                  "%d rewinds", sum(hits), in_use, rejected, naks, replays)
    stop(flags)
    await bench.drain(timeout=40000)
    bench.check()
    assert rejected == in_use, f"{rejected} flits rejected for {in_use} flips on lanes in use"
    assert charged == hits, f"LANE_ERR {charged}, flips per lane {hits}"
    assert multi == 0, f"MULTI_ERR {multi} after single-lane flips"
    assert 1 <= naks and 1 <= replays
    assert await bench.read("b", regs.RX_MASK) == 0
    for name in ("a", "b"):
        assert await bench.read(name, regs.RETRAINS) == 0, f"{name} retrained"


@cocotb.test()
async def test_random_ber_per_lane(dut):
    """A different random word error rate on every lane, counted lane by lane."""
    bench = Bench(dut, seed=502)
    await bring_up(bench)
    flags = saturate(bench, "a") + saturate(bench, "b")
    await ClockCycles(dut.clk, 300)
    lanes = range(bench.num_lanes)
    await clear_counters(bench, "b", [regs.RX_REJECTED] + [lane_err(lane) for lane in lanes])
    rates = [bench.rng.uniform(0.0, 3e-4) for _ in lanes]
    rates[4] = 0.0
    before = int(dut.ab_error_words.value)
    bench.channel("ab", ber=rates, seed=0xBE12)
    await ClockCycles(dut.clk, 8000)
    bench.channel("ab", ber=[0.0] * bench.num_lanes)
    await ClockCycles(dut.clk, 40)
    after = int(dut.ab_error_words.value)
    words = [((after >> (32 * lane)) - (before >> (32 * lane))) & 0xFFFFFFFF for lane in lanes]
    charged = [await bench.read("b", lane_err(lane)) for lane in lanes]
    rejected = await bench.read("b", regs.RX_REJECTED)
    dut._log.info("words hit per lane %s; LANE_ERR %s; %d flits rejected", words, charged,
                  rejected)
    stop(flags)
    await bench.drain(timeout=40000)
    bench.check()

    # A share with two hit words counts once, which at these rates is rare
    for lane in lanes:
        assert charged[lane] <= words[lane], f"lane {lane}: {charged[lane]} of {words[lane]}"
        assert charged[lane] >= words[lane] - max(2, words[lane] // 20), \
            f"lane {lane}: {charged[lane]} errors counted for {words[lane]} words hit"
    assert charged[4] == 0
    assert rejected > 0
    assert await bench.read("b", regs.RX_MASK) == 0
    for name in ("a", "b"):
        assert await bench.read(name, regs.RETRAINS) == 0, f"{name} retrained"


@cocotb.test()
async def test_burst_kills_consecutive_flits(dut):
    """A 40-cycle burst on every wire kills 10 or 11 flits in a row, each counted once as
    rejected and as multi-lane, and replay recovers without a retrain or a repair."""
    bench = Bench(dut, seed=509)
    await bring_up(bench)
    flags = saturate(bench, "a") + saturate(bench, "b")
    await ClockCycles(dut.clk, 400)
    lanes = range(bench.num_lanes)
    await clear_counters(bench, "b", [regs.RX_REJECTED, regs.MULTI_ERR]
                         + [lane_err(lane) for lane in lanes])
    dut.ab_capture_cycles.value = 200
    dut.ab_capture_go.value = 1 - int(dut.ab_capture_go.value)
    bench.burst("ab", ALL_WIRES, 40)
    await ClockCycles(dut.clk, 600)
    rejected = await bench.read("b", regs.RX_REJECTED)
    multi = await bench.read("b", regs.MULTI_ERR)
    charged = [await bench.read("b", lane_err(lane)) for lane in lanes]

    # A random corruption passes a lane's CRC-8 one time in 256, so the shares that fail
    # are counted from the capture by the model
    capture = bench._read_capture("ab", 200)
    flits = find_flits(capture, map_fn(0, False, bench.num_lanes), False)
    failing = [sum(1 for start, _ in flits if not share_ok(capture[start:start + 4], lane))
               for lane in lanes]
    dut._log.info("40-cycle burst on every wire: %d flits rejected, MULTI_ERR %d, LANE_ERR %s, "
                  "failing shares in the capture %s", rejected, multi, charged, failing)
    stop(flags)
    await bench.drain(timeout=40000)
    bench.check()
    assert rejected in (10, 11), f"{rejected} flits rejected"
    assert multi == rejected, f"MULTI_ERR {multi} for {rejected} rejected flits"
    assert charged == failing, f"LANE_ERR {charged}, failing shares {failing}"
    assert all(count >= rejected - 2 for count in failing), f"failing shares {failing}"
    assert await bench.read("b", regs.RX_MASK) == 0
    for name in ("a", "b"):
        assert await bench.read(name, regs.RETRAINS) == 0, f"{name} retrained"


async def kill_nak_flits(wire: Wire, mapping, state: dict) -> None:
    """Zero every flit on the wire whose usable link record carries a NAK."""
    phase = await wire.frame(mapping)
    while state["run"] and (state["limit"] is None or state["killed"] < state["limit"]):
        first, _, decoded = await wire.next_flit(phase, mapping)
        record = decoded.usable_record()
        if record is not None and record.nak:
            await wire.patch(first, [[0] * wire.num_lanes] * 4)
            state["killed"] += 1
            state["last"] = first


async def lost_nak_case(dut, seed: int, limit) -> dict:
    bench = Bench(dut, seed=seed)
    await bring_up(bench)
    if limit is None:
        await bench.write("a", regs.RETRAIN_LIMIT, 0xFFFF)
    flags = saturate(bench, "a") + saturate(bench, "b")
    await ClockCycles(dut.clk, 500)
    for name in ("a", "b"):
        await clear_counters(bench, name, [regs.REPLAYS, regs.NAKS])
    state = {"run": True, "limit": limit, "killed": 0, "last": None}
    mapping = map_fn(0, False, bench.num_lanes)
    cocotb.start_soon(kill_nak_flits(Wire(bench, "ba"), mapping, state))
    await ClockCycles(dut.clk, 40)
    before = cell_bytes(bench, "b")
    bench.burst("ab", ALL_WIRES, 4)
    loss = int(dut.cycle.value)

    # B stops delivering until the lost flit has been resent
    gap = 0
    while True:
        mark = cell_bytes(bench, "b")
        await ClockCycles(dut.clk, 8)
        if cell_bytes(bench, "b") == mark:
            gap += 8
        elif gap >= 32:
            break
        else:
            gap = 0
        assert int(dut.cycle.value) - loss < 3000, "no recovery from the lost NAKs"
    recovered = int(dut.cycle.value) - loss
    state["run"] = False
    await ClockCycles(dut.clk, 1000)
    stop(flags)
    await bench.drain(timeout=40000)
    bench.check()
    result = {"recovered": recovered, "killed": state["killed"], "moved": cell_bytes(bench, "b")
              - before}
    for name in ("a", "b"):
        result[f"replays_{name}"] = await bench.read(name, regs.REPLAYS)
        result[f"naks_{name}"] = await bench.read(name, regs.NAKS)
        result[f"retrains_{name}"] = await bench.read(name, regs.RETRAINS)
    dut._log.info("lost NAKs: %s", result)
    assert state["killed"] > 0, "no B to A flit carried a NAK"
    assert result["replays_a"] >= 1
    for name in ("a", "b"):
        assert result[f"retrains_{name}"] == 0, f"{name} retrained"
    return result


@cocotb.test()
async def test_lost_naks_first_eight(dut):
    """The first 8 B to A flits with a NAK are lost; the next one still starts the replay."""
    result = await lost_nak_case(dut, 503, 8)
    assert result["killed"] == 8
    assert result["recovered"] <= 600, f"recovery took {result['recovered']} cycles"


@cocotb.test()
async def test_lost_naks_until_tx_timer(dut):
    """Every B to A flit with a NAK is lost, so only A's own timer can restart the replay."""
    result = await lost_nak_case(dut, 504, None)
    timeout = 256
    assert result["recovered"] <= 2 * timeout + 400, f"recovery took {result['recovered']} cycles"


@cocotb.test()
async def test_marginal_lane_repair_time(dut):
    bench = Bench(dut, seed=505)
    await bring_up(bench)
    flags = saturate(bench, "a") + saturate(bench, "b")
    await ClockCycles(dut.clk, 500)
    await bench.write("b", regs.INT_STATUS, 0x1FF)
    await bench.write("b", regs.INT_ENABLE, INT_THRESHOLD)
    rates = [0.0] * bench.num_lanes
    rates[10] = MARGINAL_WORD_RATE
    bench.channel("ab", ber=rates, seed=0x7E57)
    event = await wait_irq(bench, "b", 4000)
    await bench.write("b", regs.INT_ENABLE, INT_SWITCHED)
    await bench.write("b", regs.INT_STATUS, INT_THRESHOLD)
    switched = await wait_irq(bench, "b", REPAIR_LIMIT)
    assert await bench.read("b", regs.RX_MASK) == 1 << 10, "switch reported before the map"
    resumed = await next_delivery(bench, "b", REPAIR_LIMIT)
    await bench.write("b", regs.INT_ENABLE, 0)
    repair = resumed - event
    dut._log.info("marginal lane 10, both cell ports saturated: switch %d cycles after the "
                  "threshold event, repair time %d cycles", switched - event, repair)
    await ClockCycles(dut.clk, 1000)
    stop(flags)
    await bench.drain(timeout=40000)
    bench.check()
    await check_maps(bench, 1 << 10, False, False)
    for name in ("a", "b"):
        assert await bench.read(name, regs.RETRAINS) == 0, f"{name} retrained"
    assert repair <= REPAIR_LIMIT, f"repair time {repair} cycles"


@cocotb.test()
async def test_reset_a_with_stalled_class_at_b(dut):
    await reset_one_side(dut, "a", 506, stall=("b", "cell0"))


@cocotb.test()
async def test_warm_retrain_by_command(dut):
    """A retrain command under full traffic in both directions loses nothing."""
    bench = Bench(dut, seed=507)
    await bring_up(bench)
    bench.backpressure(0.1)
    flags = saturate_all(bench)
    await ClockCycles(dut.clk, 1500)
    for name in ("a", "b"):
        await clear_counters(bench, name, [regs.RETRAINS, regs.DROPPED])
    await bench.write("a", regs.CTRL, 0x3)
    await wait_counter_step(bench, "a", regs.RETRAINS, 0, 200)
    await ClockCycles(dut.clk, 64)
    relink = await bench.wait_link_up(timeout=20000)
    dut._log.info("warm retrain by command: link up %d cycles later", relink)
    await ClockCycles(dut.clk, 2000)
    stop(flags)
    await bench.drain(timeout=60000)
    bench.check()
    for name in ("a", "b"):
        assert await bench.read(name, regs.DROPPED) == 0, f"{name} dropped flits"
        assert await bench.read(name, regs.RETRAINS) >= 1, f"{name} did not retrain"
        assert await bench.read(name, regs.CTRL) == 0x1, f"{name} CTRL"


@cocotb.test()
async def test_partner_training_seen_in_flit_mode(dut):
    """With the rejected-flit limit out of reach, B can only follow A's retrain by seeing
    A's training sets in flit mode, which it must do at once."""
    bench = Bench(dut, seed=508)
    await bring_up(bench)
    flags = saturate(bench, "a") + saturate(bench, "b")
    await ClockCycles(dut.clk, 500)
    await bench.write("b", regs.RETRAIN_LIMIT, 0xFFFF)
    await bench.write("a", regs.CTRL, 0x3)
    start = int(dut.cycle.value)
    followed = await wait_counter_step(bench, "b", regs.RETRAINS, 0, 400)
    dut._log.info("B followed A's retrain after %d cycles", followed - start)
    await ClockCycles(dut.clk, 64)
    await bench.wait_link_up(timeout=20000)
    await ClockCycles(dut.clk, 1000)
    stop(flags)
    await bench.drain(timeout=60000)
    bench.check()


@cocotb.test()
async def test_idle_gaps_open_no_nak(dut):
    """On a clean link, single cells separated by 800 idle cycles must never open a NAK
    epoch or make the TX rewind, because only a loss or a stalled ack may do that."""
    bench = Bench(dut, seed=901)
    await bring_up(bench)
    for name in ("a", "b"):
        for cls in CLASSES:
            bench.send(name, cls, bench.rng.randbytes(300 if cls != "ctrl" else 40))
    await bench.drain()
    for name in ("a", "b"):
        await clear_counters(bench, name, [regs.NAKS, regs.REPLAYS, regs.RX_REJECTED])
    for _ in range(4):
        await ClockCycles(dut.clk, 800)
        for name in ("a", "b"):
            bench.send(name, "cell0", bench.rng.randbytes(bench.rng.randint(1, 700)))
    await bench.drain()
    await ClockCycles(dut.clk, 1000)
    bench.check()
    counts = {f"{name} {label}": await bench.read(name, addr)
              for name in ("a", "b")
              for label, addr in (("NAKS", regs.NAKS), ("REPLAYS", regs.REPLAYS),
                                  ("RX_REJECTED", regs.RX_REJECTED))}
    dut._log.info("clean link with idle gaps: %s", counts)
    assert not any(counts.values()), f"NAK, rewind or rejected flit on a clean link: {counts}"
    for name in ("a", "b"):
        assert bench.boards[(name, "cell0")].received_cells == 5


DECIDED_WIRE = 6


def training_sets(capture, num_lanes: int) -> list[tuple[int, int, TrainingSet]]:
    """Good training sets in a capture, as (first cycle index, TX lane, set)."""
    found = []
    for lane in range(num_lanes):
        for index in range(len(capture) - 3):
            if not is_training_word(capture[index][lane]):
                continue
            words = [capture[index + word][lane] for word in range(4)]
            decoded, good = TrainingSet.decode(words)
            if good:
                found.append((index, lane, decoded))
    return found


async def decided_mask_at_retrain(dut, seed: int, commander: str) -> None:
    bench = Bench(dut, seed=seed)
    await bring_up(bench)
    await bench.write("b", regs.THRESHOLD, 3)
    await bench.write("b", regs.WINDOW, 200)
    await bench.write("b", regs.LEAD, 200)
    flags = saturate(bench, "a") + saturate(bench, "b")
    await ClockCycles(dut.clk, 500)
    for name in ("a", "b"):
        await clear_counters(bench, name, [regs.RETRAINS, regs.DROPPED])
        await bench.write(name, regs.INT_STATUS, 0x1FF)

    # Wire 6 fails about one flit in ten until B decides on it
    await bench.write("b", regs.INT_ENABLE, INT_THRESHOLD)
    rates = [0.0] * bench.num_lanes
    rates[DECIDED_WIRE] = MARGINAL_WORD_RATE
    bench.channel("ab", ber=rates, seed=0xD6C1DE)
    event = await wait_irq(bench, "b", 4000)
    bench.channel("ab", ber=[0.0] * bench.num_lanes)
    await bench.write("b", regs.INT_ENABLE, 0)

    # Retrain command ten flits after the decision, with both directions captured around it
    capture = cocotb.start_soon(bench.capture_both(64))
    while int(dut.cycle.value) < event + 40:
        await RisingEdge(dut.clk)
    command = int(dut.cycle.value)
    await bench.write(commander, regs.CTRL, 0x3)
    (_, _, ab_flits), (_, _, ba_flits) = await capture
    base = int(dut.ab_capture_start.value) + 1
    requests = [decoded.flit.sideband for _, decoded in ba_flits
                if decoded.accepted and decoded.flit.sideband.msg_type == MSG_MAP_REQ]
    assert requests, "no MAP_REQ from B before the retrain"
    request = requests[0]
    assert request.mask == 1 << DECIDED_WIRE and not request.half, f"MAP_REQ {request}"
    offset, decoded = next((offset, decoded) for offset, decoded in ab_flits if decoded.accepted)
    to_go = (request.switch_flit - decoded.flit.flit_count) % 65536 - (command - base - offset) // 4

    # B's READY and COUNTDOWN sets over the whole training
    trained = training_sets(await bench.capture("ba", 1024), bench.num_lanes)
    asked = sorted({(ts.mask, ts.half) for _, _, ts in trained
                    if ts.state in (TS_READY, TS_COUNTDOWN)})
    await bench.wait_link_up(timeout=RELINK_LIMIT)
    rx_mask = await bench.read("b", regs.RX_MASK)
    dut._log.info("MAP_REQ %s, retrain from %s %d flits before the switch flit; B's READY sets "
                  "ask for (mask, half) %s; B RX_MASK %#x after link-up", request,
                  commander.upper(), to_go, asked, rx_mask)
    assert 150 <= to_go <= 200, f"retrain {to_go} flits before the switch flit"
    assert asked == [(1 << DECIDED_WIRE, 0)], f"B's READY sets ask for {asked}"
    assert rx_mask == 1 << DECIDED_WIRE, f"B RX_MASK {rx_mask:#x}"

    # A to B runs without the wire, and nothing is lost
    await ClockCycles(dut.clk, 200)
    capture, mapping, flits = await bench.capture_flits("ab", 256, 1 << DECIDED_WIRE)
    check_flits(flits, capture, mapping, bench.num_lanes)
    await ClockCycles(dut.clk, 1000)
    stop(flags)
    await bench.drain(timeout=40000)
    bench.check()
    await check_maps(bench, 1 << DECIDED_WIRE, False, False)
    for name in ("a", "b"):
        assert await bench.read(name, regs.DROPPED) == 0, f"{name} dropped flits"
        assert await bench.read(name, regs.RETRAINS) >= 1, f"{name} did not retrain"


@cocotb.test()
async def test_decided_mask_kept_by_retrain_command(dut):
    """A retrain command at B while its switch for wire 6 is pending must carry the decided
    mask into training, so the link comes up without the wire."""
    await decided_mask_at_retrain(dut, 510, "b")


@cocotb.test()
async def test_decided_mask_kept_when_partner_retrains(dut):
    """As above, with A starting the retrain, which B follows from the training sets."""
    await decided_mask_at_retrain(dut, 511, "a")


COUNTDOWN_DELAYS = range(18, 24)
STATE_COUNTDOWN = 3

# Offsets of the second command's access phase from the first read of COUNTDOWN. A read
# every other cycle sees COUNTDOWN in its first cycle or in the one after, and a command
# acts one cycle after its access, so these offsets cover the first 15 cycles of the
# countdown.
SECOND_OFFSETS = range(-1, 13)

# One training takes about 4 * delay + 120 cycles: the partner follows within a channel
# crossing and 12 cycles, each RX finds its lanes from 4 sets and settles for 8 cycles, the
# partner is ready after 4 more sets and a crossing, the countdown takes 8 sets, and flit 0
# needs a last crossing. That is 212 cycles at 23, and 1000 cycles leaves room for the
# partner to restart once more on top, while it stays far below the 8192-cycle training
# timeout.
SECOND_RELINK_LIMIT = 1000

# Two for the commanded side, and one more on each side for following the other's restart
SECOND_RETRAIN_LIMIT = 3


class PinApb:
    """Register accesses driven on the APB pins of one adapter, placed on exact cycles."""

    def __init__(self, bench: Bench, name: str):
        self.dut = bench.dut
        self.name = name

    def drive(self, **values) -> None:
        for signal, value in values.items():
            getattr(self.dut, f"{self.name}_{signal}").value = value

    def sample(self, signal: str) -> int:
        return int(getattr(self.dut, f"{self.name}_{signal}").value)


async def command_script(bench: Bench, target: str, first: int, second: int | None,
                         timeout: int = 2000, first_side: str = "a"):
    """Write 3 to the first side's CTRL with its access phase in cycle ``first``, and read
    the target's STATUS in every other cycle from first + 2. With ``second`` the reads stop
    in time for a write of 3 to the target's CTRL in that cycle, and otherwise at the first
    read that shows COUNTDOWN. Returns the cycle of that read, or None."""
    dut = bench.dut
    buses = {first_side: PinApb(bench, first_side), target: PinApb(bench, target)}
    plan = {name: {} for name in buses}
    plan[first_side][first - 1] = ("setup", regs.CTRL, 1, 3)
    plan[first_side][first] = ("access",)
    last = first + timeout if second is None else second - 2
    for read in range(first + 2, last + 1, 2):
        plan[target][read - 1] = ("setup", regs.STATUS, 0, 0)
        plan[target][read] = ("access",)
    if second is not None:
        plan[target][second - 1] = ("setup", regs.CTRL, 1, 3)
        plan[target][second] = ("access",)
    end = max(max(steps) for steps in plan.values())

    await FallingEdge(dut.clk)
    assert int(dut.cycle.value) < first - 1, f"script for cycle {first} started too late"
    while int(dut.cycle.value) < first - 1:
        await FallingEdge(dut.clk)
    seen = None
    for cycle in range(first - 1, end + 1):
        assert int(dut.cycle.value) == cycle, f"script lost its place at cycle {cycle}"
        reading = False
        for name, bus in buses.items():
            step = plan[name].get(cycle)
            if step is None:
                bus.drive(psel=0, penable=0)
            elif step[0] == "setup":
                bus.drive(psel=1, penable=0, paddr=step[1], pwrite=step[2], pwdata=step[3])
            else:
                bus.drive(penable=1)
                reading |= name == target and cycle > first and cycle != second
        if reading:
            await ReadOnly()
            assert buses[target].sample("pready") == 1, f"pready low in cycle {cycle}"
            if buses[target].sample("prdata") & 7 == STATE_COUNTDOWN and seen is None:
                seen = cycle
                if second is None:
                    break
        await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    for bus in buses.values():
        bus.drive(psel=0, penable=0)
    return seen


async def relink_after(bench: Bench, start: int, what: str) -> int:
    """Cycles from start until both sides read link up in flit mode, under a cycle watchdog."""
    dut = bench.dut
    while True:
        states = [await bench.read(name, regs.STATUS) for name in ("a", "b")]
        if all(state & regs.STATUS_LINK_UP and state & 7 == regs.STATE_FLIT for state in states):
            return int(dut.cycle.value) - start
        if int(dut.cycle.value) - start > SECOND_RELINK_LIMIT:
            retrains = [await bench.read(name, regs.RETRAINS) for name in ("a", "b")]
            raise AssertionError(f"{what}: link not up {SECOND_RELINK_LIMIT} cycles after the "
                                 f"last command, STATUS {[hex(state) for state in states]}, "
                                 f"RETRAINS {retrains}")


def next_script_start(bench: Bench) -> int:
    """A cycle at least 8 ahead on a fixed phase of 64, so that every first command lands at
    the same point of the training set and flit grids."""
    now = int(bench.dut.cycle.value)
    return now + 8 + (-(now + 8)) % 64


async def reset_apart(bench: Bench, later: int, cycles: int = 8) -> None:
    """Reset both sides and release B's reset a few cycles after A's, so that the two ends
    keep their set and flit boundaries on different cycles."""
    dut = bench.dut
    await RisingEdge(dut.clk)
    for name in ("a", "b"):
        bench.sides[name].reset.value = 0
    await ClockCycles(dut.clk, cycles)
    await FallingEdge(dut.clk)
    bench.sides["a"].reset.value = 1
    for _ in range(later):
        await FallingEdge(dut.clk)
    bench.sides["b"].reset.value = 1


async def second_command(bench: Bench, side: str, delay: int, lead: int,
                         offset: int) -> tuple[int, str]:
    """Two retrain commands to one side, the second offset cycles after the cycle in which the
    first COUNTDOWN read is due. Returns the cycle of the second command and the case's name."""
    await ClockCycles(bench.dut.clk, 64)
    for name in ("a", "b"):
        await bench.write(name, regs.RETRAINS, 0)
    first = next_script_start(bench)
    second = first + lead + offset
    what = (f"delay {delay}, second command to {side.upper()} {offset} cycles after "
            "its first COUNTDOWN read")
    seen = await command_script(bench, side, first, second, first_side=side)
    if second - 2 >= first + lead:
        assert seen == first + lead, f"{what}: COUNTDOWN read at {seen} this time"
    else:
        assert seen is None, f"{what}: COUNTDOWN read early, at {seen - first}"
    return second, what


async def second_command_sweep(dut, seed: int, side: str, later: int, delays=COUNTDOWN_DELAYS,
                               offsets=SECOND_OFFSETS) -> None:
    bench = Bench(dut, seed=seed)
    for delay in delays:
        for direction in ("ab", "ba"):
            bench.channel(direction, delay=delay)
        await reset_apart(bench, later)
        await bench.wait_link_up()
        flags = saturate_all(bench)
        await ClockCycles(dut.clk, 300)

        # Where the countdown starts after a first command
        first = next_script_start(bench)
        seen = await command_script(bench, side, first, None, first_side=side)
        assert seen is not None, f"delay {delay}: {side.upper()} never read COUNTDOWN"
        single = await relink_after(bench, first, f"delay {delay}, one command")
        lead = seen - first

        relinks = []
        for offset in offsets:
            second, what = await second_command(bench, side, delay, lead, offset)
            relink = await relink_after(bench, second, what)
            retrains = [await bench.read(name, regs.RETRAINS) for name in ("a", "b")]
            assert retrains[0 if side == "a" else 1] >= 2, f"{what}: RETRAINS {retrains}"
            assert max(retrains) <= SECOND_RETRAIN_LIMIT, f"{what}: RETRAINS {retrains}"
            relinks.append((offset, relink, retrains))
        dut._log.info("delay %d: %s reads COUNTDOWN %d cycles after its command, link up %d "
                      "cycles after one command; after a second command (offset, cycles, "
                      "RETRAINS) %s", delay, side.upper(), lead, single, relinks)

        await ClockCycles(dut.clk, 500)
        stop(flags)
        await bench.drain(timeout=40000)
        bench.check()
        for name in ("a", "b"):
            assert await bench.read(name, regs.DROPPED) == 0, f"delay {delay}: {name} dropped"


@cocotb.test()
async def test_second_retrain_command_early_in_countdown(dut):
    """Two retrain commands to A over channels of 18 to 23 cycles, the second early in A's
    countdown. The link must come back within about one more training, losing nothing."""
    await second_command_sweep(dut, 512, "a", 0)


@cocotb.test()
async def test_second_retrain_command_with_ends_apart(dut):
    """As above with the commands to B, whose reset ends 2 cycles after A's."""
    await second_command_sweep(dut, 513, "b", 2)


LONG_DELAYS = (32, 40, 48, 56, 64)
LONG_OFFSETS = range(32)


def long_relink_limit(delay: int) -> int:
    """A bring-up from reset at a 16-cycle channel takes at most about 190 cycles, three
    crossings and 142 cycles. After the second command the partner needs one more crossing
    and up to 20 cycles to see the restart and act, and the STATUS polls add about 12. A
    restart causes at most one restart of the partner, which is inside this training, so
    4 * delay + 200 leaves 26 cycles of margin and no room for a second round trip."""
    return 4 * delay + 200


async def poll_relink(bench: Bench, start: int, limit: int):
    """Cycles from start until both sides read link up in flit mode, or None after limit,
    with the last STATUS values."""
    dut = bench.dut
    while True:
        states = [await bench.read(name, regs.STATUS) for name in ("a", "b")]
        if all(state & regs.STATUS_LINK_UP and state & 7 == regs.STATE_FLIT for state in states):
            return int(dut.cycle.value) - start, states
        if int(dut.cycle.value) - start > limit:
            return None, states


async def long_channel_start(bench: Bench, side: str, later: int, delay: int):
    """Reset both ends over the given channel, start traffic, and find how long after a
    single command the side reads COUNTDOWN."""
    dut = bench.dut
    for direction in ("ab", "ba"):
        bench.channel(direction, delay=delay)

    # The reset outlasts the channel, because training sets still in flight from before it
    # can hold an RX trained on their word positions until the training timeout
    await reset_apart(bench, later, delay + 8)
    await bench.wait_link_up()
    bench.protect_from_now()
    flags = saturate_all(bench)
    await ClockCycles(dut.clk, 300)

    first = next_script_start(bench)
    seen = await command_script(bench, side, first, None, first_side=side)
    assert seen is not None, f"delay {delay}: {side.upper()} never read COUNTDOWN"
    single, states = await poll_relink(bench, first, long_relink_limit(delay))
    assert single is not None, (f"delay {delay}: link not up {long_relink_limit(delay)} cycles "
                                f"after one command, STATUS {[hex(state) for state in states]}")
    return flags, seen - first, single


async def long_channel_sweep(dut, seed: int, side: str, later: int, delays=LONG_DELAYS,
                             offsets=LONG_OFFSETS) -> None:
    bench = Bench(dut, seed=seed)
    commanded = 0 if side == "a" else 1
    failures = []
    cases = 0
    for delay in delays:
        limit = long_relink_limit(delay)
        flags, lead, single = await long_channel_start(bench, side, later, delay)
        relinks = []
        for offset in offsets:
            cases += 1
            second, what = await second_command(bench, side, delay, lead, offset)
            relink, states = await poll_relink(bench, second, limit)
            retrains = [await bench.read(name, regs.RETRAINS) for name in ("a", "b")]

            # A livelocked pair is reset, and the sweep goes on so that every failing case is
            # listed. Cells in flight at that reset may be lost.
            if relink is None:
                failures.append(f"{what}: link not up {limit} cycles after the second command, "
                                f"STATUS {[hex(state) for state in states]}, RETRAINS {retrains}")
                stop(flags)
                bench.allow_losses()
                flags, lead, _ = await long_channel_start(bench, side, later, delay)
                continue

            # Two own commands, one follow of the first and at most one of the second
            partner = retrains[1 - commanded]
            if retrains[commanded] != 2 or not 1 <= partner <= 2:
                failures.append(f"{what}: RETRAINS {retrains}")
            relinks.append((offset, relink, retrains))
        dut._log.info("delay %d: %s reads COUNTDOWN %d cycles after its command, link up %d "
                      "cycles after one command; after a second command (offset, cycles, "
                      "RETRAINS) %s", delay, side.upper(), lead, single, relinks)

        await ClockCycles(dut.clk, 500)
        stop(flags)
        await bench.drain(timeout=40000)
        bench.check()
        for name in ("a", "b"):
            assert await bench.read(name, regs.DROPPED) == 0, f"delay {delay}: {name} dropped"
    assert not failures, f"{len(failures)} of {cases} cases failed:\n" + "\n".join(failures)


# The two ends' set boundaries are a cycle apart, the commanded side's a cycle later, where a
# second command from 8 cycles into the countdown kept the old design restarting
@cocotb.test()
async def test_second_retrain_command_to_a_at_long_channels(dut):
    """Both commands to A over channels of 32 to 64 cycles, the second 0 to 31 cycles into
    A's countdown, where the partner's countdown can be one it started before it saw A's
    restart."""
    await long_channel_sweep(dut, 514, "a", 3)


@cocotb.test()
async def test_second_retrain_command_to_b_at_long_channels(dut):
    """As above with both commands to B."""
    await long_channel_sweep(dut, 515, "b", 1)


@cocotb.test()
async def test_second_retrain_command_through_the_host(dut):
    """At a 32-cycle channel, the host writes 3 to B's CTRL, polls B's STATUS until it
    reads COUNTDOWN, waits 8 cycles and writes 3 again. Through the host's own latency the
    second write's access phase comes 10 or 11 cycles after the read."""
    bench = Bench(dut, seed=516)
    delay = 32
    limit = long_relink_limit(delay)
    flags, _, _ = await long_channel_start(bench, "b", 1, delay)
    await ClockCycles(dut.clk, 64)
    for name in ("a", "b"):
        await bench.write(name, regs.RETRAINS, 0)
    await bench.write("b", regs.CTRL, 0x3)
    start = int(dut.cycle.value)
    while (await bench.read("b", regs.STATUS)) & 7 != STATE_COUNTDOWN:
        assert int(dut.cycle.value) - start < limit, "B never read COUNTDOWN"
    await ClockCycles(dut.clk, 8)
    second = int(dut.cycle.value)
    await bench.write("b", regs.CTRL, 0x3)
    relink, states = await poll_relink(bench, second, limit)
    retrains = [await bench.read(name, regs.RETRAINS) for name in ("a", "b")]
    what = "delay 32, second command to B 8 cycles after its first COUNTDOWN read by the host"
    assert relink is not None, (f"{what}: link not up {limit} cycles after the second command, "
                                f"STATUS {[hex(state) for state in states]}, RETRAINS {retrains}")
    dut._log.info("%s: link up %d cycles after the second command, RETRAINS %s", what, relink,
                  retrains)
    assert retrains[1] == 2 and 1 <= retrains[0] <= 2, f"{what}: RETRAINS {retrains}"
    stop(flags)
    await bench.drain(timeout=40000)
    bench.check()
