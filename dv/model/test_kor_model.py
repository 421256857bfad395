"""Self-test of the reference model."""

import random
import zlib

import pytest

from kor_cells import Realigner, pack_cells, pack_control, packing_efficiency
from kor_crc import crc8_autosar, crc16_x25, crc32_zlib
from kor_flit import (KIND_DATA, TS_COUNTDOWN, TS_READY, TS_TRAIN, Flit, LinkRecord,
                      PartnerReady, Sideband, SlotDesc, TrainingSet, content_to_words,
                      decode_content, decode_words, next_epoch, words_to_content)
from kor_lanes import (find_flits, gather_flit, half_ok, is_permutation, map_fn, physical_cycles,
                       rx_map)
from kor_link import RetryRx, RetryTx, RxCredit, TxCredit, weight_shares
from kor_repair import (HOLD_FLITS, MapRequester, MapTaker, dead_lane_repair, in_time,
                        late_switch)

CHECK = b"123456789"


def test_crc_catalog():
    assert crc8_autosar(CHECK) == 0xDF
    assert crc16_x25(CHECK) == 0x906E
    assert crc32_zlib(CHECK) == 0xCBF43926
    assert crc32_zlib(CHECK) == zlib.crc32(CHECK)


def test_record_round_trip():
    record = LinkRecord(ack=0x5A, nak=1, map_ack_valid=1, map_ack_id=9, nak_epoch=0x33,
                        credits=[0x123, 0xABC, 0xFFF])
    raw = record.encode()
    assert len(raw) == 10
    assert raw[0] == 0x5A
    assert raw[1] == 0x01 | 0x02 | (9 << 2)
    assert raw[2] == 0x33
    decoded, good = LinkRecord.decode(raw)
    assert good and decoded == record
    broken = bytearray(raw)
    broken[4] ^= 0x10
    assert not LinkRecord.decode(bytes(broken))[1]


def test_descriptor_and_sideband_fields():
    desc = SlotDesc(valid=1, cls=2, end=1, count=64, end_pos=63)
    assert desc.encode() == 1 | 2 << 1 | 1 << 3 | 63 << 4 | 63 << 10
    assert SlotDesc.decode(desc.encode()) == desc
    message = Sideband(msg_type=1, req_id=5, mask=0x20001, half=1, switch_flit=0xBEEF)
    value = message.encode()
    assert value & 0xF == 1 and (value >> 8) & 0x3FFFF == 0x20001 and (value >> 26) & 1
    assert (value >> 32) & 0xFFFF == 0xBEEF
    assert Sideband.decode(value) == message


def test_flit_layout():
    rng = random.Random(1)
    body = bytes(rng.randrange(256) for _ in range(64))
    flit = Flit(kind=KIND_DATA, seq=7, epoch=2, flit_count=0x1234,
                slots=[(SlotDesc(valid=1, cls=0, count=64), body)])
    content = flit.content()
    assert content[44:108] == body
    assert content[10] == 1 and content[11] == 7 and content[14:16] == b"\x34\x12"
    assert int.from_bytes(content[300:304], "little") == zlib.crc32(content[:300])
    words = content_to_words(content)
    assert words[0][0] == int.from_bytes(content[0:5], "little")
    assert words[1][3] == int.from_bytes(content[95:100], "little")
    assert words[3][15] & 0xFFFFFFFF == int.from_bytes(content[300:304], "little")
    back, lane_ok = words_to_content(words)
    assert back == content and all(lane_ok)
    decoded = decode_words(words)
    assert decoded.accepted and decoded.reserved_ok and decoded.flit.seq == 7
    words[2][5] ^= 1 << 17
    decoded = decode_words(words)
    assert not decoded.accepted and not decoded.lane_ok[5] and decoded.lane_ok[4]
    assert decoded.usable_record() is not None


def test_record_copy_b_used_when_lane_0_fails():
    flit = Flit(record=LinkRecord(ack=3, credits=[1, 2, 3]))
    words = flit.words()
    words[0][0] ^= 0xFF
    decoded = decode_words(words)
    assert not decoded.accepted
    assert decoded.usable_record() == LinkRecord(ack=3, credits=[1, 2, 3])
    words[0][7] ^= 0x1
    assert decode_words(words).usable_record() is None


