#!/usr/bin/env python3
"""Draw RTL lines for the mutant table with shuf and pick one fault for each."""

import argparse
import csv
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "table.tsv"
SEED = "kor-d2d-mutants"
COLUMNS = ["id", "unit", "file", "line", "kind", "run", "operator", "old", "new", "waiver"]

# Units and the shortest run that drives each file's logic
RUN_BY_FILE = {
    "kor_sat_counter.sv": "regcollide",
    "kor_class_fifo.sv": "traffic",
    "kor_cell_pack.sv": "traffic",
    "kor_ctrl_pack.sv": "traffic",
    "kor_class_arb.sv": "traffic",
    "kor_cell_unpack.sv": "traffic",
    "kor_ctrl_unpack.sv": "traffic",
    "kor_rx_class_store.sv": "traffic",
    "kor_rx_class_buf.sv": "traffic",
    "kor_crc_step.sv": "bringup",
    "kor_retry_tx.sv": "naks",
    "kor_flit_pack.sv": "bringup",
    "kor_flit_unpack.sv": "bringup",
    "kor_retry_rx.sv": "naks",
    "kor_lane_map.sv": "repairtime",
    "kor_ts_gen.sv": "bringup",
    "kor_remap_tx.sv": "bringup",
    "kor_remap_rx.sv": "bringup",
    "kor_lane_monitor.sv": "repairtime",
    "kor_deskew.sv": "bringup",
    "kor_ts_reader.sv": "bringup",
    "kor_rx_train.sv": "bringup",
    "kor_sideband.sv": "repairtime",
    "kor_link_ctrl.sv": "bringup",
    "kor_apb_regs.sv": "regcollide",
    "kor_d2d_adapter.sv": "traffic",
    "kor_tm_ingress.sv": "tm_traffic",
    "kor_tm_admit.sv": "tm_review3",
    "kor_tm_buf_mgr.sv": "tm_traffic",
    "kor_tm_buffer.sv": "tm_traffic",
    "kor_tm_qmgr.sv": "tm_review4",
    "kor_tm_sched.sv": "tm_backlog",
    "kor_tm_read_arb.sv": "tm_traffic",
    "kor_tm_egress.sv": "tm_traffic",
    "kor_tm_apb_counters.sv": "tm_regs",
    "kor_tm_event_counter.sv": "tm_regs",
    "kor_tm_apb_regs.sv": "tm_regs",
    "kor_tm.sv": "tm_traffic",
}

UNIT_BY_FILE = {
    "kor_sat_counter.sv": "registers",
    "kor_apb_regs.sv": "registers",
    "kor_d2d_adapter.sv": "top",
    "kor_crc_step.sv": "flit",
    "kor_flit_pack.sv": "flit",
    "kor_flit_unpack.sv": "flit",
    "kor_retry_tx.sv": "retry",
    "kor_retry_rx.sv": "retry",
    "kor_lane_map.sv": "remap",
    "kor_remap_tx.sv": "remap",
    "kor_remap_rx.sv": "remap",
    "kor_lane_monitor.sv": "monitor",
    "kor_ts_gen.sv": "control",
    "kor_deskew.sv": "control",
    "kor_ts_reader.sv": "control",
    "kor_rx_train.sv": "control",
    "kor_sideband.sv": "control",
    "kor_link_ctrl.sv": "control",
    "kor_tm_ingress.sv": "tm_write",
    "kor_tm_buf_mgr.sv": "tm_write",
    "kor_tm_buffer.sv": "tm_write",
    "kor_tm_admit.sv": "tm_admit",
    "kor_tm_qmgr.sv": "tm_queues",
    "kor_tm_sched.sv": "tm_read",
    "kor_tm_read_arb.sv": "tm_read",
    "kor_tm_egress.sv": "tm_read",
    "kor_tm_apb_counters.sv": "tm_registers",
    "kor_tm_event_counter.sv": "tm_registers",
    "kor_tm_apb_regs.sv": "tm_registers",
    "kor_tm.sv": "tm_top",
}

# Each block's files. The first table was drawn from the adapter, before the traffic manager
# existed, and a draw with --block names the block its lines come from.
BLOCK_FILES = {
    "adapter": re.compile(r"^kor_(?!tm)"),
    "tm": re.compile(r"^kor_tm"),
}

SKIPPED_FILES = re.compile(r"kor_pkg\.sv|kor_tm_pkg\.sv|_if\.sv|_checker\.sv|kor_ram_1rw\.sv|kor_ram_1r1w\.sv")
DECLARATION = re.compile(
    r"^(localparam|parameter|typedef|logic|wire|reg|bit|int|genvar|import|module|endmodule|"
    r"function|endfunction|task|endtask|always_ff|always_comb|always|initial|generate|"
    r"endgenerate|for|end|begin|else$|else begin|unique case|case|endcase|default|return|bind|"
    r"\.|\)|[\w:]+_[te]\s)")
