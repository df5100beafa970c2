#!/usr/bin/env python3
# Lists the tests of a coverage run that add no RTL line, branch point or cover point to the others
import argparse
import collections
import hashlib
import pathlib
import subprocess
import sys


def seconds(path):
    """CPU seconds of a time file (wall, user, system), or 0 without one"""
    try:
        _, user, system = path.read_text().split()
        return float(user) + float(system)
    except (OSError, ValueError):
        return 0.0


def points(folder):
    """The RTL lines, branch points and cover points that a test hit at least once"""
    data = folder / "coverage.dat"
    info = folder / "hits.info"
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(data)], check=True,
                   stdout=subprocess.DEVNULL)
    hit = set()
    source = ""
    for line in info.read_text().splitlines():
        if line.startswith("SF:"):
            source = line[3:]
        elif not source.startswith("rtl/"):
            continue
        elif line.startswith("DA:"):
            number, count = line[3:].split(",")[:2]
            if int(count) > 0:
                hit.add(("line", source, number))
        elif line.startswith("BRDA:"):
            number, block, branch, count = line[5:].split(",")
            if count != "-" and int(count) > 0:
                hit.add(("branch", source, number, block, branch))

    # Cover points as the report reads them: the hierarchy field names the bin
    for line in data.read_text(errors="replace").splitlines():
        if not line.startswith("C "):
            continue
        body, count = line.rsplit(" ", 1)
        fields = body.split("'")[1].split("\x01")
        if "t\x02covergroup" in fields and int(count) > 0:
            hit.add(("cover",) + tuple(field[2:] for field in fields if field.startswith("h\x02")))
    return hit


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=pathlib.Path, help="folder of a finished coverage run")
    args = parser.parse_args()

    rows = [line.split() for line in (args.out / "selected").read_text().splitlines() if line]
    for build in ("small", "large"):
        tests = {}
        models = collections.defaultdict(list)
        for name, row_build, top, lists, *_ in rows:
            if row_build != build:
                continue
            if not (args.out / name / "coverage.dat").exists():
                print(f"{build}: {name} has no coverage data", file=sys.stderr)
                continue
            tests[name] = points(args.out / name)
            key = hashlib.md5(f"{build} {top} {lists}\n".encode()).hexdigest()[:12]
            models[f"{top}-{key}"].append(name)
        hits = collections.Counter()
        for hit in tests.values():
            hits.update(hit)

        # Whole models first, since leaving one out also saves its build, then single tests,
        # the longest first
        left_out = []
        for model in sorted(models, key=lambda m: seconds(args.out / "models" / m / "time"),
                            reverse=True):
            trial = hits.copy()
            for name in models[model]:
                trial.subtract(tests[name])
            if all(trial[hit] > 0 for name in models[model] for hit in tests[name]):
                hits = trial
                left_out += models[model]
                build_time = seconds(args.out / "models" / model / "time")
                print(f"{build}: model {model} adds nothing ({build_time:.0f} s to build)")
        for name in sorted(tests, key=lambda n: seconds(args.out / n / "time"), reverse=True):
            if name not in left_out and all(hits[hit] > 1 for hit in tests[name]):
                hits.subtract(tests[name])
                left_out.append(name)
        for name in left_out:
            print(f"{build}: {name} adds nothing ({seconds(args.out / name / 'time'):.0f} s)")
        kept = sum(1 for count in hits.values() if count > 0)
        print(f"{build}: {len(left_out)} of {len(tests)} tests add nothing, and the others still "
              f"hit all {kept} points")


if __name__ == "__main__":
    sys.exit(main())
