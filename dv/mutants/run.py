#!/usr/bin/env python3
# ---------------------------------------------------------------------------
# run.py : applies each mutant to a copy and runs its test
# ---------------------------------------------------------------------------
"""Run the mutants of dv/mutants/mutants.tsv and tally kills per unit.

Every mutant is applied to its own copy of the tree under the build folder,
never to rtl/. A unit test (unit:<name>) runs through dv/unit/Makefile, a
top-level test (top:<test>) is built by the top Makefile's testbench recipe
and run on every seed that dv/run_tests.py names for the test, stopping at the
first failing seed. A test of the sparse list alone runs on the sparse
build. With --shared, the top-level rows of each build, and the unit rows of
each unit testbench, are written into one copy, each guarded by its row
number, and built once; each row's runs then select it with +MUTANT=<number>,
and the clean runs use +MUTANT=0. The two top-level copies build one after
the other, and a build's runs go on while the next one builds. The clean
tree is built and run first for every test in use; a test that fails on the
clean tree can kill nothing, so its mutants count as failures of the run.
An equivalent row (eqy:<id>) is proved with eqy
and dv/mutants/eqy/<id>.eqy on a clean copy (gold) and a mutated copy (gate);
only a PASS from eqy counts.

A mutant is killed when its test fails, including by the testbench's cycle
watchdog. A build error is no kill (the row leaves the table), and neither is
a wall-clock time-out.
"""
import argparse
import concurrent.futures
import importlib.util
import os
import pathlib
import queue
import re
import shutil
import subprocess
import sys
import threading
import time

sys.dont_write_bytecode = True

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent
COPY_ITEMS = ["Makefile", "rtl", "dv", "include", "syn"]

# Unit testbench targets and the binary each one builds
UNIT_BINARIES = {"secded": "Vtb_secded", "spad_bank": "Vtb_spad_bank", "xform": "Vtb_xform",
                 "cluster": "Vtb_cluster", "spad_sparse": "Vtb_spad_sparse",
                 "sparse_dec": "Vtb_sparse_dec", "cluster_sparse": "Vtb_cluster_sparse"}

# Top-level builds: file list and testbench binary
BUILDS = {"dense": ("rtl/sk_dense.f", "build/tb_dense/Vsk_tb_top"),
          "sparse": ("rtl/sk_sparse.f", "build/tb_sparse/Vsk_tb_top")}

FAIL_LINE = re.compile(r"\bFAIL\b|%Error|%Fatal|watchdog|Assertion failed")


def load_module(name, path):
    spec = importlib.util.spec_from_file_location(name, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


draw = load_module("draw", HERE / "draw.py")


# ---------------------------------------------------------------------------
# Table rows and their lines
# ---------------------------------------------------------------------------
def locate(row, source):
    """(file, line) of the row's old text in the clean tree, or None when the
    line is gone. A line that moved is found by its text, nearest first, in
    its own file and then in the other files of its unit."""
    number = int(row["line"])
    others = [f for pattern in (p.partition("@")[0] for p in draw.UNITS[row["unit"]][0])
              for f in sorted(str(p.relative_to(source)) for p in source.glob(pattern))]
    for path in [row["file"]] + [f for f in others if f != row["file"]]:
        if not (source / path).exists():
            continue
        lines = (source / path).read_text().splitlines()
        if path == row["file"] and 0 < number <= len(lines) and \
                lines[number - 1].strip() == row["old"]:
            return path, number
        hits = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
        if hits:
            return path, min(hits, key=lambda n: abs(n - number))
    return None


def apply_mutant(copy_root, row, where):
    path = copy_root / where[0]
    number = where[1]
    lines = path.read_text().split("\n")
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines))


