"""Flit content, header fields, link record, slot descriptors and training sets."""

from dataclasses import dataclass, field

from kor_crc import crc8_autosar, crc16_x25, crc32_zlib

LANE_BITS = 40
LOGICAL_LANES = 16
BEATS = 4
FLIT_BYTES = 320
CONTENT_BYTES = 304
SHARE_BYTES = 19
HEADER_BYTES = 44
PAYLOAD_OFFSET = 44
CRC_OFFSET = 300
SLOT_BYTES = 64
SLOTS = 4
RECORD_A = 0
RECORD_B = 34
RECORD_BYTES = 10

KIND_NOP = 0
KIND_DATA = 1

CLASS_CELL0 = 0
CLASS_CELL1 = 1
CLASS_CTRL = 2

MSG_NONE = 0
MSG_MAP_REQ = 1

TS_MARKER = 0xD2D24B7E
TS_TRAIN = 1
TS_READY = 2
TS_COUNTDOWN = 3
TS_EPOCHS = 4


# Content byte positions of each logical lane share
def share_positions(lane: int) -> list[int]:
    positions = []
    for beat in range(3):
        start = 80 * beat + 5 * lane
        positions.extend(range(start, start + 5))
    start = 240 + 4 * lane
    positions.extend(range(start, start + 4))
    return positions


SHARE_POSITIONS = [share_positions(lane) for lane in range(LOGICAL_LANES)]


def content_to_words(content: bytes) -> list[list[int]]:
    """Return words[beat][lane] (40-bit) for 304 content bytes, check bytes included."""
    assert len(content) == CONTENT_BYTES
    words = [[0] * LOGICAL_LANES for _ in range(BEATS)]
    for lane in range(LOGICAL_LANES):
        for beat in range(3):
            start = 80 * beat + 5 * lane
            words[beat][lane] = int.from_bytes(content[start:start + 5], "little")
        start = 240 + 4 * lane
        check = crc8_autosar(bytes(content[p] for p in SHARE_POSITIONS[lane]))
        words[3][lane] = int.from_bytes(content[start:start + 4], "little") | (check << 32)
    return words


def words_to_content(words: list[list[int]]) -> tuple[bytes, list[bool]]:
    """Inverse of content_to_words: content bytes and the lane check verdict per logical lane."""
    content = bytearray(CONTENT_BYTES)
    lane_ok = []
    for lane in range(LOGICAL_LANES):
        for beat in range(3):
            start = 80 * beat + 5 * lane
            content[start:start + 5] = (words[beat][lane] & (2**40 - 1)).to_bytes(5, "little")
        start = 240 + 4 * lane
        content[start:start + 4] = (words[3][lane] & 0xFFFFFFFF).to_bytes(4, "little")
    for lane in range(LOGICAL_LANES):
        check = crc8_autosar(bytes(content[p] for p in SHARE_POSITIONS[lane]))
        lane_ok.append(check == (words[3][lane] >> 32) & 0xFF)
    return bytes(content), lane_ok


@dataclass
class LinkRecord:
    ack: int = 255
    nak: int = 0
    map_ack_valid: int = 0
    map_ack_id: int = 0
    nak_epoch: int = 0
    credits: list[int] = field(default_factory=lambda: [0, 0, 0])

    def word(self) -> int:
        value = self.ack & 0xFF
        value |= (self.nak & 1) << 8
        value |= (self.map_ack_valid & 1) << 9
        value |= (self.map_ack_id & 0xF) << 10
        value |= (self.nak_epoch & 0xFF) << 16
        for cls in range(3):
            value |= (self.credits[cls] & 0xFFF) << (24 + 12 * cls)
        return value

    @classmethod
    def from_word(cls, value: int) -> "LinkRecord":
        return cls(
            ack=value & 0xFF,
            nak=(value >> 8) & 1,
            map_ack_valid=(value >> 9) & 1,
            map_ack_id=(value >> 10) & 0xF,
            nak_epoch=(value >> 16) & 0xFF,
            credits=[(value >> (24 + 12 * c)) & 0xFFF for c in range(3)],
        )

    def encode(self) -> bytes:
        body = self.word().to_bytes(8, "little")
        return body + crc16_x25(body).to_bytes(2, "little")

    @classmethod
    def decode(cls, raw: bytes) -> tuple["LinkRecord", bool]:
        body = bytes(raw[:8])
        good = crc16_x25(body) == int.from_bytes(raw[8:10], "little")
        return cls.from_word(int.from_bytes(body, "little")), good


