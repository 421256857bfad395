#!/usr/bin/env python3
"""Flits with chosen errors and their expected decoder results for kor_plink_fec_tb."""

import argparse
import pathlib
import random
import sys

import reedsolo

LANES = 4
LANE_BYTES = 20
BEATS = 4
LANE_FLIT_BYTES = LANE_BYTES * BEATS
LANE_FLIT_BITS = LANE_FLIT_BYTES * 8
CODEWORDS = 8
SYMBOLS = 40
DATA_SYMBOLS = 38
CONTENT_BYTES = 304
FIELD_POLY = 0x11D
LONGEST_BURST = 57

# Flit kinds, in the order of the testbench's summary
CATEGORIES = ["clean", "single", "value", "double", "mixed", "burst57", "burst", "tail",
              "dropped"]

# What happens to the link at beat event_beat of a flit. A cut ends the flit there, a pause
# sends its remaining beats after the gap, and a flush comes with that beat.
EVENT_NONE, EVENT_CUT, EVENT_FLUSH, EVENT_RESET, EVENT_PAUSE = range(5)


# GF(2^8) with our own tables, kept apart from the design's generated ones
EXP = [0] * 510
LOG = [0] * 256
_value = 1
for _power in range(255):
    EXP[_power] = EXP[_power + 255] = _value
    LOG[_value] = _power
    _value <<= 1
    if _value & 0x100:
        _value ^= FIELD_POLY


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return EXP[LOG[a] + LOG[b]]


# Flit layout
def content_position(b):
    """Lane and lane byte of content byte b."""
    if b < 240:
        return (b % 80) // LANE_BYTES, (b // 80) * LANE_BYTES + b % LANE_BYTES
    if b < 280:
        return (b - 240) // LANE_BYTES, 60 + (b - 240) % LANE_BYTES
    return 2 + (b - 280) // 12, 60 + (b - 280) % 12


