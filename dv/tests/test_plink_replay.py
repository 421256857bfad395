"""Package link replay, review cases and error cases, with both cell ports busy both ways."""

import random

import cocotb
from cocotb.triggers import ClockCycles
from cocotb.utils import get_sim_time

from kor_plink_checker import FlitRecord, check_flit_log, read_flit_log
from kor_plink_model import (CODEWORD_SYMBOLS, CODEWORDS, CRC_OFFSET, HEADER_BYTES, KIND_DATA,
                             SEQ_MOD, Header, Request, SlotDescriptor, apply_errors,
                             burst_errors, content_to_lanes, crc64_xz, decode_flit, make_flit,
                             miscorrected_pair, symbol_position)
from plink_env import (CELL_CLASSES, COLD_RESTARTS, CRC_REJECTS, CTRL,
                       CTRL_ENABLE, CTRL_RETRAIN, ERROR_COUNTERS, FEC_REJECTS, FLUSH_DROPPED,
                       INT_STATUS, REQ_QUEUED, REQ_SENT, REQ_TIMEOUTS, REQUEST_TIMEOUT,
                       RETRAIN_LIMIT, RETRAINS, RX_DATA, RX_DUPLICATES, SIDES,
                       TX_DATA, TX_REPLAYS, UNCORRECTABLE, PlinkEnv, Rule, lane_corrected,
                       pause_pattern)

CHANNEL = 64
BACKPRESSURE = 0.2
FLIT = 4
LINK_UP_TIMEOUT = 5000

# Figures from the Targets and Receiver details sections of the specification
RECOVERY_TARGET = 2 * CHANNEL + 64
DEFAULT_REQUEST_TIMEOUT = 256
MARK_EXPIRY_MAX = DEFAULT_REQUEST_TIMEOUT * 3 // 2

# A header leaves the flit TX some cycles after the request it carries was made, so request
# and re-request times read from the channel are allowed this much either way, as the
# protocol checker of the model allows
PIPELINE_SLACK = 16
TIMEOUT_RECOVERY_TARGET = MARK_EXPIRY_MAX + PIPELINE_SLACK + RECOVERY_TARGET

# Below the 150-cycle round trip of a request and its replay, so that every request times out
SHORT_REQUEST_TIMEOUT = 64

INT_PROTOCOL_ERROR = 1 << 5
SEQ_REWRITE = 0x202


# Figures
def figure(env: PlinkEnv, name: str, value, target: str, passed: bool) -> None:
    env.log.info("FIGURE | %s | %s | target %s | %s", name, value, target,
                 "PASS" if passed else "FAIL")


# Bring-up and wrap-up
async def start(dut, delay: int = CHANNEL, backpressure: float = BACKPRESSURE,
                settle: int = 300, registers: dict | None = None) -> PlinkEnv:
    env = PlinkEnv(dut)
    for channel in env.channels.values():
        channel.set_delay(delay)
    await env.reset()
    for (name, address), value in (registers or {}).items():
        await env.write(name, address, value)
    await env.wait_link_up(timeout=LINK_UP_TIMEOUT)
    env.flags = [env.saturate(name, cls) for name in SIDES for cls in CELL_CLASSES]
    if backpressure:
        env.backpressure(backpressure)
    await ClockCycles(dut.clk, settle)
    return env


def check_log(env: PlinkEnv, **settings) -> list:
    logged = env.flit_records()
    if not logged:
        return ["flit log: no flit was logged"]
    report = check_flit_log(logged, delay=env.channels["ab"].delay(),
                            depths=(env.cell_slots, env.cell_slots, env.ctrl_slots),
                            ctrl_en=env.ctrl_en, **settings)
    env.log.info("flit log: %d records, %s", len(logged), report.counts)
    return [f"flit log: {violation}" for violation in report.violations]


async def finish(env: PlinkEnv, drain: int = 60000, **settings) -> None:
    for flag in env.flags:
        flag["run"] = False
    env.no_backpressure()
    await env.drain(timeout=drain)
    await ClockCycles(env.dut.clk, 200)
    env.report()
    problems = []
    for board in env.boards.values():
        problems += board.errors
    violations = int(env.dut.protocol_violations.value)
    if violations:
        problems.append(f"{violations} port rule violations in the harness checkers")
    problems += check_log(env, **settings)
    assert not problems, "\n".join(problems[:20])


async def snapshot(env: PlinkEnv, name: str, addresses: dict) -> dict:
    return {key: await env.read(name, address) for key, address in addresses.items()}


async def changes(env: PlinkEnv, name: str, before: dict, addresses: dict) -> dict:
    after = await snapshot(env, name, addresses)
    return {key: after[key] - before[key] for key in addresses}


COUNTERS = {"TX_DATA": TX_DATA, "TX_REPLAYS": TX_REPLAYS, "RX_DATA": RX_DATA,
            "RX_DUPLICATES": RX_DUPLICATES, "REQ_SENT": REQ_SENT, "REQ_QUEUED": REQ_QUEUED,
            "REQ_TIMEOUTS": REQ_TIMEOUTS, "CRC_REJECTS": CRC_REJECTS,
            "FEC_REJECTS": FEC_REJECTS, "UNCORRECTABLE": UNCORRECTABLE, "RETRAINS": RETRAINS,
            "COLD_RESTARTS": COLD_RESTARTS, "FLUSH_DROPPED": FLUSH_DROPPED, **ERROR_COUNTERS}


async def counters(env: PlinkEnv) -> dict:
    return {name: await snapshot(env, name, COUNTERS) for name in SIDES}


async def counter_changes(env: PlinkEnv, before: dict) -> dict:
    return {name: await changes(env, name, before[name], COUNTERS) for name in SIDES}


def assert_no_protocol_errors(seen: dict) -> None:
    wrong = {(name, key): value for name in SIDES for key, value in seen[name].items()
             if (key in ERROR_COUNTERS or key == "COLD_RESTARTS") and value}
    assert not wrong, f"protocol errors or cold restarts where none was provoked: {wrong}"


# Rules and their hits
def next_seq(env: PlinkEnv, direction: str, ahead: int = 20) -> int:
    return (env.channels[direction].count("last_seq") + ahead) % SEQ_MOD


def lose_new(seq: int) -> Rule:
    return Rule(kind="data", seq=seq, replay=False, lose=True)


def lose_replay(seq: int, every: bool = False) -> Rule:
    return Rule(kind="data", seq=seq, replay=True, lose=True, every=every)