@dataclass
class SlotDesc:
    valid: int = 0
    cls: int = 0
    end: int = 0
    count: int = 0
    end_pos: int = 0

    def encode(self) -> int:
        if not self.valid:
            return 0
        return (1 | (self.cls & 3) << 1 | (self.end & 1) << 3 | ((self.count - 1) & 0x3F) << 4
                | (self.end_pos & 0x3F) << 10)

    @classmethod
    def decode(cls, value: int) -> "SlotDesc":
        return cls(
            valid=value & 1,
            cls=(value >> 1) & 3,
            end=(value >> 3) & 1,
            count=((value >> 4) & 0x3F) + 1,
            end_pos=(value >> 10) & 0x3F,
        )


@dataclass
class Sideband:
    msg_type: int = MSG_NONE
    req_id: int = 0
    mask: int = 0
    half: int = 0
    switch_flit: int = 0

    def encode(self) -> int:
        return ((self.msg_type & 0xF) | (self.req_id & 0xF) << 4 | (self.mask & 0x3FFFF) << 8
                | (self.half & 1) << 26 | (self.switch_flit & 0xFFFF) << 32)

    @classmethod
    def decode(cls, value: int) -> "Sideband":
        return cls(
            msg_type=value & 0xF,
            req_id=(value >> 4) & 0xF,
            mask=(value >> 8) & 0x3FFFF,
            half=(value >> 26) & 1,
            switch_flit=(value >> 32) & 0xFFFF,
        )


@dataclass
class Flit:
    kind: int = KIND_NOP
    seq: int = 0
    epoch: int = 0
    flit_count: int = 0
    record: LinkRecord = field(default_factory=LinkRecord)
    sideband: Sideband = field(default_factory=Sideband)
    slots: list[tuple[SlotDesc, bytes]] = field(default_factory=list)

    def content(self) -> bytes:
        data = bytearray(CONTENT_BYTES)
        record = self.record.encode()
        data[RECORD_A:RECORD_A + RECORD_BYTES] = record
        data[RECORD_B:RECORD_B + RECORD_BYTES] = record
        data[10] = self.kind & 1
        data[11] = self.seq & 0xFF
        data[12] = self.epoch & 0xFF
        data[14:16] = (self.flit_count & 0xFFFF).to_bytes(2, "little")
        data[16:24] = self.sideband.encode().to_bytes(8, "little")
        for index in range(SLOTS):
            desc, body = self.slots[index] if index < len(self.slots) else (SlotDesc(), b"")
            data[24 + 2 * index:26 + 2 * index] = desc.encode().to_bytes(2, "little")
            if desc.valid:
                start = PAYLOAD_OFFSET + SLOT_BYTES * index
                data[start:start + desc.count] = body[:desc.count]
        data[CRC_OFFSET:CRC_OFFSET + 4] = crc32_zlib(bytes(data[:CRC_OFFSET])).to_bytes(4, "little")
        return bytes(data)

    def words(self) -> list[list[int]]:
        return content_to_words(self.content())


@dataclass
class DecodedFlit:
    """What a receiver can tell about 304 content bytes."""
    content: bytes
    lane_ok: list[bool]
    crc_ok: bool
    flit: Flit
    record_a_ok: bool
    record_b_ok: bool
    record_b: LinkRecord
    reserved_ok: bool

    @property
    def accepted(self) -> bool:
        return self.crc_ok and all(self.lane_ok)

    def usable_record(self) -> LinkRecord | None:
        """Link record that a receiver may take from this flit, accepted or not."""
        if self.accepted:
            return self.flit.record
        if self.record_a_ok and self.lane_ok[0] and self.lane_ok[1]:
            return self.flit.record
        if self.record_b_ok and self.lane_ok[6] and self.lane_ok[7] and self.lane_ok[8]:
            return self.record_b
        return None


