"""The traffic manager's C register header agrees with the register tables of its specification."""

import pathlib
import re

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "kor_tm_regs.h"
SPEC = ROOT / "doc" / "traffic_manager.rst"
PREFIX = "KOR_TM_"
REGISTER_BITS = 32


def simple_table(lines, start):
    """Rows of the first simple table at or after line `start`, as lists of cell texts.

    A row whose first cell is empty continues the row above it."""
    ruler = re.compile(r"^=+( +=+)*\s*$")
    rulers = [i for i in range(start, len(lines)) if ruler.match(lines[i])][:3]
    spans = [m.span() for m in re.finditer(r"=+", lines[rulers[0]])]
    rows = []
    for line in lines[rulers[1] + 1:rulers[2]]:
        if not line.strip():
            continue
        cells = []
        for index, (begin, end) in enumerate(spans):
            stop = None if index == len(spans) - 1 else spans[index + 1][0]
            cells.append(line[begin:stop].strip())
        if cells[0] or not rows:
            rows.append(cells)
        else:
            rows[-1] = [f"{old} {new}".strip() for old, new in zip(rows[-1], cells)]
    return rows


def section_table(lines, heading):
    for index, line in enumerate(lines[:-1]):
        if line.strip() == heading and re.match(r"^[-=]{3,}$", lines[index + 1]):
            return simple_table(lines, index + 2)
    raise AssertionError(f"no section {heading!r} in the specification")


def plain(text):
    return text.replace("``", "").strip()


def number(text):
    text = text.replace(",", "")
    return int(text, 16) if text.lower().startswith("0x") else int(text)


class Spec:
    def __init__(self):
        self.text = SPEC.read_text()
        lines = self.text.splitlines()
        self.registers = {}
        for heading, region in (("Global registers", "global"), ("PG registers", "pg"),
                                ("Queue registers", "queue")):
            for address, name, access, reset, description in section_table(lines, heading):
                self.registers[plain(name)] = dict(region=region, address=number(address),
                                                   access=access, reset=reset,
                                                   description=description)
        self.interrupts = {plain(name): int(bit)
                           for bit, name, _ in section_table(lines, "Interrupts")}
        parameters = {plain(row[0]): row for row in section_table(lines, "Build parameter")}
        self.pause_response_default = number(parameters["PAUSE_RESPONSE"][1])
        self.blocks = {}
        for kind in ("PG", "Queue"):
            match = re.search(kind + r" ``\w``.*?has (\d+) words at ``(0x[0-9A-Fa-f]+) \+ "
                              r"(0x[0-9A-Fa-f]+) \* \w``", self.text, re.S)
            self.blocks[kind] = tuple(number(group) for group in match.groups())
        match = re.search(r"H = PAUSE_RESPONSE \+ (\d+) \+ ceil\(MAX_LENGTH / (\d+)\)", self.text)
        self.headroom_margin, self.unit_bytes = int(match.group(1)), int(match.group(2))
        self.index_stride = int(re.search(r"``g = (\d+) \* port \+ priority``", self.text).group(1))

    def fields(self, name):
        """Bit ranges named in a register's description, as (high, low)."""
        ranges = set()
        for high, low in re.findall(r"\b[Bb]its? (\d+)(?::(\d+))?\b",
                                    self.registers[name]["description"]):
            high = int(high)
            low = int(low) if low else high
            if high < REGISTER_BITS:
                ranges.add((high, low))
        return ranges


def c_to_python(expression):
    expression = re.sub(r"\b(0[xX][0-9A-Fa-f]+|\d+)[uU]\b", r"\1", expression)
    return expression.replace("/", "//")