async def wait_rule(env: PlinkEnv, direction: str, index: int, hits: int = 1,
                    timeout: int = 4000) -> int:
    channel = env.channels[direction]
    # A rule armed in this time step clears its hits at the next edge
    await ClockCycles(env.dut.clk, 2)
    start_cycle = env.cycle()
    while channel.hits(index) < hits:
        assert env.cycle() - start_cycle < timeout, \
            f"rule {index} of channel {direction} hit {channel.hits(index)} of {hits} times"
        await ClockCycles(env.dut.clk, 2)
    return channel.hit_cycle(index)


def count_at(env: PlinkEnv, direction: str, cycle: int) -> int:
    """Index since flit mode began of the flit whose beat 0 is on the channel in cycle."""
    channel = env.channels[direction]
    offset = cycle - channel.count("mode_cycle")
    assert offset >= 0 and offset % FLIT == 0, \
        f"cycle {cycle} is not a flit start of channel {direction} ({channel.counts()})"
    return offset // FLIT


def first_clean_after(cycle: int, hit_cycles: list) -> int:
    while cycle in hit_cycles:
        cycle += FLIT
    return cycle


# Flit log of one direction, judged by the model's decoder
def records(env: PlinkEnv, direction: str) -> list:
    return [record for record in read_flit_log(f"flits_{direction}.log")
            if isinstance(record, FlitRecord) and record.cycle >= env.start_cycle]


def accepted(record: FlitRecord) -> bool:
    if record.rx_beats is not None:
        return decode_flit(record.rx_beats).accepted
    return record.injection in ("", "none")


def new_requests(flits: list, after: int = -1) -> list:
    """(record, request) for every header whose newest request is new."""
    found = []
    previous = None
    for record in flits:
        request = record.header.req0
        if request.valid and (previous is None or request.number != previous):
            if record.cycle > after:
                found.append((record, request))
        previous = request.number if request.valid else None
    return found


def request_headers(flits: list, seq: int, after: int) -> list:
    return [record for record, request in new_requests(flits, after) if request.seq == seq]


def copies(flits: list, seq: int, after: int, until: float = float("inf")) -> list:
    return [record for record in flits
            if after < record.cycle < until and record.header.kind == KIND_DATA
            and record.header.seq == seq]


def first_accepted(flits: list, after: int) -> FlitRecord:
    return next((record for record in flits if record.cycle > after and accepted(record)), None)


def recovery(env: PlinkEnv, direction: str, seq: int, lost_cycle: int) -> tuple:
    """Cycles from the arrival of the first good flit behind a lost flit to the arrival of
    the first accepted copy of the lost flit, with that copy."""
    flits = records(env, direction)
    good = first_accepted(flits, lost_cycle)
    fixed = next((record for record in copies(flits, seq, lost_cycle) if accepted(record)),
                 None)
    assert good is not None, f"no good flit on {direction} after cycle {lost_cycle}"
    assert fixed is not None, f"flit {seq} lost at cycle {lost_cycle} never arrived"
    return fixed.rx_cycle - good.rx_cycle, fixed


def new_flit_count(flits: list, start_cycle: int, end_cycle: int) -> int:
    return sum(1 for record in flits if start_cycle <= record.cycle < end_cycle
               and record.header.kind == KIND_DATA and not record.header.replay)


def assert_no_stall(env: PlinkEnv, direction: str, start_cycle: int, cycles: int = 1200,
                    share: float = 0.8) -> None:
    """A stalled window lets through at most 128 new flits; a running link about one a flit
    time."""
    sent = new_flit_count(records(env, direction), start_cycle, start_cycle + cycles)
    assert sent >= share * cycles / FLIT, \
        f"channel {direction}: only {sent} new DATA flits in {cycles} cycles from {start_cycle}"


async def wait_past(env: PlinkEnv, cycle: int) -> None:
    if env.cycle() < cycle:
        await ClockCycles(env.dut.clk, cycle - env.cycle())


# Chosen corruptions built with the model's codec
def seq_rewrite_errors(seq_xor: int) -> list:
    """Bad bytes that turn a flit into a valid one whose sequence number is XORed with
    seq_xor. CRC and RS are linear, so the change does not depend on the flit. In every
    codeword touched we leave one byte of the change out, which the decoder then puts in."""
    body = bytearray(CRC_OFFSET)
    body[:HEADER_BYTES] = (seq_xor << 8).to_bytes(HEADER_BYTES, "little")
    crc = crc64_xz(bytes(body)) ^ crc64_xz(bytes(CRC_OFFSET))
    lanes = content_to_lanes(bytes(body) + crc.to_bytes(8, "little"))
    errors = []
    for codeword in range(CODEWORDS):
        changed = [(lane, q, lanes[lane][q]) for lane, q in
                   (symbol_position(codeword, symbol) for symbol in range(CODEWORD_SYMBOLS))
                   if lanes[lane][q]]
        errors += changed[1:]
    return errors


def sample_flit(seq: int, rng: random.Random) -> tuple:
    descs = [SlotDescriptor(valid=1, cls=slot % 2, count=64, index=rng.randrange(4096))
             for slot in range(4)]
    header = Header(kind=KIND_DATA, seq=seq, next=(seq + 1) % SEQ_MOD, ack=rng.randrange(1024),
                    req0=Request(1, 7, rng.randrange(1024)), credits=[512, 700, 128],
                    descs=descs)
    return header, rng.randbytes(256)


def judge(errors: list, seq: int, rng: random.Random):
    header, payload = sample_flit(seq, rng)
    return header, decode_flit(apply_errors(make_flit(header, payload), errors))


# Request loss, from the time a request header leaves after a loss
async def lose_and_find_request(env: PlinkEnv, losses: int) -> tuple:
    """Lose losses new flits from A in a row and find the B header that first asks for the
    oldest of them. Gives the cycles from the first good flit behind the losses to that
    header, and the B headers that carry its request."""
    ab = env.channels["ab"]
    target = next_seq(env, "ab")
    for index in range(losses):
        ab.arm(index, lose_new(target + index))
    hit_cycles = [await wait_rule(env, "ab", index) for index in range(losses)]
    good = first_clean_after(hit_cycles[0], hit_cycles)
    await ClockCycles(env.dut.clk, 3 * CHANNEL + 300)
    for index in range(losses):
        ab.disarm(index)

    flits = records(env, "ba")
    headers = request_headers(flits, target, hit_cycles[0])
    assert headers, f"B never asked for flit {target} lost at cycle {hit_cycles[0]}"
    first = headers[0]
    number = first.header.req0.number
    carried = [record for record in flits if record.cycle >= first.cycle and
               number in {request.number for request in (record.header.req0,
                                                         record.header.req1) if request.valid}]
    return first.cycle - good, carried, target, hit_cycles[0]


