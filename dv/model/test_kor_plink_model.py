"""Self-test of the package link model."""

import random

import crcmod
import pytest
import reedsolo

from kor_plink_checker import (FlitRecord, RestartRecord, check_flit_log, format_record,
                               parse_line, read_flit_log, records_from_simulation)
from kor_plink_link import (ERROR_ACK, ERROR_CREDIT, ERROR_PLACEMENT, ERROR_REQUEST, ERROR_SEQ,
                            ClassBuffer, LinkSimulator, ReplayReceiver, ReplaySender, SimConfig,
                            TxCredit, simulate, uncorrectable_flit_rate)
from kor_plink_model import (CODEWORDS, CONTENT_BYTES, CONTENT_MAP, DATA_SYMBOLS, KIND_DATA,
                             KIND_NOP, OUTCOME_CLEAN, OUTCOME_CORRECTED, OUTCOME_UNCORRECTABLE,
                             RESERVED_MASK, Header, Request, SlotDescriptor, apply_errors,
                             build_content, burst_errors, check_symbols, content_to_lanes,
                             crc64_bitwise, crc64_xz, decode_flit, lane_byte_symbol, lane_word,
                             make_flit, miscorrected_pair, rs_decode, rs_parity, single_error,
                             slot_payload, symbol_position, uncorrectable_pair)
from kor_plink_streams import legal_delivery

CHECK = b"123456789"
CRCMOD_XZ = crcmod.mkCrcFun(0x142F0E1EBA9EA3693, initCrc=0, rev=True,
                            xorOut=0xFFFFFFFFFFFFFFFF)
RS = reedsolo.RSCodec(2)


def random_codeword(rng):
    data = bytes(rng.randrange(256) for _ in range(DATA_SYMBOLS))
    return data + rs_parity(data)


def random_header(rng):
    descs = []
    for _ in range(4):
        if rng.random() < 0.3:
            descs.append(SlotDescriptor())
        else:
            count = rng.randrange(1, 65)
            descs.append(SlotDescriptor(1, rng.randrange(3), rng.randrange(2),
                                        rng.randrange(count), count, rng.randrange(4096)))
    return Header(kind=rng.randrange(2), replay=rng.randrange(2), seq=rng.randrange(1024),
                  next=rng.randrange(1024), ack=rng.randrange(1024),
                  req0=Request(1, rng.randrange(256), rng.randrange(1024)),
                  req1=rng.choice([Request(), Request(1, rng.randrange(256),
                                                      rng.randrange(1024))]),
                  credits=[rng.randrange(4096) for _ in range(3)], descs=descs)


# CRC-64
def test_crc64_check_value():
    assert crc64_xz(CHECK) == 0x995DC9BBDF1939FA
    assert crc64_bitwise(CHECK) == 0x995DC9BBDF1939FA
    assert CRCMOD_XZ(CHECK) == 0x995DC9BBDF1939FA


def test_crc64_matches_crcmod():
    rng = random.Random(11)
    for length in list(range(0, 20)) + [296] * 50:
        data = bytes(rng.randrange(256) for _ in range(length))
        assert crc64_xz(data) == CRCMOD_XZ(data) == crc64_bitwise(data)


# Reed-Solomon
def test_check_symbols_match_reedsolo():
    rng = random.Random(12)
    for _ in range(500):
        data = bytes(rng.randrange(256) for _ in range(DATA_SYMBOLS))
        assert rs_parity(data) == bytes(RS.encode(data))[DATA_SYMBOLS:]


def test_every_single_error_matches_reedsolo():
    rng = random.Random(13)
    for _ in range(20):
        codeword = random_codeword(rng)
        fixed, result = rs_decode(codeword)
        assert result.outcome == OUTCOME_CLEAN and fixed == codeword
        for symbol in range(40):
            for value in (1, 0x80, rng.randrange(1, 256)):
                received = bytearray(codeword)
                received[symbol] ^= value
                fixed, result = rs_decode(received)
                _, theirs, positions = RS.decode(bytes(received))
                assert result.outcome == OUTCOME_CORRECTED
                assert result.position == symbol and result.value == value
                assert fixed == bytes(theirs) == codeword
                assert list(positions) == [symbol]


def test_double_errors_match_reedsolo_outcome():
    rng = random.Random(14)
    outcomes = {OUTCOME_CORRECTED: 0, OUTCOME_UNCORRECTABLE: 0}
    disagreements = []
    for trial in range(2000):
        codeword = random_codeword(rng)
        received = bytearray(codeword)
        for symbol in rng.sample(range(40), 2):
            received[symbol] ^= rng.randrange(1, 256)
        fixed, result = rs_decode(received)
        try:
            _, theirs, _ = RS.decode(bytes(received))
            theirs_outcome, theirs_word = OUTCOME_CORRECTED, bytes(theirs)
        except reedsolo.ReedSolomonError:
            theirs_outcome, theirs_word = OUTCOME_UNCORRECTABLE, None
        outcomes[result.outcome] += 1
        if result.outcome != theirs_outcome or (theirs_word and theirs_word != fixed):
            disagreements.append((trial, result.outcome, theirs_outcome))
    assert not disagreements, disagreements[:5]
    assert outcomes[OUTCOME_CORRECTED] > 100 and outcomes[OUTCOME_UNCORRECTABLE] > 100