def test_training_set():
    words = TrainingSet(index=5, lane_id=17, state=3, cold=1, mask=0x30000, countdown=4).words()
    assert words[0] & 0xFFFFFFFF == 0xD2D24B7E
    decoded, good = TrainingSet.decode(words)
    assert good and decoded.lane_id == 17 and decoded.mask == 0x30000 and decoded.countdown == 4


def test_training_set_epoch_and_echo():
    sent = TrainingSet(index=9, lane_id=4, state=2, epoch=2, echo=1)
    words = sent.words()
    assert words[2] == 0x6
    decoded, good = TrainingSet.decode(words)
    assert good and decoded == sent
    for epoch in range(4):
        for echo in range(4):
            decoded, good = TrainingSet.decode(TrainingSet(epoch=epoch, echo=echo).words())
            assert good and (decoded.epoch, decoded.echo) == (epoch, echo)

    # The check byte covers word 2
    for bit in range(4):
        damaged = list(words)
        damaged[2] ^= 1 << bit
        assert not TrainingSet.decode(damaged)[1]
    assert [next_epoch(epoch) for epoch in range(4)] == [1, 2, 3, 0]


def test_partner_ready_count():
    def ts(state, epoch, echo, countdown=0):
        return TrainingSet(state=state, epoch=epoch, echo=echo, countdown=countdown)

    count = PartnerReady(epoch=1)
    assert not any(count.take(ts(TS_READY, 2, 1)) for _ in range(3))
    assert count.take(ts(TS_COUNTDOWN, 2, 1, 7))

    # A TRAIN set or another echo starts the count again
    for breaker in (ts(TS_TRAIN, 2, 1), ts(TS_READY, 2, 0)):
        count.restart(1)
        for _ in range(3):
            count.take(ts(TS_READY, 2, 1))
        assert not count.take(breaker)
        assert not any(count.take(ts(TS_READY, 2, 1)) for _ in range(3))
        assert count.take(ts(TS_READY, 2, 1))

    # The set that changes the epoch is the first of a new run
    count.restart(1)
    for _ in range(3):
        count.take(ts(TS_READY, 2, 1))
    assert not any(count.take(ts(TS_READY, 3, 1)) for _ in range(3))
    assert count.take(ts(TS_READY, 3, 1)) and count.partner_epoch == 3

    # Only a COUNTDOWN set that echoes our epoch arms the flit start, with a value of 1 to 7
    assert count.arms(ts(TS_COUNTDOWN, 3, 1, 5))
    assert not count.arms(ts(TS_COUNTDOWN, 3, 0, 5))
    assert not count.arms(ts(TS_COUNTDOWN, 3, 1, 0))
    assert not count.arms(ts(TS_READY, 3, 1))


def test_map_function():
    assert map_fn(0, False) == list(range(16))
    assert map_fn(1 << 3, False) == [0, 1, 2] + list(range(4, 17))
    assert map_fn((1 << 3) | (1 << 9), False) == [0, 1, 2, 4, 5, 6, 7, 8] + list(range(10, 18))
    assert rx_map(0, False, True) == [17 - p for p in range(16)]
    assert rx_map(0, False, True, 16) == [15 - p for p in range(16)]
    third = (1 << 3) | (1 << 9) | (1 << 12)
    assert map_fn(third, True) == [0, 1, 2, 4, 5, 6, 7, 8] * 2
    assert map_fn((1 << 0) | (1 << 1), True) == list(range(9, 17)) * 2
    assert half_ok((1 << 0) | (1 << 1), 18)
    assert not half_ok(0b11 | (0b11 << 9), 18)
    rng = random.Random(2)
    for _ in range(200):
        failed = 0
        for lane in rng.sample(range(18), 2):
            failed |= 1 << lane
        assert is_permutation(map_fn(failed, False), False)
        assert is_permutation(rx_map(failed, True, rng.random() < 0.5), True)


