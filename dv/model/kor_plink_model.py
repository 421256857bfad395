"""Package link flit codec: header fields, lane striping, CRC-64/XZ and the RS(40,38) FEC."""

import random
from dataclasses import dataclass, field

LANES = 4
BEATS = 4
LANE_WORD_BYTES = 20
LANE_FLIT_BYTES = BEATS * LANE_WORD_BYTES
FLIT_BYTES = LANES * LANE_FLIT_BYTES
CONTENT_BYTES = 304
HEADER_BYTES = 40
PAYLOAD_OFFSET = 40
PAYLOAD_BYTES = 256
SLOTS = 4
SLOT_BYTES = 64
CRC_OFFSET = 296
CODEWORDS = 8
CODEWORD_SYMBOLS = 40
DATA_SYMBOLS = 38

KIND_NOP = 0
KIND_DATA = 1
CLASS_CELL0 = 0
CLASS_CELL1 = 1
CLASS_CTRL = 2
CLASSES = 3

SEQ_MOD = 1024
REQ_NUMBER_MOD = 256
INDEX_MOD = 4096
CREDIT_MOD = 4096
WINDOW = 128

OUTCOME_CLEAN = "clean"
OUTCOME_CORRECTED = "corrected"
OUTCOME_UNCORRECTABLE = "uncorrectable"


# Header fields
@dataclass
class Request:
    valid: int = 0
    number: int = 0
    seq: int = 0

    def encode(self) -> int:
        if not self.valid:
            return 0
        return 1 | (self.number & 0xFF) << 8 | (self.seq & 0x3FF) << 16

    @classmethod
    def decode(cls, value: int) -> "Request":
        if not value & 1:
            return cls()
        return cls(valid=1, number=(value >> 8) & 0xFF, seq=(value >> 16) & 0x3FF)


@dataclass
class SlotDescriptor:
    valid: int = 0
    cls: int = 0
    has_end: int = 0
    end_pos: int = 0
    count: int = 0
    index: int = 0

    def encode(self) -> int:
        if not self.valid:
            return 0
        return (1 | (self.cls & 3) << 1 | (self.has_end & 1) << 3 | ((self.count - 1) & 0x3F) << 4
                | (self.end_pos & 0x3F) << 10 | (self.index & 0xFFF) << 16)

    @classmethod
    def decode(cls, value: int) -> "SlotDescriptor":
        if not value & 1:
            return cls()
        return cls(valid=1, cls=(value >> 1) & 3, has_end=(value >> 3) & 1,
                   end_pos=(value >> 10) & 0x3F, count=((value >> 4) & 0x3F) + 1,
                   index=(value >> 16) & 0xFFF)


HEADER_FIELDS = {
    # name: (low bit, width)
    "kind": (0, 1),
    "replay": (1, 1),
    "seq": (8, 10),
    "next": (24, 10),
    "ack": (40, 10),
    "req0": (56, 32),
    "req1": (88, 32),
    "cr0": (120, 12),
    "cr1": (132, 12),
    "cr2": (144, 12),
    "d0": (160, 32),
    "d1": (192, 32),
    "d2": (224, 32),
    "d3": (256, 32),
}
RESERVED_MASK = ((1 << 320) - 1) & ~sum(((1 << width) - 1) << low
                                         for low, width in HEADER_FIELDS.values())


@dataclass
class Header:
    kind: int = KIND_NOP
    replay: int = 0
    seq: int = 0
    next: int = 0
    ack: int = SEQ_MOD - 1
    req0: Request = field(default_factory=Request)
    req1: Request = field(default_factory=Request)
    credits: list = field(default_factory=lambda: [0, 0, 0])
    descs: list = field(default_factory=lambda: [SlotDescriptor() for _ in range(SLOTS)])

    def encode(self) -> int:
        values = {
            "kind": self.kind, "replay": self.replay, "seq": self.seq, "next": self.next,
            "ack": self.ack, "req0": self.req0.encode(), "req1": self.req1.encode(),
            "cr0": self.credits[0], "cr1": self.credits[1], "cr2": self.credits[2],
        }
        for slot in range(SLOTS):
            values[f"d{slot}"] = self.descs[slot].encode()
        word = 0
        for name, (low, width) in HEADER_FIELDS.items():
            word |= (values[name] & ((1 << width) - 1)) << low
        return word

    def to_bytes(self) -> bytes:
        return self.encode().to_bytes(HEADER_BYTES, "little")

    @classmethod
    def decode(cls, word: int) -> "Header":
        def get(name):
            low, width = HEADER_FIELDS[name]
            return (word >> low) & ((1 << width) - 1)

        return cls(kind=get("kind"), replay=get("replay"), seq=get("seq"), next=get("next"),
                   ack=get("ack"), req0=Request.decode(get("req0")),
                   req1=Request.decode(get("req1")),
                   credits=[get("cr0"), get("cr1"), get("cr2")],
                   descs=[SlotDescriptor.decode(get(f"d{slot}")) for slot in range(SLOTS)])

    @classmethod
    def from_bytes(cls, raw: bytes) -> "Header":
        return cls.decode(int.from_bytes(raw[:HEADER_BYTES], "little"))