def test_error_pattern_finders():
    rng = random.Random(15)
    for codeword in range(CODEWORDS):
        errors = uncorrectable_pair(codeword, rng)
        assert {lane_byte_symbol(lane, byte)[0] for lane, byte, _ in errors} == {codeword}
        word = bytearray(40)
        for lane, byte, value in errors:
            word[lane_byte_symbol(lane, byte)[1]] ^= value
        assert rs_decode(word)[1].outcome == OUTCOME_UNCORRECTABLE

        errors, target = miscorrected_pair(codeword, rng)
        symbols = [lane_byte_symbol(lane, byte)[1] for lane, byte, _ in errors]
        assert target not in symbols and len(set(symbols)) == 2
        word = bytearray(40)
        for lane, byte, value in errors:
            word[lane_byte_symbol(lane, byte)[1]] ^= value
        result = rs_decode(word)[1]
        assert result.outcome == OUTCOME_CORRECTED and result.position == target


# Layout
def test_placement_is_a_bijection():
    positions = set(CONTENT_MAP)
    assert len(positions) == CONTENT_BYTES
    for codeword in range(CODEWORDS):
        for symbol in range(40):
            lane, byte = symbol_position(codeword, symbol)
            assert lane_byte_symbol(lane, byte) == (codeword, symbol)
            assert ((lane, byte) in positions) == (symbol < DATA_SYMBOLS)
    assert CONTENT_MAP[296:] == [(3, byte) for byte in range(64, 72)]


def test_header_round_trip():
    rng = random.Random(16)
    for _ in range(300):
        header = random_header(rng)
        word = header.encode()
        assert word & RESERVED_MASK == 0
        assert Header.decode(word) == header
        assert Header.from_bytes(header.to_bytes()) == header
        noisy = word | (rng.getrandbits(320) & RESERVED_MASK)
        assert Header.decode(noisy) == header


def test_header_field_positions():
    header = Header(kind=1, replay=1, seq=0x3FF, next=0x155, ack=0x2AA,
                    req0=Request(1, 0xA5, 0x123), req1=Request(1, 0x5A, 0x321),
                    credits=[0xABC, 0x123, 0xFED])
    header.descs[3] = SlotDescriptor(1, 2, 1, 5, 6, 0x9AB)
    word = header.encode()
    assert word & 3 == 3
    assert (word >> 8) & 0x3FF == 0x3FF and (word >> 24) & 0x3FF == 0x155
    assert (word >> 40) & 0x3FF == 0x2AA
    assert (word >> 56) & 0xFFFFFFFF == 1 | 0xA5 << 8 | 0x123 << 16
    assert (word >> 88) & 0xFFFFFFFF == 1 | 0x5A << 8 | 0x321 << 16
    assert (word >> 120) & 0xFFF == 0xABC and (word >> 144) & 0xFFF == 0xFED
    assert (word >> 256) & 0xFFFFFFFF == 1 | 2 << 1 | 1 << 3 | 5 << 4 | 5 << 10 | 0x9AB << 16


def worked_example():
    header = Header(kind=KIND_DATA, seq=5, next=6, ack=1023, credits=[512, 512, 128])
    header.descs[0] = SlotDescriptor(1, 0, 1, 63, 64, 0)
    return header, slot_payload([bytes(range(64))])


def test_worked_example():
    header, payload = worked_example()
    assert header.descs[0].encode() == 0x0000FFF9
    assert header.to_bytes() == bytes.fromhex(
        "01 05 00 06 00 ff 03 00 00 00 00 00 00 00 00 00"
        "02 20 80 00 f9 ff 00 00 00 00 00 00 00 00 00 00"
        "00 00 00 00 00 00 00 00")
    content = build_content(header, payload)
    assert int.from_bytes(content[296:], "little") == 0x55C591F0BC4F2CE7
    lanes = content_to_lanes(content)
    assert check_symbols(lanes) == [(0x2C, 0x1D), (0x68, 0xB2), (0xF8, 0x1B), (0x57, 0xC1),
                                    (0x6E, 0xB2), (0xE2, 0xA0), (0x4F, 0xA5), (0xC3, 0xBA)]
    expected = {
        (0, 0): "0080200200000000000000000003ff0006000501",
        (0, 1): "000000000000000000000000000000000000fff9",
        (0, 2): "131211100f0e0d0c0b0a09080706050403020100",
        (0, 3): "27262524232221201f1e1d1c1b1a191817161514",
        (1, 0): "3b3a393837363534333231302f2e2d2c2b2a2928",
        (1, 1): "000000000000000000000000000000003f3e3d3c",
        (3, 2): "c34fe26e57f8682c000000000000000000000000",
        (3, 3): "baa5a0b2c11bb21d55c591f0bc4f2ce700000000",
    }
    for beat in range(4):
        for lane in range(4):
            text = expected.get((beat, lane), "0" * 40)
            assert f"{lane_word(lanes, lane, beat):040x}" == text, (beat, lane)
    beats = make_flit(header, payload)
    assert (beats[0] >> 160) & ((1 << 160) - 1) == 0xFFF9
    decoded = decode_flit(beats)
    assert decoded.accepted and decoded.header == header and decoded.payload == payload


# Whole-flit decoding
def test_one_bad_byte_per_codeword_is_delivered():
    rng = random.Random(17)
    for _ in range(20):
        header = random_header(rng)
        payload = bytes(rng.randrange(256) for _ in range(256))
        beats = make_flit(header, payload)
        errors = []
        for codeword in range(CODEWORDS):
            errors += single_error(codeword, rng.randrange(40), rng.randrange(1, 256))
        decoded = decode_flit(apply_errors(beats, errors))
        assert decoded.accepted and decoded.header == header and decoded.payload == payload
        assert decoded.outcomes == [OUTCOME_CORRECTED] * CODEWORDS
        lanes = [0] * 4
        for lane, _, _ in errors:
            lanes[lane] += 1
        assert decoded.lane_corrected == lanes


