"""Self-test of the traffic manager model."""

import random
import re
from pathlib import Path

import pytest

from kor_tm_model import (BEAT_BYTES, GROUPS, QUEUES, UNITS, DrrScheduler, TmAccounting, TmCell,
                          TmModel, decode_address, reg_address, threshold, units_of)

SPEC = Path(__file__).resolve().parents[2] / "doc" / "traffic_manager.rst"


# Specification tables
def rst_tables(section: str) -> list[list[str]]:
    """Rows of the first simple table under a heading, each a list of cell strings."""
    lines = SPEC.read_text().splitlines()
    start = lines.index(section)
    borders = [index for index in range(start, len(lines))
               if re.fullmatch(r"=+( +=+)+", lines[index])][:3]
    spans = [match.span() for match in re.finditer(r"=+", lines[borders[0]])]
    rows = []
    for line in lines[borders[1] + 1:borders[2]]:
        cells = [line[begin:end if index + 1 < len(spans) else None].strip()
                 for index, (begin, end) in enumerate(spans)]
        if cells[0]:
            rows.append(cells)
        else:
            rows[-1][-1] += " " + cells[-1]
    return rows


def parse_reset(text: str, model: TmModel) -> int:
    text = text.replace(",", "")
    if text == "per build":
        return UNITS | model.pause_response << 16
    if text == "n/a":
        return 0
    if text == "H":
        return model.expected_headroom()
    if text == "2H":
        return 2 * model.expected_headroom()
    return int(text, 0)


def description_mask(text: str) -> int | None:
    mask = 0
    for high, low in re.findall(r"[Bb]its? (\d+)(?::(\d+))?", text):
        low = low or high
        for bit in range(int(low), int(high) + 1):
            if bit < 32:
                mask |= 1 << bit
    return mask or None


def spec_registers() -> list[tuple[int, str, str, str, str]]:
    registers = []
    for address, name, access, reset, text in rst_tables("Global registers"):
        registers.append((int(address, 16), name.strip("`"), access, reset, text))
    for title, base in (("PG registers", 0x400), ("Queue registers", 0x800)):
        for offset, name, access, reset, text in rst_tables(title):
            for index in range(16):
                registers.append((base + 0x40 * index + int(offset, 16), name.strip("`"), access,
                                  reset, text))
    return registers


def test_register_table_matches_specification():
    model = TmModel()
    registers = spec_registers()
    assert len(registers) == 21 + 16 * 13 + 16 * 13
    interrupt_bits = [int(row[0]) for row in rst_tables("Interrupts")]
    interrupt_mask = sum(1 << bit for bit in interrupt_bits)
    for address, name, access, reset, text in registers:
        spec, _ = decode_address(address)
        assert spec.name == name
        assert spec.access == access, name
        assert model.reset_value(address) == parse_reset(reset, model), name
        if name.startswith("INT_"):
            assert spec.mask == interrupt_mask
        elif (mask := description_mask(text)) is not None:
            assert spec.mask == mask, name
        elif "``p``" not in text and "``g``" not in text:
            assert spec.mask == 0xFFFFFFFF, name


def test_reset_reads():
    model = TmModel()
    for address, name, access, reset, _ in spec_registers():
        expected = 0 if access == "WO" else parse_reset(reset, model)
        assert model.expect_read(address) == expected, name
    assert model.expect_read(reg_address("SHARED_SIZE")) == 528
    assert model.expect_read(reg_address("BUILD")) == 0x00200400


def test_unmapped_addresses():
    model = TmModel()
    for address in (0x002, 0x054, 0x3FC, 0x434, 0x43C, 0x834, 0xBFC + 4, 0xFFC):
        assert not model.address_in_map(address)
        assert model.expect_read(address) == 0
    for address in (0x000, 0x050, 0x430, 0x7F0, 0x800, 0xBF0):
        assert model.address_in_map(address)


def test_register_writes():
    model = TmModel()
    model.write_reg(reg_address("MAX_LENGTH"), 0xFFFFFFFF)
    assert model.expect_read(reg_address("MAX_LENGTH")) == 0x3FFF
    model.write_reg(reg_address("Q_CFG", 5), 0xFFFFFFFF)
    assert model.expect_read(reg_address("Q_CFG", 5)) == 0xFF71
    model.write_reg(reg_address("ID"), 0)
    assert model.expect_read(reg_address("ID")) == 0x4B544D47
    model.write_reg(reg_address("FLUSH"), 0)
    assert model.expect_read(reg_address("FLUSH")) == 0
    model.write_reg(reg_address("PG_MIN", 3), 0)
    model.write_reg(reg_address("RESERVE"), 100)
    assert model.expect_read(reg_address("SHARED_SIZE")) == 1024 - 15 * 8 - 224 - 100
    model.write_reg(reg_address("RESERVE"), 0x7FF)
    assert model.expect_read(reg_address("SHARED_SIZE")) == 0


def test_byte_counter_shadow():
    model = TmModel()
    assert model.expect_read(reg_address("PG_BYTES_HI", 2)) == 0
    assert model.expect_read(reg_address("Q_SENT_BYTES_LO", 9)) == 0
    assert model.expect_read(reg_address("Q_BYTES_HI", 1)) == 0
    model.cell_in(TmCell(0, 1, 0, bytes(64), 10, 10))
    assert model.expect_read(reg_address("PG_BYTES_LO", 0)) is None
    assert model.expect_read(reg_address("PG_BYTES_HI", 0)) is None
    model.reset(100)
    assert model.expect_read(reg_address("PG_BYTES_HI", 0)) == 0