async def lose_request_headers(env: PlinkEnv, losses: int, offset: int, headers: int) -> tuple:
    """Lose losses new flits from A, and the B headers that carry the request for the first
    of them, found offset cycles after the first good flit behind the losses."""
    ab = env.channels["ab"]
    ba = env.channels["ba"]
    target = next_seq(env, "ab")
    for index in range(losses):
        ab.arm(index, lose_new(target + index))
    hit_cycles = [await wait_rule(env, "ab", index, timeout=4000) for index in range(losses)]
    good = first_clean_after(hit_cycles[0], hit_cycles)
    first_count = count_at(env, "ba", good + offset)
    assert env.cycle() < good + offset - 2, "too late to arm the reverse rules"
    for index in range(headers):
        ba.arm(index, Rule(count=first_count + index, lose=True))
    return target, hit_cycles, good, good + offset


def check_lost_headers(env: PlinkEnv, target: int, header_cycle: int, headers: int) -> None:
    flits = records(env, "ba")
    lost = [record for record in flits if header_cycle <= record.cycle
            < header_cycle + headers * FLIT]
    assert len(lost) == headers and all(not accepted(record) for record in lost), \
        f"B headers from cycle {header_cycle} not all lost: {[r.injection for r in lost]}"
    request = lost[0].header.req0
    assert request.valid and request.seq == target, \
        f"B header lost at cycle {header_cycle} carries {request}, not the request for {target}"


@cocotb.test()
async def test_request_header_lost(dut):
    """The B header that first carries a request is lost. The next header repeats the request,
    so A replays with no timer and no window stall."""
    env = await start(dut)

    # Find where the first request header falls after a loss, with nothing lost on the way back
    offset, carried, probe, probe_lost = await lose_and_find_request(env, 1)
    env.log.info("probe: B asked for %d %d cycles after the first good flit; request carried "
                 "by %d headers", probe, offset, len(carried))
    probe_time, _ = recovery(env, "ab", probe, probe_lost)
    figure(env, "single loss recovery (cycles)", probe_time, f"<= {RECOVERY_TARGET}",
           probe_time <= RECOVERY_TARGET)

    before = await counters(env)
    target, hit_cycles, good, header_cycle = await lose_request_headers(env, 1, offset, 1)
    await ClockCycles(dut.clk, 3 * CHANNEL + 400)
    env.channels["ba"].disarm(0)
    check_lost_headers(env, target, header_cycle, 1)
    time, fixed = recovery(env, "ab", target, hit_cycles[0])
    limit = RECOVERY_TARGET + FLIT
    figure(env, "request header lost, recovery (cycles)", time, f"<= {limit}", time <= limit)
    await ClockCycles(dut.clk, 1200)
    assert_no_stall(env, "ab", hit_cycles[0])
    seen = await counter_changes(env, before)
    env.log.info("counter changes: %s", seen)
    assert seen["b"]["REQ_TIMEOUTS"] == 0, "B needed its request timer for a single lost header"
    assert seen["a"]["TX_REPLAYS"] >= 1
    assert_no_protocol_errors(seen)
    assert time <= limit, f"flit {target} recovered {time} cycles after the first good flit"
    await finish(env)


@cocotb.test()
async def test_two_reverse_flits_lost(dut):
    """Three A flits lost in a row make B send three requests in a row. The two B headers that
    carry the first request are lost, so only REQUEST_TIMEOUT brings that flit back."""
    env = await start(dut)
    offset, carried, _, _ = await lose_and_find_request(env, 3)
    env.log.info("probe: first request %d cycles after the first good flit, carried by the "
                 "headers at %s", offset, [record.cycle for record in carried[:6]])
    assert 2 <= len(carried) <= 4 and carried[-1].cycle - carried[0].cycle == \
        FLIT * (len(carried) - 1), \
        f"the first request rides in headers {[r.cycle for r in carried]}, not a short run"
    headers = len(carried)
    await ClockCycles(dut.clk, 600)

    before = await counters(env)
    target, hit_cycles, good, header_cycle = await lose_request_headers(env, 3, offset, headers)
    await ClockCycles(dut.clk, 3 * CHANNEL + MARK_EXPIRY_MAX + 600)
    for index in range(headers):
        env.channels["ba"].disarm(index)
    check_lost_headers(env, target, header_cycle, headers)

    flits = records(env, "ba")
    asks = request_headers(flits, target, hit_cycles[0])
    assert len(asks) >= 2, f"B asked for {target} {len(asks)} times after losing its request"
    again = asks[1].cycle - asks[0].cycle
    low = DEFAULT_REQUEST_TIMEOUT - PIPELINE_SLACK
    high = MARK_EXPIRY_MAX + PIPELINE_SLACK
    figure(env, "two reverse flits lost, re-request after (cycles)", again,
           f"{low} to {high}", low <= again <= high)
    time, _ = recovery(env, "ab", target, hit_cycles[0])
    figure(env, "two reverse flits lost, recovery (cycles)", time,
           f"<= {TIMEOUT_RECOVERY_TARGET}", time <= TIMEOUT_RECOVERY_TARGET)
    seen = await counter_changes(env, before)
    env.log.info("%d headers lost; counter changes: %s", headers, seen)
    assert seen["b"]["REQ_TIMEOUTS"] >= 1, "B counted no request timeout"
    assert_no_protocol_errors(seen)
    assert low <= again <= high, f"re-request {again} cycles after the lost request"
    assert time <= TIMEOUT_RECOVERY_TARGET, f"flit {target} recovered after {time} cycles"
    await finish(env)


