"""The package link's C register header agrees with the register tables of its specification."""

import os
import pathlib
import re

import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "kor_plink_regs.h"
PACKAGE = ROOT / "rtl" / "kor_plink_pkg.sv"
# KOR_PLINK_SPEC names another file that holds the register section, to check it on its own
SPEC = pathlib.Path(os.environ.get("KOR_PLINK_SPEC", ROOT / "doc" / "package_link.rst"))
PREFIX = "KOR_PLINK_"
ACCESS_TYPES = {"RO", "RW", "W1C", "WC"}
UNDERLINE = re.compile(r"^([-=~^])\1{2,}\s*$")


def simple_table(lines, start):
    """Rows of the first simple table at or after line `start`, as lists of cell texts.

    A row whose first cell is empty continues the row above it."""
    ruler = re.compile(r"^=+( +=+)*\s*$")
    rulers = [i for i in range(start, len(lines)) if ruler.match(lines[i])][:3]
    assert len(rulers) == 3, f"no simple table after line {start + 1}"
    spans = [m.span() for m in re.finditer(r"=+", lines[rulers[0]])]
    rows = []
    for line in lines[rulers[1] + 1:rulers[2]]:
        if not line.strip():
            continue
        cells = []
        for index, (begin, _) in enumerate(spans):
            stop = None if index == len(spans) - 1 else spans[index + 1][0]
            cells.append(line[begin:stop].strip())
        if cells[0] or not rows:
            rows.append(cells)
        else:
            rows[-1] = [f"{old} {new}".strip() for old, new in zip(rows[-1], cells)]
    return rows


def headings(lines):
    """(line index, title, underline character) of every section heading."""
    return [(index, lines[index].strip(), lines[index + 1].strip()[0])
            for index in range(len(lines) - 1)
            if lines[index].strip() and UNDERLINE.match(lines[index + 1])
            and len(lines[index + 1].strip()) >= len(lines[index].strip())]


def register_section(lines):
    """Lines of the section headed Registers, up to the next heading of its level or above."""
    found = headings(lines)
    for position, (index, title, mark) in enumerate(found):
        if title != "Registers":
            continue
        levels = []
        for _, _, other in found[:position + 1]:
            if other not in levels:
                levels.append(other)
        depth = levels.index(mark)
        end = len(lines)
        for later, _, other in found[position + 1:]:
            if other in levels[:depth + 1]:
                end = later
                break
        return lines[index:end]
    raise AssertionError(f"no section Registers in {SPEC.name}")


def section_table(lines, heading):
    for index, title, _ in headings(lines):
        if title == heading:
            return simple_table(lines, index + 2)
    raise AssertionError(f"no subsection {heading!r} under Registers")


def plain(text):
    return text.replace("``", "").strip()


def number(text):
    text = text.replace(",", "")
    return int(text, 16) if text.lower().startswith("0x") else int(text)


def bit_range(text):
    high, _, low = text.partition(":")
    return int(high), int(low or high)


class Spec:
    def __init__(self):
        lines = register_section(SPEC.read_text().splitlines())
        self.registers = {}
        self.arrays = {}
        for address, name, access, reset, description in section_table(lines, "Register map"):
            name = plain(name)
            entry = dict(access=access, reset=reset, description=description)
            indexed = re.fullmatch(r"(0x[0-9A-Fa-f]+) \+ (\d+)(\w)", address)
            if indexed:
                stem = re.fullmatch(r"(\w+)\[(\w)\]", name)
                assert stem and stem.group(2) == indexed.group(3), name
                entry.update(base=number(indexed.group(1)), stride=int(indexed.group(2)))
                self.arrays[stem.group(1)] = entry
            else:
                entry.update(address=number(address))
                self.registers[name] = entry
        self.fields = {}
        for register, bits, field, _ in section_table(lines, "Register fields"):
            self.fields.setdefault(plain(register), {})[plain(field)] = bit_range(bits)
        self.interrupts = {name: int(bit) for bit, name, _ in section_table(lines, "Interrupts")}
        lanes = re.search(r"``l`` from 0 to (\d+)", self.arrays["LANE_CORRECTED"]["description"])
        self.lanes = int(lanes.group(1)) + 1

    def every(self):
        yield from self.registers.items()
        yield from self.arrays.items()

    def addresses(self):
        for name, register in self.registers.items():
            yield name, register["address"]
        for name, array in self.arrays.items():
            for index in range(self.lanes):
                yield f"{name}[{index}]", array["base"] + array["stride"] * index

    def ranges(self, name, entry):
        """Bit ranges of a register: its named fields and a leading 'Bits H:L' in its description."""
        ranges = set(self.fields.get(name, {}).values())
        match = re.match(r"Bits (\d+):(\d+)\b", entry["description"])
        if match:
            ranges.add((int(match.group(1)), int(match.group(2))))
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

    def ranges(self, register, registers):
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
    assert len(spec.registers) >= 35
    assert set(spec.arrays) == {"LANE_CORRECTED", "LANE_WINDOW"}
    assert len(spec.interrupts) == 10
    assert {"CTRL", "STATUS", "WEIGHT", "LANE_STATUS"} <= set(spec.fields)


def test_access_types(spec):
    for name, entry in spec.every():
        assert entry["access"] in ACCESS_TYPES, name


def test_addresses(spec, header):
    for name, register in spec.registers.items():
        assert header.value(name) == register["address"], name
    assert header.value("NUM_LANES") == spec.lanes
    for name, array in spec.arrays.items():
        for index in range(spec.lanes):
            assert header.value(name)(index) == array["base"] + array["stride"] * index, name


def test_map_is_word_aligned_and_has_no_overlap(spec):
    addresses = dict(spec.addresses())
    assert len(set(addresses.values())) == len(addresses)
    for name, address in addresses.items():
        assert address % 4 == 0 and address < 0x1000, name


def test_numeric_reset_values(spec, header):
    checked = 0
    for name, entry in spec.every():
        if re.fullmatch(r"0x[0-9A-Fa-f]+|\d+", entry["reset"]):
            assert header.value(f"{name}_RESET") == number(entry["reset"]), name
            checked += 1
    assert checked >= 35


def test_counters_clear_to_zero(spec):
    counters = {name: entry for name, entry in spec.every() if entry["access"] == "WC"}
    assert len(counters) >= 20
    for name, entry in counters.items():
        assert number(entry["reset"]) == 0, name


def test_fields(spec, header):
    names = [name for name, _ in spec.every()]
    for name, entry in spec.every():
        assert header.ranges(name, names) == spec.ranges(name, entry), name


def test_field_positions(spec, header):
    for register, fields in spec.fields.items():
        for field, (high, low) in fields.items():
            if high == low:
                assert header.value(f"{register}_{field}") == 1 << low, (register, field)
            else:
                width_mask = (1 << (high - low + 1)) - 1
                assert header.value(f"{register}_{field}_SHIFT") == low, (register, field)
                assert header.value(f"{register}_{field}_MASK") == width_mask << low, field
    for lane in range(spec.lanes):
        assert header.value("LANE_STATUS_LANE_BIT")(lane) == 1 << lane


def test_interrupt_bits(spec, header):
    every = 0
    for name, bit in spec.interrupts.items():
        assert header.value("INT_" + name.upper().replace(" ", "_")) == 1 << bit, name
        every |= 1 << bit
    assert header.value("INT_ALL") == every


def test_link_states_match_the_package(header):
    states = re.findall(r"PlLink(\w+)\s*=\s*3'd(\d+)", PACKAGE.read_text())
    assert len(states) >= 5
    for state, code in states:
        assert header.value("STATE_" + state.upper()) == int(code), state