def symbol_position(codeword, symbol):
    return symbol % LANES, 8 * (symbol // LANES) + codeword


def position_symbol(lane, lane_byte):
    return lane_byte % CODEWORDS, 4 * (lane_byte // CODEWORDS) + lane


CODEC = reedsolo.RSCodec(2)


def encode(content):
    lanes = [bytearray(LANE_FLIT_BYTES) for _ in range(LANES)]
    for b, value in enumerate(content):
        lane, lane_byte = content_position(b)
        lanes[lane][lane_byte] = value
    for j in range(CODEWORDS):
        message = bytes(lanes[s % LANES][8 * (s // LANES) + j] for s in range(DATA_SYMBOLS))
        codeword = CODEC.encode(message)
        for s in (DATA_SYMBOLS, DATA_SYMBOLS + 1):
            lane, lane_byte = symbol_position(j, s)
            lanes[lane][lane_byte] = codeword[s]
    return lanes


def read_codeword(lanes, j):
    return [lanes[s % LANES][8 * (s // LANES) + j] for s in range(SYMBOLS)]


def content_of(lanes):
    return bytes(lanes[lane][lane_byte]
                 for lane, lane_byte in map(content_position, range(CONTENT_BYTES)))


def decode_rule(symbols):
    """The decoder's rule on one codeword: ('good'|'fixed'|'lost', corrected symbols, symbol)."""
    s0 = 0
    s1 = 0
    for s, value in enumerate(symbols):
        s0 ^= value
        s1 ^= gf_mul(value, EXP[SYMBOLS - 1 - s])
    if s0 == 0 and s1 == 0:
        return "good", list(symbols), None
    if s0 == 0 or s1 == 0:
        return "lost", list(symbols), None
    position = (LOG[s1] - LOG[s0]) % 255
    if position > SYMBOLS - 1:
        return "lost", list(symbols), None
    fixed = list(symbols)
    fixed[SYMBOLS - 1 - position] ^= s0
    return "fixed", fixed, SYMBOLS - 1 - position


def decode_reedsolo(symbols):
    try:
        _, corrected, positions = CODEC.decode(bytearray(symbols))
    except reedsolo.ReedSolomonError:
        return "lost", list(symbols)
    return ("fixed" if positions else "good"), list(corrected)


class Flit:
    def __init__(self, content, category):
        self.content = bytes(content)
        self.lanes = encode(self.content)
        self.sent = [bytearray(lane) for lane in self.lanes]
        self.category = category
        self.event = EVENT_NONE
        self.event_beat = 0

    def flip_byte(self, lane, lane_byte, value):
        self.lanes[lane][lane_byte] ^= value

    def flip_bit(self, lane, bit):
        self.lanes[lane][bit // 8] ^= 1 << (bit % 8)


class Stream:
    def __init__(self, rng):
        self.rng = rng
        self.flits = []
        self.outcomes = {}
        self.disagreements = []

    def random_content(self):
        return self.rng.randbytes(CONTENT_BYTES)

    def add(self, category):
        flit = Flit(self.random_content(), category)
        self.flits.append(flit)
        return flit

    def nonzero(self):
        return self.rng.randrange(1, 256)

    def burst(self, lane, offset, length, category):
        """Flip a burst of length bits from lane bit offset, both ends set, carrying into the
        next flit when it runs past the end of this one."""
        pattern = [1] + [self.rng.randrange(2) for _ in range(length - 2)] + [1]
        pattern = pattern[:length]
        flit = self.add(category)
        tail = None
        for k, flip in enumerate(pattern):
            bit = offset + k
            if bit >= LANE_FLIT_BITS:
                if tail is None:
                    tail = self.add("tail")
                target, bit = tail, bit - LANE_FLIT_BITS
            else:
                target = flit
            if flip:
                target.flip_bit(lane, bit)

    def expected(self, flit):
        """Expected results of a flit, checked against reedsolo codeword by codeword."""
        lanes = [bytearray(lane) for lane in flit.lanes]
        corrected = [0] * LANES
        lost = 0
        for j in range(CODEWORDS):
            received = read_codeword(flit.lanes, j)
            outcome, fixed, symbol = decode_rule(received)
            if received != read_codeword(flit.sent, j) or outcome != "good":
                theirs, their_symbols = decode_reedsolo(received)
                agree = theirs == outcome and (outcome == "lost" or their_symbols == fixed)
                key = (flit.category, outcome, "agree" if agree else "disagree")
                self.outcomes[key] = self.outcomes.get(key, 0) + 1
                if not agree:
                    self.disagreements.append((flit.category, j, received, outcome, theirs))
            if outcome == "fixed":
                corrected[symbol % LANES] += 1
                for s in range(SYMBOLS):
                    lane, lane_byte = symbol_position(j, s)
                    lanes[lane][lane_byte] = fixed[s]
            elif outcome == "lost":
                lost += 1
        return content_of(lanes), lost == 0, corrected, lost


def worked_example():
    """The specification's worked example flit, and its check symbols on lanes 2 and 3."""
    header = bytes.fromhex(
        "0105000600ff0300000000000000000002208000f9ff000000000000000000000000000000000000")
    content = bytearray(CONTENT_BYTES)
    content[:40] = header
    content[40:104] = bytes(range(64))
    content[296:304] = (0x55C591F0BC4F2CE7).to_bytes(8, "little")
    beat3 = {2: "c34fe26e57f8682c000000000000000000000000",
             3: "baa5a0b2c11bb21d55c591f0bc4f2ce700000000"}
    return bytes(content), {lane: bytes.fromhex(word)[::-1] for lane, word in beat3.items()}


def value_positions():
    """Lane byte positions that get every error value: each codeword on every lane, every beat
    on each, and check symbols of both lanes."""
    positions = []
    for i in range(24):
        j = i % CODEWORDS
        lane = (i + i // CODEWORDS) % LANES
        beat = (i // 2) % BEATS
        lane_byte = next(q for q in range(beat * LANE_BYTES, LANE_FLIT_BYTES)
                         if q % CODEWORDS == j)
        positions.append((lane, lane_byte))
    positions += [(2, 72 + 1), (3, 72 + 1), (2, 72 + 6), (3, 72 + 6)]
    codewords = {position_symbol(*p)[0] for p in positions}
    lanes = {p[0] for p in positions}
    beats = {p[1] // LANE_BYTES for p in positions}
    pairs = {(p[0], position_symbol(*p)[0]) for p in positions}
    assert codewords == set(range(CODEWORDS)) and lanes == set(range(LANES))
    assert beats == set(range(BEATS)) and len(pairs) >= 24
    return positions


def build(rng, doubles):
    stream = Stream(rng)

    # Clean flits back to back, the worked example first
    content, check_lanes = worked_example()
    example = Flit(content, "clean")
    for lane, word in check_lanes.items():
        if bytes(example.lanes[lane][60:80]) != word:
            sys.exit("encoder disagrees with the worked example on lane %d" % lane)
    stream.flits.append(example)
    for _ in range(63):
        stream.add("clean")

    # One bad byte at each of the 320 positions
    positions = [(lane, q) for lane in range(LANES) for q in range(LANE_FLIT_BYTES)]
    rng.shuffle(positions)
    for lane, lane_byte in positions:
        stream.add("single").flip_byte(lane, lane_byte, stream.nonzero())

    # Every error value at a sample of positions
    for lane, lane_byte in value_positions():
        for value in range(1, 256):
            stream.add("value").flip_byte(lane, lane_byte, value)

    # Two bad bytes in one codeword: random, equal values (S0 zero) and values that cancel in
    # S1 (S1 zero)
    for k in range(doubles):
        flit = stream.add("double")
        j = rng.randrange(CODEWORDS)
        a, b = rng.sample(range(SYMBOLS), 2)
        first = stream.nonzero()
        if k % 10 == 1:
            second = first
        elif k % 10 == 2:
            second = gf_mul(first, EXP[(b - a) % 255])
        else:
            second = stream.nonzero()
        flit.flip_byte(*symbol_position(j, a), first)
        flit.flip_byte(*symbol_position(j, b), second)

    # Zero, one or two bad bytes in every codeword of a flit
    for _ in range(200):
        flit = stream.add("mixed")
        for j in range(CODEWORDS):
            for s in rng.sample(range(SYMBOLS), rng.choice((0, 1, 1, 2))):
                flit.flip_byte(*symbol_position(j, s), stream.nonzero())

    # Bursts on one lane: the longest at every offset, shorter ones at sampled offsets within
    # a beat, across a beat boundary, across the end of the flit and anywhere
    for lane in range(LANES):
        for offset in range(LANE_FLIT_BITS):
            stream.burst(lane, offset, LONGEST_BURST, "burst57")
    for length in range(1, LONGEST_BURST):
        for lane in range(LANES):
            beat_edge = LANE_BYTES * 8 * rng.randrange(1, BEATS)
            offsets = [rng.randrange(LANE_FLIT_BITS - length + 1) for _ in range(3)]
            overlaps = [rng.randrange(1, length) if length > 1 else 1 for _ in range(2)]
            offsets.append(beat_edge - overlaps[0])
            offsets.append(LANE_FLIT_BITS - overlaps[1])
            offsets.append(rng.randrange(LANE_BYTES * 8 - length + 1))
            for offset in offsets:
                stream.burst(lane, offset, length, "burst")

    # Flits that never complete: the link leaves flit mode, a flush or a reset in place of a
    # beat. Each is followed by a flit with one bad byte.
    events = [(EVENT_CUT, beat) for beat in (1, 2, 3)] * 3
    events += [(EVENT_PAUSE, beat) for beat in (1, 2, 3)] * 2
    events += [(EVENT_FLUSH, beat) for beat in (2, 3)] * 3
    events += [(EVENT_RESET, 3)] * 4
    for event, beat in events:
        flit = stream.add("dropped")
        flit.event, flit.event_beat = event, beat
        flit.flip_byte(rng.randrange(LANES), rng.randrange(LANE_FLIT_BYTES), stream.nonzero())
        stream.add("single").flip_byte(rng.randrange(LANES), rng.randrange(LANE_FLIT_BYTES),
                                       stream.nonzero())

    for _ in range(64):
        stream.add("clean")
    return stream


def write_vectors(stream, out):
    beat_lines = []
    content_lines = []
    record_lines = []
    for flit in stream.flits:
        content, fec_ok, corrected, lost = stream.expected(flit)
        if flit.category in ("clean", "single", "value", "burst57", "burst", "tail", "dropped"):
            if content != flit.content or not fec_ok:
                sys.exit("a %s flit is not restored by the decoding rule" % flit.category)
        for beat in range(BEATS):
            word = 0
            for lane in range(LANES):
                lane_word = int.from_bytes(
                    flit.lanes[lane][beat * LANE_BYTES:(beat + 1) * LANE_BYTES], "little")
                word |= lane_word << (160 * lane)
            beat_lines.append("%0160x" % word)
        content_lines.append(content[::-1].hex())
        record = lost | (int(fec_ok) << 20) | (int(flit.event == EVENT_NONE) << 21)
        for lane in range(LANES):
            record |= corrected[lane] << (4 + 4 * lane)
        record |= flit.event << 22 | flit.event_beat << 25
        record |= CATEGORIES.index(flit.category) << 27
        record_lines.append("%08x" % record)
    (out / "fec_beats.hex").write_text("\n".join(beat_lines) + "\n")
    (out / "fec_content.hex").write_text("\n".join(content_lines) + "\n")
    (out / "fec_records.hex").write_text("\n".join(record_lines) + "\n")
    (out / "fec_count.hex").write_text("%08x\n" % len(stream.flits))


def report(stream):
    print("kor_plink_fec_vectors: %d flits, rule against reedsolo per codeword:"
          % len(stream.flits))
    for (category, outcome, verdict), count in sorted(stream.outcomes.items()):
        print("  %-8s %-6s %-8s %6d" % (category, outcome, verdict, count))
    for category, j, received, ours, theirs in stream.disagreements[:20]:
        print("  disagreement: %s codeword %d rule %s reedsolo %s symbols %s"
              % (category, j, ours, theirs, bytes(received).hex()))
    print("kor_plink_fec_vectors: %d codewords where the rule and reedsolo disagree"
          % len(stream.disagreements))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--doubles", type=int, default=1000)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    stream = build(random.Random(args.seed), args.doubles)
    write_vectors(stream, args.out)
    report(stream)
    # Single errors must agree with reedsolo, whatever the double errors do
    if any(category != "double" and category != "mixed"
           for category, *_ in stream.disagreements):
        sys.exit("kor_plink_fec_vectors: reedsolo disagrees on a correctable codeword")


if __name__ == "__main__":
    main()