@cocotb.test()
async def test_replay_lost(dut):
    """The replay of a lost flit is lost too, and REQUEST_TIMEOUT asks for it again."""
    env = await start(dut)
    ab = env.channels["ab"]
    before = await counters(env)
    target = next_seq(env, "ab")
    ab.arm(0, lose_new(target))
    ab.arm(1, lose_replay(target))
    lost_cycle = await wait_rule(env, "ab", 0)
    await wait_rule(env, "ab", 1, timeout=1000)
    await ClockCycles(dut.clk, 3 * CHANNEL + MARK_EXPIRY_MAX + 400)

    asks = request_headers(records(env, "ba"), target, lost_cycle)
    assert len(asks) >= 2, f"B asked for {target} {len(asks)} times"
    again = asks[1].cycle - asks[0].cycle
    low = DEFAULT_REQUEST_TIMEOUT - PIPELINE_SLACK
    high = MARK_EXPIRY_MAX + PIPELINE_SLACK
    figure(env, "replay lost, re-request after (cycles)", again, f"{low} to {high}",
           low <= again <= high)
    time, _ = recovery(env, "ab", target, lost_cycle)
    figure(env, "replay lost, recovery (cycles)", time, f"<= {TIMEOUT_RECOVERY_TARGET}",
           time <= TIMEOUT_RECOVERY_TARGET)
    seen = await counter_changes(env, before)
    env.log.info("counter changes: %s", seen)
    assert seen["b"]["REQ_TIMEOUTS"] >= 1 and seen["a"]["TX_REPLAYS"] >= 2, seen
    assert seen["b"]["FEC_REJECTS"] == 2, seen
    assert_no_protocol_errors(seen)
    assert low <= again <= high, f"re-request {again} cycles after the first request"
    assert time <= TIMEOUT_RECOVERY_TARGET, f"flit {target} recovered after {time} cycles"
    await finish(env)


@cocotb.test()
async def test_request_at_warm_retrain(dut):
    """A retrains warm while B's request for a lost flit is on its way to A. After training B
    asks again and the flit is delivered."""
    env = await start(dut)
    ab = env.channels["ab"]
    before = await counters(env)
    target = next_seq(env, "ab")
    ab.arm(0, lose_new(target))
    lost_cycle = await wait_rule(env, "ab", 0)

    # Retrain A as soon as B's request header is on the channel
    start_cycle = env.cycle()
    asks = []
    while not asks:
        assert env.cycle() - start_cycle < 3 * CHANNEL + 200, f"B never asked for {target}"
        await ClockCycles(dut.clk, FLIT)
        asks = request_headers(records(env, "ba"), target, lost_cycle)
    await env.write("a", CTRL, CTRL_ENABLE | CTRL_RETRAIN)
    retrain_cycle = env.cycle()
    env.log.info("flit %d lost at %d, requested by B at %d, A retrained at %d", target,
                 lost_cycle, asks[0].cycle, retrain_cycle)
    await ClockCycles(dut.clk, 300)
    await env.wait_link_up(timeout=LINK_UP_TIMEOUT)
    await ClockCycles(dut.clk, 3 * CHANNEL + 600)

    ab_flits = records(env, "ab")
    early = [record for record in copies(ab_flits, target, lost_cycle, retrain_cycle)
             if record.header.replay]
    assert not early, f"A replayed {target} before the retrain, so no request was in flight"
    flits = records(env, "ba")
    later = request_headers(flits, target, retrain_cycle)
    assert later, f"B did not ask for {target} again after the retrain"
    total, fixed = recovery(env, "ab", target, lost_cycle)
    resumed = first_accepted(ab_flits, retrain_cycle + CHANNEL)
    after_training = fixed.rx_cycle - resumed.rx_cycle
    figure(env, "request at warm retrain, recovery from the loss (cycles)", total,
           "none stated", True)
    figure(env, "request at warm retrain, recovery after training (cycles)", after_training,
           f"<= {RECOVERY_TARGET}", after_training <= RECOVERY_TARGET)
    seen = await counter_changes(env, before)
    env.log.info("counter changes: %s", seen)
    assert seen["a"]["RETRAINS"] >= 1 and seen["b"]["RETRAINS"] >= 1, seen
    assert_no_protocol_errors(seen)
    assert after_training <= RECOVERY_TARGET, \
        f"flit {target} arrived {after_training} cycles after the first flit after training"
    await finish(env)


@cocotb.test()
async def test_replayed_twice_behind_gap(dut):
    """Flit G and every replay of it are lost for a while, so E waits on G. Flit F ahead of it
    is lost once and, with a short request timer at B, asked for and replayed twice. The
    second copy arrives while E still waits on G and must be dropped as a duplicate."""
    env = await start(dut, registers={("b", REQUEST_TIMEOUT): SHORT_REQUEST_TIMEOUT})
    ab = env.channels["ab"]
    before = await counters(env)
    gap = next_seq(env, "ab")
    late = (gap + 3) % SEQ_MOD
    ab.arm(0, lose_new(gap))
    ab.arm(1, lose_replay(gap, every=True))
    ab.arm(2, lose_new(late))
    ab.arm(3, Rule(kind="data", seq=late, replay=True, every=True))
    await wait_rule(env, "ab", 0)
    await wait_rule(env, "ab", 3, hits=2, timeout=3000)
    await ClockCycles(dut.clk, CHANNEL + 100)
    ab.disarm(1)
    release_cycle = env.cycle()
    await ClockCycles(dut.clk, 3 * CHANNEL + 600)
    ab.disarm(3)

    flits = records(env, "ab")
    gap_lost = ab.hit_cycle(0)
    first_gap = next(record for record in copies(flits, gap, gap_lost) if accepted(record))
    late_copies = [record for record in copies(flits, late, gap_lost - 64 * FLIT,
                                               release_cycle) if accepted(record)]
    env.log.info("G %d first accepted at %d (arrival %d); F %d accepted copies at %s", gap,
                 first_gap.cycle, first_gap.rx_cycle, late,
                 [(record.cycle, record.header.replay) for record in late_copies])
    assert len(late_copies) >= 2, f"F {late} arrived {len(late_copies)} times"
    assert all(record.rx_cycle < first_gap.rx_cycle for record in late_copies), \
        "a copy of F arrived after G, so E was not waiting"
    seen = await counter_changes(env, before)
    env.log.info("counter changes: %s", seen)
    assert seen["b"]["RX_DUPLICATES"] >= len(late_copies) - 1, \
        f"{len(late_copies)} copies of F accepted, B counted {seen['b']['RX_DUPLICATES']} " \
        "duplicates"
    assert_no_protocol_errors(seen)
    await finish(env, request_timeout=SHORT_REQUEST_TIMEOUT)