# ---------------------------------------------------------------------------
# One build for the top-level rows
# ---------------------------------------------------------------------------
# Every top-level row goes into one copy, its line holding both the old and
# the new expression and taking the new one only when the run is given
# +MUTANT=<row number>. The selector is a variable set once at time zero, so
# no expression is folded away and a run sees exactly the row's one-line
# change. +MUTANT=0 runs the clean design.
SELECTOR_FILE = "rtl/sk_mut_pkg.sv"
SELECTOR = """package sk_mut_pkg;
  function automatic int unsigned pick();
    int unsigned id;
    id = 0;
    void'($value$plusargs("MUTANT=%d", id));
    return id;
  endfunction
  int unsigned sel = pick();
endpackage
"""


def guarded_line(row, text):
    """The line with the row's change taken only under its selector value, or
    None when the change does not lie inside one condition or right-hand side."""
    indent = text[:len(text) - len(text.lstrip())]
    new_text = indent + row["new"]
    parsed = draw.parse_line(draw.strip_comments([text])[0])
    if parsed is None or new_text == text:
        return None
    shortest = min(len(text), len(new_text))
    prefix = 0
    while prefix < shortest and text[prefix] == new_text[prefix]:
        prefix += 1
    suffix = 0
    while suffix < shortest - prefix and text[-1 - suffix] == new_text[-1 - suffix]:
        suffix += 1
    delta = len(new_text) - len(text)
    for span in (parsed["rhs"], parsed["cond"]):
        if span is None or not (span[0] <= prefix and len(text) - suffix <= span[1]):
            continue
        old_expr = text[span[0]:span[1]].strip()
        new_expr = new_text[span[0]:span[1] + delta].strip()
        select = f"sk_mut_pkg::sel == {int(row['id'][1:])}"
        return f"{text[:span[0]]}(({select}) ? ({new_expr}) : ({old_expr})){text[span[1]:]}"
    return None


def write_schema(copy_root, located, build=None):
    """Guard every row's line in the copy; return the rows that could not be.
    The selector package joins the build's file list, or for a unit
    testbench is handed to dv/unit/Makefile as MUTANT_FILES."""
    left = []
    by_file = {}
    for row, where in located:
        by_file.setdefault(where[0], []).append((row, where[1]))
    for path, items in by_file.items():
        lines = (copy_root / path).read_text().split("\n")
        for row, number in items:
            text = guarded_line(row, lines[number - 1])
            if text is None:
                left.append((row, (path, number)))
            else:
                lines[number - 1] = text
        (copy_root / path).write_text("\n".join(lines))
    (copy_root / SELECTOR_FILE).write_text(SELECTOR)
    if build is None:
        return left
    file_list = copy_root / BUILDS[build][0]
    entries = file_list.read_text().splitlines()
    at = next(i for i, line in enumerate(entries) if line.startswith("rtl/"))
    entries.insert(at, SELECTOR_FILE)
    file_list.write_text("\n".join(entries) + "\n")
    return left


