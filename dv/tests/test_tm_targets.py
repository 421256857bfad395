"""Target figures of the traffic manager, each printed on a FIGURE line."""

import cocotb

import tm_env
from tm_env import (CTRL, DROPPED_CELLS, EXHAUST_EVENTS, FLUSH, FREE_LOW, HEADROOM_POOL,
                    HEADROOM_USED, PG_CFG, PG_DROPPED, PG_HEADROOM, PG_USE, PG_XOFF, Q_CFG,
                    Q_USE, SHARED_SIZE, SHARED_USED, STATUS, STATUS_DISCARD, pg, pg_reg, q_reg)
from tm_measure import (DEFAULT_MAX_LENGTH, FlowSource, Meter, Tracker, figure, lengths_of,
                        make_env, pg_cfg, queue_cfg)

UNIT_BYTES = tm_env.UNIT_BYTES
COUNT_MASK = 0x7FF
FULL_RATE = 0.999
LINK_BYTES = 64
SHARED_SIZE_DEFAULT = 528
EGRESS_LENGTHS = [64, 65, 128, 129, 9216, "random"]
INGRESS_LENGTHS = [1, 63, 64, 65, 127, 128, 129, (1, 9216)]


def units_of(length: int) -> int:
    return -(-length // UNIT_BYTES)


def length_name(kind) -> str:
    if kind == "random":
        return "random 64 to 9,216-byte"
    if isinstance(kind, tuple):
        return f"random {kind[0]} to {kind[1]:,}-byte"
    return f"{kind:,}-byte"


def largest(kind) -> int:
    if kind == "random":
        return DEFAULT_MAX_LENGTH
    if isinstance(kind, tuple):
        return kind[1]
    return kind


async def open_thresholds(env, groups, queues, alpha_code: int = 6) -> None:
    """Raise alpha so that the backlog kept by the sources never meets a threshold."""
    for group in groups:
        await env.write(pg_reg(group, PG_CFG), pg_cfg(False, alpha_code))
    for queue in queues:
        await env.write(q_reg(queue, Q_CFG), queue_cfg(1, False, alpha_code))


async def lossless_backlog(env, groups, pool_groups: int = 2) -> None:
    """Lossless PGs with the headroom pool sized for all of them, so that the sources keep
    the queues backlogged up to the XOFF threshold and nothing is dropped."""
    await env.set_lossless(groups)
    pool = pool_groups * headroom_units(env.pause_response)
    if pool != 2 * headroom_units(env.pause_response):
        await env.write(HEADROOM_POOL, pool)


def headroom_units(pause_response: int) -> int:
    return pause_response + 8 + units_of(DEFAULT_MAX_LENGTH)


def window_of(kind) -> tuple[int, int]:
    return (600, 3000) if largest(kind) <= 129 else (2000, 10000)


async def close(env, tracker, extra=None, timeout: int = 400000) -> None:
    await env.finish(timeout=timeout)
    problems = list(tracker.errors) + list(extra or [])
    assert not problems, "\n".join(problems[:20])


# Rates

@cocotb.test()
async def test_rate_ingress(dut):
    """Both ingress ports at one beat per cycle to both egress ports, four lossy priorities
    each, so that cells are dropped at full rate once the queues are full."""
    failures = []
    for index, kind in enumerate(INGRESS_LENGTHS):
        env = make_env(dut, seed=1100 + index)
        await env.start()
        tracker = Tracker(env)
        # Each queue is fed by one PG, so that the model can tell short cells apart
        sources = []
        for port in range(2):
            flows = [(dest, prio, 1) for dest in range(2) for prio in range(4 * port, 4 * port + 4)]
            sources.append(FlowSource(env, tracker, port, flows, lengths_of(kind)))
        window = 2000 if largest(kind) <= 129 else 8000
        await env.cycles(200)
        meter = Meter(env)
        meter.begin()
        await env.cycles(window)
        delta = meter.end()
        for source in sources:
            source.run = False
        free_low = await env.read(FREE_LOW, check=False)
        dropped = await env.read(DROPPED_CELLS, check=False)
        rates = [delta[f"s_in{port}_beats"] / delta["cycle"] for port in range(2)]
        holds = [delta[f"s_in{port}_hold_cycles"] for port in range(2)]
        passed = holds == [0, 0] and min(rates) >= FULL_RATE
        figure(dut._log, f"ingress rate, {length_name(kind)} cells",
               f"{rates[0]:.4f} and {rates[1]:.4f} beats per cycle, {holds} cycles held, "
               f"{dropped} cells dropped, lowest free {free_low}", "1 beat per cycle, no hold",
               passed)
        if not passed:
            failures.append(f"{length_name(kind)}: rates {rates}, holds {holds}")
        await close(env, tracker)
    assert not failures, "\n".join(failures)


@cocotb.test()
async def test_rate_one_port(dut):
    """Egress 0 alone, fed by both ingress ports with a lossless priority each, one beat per
    cycle for every length."""
    failures = []
    for index, kind in enumerate(EGRESS_LENGTHS):
        env = make_env(dut, seed=1200 + index)
        await env.start()
        await lossless_backlog(env, [pg(0, 0), pg(1, 1)])
        tracker = Tracker(env, lossless=(0, 1))
        sources = [FlowSource(env, tracker, port, [(0, port, 1)], lengths_of(kind))
                   for port in range(2)]
        warm, window = window_of(kind)
        await env.cycles(warm)
        meter = Meter(env)
        meter.begin()
        await env.cycles(window)
        delta = meter.end()
        for source in sources:
            source.run = False
        rate = delta["m_out0_beats"] / delta["cycle"]
        holds = [delta[f"s_in{port}_hold_cycles"] for port in range(2)]
        passed = rate >= FULL_RATE
        figure(dut._log, f"egress rate one port, {length_name(kind)} cells",
               f"{rate:.4f} beats per cycle over {delta['cycle']} cycles "
               f"({delta['m_out0_cells']} cells)", "1 beat per cycle", passed)
        if not passed:
            failures.append(f"{length_name(kind)}: {rate:.4f} beats per cycle")
        if holds != [0, 0]:
            failures.append(f"{length_name(kind)}: ingress held {holds} cycles")
        await close(env, tracker)
    assert not failures, "\n".join(failures)


@cocotb.test()
async def test_rate_one_port_flush(dut):
    """Egress 0 alone while the walker frees a flush of egress 1."""
    failures = []
    for index, kind in enumerate(EGRESS_LENGTHS):
        env = make_env(dut, seed=1300 + index)
        await env.start()
        fill_prios = [4, 5, 6, 7]
        await open_thresholds(env, [pg(1, prio) for prio in fill_prios],
                              [8 + prio for prio in fill_prios])
        await env.write(CTRL, 0b01)
        tracker = Tracker(env, lossless=(0, 1))

        # Egress 1 stopped and filled with 256 units in four queues, under every threshold
        fill = FlowSource(env, tracker, 1, [(1, prio, 1) for prio in fill_prios], 1024,
                          queue_limit=8)
        start = env.now()
        while sum(tracker.inflight.get((1, prio), 0) for prio in fill_prios) < 32 \
                or not env.ingress[1].idle() or env.ingress[1].offered is not None:
            assert env.now() - start < 20000, "egress 1 not filled"
            await env.cycles(32)
        fill.run = False

        # Egress 0 backlogged from both ports
        await lossless_backlog(env, [pg(0, 0), pg(1, 1)])
        sources = [FlowSource(env, tracker, port, [(0, port, 1)], lengths_of(kind))
                   for port in range(2)]
        await env.cycles(window_of(kind)[0])

        meter = Meter(env)
        polls = []
        await env.write(FLUSH, 0b10)
        start = env.now()
        while True:
            status = await env.read(STATUS, check=False)
            polls.append((env.now(), status, meter.read()["m_out0_beats"]))
            if not status & (STATUS_DISCARD | 0b10) and len(polls) > 2:
                break
            assert env.now() - start < 20000, "flush of egress 1 never ended"
        for source in sources:
            source.run = False
        walking = [poll for poll in polls if poll[1] & STATUS_DISCARD]
        cycles = walking[-1][0] - walking[0][0] if len(walking) > 1 else 0
        rate = (walking[-1][2] - walking[0][2]) / cycles if cycles else 0.0
        passed = rate >= FULL_RATE and cycles >= 200
        figure(dut._log, f"egress rate one port during a flush, {length_name(kind)} cells",
               f"{rate:.4f} beats per cycle over {cycles} walker cycles",
               "1 beat per cycle", passed)
        if not passed:
            failures.append(f"{length_name(kind)}: {rate:.4f} beats per cycle over {cycles} "
                            "cycles of walking")
        await env.write(CTRL, 0b11)
        await close(env, tracker)
    assert not failures, "\n".join(failures)


@cocotb.test()
async def test_rate_both_ports(dut):
    """Both egress ports together, each fed from both ingress ports."""
    failures = []
    for index, kind in enumerate(EGRESS_LENGTHS):
        env = make_env(dut, seed=1400 + index)
        await env.start()
        groups = [pg(port, prio) for port in range(2) for prio in range(2)]
        await lossless_backlog(env, groups, pool_groups=len(groups))
        tracker = Tracker(env, lossless=(0, 1))
        flows = [(0, 0, 1), (1, 1, 1)]
        sources = [FlowSource(env, tracker, port, flows, lengths_of(kind))
                   for port in range(2)]
        warm, window = window_of(kind)

        # With 65-byte cells the two ingress ports offer exactly the one unit per cycle that
        # the reader takes, so no backlog builds on its own. We fill the queues behind
        # stalled ports first, or a lull in one port's random share is measured as its rate.
        for port in range(2):
            env.stall(port)
        await env.cycles(warm // 2)
        for port in range(2):
            env.stall(port, False)
        await env.cycles(warm - warm // 2)
        meter = Meter(env)
        meter.begin()
        await env.cycles(window)
        delta = meter.end()
        for source in sources:
            source.run = False
        rate = (delta["m_out0_bytes"] + delta["m_out1_bytes"]) / delta["cycle"]
        holds = [delta[f"s_in{port}_hold_cycles"] for port in range(2)]
        passed = rate >= LINK_BYTES
        figure(dut._log, f"egress rate both ports, {length_name(kind)} cells",
               f"{rate:.2f} bytes per cycle ({delta['m_out0_bytes'] / delta['cycle']:.2f} + "
               f"{delta['m_out1_bytes'] / delta['cycle']:.2f})", f">= {LINK_BYTES} bytes per cycle",
               passed)
        if not passed:
            failures.append(f"{length_name(kind)}: {rate:.2f} bytes per cycle")
        if holds != [0, 0]:
            failures.append(f"{length_name(kind)}: ingress held {holds} cycles")
        await close(env, tracker)
    assert not failures, "\n".join(failures)


# Fairness

FAIR_CELLS = 10000
FAIR_WARM_CELLS = 300
STRICT_RATE = 0.2


async def fairness_case(dut, seed: int, weights: dict, strict=None, kind=64,
                        cells: int = FAIR_CELLS) -> None:
    """All DRR queues of egress 0 backlogged from both ingress ports, and their byte shares
    over 10,000 consecutive cells at the egress. weights maps a priority to its weight. A
    strict priority, if given, is offered 20% of the link from ingress 0. kind is 64 for
    64-byte cells or "mixed" for random lengths in a different range per queue."""
    env = make_env(dut, seed=seed)
    await env.start()
    prios = sorted(weights)
    used = prios + ([strict] if strict is not None else [])
    await open_thresholds(env, [pg(port, prio) for port in range(2) for prio in used], used)
    for prio in prios:
        await env.write(q_reg(prio, Q_CFG), queue_cfg(weights[prio], False, 6))
    if strict is not None:
        await env.write(q_reg(strict, Q_CFG), queue_cfg(1, True, 6))
    tracker = Tracker(env)
    limit = 32 if kind == 64 else 12
    length = lengths_of(64)
    if kind != 64:
        # Each queue gets its own length range, so that a share counted in cells would
        # miss the byte share by far
        ranges = [(64, 128), (256, 512), (129, 320), (400, 512)]
        length = {prio: lengths_of(ranges[index % len(ranges)])
                  for index, prio in enumerate(prios)}
    flows = [(0, prio, 1) for prio in prios]
    sources = [FlowSource(env, tracker, port, flows, length, queue_limit=limit)
               for port in range(2)]
    if strict is not None:
        sources.append(FlowSource(env, tracker, 0, [(0, strict, 1)],
                                  lengths_of(64 if kind == 64 else (64, 512)),
                                  rates={(0, strict): STRICT_RATE}))

    out = tracker.out_cells[0]
    start = env.now()
    while len(out) < FAIR_WARM_CELLS + cells:
        assert env.now() - start < 40 * (FAIR_WARM_CELLS + cells), \
            f"only {len(out)} cells out at egress 0"
        await env.cycles(256)
    for source in sources:
        source.run = False
    window = out[FAIR_WARM_CELLS:FAIR_WARM_CELLS + cells]
    cycles = window[-1][2] - window[0][2]
    bytes_by_prio = {prio: 0 for prio in used}
    for prio, size, _ in window:
        bytes_by_prio[prio] = bytes_by_prio.get(prio, 0) + size
    drr_bytes = sum(bytes_by_prio[prio] for prio in prios)
    # A weight of 0 is taken as 1
    used_weights = {prio: max(weights[prio], 1) for prio in prios}
    total_weight = sum(used_weights.values())
    shares = {prio: bytes_by_prio[prio] / drr_bytes for prio in prios}
    targets = {prio: used_weights[prio] / total_weight for prio in prios}
    errors = {prio: shares[prio] / targets[prio] - 1 for prio in prios}
    worst = max(abs(error) for error in errors.values())
    passed = worst <= 0.02
    name = ":".join(str(weights[prio]) for prio in prios)
    if strict is not None:
        name = f"strict {strict} at {STRICT_RATE:.0%} beside {name}"
    detail = ", ".join(f"q{prio} {shares[prio]:.4f}/{targets[prio]:.4f}" for prio in prios)
    cells = "64-byte cells" if kind == 64 else "random cells of 64 to 512 bytes, a range per queue"
    figure(dut._log, f"fairness {name}, {cells}",
           f"worst {worst:.2%} off ({detail}) over {len(window)} cells, "
           f"{sum(size for _, size, _ in window) / max(1, cycles):.1f} bytes per cycle",
           "within 2% of the weight share", passed)
    model_shares = env.model.drr_shares([weights[prio] for prio in prios], 0)
    await close(env, tracker)
    assert all(abs(model_shares[index] - targets[prio]) < 1e-9
               for index, prio in enumerate(prios)), f"the model gives shares {model_shares}"
    assert passed, f"DRR shares {shares} against {targets}"


@cocotb.test()
async def test_fair_1_1_short(dut):
    await fairness_case(dut, 1501, {1: 1, 5: 1})


@cocotb.test()
async def test_fair_1_1_random(dut):
    await fairness_case(dut, 1502, {1: 1, 5: 1}, kind="mixed")


@cocotb.test()
async def test_fair_1_3_short(dut):
    await fairness_case(dut, 1503, {2: 1, 6: 3})


@cocotb.test()
async def test_fair_1_3_random(dut):
    await fairness_case(dut, 1504, {2: 1, 6: 3}, kind="mixed")


@cocotb.test()
async def test_fair_1_2_4_8_short(dut):
    await fairness_case(dut, 1505, {0: 1, 2: 2, 4: 4, 6: 8})


@cocotb.test()
async def test_fair_1_2_4_8_random(dut):
    await fairness_case(dut, 1506, {0: 1, 2: 2, 4: 4, 6: 8}, kind="mixed")


@cocotb.test()
async def test_fair_strict_short(dut):
    await fairness_case(dut, 1507, {0: 2, 1: 3, 3: 5}, strict=7)


@cocotb.test()
async def test_fair_strict_random(dut):
    await fairness_case(dut, 1508, {0: 2, 1: 3, 3: 5}, strict=7, kind="mixed")


@cocotb.test()
async def test_fair_weight_zero(dut):
    """A weight written as 0 is taken as 1, so weights 0 and 2 share one to two."""
    await fairness_case(dut, 1509, {3: 0, 4: 2}, cells=3000)


# Latency

LATENCY_LIMIT = 16
LATENCY_CELLS = 120
LATENCY_SPACING = 64


@cocotb.test()
async def test_latency(dut):
    """Sparse 64-byte cells, one at a time, every priority, both ingress and egress ports."""
    env = make_env(dut, seed=1601)
    await env.start()
    await env.set_lossless([pg(0, 3), pg(1, 3), pg(0, 6), pg(1, 6)])
    tracker = Tracker(env, lossless=(3, 6))
    tracker.record_latency = True
    first = env.now() + 32
    rng = env.rng
    for index in range(LATENCY_CELLS):
        port = index % 2
        cell = tracker.new_cell(port, rng.randrange(2), rng.randrange(8), 64, rng,
                                not_before=first + index * LATENCY_SPACING // 2)
        env.ingress[port].send(cell)
    await env.wait_sent()
    await env.cycles(200)
    latencies = tracker.latencies
    worst = max(latencies) if latencies else None
    passed = len(latencies) == LATENCY_CELLS and worst <= LATENCY_LIMIT
    figure(dut._log, "latency, 64-byte cells into an empty buffer",
           f"worst {worst} cycles, best {min(latencies) if latencies else None} over "
           f"{len(latencies)} cells", f"<= {LATENCY_LIMIT} cycles", passed)
    await close(env, tracker)
    assert len(latencies) == LATENCY_CELLS, f"{len(latencies)} of {LATENCY_CELLS} cells timed"
    assert worst <= LATENCY_LIMIT, f"worst latency {worst} cycles"


# Lossless

LOSSLESS_PRIO = 3
PAUSE_CYCLES = 10000


class WorstCasePipeline:
    """A pipeline at the limit of its pause response. It starts a one-beat cell at every
    edge, and after its pause bit rises at edge r, one-beat cells up to edge
    r + PAUSE_RESPONSE - 1, a cell of the maximum length at edge r + PAUSE_RESPONSE, and
    nothing after that until the bit falls.

    The harness gives it the window from the pins of the cycle in which it drives the next
    beat, so it meets the limit exactly even at PAUSE_RESPONSE 1, where the registered flag
    word would show the rise one edge too late."""

    def __init__(self, env, tracker, port: int, dest: int, prio: int, max_length: int):
        self.env = env
        self.tracker = tracker
        self.port = port
        self.dest = dest
        self.prio = prio
        self.max_length = max_length
        self.run = True
        self.long_cells = 0
        env.ingress[port].source = self.next_cell

    def next_cell(self, edge: int):
        if not self.run:
            return None
        ingress = self.env.ingress[self.port]
        window = int(self.env.dut.pause_window.value) >> 16 * self.port
        if (window >> (8 + self.prio)) & 1:
            length = self.max_length
            self.long_cells += 1
        elif (window >> self.prio) & 1:
            length = ingress.rng.randint(1, 64)
        else:
            return None
        return self.tracker.new_cell(self.port, self.dest, self.prio, length, ingress.rng)


def pause_starts(dut, port: int) -> dict[str, int]:
    """The harness's count of cell starts of paused priorities at one ingress port's pins."""
    counts = {name: int(getattr(dut, name).value) >> 32 * port & 0xFFFFFFFF
              for name in ("pause_rises", "paused_starts", "limit_starts", "late_starts")}
    counts["worst"] = int(dut.paused_start_worst.value) >> 16 * port & 0xFFFF
    return counts


@cocotb.test()
async def test_lossless_incast(dut):
    """2:1 incast of a lossless priority to egress 0, paused by pause_in for 10,000 cycles,
    with both pipelines at their full response and headroom of exactly H."""
    env = make_env(dut, seed=1701)
    await env.start()
    pause_response = env.pause_response
    headroom = headroom_units(pause_response)
    groups = [pg(0, LOSSLESS_PRIO), pg(1, LOSSLESS_PRIO)]
    await env.set_lossless(groups)
    for group in groups:
        await env.write(pg_reg(group, PG_HEADROOM), headroom)
    await env.write(HEADROOM_POOL, 2 * headroom)
    model_headroom = env.model.expected_headroom(DEFAULT_MAX_LENGTH)
    tracker = Tracker(env, lossless=(LOSSLESS_PRIO,))
    env.pause_in(0, 1 << LOSSLESS_PRIO)
    pipelines = [WorstCasePipeline(env, tracker, port, 0, LOSSLESS_PRIO, DEFAULT_MAX_LENGTH)
                 for port in range(2)]

    most = {group: 0 for group in groups}
    pool_most = 0
    start = env.now()
    while env.now() - start < PAUSE_CYCLES:
        for group in groups:
            use = await env.read(pg_reg(group, PG_USE), check=False)
            most[group] = max(most[group], use >> 16 & COUNT_MASK)
        pool_most = max(pool_most, await env.read(HEADROOM_USED, check=False))
        await env.cycles(16)
    holds_paused = [env.hold_cycles(port) for port in range(2)]

    # Released, the same pipelines keep pushing while the threshold moves
    env.pause_in(0, 0)
    await env.cycles(4000)
    for pipeline in pipelines:
        pipeline.run = False
    await env.wait_sent()
    await env.drain(timeout=100000)
    exhaust = await env.read(EXHAUST_EVENTS, check=False)
    dropped = [await env.read(pg_reg(group, PG_DROPPED), check=False) for group in groups]
    xoff = [await env.read(pg_reg(group, PG_XOFF), check=False) for group in groups]
    holds = [env.hold_cycles(port) for port in range(2)]
    long_cells = [pipeline.long_cells for pipeline in pipelines]
    starts = [pause_starts(dut, port) for port in range(2)]
    worst = [count["worst"] for count in starts]
    late = [count["late_starts"] for count in starts]
    at_limit = [count["limit_starts"] for count in starts]

    passed = (holds == [0, 0] and exhaust == 0 and dropped == [0, 0]
              and tracker.lossless_missing == 0 and tracker.outstanding() == 0)
    figure(dut._log, f"lossless 2:1 incast, egress paused 10,000 cycles, "
           f"PAUSE_RESPONSE {pause_response}",
           f"{tracker.lossless_missing} lossless cells lost, tready held {holds} cycles "
           f"({holds_paused} while paused), {exhaust} exhaustion waits, headroom used at most "
           f"{list(most.values())} of H = {headroom} (pool {pool_most} of {2 * headroom}), "
           f"XOFF events {xoff}, maximum-length cells at the limit {long_cells}",
           "no drop, no hold", passed)
    figure(dut._log, f"pause response of the worst-case pipeline, PAUSE_RESPONSE "
           f"{pause_response}",
           f"last start after a rise at most r + {worst}, starts at exactly r + "
           f"{pause_response} {at_limit} of pause rises {[c['pause_rises'] for c in starts]}, "
           f"starts while paused {[c['paused_starts'] for c in starts]}, late starts {late}",
           f"r + {pause_response}, reached", worst == [pause_response] * 2 and late == [0, 0])
    await close(env, tracker)
    assert model_headroom == headroom, f"the model gives H = {model_headroom}"
    assert late == [0, 0], f"cells started later than r + {pause_response}: {late}"
    assert worst == [pause_response] * 2, f"last start after a rise at most r + {worst}"
    assert all(count > 0 for count in long_cells), "the pause limit was never reached"
    assert at_limit == long_cells, \
        f"starts at r + {pause_response} {at_limit}, maximum-length cells chosen {long_cells}"
    assert holds == [0, 0], f"ingress tready held {holds} cycles"
    assert exhaust == 0, f"{exhaust} headroom exhaustion waits"
    assert dropped == [0, 0] and tracker.lossless_missing == 0, "lossless cells dropped"
    assert max(most.values()) <= headroom


# Isolation

def full_rate(rng) -> int:
    return rng.randint(64, 1024)


async def isolation_run(dut, env, tracker, measured_port: int, settle: int = 3000,
                        window: int = 5000):
    await env.cycles(settle)
    pause_seen = [0, 0]

    def watch(edge: int, flags: int) -> None:
        for port in range(2):
            pause_seen[port] |= env.pause_out(port)

    env.cycle_hooks.append(watch)
    meter = Meter(env)
    meter.begin()
    await env.cycles(window)
    delta = meter.end()
    rate = delta[f"m_out{measured_port}_beats"] / delta["cycle"]
    return rate, pause_seen, delta


@cocotb.test()
async def test_isolation_stalled_port(dut):
    """Egress 1 stalled. Ingress 0 sends lossy priority 0 and lossless priority 4, strict, to
    egress 0 alone. Ingress 1 sends lossy priority 1 and lossless priority 6 to both, so
    egress 0 stays overloaded once priority 6 is paused."""
    env = make_env(dut, seed=1801)
    await env.start()
    await env.set_lossless([pg(0, 4), pg(1, 6)])
    await env.write(q_reg(4, Q_CFG), queue_cfg(1, True))
    tracker = Tracker(env, lossless=(4, 6))
    sources = [
        FlowSource(env, tracker, 0, [(0, 0, 7), (0, 4, 3)], full_rate),
        FlowSource(env, tracker, 1, [(1, 1, 4), (1, 6, 2), (0, 6, 2), (0, 1, 2)], full_rate),
    ]
    await env.cycles(1000)
    env.stall(1)
    pause_all = [0, 0]

    def watch_all(edge: int, flags: int) -> None:
        for port in range(2):
            pause_all[port] |= env.pause_out(port)

    env.cycle_hooks.append(watch_all)
    rate, pause_seen, delta = await isolation_run(dut, env, tracker, 0)
    for source in sources:
        source.run = False
    holds = [delta[f"s_in{port}_hold_cycles"] for port in range(2)]
    env.stall(1, False)
    await env.wait_sent()
    await env.drain(timeout=100000)
    passed = (rate >= FULL_RATE and pause_all[0] == 0 and pause_all[1] & ~(1 << 6) == 0
              and holds == [0, 0])
    figure(dut._log, "isolation, egress 1 stalled",
           f"egress 0 at {rate:.4f} beats per cycle, pause_out0 {pause_all[0]:#04x}, "
           f"pause_out1 {pause_all[1]:#04x}, holds {holds}",
           "full rate, only priority 6 of ingress 1 paused", passed)
    await close(env, tracker)
    assert pause_seen[1] & 1 << 6, "priority 6 of ingress 1 sends to egress 1 and never paused"
    assert pause_all[0] == 0, f"pause_out0 {pause_all[0]:#04x}: ingress 0 never sends to egress 1"
    assert pause_all[1] & ~(1 << 6) == 0, f"pause_out1 {pause_all[1]:#04x}"
    assert holds == [0, 0], f"ingress tready held {holds} cycles"
    assert rate >= FULL_RATE, f"egress 0 at {rate:.4f} beats per cycle"


@cocotb.test()
async def test_isolation_paused_priority(dut):
    """Priority 5 of egress 0 paused by pause_in, the only traffic of egress 0, so that
    egress 0 takes no reads once its FIFO is full. Ingress 0 sends lossless priority 5 to
    egress 0 and lossy priority 2 to egress 1. Ingress 1 sends lossy priority 0 and lossless
    priority 4, strict, to egress 1, which is overloaded and shows its full rate."""
    env = make_env(dut, seed=1802)
    await env.start()
    await env.set_lossless([pg(0, 5), pg(1, 4)])
    await env.write(q_reg(8 + 4, Q_CFG), queue_cfg(1, True))
    tracker = Tracker(env, lossless=(4, 5))
    sources = [
        FlowSource(env, tracker, 0, [(0, 5, 3), (1, 2, 7)], full_rate),
        FlowSource(env, tracker, 1, [(1, 0, 7), (1, 4, 3)], full_rate),
    ]
    await env.cycles(1000)
    env.pause_in(0, 1 << 5)
    pause_all = [0, 0]

    def watch_all(edge: int, flags: int) -> None:
        for port in range(2):
            pause_all[port] |= env.pause_out(port)

    env.cycle_hooks.append(watch_all)
    await env.cycles(3000)
    meter = Meter(env)
    meter.begin()
    await env.cycles(5000)
    delta = meter.end()
    for source in sources:
        source.run = False
    rate = delta["m_out1_beats"] / delta["cycle"]
    ingress_rates = [delta[f"s_in{port}_beats"] / delta["cycle"] for port in range(2)]
    holds = [delta[f"s_in{port}_hold_cycles"] for port in range(2)]
    env.pause_in(0, 0)
    await env.wait_sent()
    await env.drain(timeout=100000)
    passed = (rate >= FULL_RATE and min(ingress_rates) >= FULL_RATE and pause_all[1] == 0
              and pause_all[0] & ~(1 << 5) == 0 and holds == [0, 0])
    figure(dut._log, "isolation, priority 5 of egress 0 paused",
           f"egress 1 at {rate:.4f} beats per cycle, ingress at {ingress_rates[0]:.4f} and "
           f"{ingress_rates[1]:.4f}, pause_out0 {pause_all[0]:#04x}, pause_out1 "
           f"{pause_all[1]:#04x}, holds {holds}",
           "full rate, only priority 5 of ingress 0 paused", passed)
    await close(env, tracker)
    assert pause_all[0] & 1 << 5, "priority 5 of ingress 0 sends to the paused queue, never paused"
    assert pause_all[0] & ~(1 << 5) == 0, f"pause_out0 {pause_all[0]:#04x}"
    assert pause_all[1] == 0, f"pause_out1 {pause_all[1]:#04x}"
    assert holds == [0, 0], f"ingress tready held {holds} cycles"
    assert min(ingress_rates) >= FULL_RATE, f"ingress rates {ingress_rates}"
    assert rate >= FULL_RATE, f"egress 1 at {rate:.4f} beats per cycle"


# Dynamic threshold

THRESHOLD_PRIO = 2


async def threshold_case(dut, seed: int, code: int) -> None:
    env = make_env(dut, seed=seed)
    await env.start()
    group = pg(0, THRESHOLD_PRIO)
    queue = 8 + THRESHOLD_PRIO
    await env.write(pg_reg(group, PG_CFG), pg_cfg(False, code))
    await env.write(q_reg(queue, Q_CFG), queue_cfg(1, False, code))
    tracker = Tracker(env)
    env.stall(1)
    source = FlowSource(env, tracker, 0, [(1, THRESHOLD_PRIO, 1)], lengths_of((64, 4096)))
    shared_size = await env.read(SHARED_SIZE, check=False)

    # Settled once the queue has not moved over 8 reads while cells are being dropped
    readings = []
    start = env.now()
    while True:
        await env.cycles(200)
        use = await env.read(q_reg(queue, Q_USE), check=False) & COUNT_MASK
        readings.append(use)
        dropped = await env.read(DROPPED_CELLS, check=False)
        if len(readings) >= 8 and len(set(readings[-8:])) == 1 and dropped > 0:
            break
        assert env.now() - start < 60000, f"queue never settled: {readings[-8:]}"
    source.run = False
    settled = readings[-1]
    pg_use = await env.read(pg_reg(group, PG_USE), check=False) & COUNT_MASK
    shared_used = await env.read(SHARED_USED, check=False)
    alpha = 2.0 ** (code - 4)
    target = alpha / (1 + alpha) * SHARED_SIZE_DEFAULT
    model_point = env.model.settle_point(code, SHARED_SIZE_DEFAULT)
    bound = units_of(DEFAULT_MAX_LENGTH)
    passed = abs(settled - target) <= bound and abs(settled - model_point) <= bound \
        and shared_size == SHARED_SIZE_DEFAULT
    figure(dut._log, f"dynamic threshold, alpha code {code} ({alpha:g})",
           f"queue settled at {settled} units, PG {pg_use}, shared used {shared_used} of "
           f"{shared_size}; alpha/(1+alpha) of the pool is {target:.1f}, the model's "
           f"shift rule {model_point}", f"within {bound} units", passed)
    env.stall(1, False)
    await env.wait_sent()
    await close(env, tracker)
    assert shared_size == SHARED_SIZE_DEFAULT, f"SHARED_SIZE {shared_size}"
    assert passed, f"queue settled at {settled} units against {target:.1f} ({model_point})"


@cocotb.test()
async def test_threshold_code_2(dut):
    await threshold_case(dut, 1902, 2)


@cocotb.test()
async def test_threshold_code_4(dut):
    await threshold_case(dut, 1904, 4)


@cocotb.test()
async def test_threshold_code_6(dut):
    await threshold_case(dut, 1906, 6)