class Header:
    def __init__(self):
        text = re.sub(r"/\*.*?\*/", "", HEADER.read_text(), flags=re.S)
        text = text.replace("\\\n", " ")
        self.values = {}
        self.sources = {}
        self.functions = set()
        for line in text.splitlines():
            match = re.match(r"#define\s+(\w+)(\([\w, ]*\))?\s+(.+)$", line.strip())
            if not match or not match.group(1).startswith(PREFIX):
                continue
            name, arguments, body = match.group(1), match.group(2), match.group(3).strip()
            self.sources[name] = body
            if arguments:
                exec(f"def {name}{arguments}: return {c_to_python(body)}", self.values)
                self.functions.add(name)
            else:
                self.values[name] = eval(c_to_python(body), self.values)

    def value(self, name):
        assert PREFIX + name in self.values, f"{PREFIX}{name} missing from the header"
        return self.values[PREFIX + name]

    def field_ranges(self, register, registers):
        """Bit ranges of the masks and one-bit flags that belong to a register."""
        ranges = set()
        for name, body in self.sources.items():
            stem = name[len(PREFIX):]
            owners = [r for r in registers if stem.startswith(r + "_")]
            if not owners or max(owners, key=len) != register or name in self.functions:
                continue
            if stem.endswith(("_RESET", "_SHIFT")):
                continue
            if not stem.endswith("_MASK") and not re.fullmatch(r"\(1u << \d+\)", body):
                continue
            mask = self.values[name]
            low = (mask & -mask).bit_length() - 1
            high = mask.bit_length() - 1
            assert mask == ((1 << (high + 1)) - (1 << low)), f"{name} is not one run of ones"
            ranges.add((high, low))
        return ranges


@pytest.fixture(scope="module")
def spec():
    return Spec()


@pytest.fixture(scope="module")
def header():
    return Header()


def test_tables_were_read(spec):
    regions = [r["region"] for r in spec.registers.values()]
    assert regions.count("global") >= 20
    assert regions.count("pg") == 13
    assert regions.count("queue") == 13
    assert len(spec.interrupts) == 5


def test_addresses(spec, header):
    for name, register in spec.registers.items():
        assert header.value(name) == register["address"], name


def test_no_two_registers_share_an_address(spec):
    for region in ("global", "pg", "queue"):
        addresses = [r["address"] for r in spec.registers.values() if r["region"] == region]
        assert len(addresses) == len(set(addresses)), region


def test_blocks(spec, header):
    for kind, macro in (("PG", "PG"), ("Queue", "Q")):
        words, base, stride = spec.blocks[kind]
        assert header.value(f"{macro}_BASE") == base
        assert header.value(f"{macro}_STRIDE") == stride == 4 * words
        for index in range(16):
            assert header.value(macro)(index) == base + stride * index
        region = "pg" if kind == "PG" else "queue"
        offsets = [r["address"] for r in spec.registers.values() if r["region"] == region]
        assert max(offsets) < stride


def test_index(spec, header):
    for port in range(2):
        for prio in range(8):
            assert header.value("INDEX")(port, prio) == spec.index_stride * port + prio


def test_fields(spec, header):
    names = list(spec.registers)
    for name in names:
        assert header.field_ranges(name, names) == spec.fields(name), name


def test_numeric_reset_values(spec, header):
    checked = 0
    for name, register in spec.registers.items():
        reset = register["reset"]
        if re.fullmatch(r"0x[0-9A-Fa-f]+|\d+", reset):
            assert header.value(f"{name}_RESET") == number(reset), name
            checked += 1
    assert checked >= 40


def test_headroom_reset_values(spec, header):
    scaled = {"H": 1, "2H": 2}
    found = 0
    max_length = number(spec.registers["MAX_LENGTH"]["reset"])
    for name, register in spec.registers.items():
        if register["reset"] not in scaled:
            continue
        found += 1
        reset = header.value(f"{name}_RESET")
        default = re.search(r"\((\d+) by default\)", register["description"]).group(1)
        assert reset(spec.pause_response_default) == int(default), name
        for pause_response in range(1, 256):
            units = pause_response + spec.headroom_margin + -(-max_length // spec.unit_bytes)
            assert reset(pause_response) == scaled[register["reset"]] * units, name
    assert found == 2
    assert header.value("PAUSE_RESPONSE_DEFAULT") == spec.pause_response_default


def test_build_word(spec, header):
    units = re.search(r"buffer units \((\d+)\)", spec.registers["BUILD"]["description"])
    assert header.value("BUFFER_UNITS") == int(units.group(1))
    assert header.value("UNIT_BYTES") == spec.unit_bytes


def test_interrupt_bits(spec, header):
    every = 0
    for name, bit in spec.interrupts.items():
        macro = re.sub(r" (\d)$", r"\1", name).upper().replace(" ", "_")
        assert header.value(f"INT_{macro}") == 1 << bit, name
        every |= 1 << bit
    assert header.value("INT_ALL") == every
    for port in range(2):
        assert header.value("INT_FLUSH_DONE")(port) == 1 << spec.interrupts[f"Flush done {port}"]
