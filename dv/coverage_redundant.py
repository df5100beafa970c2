#!/usr/bin/env python3
# Lists the models and tests of a coverage run that add no RTL line, branch point or cover point
import argparse
import collections
import hashlib
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent


def seconds(path):
    """CPU seconds of a time file (wall, user, system), or 0 without one"""
    try:
        _, user, system = path.read_text().split()
        return float(user) + float(system)
    except (OSError, ValueError):
        return 0.0


def exclusions():
    """(path prefix, first line, last line) of each exclusion, with 0, 0 for a whole path"""
    ranges = []
    for line in (ROOT / "dv" / "coverage_exclude.txt").read_text().splitlines():
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        path, _, lines = line.split()[0].partition(":")
        first, _, last = lines.partition("-") if lines else ("0", "", "0")
        ranges.append((path, int(first), int(last)))
    return ranges


def excluded(ranges, path, line):
    return any(path.startswith(prefix) and (last == 0 or first <= line <= last)
               for prefix, first, last in ranges)


def line_numbers(first, span):
    """The line of a point and those of its statement range, such as 35-41,44"""
    numbers = {first}
    for part in filter(None, span.split(",")):
        low, _, high = part.partition("-")
        numbers.update(range(int(low), int(high or low) + 1))
    return numbers


def points(data, ranges):
    """Points of one test's coverage file, and those it hit. An RTL point is named by its source
    place without its instance, so that the same statement counts as one point in every model,
    and once more with its instance, as the report counts branch points. A line is hit when any
    point on it is, as in the report's info file. Cover points are named by their bin, which the
    report sums over the build's tests."""
    every = set()
    hit = set()
    for text in data.read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        body, count = text.rsplit(" ", 1)
        fields = dict(field.split("\x02", 1) for field in body[3:-1].split("\x01") if field)
        if fields.get("t") == "covergroup":
            names = {("cover", fields["h"])}
        elif fields.get("f", "").startswith("rtl/"):
            path, first = fields["f"], int(fields.get("l", 0))
            names = {("line", path, number) for number in line_numbers(first, fields.get("S", ""))
                     if not excluded(ranges, path, number)}
            if not excluded(ranges, path, first):
                place = (path, first, fields.get("n", "0"), fields.get("o", ""))
                names.add(("point",) + place + (fields.get("page", "").split("/")[0],))
                names.add(("instance",) + place + (fields.get("h", ""),))
        else:
            continue
        every |= names
        if int(count) > 0:
            hit |= names
    return every, hit


def kind(point, branch_lines):
    """Line, branch point or cover point. A place with several points on its line is a branch
    point, as the report counts it."""
    if point[0] == "point":
        return "branch" if point[1:3] in branch_lines else None
    return point[0]