# Units and headroom
def test_units_and_headroom():
    assert [units_of(length) for length in (1, 64, 128, 129, 256, 9216)] == [1, 1, 1, 2, 2, 72]
    assert TmModel().expected_headroom() == 112
    assert TmModel(pause_response=100).expected_headroom() == 180
    assert TmModel().expected_headroom(max_length=1518) == 32 + 8 + 12
    assert TmModel(pause_response=100).expect_read(reg_address("HEADROOM_POOL")) == 360
    assert TmAccounting().shared_size() == 528


def test_threshold_shift():
    assert [threshold(100, code) for code in range(8)] == [6, 12, 25, 50, 100, 200, 400, 800]


# Admission
def fill(accounting: TmAccounting, group: int, queue: int, units: int) -> None:
    for _ in range(units):
        accounting.charge(group, queue)


def test_lossy_admission_by_minimum_then_threshold():
    accounting = TmAccounting()
    group, queue = 2, 10
    fill(accounting, group, queue, 8)
    assert accounting.pg_min_used[group] == 8 and accounting.pg_shared(group) == 0
    # The queue counts the minimum units too, so it binds first: 8 + s < 528 - s up to s = 259
    fill(accounting, group, queue, 259)
    assert accounting.lossy_admit(group, queue)
    accounting.charge(group, queue)
    assert accounting.pg_shared(group) == 260 and accounting.free_shared() == 268
    assert accounting.queue_shared(queue) == 268
    assert not accounting.lossy_admit(group, queue)
    # With 8 units exempt from the queue rule, the PG rule binds at s = 264
    accounting.q_min[queue] = 8
    fill(accounting, group, queue, 3)
    assert accounting.lossy_admit(group, queue)
    accounting.charge(group, queue)
    assert accounting.pg_shared(group) == 264 and accounting.free_shared() == 264
    assert not accounting.lossy_admit(group, queue)
    # Another PG to the same queue still has its minimum, but the queue rule no longer binds it
    assert accounting.lossy_admit(3, queue)


def test_lossy_admission_queue_threshold():
    accounting = TmAccounting()
    accounting.q_alpha[4] = 2
    accounting.q_min[4] = 16
    fill(accounting, 0, 4, 8)
    fill(accounting, 1, 4, 8)
    fill(accounting, 0, 4, 100)
    # free_shared 428, queue threshold 107, queue shared use 116 - 16 = 100
    assert accounting.queue_shared(4) == 100
    assert threshold(accounting.free_shared(), 2) == 107
    assert accounting.lossy_admit(0, 4)
    fill(accounting, 0, 4, 6)
    # 422 >> 2 = 105, queue shared 106
    assert not accounting.lossy_admit(0, 4)
    assert accounting.lossy_admit(0, 5)


def test_lossy_refused_when_pool_overdrawn():
    accounting = TmAccounting()
    accounting.pg_lossless[0] = True
    fill(accounting, 0, 0, 8 + 528)
    assert accounting.shared_used() == 528
    assert accounting.pg_min_used[5] == 0 < accounting.pg_min[5]
    assert not accounting.lossy_admit(5, 5)
    accounting.free(0, 0)
    assert accounting.lossy_admit(5, 5)


def test_xoff_and_xon_with_hysteresis():
    accounting = TmAccounting()
    group = 9
    accounting.pg_lossless[group] = True
    fill(accounting, group, 1, 8 + 263)
    assert accounting.xoff_update() == [] and not accounting.xoff[group]
    accounting.charge(group, 1)
    assert accounting.xoff_update() == [group]
    assert accounting.xoff_update() == []

    # Units now go to the headroom
    assert accounting.charge(group, 1) == "headroom"
    assert accounting.charge(group, 1) == "headroom"
    fill(accounting, group, 1, 0)
    for _ in range(2 + 3):
        accounting.free(group, 1)
    assert accounting.pg_headroom[group] == 0 and accounting.pg_shared(group) == 261
    accounting.xoff_update()
    assert accounting.xoff[group]
    # XON needs s + 8 <= 528 - s, so s = 260
    accounting.free(group, 1)
    accounting.xoff_update()
    assert not accounting.xoff[group]


def test_xon_waits_for_headroom_to_drain():
    accounting = TmAccounting()
    accounting.pg_lossless[0] = True
    fill(accounting, 0, 0, 8 + 264)
    accounting.xoff_update()
    fill(accounting, 0, 0, 3)
    # Another PG frees a lot of shared space, raising the threshold far above the PG
    fill(accounting, 1, 1, 8)
    for _ in range(200):
        accounting.free(0, 0)
    assert accounting.pg_headroom[0] == 0
    accounting.charge(0, 0)
    assert accounting.pg_headroom[0] == 1
    accounting.xoff_update()
    assert accounting.xoff[0]
    accounting.free(0, 0)
    accounting.xoff_update()
    assert not accounting.xoff[0]


def test_free_order_headroom_shared_minimum():
    accounting = TmAccounting()
    accounting.pg_lossless[0] = True
    accounting.pg_alpha[0] = 0
    parts = [accounting.charge(0, 0) for _ in range(8 + 40)]
    assert parts == ["min"] * 8 + ["shared"] * 40
    accounting.xoff_update()
    assert accounting.xoff[0]
    assert [accounting.charge(0, 0) for _ in range(3)] == ["headroom"] * 3
    freed = [accounting.free(0, 0) for _ in range(8 + 40 + 3)]
    assert freed == ["headroom"] * 3 + ["shared"] * 40 + ["min"] * 8
    assert accounting.pg_used[0] == 0 and accounting.queue_used[0] == 0