@cocotb.test()
async def test_protocol_error_cold_restart(dut):
    """One A flit is rewritten in the channel into a valid flit with a sequence number 512
    away. B finds the sequence error, and both sides restart cold and flush."""
    rng = random.Random(11)
    errors = seq_rewrite_errors(SEQ_REWRITE)
    assert len(errors) <= 16, f"the rewrite needs {len(errors)} bytes, the rules hold 16"
    header, decoded = judge(errors, 300, rng)
    assert decoded.accepted and decoded.header.seq == 300 ^ SEQ_REWRITE, \
        "the rewrite does not give a valid flit with the new sequence number"
    decoded.header.seq = header.seq
    assert decoded.header == header, "the rewrite changes more than the sequence number"

    env = await start(dut)
    ab = env.channels["ab"]
    before = await counters(env)
    env.allow_cuts(True)
    target = next_seq(env, "ab")
    for index in range(0, len(errors), 4):
        ab.arm(index // 4, Rule(kind="data", seq=target, replay=False,
                                bad_bytes=errors[index:index + 4]))
    hit_cycle = await wait_rule(env, "ab", 0)
    start_cycle = env.cycle()
    while await env.read("b", COLD_RESTARTS) == before["b"]["COLD_RESTARTS"]:
        assert env.cycle() - start_cycle < 2000, "B never restarted cold"
        await ClockCycles(dut.clk, 16)
    await ClockCycles(dut.clk, 100)
    await env.wait_link_up(timeout=LINK_UP_TIMEOUT)
    env.protect_from_now()
    protect_cycle = env.cycle()
    await ClockCycles(dut.clk, 2000)

    seen = await counter_changes(env, before)
    interrupts = await env.read("b", INT_STATUS)
    env.log.info("rewritten flit %d at %d; counter changes: %s; B INT_STATUS %#x", target,
                 hit_cycle, seen, interrupts)
    assert seen["b"]["SEQ_ERRORS"] == 1, seen
    assert interrupts & INT_PROTOCOL_ERROR, "B raised no protocol error interrupt"
    assert seen["b"]["COLD_RESTARTS"] == 1 and seen["a"]["COLD_RESTARTS"] == 1, seen
    assert seen["a"]["FLUSH_DROPPED"] >= 1, "A dropped no unacknowledged flit at the flush"
    others = {(name, key): seen[name][key] for name in SIDES for key in ERROR_COUNTERS
              if seen[name][key] and (name, key) != ("b", "SEQ_ERRORS")}
    assert not others, f"other protocol errors: {others}"

    # Both directions start again from sequence 0, slot index 0 and request number 1
    for direction in ("ab", "ba"):
        fresh = [record for record in records(env, direction)
                 if record.cycle > hit_cycle and record.header.kind == KIND_DATA
                 and not record.header.replay]
        restart = next(index for index, record in enumerate(fresh)
                       if record.header.seq == 0)
        seqs = [record.header.seq for record in fresh[restart:restart + 5]]
        assert seqs == list(range(len(seqs))), f"{direction}: sequence after the flush {seqs}"
        indices = [desc.index for record in fresh[restart:restart + 5]
                   for desc in record.header.descs if desc.valid]
        assert 0 in indices, f"{direction}: no slot index 0 after the flush: {indices}"
    cuts = sum(board.cut_cells for board in env.boards.values())
    lost = sum(board.lost_cells for board in env.boards.values())
    env.log.info("flush: %d cells cut with tuser, %d cells lost, protected from cycle %d",
                 cuts, lost, protect_cycle)
    await finish(env)


@cocotb.test()
async def test_miscorrected_flit(dut):
    """Two bad bytes in one codeword that the decoder takes for one bad byte elsewhere. The
    CRC-64 rejects the flit and it is replayed."""
    rng = random.Random(5)
    errors, position = miscorrected_pair(5, rng)
    _, decoded = judge(errors, 77, rng)
    assert decoded.uncorrectable == 0 and not decoded.crc_ok, "pattern is not a miscorrection"

    env = await start(dut)
    ab = env.channels["ab"]
    before = await counters(env)
    target = next_seq(env, "ab")
    ab.arm(0, Rule(kind="data", seq=target, replay=False, bad_bytes=errors))
    lost_cycle = await wait_rule(env, "ab", 0)
    await ClockCycles(dut.clk, 3 * CHANNEL + 300)
    time, _ = recovery(env, "ab", target, lost_cycle)
    figure(env, "miscorrected flit, recovery (cycles)", time, f"<= {RECOVERY_TARGET}",
           time <= RECOVERY_TARGET)
    seen = await counter_changes(env, before)
    env.log.info("miscorrection at symbol %d; counter changes: %s", position, seen)
    assert seen["b"]["CRC_REJECTS"] == 1 and seen["b"]["FEC_REJECTS"] == 0, seen
    assert seen["b"]["UNCORRECTABLE"] == 0 and seen["a"]["TX_REPLAYS"] == 1, seen
    assert_no_protocol_errors(seen)
    assert time <= RECOVERY_TARGET
    await finish(env)


@cocotb.test()
async def test_burst_on_replay(dut):
    """A burst on the flit that carries a replay. A 57-bit burst is corrected and the replay
    accepted. A 100-bit burst loses the replay, and the flit is asked for again."""
    rng = random.Random(7)
    short = (1, 200, 57, False)
    long = (2, 300, 100, False)
    _, decoded = judge(burst_errors(*short[:3]), 5, rng)
    assert decoded.accepted and decoded.lane_corrected[1] == 8
    _, decoded = judge(burst_errors(*long[:3]), 5, rng)
    assert not decoded.accepted

    env = await start(dut)
    ab = env.channels["ab"]
    watched = {f"LANE{lane}": lane_corrected(lane) for lane in range(4)}
    before = await counters(env)
    lanes_before = await snapshot(env, "b", watched)
    target = next_seq(env, "ab")
    ab.arm(0, lose_new(target))
    ab.arm(1, Rule(kind="data", seq=target, replay=True, burst=short))
    lost_cycle = await wait_rule(env, "ab", 0)
    await wait_rule(env, "ab", 1, timeout=1000)
    await ClockCycles(dut.clk, 2 * CHANNEL + 200)
    time, fixed = recovery(env, "ab", target, lost_cycle)
    figure(env, "57-bit burst on the replay, recovery (cycles)", time,
           f"<= {RECOVERY_TARGET}", time <= RECOVERY_TARGET)
    seen = await counter_changes(env, before)
    lanes = await changes(env, "b", lanes_before, watched)
    env.log.info("short burst: counter changes %s, corrected bytes %s", seen, lanes)
    assert fixed.header.replay and fixed.cycle == ab.hit_cycle(1)
    assert lanes == {"LANE0": 0, "LANE1": 8, "LANE2": 0, "LANE3": 0}, lanes
    assert seen["a"]["TX_REPLAYS"] == 1 and seen["b"]["FEC_REJECTS"] == 1, seen
    assert time <= RECOVERY_TARGET

    before = await counters(env)
    target = next_seq(env, "ab")
    ab.arm(2, lose_new(target))
    ab.arm(3, Rule(kind="data", seq=target, replay=True, burst=long))
    lost_cycle = await wait_rule(env, "ab", 2)
    await wait_rule(env, "ab", 3, timeout=1000)
    await ClockCycles(dut.clk, 3 * CHANNEL + MARK_EXPIRY_MAX + 400)
    time, fixed = recovery(env, "ab", target, lost_cycle)
    figure(env, "100-bit burst on the replay, recovery (cycles)", time,
           f"<= {TIMEOUT_RECOVERY_TARGET}", time <= TIMEOUT_RECOVERY_TARGET)
    seen = await counter_changes(env, before)
    env.log.info("long burst: counter changes %s", seen)
    assert fixed.cycle > ab.hit_cycle(3)
    assert seen["a"]["TX_REPLAYS"] >= 2 and seen["b"]["REQ_TIMEOUTS"] >= 1, seen
    assert_no_protocol_errors(seen)
    assert time <= TIMEOUT_RECOVERY_TARGET
    await finish(env)