def test_bursts_up_to_57_bits():
    rng = random.Random(18)
    header, payload = worked_example()
    beats = make_flit(header, payload)
    for _ in range(200):
        lane = rng.randrange(4)
        length = rng.randrange(1, 58)
        offset = rng.randrange(640 - length)
        errors = burst_errors(lane, offset, length)
        assert len(errors) <= 8
        decoded = decode_flit(apply_errors(beats, errors))
        assert decoded.accepted and decoded.payload == payload
        assert decoded.lane_corrected[lane] == len(errors)
    # 58 bits from bit 7 touch nine bytes, two of them in one codeword
    decoded = decode_flit(apply_errors(beats, burst_errors(1, 7, 58)))
    assert not decoded.accepted


def test_uncorrectable_and_miscorrected_flits_are_rejected():
    rng = random.Random(19)
    header, payload = worked_example()
    beats = make_flit(header, payload)
    decoded = decode_flit(apply_errors(beats, uncorrectable_pair(4, rng)))
    assert not decoded.accepted and decoded.uncorrectable == 1
    assert decoded.outcomes[4] == OUTCOME_UNCORRECTABLE
    errors, target = miscorrected_pair(6, rng)
    decoded = decode_flit(apply_errors(beats, errors))
    assert decoded.uncorrectable == 0 and decoded.outcomes[6] == OUTCOME_CORRECTED
    assert not decoded.crc_ok and not decoded.accepted
    assert decoded.lane_corrected == [int(target % 4 == lane) for lane in range(4)]


# Replay rules
def test_sender_acks_requests_and_queue():
    sender = ReplaySender()
    for _ in range(20):
        sender.store([SlotDescriptor(1, 0, 0, 0, 64, 0)])
    sender.take_header(Header(ack=4))
    assert sender.oldest == 5 and sender.outstanding == 15
    sender.take_header(Header(ack=4, req0=Request(1, 1, 7)))
    sender.take_header(Header(ack=4, req0=Request(1, 2, 9), req1=Request(1, 1, 7)))
    assert list(sender.queue) == [7, 9] and sender.counts["copies"] == 1
    sender.take_header(Header(ack=4, req0=Request(1, 3, 2)))
    assert sender.counts["dropped_acked"] == 1
    for number in range(4, 12):
        sender.take_request(Request(1, number, 10))
    assert len(sender.queue) == 8 and sender.counts["dropped_full"] == 2
    sender.take_ack(7)
    assert sender.choose(True) == ("replay", 9)
    assert sender.counts["skipped"] == 1
    sender.take_request(Request(1, 12, 30))
    assert ERROR_REQUEST in sender.errors[-1]
    sender.take_ack(40)
    assert ERROR_ACK in sender.errors[-1]


def test_sender_window_and_nop():
    sender = ReplaySender()
    for _ in range(128):
        assert sender.choose(True)[0] == "new"
        sender.store([])
    assert sender.choose(True) == ("nop", None)
    sender.take_ack(0)
    assert sender.choose(True) == ("new", 128)
    assert sender.choose(False) == ("nop", None)
    sender.cold_flush()
    assert sender.counts["flushed"] == 127 and sender.next_seq == 0


def test_receiver_requests_oldest_missing_first():
    receiver = ReplayReceiver(request_timeout=100, replay_timeout=400)
    receiver.accept(Header(kind=KIND_DATA, seq=0, next=1))
    receiver.accept(Header(kind=KIND_DATA, seq=3, next=4))
    assert receiver.ack == 0 and receiver.missing() == [1, 2]
    assert receiver.header_requests(10) == (Request(1, 1, 1), Request())
    assert receiver.header_requests(14) == (Request(1, 2, 2), Request(1, 1, 1))
    assert receiver.header_requests(18) == (Request(1, 2, 2), Request(1, 1, 1))
    receiver.accept(Header(kind=KIND_NOP, next=6))
    assert receiver.header_requests(22)[0] == Request(1, 3, 4)
    assert receiver.accept(Header(kind=KIND_DATA, seq=2, next=6)) == "new"
    assert receiver.accept(Header(kind=KIND_DATA, seq=2, next=6)) == "duplicate"
    assert receiver.accept(Header(kind=KIND_DATA, seq=0, next=6)) == "duplicate"
    # Coarse timer of 50-cycle ticks: both marks go at the third tick, cycle 150
    receiver.tick(149)
    assert receiver.counts["request_timeouts"] == 0
    receiver.tick(150)
    assert receiver.counts["request_timeouts"] == 2
    assert receiver.header_requests(154) == (Request(1, 4, 1), Request(1, 3, 4))
    assert receiver.header_requests(158)[0] == Request(1, 5, 4)
    assert receiver.header_requests(162)[0] == Request(1, 6, 5)
    assert receiver.accept(Header(kind=KIND_DATA, seq=1, next=6)) == "new"
    assert receiver.ack == 3 and receiver.missing() == [4, 5]
    assert receiver.accept(Header(kind=KIND_DATA, seq=200, next=201)) == "error"
    assert ERROR_SEQ in receiver.errors[-1]


def test_replay_timeout_clears_requested_map():
    receiver = ReplayReceiver(request_timeout=10000, replay_timeout=300)
    receiver.accept(Header(kind=KIND_NOP, next=3), now=0)
    for now in range(0, 12, 4):
        receiver.header_requests(now)
    assert set(receiver.requested) == {0, 1, 2}
    receiver.tick(299)
    assert receiver.requested
    receiver.tick(300)
    assert not receiver.requested and receiver.counts["replay_timeouts"] == 1


