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


def rtl_records(info, data):
    """Writes the info file of some coverage data files and yields (source, kind, fields) of its
    RTL lines (DA) and branch points (BRDA)"""
    subprocess.run(["verilator_coverage", "--write-info", str(info)] + [str(path) for path in data],
                   check=True, stdout=subprocess.DEVNULL)
    source = ""
    for line in info.read_text().splitlines():
        if line.startswith("SF:"):
            source = line[3:]
        elif source.startswith("rtl/") and line.startswith(("DA:", "BRDA:")):
            kind, fields = line.split(":", 1)
            yield source, kind, fields.split(",")


def points(folder, model):
    """The RTL lines, branch points and cover points of a test's model, and those it hit. The
    report counts a branch point once per instance, and the instances of a line's branch give
    lines of the same text in the info file, so a branch point is named by its model and its
    place among them."""
    data = folder / "coverage.dat"
    every = set()
    hit = set()
    seen = collections.Counter()
    for source, kind, fields in rtl_records(folder / "hits.info", [data]):
        if kind == "DA":
            point, count = ("line", source, fields[0]), fields[1]
        else:
            number, block, branch, count = fields
            point = ("branch", model, source, number, block, branch)
            seen[point] += 1
            point += (seen[point],)
        every.add(point)
        if count != "-" and int(count) > 0:
            hit.add(point)

    # Cover points as the report reads them: the hierarchy field names the bin
    for line in data.read_text(errors="replace").splitlines():
        if not line.startswith("C "):
            continue
        body, count = line.rsplit(" ", 1)
        fields = body.split("'")[1].split("\x01")
        if "t\x02covergroup" in fields:
            point = ("cover",) + tuple(field[2:] for field in fields if field.startswith("h\x02"))
            every.add(point)
            if int(count) > 0:
                hit.add(point)
    return every, hit


def totals(out, names, build):
    """RTL lines and branch points, hit and in all, of the merged data of some tests"""
    counts = collections.Counter()
    data = [out / name / "coverage.dat" for name in names]
    for _, kind, fields in rtl_records(out / f"redundant_{build}.info", data):
        count = fields[-1 if kind == "BRDA" else 1]
        counts[kind] += 1
        if count != "-" and int(count) > 0:
            counts[kind + " hit"] += 1
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=pathlib.Path, help="folder of a finished coverage run")
    args = parser.parse_args()

    rows = [line.split() for line in (args.out / "selected").read_text().splitlines() if line]
    status = 0
    for build in ("small", "large"):
        tests = {}
        models = collections.defaultdict(list)
        for name, row_build, top, lists, *_ in rows:
            if row_build != build:
                continue
            if not (args.out / name / "coverage.dat").exists():
                print(f"{build}: {name} has no coverage data", file=sys.stderr)
                continue
            key = hashlib.md5(f"{build} {top} {lists}\n".encode()).hexdigest()[:12]
            tests[name] = points(args.out / name, f"{top}-{key}")
            models[f"{top}-{key}"].append(name)
        hits = collections.Counter(point for _, hit in tests.values() for point in hit)

        # Points each model carries, hit or not. A model leaves only if the others carry all of
        # its points, so a model with branch points of its own stays.
        model_points = {model: set().union(*(tests[name][0] for name in names))
                        for model, names in models.items()}
        carried = collections.Counter(point for every in model_points.values() for point in every)

        def cpu(model):
            return seconds(args.out / "models" / model / "time") + sum(
                seconds(args.out / name / "time") for name in models[model])

        # Whole models first, the costliest in build and run time first, then single tests,
        # the longest first
        left_out = []
        for model in sorted(models, key=cpu, reverse=True):
            trial = hits.copy()
            for name in models[model]:
                trial.subtract(tests[name][1])
            if all(trial[hit] > 0 for name in models[model] for hit in tests[name][1]) and all(
                    carried[point] > 1 for point in model_points[model]):
                hits = trial
                carried.subtract(model_points[model])
                left_out += models[model]
                print(f"{build}: model {model} adds nothing ({cpu(model):.0f} s to build and run)")
        for name in sorted(tests, key=lambda n: seconds(args.out / n / "time"), reverse=True):
            if name in left_out or not all(hits[hit] > 1 for hit in tests[name][1]):
                continue
            model = next(m for m in models if name in models[m])
            if all(other in left_out for other in models[model] if other != name):
                if not all(carried[point] > 1 for point in model_points[model]):
                    continue
                carried.subtract(model_points[model])
            hits.subtract(tests[name][1])
            left_out.append(name)
        for name in left_out:
            print(f"{build}: {name} adds nothing ({seconds(args.out / name / 'time'):.0f} s)")
        kept = sum(1 for count in hits.values() if count > 0)
        every = sum(1 for count in carried.values() if count > 0)
        print(f"{build}: {len(left_out)} of {len(tests)} tests add nothing, and the others still "
              f"hit all {kept} points of {every}")

        # The report merges the data of a build, which can count points apart that the tests'
        # own files name alike, so the merged totals decide
        if tests and left_out:
            before = totals(args.out, tests, build)
            after = totals(args.out, [name for name in tests if name not in left_out], build)
            if before != after:
                print(f"{build}: the merged data differ without these tests, lines and branches "
                      f"{dict(before)} against {dict(after)}")
                status = 1

    return status


if __name__ == "__main__":
    sys.exit(main())