CONTROL_NAME = re.compile(
    r"(state|count|counter|timer|age|settle|pointer|ptr|valid|ready|enable|waiting|pending|busy|"
    r"full|empty|take|start|done|pulse|stall|second|turn|deficit|credit|tokens|"
    r"seen|locked|aligned|found|up|down|run)(_q|_d|_next)?$")
RESET = re.compile(r"^\s*if \(!rst_n\) begin$")
LOGICAL = re.compile(r"&&|\|\||==|!=|[^<]<[^<=]|>=|[^>=]>[^>]|<=|!")
DATA_OP = re.compile(r"\[[^\]]*:[^\]]*\]|<<|>>|\{|\^|~|\?|[+\-*]")


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def split_statement(text):
    """Return (prefix, condition or right-hand side, suffix, shape) of one line, or None."""
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*\()(.*)$", text)
    if match:
        depth = 1
        for index, char in enumerate(match.group(2)):
            depth += {"(": 1, ")": -1}.get(char, 0)
            if depth == 0:
                rest = match.group(2)[index:]
                if re.search(r"begin\s*:", rest):
                    return None
                return match.group(1), match.group(2)[:index], rest, "if"
        return None
    match = re.match(r"^(\s*(?:assign\s+)?[\w.\[\]:+\-*' ]+?\s*(?:<=|=)\s*)(.+?)(;?)$", text)
    if match and not re.match(r"^\s*(?:assign\s+)?[\w.\[\]]+\s*(==|!=)", text):
        return match.group(1), match.group(2), match.group(3), "assign"
    return None


def left_name(prefix):
    name = re.sub(r"^\s*assign\s+", "", prefix)
    name = re.sub(r"\s*(<=|=)\s*$", "", name)
    name = re.sub(r"\[[^\]]*\]", "", name).strip()
    return name.split(".")[-1]


def kind_of(prefix, body, shape):
    if shape == "if":
        return "control"
    if CONTROL_NAME.search(left_name(prefix)):
        return "control"
    if LOGICAL.search(" " + body + " ") and not DATA_OP.search(body):
        return "control"
    if DATA_OP.search(body):
        return "data"
    return None


def slice_shift(body):
    match = re.search(r"\[([^\[\]:]+):([^\[\]:]+)\]", body)
    if match and not match.group(1).rstrip().endswith(("+", "-")):
        high, low = match.group(1).strip(), match.group(2).strip()
        if low.isdigit() and int(low) > 0:
            new_high = str(int(high) - 1) if high.isdigit() else f"{high} - 1"
            return body[:match.start()] + f"[{new_high}:{int(low) - 1}]" + body[match.end():]
        if low == "0":
            new_high = str(int(high) + 1) if high.isdigit() else re.sub(r"\s*-\s*1$", "", high)
            if new_high == high:
                new_high = f"{high} + 1"
            return body[:match.start()] + f"[{new_high}:1]" + body[match.end():]
    match = re.search(r"\[([^\[\]]+?)\s*\+:\s*([^\[\]]+)\]", body)
    if match:
        shifted = f"[{match.group(1)} + 1 +: {match.group(2)}]"
        return body[:match.start()] + shifted + body[match.end():]
    return None


def outside_brackets(body, matches):
    depth = [0]
    for char in body:
        depth.append(depth[-1] + {"[": 1, "]": -1}.get(char, 0))
    return next((match for match in matches if depth[match.start()] == 0), None)


def off_by_one(body):
    unit_step = r"([+-])\s*((?:\w+')?\(1\)|\d*'[bd]1|\b1)\b(?!\s*\)')"
    match = outside_brackets(body, re.finditer(unit_step, body))
    if match:
        sign = "-" if match.group(1) == "+" else "+"
        return body[:match.start()] + f"{sign} {match.group(2)}" + body[match.end():]
    match = outside_brackets(body, re.finditer(r"(==|!=|<=|>=|<|>)\s*(\d+)\b(?!')", body))
    if match:
        return body[:match.start(2)] + str(int(match.group(2)) + 1) + body[match.end(2):]
    return None