def test_second_copy_ahead_of_e_is_a_duplicate():
    # E waits on flit 0 while flit 1 arrives twice: the second copy places nothing
    receiver = ReplayReceiver()
    buffer = ClassBuffer(512)
    header = Header(kind=KIND_DATA, seq=1, next=2, descs=[SlotDescriptor(1, 1, 0, 0, 64, 0)])
    assert receiver.accept(header) == "new"
    buffer.place(0)
    buffer.read()
    assert receiver.accept(header) == "duplicate"
    assert receiver.counts["duplicates"] == 1 and not buffer.errors


def test_class_buffer_placement_and_flush():
    buffer = ClassBuffer(8)
    for index in (0, 1, 2, 4, 5):
        buffer.place(index)
    assert not buffer.place(1)
    assert ERROR_PLACEMENT in buffer.errors[-1]
    buffer.read()
    assert buffer.credit == 9 and buffer.kept_run() == 2
    assert buffer.cold_flush() == 2
    assert buffer.credit == 6 and buffer.base == 3
    buffer.place(0)
    assert 3 in buffer.entries


def test_tx_credit():
    credit = TxCredit(512)
    assert credit.available() == 0
    credit.take(512)
    assert credit.available() == 512 and credit.send() == 0
    credit.take(1000)
    assert ERROR_CREDIT in credit.errors[-1] and credit.count == 512
    with pytest.raises(AssertionError):
        empty = TxCredit(4)
        empty.send()


# Protocol checker
def flit(cycle, side, accepted=True, **fields):
    descs = fields.pop("descs", None)
    header = Header(**fields)
    if descs:
        header.descs = descs
    return FlitRecord(cycle, side, header.encode(), accepted, cycle + 3 + 16)


def cell0(index):
    return [SlotDescriptor(1, 0, 0, 0, 64, index)] + [SlotDescriptor()] * 3


def clean_log():
    """A sends 0, 1 (lost) and 2, and replays 1 when B asks. B sends NOPs."""
    credits = [512, 512, 128]
    return [
        flit(0, "B", next=0, credits=credits),
        flit(4, "B", next=0, credits=credits),
        flit(24, "A", kind=KIND_DATA, seq=0, next=1, credits=credits, descs=cell0(0)),
        flit(28, "A", False, kind=KIND_DATA, seq=1, next=2, credits=credits, descs=cell0(1)),
        flit(32, "A", kind=KIND_DATA, seq=2, next=3, credits=credits, descs=cell0(2)),
        flit(36, "A", next=3, credits=credits),
        flit(48, "B", ack=0, next=0, credits=credits),
        flit(56, "B", ack=0, next=0, credits=credits, req0=Request(1, 1, 1)),
        flit(60, "B", ack=0, next=0, credits=credits, req0=Request(1, 1, 1)),
        flit(80, "A", kind=KIND_DATA, replay=1, seq=1, next=3, credits=credits,
             descs=cell0(1)),
        flit(84, "A", next=3, credits=credits),
        flit(120, "B", ack=2, next=0, credits=credits, req0=Request(1, 1, 1)),
    ]


def check(records, **settings):
    records = sorted(records, key=lambda record: record.cycle)
    return check_flit_log(records, delay=16, slack=4, infer_restarts=False, **settings)


def test_checker_passes_a_clean_log():
    report = check(clean_log())
    assert report.ok, report.violations
    assert report.counts["A"]["tx_new"] == 3 and report.counts["A"]["tx_replayed"] == 1
    assert report.counts["B"]["rx_new"] == 3 and report.counts["B"]["rx_rejected"] == 1
    assert report.counts["B"]["requests_sent"] == 1


def planted(index, **changes):
    records = clean_log()
    header = records[index].header
    for name, value in changes.items():
        setattr(header, name, value)
    records[index].header_word = header.encode()
    return records


@pytest.mark.parametrize("index, changes, message", [
    (6, dict(ack=2), "beyond the flits received"),
    (7, dict(req0=Request(1, 1, 2)), "already received"),
    (7, dict(req0=Request(1, 1, 5)), "not known to be sent"),
    (7, dict(req0=Request(1, 2, 1)), "first request numbered"),
    (8, dict(req0=Request(1, 2, 1)), "req1 is not"),
    (9, dict(seq=0), "no request asked for"),
    (9, dict(descs=cell0(7)), "other descriptors"),
    (4, dict(descs=[SlotDescriptor(1, 0, 0, 0, 64, 3)] + [SlotDescriptor()] * 3),
     "index 3, expected 2"),
    (4, dict(next=4), "next 4"),
    (9, dict(kind=KIND_NOP, replay=0, seq=0, next=3, descs=[SlotDescriptor()] * 4),
     "replay of 1 was due"),
    (11, dict(ack=5), "beyond the flits received"),
])
def test_checker_finds_planted_violations(index, changes, message):
    report = check(planted(index, **changes))
    assert any(message in text for text in report.violations), report.violations


