#!/usr/bin/env python3
# ---------------------------------------------------------------------------
# report.py : line, branch and cover-point figures of one build
# ---------------------------------------------------------------------------
"""Merge the coverage files of one build's CI runs and print its figures.

Every run that dv/run_tests.py would start for the given tests must have left
its coverage file. The files are merged with verilator_coverage, and the
points of the build's RTL (the files of its .f list) are counted once per
source position, summed over instances. Line points are statement blocks,
branch points the arms of if and case statements. Exclusions come from
dv/coverage/exclusions.txt. The run fails when a file is missing, a line of
the exclusion list cannot be read, or lines or branches are below the limit.
A run whose log (--log-dir) shows that it failed only as its known issue
lists, and so wrote no file, is named and left out. Cover properties are
listed with their counts and never fail the run.
"""
import argparse
import importlib.util
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
LIMIT = 90.0
FILE_LISTS = {"dense": "rtl/sk_dense.f", "sparse": "rtl/sk_sparse.f"}
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"


def load_run_tests():
    spec = importlib.util.spec_from_file_location("run_tests", ROOT / "dv" / "run_tests.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def read_exclusions(build):
    """(file, first, last, reason) rows for the build; None on a bad line."""
    rows = []
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), start=1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = [f.strip() for f in text.split("|")]
        match = re.fullmatch(r"(rtl/\S+?)(?::(\d+)(?:-(\d+))?)?", fields[0])
        if len(fields) != 3 or not match or fields[1] not in ("dense", "sparse", "both") \
                or not fields[2]:
            print(f"{EXCLUSIONS.name}:{number}: cannot read: {text}")
            return None
        if fields[1] not in (build, "both"):
            continue
        first = int(match.group(2)) if match.group(2) else 1
        last = int(match.group(3)) if match.group(3) else (first if match.group(2) else 1 << 30)
        rows.append((match.group(1), first, last, fields[2]))
    return rows


def read_points(path):
    """Coverage points of a verilator_coverage data file as dicts."""
    points = []
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        body, count = line[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in body.split("\x01")[1:])
        fields["count"] = int(count)
        points.append(fields)
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, choices=sorted(FILE_LISTS))
    parser.add_argument("--dir", required=True, help="folder of the runs' coverage files")
    parser.add_argument("--log-dir", required=True, help="folder of the runs' logs")
    parser.add_argument("--seeds", default="ci", choices=["ci", "long", "all"])
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()

    # Every run's file
    run_tests = load_run_tests()
    folder = pathlib.Path(args.dir)
    known = run_tests.known_issues()
    files, missing, left_out = [], [], []
    for test in args.tests:
        seeds = run_tests.seeds_of(test, args.seeds)
        if not seeds:
            missing.append(f"{test} (no seed list)")
        for seed_name, seed in seeds:
            run = f"{test}.{seed_name}"
            path = folder / f"{run}.dat"
            log = pathlib.Path(args.log_dir) / f"{run}.log"
            if path.exists():
                files.append(path)
            elif log.exists() and run_tests.known_failure(
                    run_tests.entry_of(known, run, test), log.read_text(errors="replace"), None,
                    test, seed_name, seed)[0]:
                # a run that fails as listed ends by $fatal, before its file is written
                left_out.append(run)
            else:
                missing.append(path.name)
    if missing:
        print(f"coverage {args.build}: FAIL, {len(missing)} coverage files missing:")
        for name in missing:
            print(f"  {name}")
        return 1
    if not files:
        print(f"coverage {args.build}: FAIL, no coverage file")
        return 1

    # Merge
    merged = folder / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                   check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(folder / "annotated"),
                    "--annotate-min", "1", str(merged)], check=True, stdout=subprocess.DEVNULL)

    exclusions = read_exclusions(args.build)
    if exclusions is None:
        return 1
    rtl = {line.strip() for line in (ROOT / FILE_LISTS[args.build]).read_text().splitlines()
           if line.strip().startswith("rtl/")}

    # Points per source position, summed over instances
    sums = {}
    users = {}
    for point in read_points(merged):
        kind = point.get("page", "").split("/", 1)[0]
        if kind == "v_user":
            name = f"{pathlib.Path(point.get('f', '?')).name}: {point.get('o', '?')}"
            users[name] = users.get(name, 0) + point["count"]
            continue
        if kind not in ("v_line", "v_branch") or point.get("f") not in rtl:
            continue
        key = (kind, point["f"], int(point["l"]), point.get("n", ""), point.get("o", ""))
        sums[key] = sums.get(key, 0) + point["count"]

    used = set()
    tally = {"v_line": [0, 0, 0], "v_branch": [0, 0, 0]}
    holes = {}
    for (kind, path, line, _, _), count in sums.items():
        rule = next((r for r in exclusions if r[0] == path and r[1] <= line <= r[2]), None)
        if rule:
            used.add(rule)
            tally[kind][2] += 1
            continue
        tally[kind][1] += 1
        if count:
            tally[kind][0] += 1
        else:
            holes[path] = holes.get(path, 0) + 1

    # Figures
    line_pc = percent(*tally["v_line"][:2])
    branch_pc = percent(*tally["v_branch"][:2])
    print(f"coverage {args.build}: {len(files)} runs, lines {tally['v_line'][0]}/"
          f"{tally['v_line'][1]} {line_pc:.1f}%, branches {tally['v_branch'][0]}/"
          f"{tally['v_branch'][1]} {branch_pc:.1f}% (limit {LIMIT:.0f}%), "
          f"{tally['v_line'][2] + tally['v_branch'][2]} points excluded")
    print(f"  uncovered points by file (annotated sources in {folder / 'annotated'}):")
    for path, count in sorted(holes.items(), key=lambda item: -item[1]):
        print(f"    {count:5d}  {path}")
    for rule in exclusions:
        if rule not in used:
            print(f"  exclusion {rule[0]}:{rule[1]} matches no point ({rule[3]})")
    for name in left_out:
        print(f"  left out: {name} (failed as its known issue lists, no coverage file)")

    # Cover properties
    names = sorted(users)
    hit = sum(1 for n in names if users[n])
    print(f"  cover properties: {hit} of {len(names)} hit")
    for name in names:
        print(f"    {users[name]:9d}  {name}{'' if users[name] else '  never hit'}")

    ok = line_pc >= LIMIT and branch_pc >= LIMIT
    print(f"coverage {args.build}: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
