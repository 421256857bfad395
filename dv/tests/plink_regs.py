"""Register map of kor_plink, read from the Registers section of the specification."""

import re
from dataclasses import dataclass
from pathlib import Path

SPEC = Path(__file__).resolve().parents[2] / "doc" / "package_link.rst"
ACCESS_TYPES = ("RO", "RW", "W1C", "WC")
ALL_BITS = 0xFFFFFFFF


@dataclass
class Register:
    name: str
    address: int
    access: str
    reset: int | None
    mask: int
    description: str


def _bits(text: str) -> int:
    """Mask of a bit range such as "15:0", "3" or "11:8"."""
    high, _, low = text.partition(":")
    high = int(high)
    low = int(low) if low else high
    return ((1 << (high - low + 1)) - 1) << low


def _section(lines: list, title: str) -> list:
    for index, line in enumerate(lines):
        if line.strip() == title and set(lines[index + 1].strip()) <= set("~-=^"):
            start = index + 2
            for end in range(start, len(lines) - 1):
                if lines[end + 1].strip() and set(lines[end + 1].strip()) <= set("~-=^") \
                        and len(lines[end + 1].strip()) == len(lines[end].strip()) \
                        and lines[end].strip():
                    return lines[start:end]
            return lines[start:]
    raise ValueError(f"section {title} not found in the specification")


def _simple_table(lines: list) -> list:
    """Rows of the first simple table in lines, with continuation lines joined."""
    borders = [index for index, line in enumerate(lines) if re.fullmatch(r"=+( +=+)+", line.strip())]
    if len(borders) < 3:
        raise ValueError("no simple table found")
    rule = lines[borders[0]]
    columns = [(match.start(), match.end()) for match in re.finditer(r"=+", rule)]
    rows = []
    for line in lines[borders[1] + 1:borders[2]]:
        if not line.strip():
            continue
        cells = []
        for number, (start, end) in enumerate(columns):
            stop = columns[number + 1][0] if number + 1 < len(columns) else len(line)
            cells.append(line[start:stop].strip())
        if cells[0] or not rows:
            rows.append(cells)
        else:
            for number, cell in enumerate(cells):
                if cell:
                    rows[-1][number] = f"{rows[-1][number]} {cell}".strip()
    return rows


def _name(cell: str) -> str:
    return cell.replace("``", "").strip()


def load(path: Path = SPEC) -> dict:
    """Registers by name, arrays expanded to NAME[0] and up."""
    lines = path.read_text(encoding="utf-8").splitlines()
    registers = {}
    for address_text, name_text, access, reset_text, description in \
            _simple_table(_section(lines, "Register map")):
        name = _name(name_text)
        if access not in ACCESS_TYPES:
            raise ValueError(f"{name}: access {access} unknown")
        reset = None if reset_text == "n/a" else int(reset_text, 0)
        bits = re.match(r"Bits (\d+(?::\d+)?)", description)
        mask = _bits(bits.group(1)) if bits else ALL_BITS
        array = re.fullmatch(r"(0x[0-9A-Fa-f]+) \+ 4(\w)", address_text)
        if array:
            base = int(array.group(1), 16)
            lanes = re.search(r"``\w`` from (\d+) to (\d+)", description)
            count = int(lanes.group(2)) + 1 if lanes else 4
            stem = name.split("[")[0]
            for index in range(count):
                registers[f"{stem}[{index}]"] = Register(f"{stem}[{index}]", base + 4 * index,
                                                         access, reset, mask, description)
        else:
            registers[name] = Register(name, int(address_text, 16), access, reset, mask,
                                       description)

    # Field tables narrow the defined bits of the registers they list
    fields = {}
    for register, bits, _field, _meaning in _simple_table(_section(lines, "Register fields")):
        name = _name(register)
        fields[name] = fields.get(name, 0) | _bits(bits)
    interrupts = 0
    for bit, _name_text, _when in _simple_table(_section(lines, "Interrupts")):
        interrupts |= 1 << int(bit)
    for name, register in registers.items():
        if name in fields:
            register.mask = fields[name]
        if name in ("INT_STATUS", "INT_ENABLE"):
            register.mask = interrupts
    return registers


def interrupt_bits(path: Path = SPEC) -> dict:
    """Interrupt bit numbers by name."""
    lines = path.read_text(encoding="utf-8").splitlines()
    return {name: int(bit) for bit, name, _ in _simple_table(_section(lines, "Interrupts"))}


def field_bits(path: Path = SPEC) -> dict:
    """(register, field) to mask, from the Register fields table."""
    lines = path.read_text(encoding="utf-8").splitlines()
    return {(_name(register), _name(field)): _bits(bits)
            for register, bits, field, _ in _simple_table(_section(lines, "Register fields"))}


if __name__ == "__main__":
    for register in load().values():
        reset = "n/a" if register.reset is None else f"{register.reset:#010x}"
        print(f"{register.address:#05x} {register.name:20} {register.access:4} {reset:10} "
              f"{register.mask:#010x}")