def report(out, names, folder):
    """The report of dv/coverage.sh on some tests of a run, from a folder that links to their
    data and holds their models' time files and programs"""
    shutil.rmtree(folder, ignore_errors=True)
    (folder / "models").mkdir(parents=True)
    rows = [line for line in (out / "selected").read_text().splitlines()
            if line.split() and line.split()[0] in names]
    (folder / "selected").write_text("".join(line + "\n" for line in rows))
    for line in rows:
        name, build, top, lists = line.split()[:4]
        (folder / name).symlink_to((out / name).resolve())
        model = model_name(build, top, lists)
        if not (folder / "models" / model).exists():
            (folder / "models" / model).mkdir()
            shutil.copy(out / "models" / model / "time", folder / "models" / model)
            # The report counts a model as built by its program, so a hard link serves
            os.link(out / "models" / model / f"V{top}", folder / "models" / model / f"V{top}")
    result = subprocess.run([str(ROOT / "dv" / "coverage.sh"), "report", str(folder)], cwd=ROOT,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    return result.returncode, result.stdout


def model_name(build, top, lists):
    """The folder name of dv/coverage.sh for a model"""
    key = f"{build} {top} {lists}\n"
    return f"{top}-{hashlib.md5(key.encode()).hexdigest()[:12]}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=pathlib.Path, help="folder of a finished coverage run")
    parser.add_argument("--no-report", action="store_true",
                        help="skip the report of dv/coverage.sh on the tests that remain")
    args = parser.parse_args()

    ranges = exclusions()
    rows = [line.split() for line in (args.out / "selected").read_text().splitlines() if line]
    status = 0
    remaining = []
    for build in ("small", "large"):
        tests = {}
        models = collections.defaultdict(list)
        for name, row_build, top, lists, *_ in rows:
            if row_build != build:
                continue
            if not (args.out / name / "coverage.dat").exists():
                print(f"{build}: {name} has no coverage data", file=sys.stderr)
                status = 1
                continue
            tests[name] = points(args.out / name / "coverage.dat", ranges)
            models[model_name(build, top, lists)].append(name)
        if not tests:
            continue

        places = collections.defaultdict(set)
        for every, _ in tests.values():
            for point in every:
                if point[0] == "point":
                    places[point[1:3]].add(point)
        branch_lines = {place for place, found in places.items() if len(found) > 1}

        def test_cpu(name):
            return seconds(args.out / name / "time")

        def build_cpu(model):
            return seconds(args.out / "models" / model / "time")

        def cpu(model):
            return build_cpu(model) + sum(test_cpu(name) for name in models[model])

        def counted(found):
            counts = collections.Counter(kind(point, branch_lines) for point in found)
            return counts["line"], counts["branch"], counts["cover"]

        # Points that exactly one model hits, on the whole run
        model_hits = {model: set().union(*(tests[name][1] for name in names))
                      for model, names in models.items()}
        reached = collections.Counter(point for hit in model_hits.values() for point in hit)
        own = {model: {point for point in hit if reached[point] == 1}
               for model, hit in model_hits.items()}

        # Whole models first, the costliest first, then single tests of the models left, the
        # longest first. Each leaves only if the rest still hit every point it hits. A model
        # takes its own instances along, but an instance that a model of the same top level
        # keeps, and every instance of a test's own model, must keep its hits, so that the
        # report loses no branch point of a model that stays.
        hits = collections.Counter(point for _, hit in tests.values() for point in hit)
        carried = collections.Counter(point for model, names in models.items()
                                      for point in set().union(*(tests[name][0] for name in names))
                                      if point[0] == "instance")
        left_out = set()
        dropped_models = set()
        for model in sorted(models, key=lambda model: (-cpu(model), model)):
            trial = hits.copy()
            for name in models[model]:
                trial.subtract(tests[name][1])
            if all(trial[point] > 0 for point in model_hits[model]
                   if point[0] != "instance" or carried[point] > 1):
                for point in set().union(*(tests[name][0] for name in models[model])):
                    if point[0] == "instance":
                        carried[point] -= 1
                hits = trial
                dropped_models.add(model)
                left_out.update(models[model])
        for name in sorted(set(tests) - left_out, key=lambda name: (-test_cpu(name), name)):
            model = next(model for model, names in models.items() if name in names)
            if all(other in left_out for other in models[model] if other != name):
                continue
            if all(hits[point] > 1 for point in tests[name][1]):
                hits.subtract(tests[name][1])
                left_out.add(name)

        print(f"{build} build{'':19} tests  build CPU  tests CPU   own lines  branches  "
              f"cover points")
        for model in sorted(models, key=cpu, reverse=True):
            lines, branches, covers = counted(own[model])
            verdict = "dropped" if model in dropped_models else "kept"
            print(f"{model:32} {len(models[model]):3} {build_cpu(model):8.0f} s "
                  f"{sum(test_cpu(name) for name in models[model]):8.0f} s "
                  f"{lines:9} {branches:9} {covers:9}   {verdict}")
        for model in sorted(dropped_models, key=cpu, reverse=True):
            print(f"{build}: model {model} adds nothing: {' '.join(models[model])}")
        for name in sorted(left_out - set().union(*(models[model] for model in dropped_models)),
                           key=test_cpu, reverse=True):
            print(f"{build}: {name} adds nothing ({test_cpu(name):.0f} s)")
        kept = [name for name in tests if name not in left_out]
        saved = sum(build_cpu(model) for model in dropped_models) + sum(
            test_cpu(name) for name in left_out)
        print(f"{build}: {len(dropped_models)} of {len(models)} models and {len(left_out)} of "
              f"{len(tests)} tests add nothing, {saved:.0f} s of CPU time, and the other "
              f"{len(kept)} tests take {sum(test_cpu(name) for name in kept):.0f} s")
        print()
        remaining += kept

    # The report's own figures of the tests that remain, from this run's data
    if not args.no_report:
        code, text = report(args.out, set(remaining), args.out / "remaining")
        print("Report of the tests that remain:")
        print(text, end="")
        status = status or code
    return status


if __name__ == "__main__":
    sys.exit(main())