# ---------------------------------------------------------------------------
# Copies, builds and runs
# ---------------------------------------------------------------------------
class Runner:
    def __init__(self, args):
        self.args = args
        self.source = pathlib.Path(args.source).resolve()
        self.build = pathlib.Path(args.build).resolve()
        self.logs = self.build / "logs"
        self.logs.mkdir(parents=True, exist_ok=True)
        self.slots = queue.Queue()
        for index in range(args.jobs):
            self.slots.put(self.build / f"slot{index}")
        self.lock = threading.Lock()
        self.start = time.time()
        self.baseline = {}
        self.env = dict(os.environ)
        if args.ccache and shutil.which("ccache"):
            self.env["OBJCACHE"] = "ccache"
            self.env.setdefault("CCACHE_DIR", str(self.build / "ccache"))
            # copies differ only in their folder, so paths are hashed relative to it
            self.env["CCACHE_BASEDIR"] = str(self.build)
            # Verilator compiles through a precompiled header
            self.env.setdefault("CCACHE_SLOPPINESS",
                                "pch_defines,time_macros,include_file_mtime,include_file_ctime")
        self.tests = load_module("run_tests", self.source / "dv" / "run_tests.py")
        self.schema_build_s = {}
        lists = subprocess.run(["make", "-s", "--no-print-directory",
                                "--eval=mutant-lists: ; $(info $(TOP_TESTS))$(info $(TOP_TESTS_SPARSE))",
                                "mutant-lists"], cwd=self.source, stdout=subprocess.PIPE,
                               text=True, check=True).stdout.splitlines()
        self.dense_tests = set(lists[0].split())
        self.sparse_tests = set(lists[1].split()) - self.dense_tests

    def build_of(self, test):
        """The build that runs a top-level test: sparse for a test of the sparse list alone."""
        return "sparse" if test in self.sparse_tests else "dense"

    def fresh_copy(self, slot):
        (slot / "build").mkdir(parents=True, exist_ok=True)
        for item in COPY_ITEMS:
            target = slot / item
            if target.is_dir():
                shutil.rmtree(target)
            elif target.exists():
                target.unlink()
            source = self.source / item
            if source.is_dir():
                shutil.copytree(source, target)
            else:
                shutil.copy2(source, target)

    def command(self, cmd, log, cwd, timeout):
        start = time.time()
        with open(log, "w") as handle:
            handle.write("$ " + " ".join(cmd) + "\n")
            handle.flush()
            try:
                proc = subprocess.run(["nice"] + cmd, cwd=cwd, stdout=handle,
                                      stderr=subprocess.STDOUT, env=self.env, timeout=timeout)
                code = proc.returncode
            except subprocess.TimeoutExpired:
                handle.write("\nwall-clock time-out\n")
                code = None
        return code, time.time() - start

    def top_flags(self, slot, jobs):
        """The top Makefile's Verilator flags at the mutant runs' C++ level."""
        proc = subprocess.run(["make", "-s", "--no-print-directory", "BUILD=build",
                               f"JOBS={jobs}", f"CXX_OPT={self.args.opt}",
                               "--eval=mutant-flags: ; $(info $(VL_FLAGS))", "mutant-flags"],
                              cwd=slot, stdout=subprocess.PIPE, text=True, check=True)
        flags = proc.stdout.strip()
        if f"OPT_FAST={self.args.opt}" not in flags:
            raise RuntimeError(f"the top Makefile's flags do not take CXX_OPT: {flags}")
        return flags

    def build_top(self, slot, tag, jobs=2, build="dense"):
        binary = slot / BUILDS[build][1]
        if binary.exists():
            binary.unlink()
        cmd = ["make", "BUILD=build", f"JOBS={jobs}", f"VL_FLAGS={self.top_flags(slot, jobs)}",
               "COV_FLAGS=", BUILDS[build][1]]
        code, seconds = self.command(cmd, self.logs / f"{tag}.build.log", slot,
                                     self.args.build_timeout)
        return (code == 0 and binary.exists()), code is None, seconds, binary

    def run_top(self, slot, binary, test, tag, limits, extra=()):
        """Run every seed of the test; stop at the first failing one."""
        total = 0.0
        seeds = self.tests.SEEDS.get(test)
        if not seeds:
            return "error", f"no seed list for {test}", total, []
        times = []
        for seed_name, seed in seeds:
            log = self.logs / f"{tag}.{test}.{seed_name}.log"
            cmd = [str(binary), f"+TEST={test}", f"+SEED={seed}", f"+SEED_NAME={seed_name}",
                   "+verilator+error+limit+1000", "+verilator+rand+reset+2",
                   f"+verilator+seed+{seed}"] + list(extra)
            limit = limits.get(seed_name, self.args.run_timeout)
            code, seconds = self.command(cmd, log, slot, limit)
            total += seconds
            times.append((seed_name, seconds))
            if code is None:
                return "timeout", f"{test}.{seed_name} ran past {limit:.0f} s", total, times
            text = log.read_text(errors="replace")
            if code != 0 or f"PASS {test}" not in text:
                return "killed", f"{test}.{seed_name}: {first_failure(text, code)}", total, times
        return "survived", "", total, times

    def unit_target(self, slot, name, tag, timeout, jobs=2, select=None, built=False):
        """Build and run one unit testbench. With select, the copy holds the
        selector package and the runs get +MUTANT=<select>; built reruns the
        testbench already built there (VERILATOR=true leaves it as it is)."""
        unit_build = slot / "build" / "unit"
        binary = unit_build / name / UNIT_BINARIES[name]
        if binary.exists() and not built:
            binary.unlink()
        for old in (unit_build / name).glob("*.log") if (unit_build / name).exists() else []:
            old.unlink()
        cmd = ["make", "-C", "dv/unit", name, f"BUILD={unit_build}", f"JOBS={jobs}"]
        if select is not None:
            cmd += [f"MUTANT_FILES={SELECTOR_FILE}", f"MUTANT_ARGS=+MUTANT={select}"]
        if built:
            cmd += ["VERILATOR=true"]
        if built and not binary.exists():
            return "no-build", f"unit {name} has no testbench to rerun", 0.0
        code, seconds = self.command(cmd, self.logs / f"{tag}.unit.log", slot, timeout)
        for log in (unit_build / name).glob("*.log") if select is not None else []:
            shutil.copy2(log, self.logs / f"{tag}.{name}.{log.name}")
        if not binary.exists():
            return ("timeout" if code is None else "no-build"), "", seconds
        if code is None:
            return "timeout", f"unit {name} ran past {timeout:.0f} s", seconds
        if code == 0:
            return "survived", "", seconds
        for log in sorted((unit_build / name).glob("*.log"), key=lambda p: p.stat().st_mtime):
            text = log.read_text(errors="replace")
            if not re.search(r"^\d+ passed, 0 failed", text, re.M):
                return "killed", f"{name}.{log.stem}: {first_failure(text, 1)}", seconds
        return "killed", f"{name}: make exit {code}", seconds

    # -----------------------------------------------------------------------
    # Baseline and mutants
    # -----------------------------------------------------------------------
    def run_baseline(self, group):
        """Clean tree: one unit test, or one top-level build for all top tests."""
        slot = self.slots.get()
        results = {}
        try:
            self.fresh_copy(slot)
            kind, names = group
            if kind == "unit":
                name = names[0]
                status, check, seconds = self.unit_target(slot, name, f"clean.unit.{name}",
                                                          self.args.build_timeout)
                results[f"unit:{name}"] = {"ok": status == "survived", "check": check,
                                           "build": seconds, "run": 0.0, "limits": {}}
            else:
                build = self.build_of(names[0])
                built, _, build_s, binary = self.build_top(slot, f"clean.top.{build}", build=build)
                for name in names:
                    if not built:
                        results[f"top:{name}"] = {"ok": False, "check": "clean tree does not build",
                                                  "build": build_s, "run": 0.0, "limits": {}}
                        continue
                    status, check, run_s, times = self.run_top(slot, binary, name,
                                                               f"clean.top.{build}", {})
                    limits = {seed: max(120.0, self.args.timeout_factor * sec)
                              for seed, sec in times}
                    results[f"top:{name}"] = {"ok": status == "survived", "check": check,
                                              "build": build_s, "run": run_s, "limits": limits}
            for test, result in results.items():
                verdict = "pass" if result["ok"] else "FAIL " + result["check"]
                self.report(f"clean {test}: {verdict} (build {result['build']:.0f} s, "
                            f"run {result['run']:.0f} s)")
            return results
        finally:
            self.slots.put(slot)

    def prove(self, row, where, name):
        config = HERE / "eqy" / f"{name}.eqy"
        work = self.build / "eqy" / row["id"]
        if work.exists():
            shutil.rmtree(work)
        if not config.exists():
            return "error", f"no eqy configuration {name}.eqy", 0.0
        for side in ("gold", "gate"):
            shutil.copytree(self.source / "rtl", work / side / "rtl")
        apply_mutant(work / "gate", row, where)
        shutil.copy2(config, work / config.name)
        code, seconds = self.command(["eqy", "-f", "-j", "2", "-d", "proof", config.name],
                                     self.logs / f"{row['id']}.eqy.log", work,
                                     self.args.build_timeout)
        if code is None:
            return "timeout", f"eqy ran past {self.args.build_timeout:.0f} s", seconds
        if code == 0 and (work / "proof" / "PASS").exists():
            return "proved", "", seconds
        return "unproved", f"eqy exit {code}, log {self.logs / (row['id'] + '.eqy.log')}", seconds

    def run_mutant(self, row, where):
        slot = self.slots.get()
        try:
            kind, name = row["test"].split(":", 1)
            tag = row["id"]
            base = self.baseline.get(row["test"], {})
            if kind != "eqy":
                self.fresh_copy(slot)
                apply_mutant(slot, row, where)
            if kind == "eqy":
                status, check, seconds = self.prove(row, where, name)
                result = (status, check, seconds, 0.0)
            elif kind == "unit":
                limit = max(600.0, self.args.timeout_factor * base.get("build", 600.0))
                status, check, seconds = self.unit_target(slot, name, tag, limit)
                result = (status, check, seconds, 0.0)
            else:
                built, timed_out, build_s, binary = self.build_top(slot, tag,
                                                                   build=self.build_of(name))
                if not built:
                    result = ("timeout" if timed_out else "no-build", "", build_s, 0.0)
                else:
                    status, check, run_s, _ = self.run_top(slot, binary, name, tag,
                                                           base.get("limits", {}))
                    result = (status, check, build_s, run_s)
            self.report(f"{row['id']} {row['unit']:11s} {row['test']:18s} {result[0]:9s} "
                        f"{result[1][:90]} (build {result[2]:.0f} s, run {result[3]:.0f} s)")
            return row, result
        finally:
            self.slots.put(slot)

    def build_schema(self, located, build):
        """Guard the top-level rows of one build in one copy and build it.
        Returns the copy, its binary or None, the guarded rows, and the rows
        left for builds of their own (every row when the shared build fails)."""
        name = "schema" if build == "dense" else f"schema_{build}"
        slot = self.build / name
        self.fresh_copy(slot)
        left = write_schema(slot, located, build)
        left_ids = {row["id"] for row, _ in left}
        guarded = [(row, where) for row, where in located if row["id"] not in left_ids]
        for row, _ in left:
            self.report(f"{row['id']}: change not inside one expression, built on its own")
        if not guarded:
            return name, slot, None, [], left
        built, _, build_s, binary = self.build_top(slot, name, self.args.build_jobs, build)
        self.report(f"shared {build} build of {len(guarded)} top-level rows: "
                    f"{'built' if built else 'failed, every row built on its own'} "
                    f"({build_s:.0f} s)")
        if not built:
            return name, slot, None, [], located
        self.schema_build_s[build] = build_s
        return name, slot, binary, guarded, left

    def run_schema(self, name, slot, binary, guarded):
        """Clean runs under +MUTANT=0, then each row's test under its number."""
        tests = sorted({row["test"].split(":", 1)[1] for row, _ in guarded})
        baseline = {}
        with concurrent.futures.ThreadPoolExecutor(max_workers=self.args.run_jobs) as pool:
            futures = {test: pool.submit(self.run_top, slot, binary, test, f"{name}.clean", {},
                                         ("+MUTANT=0",)) for test in tests}
            for test, future in futures.items():
                status, check, run_s, times = future.result()
                baseline[test] = {"ok": status == "survived", "check": check,
                                  "limits": {seed: max(120.0, self.args.timeout_factor * sec)
                                             for seed, sec in times}}
                verdict = "pass" if status == "survived" else f"FAIL {check}"
                self.report(f"clean top:{test} (+MUTANT=0): {verdict} (run {run_s:.0f} s)")

        def one(row):
            test = row["test"].split(":", 1)[1]
            base = baseline[test]
            if not base["ok"]:
                return row, ("clean-fail", base["check"], 0.0, 0.0)
            status, check, run_s, _ = self.run_top(slot, binary, test, row["id"], base["limits"],
                                                   (f"+MUTANT={int(row['id'][1:])}",))
            self.report(f"{row['id']} {row['unit']:11s} {row['test']:18s} {status:9s} "
                        f"{check[:90]} (shared build, run {run_s:.0f} s)")
            return row, (status, check, 0.0, run_s)

        with concurrent.futures.ThreadPoolExecutor(max_workers=self.args.run_jobs) as pool:
            return list(pool.map(one, [row for row, _ in guarded]))

    def run_top_schemas(self, by_build):
        """The shared top-level builds one after the other, each with every
        compile job; a build's runs start while the next one builds."""
        results, left, pending = [], [], []
        with concurrent.futures.ThreadPoolExecutor(max_workers=1) as runs:
            for build in ("dense", "sparse"):
                if build not in by_build:
                    continue
                name, slot, binary, guarded, rest = self.build_schema(by_build[build], build)
                left += rest
                if binary is not None:
                    pending.append(runs.submit(self.run_schema, name, slot, binary, guarded))
            for future in pending:
                results += future.result()
        return results, left

    def run_unit_schema(self, name, located):
        """One copy of a unit testbench holding all of its guarded rows, built
        once by its clean run (+MUTANT=0); the rows then rerun it in turn."""
        slot = self.build / f"unit_{name}"
        self.fresh_copy(slot)
        left = write_schema(slot, located)
        left_ids = {row["id"] for row, _ in left}
        guarded = [(row, where) for row, where in located if row["id"] not in left_ids]
        for row, _ in left:
            self.report(f"{row['id']}: change not inside one expression, built on its own")
        if not guarded:
            return [], left
        test = f"unit:{name}"
        status, check, seconds = self.unit_target(slot, name, f"unit_{name}.clean",
                                                  self.args.build_timeout,
                                                  self.args.unit_build_jobs, 0)
        if status in ("no-build", "timeout") and not check:
            self.report(f"shared build of unit {name}: failed, every row built on its own "
                        f"({seconds:.0f} s)")
            return [], located
        verdict = "pass" if status == "survived" else f"FAIL {check}"
        self.report(f"clean {test} (+MUTANT=0): {verdict} (build and run {seconds:.0f} s)")
        with self.lock:
            self.baseline[test] = {"ok": status == "survived", "check": check,
                                   "build": seconds, "run": 0.0, "limits": {}}
        if status != "survived":
            return [(row, ("clean-fail", check, 0.0, 0.0)) for row, _ in guarded], left
        limit = max(600.0, self.args.timeout_factor * seconds)
        results = []
        for row, _ in guarded:
            status, check, run_s = self.unit_target(slot, name, row["id"], limit,
                                                    select=int(row["id"][1:]), built=True)
            self.report(f"{row['id']} {row['unit']:11s} {row['test']:18s} {status:9s} "
                        f"{check[:90]} (shared build, run {run_s:.0f} s)")
            results.append((row, (status, check, 0.0, run_s)))
        return results, left

    def run_unit_schemas(self, located):
        by_test = {}
        for row, where in located:
            by_test.setdefault(row["test"].split(":", 1)[1], []).append((row, where))
        results, left = [], []
        with concurrent.futures.ThreadPoolExecutor(max_workers=self.args.unit_jobs) as pool:
            for done, rest in pool.map(lambda item: self.run_unit_schema(*item), by_test.items()):
                results += done
                left += rest
        return results, left

    def report(self, text):
        with self.lock:
            print(f"[{(time.time() - self.start) / 60:5.1f} min] {text}", flush=True)