def decode_content(content: bytes, lane_ok: list[bool] | None = None) -> DecodedFlit:
    if lane_ok is None:
        lane_ok = [True] * LOGICAL_LANES
    crc_ok = crc32_zlib(content[:CRC_OFFSET]) == int.from_bytes(content[CRC_OFFSET:CRC_OFFSET + 4],
                                                                "little")
    record_a, record_a_ok = LinkRecord.decode(content[RECORD_A:RECORD_A + RECORD_BYTES])
    record_b, record_b_ok = LinkRecord.decode(content[RECORD_B:RECORD_B + RECORD_BYTES])
    slots = []
    reserved_ok = (content[10] & 0xFE) == 0 and content[13] == 0 and content[32] == 0 \
        and content[33] == 0 and (record_a.word() >> 60) == 0 and ((record_a.word() >> 14) & 3) == 0
    for index in range(SLOTS):
        desc = SlotDesc.decode(int.from_bytes(content[24 + 2 * index:26 + 2 * index], "little"))
        start = PAYLOAD_OFFSET + SLOT_BYTES * index
        if desc.valid:
            body = bytes(content[start:start + desc.count])
            if any(content[start + desc.count:start + SLOT_BYTES]):
                reserved_ok = False
        else:
            body = b""
            if int.from_bytes(content[24 + 2 * index:26 + 2 * index], "little") != 0 \
                    or any(content[start:start + SLOT_BYTES]):
                reserved_ok = False
        slots.append((desc, body))
    flit = Flit(
        kind=content[10] & 1,
        seq=content[11],
        epoch=content[12],
        flit_count=int.from_bytes(content[14:16], "little"),
        record=record_a,
        sideband=Sideband.decode(int.from_bytes(content[16:24], "little")),
        slots=slots,
    )
    return DecodedFlit(content, list(lane_ok), crc_ok, flit, record_a_ok, record_b_ok, record_b,
                       reserved_ok)


def decode_words(words: list[list[int]]) -> DecodedFlit:
    content, lane_ok = words_to_content(words)
    return decode_content(content, lane_ok)


@dataclass
class TrainingSet:
    index: int = 0
    lane_id: int = 0
    state: int = TS_TRAIN
    cold: int = 0
    half: int = 0
    mask: int = 0
    countdown: int = 0
    epoch: int = 0
    echo: int = 0

    def words(self) -> list[int]:
        content = bytearray(SHARE_BYTES)
        word0 = TS_MARKER | (self.index & 0xF) << 32
        word1 = ((self.lane_id & 0x1F) | (self.state & 7) << 8 | (self.cold & 1) << 11
                 | (self.half & 1) << 12 | (self.mask & 0x3FFFF) << 14
                 | (self.countdown & 0xFF) << 32)
        word2 = (self.epoch & 3) | (self.echo & 3) << 2
        content[0:5] = word0.to_bytes(5, "little")
        content[5:10] = word1.to_bytes(5, "little")
        content[10:15] = word2.to_bytes(5, "little")
        check = crc8_autosar(bytes(content))
        return [word0, word1, word2, check << 32]

    @classmethod
    def decode(cls, words: list[int]) -> tuple["TrainingSet", bool]:
        content = bytearray()
        content += (words[0] & (2**40 - 1)).to_bytes(5, "little")
        content += (words[1] & (2**40 - 1)).to_bytes(5, "little")
        content += (words[2] & (2**40 - 1)).to_bytes(5, "little")
        content += (words[3] & 0xFFFFFFFF).to_bytes(4, "little")
        good = crc8_autosar(bytes(content)) == (words[3] >> 32) & 0xFF \
            and (words[0] & 0xFFFFFFFF) == TS_MARKER
        word1 = words[1]
        return cls(
            index=(words[0] >> 32) & 0xF,
            lane_id=word1 & 0x1F,
            state=(word1 >> 8) & 7,
            cold=(word1 >> 11) & 1,
            half=(word1 >> 12) & 1,
            mask=(word1 >> 14) & 0x3FFFF,
            countdown=(word1 >> 32) & 0xFF,
            epoch=words[2] & 3,
            echo=(words[2] >> 2) & 3,
        ), good


def next_epoch(epoch: int) -> int:
    return (epoch + 1) % TS_EPOCHS


class PartnerReady:
    """The partner-ready count of one RX, fed with the good sets it reads in order."""

    RUN = 4

    def __init__(self, epoch: int = 0):
        self.epoch = epoch
        self.run = 0
        self.partner_epoch = None

    def restart(self, epoch: int) -> None:
        self.epoch = epoch
        self.run = 0
        self.partner_epoch = None

    def take(self, ts: TrainingSet) -> bool:
        qualifies = ts.state in (TS_READY, TS_COUNTDOWN) and ts.echo == self.epoch
        if not qualifies:
            self.run = 0
            self.partner_epoch = None
        elif self.run and ts.epoch == self.partner_epoch:
            self.run += 1
        else:
            self.run = 1
            self.partner_epoch = ts.epoch
        return self.ready

    @property
    def ready(self) -> bool:
        return self.run >= self.RUN

    def arms(self, ts: TrainingSet) -> bool:
        """Whether a good set may arm our flit start."""
        return ts.state == TS_COUNTDOWN and ts.echo == self.epoch and 1 <= ts.countdown <= 7