@cocotb.test()
async def test_reverse_flit_lost(dut):
    """B flits carrying acks and credit returns for A are lost one at a time. The next header's
    cumulative fields make up for each, A replays nothing and keeps sending."""
    env = await start(dut)
    ba = env.channels["ba"]
    before = await counters(env)
    start_count = ba.count("flit_index") + 10
    for index in range(4):
        ba.arm(index, Rule(count=start_count + 64 * index, lose=True))
    first = await wait_rule(env, "ba", 0)
    for index in range(1, 4):
        await wait_rule(env, "ba", index, timeout=1500)
    await ClockCycles(dut.clk, 1300)

    flits = records(env, "ba")
    lost = [record for record in flits if record.cycle >= first and not accepted(record)]
    assert len(lost) == 4, f"{len(lost)} B flits lost"
    for record in lost:
        following = first_accepted(flits, record.cycle)
        ack_step = (following.header.ack - record.header.ack) % SEQ_MOD
        credit_steps = [(new - old) % 4096 for new, old in
                        zip(following.header.credits, record.header.credits)]
        assert ack_step < 128 and all(step < 2048 for step in credit_steps), \
            f"header after the lost one at {record.cycle} goes back: ack step {ack_step}, " \
            f"credit steps {credit_steps}"
    assert_no_stall(env, "ab", first)
    seen = await counter_changes(env, before)
    lost_data = sum(1 for record in lost if record.header.kind == KIND_DATA
                    and not record.header.replay)
    env.log.info("%d B flits lost, %d of them new DATA; counter changes %s", len(lost),
                 lost_data, seen)
    assert seen["a"]["TX_REPLAYS"] == 0 and seen["b"]["REQ_SENT"] == 0, seen
    assert seen["a"]["REQ_SENT"] == lost_data, seen
    assert_no_protocol_errors(seen)
    await finish(env)


@cocotb.test()
async def test_window_full(dut):
    """Every B flit is lost for a while, so A hears no ack, fills its 128-flit window and sends
    NOPs. When B's flits get through again, A sends new flits again."""
    env = await start(dut)
    for name in SIDES:
        await env.write(name, RETRAIN_LIMIT, 0xFFFF)
    ba = env.channels["ba"]
    before = await counters(env)
    ba.arm(0, Rule(every=True, lose=True))
    hold_cycle = await wait_rule(env, "ba", 0)
    await ClockCycles(dut.clk, 1200)
    ba.disarm(0)
    release_cycle = env.cycle()
    await ClockCycles(dut.clk, 1500)

    # Flits A sent against the acks it had taken
    ab_flits = records(env, "ab")
    acks = sorted((record.rx_cycle, record.header.ack) for record in records(env, "ba")
                  if accepted(record))
    sent = 0
    acked = 0
    ack_index = 0
    largest = 0
    nops_when_full = 0
    for record in ab_flits:
        while ack_index < len(acks) and acks[ack_index][0] < record.cycle:
            acked += (acks[ack_index][1] + 1 - acked) % SEQ_MOD
            ack_index += 1
        if record.header.kind == KIND_DATA and not record.header.replay:
            sent += 1
        outstanding = sent - acked
        largest = max(largest, outstanding)
        if hold_cycle < record.cycle < release_cycle and record.header.kind != KIND_DATA \
                and outstanding == 128:
            nops_when_full += 1
    figure(env, "window full, unacknowledged flits", largest, "128", largest == 128)
    env.log.info("A sent %d NOPs with 128 flits unacknowledged", nops_when_full)
    assert largest == 128, f"A reached {largest} unacknowledged flits"
    assert nops_when_full > 10, "A did not wait with NOPs while its window was full"
    assert_no_stall(env, "ab", release_cycle + 2 * CHANNEL, cycles=1000)
    seen = await counter_changes(env, before)
    env.log.info("counter changes: %s", seen)
    assert_no_protocol_errors(seen)
    await finish(env)


@cocotb.test()
async def test_sequence_wrap(dut):
    """More than 1,024 new flits each way with random losses and losses at the wrap."""
    env = await start(dut)
    ab = env.channels["ab"]
    ba = env.channels["ba"]
    before = await counters(env)
    ab.arm(0, lose_new(1023))
    ab.arm(1, lose_replay(1023))
    ab.arm(2, lose_new(0))
    ba.arm(0, lose_new(1023))
    ba.arm(1, lose_new(0))
    for channel in (ab, ba):
        channel.set_seed(env.rng.getrandbits(64))
        channel.set_loss_rate(0.005)
    start_cycle = env.cycle()
    while min([await env.read(name, TX_DATA) - before[name]["TX_DATA"] for name in SIDES]) \
            < 1300:
        assert env.cycle() - start_cycle < 20000, "traffic did not move"
        await ClockCycles(dut.clk, 500)
    for channel in (ab, ba):
        channel.set_loss_rate(0)
    await ClockCycles(dut.clk, 3 * CHANNEL + MARK_EXPIRY_MAX + 300)
    hits = {"ab": [ab.hits(index) for index in range(3)], "ba": [ba.hits(index)
                                                                 for index in range(2)]}
    seen = await counter_changes(env, before)
    env.log.info("rule hits %s, random losses ab %d ba %d; counter changes %s", hits,
                 ab.count("lost_flits"), ba.count("lost_flits"), seen)
    assert all(hits["ab"]) and all(hits["ba"]), f"the losses at the wrap missed: {hits}"
    assert seen["b"]["REQ_TIMEOUTS"] >= 1, seen
    assert_no_protocol_errors(seen)
    await finish(env)