def reserved_bits(word: int) -> int:
    return word & RESERVED_MASK


# CRC-64/XZ
def _crc64_table() -> list:
    poly = 0xC96C5795D7870F42  # 0x42F0E1EBA9EA3693 reflected
    table = []
    for byte in range(256):
        crc = byte
        for _ in range(8):
            crc = (crc >> 1) ^ poly if crc & 1 else crc >> 1
        table.append(crc)
    return table


CRC64_TABLE = _crc64_table()
CRC64_MASK = (1 << 64) - 1


def crc64_xz(data: bytes) -> int:
    crc = CRC64_MASK
    for byte in data:
        crc = CRC64_TABLE[(crc ^ byte) & 0xFF] ^ (crc >> 8)
    return crc ^ CRC64_MASK


def crc64_bitwise(data: bytes) -> int:
    crc = CRC64_MASK
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ 0xC96C5795D7870F42 if crc & 1 else crc >> 1
    return crc ^ CRC64_MASK


# GF(2^8) with 0x11D
GF_EXP = [0] * 512
GF_LOG = [0] * 256
_value = 1
for _power in range(255):
    GF_EXP[_power] = _value
    GF_LOG[_value] = _power
    _value <<= 1
    if _value & 0x100:
        _value ^= 0x11D
for _power in range(255, 512):
    GF_EXP[_power] = GF_EXP[_power - 255]


def gf_mul(a: int, b: int) -> int:
    if a == 0 or b == 0:
        return 0
    return GF_EXP[GF_LOG[a] + GF_LOG[b]]


# Generator (x + 1)(x + alpha) = x^2 + 3x + 2
GEN1 = 3
GEN0 = 2


def rs_parity(data: bytes) -> bytes:
    """Check symbols 38 and 39 of a codeword whose symbols 0 to 37 are data."""
    if len(data) != DATA_SYMBOLS:
        raise ValueError("a codeword carries 38 data symbols")
    high = 0
    low = 0
    for symbol in data:
        feedback = symbol ^ high
        high = low ^ gf_mul(feedback, GEN1)
        low = gf_mul(feedback, GEN0)
    return bytes([high, low])


def rs_syndromes(codeword) -> tuple:
    s0 = 0
    s1 = 0
    for symbol in codeword:
        s0 ^= symbol
        s1 = gf_mul(s1, 2) ^ symbol
    return s0, s1


@dataclass
class CodewordResult:
    outcome: str
    position: int = -1
    value: int = 0
    s0: int = 0
    s1: int = 0


def rs_decide(s0: int, s1: int) -> CodewordResult:
    if s0 == 0 and s1 == 0:
        return CodewordResult(OUTCOME_CLEAN, s0=s0, s1=s1)
    if s0 == 0 or s1 == 0:
        return CodewordResult(OUTCOME_UNCORRECTABLE, s0=s0, s1=s1)
    power = (GF_LOG[s1] - GF_LOG[s0]) % 255
    if power > CODEWORD_SYMBOLS - 1:
        return CodewordResult(OUTCOME_UNCORRECTABLE, s0=s0, s1=s1)
    return CodewordResult(OUTCOME_CORRECTED, CODEWORD_SYMBOLS - 1 - power, s0, s0, s1)


def rs_decode(codeword) -> tuple:
    """The decoder rule on one codeword: (corrected symbols, result)."""
    result = rs_decide(*rs_syndromes(codeword))
    fixed = bytearray(codeword)
    if result.outcome == OUTCOME_CORRECTED:
        fixed[result.position] ^= result.value
    return bytes(fixed), result