def test_headroom_exhaustion():
    accounting = TmAccounting()
    accounting.pg_lossless[0] = True
    accounting.pg_alpha[0] = 0
    accounting.pg_headroom_limit[0] = 2
    fill(accounting, 0, 0, 8 + 40)
    accounting.xoff_update()
    fill(accounting, 0, 0, 2)
    assert not accounting.unit_allowed(0)
    with pytest.raises(ValueError):
        accounting.charge(0, 0)
    accounting.free(0, 0)
    assert accounting.unit_allowed(0)

    # The pool limit binds too
    accounting.pg_lossless[1] = True
    accounting.pg_alpha[1] = 0
    accounting.headroom_pool = 2
    fill(accounting, 1, 1, 8 + 60)
    assert accounting.xoff_update() == [1]
    accounting.charge(1, 1)
    assert not accounting.unit_allowed(1) and not accounting.unit_allowed(0)


@pytest.mark.parametrize("code", range(8))
def test_dynamic_threshold_settles(code):
    model = TmModel()
    alpha = 2.0 ** (code - 4)
    point = model.settle_point(code)
    assert abs(point - alpha / (1 + alpha) * 528) <= 1

    # The same point by charging one-unit cells through the admission rule
    accounting = TmAccounting()
    accounting.pg_min[6] = 0
    accounting.pg_alpha[6] = code
    accounting.q_alpha[6] = code
    while accounting.lossy_admit(6, 6):
        accounting.charge(6, 6)
    assert accounting.pg_used[6] == model.settle_point(code, accounting.shared_size())


# Scheduler
def drr_run(weights, length, cells, strict=None, seed=1):
    generator = random.Random(seed)
    sources = [(lambda: length(generator)) for _ in weights]
    scheduler = DrrScheduler(weights, strict)
    return scheduler.run(sources, cells), scheduler


@pytest.mark.parametrize("length", [lambda g: 64, lambda g: g.randint(64, 1518),
                                    lambda g: g.randint(64, 9216)], ids=["64", "1518", "9216"])
def test_drr_shares_follow_weights(length):
    model = TmModel()
    sent, _ = drr_run([1, 2, 4], length, 20000)
    total = sum(sent)
    for share, expected in zip(sent, model.drr_shares([1, 2, 4])):
        assert abs(share / total - expected) < 0.02 * expected
    assert model.drr_shares([1, 2, 4]) == pytest.approx([1 / 7, 2 / 7, 4 / 7])


def test_drr_eight_queues_and_zero_weight():
    model = TmModel()
    weights = [0, 1, 3, 5, 7, 11, 200, 255]
    sent, _ = drr_run(weights, lambda g: g.randint(64, 2048), 40000)
    total = sum(sent)
    for share, expected in zip(sent, model.drr_shares(weights)):
        assert abs(share / total - expected) < 0.05 * expected + 0.001


def test_drr_negative_deficit_carries_over():
    scheduler = DrrScheduler([1, 1])
    eligible = [True, True] + [False] * 6
    assert scheduler.pick(eligible) == 0
    scheduler.charge(0, 9216)
    assert scheduler.deficit[0] == 64 - 9216
    # Queue 1 still has its quantum left from the same round
    assert scheduler.pick(eligible) == 1
    scheduler.charge(1, 64)
    # A new round scaled by 2^k until a deficit turns positive
    queue = scheduler.pick(eligible)
    assert queue == 1 and scheduler.deficit[1] > 0 and scheduler.deficit[0] < 0


def test_strict_queue_takes_all():
    model = TmModel()
    strict = [False] * 5 + [True, False, True]
    sent, _ = drr_run([1] * 8, lambda g: 64, 100, strict)
    assert sent[7] == 6400 and sum(sent) == 6400
    assert model.drr_shares([1] * 8, strict_mask=0xA0) == [0.0] * 7 + [1.0]


def test_emptied_queue_drops_credit_keeps_debt():
    scheduler = DrrScheduler([4, 1])
    held = [True, True] + [False] * 6
    scheduler.pick(held)
    assert scheduler.deficit[0] == 256
    scheduler.pick([False, True] + [False] * 6)
    assert scheduler.deficit[0] == 0

    scheduler.deficit[0] = -3000
    scheduler.deficit[1] = 0
    assert scheduler.pick([False, True] + [False] * 6) == 1
    assert scheduler.deficit[0] == -3000


def test_paused_queue_keeps_credit_and_debt():
    scheduler = DrrScheduler([1, 1, 1])
    held = [True, True, True] + [False] * 5
    paused = [True, False, True] + [False] * 5
    scheduler.deficit[:3] = [-9000, 0, 500]
    # A round without the paused queues: only queue 1 gains its quantum
    assert scheduler.pick(held, paused) == 1
    assert scheduler.deficit[:3] == [-9000, 64, 500]
    scheduler.charge(1, 9216)
    assert scheduler.pick(held, paused) == 1
    assert scheduler.deficit[0] == -9000 and scheduler.deficit[2] == 500

    # Released, the credit is spent first and the debt is still owed
    scheduler.charge(1, scheduler.deficit[1])
    assert scheduler.pick(held) == 2
    scheduler.charge(2, 500)
    assert scheduler.pick(held) != 0 and scheduler.deficit[0] < 0