def test_checker_finds_window_and_credit_violations():
    credits = [4, 512, 128]
    records = [flit(0, "B", next=0, credits=credits)]
    for seq in range(5):
        records.append(flit(24 + 4 * seq, "A", kind=KIND_DATA, seq=seq, next=seq + 1,
                            descs=cell0(seq)))
    report = check(records)
    assert any("class 0 slot 4 sent without credit" in text for text in report.violations)

    records = [flit(0, "B", next=0, credits=[512, 512, 128])]
    for seq in range(129):
        records.append(flit(24 + 4 * seq, "A", kind=KIND_DATA, seq=seq, next=seq + 1,
                            descs=cell0(seq)))
    report = check(records)
    assert report.violations == ["cycle 536 side A: new flit 128 beyond the 128-flit window"]


def test_checker_credit_return_and_reserved_bits():
    records = [flit(0, "B", next=0, credits=[512, 512, 128]),
               flit(4, "B", next=0, credits=[513, 512, 128])]
    report = check(records)
    assert any("frees 1 slots, only 0 placed" in text for text in report.violations)
    record = flit(0, "A", next=0, credits=[512, 512, 128])
    record.header_word |= 1 << 300
    assert any("reserved header bits" in text for text in check([record]).violations)


def test_checker_restart_lines():
    records = clean_log()
    records.append(RestartRecord(150, True))
    records.append(flit(180, "B", next=0, credits=[512, 512, 128]))
    records.append(flit(196, "A", next=0, credits=[512, 512, 128]))
    records.append(flit(200, "A", kind=KIND_DATA, seq=0, next=1, credits=[512, 512, 128],
                        descs=cell0(0)))
    report = check(records)
    assert report.ok, report.violations
    assert report.counts["A"]["cold_restarts"] == 1
    del records[-2]
    assert any("not a NOP" in text for text in check(records).violations)


def warm_retrain_log():
    """A sends 0 to 2, retrains warm and leaves 3 unsent, then sends 4 and replays 3 when B
    asks for it."""
    credits = [512, 512, 128]
    return [
        flit(0, "B", next=0, credits=credits),
        flit(24, "A", kind=KIND_DATA, seq=0, next=1, credits=credits, descs=cell0(0)),
        flit(28, "A", kind=KIND_DATA, seq=1, next=2, credits=credits, descs=cell0(1)),
        flit(32, "A", kind=KIND_DATA, seq=2, next=3, credits=credits, descs=cell0(2)),
        flit(60, "B", ack=2, next=0, credits=credits),
        RestartRecord(100, False),
        flit(120, "B", ack=2, next=0, credits=credits),
        flit(124, "A", ack=1023, next=4, credits=credits),
        flit(128, "A", kind=KIND_DATA, seq=4, next=5, credits=credits, descs=cell0(4)),
        flit(152, "B", ack=2, next=0, credits=credits, req0=Request(1, 1, 3)),
        flit(180, "A", kind=KIND_DATA, replay=1, seq=3, next=5, credits=credits,
             descs=cell0(3)),
        flit(200, "B", ack=4, next=0, credits=credits, req0=Request(1, 1, 3)),
    ]


def test_checker_warm_retrain_unsent_flit():
    report = check(warm_retrain_log())
    assert report.ok, report.violations
    assert report.counts["A"]["tx_unsent"] == 1 and report.counts["A"]["tx_replayed"] == 1
    assert report.counts["B"]["rx_new"] == 5

    # Only across a warm retrain, and only one flit
    records = [record for record in warm_retrain_log() if isinstance(record, FlitRecord)]
    assert any("next 4, expected 3" in text for text in check(records).violations)
    records = warm_retrain_log()
    records[7] = flit(124, "A", ack=1023, next=5, credits=[512, 512, 128])
    assert any("next 5, expected 3" in text for text in check(records).violations)

    # The replay must hold exactly the slots that the flits after it left out
    records = warm_retrain_log()
    records[10] = flit(180, "A", kind=KIND_DATA, replay=1, seq=3, next=5,
                       credits=[512, 512, 128],
                       descs=[SlotDescriptor(1, 1, 0, 0, 64, 0)] + [SlotDescriptor()] * 3)
    assert any("left out" in text for text in check(records).violations)

    # and it must come
    records = warm_retrain_log()[:9]
    records.append(flit(2000, "A", ack=1023, next=5, credits=[512, 512, 128]))
    assert any("unsent flit 3 of a warm retrain not replayed" in text
               for text in check(records).violations)


def test_checker_flits_at_a_lock_loss():
    # B lost lock just before its restart, so 1 and 2 reached it but were not taken
    records = warm_retrain_log()[:8]
    records[4] = flit(48, "B", ack=0, next=0, credits=[512, 512, 128])
    records[6] = flit(120, "B", ack=0, next=0, credits=[512, 512, 128])
    report = check(records)
    assert report.ok, report.violations
    assert report.counts["B"]["rx_new"] == 1 and report.counts["B"]["rx_rejected"] == 2


def test_checker_partner_resumes_first():
    # B's first headers after training reach A before A sends again, and A takes their
    # requests. B's request before the retrain reached A after A had stopped.
    credits = [512, 512, 128]
    records = [flit(0, "B", next=0, credits=credits)]
    for seq in range(3):
        records.append(flit(24 + 4 * seq, "A", seq != 1, kind=KIND_DATA, seq=seq,
                            next=seq + 1, credits=credits, descs=cell0(seq)))
    records += [
        flit(48, "B", ack=0, next=0, credits=credits),
        flit(56, "B", ack=0, next=0, credits=credits, req0=Request(1, 1, 1)),
        RestartRecord(80, False),
        flit(120, "B", ack=0, next=0, credits=credits, req0=Request(1, 2, 1),
             req1=Request(1, 1, 1)),
        flit(160, "A", ack=1023, next=3, credits=credits),
        flit(164, "A", kind=KIND_DATA, replay=1, seq=1, next=3, ack=1023, credits=credits,
             descs=cell0(1)),
        flit(168, "A", kind=KIND_DATA, replay=1, seq=1, next=3, ack=1023, credits=credits,
             descs=cell0(1)),
        flit(200, "B", ack=2, next=0, credits=credits, req0=Request(1, 2, 1),
             req1=Request(1, 1, 1)),
    ]
    report = check(records)
    assert report.ok, report.violations
    assert report.counts["A"]["requests_taken"] == 2
    assert report.counts["A"]["rx_rejected"] == 2