# Byte placement
def content_position(byte: int) -> tuple:
    """(lane, lane byte) of content byte b."""
    if byte < 240:
        return (byte % 80) // 20, 20 * (byte // 80) + byte % 20
    if byte < 280:
        return (byte - 240) // 20, 60 + (byte - 240) % 20
    if byte < CONTENT_BYTES:
        return 2 + (byte - 280) // 12, 60 + (byte - 280) % 12
    raise ValueError(f"content byte {byte} out of range")


def symbol_position(codeword: int, symbol: int) -> tuple:
    """(lane, lane byte) of symbol s of codeword j."""
    return symbol % LANES, codeword + 8 * (symbol // LANES)


def lane_byte_symbol(lane: int, lane_byte: int) -> tuple:
    """(codeword, symbol) of a lane byte."""
    return lane_byte % 8, 4 * (lane_byte // 8) + lane


CONTENT_MAP = [content_position(byte) for byte in range(CONTENT_BYTES)]


def content_to_lanes(content: bytes) -> list:
    """Lane bytes of a flit, check symbols included."""
    if len(content) != CONTENT_BYTES:
        raise ValueError("content is 304 bytes")
    lanes = [bytearray(LANE_FLIT_BYTES) for _ in range(LANES)]
    for byte, (lane, lane_byte) in enumerate(CONTENT_MAP):
        lanes[lane][lane_byte] = content[byte]
    for codeword in range(CODEWORDS):
        data = bytes(lanes[lane][lane_byte] for lane, lane_byte in
                     (symbol_position(codeword, symbol) for symbol in range(DATA_SYMBOLS)))
        check = rs_parity(data)
        for offset in range(2):
            lane, lane_byte = symbol_position(codeword, DATA_SYMBOLS + offset)
            lanes[lane][lane_byte] = check[offset]
    return [bytes(lane) for lane in lanes]


def lanes_to_content(lanes: list) -> bytes:
    return bytes(lanes[lane][lane_byte] for lane, lane_byte in CONTENT_MAP)


def check_symbols(lanes: list) -> list:
    """(first, second) check symbol of each codeword."""
    return [tuple(lanes[lane][lane_byte] for lane, lane_byte in
                  (symbol_position(codeword, DATA_SYMBOLS + offset) for offset in range(2)))
            for codeword in range(CODEWORDS)]


def codeword_symbols(lanes: list, codeword: int) -> bytes:
    return bytes(lanes[lane][lane_byte] for lane, lane_byte in
                 (symbol_position(codeword, symbol) for symbol in range(CODEWORD_SYMBOLS)))


def lane_word(lanes: list, lane: int, beat: int) -> int:
    """160-bit word of one lane in one beat, byte n in bits 8n+7:8n."""
    start = beat * LANE_WORD_BYTES
    return int.from_bytes(lanes[lane][start:start + LANE_WORD_BYTES], "little")


def lanes_to_beats(lanes: list) -> list:
    """The four 640-bit PHY words, lane i in bits 160i+159:160i."""
    beats = []
    for beat in range(BEATS):
        word = 0
        for lane in range(LANES):
            word |= lane_word(lanes, lane, beat) << (160 * lane)
        beats.append(word)
    return beats


def beats_to_lanes(beats: list) -> list:
    lanes = [bytearray() for _ in range(LANES)]
    for beat in beats:
        for lane in range(LANES):
            lanes[lane] += ((beat >> (160 * lane)) & ((1 << 160) - 1)).to_bytes(20, "little")
    return [bytes(lane) for lane in lanes]


# Whole flits
def build_content(header: Header, payload: bytes = b"") -> bytes:
    payload = bytes(payload).ljust(PAYLOAD_BYTES, b"\0")
    if len(payload) != PAYLOAD_BYTES:
        raise ValueError("payload is 256 bytes")
    body = header.to_bytes() + payload
    return body + crc64_xz(body).to_bytes(8, "little")


def slot_payload(slots: list) -> bytes:
    """Payload from up to four slot bodies, each padded with zeros to 64 bytes."""
    payload = bytearray(PAYLOAD_BYTES)
    for slot, body in enumerate(slots):
        if body:
            payload[slot * SLOT_BYTES:slot * SLOT_BYTES + len(body)] = body
    return bytes(payload)


def make_flit(header: Header, payload: bytes = b"") -> list:
    """The four PHY beats of a flit."""
    return lanes_to_beats(content_to_lanes(build_content(header, payload)))


@dataclass
class DecodedFlit:
    accepted: bool
    header: Header
    payload: bytes
    outcomes: list
    lane_corrected: list
    uncorrectable: int
    crc_ok: bool
    content: bytes
    header_word: int


def decode_lanes(lanes: list) -> DecodedFlit:
    fixed = [bytearray(lane) for lane in lanes]
    outcomes = []
    lane_corrected = [0] * LANES
    for codeword in range(CODEWORDS):
        _, result = rs_decode(codeword_symbols(lanes, codeword))
        outcomes.append(result.outcome)
        if result.outcome == OUTCOME_CORRECTED:
            lane, lane_byte = symbol_position(codeword, result.position)
            fixed[lane][lane_byte] ^= result.value
            lane_corrected[lane] += 1
    content = lanes_to_content(fixed)
    crc_ok = crc64_xz(content[:CRC_OFFSET]) == int.from_bytes(content[CRC_OFFSET:], "little")
    uncorrectable = outcomes.count(OUTCOME_UNCORRECTABLE)
    word = int.from_bytes(content[:HEADER_BYTES], "little")
    return DecodedFlit(accepted=uncorrectable == 0 and crc_ok, header=Header.decode(word),
                       payload=content[PAYLOAD_OFFSET:CRC_OFFSET], outcomes=outcomes,
                       lane_corrected=lane_corrected, uncorrectable=uncorrectable,
                       crc_ok=crc_ok, content=content, header_word=word)


def decode_flit(beats: list) -> DecodedFlit:
    return decode_lanes(beats_to_lanes(beats))


# Error patterns, each a list of (lane, lane byte, XOR value)
def apply_errors(beats: list, errors: list) -> list:
    lanes = [bytearray(lane) for lane in beats_to_lanes(beats)]
    for lane, lane_byte, value in errors:
        lanes[lane][lane_byte] ^= value
    return lanes_to_beats(lanes)


def single_error(codeword: int, symbol: int, value: int = 0x5A) -> list:
    lane, lane_byte = symbol_position(codeword, symbol)
    return [(lane, lane_byte, value)]


def pair_result(symbols: tuple, values: tuple) -> CodewordResult:
    word = [0] * CODEWORD_SYMBOLS
    for symbol, value in zip(symbols, values):
        word[symbol] ^= value
    return rs_decide(*rs_syndromes(word))


def uncorrectable_pair(codeword: int, rng: random.Random = None) -> list:
    """Two bad bytes in one codeword that the decoder flags."""
    rng = rng or random.Random(codeword)
    while True:
        symbols = tuple(rng.sample(range(CODEWORD_SYMBOLS), 2))
        values = (rng.randrange(1, 256), rng.randrange(1, 256))
        if pair_result(symbols, values).outcome == OUTCOME_UNCORRECTABLE:
            return [(*symbol_position(codeword, s), v) for s, v in zip(symbols, values)]


def miscorrected_pair(codeword: int, rng: random.Random = None) -> tuple:
    """Two bad bytes in one codeword that look like one bad byte elsewhere.

    Returns the errors and the symbol the decoder will change.
    """
    rng = rng or random.Random(codeword)
    while True:
        symbols = tuple(rng.sample(range(CODEWORD_SYMBOLS), 2))
        values = (rng.randrange(1, 256), rng.randrange(1, 256))
        result = pair_result(symbols, values)
        if result.outcome == OUTCOME_CORRECTED and result.position not in symbols:
            errors = [(*symbol_position(codeword, s), v) for s, v in zip(symbols, values)]
            return errors, result.position


def burst_errors(lane: int, bit_offset: int, length: int) -> list:
    """Every bit from bit_offset on for length bits of one lane flipped.

    Bit b of a lane's flit is bit b mod 8 of lane byte b / 8.
    """
    masks = {}
    for bit in range(bit_offset, bit_offset + length):
        if bit >= LANE_FLIT_BYTES * 8:
            raise ValueError("burst runs past the flit")
        masks[bit // 8] = masks.get(bit // 8, 0) | 1 << (bit % 8)
    return [(lane, lane_byte, mask) for lane_byte, mask in sorted(masks.items())]


def header_hex(header: Header) -> str:
    return f"{header.encode():080x}"