def test_all_queues_paused_picks_nothing():
    scheduler = DrrScheduler([1, 2])
    scheduler.deficit[:2] = [-100, 40]
    assert scheduler.pick([True, True] + [False] * 6, [True, True] + [False] * 6) is None
    assert scheduler.deficit[:2] == [-100, 40] and scheduler.rounds == 0


def test_port_stop_clears_deficits():
    scheduler = DrrScheduler([1, 2, 3])
    scheduler.deficit[:3] = [-5000, 70, -1]
    assert scheduler.pick([True] * 3 + [False] * 5, enabled=False) is None
    assert scheduler.deficit == [0] * 8


def tm10_shares(cells: int, pause_after: bool, keep_debt: bool = True) -> tuple[float, float]:
    """Weights 1 (queue 2) and 8 (queue 5), 9,216-byte cells, queue 2 paused at the decision
    that follows each of its cells. keep_debt False clears queue 2's deficit there instead,
    as the replaced rule did."""
    scheduler = DrrScheduler([1, 1, 1, 1, 1, 8])
    held = [False, False, True, False, False, True, False, False]
    sent = [0] * 8
    last = None
    for _ in range(cells):
        paused = [False] * 8
        if last == 2 and pause_after:
            paused[2] = True
            if not keep_debt:
                scheduler.deficit[2] = 0
        last = scheduler.pick(held, paused)
        scheduler.charge(last, 9216)
        sent[last] += 9216
    total = sum(sent)
    return sent[2] / total, sent[5] / total


def test_pause_after_each_cell_keeps_shares():
    low, high = tm10_shares(5000, pause_after=True)
    assert low <= 1 / 9 + 0.02
    assert abs(high / (8 / 9) - 1) <= 0.02
    # Clearing the debt while paused shares the port about 1:1
    forgiven, _ = tm10_shares(5000, pause_after=True, keep_debt=False)
    assert forgiven > 0.4


@pytest.mark.parametrize("duty", [0.1, 0.3, 0.6])
@pytest.mark.parametrize("length", [lambda g: 64, lambda g: g.randint(64, 512)],
                         ids=["64", "512"])
def test_random_pause_leaves_others_their_share(duty, length):
    weights = [1, 2, 4, 8]
    generator = random.Random(int(duty * 10))
    scheduler = DrrScheduler(weights)
    sent = scheduler.run([(lambda: length(generator)) for _ in weights], 20000,
                         paused=lambda step: [generator.random() < duty] + [False] * 7)
    total = sum(sent)
    for queue in range(1, 4):
        assert sent[queue] / total >= weights[queue] / 15 - 0.02
    assert sent[0] / total <= 1 / 15 + 0.02


def test_just_in_time_queue_saves_no_credit():
    # Queue 0 (weight 1) holds no whole cell at the decision after each of its own
    scheduler = DrrScheduler([1, 8])
    sent = [0] * 8
    last = None
    for _ in range(20000):
        held = [last != 0, True] + [False] * 6
        last = scheduler.pick(held)
        length = 1024 if last == 0 else 64
        scheduler.charge(last, length)
        sent[last] += length
    assert sent[0] / sum(sent) <= 1 / 9 + 0.02


# Traffic checks
class FakeBlock:
    """Register values of a drained block, set by hand for each case."""

    def __init__(self, model: TmModel):
        self.values = {}
        for address in range(0, 0x1000, 4):
            if model.address_in_map(address):
                known = decode_address(address)[0].access in ("RW", "WO")
                self.values[address] = (model.expect_read(address) if known
                                        else model.reset_value(address))
        self.values[reg_address("SHARED_SIZE")] = model.expect_read(reg_address("SHARED_SIZE"))

    def set(self, name, index, value):
        address = reg_address(name, index)
        if name.endswith("_LO"):
            self.values[address] = value & 0xFFFFFFFF
            self.values[address + 4] = value >> 32
        else:
            self.values[address] = value

    def read(self, address):
        return self.values.get(address, 0)


def payload(seed: int, length: int) -> bytes:
    return random.Random(seed).randbytes(length)


def drained(model: TmModel, sent_cells: list[TmCell]) -> FakeBlock:
    block = FakeBlock(model)
    per_group = {}
    per_queue = {}
    for cell in sent_cells:
        group = per_group.setdefault(cell.group, [0, 0])
        group[0] += 1
        group[1] += len(cell.data)
        queue = per_queue.setdefault(cell.queue, [0, 0])
        queue[0] += 1
        queue[1] += len(cell.data)
    for group, (cells, data) in per_group.items():
        block.set("PG_CELLS", group, cells)
        block.set("PG_BYTES_LO", group, data)
        block.set("PG_WATERMARK", group, 1)
    for queue, (cells, data) in per_queue.items():
        for name, value in (("Q_CELLS", cells), ("Q_SENT", cells), ("Q_BYTES_LO", data),
                            ("Q_SENT_BYTES_LO", data), ("Q_WATERMARK", 1)):
            block.set(name, queue, value)
    block.set("FREE_LOW", None, 1023)
    return block


def test_cells_in_order_pass():
    model = TmModel()
    cells = [TmCell(port, 1, 3, payload(index, 64), 10 + index, 10 + index)
             for index, port in enumerate([0, 1, 0])]
    for cell in cells:
        model.cell_in(cell)
    for index, cell in enumerate(cells):
        assert model.cell_out(1, 3, cell.data, 40 + index, 40 + index) is None
    assert model.finish(drained(model, cells).read) == []


