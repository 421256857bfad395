#!/usr/bin/env python3
"""Check that the macro models in this folder match the pins and timing arcs of the Liberty."""

import argparse
import re
import sys
from pathlib import Path

TOKEN = re.compile(r'"[^"]*"|[A-Za-z0-9_.\[\]:!-]+|[(){};,]')


def parse(text: str) -> dict:
    """Liberty groups as {"name", "args", "attrs", "groups"}, enough for pins and timing."""
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S).replace("\\\n", " ")
    tokens = TOKEN.findall(text)
    root = {"name": "", "args": [], "attrs": {}, "groups": []}
    stack = [root]
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token == "}":
            stack.pop()
            index += 1
        elif index + 1 < len(tokens) and tokens[index + 1] == ":":
            value = tokens[index + 2]
            stack[-1]["attrs"][token] = value.strip('"')
            index += 4 if index + 3 < len(tokens) and tokens[index + 3] == ";" else 3
        elif index + 1 < len(tokens) and tokens[index + 1] == "(":
            close = tokens.index(")", index)
            args = [arg.strip('"') for arg in tokens[index + 2:close] if arg != ","]
            if close + 1 < len(tokens) and tokens[close + 1] == "{":
                group = {"name": token, "args": args, "attrs": {}, "groups": []}
                stack[-1]["groups"].append(group)
                stack.append(group)
                index = close + 2
            else:
                index = close + 1
                if index < len(tokens) and tokens[index] == ";":
                    index += 1
        else:
            index += 1
    return root


def children(group: dict, name: str) -> list:
    return [child for child in group["groups"] if child["name"] == name]


def check_macro(macro: str, lib_dir: Path, model_dir: Path) -> list:
    library = parse((lib_dir / f"{macro}.lib").read_text())
    top = library["groups"][0]
    widths = {t["args"][0]: int(t["attrs"]["bit_width"]) for t in children(top, "type")}
    cell = next(c for c in children(top, "cell") if c["args"] == [macro])
    errors = []
    pins = {}
    for pin in children(cell, "pin") + children(cell, "bus"):
        width = widths[pin["attrs"]["bus_type"]] if pin["name"] == "bus" else 1
        pins[pin["args"][0]] = (pin, width)

    # Ports of the model
    model = (model_dir / f"{macro}.sv").read_text()
    ports = {name: (direction, int(msb) + 1 if msb else 1) for direction, msb, name in
             re.findall(r"(input|output)\s+logic\s*(?:\[\s*(\d+)\s*:\s*0\s*\])?\s*(\w+)", model)}
    liberty_ports = {name: (pin["attrs"]["direction"], width) for name, (pin, width) in pins.items()}
    if ports != liberty_ports:
        errors.append(f"ports of the model {ports} differ from the Liberty {liberty_ports}")

    clocks = {name for name, (pin, _) in pins.items() if pin["attrs"].get("clock") == "true"}
    for name, (pin, _) in pins.items():
        arcs = [(t["attrs"].get("timing_type"), t["attrs"].get("related_pin"))
                for t in children(pin, "timing")]
        if name in clocks:
            continue
        if pin["attrs"]["direction"] == "output":
            # Read data changes only at a rising edge of its clock: one edge of latency
            if len(arcs) != 1 or arcs[0][0] != "rising_edge" or arcs[0][1] not in clocks:
                errors.append(f"{name}: output arcs {arcs}, expected one rising_edge from a clock")
            reads = children(pin, "memory_read")
            if len(reads) != 1 or reads[0]["attrs"].get("address") not in pins:
                errors.append(f"{name}: no memory_read with an address pin")
            print(f"{macro}: {name} timed {arcs[0][0] if arcs else 'nothing'} from "
                  f"{arcs[0][1] if arcs else 'no clock'}")
        else:
            # Every input is taken at a rising edge of one clock
            kinds = sorted({kind for kind, _ in arcs})
            related = {clock for _, clock in arcs}
            if kinds != ["hold_rising", "setup_rising"] or len(related) != 1 or not related <= clocks:
                errors.append(f"{name}: input arcs {arcs}, expected setup and hold at a rising "
                              "clock edge")
            for write in children(pin, "memory_write"):
                clock = write["attrs"].get("clocked_on")
                address = write["attrs"].get("address")
                if clock not in clocks or clock not in related or address not in pins:
                    errors.append(f"{name}: memory_write {write['attrs']} does not match its arcs")
                print(f"{macro}: {name} written on {clock}, checked {', '.join(kinds)}")
    return errors


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib-dir", type=Path, required=True)
    parser.add_argument("macros", nargs="+")
    args = parser.parse_args()
    failed = False
    for macro in args.macros:
        for error in check_macro(macro, args.lib_dir, Path(__file__).parent):
            print(f"{macro}: {error}")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
