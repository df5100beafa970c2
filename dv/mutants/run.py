#!/usr/bin/env python3
# Applies each mutant of table.rst to its own copy of rtl/ and runs the test that must catch it
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/table.rst"
CI_UNITS = ROOT / "dv/mutants/ci_units.txt"
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "result"]
KEPT = ("equivalent", "waived")


def read_table():
    """Rows of every table in the file. Adjacent rows under one id are the lines of one mutant."""
    rows = []
    for number, line in enumerate(TABLE.read_text().splitlines()):
        if line.startswith("   * - "):
            rows.append({"cells": [line[7:]], "lines": [number]})
        elif line.startswith("     - ") and rows:
            rows[-1]["cells"].append(line[7:])
            rows[-1]["lines"].append(number)
    result = []
    for row in rows:
        entry = dict(zip(COLUMNS, (re.sub(r"^``(.*)``$", r"\1", cell) for cell in row["cells"])))
        if entry["id"] == "Id":
            continue
        edit = {key: entry[key] for key in ("file", "line", "old", "new")}
        if result and result[-1]["id"] == entry["id"]:
            result[-1]["edits"].append(edit)
            result[-1]["result_lines"].append(row["lines"][-1])
            continue
        entry["edits"] = [edit]
        entry["result_lines"] = [row["lines"][-1]]
        result.append(entry)
    return result


def strip_comment(text):
    position = text.find("//")
    return (text if position < 0 else text[:position]).strip()


def prepare(folder):
    """Copies rtl/ and links dv/ and tools/ beside it, so every file list resolves to the copy"""
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    for name in ("dv", "tools"):
        (folder / name).symlink_to(os.path.relpath(ROOT / name, folder))


def apply(folder, edit):
    """Replaces the edit's line in the copy; the nearest line with the old text if it has moved"""
    path = folder / edit["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines(keepends=True)
    wanted = int(edit["line"]) - 1
    matches = [n for n, text in enumerate(lines) if strip_comment(text) == edit["old"]]
    if not matches:
        return None
    target = min(matches, key=lambda n: abs(n - wanted))
    indent = re.match(r"\s*", lines[target]).group()
    lines[target] = indent + edit["new"] + "\n"
    path.write_text("".join(lines))
    return target + 1


def run_test(folder, hook, name, stage, timeout):
    """Runs one line of the test list through a simulator hook; returns its exit code or None"""
    output = f"{stage}-{name}"
    environment = dict(os.environ, JOBS="1", TEST_TIMEOUT=str(timeout))
    subprocess.run(["dv/run_tests.sh", "-s", hook, "-o", output, "-n", name], cwd=folder,
                   env=environment, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    code = folder / output / name / "rc"
    return int(code.read_text()) if code.exists() else None


def prove(folder, row):
    """Runs the row's equivalence proof, with gold/ linked to the unchanged RTL"""
    (folder / "gold").symlink_to(os.path.relpath(ROOT / "rtl", folder))
    proof = f"dv/mutants/equiv/{row['id']}.eqy"
    jobs = os.environ.get("JOBS", str(os.cpu_count()))
    result = subprocess.run(["eqy", "-f", "-j", jobs, proof], cwd=folder,
                            stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    return "equivalent" if result.returncode == 0 else "not proved"


def verdict(folder, row, args):
    lines = [apply(folder, edit) for edit in row["edits"]]
    if None in lines:
        return "line gone", None
    built = run_test(folder, args.build_hook, row["test"], "check", args.timeout)
    if built is None:
        return "no test", lines
    if built != 0:
        return "not built", lines
    if row["result"].startswith("equivalent"):
        return prove(folder, row), lines
    code = run_test(folder, args.test_hook, row["test"], "run", args.timeout)
    if code == 0:
        return "survived", lines
    if code == 124:
        return "timed out", lines
    return "killed", lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-hook", required=True, help="compiles one test without running it")
    parser.add_argument("--test-hook", required=True, help="compiles and runs one test")
    parser.add_argument("-o", "--out", default="build/mutants")
    parser.add_argument("--ci", action="store_true", help="only the units and ids of ci_units.txt")
    parser.add_argument("--fill", action="store_true", help="write the results into table.rst")
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock seconds per run")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    started = time.monotonic()
    out = pathlib.Path(args.out).resolve()
    rows = read_table()
    if args.ci:
        # Drawn rows run by unit and the regression rows by id
        listed = {line.split("#")[0].strip() for line in CI_UNITS.read_text().splitlines()}
        rows = [row for row in rows if (row["unit"] if row["id"].startswith("M") else row["id"])
                in listed]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("no mutants selected", file=sys.stderr)
        return 1

    # Every test must pass on the unchanged RTL, or its kills mean nothing. A mutant waits only for
    # the clean run of its own test. The clean runs are queued ahead of every mutant, so each of
    # them has started by the time a mutant waits for it.
    base = out / "base"
    prepare(base)
    tests = sorted({row["test"] for row in rows})
    with concurrent.futures.ThreadPoolExecutor(int(os.environ.get("JOBS", os.cpu_count()))) as pool:
        clean = {name: pool.submit(run_test, base, args.test_hook, name, "run", args.timeout)
                 for name in tests}

        def one(row):
            code = clean[row["test"]].result()
            if code is None:
                return "no test", None
            if code != 0:
                return "test fails unmutated", None
            folder = out / row["id"]
            prepare(folder)
            return verdict(folder, row, args)

        # Proofs take longest, so they start first
        proofs = [row for row in rows if row["result"].startswith("equivalent")]
        others = [row for row in rows if not row["result"].startswith("equivalent")]
        futures = {row["id"]: pool.submit(one, row) for row in proofs + others}
        results = [futures[row["id"]].result() for row in rows]

    failures = 0
    report = []
    for row, (result, lines) in zip(rows, results):
        waived = row["result"].startswith("waived") and result in ("survived", "timed out")
        accepted = result in ("killed", "equivalent") or waived
        failures += not accepted
        moved = [str(now) for edit, now in zip(row["edits"], lines or [])
                 if now != int(edit["line"])]
        moved = f" (now line {', '.join(moved)})" if moved else ""
        note = " (waived)" if waived else "" if accepted else "  <-- not accepted"
        report.append(f"{row['id']:4} {row['unit']:7} {row['test']:18} {result}{moved}{note}")
    names = ["killed", "survived", "not built"]
    names += sorted({result for result, _ in results} - set(names))
    report.append(", ".join(f"{sum(result == name for result, _ in results)} {name}"
                            for name in names)
                  + f" of {len(rows)} mutants in {time.monotonic() - started:.0f} s")
    print("\n".join(report))
    (out / "results.txt").write_text("\n".join(report) + "\n")

    if args.fill:
        lines = TABLE.read_text().splitlines()
        for row, (result, _) in zip(rows, results):
            if not row["result"].startswith(KEPT):
                for number in row["result_lines"]:
                    lines[number] = "     - " + result
        TABLE.write_text("\n".join(lines) + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