def retrain_behind_gap_log(taken=True):
    """A's flit 1 is lost and B asks for it. A then retrains warm, so its flits 4 and 5 reach
    B just before B stops and flit 6 is left unsent. After training B asks for 1 again and
    then for the next missing flit, which is 6 when B took 4 and 5 and 4 when it did not."""
    credits = [512, 512, 128]
    records = [flit(0, "B", next=0, credits=credits)]
    for seq in range(6):
        records.append(flit(24 + 4 * seq, "A", seq != 1, kind=KIND_DATA, seq=seq,
                            next=seq + 1, credits=credits, descs=cell0(seq)))
    records += [
        flit(56, "B", ack=0, next=0, credits=credits, req0=Request(1, 1, 1)),
        flit(60, "B", ack=0, next=0, credits=credits, req0=Request(1, 1, 1)),
        RestartRecord(70, False),
        flit(120, "B", ack=0, next=0, credits=credits, req0=Request(1, 1, 1)),
        flit(124, "B", ack=0, next=0, credits=credits, req0=Request(1, 2, 1),
             req1=Request(1, 1, 1)),
    ]
    records += [flit(cycle, "A", ack=1023, next=7, credits=credits)
                for cycle in range(124, 144, 4)]

    # Both requests for 1 reach A after training, so it is replayed twice
    records += [flit(cycle, "A", kind=KIND_DATA, replay=1, seq=1, next=7, ack=1023,
                     credits=credits, descs=cell0(1)) for cycle in (144, 148)]
    if taken:
        records += [
            flit(148, "B", ack=0, next=0, credits=credits, req0=Request(1, 3, 6),
                 req1=Request(1, 2, 1)),
            flit(172, "A", kind=KIND_DATA, replay=1, seq=6, next=7, ack=1023,
                 credits=credits, descs=cell0(6)),
            flit(176, "B", ack=5, next=0, credits=credits, req0=Request(1, 3, 6),
                 req1=Request(1, 2, 1)),
        ]
    else:
        records += [
            flit(148, "B", ack=0, next=0, credits=credits, req0=Request(1, 3, 4),
                 req1=Request(1, 2, 1)),
            flit(152, "B", ack=0, next=0, credits=credits, req0=Request(1, 4, 5),
                 req1=Request(1, 3, 4)),
            flit(156, "B", ack=0, next=0, credits=credits, req0=Request(1, 5, 6),
                 req1=Request(1, 4, 5)),
            flit(176, "B", ack=3, next=0, credits=credits, req0=Request(1, 5, 6),
                 req1=Request(1, 4, 5)),
        ]
        records += [flit(cycle, "A", kind=KIND_DATA, replay=1, seq=seq, next=7, ack=1023,
                         credits=credits, descs=cell0(seq))
                    for cycle, seq in ((172, 4), (176, 5), (180, 6))]
    newest = Request(1, 3, 6) if taken else Request(1, 5, 6)
    before = Request(1, 2, 1) if taken else Request(1, 4, 5)
    records.append(flit(204, "B", ack=6, next=0, credits=credits, req0=newest, req1=before))
    return records


def test_checker_flits_taken_before_a_retrain_behind_a_gap():
    # B's ack is held at 0 by the lost flit, so only its requests and later acks show
    # whether it took 4 and 5 before it stopped
    report = check(retrain_behind_gap_log())
    assert report.ok, report.violations
    assert report.counts["B"]["rx_new"] == 7 and report.counts["B"]["rx_rejected"] == 1
    assert report.counts["A"]["tx_unsent"] == 1 and report.counts["A"]["tx_replayed"] == 3

    report = check(retrain_behind_gap_log(taken=False))
    assert report.ok, report.violations
    assert report.counts["B"]["rx_new"] == 7 and report.counts["B"]["rx_rejected"] == 3

    # A request for 4 shows that B did not take it, so acking 5 without the replays is wrong
    records = retrain_behind_gap_log()
    records[-4] = flit(148, "B", ack=0, next=0, credits=[512, 512, 128],
                       req0=Request(1, 3, 4), req1=Request(1, 2, 1))
    report = check(records)
    assert any("ack 5 beyond the flits received in order" in text
               for text in report.violations), report.violations


def request_lead_log(replays=True):
    """B asks for A's flit 1 two hundred times and only the last header gets through, so its
    request numbers are more than half the number space ahead of the last one A took."""
    credits = [512, 512, 128]
    records = [flit(0, "B", next=0, credits=credits)]
    for seq in range(3):
        records.append(flit(24 + 4 * seq, "A", seq != 1, kind=KIND_DATA, seq=seq,
                            next=seq + 1, credits=credits, descs=cell0(seq)))
    for number in range(1, 201):
        older = Request(1, number - 1, 1) if number > 1 else Request()
        records.append(flit(52 + 4 * number, "B", number == 200, ack=0, next=0,
                            credits=credits, req0=Request(1, number, 1), req1=older))

    # Both requests of the header are new, so A serves both
    for cycle in (880, 884):
        if replays:
            records.append(flit(cycle, "A", kind=KIND_DATA, replay=1, seq=1, next=3,
                                credits=credits, descs=cell0(1)))
        else:
            records.append(flit(cycle, "A", next=3, credits=credits))
    return records