@pytest.mark.parametrize("half", [False, True])
def test_capture_framing(half):
    rng = random.Random(3)
    mapping = map_fn(1 << 5, half)
    capture = [[0] * 18 for _ in range(3)]
    sent = []
    for number in range(6):
        slots = [(SlotDesc(valid=1, cls=1, count=10), bytes(rng.randrange(256) for _ in range(10)))]
        flit = Flit(kind=KIND_DATA, seq=number, flit_count=number, slots=slots)
        sent.append(flit.content())
        capture += physical_cycles(flit.words(), mapping, half, 18)
    for cycle in capture[3:]:
        assert cycle[5] == cycle[mapping[0]]
    flits = find_flits(capture, mapping, half)
    assert [decoded.content for _, decoded in flits] == sent
    assert gather_flit(capture[3:7 if not half else 11], mapping, half)[0][0] == \
        content_to_words(sent[0])[0][0]


def test_packing_rules():
    cells = [bytes([n]) * 65 for n in range(10)]
    slots = pack_cells(cells, 0)
    assert all(len(slot.data) == 64 for slot in slots[:-1])
    assert packing_efficiency([bytes(65)] * 1000) > 0.99
    short = [bytes([n]) * 20 for n in range(4)]
    slots = pack_cells(short, 1)
    assert [len(slot.data) for slot in slots] == [20, 20, 20, 20]
    assert all(slot.end and slot.end_pos == 19 for slot in slots)
    realigner = Realigner(0)
    rng = random.Random(4)
    cells = [bytes(rng.randrange(256) for _ in range(rng.randint(1, 300))) for _ in range(50)]
    for slot in pack_cells(cells, 0):
        assert len(slot.data) <= 64
        realigner.push(slot.desc(), slot.data)
    assert realigner.cells == cells and not realigner.errors
    control = pack_control([b"x" * 8, b"y" * 130])
    assert [len(slot.data) for slot in control] == [8, 64, 64, 2]
    assert [slot.end for slot in control] == [1, 0, 0, 1]


def test_credits():
    rx = RxCredit(128, occupancy=5)
    tx = TxCredit()
    assert tx.available() == 0
    tx.take_count(rx.count)
    assert tx.available() == 123
    for _ in range(123):
        tx.send()
        rx.receive()
    with pytest.raises(AssertionError):
        tx.send()
    rx.free()
    tx.take_count(rx.count)
    assert tx.available() == 1
    tx.last_count, tx.sent = 4095, 4090
    tx.take_count(3)
    assert tx.available() == 9


def test_go_back_n():
    tx = RetryTx()
    rx = RetryRx()
    sent = []
    for number in range(5):
        sent.append(tx.next_flit([number]))
    assert [seq for _, seq, _ in sent] == [0, 1, 2, 3, 4]

    def decoded(kind, seq, epoch, good=True):
        content = Flit(kind=kind, seq=seq, epoch=epoch).content()
        result = decode_content(content)
        if not good:
            result.crc_ok = False
        return result

    assert rx.receive(decoded(KIND_DATA, 0, 0)) == "delivered"
    assert rx.receive(decoded(KIND_DATA, 1, 0, good=False)) == "rejected"
    assert rx.nak and rx.nak_epoch == 1 and rx.ack == 0
    assert rx.receive(decoded(KIND_DATA, 2, 0)) == "gap"
    assert rx.nak_epoch == 1
    tx.take_record(rx.record([0, 0, 0]))
    assert tx.oldest == 1 and tx.replays == 1 and tx.honoured_epoch == 1
    tx.take_record(rx.record([0, 0, 0]))
    assert tx.replays == 1
    kind, seq, _ = tx.next_flit(None)
    assert seq == 1
    assert rx.receive(decoded(KIND_DATA, 1, 1, good=False)) == "rejected"
    assert rx.receive(decoded(KIND_DATA, 2, 1)) == "asked again"
    assert rx.nak_epoch == 2
    tx.take_record(rx.record([0, 0, 0]))
    assert [tx.next_flit(None)[1] for _ in range(4)] == [1, 2, 3, 4]
    for seq in range(1, 5):
        assert rx.receive(decoded(KIND_DATA, seq, 2)) == "delivered"
    assert rx.receive(decoded(KIND_DATA, 3, 2)) == "duplicate"
    tx.take_record(rx.record([0, 0, 0]))
    assert tx.outstanding() == 0
    rx.waiting = True
    rx.tick(256, 256)
    assert rx.nak_epoch == 3