@cocotb.test()
async def test_class_buffer_full_behind_gap(dut):
    """B stops taking cell 0, so its cell 0 buffer fills while a lost flit holds some of its
    slots. Cell 1 keeps going, and cell 0 drains in order once B takes it again."""
    env = await start(dut)
    ab = env.channels["ab"]
    before = await counters(env)
    stalled = env.sides["b"].sinks["cell0"]
    stalled.clear_pause_generator()
    stalled.pause = True
    await ClockCycles(dut.clk, 100)
    target = next_seq(env, "ab", 4)
    ab.arm(0, lose_new(target))
    ab.arm(1, lose_new(target + 3))
    await wait_rule(env, "ab", 1)
    cell0_before = env.port_bytes("b", "m", "cell0")
    cell1_before = env.port_bytes("b", "m", "cell1")
    await ClockCycles(dut.clk, 3000)
    cell0_stalled = env.port_bytes("b", "m", "cell0") - cell0_before
    cell1_moved = env.port_bytes("b", "m", "cell1") - cell1_before

    flits = records(env, "ab")
    lost = [record for record in flits if record.header.kind == KIND_DATA
            and not record.header.replay and record.header.seq in (target, target + 3)
            and not accepted(record)]
    cell0_lost = [record.header.seq for record in lost
                  if any(desc.valid and desc.cls == 0 for desc in record.header.descs)]
    env.log.info("lost flits with cell 0 slots: %s; while stalled B delivered %d cell 1 bytes "
                 "and %d cell 0 bytes", cell0_lost, cell1_moved, cell0_stalled)
    assert cell0_lost, "neither lost flit held a cell 0 slot"
    assert cell0_stalled == 0, "cell 0 moved while its egress was stalled"
    assert cell1_moved > 0.3 * 3000 * 64, f"cell 1 delivered only {cell1_moved} bytes"

    stalled.set_pause_generator(pause_pattern(env.rng, BACKPRESSURE))
    await ClockCycles(dut.clk, 2000)
    assert env.port_bytes("b", "m", "cell0") > cell0_before, "cell 0 never resumed"
    seen = await counter_changes(env, before)
    env.log.info("counter changes: %s", seen)
    assert seen["b"]["PLACE_ERRORS"] == 0 and seen["a"]["CREDIT_ERRORS"] == 0, seen
    assert_no_protocol_errors(seen)
    await finish(env)


@cocotb.test()
async def test_request_timeout_written_in_use(dut):
    """REQUEST_TIMEOUT is lowered while the link carries traffic. A flit and its replay are
    lost, and the new value must time the re-request from the next cycle on."""
    env = await start(dut)
    await env.write("b", REQUEST_TIMEOUT, SHORT_REQUEST_TIMEOUT)
    await ClockCycles(dut.clk, 200)
    ab = env.channels["ab"]
    before = await counters(env)
    target = next_seq(env, "ab")
    ab.arm(0, lose_new(target))
    ab.arm(1, lose_replay(target))
    lost_cycle = await wait_rule(env, "ab", 0)
    await ClockCycles(dut.clk, 3 * CHANNEL + 1200)

    asks = request_headers(records(env, "ba"), target, lost_cycle)
    again = asks[1].cycle - asks[0].cycle if len(asks) >= 2 else None
    low = SHORT_REQUEST_TIMEOUT - PIPELINE_SLACK
    high = SHORT_REQUEST_TIMEOUT * 3 // 2 + PIPELINE_SLACK
    passed = again is not None and low <= again <= high
    figure(env, f"re-request after REQUEST_TIMEOUT of {SHORT_REQUEST_TIMEOUT} written in use "
           "(cycles)", again, f"{low} to {high}", passed)
    seen = await counter_changes(env, before)
    env.log.info("requests for %d at %s; counter changes %s", target,
                 [record.cycle for record in asks], seen)
    assert_no_protocol_errors(seen)
    assert passed, f"re-request for {target} came {again} cycles after the first request"
    await finish(env, request_timeout=SHORT_REQUEST_TIMEOUT)


# A run of lost flits answered one request a header, and a warm retrain in the middle of it
STALE_DELAYS = {"ab": 40, "ba": 17}
STALE_RUN = 20
STALE_OFFSETS = range(120, 200, 2)
STALE_SETTLE = 200
STALE_RECOVERY = 600
# The earliest flit time that can answer a request, from the arrival of its header's last beat
# at the PHY input: two cycles to the deskew output, two before the request takes effect, and
# the kind is chosen a cycle ahead. We allow one cycle less for the arrival stamp.
REQUEST_LAG = 4
# A header that reaches A this close to its restart may or may not have been taken
TAKEN_UNSURE = 16


def gap_after(flits: list, cycle: int) -> tuple:
    """Last flit before the first gap in a side's flits from cycle on, and the first after."""
    cycles = [record.cycle for record in flits if record.cycle >= cycle]
    for before, after in zip(cycles, cycles[1:]):
        if after - before > FLIT:
            return before, after
    raise AssertionError(f"no gap in the flits after cycle {cycle}")


def new_requests_from(headers: list, last: int | None) -> list:
    """(arrival, seq) of the requests a sender takes from headers, in order, when the last
    request number it took is last. The newest request is new when its number is not last,
    and the older one when neither is."""
    taken = []
    for record in headers:
        newest, older = record.header.req0, record.header.req1
        if not newest.valid or newest.number == last:
            continue
        if older.valid and older.number != last:
            taken.append((record.rx_cycle, older.seq))
        taken.append((record.rx_cycle, newest.seq))
        last = newest.number
    return taken


def acked(seq: int, ack: int | None) -> bool:
    return ack is not None and (ack - seq) % SEQ_MOD < SEQ_MOD // 2