def first_failure(text, code):
    for line in text.splitlines():
        if FAIL_LINE.search(line) and not line.startswith("$ "):
            line = re.sub(r"^\[\d+\]\s*", "", line.strip())
            return line[:160]
    return f"exit {code}"


# ---------------------------------------------------------------------------
# Main
# ---------------------------------------------------------------------------
def run_own(runner, located):
    """Clean runs of the rows' tests, then every row on its own copy."""
    if not located:
        return []
    tests = sorted({row["test"] for row, _ in located} - set(runner.baseline))
    groups = [("unit", [t.split(":", 1)[1]]) for t in tests if t.startswith("unit:")]
    top = [t.split(":", 1)[1] for t in tests if t.startswith("top:")]
    for build in ("sparse", "dense"):
        names = [t for t in top if runner.build_of(t) == build]
        if names:
            groups.insert(0, ("top", names))
    with concurrent.futures.ThreadPoolExecutor(max_workers=runner.args.jobs) as pool:
        for results in pool.map(runner.run_baseline, groups):
            runner.baseline.update(results)
    for test in tests:
        if test.startswith("eqy:"):
            runner.baseline[test] = {"ok": True, "check": "", "build": 0.0, "run": 0.0,
                                     "limits": {}}
        elif test not in runner.baseline:
            runner.baseline[test] = {"ok": False, "check": "unknown test kind", "build": 0.0,
                                     "run": 0.0, "limits": {}}
    if runner.args.clean_only:
        return []
    results = []
    usable = [(row, n) for row, n in located if runner.baseline[row["test"]]["ok"]]
    with concurrent.futures.ThreadPoolExecutor(max_workers=runner.args.jobs) as pool:
        futures = [pool.submit(runner.run_mutant, row, n) for row, n in usable]
        for future in concurrent.futures.as_completed(futures):
            results.append(future.result())
    for row, _ in located:
        if not runner.baseline[row["test"]]["ok"]:
            results.append((row, ("clean-fail", runner.baseline[row["test"]]["check"], 0.0, 0.0)))
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(HERE / "mutants.tsv"))
    parser.add_argument("--build", default=str(ROOT / "build" / "mut"))
    parser.add_argument("--jobs", type=int, default=3, help="mutants at a time, at most 3")
    parser.add_argument("--units", default="", help="comma-separated units to run")
    parser.add_argument("--ids", default="", help="comma-separated row ids to run")
    parser.add_argument("--kinds", default="", help="comma-separated test kinds: unit, top, eqy")
    parser.add_argument("--opt", default="-O1", help="C++ level of top-level builds")
    parser.add_argument("--no-ccache", dest="ccache", action="store_false")
    parser.add_argument("--shared", action="store_true",
                        help="build the top-level rows once, selected at run time")
    parser.add_argument("--build-jobs", type=int, default=2,
                        help="compile jobs of the shared build")
    parser.add_argument("--run-jobs", type=int, default=2,
                        help="top-level runs at a time on the shared build")
    parser.add_argument("--unit-jobs", type=int, default=1,
                        help="shared unit testbenches built and run at a time")
    parser.add_argument("--unit-build-jobs", type=int, default=2,
                        help="compile jobs of each shared unit testbench build")
    parser.add_argument("--build-timeout", type=float, default=3600.0)
    parser.add_argument("--run-timeout", type=float, default=1800.0)
    parser.add_argument("--timeout-factor", type=float, default=5.0)
    parser.add_argument("--source", default=str(ROOT),
                        help="tree whose copies are mutated (default: this repository)")
    parser.add_argument("--check", action="store_true",
                        help="only check that every row's line is found")
    parser.add_argument("--clean-only", action="store_true",
                        help="only build and run the clean tree for the tests in use")
    args = parser.parse_args()
    args.jobs = max(1, min(args.jobs, 3))

    _, rows = draw.read_table(pathlib.Path(args.table))
    if not rows:
        print("no rows in the table")
        return 1
    if args.units:
        units = set(args.units.split(","))
        rows = [r for r in rows if r["unit"] in units]
    if args.ids:
        ids = set(args.ids.split(","))
        rows = [r for r in rows if r["id"] in ids]
    if args.kinds:
        kinds = set(args.kinds.split(","))
        rows = [r for r in rows if r["test"].split(":", 1)[0] in kinds]
    if not rows:
        print("no rows selected")
        return 1

    waived = [r for r in draw.read_table(pathlib.Path(args.table))[1]
              if r.get("note", "").startswith("waived")]
    if len(waived) > 2:
        print(f"{len(waived)} rows are waived; at most two may be")
        return 1

    located, gone = [], []
    for row in rows:
        where = locate(row, pathlib.Path(args.source).resolve())
        if where is None:
            gone.append(row)
        else:
            located.append((row, where))
            if where != (row["file"], int(row["line"])):
                print(f"{row['id']}: line moved from {row['file']}:{row['line']} "
                      f"to {where[0]}:{where[1]}")
    for row in gone:
        print(f"FAIL {row['id']}: line not found in {row['file']} or its unit; the row "
              f"leaves the table and draw.py --append draws its replacement")
    if args.check:
        for row, where in located:
            print(f"{row['id']} {where[0]}:{where[1]} {row['operator']}")
        print(f"{len(located)} rows found, {len(gone)} not found")
        return 1 if gone else 0

    runner = Runner(args)
    start = time.time()
    if args.clean_only:
        run_own(runner, located)
        return 0 if all(r["ok"] for r in runner.baseline.values()) else 1
    shared = [(row, where) for row, where in located
              if args.shared and row["test"].split(":", 1)[0] in ("top", "unit")]
    shared_ids = {row["id"] for row, _ in shared}
    by_build = {}
    for row, where in shared:
        if row["test"].startswith("top:"):
            by_build.setdefault(runner.build_of(row["test"].split(":", 1)[1]), []).append(
                (row, where))
    unit_rows = [(row, where) for row, where in shared if row["test"].startswith("unit:")]
    phase_start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as side:
        top = side.submit(runner.run_top_schemas, by_build)
        units = side.submit(runner.run_unit_schemas, unit_rows)
        results = run_own(runner, [(row, n) for row, n in located if row["id"] not in shared_ids])
        runner.report(f"rows of their own: {(time.time() - phase_start) / 60:.1f} minutes")
        results_unit, left = units.result()
        runner.report(f"unit testbenches: {(time.time() - phase_start) / 60:.1f} minutes")
        results_top, rest = top.result()
        runner.report(f"top-level builds and runs: {(time.time() - phase_start) / 60:.1f} minutes")
        left += rest
    results += results_unit + results_top + run_own(runner, left)

    # Tally
    order = {row["id"]: i for i, (row, _) in enumerate(located)}
    results.sort(key=lambda item: order[item[0]["id"]])
    out = pathlib.Path(args.build) / "results.tsv"
    with open(out, "w") as handle:
        handle.write("id\tunit\tclass\ttest\tstatus\tcheck\tbuild_s\trun_s\n")
        for row, (status, check, build_s, run_s) in results:
            handle.write(f"{row['id']}\t{row['unit']}\t{row['class']}\t{row['test']}\t{status}\t"
                         f"{check}\t{build_s:.0f}\t{run_s:.0f}\n")

    print("\nunit         rows killed proved survived no-build timeout  minutes")
    failed = bool(gone)
    statuses = ("killed", "proved", "survived", "no-build", "timeout")
    for unit in draw.UNITS:
        mine = [(row, res) for row, res in results if row["unit"] == unit]
        if not mine:
            continue
        count = {s: sum(1 for _, res in mine if res[0] == s) for s in statuses}
        minutes = sum(res[2] + res[3] for _, res in mine) / 60.0
        print(f"{unit:12s} {len(mine):4d} {count['killed']:6d} {count['proved']:6d} "
              f"{count['survived']:8d} {count['no-build']:8d} {count['timeout']:7d} {minutes:8.1f}")
    count = {s: sum(1 for _, res in results if res[0] == s) for s in statuses}
    print(f"{'total':12s} {len(results):4d} {count['killed']:6d} {count['proved']:6d} "
          f"{count['survived']:8d} {count['no-build']:8d} {count['timeout']:7d}")
    for build, seconds in runner.schema_build_s.items():
        print(f"shared top-level {build} build {seconds / 60.0:.1f} minutes")
    for row, (status, check, _, _) in results:
        note = row.get("note", "-")
        if status == "survived" and note.startswith("waived"):
            print(f"{row['id']}: survived, {note}")
        elif status not in ("killed", "proved"):
            failed = True
            print(f"{row['id']}: {status} {check}")
    print(f"results in {out}, {(time.time() - start) / 60:.1f} minutes")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