def relation_swap(body):
    match = re.search(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", body)
    if not match:
        return None
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
    return body[:match.start()] + swap + body[match.end():]


def drop_or_term(body):
    match = re.search(r"(?<=[\w\)\]])\s*(\|\||\|)\s*(!?[\w.\[\]']+)(?=\s*(\)|;|$|\|))", body)
    if match:
        return body[:match.start()] + body[match.end():]
    return None


def mux_swap(body):
    match = re.search(r"\?\s*([\w.\[\]']+)\s*:\s*([\w.\[\]']+)\s*$", body)
    if match:
        return body[:match.start()] + f"? {match.group(2)} : {match.group(1)}"
    return None


def substitute(pattern, table):
    def apply(body):
        match = re.search(pattern, body)
        if not match:
            return None
        return body[:match.start()] + table[match.group(0)] + body[match.end():]
    return apply


# The fixed fault list, in this order
OPERATORS = [
    ("eq_swap", substitute(r"==|!=", {"==": "!=", "!=": "=="})),
    ("logic_swap", substitute(r"&&|\|\|", {"&&": "||", "||": "&&"})),
    ("invert", lambda body: f"!({body})"),
    ("off_by_one", off_by_one),
    ("relation", relation_swap),
    ("slice_shift", slice_shift),
    ("const_swap", substitute(r"1'b0|1'b1|(?<![\w)])'0|(?<![\w)])'1",
                              {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"})),
    ("drop_or", drop_or_term),
    ("mux_swap", mux_swap),
    ("shift_swap", substitute(r"<<|>>", {"<<": ">>", ">>": "<<"})),
    ("xor_to_or", substitute(r"(?<=[\w\)\]] )\^(?= )", {"^": "|"})),
]


def faults(text, kind):
    prefix, body, suffix, shape = split_statement(text)
    found = []
    for name, operator in OPERATORS:
        if name == "invert" and (kind != "control" or (shape != "if" and not LOGICAL.search(body))):
            continue
        new_body = operator(body)
        if new_body is not None and new_body != body:
            found.append((name, (prefix + new_body + suffix).strip()))
    return found


def candidates(block):
    pool = []
    for path in sorted((ROOT / "rtl").glob("kor_*.sv")):
        if SKIPPED_FILES.search(path.name) or not BLOCK_FILES[block].search(path.name):
            continue
        in_body = False
        for number, raw in enumerate(path.read_text().splitlines(), start=1):
            text = strip_comment(raw)
            if not in_body:
                in_body = re.match(r"^\s*\);\s*$", text) is not None
                continue
            if not text.strip() or DECLARATION.match(text.strip()) or RESET.match(text):
                continue
            shape = split_statement(text)
            if shape is None:
                continue
            kind = kind_of(shape[0], shape[1], shape[3])
            if kind is None or not faults(text, kind):
                continue
            pool.append((path.name, number, kind, raw.strip()))
    return pool


def random_source(folder):
    path = Path(folder) / "random_source"
    with path.open("wb") as stream:
        for block in range(4096):
            stream.write(hashlib.sha256(f"{SEED}:{block}".encode()).digest())
    return path


def shuffled(entries, source):
    keys = [f"{name}:{number}" for name, number, _, _ in entries]
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(keys) + "\n",
                            capture_output=True, text=True, check=True)
    order = {key: entry for key, entry in zip(keys, entries)}
    return [order[key] for key in result.stdout.split()]


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as stream:
        return list(csv.DictReader(stream, delimiter="\t", quoting=csv.QUOTE_NONE, escapechar="\\"))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--control", type=int, help="control lines to add (15 on a new table)")
    parser.add_argument("--data", type=int, help="data-path lines to add (15 on a new table)")
    parser.add_argument("--block", choices=sorted(BLOCK_FILES), default="adapter",
                        help="block whose lines are drawn")
    args = parser.parse_args()

    rows = read_table()
    if args.control is None:
        args.control = 0 if rows else 15
    if args.data is None:
        args.data = 0 if rows else 15
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    with tempfile.TemporaryDirectory() as folder:
        source = random_source(folder)
        pool = candidates(args.block)
        for kind, wanted in (("control", args.control), ("data", args.data)):
            group = [entry for entry in pool if entry[2] == kind]
            for name, number, _, old in shuffled(group, source):
                if wanted == 0:
                    break
                if (f"rtl/{name}", old) in taken:
                    continue
                options = faults(old, kind)
                operator, new = options[next_id % len(options)]
                rows.append({"id": str(next_id), "unit": UNIT_BY_FILE.get(name, "classes"),
                             "file": f"rtl/{name}", "line": str(number), "kind": kind,
                             "run": RUN_BY_FILE[name], "operator": operator, "old": old,
                             "new": new, "waiver": ""})
                taken.add((f"rtl/{name}", old))
                next_id += 1
                wanted -= 1
            if wanted:
                sys.exit(f"too few {kind} lines left to draw")

    with TABLE.open("w", newline="") as stream:
        writer = csv.DictWriter(stream, fieldnames=COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE,
                                escapechar="\\", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
