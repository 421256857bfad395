#!/usr/bin/env python3
"""Run every mutant of the table against its test run, each on its own copy of the design."""

import argparse
import csv
import os
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "table.tsv"
COPIED = ("rtl", "dv", "tools")


def read_table():
    with TABLE.open() as stream:
        return list(csv.DictReader(stream, delimiter="\t", quoting=csv.QUOTE_NONE, escapechar="\\"))


def locate(row):
    """Line index of the row's old text: at its line number, else its one other place, else None."""
    lines = (ROOT / row["file"]).read_text().splitlines()
    number = int(row["line"]) - 1
    if number < len(lines) and lines[number].strip() == row["old"]:
        return number
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def mutate(source, target, row, index):
    """Write source to target with the row's new text in place of line index."""
    lines = source.read_text().splitlines(keepends=True)
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))


def prepare(folder, row=None, index=None):
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    for name in COPIED:
        shutil.copytree(ROOT / name, folder / name, ignore=shutil.ignore_patterns("__pycache__"))
    if row is not None:
        mutate(folder / row["file"], folder / row["file"], row, index)


def simulate(folder, run, seed, timeout):
    """Return (verdict, seconds) for one run of the testbench in a prepared copy."""
    build = folder / "build"
    start = time.monotonic()
    command = ["make", "--no-print-directory", "-C", str(folder / "dv"), run,
               f"BUILD={build}", f"SEED={seed}"]
    with open(folder / "make.log", "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", time.monotonic() - start
    seconds = time.monotonic() - start
    sim_log = build / run / "sim.log"
    log_text = sim_log.read_text(errors="replace") if sim_log.exists() else ""
    if "Running tests" not in log_text:
        return "no build", seconds
    results = build / run / "results.xml"
    status_file = build / run / "exit_status"
    status = status_file.read_text().strip() if status_file.exists() else "missing"
    cases = list(ElementTree.parse(results).getroot().iter("testcase")) if results.exists() else []
    failed = any(case.find("failure") is not None or case.find("error") is not None
                 for case in cases)
    if failed or status != "0":
        return "killed", seconds
    if not cases or any(case.find("skipped") is not None for case in cases):
        return "no result", seconds
    return "survived", seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit of one run, s")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--only", nargs="*", help="row ids to run")
    parser.add_argument("--write", nargs=2, metavar=("ID", "FILE"),
                        help="write the mutated file of one row to FILE and run nothing")
    args = parser.parse_args()

    if args.write:
        row = next((row for row in read_table() if row["id"] == args.write[0]), None)
        index = locate(row) if row else None
        if index is None:
            print(f"row {args.write[0]}: no such row or its line is gone")
            return 1
        mutate(ROOT / row["file"], Path(args.write[1]), row, index)
        return 0

    rows = [row for row in read_table() if not args.only or row["id"] in args.only]
    places = {row["id"]: locate(row) for row in rows}
    gone = [row for row in rows if places[row["id"]] is None]
    live = [row for row in rows if places[row["id"]] is not None]
    runs = sorted({row["run"] for row in live})

    # Unmutated copy first, so that every named run is known to pass on the design
    def baseline(run):
        folder = args.build / f"base_{run}"
        prepare(folder)
        return simulate(folder, run, args.seed, args.timeout)

    def mutant(row):
        folder = args.build / f"m{int(row['id']):02d}"
        prepare(folder, row, places[row["id"]])
        return simulate(folder, row["run"], args.seed, args.timeout)

    started = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        base_jobs = {run: pool.submit(baseline, run) for run in runs}
        jobs = {row["id"]: pool.submit(mutant, row) for row in live}
        base = {run: job.result() for run, job in base_jobs.items()}
        verdicts = {key: job.result() for key, job in jobs.items()}
    elapsed = time.monotonic() - started

    report = []
    for row in rows:
        verdict, seconds = verdicts.get(row["id"], ("line gone", 0.0))
        if verdict == "survived" and row["waiver"]:
            verdict = row["waiver"].split(":", 1)[0]
        report.append((row, verdict, seconds))
        place = f"{row['file']}:{row['line']}"
        print(f"{row['id']:>3} {place:<30} {row['run']:<11} {verdict:<10} "
              f"{seconds:6.0f} s  {row['new']}")
    with (args.build / "results.tsv").open("w") as stream:
        stream.write("id\tfile\tline\trun\tverdict\tseconds\n")
        for row, verdict, seconds in report:
            stream.write(f"{row['id']}\t{row['file']}\t{row['line']}\t{row['run']}\t{verdict}\t"
                         f"{seconds:.0f}\n")

    problems = []
    for run, (verdict, seconds) in base.items():
        outcome = "passes" if verdict == "survived" else verdict
        print(f"unmodified design, run {run:<11} {outcome:<10} {seconds:6.0f} s")
        if verdict != "survived":
            problems.append(f"run {run} does not pass on the unmutated design ({verdict})")
    for row, verdict, _ in report:
        if verdict in ("line gone", "no build"):
            problems.append(f"row {row['id']}: {verdict}, so the row leaves the table and a "
                            "later draw adds a replacement")
        elif verdict in ("timeout", "no result"):
            problems.append(f"row {row['id']}: {verdict}, neither killed nor survived")
        elif verdict == "survived":
            problems.append(f"row {row['id']}: survived, and has no new test, equivalence "
                            "note or waiver")
    waived = [row["id"] for row in rows if row["waiver"].startswith("waived")]
    if len(waived) > 2:
        problems.append(f"rows {' '.join(waived)} are waived, and at most two may be")
    killed = sum(1 for _, verdict, _ in report if verdict == "killed")
    survived = sum(1 for _, verdict, _ in report if verdict in ("survived", "waived", "equivalent"))
    print("\n".join(problems))
    print(f"{killed} killed, {survived} survived ({len(gone)} lines gone, "
          f"{elapsed / 60:.1f} minutes on {args.jobs} jobs)")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
