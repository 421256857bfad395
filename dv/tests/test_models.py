"""Counterexamples of the protocol models, each replayed on the whole link."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import kor_regs as regs
from kor_env import Bench, check_flits
from kor_flit import CLASS_CELL0, KIND_DATA, decode_content
from kor_lanes import find_flits, map_fn
from kor_wire import Wire, flit_cycles, rebuild, wipe_map_requests
from test_link import bring_up
from test_repair import INT_ACK_NEEDED, check_maps, repair_lane, saturate, stop, wait_irq
from test_review import INT_PARTNER_COLD, RELINK_LIMIT, cell_bytes, wait_counter_step

DESCRIPTORS = slice(24, 32)
PAYLOAD = slice(44, 300)

# Stages between beat 0 of a flit at the receiver's pins and its ack taking effect (3 beats,
# PHY register and deskew 2, lane checks 2, CRC verdict 2, ack 1), then at most two NOPs
# and the replayed flit's own hand-off before its beat 0 is on the lanes (4, 4, 4, 2)
ACK_TO_RESEND_LIMIT = 10 + 14


def record_word(record, ack=None, nak=None, epoch=None) -> int:
    word = record.word()
    if ack is not None:
        word = word & ~0xFF | ack
    if nak is not None:
        word = word & ~(1 << 8) | nak << 8
    if epoch is not None:
        word = word & ~(0xFF << 16) | epoch << 16
    return word


def transmissions(flits) -> dict:
    """Start cycle and content of every DATA flit in a capture, by sequence number."""
    sent = {}
    for start, decoded in flits:
        if decoded.flit.kind == KIND_DATA:
            sent.setdefault(decoded.flit.seq, []).append((start, decoded.content))
    return sent


def check_resends(sent: dict) -> list[int]:
    """Every copy of a flit must carry the descriptors and payload of its first copy."""
    resent = []
    for seq, copies in sent.items():
        first = copies[0][1]
        for start, content in copies[1:]:
            assert content[DESCRIPTORS] == first[DESCRIPTORS], \
                f"flit {seq} resent at {start} with other descriptors"
            assert content[PAYLOAD] == first[PAYLOAD], \
                f"flit {seq} resent at {start} with another payload"
        if len(copies) > 1:
            resent.append(seq)
    return resent


async def rewrite_records(wire: Wire, mapping, state: dict) -> None:
    """Hide acks and NAKs in B's link records as ``state`` says, CRCs kept valid.

    Mode ``freeze`` holds the ack and the NAK fields at their frozen values. Mode
    ``hold`` does the same for ``state["hold"]`` more flits, then passes everything.
    Mode ``release_ack`` lets the first record with a NAK through with its ack and
    without the NAK, and passes everything after it.
    """
    phase = await wire.frame(mapping)
    while state["mode"] != "pass":
        first, _, decoded = await wire.next_flit(phase, mapping)
        assert decoded.accepted, f"B to A flit at {first} rejected"
        record = decoded.flit.record
        state["last_record"] = record
        mode = state["mode"]
        if mode == "idle":
            continue
        frozen = state["frozen"]
        if mode == "release_ack" and record.nak:
            word = record_word(record, nak=0, epoch=frozen.nak_epoch)
            state["mode"] = "pass"
            state["released"] = first
        elif mode == "hold" and record.ack != frozen.ack and state["hold"] == 0:
            state["mode"] = "idle"
            state["released"] = first
            continue
        else:
            if mode == "hold" and record.ack != frozen.ack:
                state["hold"] -= 1
            word = record_word(record, ack=frozen.ack, nak=frozen.nak, epoch=frozen.nak_epoch)
        if word != record.word():
            content = rebuild(decoded.content, word)
            await wire.patch(first, flit_cycles(content, mapping, False, wire.num_lanes))


@cocotb.test()
async def test_ack_arrives_as_timer_rewinds(dut):
    """Counterexample 1. One DATA flit is sent and its ack is held back for a number of
    flits, swept so that it reaches A on either side of A's TX timer. A flit may be resent
    at most once, only with its own payload, and never after its ack arrived."""
    bench = Bench(dut, seed=1101)
    await bring_up(bench)
    timeout = 40
    await bench.write("a", regs.REPLAY_TIMEOUT, timeout)
    mapping = map_fn(0, False, bench.num_lanes)
    wire = Wire(bench, "ba")
    state = {"mode": "idle", "frozen": None, "hold": 0, "released": None, "last_record": None}
    cocotb.start_soon(rewrite_records(wire, mapping, state))
    delay_ba = bench.default_delay
    outcomes = []
    for hold in range(14):
        await ClockCycles(dut.clk, 200)
        await bench.write("a", regs.REPLAYS, 0)
        assert state["last_record"] is not None
        state["frozen"] = state["last_record"]
        state["hold"] = hold
        state["released"] = None
        state["mode"] = "hold"
        dut.ab_capture_cycles.value = 400
        dut.ab_capture_go.value = 1 - int(dut.ab_capture_go.value)
        cell = bench.rng.randbytes(64)
        bench.send("a", "cell0", cell)
        await ClockCycles(dut.clk, 403)
        capture = bench._read_capture("ab", 400)
        first_cycle = int(dut.ab_capture_start.value) + 1
        flits = find_flits(capture, mapping, False)
        check_flits(flits, capture, mapping, bench.num_lanes)
        sent = transmissions(flits)
        replays = await bench.read("a", regs.REPLAYS)
        assert state["released"] is not None, f"hold {hold}: the ack was never released"
        assert len(sent) == 1, f"hold {hold}: DATA flits {sorted(sent)} for one cell"
        (seq, copies), = sent.items()

        # The cell is one full slot of cell 0, in whichever slot the arbiter placed it
        slots = [(desc, body) for desc, body in decode_content(copies[0][1]).flit.slots
                 if desc.valid]
        assert len(slots) == 1, f"hold {hold}: {len(slots)} slots for one 64-byte cell"
        desc, body = slots[0]
        assert (desc.cls, desc.count, desc.end, desc.end_pos) == (CLASS_CELL0, 64, 1, 63), \
            f"hold {hold}: descriptor {desc}"
        assert body == cell, f"hold {hold}: payload differs from the cell"
        check_resends(sent)
        ack_at_pins = state["released"] + delay_ba
        late = [first_cycle + start for start, _ in copies[1:]
                if first_cycle + start > ack_at_pins + ACK_TO_RESEND_LIMIT]
        dut._log.info("ack held %d flits: flit %d sent %d times, %d rewinds, ack at A's pins "
                      "in cycle %d, copies from cycle %s", hold, seq, len(copies), replays,
                      ack_at_pins, [first_cycle + start for start, _ in copies])
        assert len(copies) <= 2, f"hold {hold}: flit {seq} sent {len(copies)} times"
        assert replays <= 1, f"hold {hold}: {replays} rewinds"
        assert len(copies) == 1 or replays == 1, f"hold {hold}: resent without a rewind"
        assert not late, f"hold {hold}: flit {seq} resent in cycles {late} after its ack"
        outcomes.append(len(copies))
    state["mode"] = "pass"
    await bench.drain()
    bench.check()
    assert 1 in outcomes and 2 in outcomes, f"the sweep missed the timer: {outcomes}"
    assert bench.boards[("a", "cell0")].received_cells == 14


@cocotb.test()
async def test_lost_map_requests_end_in_warm_retrain(dut):
    """Counterexample 2. Wire 5 of A to B dies, and every MAP_REQ that B sends is wiped
    from its header in flight, so A never switches. B switches alone at its switch flit,
    and the rejected flits after it must bring one warm retrain that applies the mask."""
    bench = Bench(dut, seed=1102)
    await bring_up(bench)
    flags = saturate(bench, "a") + saturate(bench, "b")
    await ClockCycles(dut.clk, 500)
    for name in ("a", "b"):
        for addr in (regs.RETRAINS, regs.DROPPED):
            await bench.write(name, addr, 0)
        await bench.write(name, regs.INT_STATUS, 0x1FF)

    mapping = map_fn(0, False, bench.num_lanes)
    wire = Wire(bench, "ba")
    state = {"run": True, "wiped": 0, "switch": None}

    def wipe(first: int, fields: tuple) -> bool:
        state["wiped"] += 1
        state["switch"] = fields[3]
        return True

    cocotb.start_soon(wipe_map_requests(wire, mapping, state, wipe))
    bench.channel("ab", dead=1 << 5)
    start = int(dut.cycle.value)
    await wait_counter_step(bench, "b", regs.RETRAINS, 0, 4000)
    dut._log.info("B retrained %d cycles after wire 5 died; %d MAP_REQ headers wiped, switch "
                  "flit %s", int(dut.cycle.value) - start, state["wiped"], state["switch"])
    await ClockCycles(dut.clk, 64)
    await bench.wait_link_up(timeout=RELINK_LIMIT)
    state["run"] = False
    moved = cell_bytes(bench, "b")
    await ClockCycles(dut.clk, 2000)
    assert cell_bytes(bench, "b") > moved, "A to B carries nothing after the retrain"
    stop(flags)
    await bench.drain(timeout=60000)
    bench.check()

    counts = {name: [await bench.read(name, addr)
                     for addr in (regs.RETRAINS, regs.DROPPED, regs.INT_STATUS)]
              for name in ("a", "b")}
    dut._log.info("RETRAINS, DROPPED, INT_STATUS: %s", counts)
    assert state["wiped"] > 0, "no MAP_REQ seen on B to A"
    for name, (retrains, dropped, status) in counts.items():
        assert retrains == 1, f"{name} retrained {retrains} times"
        assert dropped == 0, f"{name} dropped {dropped} flits in a warm retrain"
        assert not status & INT_PARTNER_COLD, f"{name} INT_STATUS {status:#x}"
    await check_maps(bench, 1 << 5, False, False)


@cocotb.test()
async def test_partner_reset_while_width_change_waits(dut):
    """Counterexample 3. Both spares are in use and a burst on wire 12 makes B wait for
    MGMT_ACK. A is then reset and no acknowledgement is written. B must follow A into
    training, and the link must come back at full width on the old map, since wire 12 is
    clean again."""
    bench = Bench(dut, seed=1103)
    await bring_up(bench)
    flags = saturate(bench, "a") + saturate(bench, "b")
    await ClockCycles(dut.clk, 300)
    await repair_lane(bench, 3)
    await repair_lane(bench, 9)
    await ClockCycles(dut.clk, 300)
    await bench.write("b", regs.INT_STATUS, 0x1FF)
    await bench.write("b", regs.INT_ENABLE, INT_ACK_NEEDED)
    bench.burst("ab", 1 << 12, 64)
    await wait_irq(bench, "b", 4000)
    await bench.write("b", regs.INT_ENABLE, 0)
    status = await bench.read("b", regs.STATUS)
    assert status & regs.STATUS_ACK_PENDING, f"B STATUS {status:#x}"
    await ClockCycles(dut.clk, 200)
    retrains = await bench.read("b", regs.RETRAINS)

    bench.allow_losses()
    await bench.reset(("a",), cycles=40)
    start = int(dut.cycle.value)
    followed = await wait_counter_step(bench, "b", regs.RETRAINS, retrains, 400)
    dut._log.info("B followed A's reset into training after %d cycles", followed - start)
    await ClockCycles(dut.clk, 64)
    await bench.wait_link_up(timeout=RELINK_LIMIT)
    bench.protect_from_now()

    old_mask = 1 << 3 | 1 << 9
    await check_maps(bench, old_mask, False, False)
    status_a = await bench.read("a", regs.STATUS)
    status_b = await bench.read("b", regs.STATUS)
    half = regs.STATUS_TX_HALF | regs.STATUS_RX_HALF
    assert not status_a & half, f"A STATUS {status_a:#x}"
    assert not status_b & (half | regs.STATUS_ACK_PENDING), f"B STATUS {status_b:#x}"
    moved = cell_bytes(bench, "b")
    await ClockCycles(dut.clk, 2000)
    assert cell_bytes(bench, "b") > moved, "A to B carries nothing after training"
    stop(flags)
    await bench.drain(timeout=60000)
    bench.check()
    assert await bench.read("b", regs.STATUS) & regs.STATUS_ACK_PENDING == 0


async def rewind_after_hand_off(dut, seed: int, lose_first_copy: bool) -> None:
    """Fill A's replay buffer by freezing B's acks under saturated traffic, so that flit F
    waits in A's holding register. Lose one NOP, which makes B ask for F. B's next record
    is let through with its ack but without the NAK, so F is handed off, and the NAK
    follows one flit later, so the rewind to F lands while F is being written. Four
    consecutive B to A delays put the rewind in each cycle of the flit period."""
    bench = Bench(dut, seed=seed)
    mapping = map_fn(0, False, bench.num_lanes)
    for trial, delay_ba in enumerate(range(16, 20)):
        bench.channel("ba", delay=delay_ba)
        await bench.reset()
        await bench.wait_link_up()
        flags = saturate(bench, "a")
        await ClockCycles(dut.clk, 400)
        for addr in (regs.REPLAYS, regs.RX_REJECTED, regs.RETRAINS):
            await bench.write("a", addr, 0)
        for addr in (regs.NAKS, regs.RX_REJECTED, regs.RETRAINS):
            await bench.write("b", addr, 0)

        ba = Wire(bench, "ba")
        records = {"mode": "idle", "frozen": None, "released": None, "last_record": None}
        cocotb.start_soon(rewrite_records(ba, mapping, records))
        while records["last_record"] is None:
            await RisingEdge(dut.clk)
        records["frozen"] = records["last_record"]
        records["mode"] = "freeze"
        dut.ab_capture_cycles.value = 1000
        dut.ab_capture_go.value = 1 - int(dut.ab_capture_go.value)

        # On A to B, lose the second NOP of the stall and then, if asked, the first copy of F
        ab = Wire(bench, "ab")
        phase = await ab.frame(mapping)
        nops = 0
        last_data = None
        lost = []
        while nops < 2:
            first, _, decoded = await ab.next_flit(phase, mapping)
            assert int(dut.ab_capture_count.value) < 800, "A's replay buffer never filled"
            if decoded.flit.kind == KIND_DATA:
                last_data = decoded.flit.seq
            else:
                nops += 1
        await ab.patch(first, [[0] * ab.num_lanes] * 4)
        lost.append(first)
        records["mode"] = "release_ack"
        assert last_data is not None
        wanted = (last_data + 1) & 0xFF
        while True:
            first, _, decoded = await ab.next_flit(phase, mapping)
            assert int(dut.ab_capture_count.value) < 800, f"flit {wanted} never handed off"
            if decoded.flit.kind == KIND_DATA:
                break
        assert decoded.flit.seq == wanted, f"flit {decoded.flit.seq} after the stall, not {wanted}"
        if lose_first_copy:
            await ab.patch(first, [[0] * ab.num_lanes] * 4)
            lost.append(first)
        while int(dut.ab_capture_count.value) < 1000:
            await ClockCycles(dut.clk, 16)
        capture = bench._read_capture("ab", 1000)
        stop(flags)
        await bench.drain(timeout=40000)
        bench.check()

        flits = find_flits(capture, mapping, False)
        check_flits(flits, capture, mapping, bench.num_lanes)
        sent = transmissions(flits)
        resent = check_resends(sent)
        counts = {label: await bench.read(name, addr)
                  for label, name, addr in (("A REPLAYS", "a", regs.REPLAYS),
                                            ("B NAKS", "b", regs.NAKS),
                                            ("B RX_REJECTED", "b", regs.RX_REJECTED),
                                            ("A RETRAINS", "a", regs.RETRAINS),
                                            ("B RETRAINS", "b", regs.RETRAINS))}
        dut._log.info("B to A delay %d: flit %d handed off as the ack came back, the NAK "
                      "released at cycle %s; flits resent %s; %s", delay_ba, wanted,
                      records["released"], resent, counts)
        assert records["released"] is not None, "the NAK never came back"
        assert wanted in resent, f"flit {wanted} was not resent"
        assert counts["A REPLAYS"] == 1 and counts["B NAKS"] == 1, counts
        assert counts["B RX_REJECTED"] == len(lost), counts
        assert counts["A RETRAINS"] == 0 and counts["B RETRAINS"] == 0, counts


@cocotb.test()
async def test_rewind_while_flit_is_written(dut):
    """Counterexample 4. The first copy of F reaches B, so the replayed copy is a duplicate:
    each copy of every flit on the wire must carry the payload of the first."""
    await rewind_after_hand_off(dut, 1104, lose_first_copy=False)


@cocotb.test()
async def test_replay_of_flit_handed_off_before_rewind(dut):
    """Counterexample 5. The first copy of F is lost too, so B delivers the replayed copy,
    which must carry F's slots and not those of the flit assembled after it."""
    await rewind_after_hand_off(dut, 1105, lose_first_copy=True)