def test_counter_mismatch_is_named():
    model = TmModel()
    cell = TmCell(0, 0, 0, payload(1, 300), 10, 14)
    model.cell_in(cell)
    assert model.cell_out(0, 0, cell.data, 30, 34) is None
    block = drained(model, [cell])
    block.set("Q_SENT", 0, 2)
    block.set("SHARED_USED", None, 3)
    errors = model.finish(block.read)
    assert any(error.startswith("Q_SENT[0]: expected 1, seen 2") for error in errors)
    assert any(error.startswith("SHARED_USED: expected 0, seen 3") for error in errors)


def test_watermark_bounds():
    model = TmModel()
    cell = TmCell(0, 0, 0, payload(1, 1024), 10, 25)
    model.cell_in(cell)
    assert model.cell_out(0, 0, cell.data, 200, 215) is None
    block = drained(model, [cell])
    block.set("PG_WATERMARK", 0, 8)
    block.set("Q_WATERMARK", 0, 8)
    block.set("FREE_LOW", None, 1016)
    assert model.finish(block.read) == []

    model = TmModel()
    model.cell_in(cell)
    model.cell_out(0, 0, cell.data, 200, 215)
    block = drained(model, [cell])
    block.set("PG_WATERMARK", 0, 3)
    block.set("Q_WATERMARK", 0, 9)
    errors = model.finish(block.read)
    assert any(error.startswith("PG_WATERMARK[0]: expected 4 to 8") for error in errors)
    assert any(error.startswith("Q_WATERMARK[0]") for error in errors)


def test_output_fifo_frees_early():
    """Ten one-unit cells wait behind a port whose tready is low. The reader may fill the
    output FIFO long before the first beat leaves, so the peak is 6 units and not 10."""
    cells = [TmCell(0, 0, 0, payload(index, 128), 10 + 2 * index, 11 + 2 * index)
             for index in range(10)]

    def run(peak: int) -> list[str]:
        model = TmModel()
        for cell in cells:
            model.cell_in(cell)
        for index, cell in enumerate(cells):
            assert model.cell_out(0, 0, cell.data, 1000 + 2 * index, 1001 + 2 * index) is None
        block = drained(model, cells)
        block.set("PG_WATERMARK", 0, peak)
        block.set("Q_WATERMARK", 0, peak)
        block.set("FREE_LOW", None, UNITS - peak)
        return model.finish(block.read)

    assert run(6) == []
    assert run(10) == []
    errors = run(5)
    assert "FREE_LOW: expected 1014 to 1018, seen 1019" in errors
    assert "PG_WATERMARK[0]: expected 6 to 10, seen 5" in errors
    assert "Q_WATERMARK[0]: expected 6 to 10, seen 5" in errors


def test_output_fifo_order_per_port():
    """A unit is freed no earlier than the last beat of the unit 4 places before it on its
    own port. Beats inside a cell with tready gaps are placed at their earliest."""
    model = TmModel()
    sizes = [(0, 300), (0, 64), (1, 1024), (0, 256), (0, 129)]
    cells = [TmCell(0, dest, 0, payload(index, length), 10 + 20 * index, 19 + 20 * index)
             for index, (dest, length) in enumerate(sizes)]
    for cell in cells:
        model.cell_in(cell)
    model.cell_out(0, 0, cells[0].data, 200, 210)
    model.cell_out(0, 0, cells[1].data, 220, 220)
    model.cell_out(1, 0, cells[2].data, 205, 230)
    model.cell_out(0, 0, cells[3].data, 230, 233)
    model.cell_out(0, 0, cells[4].data, 240, 250)
    frees = model._reader_frees()
    assert [frees[index] for index in range(5)] == [
        [0, 0, 0], [0], [0, 0, 0, 0, 206, 208, 210, 212], [201, 203], [210, 220]]


@pytest.mark.parametrize("lossless", [False, True])
def test_exhausted_port_holds_two_units(lossless):
    """With a lossless PG on the port, the last 2 units of a cell may wait uncharged for
    room until beats of later units arrive. A lossy port charges them within a few cycles."""
    cells = [TmCell(0, 0, 3, payload(index, 1024), 10 + 16 * index, 25 + 16 * index)
             for index in range(3)]

    def run(peak: int, later: bool) -> list[str]:
        model = TmModel()
        if lossless:
            model.write_reg(reg_address("PG_CFG", 3), 0x41)
        sent = cells + [TmCell(0, 0, 3, payload(9, 256), 100, 103)] if later else cells
        for cell in sent:
            model.cell_in(cell)
        for index, cell in enumerate(sent):
            first = 1000 + 16 * index
            last = first + (len(cell.data) - 1) // BEAT_BYTES
            assert model.cell_out(0, 3, cell.data, first, last) is None
        block = drained(model, sent)
        block.set("PG_WATERMARK", 3, peak)
        block.set("Q_WATERMARK", 3, peak)
        block.set("FREE_LOW", None, UNITS - peak)
        return model.finish(block.read)

    # 24 units, 4 of them possibly in the output FIFO
    errors = run(18, later=False)
    if lossless:
        assert errors == []
    else:
        assert "PG_WATERMARK[3]: expected 20 to 24, seen 18" in errors

    # A later cell's beats force the held units to be charged
    floor = 20 if lossless else 22
    assert run(floor, later=True) == []
    errors = run(floor - 1, later=True)
    assert f"PG_WATERMARK[3]: expected {floor} to 26, seen {floor - 1}" in errors


