"""Flits read from and written back into a channel delay line while they are in flight."""

from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from kor_crc import crc16_x25, crc32_zlib
from kor_flit import (BEATS, CRC_OFFSET, MSG_MAP_REQ, RECORD_A, RECORD_B, RECORD_BYTES,
                      SlotDesc, content_to_words, decode_content, decode_words)
from kor_lanes import find_flits, gather_flit, physical_cycles

LINE_DEPTH = 128
PATCH_CYCLES = 8
WORD_MASK = (1 << 40) - 1
SIDEBAND = slice(16, 24)


class Wire:
    """One direction of the channel, seen at the input of its delay line.

    The channel stores the word of harness cycle ``c`` in entry ``c mod 128`` and hands
    it to the receiver ``delay - 1`` edges later, so a test that reads a flit as soon as
    its last word is stored has about ``delay - 6`` cycles to rewrite it.
    """

    def __init__(self, bench, direction: str):
        self.bench = bench
        self.dut = bench.dut
        self.direction = direction
        self.channel = getattr(self.dut, f"u_channel_{direction}")
        self.num_lanes = bench.num_lanes
        self.delay = int(getattr(self.dut, f"{direction}_delay").value)
        self.patch_go = getattr(self.dut, f"{direction}_patch_go")
        self.patch_start = getattr(self.dut, f"{direction}_patch_start")
        self.patch_count = getattr(self.dut, f"{direction}_patch_count")
        self.patch_data = getattr(self.dut, f"{direction}_patch_data")

    def now(self) -> int:
        """Harness cycle whose word enters the line at the next edge."""
        return int(self.channel.cycle.value)

    def read(self, first: int, count: int) -> list[list[int]]:
        """Words of harness cycles first .. first+count-1, one list of lanes per cycle."""
        now = self.now()
        assert first + count <= now, f"cycles up to {first + count - 1} not yet stored at {now}"
        assert first > now - LINE_DEPTH + 4, f"cycle {first} already overwritten at {now}"
        result = []
        for cycle in range(first, first + count):
            value = int(self.channel.line[cycle % LINE_DEPTH].value)
            result.append([(value >> (40 * lane)) & WORD_MASK for lane in range(self.num_lanes)])
        return result

    async def patch(self, first: int, cycles: list[list[int]]) -> None:
        """Replace the words of harness cycles first .. in the line. Called in a read-only
        phase or after it; the words are written at the next rising edge."""
        assert len(cycles) <= PATCH_CYCLES
        await FallingEdge(self.dut.clk)
        edge = self.now()
        latest = first + self.delay - 2
        assert edge <= latest, f"patch of cycle {first} at {edge} comes after its read-out"
        value = 0
        for index, words in enumerate(cycles):
            for lane, word in enumerate(words):
                value |= (word & WORD_MASK) << (40 * (index * self.num_lanes + lane))
        self.patch_data.value = value
        self.patch_start.value = first
        self.patch_count.value = len(cycles)
        self.patch_go.value = 1 - int(self.patch_go.value)
        await RisingEdge(self.dut.clk)

    async def frame(self, mapping: list[int], half: bool = False) -> int:
        """Phase (harness cycle mod the flit period) at which flits start on this wire."""
        period = 2 * BEATS if half else BEATS
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        first = self.now() - 8 * period
        flits = find_flits(self.read(first, 8 * period), mapping, half)
        assert flits and sum(1 for _, decoded in flits if decoded.accepted) >= 4, \
            f"no flits framed on {self.direction}"
        return (first + flits[0][0]) % period

    async def next_flit(self, phase: int, mapping: list[int], half: bool = False):
        """Wait until the next whole flit is stored and return its first cycle and decode."""
        period = 2 * BEATS if half else BEATS
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            now = self.now()
            if (now - period - phase) % period == 0:
                first = now - period
                cycles = self.read(first, period)
                return first, cycles, decode_words(gather_flit(cycles, mapping, half))


def rebuild(content: bytes, record_word: int | None = None) -> bytes:
    """Content bytes with a new link record word in both copies, valid CRC-16 and CRC-32."""
    data = bytearray(content)
    if record_word is not None:
        body = record_word.to_bytes(8, "little")
        record = body + crc16_x25(body).to_bytes(2, "little")
        data[RECORD_A:RECORD_A + RECORD_BYTES] = record
        data[RECORD_B:RECORD_B + RECORD_BYTES] = record
    data[CRC_OFFSET:CRC_OFFSET + 4] = crc32_zlib(bytes(data[:CRC_OFFSET])).to_bytes(4, "little")
    return bytes(data)


def flit_cycles(content: bytes, mapping: list[int], half: bool, num_lanes: int):
    """Physical cycles of a flit with these content bytes, check bytes recomputed."""
    assert decode_content(content).crc_ok
    return physical_cycles(content_to_words(content), mapping, half, num_lanes)


def content_of(cycles: list[list[int]], mapping: list[int]) -> bytes:
    """Content bytes of one full-width flit, without the lane checks."""
    data = bytearray()
    for beat in range(3):
        for lane in range(16):
            data += (cycles[beat][mapping[lane]] & WORD_MASK).to_bytes(5, "little")
    for lane in range(16):
        data += (cycles[3][mapping[lane]] & 0xFFFFFFFF).to_bytes(4, "little")
    return bytes(data)


async def slot_census(bench, direction: str, flits: int, mapping: list[int]) -> dict:
    """Count the valid slots of each class in DATA flits on the wire, capture after capture,
    until at least the given number of flits has been seen. A flit whose CRC-32 fails is
    counted as bad and left out."""
    counts = {"flits": 0, "slots": [0, 0, 0], "full": [0, 0, 0], "bad": 0}
    phase = None
    while counts["flits"] < flits:
        capture = await bench.capture(direction, 1024)
        first_cycle = int(getattr(bench.dut, f"{direction}_capture_start").value) + 1
        if phase is None:
            found = find_flits(capture, mapping, False)
            assert found, f"no flits framed on {direction}"
            phase = (first_cycle + found[0][0]) % BEATS
        start = (phase - first_cycle) % BEATS
        for index in range(start, len(capture) - BEATS + 1, BEATS):
            content = content_of(capture[index:index + BEATS], mapping)
            counts["flits"] += 1
            if crc32_zlib(content[:CRC_OFFSET]) != int.from_bytes(content[CRC_OFFSET:], "little"):
                counts["bad"] += 1
                continue
            if not content[10] & 1:
                continue
            for slot in range(4):
                desc = SlotDesc.decode(int.from_bytes(content[24 + 2 * slot:26 + 2 * slot],
                                                      "little"))
                if desc.valid and desc.cls < 3:
                    counts["slots"][desc.cls] += 1
                    counts["full"][desc.cls] += int(desc.count == 64)
    return counts


async def wipe_map_requests(wire: Wire, mapping, state: dict, wipe) -> None:
    """Clear the sideband of every MAP_REQ for which ``wipe(first, fields)`` holds, with
    fresh CRCs and check bytes. The fields are (id, mask, width, N)."""
    phase = await wire.frame(mapping)
    while state["run"]:
        first, _, decoded = await wire.next_flit(phase, mapping)
        message = decoded.flit.sideband
        if not decoded.accepted or message.msg_type != MSG_MAP_REQ:
            continue
        fields = (message.req_id, message.mask, message.half, message.switch_flit)
        if wipe(first, fields):
            content = bytearray(decoded.content)
            content[SIDEBAND] = bytes(8)
            await wire.patch(first, flit_cycles(rebuild(bytes(content)), mapping, False,
                                                wire.num_lanes))