def test_replay_window():
    tx = RetryTx()
    for number in range(32):
        assert tx.next_flit([number]) is not None
    assert tx.full() and tx.next_flit([32]) is None
    tx.take_record(LinkRecord(ack=0))
    assert tx.next_flit([32])[1] == 32
    tx.take_record(LinkRecord(ack=200))
    assert tx.protocol_errors == 1


def test_weight_shares():
    assert weight_shares(4, 4) == (0.5, 0.5)
    assert weight_shares(1, 3) == (0.25, 0.75)
    assert weight_shares(0, 1) == (0.5, 0.5)


def test_specification_worked_example():
    payload = bytes(range(128))
    slots = [(SlotDesc(valid=1, cls=0, count=64), payload[:64]),
             (SlotDesc(valid=1, cls=0, end=1, count=64, end_pos=35), payload[64:])]
    record = LinkRecord(ack=0x11, credits=[0x0A0, 0x095, 0x020])
    assert record.word() == 0x0020_0950_A000_0011
    assert record.encode() == bytes.fromhex("11 00 00 a0 50 09 20 00 4b d9")
    assert slots[0][0].encode() == 0x03F1 and slots[1][0].encode() == 0x8FF9
    flit = Flit(kind=KIND_DATA, seq=5, flit_count=0x0123, record=record, slots=slots)
    content = flit.content()
    assert content[:44] == bytes.fromhex(
        "11 00 00 a0 50 09 20 00 4b d9 01 05 00 00 23 01 00 00 00 00 00 00"
        "00 00 f1 03 f9 8f 00 00 00 00 00 00 11 00 00 a0 50 09 20 00 4b d9")
    assert zlib.crc32(content[:300]) == 0xECD07FB5
    words = flit.words()
    expected = {
        0: [0x50A0000011, 0x2827262524, 0x7877767574, 0xB700000000],
        1: [0xD94B002009, 0x2D2C2B2A29, 0x7D7C7B7A79, 0xB400000000],
        2: [0x2300000501, 0x3231302F2E, 0x0000007F7E, 0x1E00000000],
        8: [0x00D94B0020, 0x504F4E4D4C, 0x0000000000, 0x0000000000],
        15: [0x232221201F, 0x737271706F, 0x0000000000, 0x10ECD07FB5],
    }
    for lane, lane_words in expected.items():
        assert [words[beat][lane] for beat in range(4)] == lane_words, f"lane {lane}"
    assert crc8_autosar(bytes(19)) == 0x2D


def test_specification_training_example():
    words = TrainingSet(index=5, lane_id=3, state=1, cold=1, epoch=0, echo=0).words()
    assert words == [0x05D2D24B7E, 0x0000000903, 0, 0xCC00000000]


def test_specification_map_table():
    assert map_fn(1 << 5, False) == [0, 1, 2, 3, 4] + list(range(6, 17))
    assert map_fn((1 << 5) | (1 << 11), False) == \
        [0, 1, 2, 3, 4, 6, 7, 8, 9, 10] + list(range(12, 18))
    assert map_fn((1 << 3) | (1 << 5) | (1 << 11), True) == [9, 10, 12, 13, 14, 15, 16, 17] * 2
    assert map_fn((1 << 3) | (1 << 11) | (1 << 12), True) == [0, 1, 2, 4, 5, 6, 7, 8] * 2
    assert rx_map((1 << 2) | (1 << 9), False, True) == \
        [17, 16] + list(range(14, 8, -1)) + list(range(7, -1, -1))


def test_specification_credit_example():
    rx = RxCredit(128)
    tx = TxCredit()
    tx.take_count(rx.count)
    for _ in range(100):
        tx.send()
        rx.receive()
    for _ in range(60):
        rx.free()
    assert rx.count == 188
    tx.take_count(rx.count)
    assert tx.available() == 88