def test_checker_request_far_ahead_is_new():
    report = check(request_lead_log(), request_timeout=4)
    assert report.ok, report.violations
    assert report.counts["A"]["requests_taken"] == 2
    report = check(request_lead_log(replays=False), request_timeout=4)
    assert any("replay of 1 was due" in text for text in report.violations), report.violations


def test_checker_oldest_missing_first():
    credits = [512, 512, 128]
    records = [flit(0, "B", next=0, credits=credits)]
    for seq in range(4):
        records.append(flit(24 + 4 * seq, "A", seq in (1, 2) and False or seq not in (1, 2),
                            kind=KIND_DATA, seq=seq, next=seq + 1, credits=credits,
                            descs=cell0(seq)))
    records.append(flit(64, "B", ack=0, next=0, credits=credits, req0=Request(1, 1, 2)))
    report = check(records)
    assert any("before the older missing 1" in text for text in report.violations)
    records[-1] = flit(64, "B", ack=0, next=0, credits=credits, req0=Request(1, 1, 1))
    records.append(flit(68, "B", ack=0, next=0, credits=credits, req0=Request(1, 2, 2),
                        req1=Request(1, 1, 1)))
    records.append(flit(72, "B", ack=0, next=0, credits=credits, req0=Request(1, 3, 1),
                        req1=Request(1, 2, 2)))
    report = check(records)
    assert any("request for 1 again after 8 cycles" in text for text in report.violations)
    assert report.counts["B"]["re_requests"] == 1


def two_losses_log(first=1, second=2, replay_cycle=92):
    """A loses 1 and 2, B asks for 1 and then 2, and A replays them."""
    credits = [512, 512, 128]
    records = [flit(0, "B", next=0, credits=credits)]
    for seq in range(4):
        records.append(flit(24 + 4 * seq, "A", seq not in (1, 2), kind=KIND_DATA, seq=seq,
                            next=seq + 1, credits=credits, descs=cell0(seq)))
    records += [
        flit(64, "B", ack=0, next=0, credits=credits, req0=Request(1, 1, 1)),
        flit(68, "B", ack=0, next=0, credits=credits, req0=Request(1, 2, 2),
             req1=Request(1, 1, 1)),
        flit(replay_cycle, "A", kind=KIND_DATA, replay=1, seq=first, next=4, credits=credits,
             descs=cell0(first)),
        flit(replay_cycle + 4, "A", kind=KIND_DATA, replay=1, seq=second, next=4,
             credits=credits, descs=cell0(second)),
        flit(140, "B", ack=3, next=0, credits=credits, req0=Request(1, 2, 2),
             req1=Request(1, 1, 1)),
    ]
    return records


def test_checker_replays_in_request_order():
    report = check(two_losses_log())
    assert report.ok, report.violations
    report = check(two_losses_log(first=2, second=1))
    assert any("replay of 2 ahead of 1" in text for text in report.violations), \
        report.violations


def test_checker_replay_before_its_request_took_effect():
    # The request for 1 reaches A's PHY input in cycle 83
    report = check(two_losses_log(replay_cycle=84))
    assert any("replay of 1 that no request asked for" in text for text in report.violations), \
        report.violations


def stale_replay_log(asked_again=True):
    """A loses 1 and 2, and B's first request header is lost, so A takes both requests from
    the next one. A replays 1 and retrains warm before it replays 2, which empties its request
    queue. After training A may replay 2 only for a request that reaches it after the
    retrain."""
    credits = [512, 512, 128]
    records = [flit(0, "B", next=0, credits=credits)]
    for seq in range(3):
        records.append(flit(24 + 4 * seq, "A", seq == 0, kind=KIND_DATA, seq=seq,
                            next=seq + 1, credits=credits, descs=cell0(seq)))
    newest, older = (Request(1, 3, 2), Request(1, 2, 2)) if asked_again else \
        (Request(1, 2, 2), Request(1, 1, 1))
    records += [
        flit(36, "A", next=3, credits=credits),
        flit(60, "B", False, ack=0, next=0, credits=credits, req0=Request(1, 1, 1)),
        flit(64, "B", ack=0, next=0, credits=credits, req0=Request(1, 2, 2),
             req1=Request(1, 1, 1)),
        flit(88, "A", kind=KIND_DATA, replay=1, seq=1, next=3, credits=credits,
             descs=cell0(1)),
        RestartRecord(100, False),
        flit(140, "B", ack=0, next=0, credits=credits, req0=newest, req1=older),
        flit(156, "A", ack=1023, next=3, credits=credits),
        flit(160, "A", ack=1023, next=3, credits=credits),
        flit(164, "A", kind=KIND_DATA, replay=1, seq=2, next=3, ack=1023, credits=credits,
             descs=cell0(2)),
    ]
    return records


def test_checker_stale_replay_after_warm_retrain():
    report = check(stale_replay_log())
    assert report.ok, report.violations
    report = check(stale_replay_log(asked_again=False))
    assert any("replay of 2 that no request asked for" in text for text in report.violations), \
        report.violations