def test_port_zero_first_on_a_tie():
    model = TmModel()
    model.write_reg(reg_address("PG_CFG", 2), 0x41)
    model.write_reg(reg_address("PG_CFG", 10), 0x41)
    late = TmCell(1, 0, 2, payload(2, 64), 20, 20)
    early = TmCell(0, 0, 2, payload(1, 64), 20, 20)
    model.cell_in(late)
    model.cell_in(early)
    error = model.cell_out(0, 2, late.data, 30, 30)
    assert error and "lossless cell of PG 2" in error


def test_data_mismatch():
    model = TmModel()
    cell = TmCell(0, 1, 0, payload(1, 100), 10, 11)
    model.cell_in(cell)
    corrupt = bytearray(cell.data)
    corrupt[50] ^= 1
    assert "matches no pending cell" in model.cell_out(1, 0, bytes(corrupt), 20, 21)


def test_lossless_never_sent():
    model = TmModel()
    model.write_reg(reg_address("PG_CFG", 0), 0x41)
    model.cell_in(TmCell(0, 0, 0, payload(1, 64), 10, 10))
    errors = model.finish(FakeBlock(model).read)
    assert any("never sent" in error for error in errors)


def test_lossy_drop_in_an_empty_buffer_is_an_error():
    model = TmModel()
    first = TmCell(0, 0, 1, payload(1, 64), 10, 10)
    second = TmCell(0, 0, 1, payload(2, 64), 11, 11)
    model.cell_in(first)
    model.cell_in(second)
    assert model.cell_out(0, 1, second.data, 30, 30) is None
    block = drained(model, [second])
    block.set("PG_CELLS", 1, 1)
    block.set("PG_DROPPED", 1, 1)
    block.set("Q_DROPPED", 1, 1)
    block.set("DROPPED_CELLS", None, 1)
    block.set("INT_STATUS", None, 1 << 2)
    errors = model.finish(block.read)
    assert len(errors) == 1 and "admits it under every count" in errors[0]


def test_no_shared_pool_drops_every_lossy_cell():
    model = TmModel()
    model.write_reg(reg_address("RESERVE"), 1024 - 128 - 224)
    assert model.expect_read(reg_address("SHARED_SIZE")) == 0
    kept = TmCell(0, 1, 4, payload(1, 64), 10, 10)
    dropped = TmCell(1, 1, 4, payload(2, 64), 12, 12)
    model.cell_in(kept)
    model.cell_in(dropped)
    assert model.cell_out(1, 4, kept.data, 30, 30) is None
    block = drained(model, [kept])
    block.set("PG_DROPPED", 12, 1)
    block.set("Q_DROPPED", 12, 1)
    block.set("DROPPED_CELLS", None, 1)
    block.set("INT_STATUS", None, 1 << 2)
    errors = model.finish(block.read)
    assert len(errors) == 1 and "drops it under every count" in errors[0]


def test_congested_queue_band():
    """A lossy queue with a paused egress: cells past the threshold must be dropped, and
    cells well below it must be kept."""
    model = TmModel()
    model.write_reg(reg_address("PG_MIN", 0), 0)
    size = 536
    cells = []
    cycle = 100
    for index in range(400):
        cells.append(TmCell(0, 0, 0, payload(index, 128), cycle, cycle + 1))
        cycle += 2
    for cell in cells:
        model.cell_in(cell)
    point = model.settle_point(4, size)
    assert point == 268
    kept = cells[:point]
    for index, cell in enumerate(kept):
        assert model.cell_out(0, 0, cell.data, 5000 + 2 * index, 5001 + 2 * index) is None
    block = drained(model, kept)
    lost = len(cells) - len(kept)
    block.set("PG_DROPPED", 0, lost)
    block.set("Q_DROPPED", 0, lost)
    block.set("DROPPED_CELLS", None, lost)
    block.set("INT_STATUS", None, 1 << 2)
    block.set("PG_WATERMARK", 0, point)
    block.set("Q_WATERMARK", 0, point)
    block.set("FREE_LOW", None, UNITS - point)
    assert model.finish(block.read) == []

    # Keeping every cell overshoots the threshold by far
    model = TmModel()
    model.write_reg(reg_address("PG_MIN", 0), 0)
    for cell in cells:
        model.cell_in(cell)
    for index, cell in enumerate(cells):
        model.cell_out(0, 0, cell.data, 5000 + 2 * index, 5001 + 2 * index)
    block = drained(model, cells)
    errors = model.finish(block.read)
    assert any("drops it under every count" in error for error in errors)
    assert not any("admits it under every count" in error for error in errors)

    # Dropping cells below the threshold is an error
    model = TmModel()
    model.write_reg(reg_address("PG_MIN", 0), 0)
    for cell in cells:
        model.cell_in(cell)
    short = cells[:100]
    for index, cell in enumerate(short):
        model.cell_out(0, 0, cell.data, 5000 + 2 * index, 5001 + 2 * index)
    errors = model.finish(drained(model, short).read)
    assert any("admits it under every count" in error for error in errors)


