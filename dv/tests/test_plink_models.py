"""Package link cases found by the models of the replay rules."""

import cocotb
from cocotb.triggers import ClockCycles

from kor_plink_checker import FlitRecord, check_flit_log, parse_line
from kor_plink_model import KIND_DATA, SEQ_MOD, decode_flit
from plink_env import (CELL_CLASSES, COLD_RESTARTS, ERROR_COUNTERS, FEC_REJECTS,
                       REQ_DROPPED, REQ_QUEUED, REQ_SENT, REQ_TIMEOUTS, REQUEST_TIMEOUT,
                       RETRAIN_LIMIT, RETRAINS, RX_DUPLICATES, SIDES, TX_REPLAYS, PlinkEnv,
                       Rule)

CHANNEL = 16
BACKPRESSURE = 0.2
FLIT = 4
LINK_UP_TIMEOUT = 5000
REQUEST_NUMBERS = 256
PIPELINE_SLACK = 16

# B re-requests often and A retrains after 64 rejected flits, so that B's request numbers run
# far ahead of A's in a few thousand cycles with several warm retrains on the way
B_REQUEST_TIMEOUT = 32
A_RETRAIN_LIMIT = 64
MARK_EXPIRY_MAX = B_REQUEST_TIMEOUT * 3 // 2

# Lead of B's newest request number over the last number A took when the reverse direction
# comes back. Past half the number space the old rule took the request for a copy.
LEAD_LOW = REQUEST_NUMBERS // 2 + 24
LEAD_HIGH = REQUEST_NUMBERS - 24
LOSS_TIMEOUT = 40000

# The first header A accepts brings a new request, served at the next flit time. If it asks
# for another missing flit first, ours is asked for again when its mark expires, and up to
# eight queued replays go ahead of it.
RECOVERY_TARGET = 2 * CHANNEL + MARK_EXPIRY_MAX + PIPELINE_SLACK + 8 * FLIT

COUNTERS = {"REQ_SENT": REQ_SENT, "REQ_QUEUED": REQ_QUEUED, "REQ_DROPPED": REQ_DROPPED,
            "REQ_TIMEOUTS": REQ_TIMEOUTS, "TX_REPLAYS": TX_REPLAYS,
            "RX_DUPLICATES": RX_DUPLICATES, "FEC_REJECTS": FEC_REJECTS, "RETRAINS": RETRAINS,
            "COLD_RESTARTS": COLD_RESTARTS, **ERROR_COUNTERS}


def figure(env: PlinkEnv, name: str, value, target: str, passed: bool) -> None:
    env.log.info("FIGURE | %s | %s | target %s | %s", name, value, target,
                 "PASS" if passed else "FAIL")


async def counters(env: PlinkEnv) -> dict:
    return {name: {key: await env.read(name, address) for key, address in COUNTERS.items()}
            for name in SIDES}


async def counter_changes(env: PlinkEnv, before: dict) -> dict:
    after = await counters(env)
    return {name: {key: after[name][key] - before[name][key] for key in COUNTERS}
            for name in SIDES}


class LogFollower:
    """Reads the flit lines of one direction as the channel appends them."""

    def __init__(self, env: PlinkEnv, direction: str):
        self.env = env
        self.path = f"flits_{direction}.log"
        self.position = 0
        self.flits = []

    def update(self) -> list:
        with open(self.path, encoding="ascii") as handle:
            handle.seek(self.position)
            text = handle.read()
        complete = text.rfind("\n") + 1
        self.position += complete
        for line in text[:complete].splitlines():
            record = parse_line(line)
            if isinstance(record, FlitRecord) and record.cycle >= self.env.start_cycle:
                self.flits.append(record)
        return self.flits


def accepted(record: FlitRecord) -> bool:
    if record.rx_beats is not None:
        return decode_flit(record.rx_beats).accepted
    return record.injection in ("", "none")


def last_request_number(flits: list, before: int = None) -> int:
    """Newest request number in the accepted headers of a direction, 0 when there is none."""
    number = 0
    for record in flits:
        if before is not None and record.cycle >= before:
            break
        if accepted(record) and record.header.req0.valid:
            number = record.header.req0.number
    return number


def newest_request_number(flits: list) -> int:
    for record in reversed(flits):
        if record.header.req0.valid:
            return record.header.req0.number
    return None