def unsent_request_log(restart=True):
    """A loses 1 to 4. B asks for 1 and 2, and its header that first carried the request
    for 3 is the flit left unsent at a warm retrain, so its first header after training
    carries requests 3 and 4."""
    credits = [512, 512, 128]
    records = [flit(0, "B", next=0, credits=credits)]
    for seq in range(5):
        records.append(flit(24 + 4 * seq, "A", seq == 0, kind=KIND_DATA, seq=seq,
                            next=seq + 1, credits=credits, descs=cell0(seq)))
    records += [
        flit(44, "A", next=5, credits=credits),
        flit(64, "B", ack=0, next=0, credits=credits, req0=Request(1, 1, 1)),
        flit(68, "B", ack=0, next=0, credits=credits, req0=Request(1, 2, 2),
             req1=Request(1, 1, 1)),
        flit(140, "B", ack=0, next=0, credits=credits, req0=Request(1, 4, 4),
             req1=Request(1, 3, 3)),
        flit(150, "A", ack=1023, next=5, credits=credits),
        flit(164, "A", kind=KIND_DATA, replay=1, seq=3, next=5, ack=1023, credits=credits,
             descs=cell0(3)),
        flit(168, "A", kind=KIND_DATA, replay=1, seq=4, next=5, ack=1023, credits=credits,
             descs=cell0(4)),
    ]
    if restart:
        records.append(RestartRecord(100, False))
    return records


def test_checker_request_number_skipped_by_a_warm_retrain():
    report = check(unsent_request_log())
    assert report.ok, report.violations
    assert report.counts["B"]["requests_sent"] == 4
    report = check(unsent_request_log(restart=False))
    assert any("request number 4 after 2" in text for text in report.violations), \
        report.violations


def test_checker_accepts_simulated_runs():
    for settings in (dict(delay=64, loss=0.02), dict(delay=16, loss=0.05, ctrl_rate=0.1,
                                                      offered=(True, True, True))):
        simulator = LinkSimulator(SimConfig(flits=1500, warmup=100, **settings))
        result = simulator.run()
        assert not result.errors
        report = check_flit_log(records_from_simulation(simulator.log),
                                delay=settings["delay"])
        assert report.ok, report.violations[:5]
        assert report.counts["A"]["tx_replayed"] == result.replays > 0


def test_log_lines_round_trip():
    records = clean_log() + [RestartRecord(150, False)]
    lines = [format_record(record) for record in records]
    again = read_flit_log(lines)
    assert [format_record(record) for record in again] == lines
    header, payload = worked_example()
    beats = make_flit(header, payload)
    text = ":".join(f"{beat:0160x}" for beat in beats)
    record = parse_line(f"F 10 A {header.encode():080x} rx={text}")
    assert record.header == header and record.rx_beats == beats


# Class streams
def test_legal_delivery():
    offered = [bytes([number]) * (10 + number) for number in range(10)]
    whole = [(cell, 0) for cell in offered]
    assert legal_delivery(offered, whole)[0]
    assert legal_delivery(offered, whole[:4] + [(offered[4][:3], 1)] + whole[7:])[0]
    assert legal_delivery(offered, whole[:4] + [(offered[4][:3], 1)] + whole[7:],
                          first_unstarted=[7])[0]
    assert not legal_delivery(offered, whole[:4] + [(offered[4][:3], 1)] + whole[7:],
                              first_unstarted=[6])[0]
    assert legal_delivery(offered, whole[:4] + whole[6:])[0]
    assert not legal_delivery(offered, whole[:4] + whole[6:], restarts=0)[0]
    assert not legal_delivery(offered, whole[:4] + [(offered[4], 1)] + whole[7:])[0]
    assert not legal_delivery(offered, whole[:4] + [(offered[4][:3], 0)] + whole[7:])[0]
    assert not legal_delivery(offered, whole[:4] + [(offered[4][:3], 1)] + whole[3:])[0]
    assert not legal_delivery(offered, whole[:3] + whole[4:5] + whole[3:4])[0]


# Targets
def test_model_targets(capsys):
    cases = [
        ("Utilization, both cell ports, 16-cycle channel", dict(delay=16), 0.95),
        ("Utilization, both cell ports, 64-cycle channel", dict(delay=64), 0.95),
        ("Utilization, cell 0 alone, 64-cycle channel",
         dict(delay=64, offered=(True, False, False)), 0.95),
        ("Utilization, 1% uncorrectable flits, 64-cycle channel", dict(delay=64, loss=0.01),
         0.90),
        ("Utilization, random bit errors 1e-5, 64-cycle channel",
         dict(delay=64, loss=uncorrectable_flit_rate(1e-5)), 0.95),
    ]
    for name, settings, target in cases:
        result = simulate(flits=4000, warmup=300, **settings)
        with capsys.disabled():
            print(f"\nmodel: {name}: {result.utilization:.4f} (target {target})")
        assert result.utilization >= target and not result.errors

    result = simulate(flits=4000, warmup=300, delay=64, loss=0.01)
    worst = max(result.recovery)
    with capsys.disabled():
        print(f"model: loss recovery at 64 cycles: worst {worst} cycles (target {2 * 64 + 64})")
    assert result.recovery and worst <= 2 * 64 + 64

    for weights in ((7, 1), (1, 7)):
        result = simulate(flits=10000, warmup=300, delay=64, loss=0.01, weights=weights,
                          offered=(True, True, True), ctrl_rate=0.05)
        share = weights[0] / sum(weights)
        with capsys.disabled():
            print(f"model: cell 0 share at {weights[0]}:{weights[1]}, 1% loss: "
                  f"{result.class_share[0]:.4f} (weight share {share:.4f})")
        assert abs(result.class_share[0] - share) <= 0.02