def test_length_cut():
    model = TmModel()
    model.write_reg(reg_address("MAX_LENGTH"), 1000)
    model.write_reg(reg_address("PG_CFG", 0), 0x41)
    long = TmCell(0, 0, 0, payload(1, 1001), 10, 25)
    short = TmCell(0, 0, 0, payload(2, 1000), 30, 45)
    model.cell_in(long)
    model.cell_in(short)
    assert model.cell_out(0, 0, short.data, 60, 75) is None
    block = drained(model, [short])
    block.set("PG_CUT", 0, 1)
    block.set("Q_CUT", 0, 1)
    block.set("CUT_CELLS", None, 1)
    block.set("INT_STATUS", None, 1)
    block.set("PG_WATERMARK", 0, 8)
    block.set("Q_WATERMARK", 0, 8)
    block.set("FREE_LOW", None, 1016)
    assert model.finish(block.read) == []

    model = TmModel()
    model.write_reg(reg_address("MAX_LENGTH"), 1000)
    model.cell_in(long)
    assert "over MAX_LENGTH" in model.cell_out(0, 0, long.data, 60, 75)


def test_max_length_written_under_traffic():
    model = TmModel()
    model.write_reg(reg_address("PG_CFG", 0), 0x41)
    before = TmCell(0, 0, 0, payload(1, 2000), 10, 41)
    model.write_reg(reg_address("MAX_LENGTH"), 1000, cycle=20)
    after = TmCell(0, 0, 0, payload(2, 2000), 50, 81)
    model.cell_in(before)
    model.cell_in(after)
    assert model.cell_out(0, 0, before.data, 100, 131) is None
    error = model.cell_out(0, 0, after.data, 140, 171)
    assert error and "over MAX_LENGTH" in error


def test_flush():
    model = TmModel()
    for group in (0, 8):
        model.write_reg(reg_address("PG_CFG", group), 0x41)
    old = [TmCell(0, 1, 0, payload(index, 64), 10 + index, 10 + index) for index in range(5)]
    for cell in old:
        model.cell_in(cell)
    assert model.cell_out(1, 0, old[0].data, 20, 20) is None
    model.write_reg(reg_address("FLUSH"), 2, cycle=30)
    model.flush_started(1, 30)
    model.flush_done(1, 45)
    new = TmCell(1, 1, 0, payload(9, 64), 60, 60)
    model.cell_in(new)
    assert model.cell_out(1, 0, new.data, 70, 70) is None
    block = drained(model, [old[0], new])
    block.set("Q_CELLS", 8, 6)
    block.set("Q_BYTES_LO", 8, 6 * 64)
    block.set("PG_CELLS", 0, 5)
    block.set("PG_BYTES_LO", 0, 5 * 64)
    block.set("Q_FLUSHED", 8, 4)
    block.set("FLUSHED_CELLS", None, 4)
    block.set("INT_STATUS", None, 1 << 4)
    block.set("PG_WATERMARK", 0, 4)
    block.set("Q_WATERMARK", 8, 5)
    block.set("FREE_LOW", None, 1019)
    assert model.finish(block.read) == []


def test_cell_after_flush_must_be_sent():
    model = TmModel()
    model.write_reg(reg_address("PG_CFG", 0), 0x41)
    model.flush_started(0, 30)
    model.flush_done(0, 40)
    late = TmCell(0, 0, 0, payload(1, 64), 80, 80)
    next_cell = TmCell(0, 0, 0, payload(2, 64), 81, 81)
    model.cell_in(late)
    model.cell_in(next_cell)
    assert "was skipped" in model.cell_out(0, 0, next_cell.data, 90, 90)


def test_reset_loses_cells_and_joins_the_cut_cell():
    model = TmModel()
    model.write_reg(reg_address("PG_CFG", 0), 0x41)
    model.write_reg(reg_address("CTRL"), 0)
    lost = TmCell(0, 0, 0, payload(1, 256), 10, 13)
    model.cell_in(lost)
    model.reset(100)
    assert model.expect_read(reg_address("CTRL")) == 3
    assert model.expect_read(reg_address("PG_CFG", 0)) == 0x40
    assert model.expect_read(reg_address("FREE_UNITS")) == UNITS
    fresh = TmCell(0, 0, 0, payload(2, 200), 105, 108)
    model.cell_in(fresh)
    joined = lost.data[:BEAT_BYTES] + fresh.data
    assert model.cell_out(0, 0, joined, 98, 112) is None
    block = drained(model, [fresh])
    block.set("FREE_LOW", None, 1022)
    block.set("PG_WATERMARK", 0, 2)
    block.set("Q_WATERMARK", 0, 2)
    assert model.finish(block.read) == []