@cocotb.test()
async def test_request_numbers_past_half_window(dut):
    """B asks for a lost A flit again and again while every B flit is lost, through several
    warm retrains, until its request numbers lead the last one A took by more than half the
    number space. The first B header that gets through must be served."""
    env = PlinkEnv(dut)
    for channel in env.channels.values():
        channel.set_delay(CHANNEL)
    await env.reset()
    await env.write("b", REQUEST_TIMEOUT, B_REQUEST_TIMEOUT)
    await env.write("a", RETRAIN_LIMIT, A_RETRAIN_LIMIT)
    await env.wait_link_up(timeout=LINK_UP_TIMEOUT)
    flags = [env.saturate(name, cls) for name in SIDES for cls in CELL_CLASSES]
    env.backpressure(BACKPRESSURE)
    await ClockCycles(dut.clk, 300)

    ab = env.channels["ab"]
    ba = env.channels["ba"]
    reverse = LogFollower(env, "ba")
    forward = LogFollower(env, "ab")
    before = await counters(env)

    # Cut the reverse direction, then lose one A flit
    ba.set_loss_rate(1.0)
    await ClockCycles(dut.clk, 2)
    cut_cycle = env.cycle()
    last_taken = last_request_number(reverse.update(), cut_cycle)
    target = (ab.count("last_seq") + 20) % SEQ_MOD
    ab.arm(0, Rule(kind="data", seq=target, replay=False, lose=True))
    await ClockCycles(dut.clk, 2)
    start_cycle = env.cycle()
    while ab.hits(0) < 1:
        assert env.cycle() - start_cycle < 4000, f"flit {target} never lost"
        await ClockCycles(dut.clk, 2)
    lost_cycle = ab.hit_cycle(0)
    ab.disarm(0)

    # Wait for B's request numbers to run past half the number space
    lead = 0
    while lead < LEAD_LOW:
        assert env.cycle() - lost_cycle < LOSS_TIMEOUT, \
            f"B's request numbers led A's by only {lead} after {LOSS_TIMEOUT} cycles"
        await ClockCycles(dut.clk, 32)
        newest = newest_request_number(reverse.update())
        if newest is not None:
            lead = (newest - last_taken) % REQUEST_NUMBERS
    ba.set_loss_rate(0)
    heal_cycle = env.cycle()
    env.log.info("flit %d lost at %d, reverse cut from %d to %d, A last took request %d, "
                 "B's newest %d", target, lost_cycle, cut_cycle, heal_cycle, last_taken,
                 newest)

    # Wait for the lost flit, or for the old rule's long stall to show
    fixed = None
    while fixed is None and env.cycle() - heal_cycle < 8000:
        await ClockCycles(dut.clk, 64)
        fixed = next((record for record in forward.update()
                      if record.cycle > lost_cycle and record.header.kind == KIND_DATA
                      and record.header.seq == target and accepted(record)), None)
    seen = await counter_changes(env, before)
    env.log.info("counter changes: %s", seen)

    reverse.update()
    first = next((record for record in reverse.flits
                  if record.cycle >= heal_cycle and accepted(record)), None)
    assert first is not None, "no B flit got through after the reverse direction came back"
    assert first.header.req0.valid, "the first B header A accepted carries no request"
    assert seen["a"]["FEC_REJECTS"] >= A_RETRAIN_LIMIT, seen
    first_lead = (first.header.req0.number - last_taken) % REQUEST_NUMBERS
    figure(env, "request number lead at the first B header through", first_lead,
           f"{REQUEST_NUMBERS // 2} to {REQUEST_NUMBERS - 1}",
           REQUEST_NUMBERS // 2 <= first_lead < REQUEST_NUMBERS)
    assert REQUEST_NUMBERS // 2 <= first_lead < REQUEST_NUMBERS, \
        f"the case was not reached: lead {first_lead}"
    recovery = None if fixed is None else fixed.rx_cycle - first.rx_cycle
    figure(env, "lost flit after the reverse direction came back (cycles)", recovery,
           f"<= {RECOVERY_TARGET}", recovery is not None and recovery <= RECOVERY_TARGET)

    # The case: several warm retrains, B's timer, A's rejections, A serving the request
    problems = []
    if seen["a"]["RETRAINS"] < 2 or seen["b"]["RETRAINS"] < 2:
        problems.append(f"fewer than two warm retrains on a side: {seen}")
    if seen["b"]["REQ_SENT"] < first_lead or seen["b"]["REQ_TIMEOUTS"] < 1:
        problems.append(f"B made fewer requests than the lead, or none by its timer: {seen}")
    if seen["a"]["REQ_QUEUED"] < 1 or seen["a"]["TX_REPLAYS"] < 1:
        problems.append(f"A queued or replayed nothing: {seen}")
    wrong = {(name, key): value for name in SIDES for key, value in seen[name].items()
             if (key in ERROR_COUNTERS or key == "COLD_RESTARTS") and value}
    if wrong:
        problems.append(f"protocol errors or cold restarts: {wrong}")
    if fixed is None:
        problems.append(f"flit {target} not replayed within 8000 cycles of the reverse "
                        "direction coming back")
    elif recovery > RECOVERY_TARGET:
        problems.append(f"flit {target} arrived {recovery} cycles after the first B header "
                        "got through")

    # Every byte once and in order, port rules, flit log
    for flag in flags:
        flag["run"] = False
    env.no_backpressure()
    await env.drain(timeout=60000)
    await ClockCycles(dut.clk, 200)
    env.report()
    for board in env.boards.values():
        problems += board.errors
    violations = int(dut.protocol_violations.value)
    if violations:
        problems.append(f"{violations} port rule violations in the harness checkers")
    report = check_flit_log(env.flit_records(), delay=CHANNEL,
                            depths=(env.cell_slots, env.cell_slots, env.ctrl_slots),
                            ctrl_en=env.ctrl_en, request_timeout=B_REQUEST_TIMEOUT)
    env.log.info("flit log: %s", report.counts)
    problems += [f"flit log: {violation}" for violation in report.violations]

    assert not problems, "\n".join(problems[:20])