def test_map_request_taken_once():
    taker = MapTaker()
    requester = MapRequester(retrain_limit=32, first_id=15)
    request = requester.decide(1 << 5, False, completed=1000, lead=64)
    assert request.switch == 1064 and request.req_id == 15 and requester.next_id == 0
    message = requester.sideband()
    assert Sideband.decode(message.encode()) == message
    assert taker.take(message, next_flit=1040) == "switch"
    assert taker.take(message, next_flit=1041) is None
    taker.train()
    assert taker.take(message, next_flit=1070) == "late"
    late_width = Sideband(msg_type=1, req_id=3, mask=0x1208, half=1, switch_flit=1064)
    assert taker.take(late_width, next_flit=1070) == "retrain"
    assert in_time(5, 65530) and not in_time(65530, 5)
    requester.take_record(1, 14)
    assert requester.sideband() is not None
    requester.take_record(1, 15)
    assert requester.sideband() is None


def test_switch_flit_distance():
    assert [in_time(1064, next_flit) for next_flit in range(1061, 1066)] == \
        [True, True, False, False, False]
    assert in_time(1, 65535) and not in_time(0, 65535) and not in_time(65535, 65535)
    assert not in_time(1064 + 32768, 1064) and in_time(1064 + 32767, 1064)
    taker = MapTaker()
    message = Sideband(msg_type=1, req_id=2, mask=1 << 12, half=0, switch_flit=123)
    assert taker.take(message, next_flit=123) == "late"
    assert late_switch(123, taker.half) == 125
    half_taker = MapTaker(half=True)
    message = Sideband(msg_type=1, req_id=2, mask=0x5420, half=1, switch_flit=124)
    assert half_taker.take(message, next_flit=123) == "late"
    assert late_switch(123, half_taker.half) == 124
    width = Sideband(msg_type=1, req_id=3, mask=0x1208, half=1, switch_flit=124)
    assert taker.take(width, next_flit=123) == "retrain"
    assert MapTaker().take(width, next_flit=122) == "switch"


def test_rejected_count_hold():
    requester = MapRequester(retrain_limit=0)
    request = requester.decide(1 << 5, False, completed=100, lead=0)
    assert request.switch == 101
    assert all(not requester.verdict(False, flit) for flit in range(100, 101 + HOLD_FLITS + 1))
    assert requester.sideband() is not None
    assert requester.verdict(False, 101 + HOLD_FLITS + 1)
    requester.decide(1 << 6, False, completed=300, lead=8)
    assert not requester.verdict(False, 308)
    requester.take_record(1, requester.request.req_id)
    assert requester.verdict(False, 309)
    requester.train()
    assert requester.sideband() is None and not requester.held(400)


def test_map_request_answered_in_time():
    result = dead_lane_repair(lead=64, retrain_limit=32, delay_ab=5, delay_ba=5,
                              lost_until_switch=False, lost_for_good=False)
    assert result["retrain"] is None
    assert result["a_applies"] == result["switch"] == result["first_good"]
    assert result["acked"] is not None and result["acked"] < result["switch"]
    assert result["sent_after_switch"] == 0


# The acknowledgement in flit F's record ends B's hold while A still sends F and F + 1 on
# the old map, so a RETRAIN_LIMIT of 1 or 2 retrains here
@pytest.mark.parametrize("retrain_limit", [3, 32])
def test_map_request_lost_until_switch(retrain_limit):
    result = dead_lane_repair(lead=64, retrain_limit=retrain_limit, delay_ab=5, delay_ba=5,
                              lost_until_switch=True, lost_for_good=False)
    assert result["wiped"] > 0 and result["sent_after_switch"] > 0
    assert result["retrain"] is None
    assert result["a_applies"] > result["switch"]
    assert result["first_good"] == result["a_applies"] == late_switch(result["acked"], False)
    assert result["first_good"] - result["switch"] < 16


def test_map_request_lost_for_good():
    result = dead_lane_repair(lead=64, retrain_limit=32, delay_ab=5, delay_ba=5,
                              lost_until_switch=False, lost_for_good=True)
    assert result["a_applies"] is None and result["first_good"] is None
    assert result["retrain"] == result["switch"] + HOLD_FLITS + 32