def replay_order_problems(replays: list, requests: list, acks: list, restart: int) -> list:
    """Each replay must answer the oldest request not yet served that took effect before it.
    Requests whose flits were acknowledged in the meantime may be skipped."""
    problems = []
    served = [False] * len(requests)
    for replay in replays:
        cycle, seq = replay.cycle, replay.header.seq
        ack = max(((arrival, value) for arrival, value in acks if arrival <= cycle),
                  default=(None, None))[1]
        waiting = [number for number, (arrival, _) in enumerate(requests)
                   if not served[number] and arrival + REQUEST_LAG <= cycle]
        answers = [number for number in waiting if requests[number][1] == seq]
        if not answers:
            problems.append(f"replay of {seq} at cycle {cycle} answers no request that "
                            f"reached A after its restart at cycle {restart}")
            continue
        ahead = [number for number in waiting if number < answers[0]
                 and not acked(requests[number][1], ack)]
        if ahead:
            arrival, older = requests[ahead[0]]
            problems.append(f"replay of {seq} at cycle {cycle} ahead of {older}, whose request "
                            f"reached A first, at cycle {arrival}")
        for number in waiting:
            if number <= answers[0] and number not in ahead:
                served[number] = True
    return problems


def stale_replay_check(env: PlinkEnv, written: int) -> tuple:
    """Problems with A's replays after its retrain, read from the lanes, and the number of
    requests A had taken and not yet served when it restarted."""
    ab = records(env, "ab")
    ba = [record for record in records(env, "ba") if accepted(record)]
    stop, resume = gap_after(ab, written - FLIT)
    restart = stop + FLIT
    _, b_resume = gap_after(ba, restart)

    # Requests that reached A before its restart, and the last request number A took
    sure = [record for record in ba if record.rx_cycle <= restart - TAKEN_UNSURE]
    unsure = [record for record in ba
              if restart - TAKEN_UNSURE < record.rx_cycle <= restart + FLIT]
    before = new_requests_from(sure + unsure, None)
    served_before = [record for record in ab if record.cycle <= stop
                     and record.header.kind == KIND_DATA and record.header.replay]
    waiting = max(0, len(before) - len(served_before))
    lasts = [next((record.header.req0.number for record in reversed(sure)
                   if record.header.req0.valid), None)]
    lasts += [record.header.req0.number for record in unsure if record.header.req0.valid]

    # Replays after the restart against the requests of B's headers after its own training
    later = [record for record in ba if record.cycle >= b_resume]
    acks = [(record.rx_cycle, record.header.ack) for record in ba
            if record.rx_cycle <= restart - TAKEN_UNSURE or record.cycle >= b_resume]
    replays = [record for record in ab if record.cycle >= resume
               and record.header.kind == KIND_DATA and record.header.replay]
    outcomes = [replay_order_problems(replays, new_requests_from(later, last), acks, restart)
                for last in dict.fromkeys(lasts)]
    problems = [] if any(not outcome for outcome in outcomes) else outcomes[0]
    env.log.info("A restarted at cycle %d, resumed at %d, B resumed at %d; %d requests waiting "
                 "at the restart, %d replays after it", restart, resume, b_resume, waiting,
                 len(replays))
    return problems, waiting


async def lose_new_run(env: PlinkEnv, length: int) -> int:
    """Make A's next length new DATA flits uncorrectable, and give the cycle of the first."""
    ab = env.channels["ab"]
    ab.arm(0, Rule(kind="data", replay=False, lose=True, every=True))
    await ClockCycles(env.dut.clk, 2)
    start_cycle = env.cycle()
    first = None
    while ab.hits(0) < length:
        assert env.cycle() - start_cycle < 2000, f"only {ab.hits(0)} of {length} flits lost"
        await ClockCycles(env.dut.clk, 1)
        if first is None and ab.hits(0):
            first = ab.hit_cycle(0)
    ab.disarm(0)
    return first


def check_lost_run(env: PlinkEnv, first: int, length: int) -> None:
    flits = [record for record in records(env, "ab") if record.cycle >= first]
    run = flits[:length]
    assert all("loss" in record.injection and record.header.kind == KIND_DATA
               and not record.header.replay for record in run), \
        f"A's flits from cycle {first} are not {length} lost new DATA flits in a row"
    assert run[-1].cycle - run[0].cycle == FLIT * (length - 1), \
        f"the {length} lost flits from cycle {first} are not back to back"
    assert "loss" not in flits[length].injection, f"more than {length} flits lost"


async def stale_replay_case(env: PlinkEnv, offset: int) -> tuple:
    # The harness cycle counter is only set once time has begun to run
    env.start_cycle = env.cycle() if get_sim_time() else 0
    await env.reset()
    await env.write("b", RETRAIN_LIMIT, 0xFFFF)
    await env.wait_link_up(timeout=LINK_UP_TIMEOUT)
    flag = env.saturate("a", "cell0", 64, 1500)
    await ClockCycles(env.dut.clk, STALE_SETTLE)

    first = await lose_new_run(env, STALE_RUN)
    await wait_past(env, first + offset)
    await env.write("a", CTRL, CTRL_ENABLE | CTRL_RETRAIN)
    written = env.cycle()
    await ClockCycles(env.dut.clk, 100)
    await env.wait_link_up(timeout=LINK_UP_TIMEOUT)
    await ClockCycles(env.dut.clk, STALE_RECOVERY)
    flag["run"] = False
    await env.drain(timeout=20000)
    await ClockCycles(env.dut.clk, 200)

    check_lost_run(env, first, STALE_RUN)
    problems, waiting = stale_replay_check(env, written)
    for board in env.boards.values():
        problems += board.errors
        board.errors.clear()
    problems += check_log(env)
    return problems, waiting


async def stale_replays(dut, offsets) -> None:
    env = PlinkEnv(dut)
    for direction, delay in STALE_DELAYS.items():
        env.channels[direction].set_delay(delay)
    failed = {}
    waiting = {}
    for offset in offsets:
        problems, waiting[offset] = await stale_replay_case(env, offset)
        env.log.info("retrain %d cycles into the run: %s", offset,
                     "; ".join(problems[:3]) if problems else "no stale replay")
        if problems:
            failed[offset] = problems
    violations = int(dut.protocol_violations.value)
    env.log.info("requests waiting at the restart, by offset: %s", waiting)
    assert not violations, f"{violations} port rule violations in the harness checkers"
    assert any(waiting.values()), "no retrain came while A held requests it had not served"
    assert not failed, f"{len(failed)} of {len(offsets)} cases failed:\n" + "\n".join(
        f"offset {offset}: {problems[0]}" for offset, problems in failed.items())


@cocotb.test()
async def test_stale_replays_after_warm_retrain(dut):
    """A's 20 new DATA flits in a row are lost and B asks for them one a header. A retrains
    120 to 198 cycles into the run, one case per even offset. Every replay after the retrain
    answers a request that reached A after it, in the order asked for, and nothing is lost."""
    await stale_replays(dut, STALE_OFFSETS)