def test_random_traffic_all_sent_in_order():
    generator = random.Random(7)
    model = TmModel()
    for group in range(GROUPS):
        model.write_reg(reg_address("PG_CFG", group), 0x41)
    cells = []
    cycles = [0, 0]
    for index in range(300):
        port = generator.randrange(2)
        length = generator.randint(1, 600)
        first = cycles[port] + generator.randint(0, 3)
        last = first + (length - 1) // BEAT_BYTES
        cycles[port] = last + 1
        cells.append(TmCell(port, generator.randrange(2), generator.randrange(8),
                            payload(index, length), first, last))
    cells.sort(key=lambda cell: (cell.last_cycle, cell.port))
    for cell in cells:
        model.cell_in(cell)
    out = {}
    for cell in cells:
        out.setdefault(cell.queue, []).append(cell)
    when = 5000
    order = [(queue, cell) for queue, queued in out.items() for cell in queued]
    for queue, cell in order:
        assert model.cell_out(queue // 8, queue % 8, cell.data, when, when + 9) is None
        when += 10
    total = sum(units_of(len(cell.data)) for cell in cells)
    block = drained(model, cells)
    for group in range(GROUPS):
        block.set("PG_WATERMARK", group, 0)
    for queue in range(QUEUES):
        block.set("Q_WATERMARK", queue, 0)
    errors = model.finish(block.read)
    # Every cell was held before the first left, so the peaks are exact but for the 4 units
    # that each output FIFO may have taken early and the 2 units that each ingress port may
    # hold uncharged at the end of its last cell
    assert errors[0] == f"FREE_LOW: expected {UNITS - total} to {UNITS - total + 12}, seen 1023"
    assert len(errors) == 1 + len(out) + len({cell.group for cell in cells})
    assert all("WATERMARK" in error for error in errors[1:])


# A legal run from a small cycle simulation
def simulate(seed: int, stall: range, cycles: int, alpha_error: int = 0):
    """Two ports of lossy cells into a paused egress. Admission reads the counts of the
    cycle, units are charged as their beats arrive and freed as they leave."""
    generator = random.Random(seed)
    accounting = TmAccounting()
    model = TmModel()
    for index in range(GROUPS):
        accounting.pg_alpha[index] += alpha_error
        accounting.q_alpha[index] += alpha_error
    queues = {queue: [] for queue in range(QUEUES)}
    arriving = [None, None]
    leaving = [None, None]
    stats = {"drop_group": [0] * GROUPS, "drop_queue": [0] * QUEUES,
             "peak_group": [0] * GROUPS, "peak_queue": [0] * QUEUES, "free_low": UNITS}
    sent = []
    serial = 0
    for cycle in range(cycles):
        # Egress, one beat a cycle, oldest appended cell of the port
        for port in range(2):
            if cycle in stall and leaving[port] is None:
                continue
            if leaving[port] is None:
                heads = [queues[queue][0] for queue in range(8 * port, 8 * port + 8)
                         if queues[queue] and queues[queue][0][1] < cycle]
                if heads:
                    chosen = min(heads, key=lambda item: item[1])
                    queues[chosen[0].queue].pop(0)
                    leaving[port] = [chosen[0], cycle, 0]
            if leaving[port] is not None:
                cell, start, beat = leaving[port]
                if beat % 2 == 0:
                    accounting.free(cell.group, cell.queue)
                beat += 1
                leaving[port][2] = beat
                if beat == -(-len(cell.data) // BEAT_BYTES):
                    assert model.cell_out(port, cell.prio, cell.data, start, cycle) is None
                    sent.append(cell)
                    leaving[port] = None

        # Ingress, a new cell now and then
        for port in range(2):
            if arriving[port] is None:
                if cycle >= stall.stop or generator.random() < 0.2:
                    continue
                length = generator.randint(1, 700)
                cell = TmCell(port, generator.randrange(2), generator.randrange(3),
                              payload(serial, length), cycle, 0)
                serial += 1
                admitted = accounting.lossy_admit(cell.group, cell.queue)
                arriving[port] = [cell, admitted, 0]
            cell, admitted, beat = arriving[port]
            beats = -(-len(cell.data) // BEAT_BYTES)
            if admitted and (beat % 2 == 1 or beat == beats - 1):
                accounting.charge(cell.group, cell.queue)
            beat += 1
            arriving[port][2] = beat
            if beat == beats:
                cell.last_cycle = cycle
                model.cell_in(cell)
                if admitted:
                    queues[cell.queue].append((cell, cycle))
                else:
                    stats["drop_group"][cell.group] += 1
                    stats["drop_queue"][cell.queue] += 1
                arriving[port] = None

        for group in range(GROUPS):
            stats["peak_group"][group] = max(stats["peak_group"][group],
                                             accounting.pg_used[group])
        for queue in range(QUEUES):
            stats["peak_queue"][queue] = max(stats["peak_queue"][queue],
                                             accounting.queue_used[queue])
        stats["free_low"] = min(stats["free_low"], UNITS - sum(accounting.pg_used))
    assert not any(queues.values()) and sum(accounting.pg_used) == 0
    return model, sent, stats


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_legal_congested_run_passes(seed):
    model, sent, stats = simulate(seed, range(200, 3000), 6000)
    dropped = sum(stats["drop_group"])
    assert dropped > 50
    block = drained(model, sent)
    for group in range(GROUPS):
        block.set("PG_DROPPED", group, stats["drop_group"][group])
        block.set("PG_WATERMARK", group, stats["peak_group"][group])
    for queue in range(QUEUES):
        block.set("Q_DROPPED", queue, stats["drop_queue"][queue])
        block.set("Q_WATERMARK", queue, stats["peak_queue"][queue])
    block.set("DROPPED_CELLS", None, dropped)
    block.set("FREE_LOW", None, stats["free_low"])
    block.set("INT_STATUS", None, 1 << 2)
    assert model.finish(block.read) == []

    # The same run read back without its drops
    model, sent, stats = simulate(seed, range(200, 3000), 6000)
    errors = model.finish(drained(model, sent).read)
    assert any(error.startswith("PG_DROPPED") for error in errors)
    assert any(error.startswith("DROPPED_CELLS") for error in errors)


@pytest.mark.parametrize("alpha_error", [-1, 1])
def test_wrong_threshold_is_caught(alpha_error):
    model, sent, stats = simulate(4, range(200, 3000), 6000, alpha_error)
    errors = model.finish(drained(model, sent).read)
    wanted = "admits it under every" if alpha_error < 0 else "drops it under every"
    assert sum(wanted in error for error in errors) >= 5
