#!/usr/bin/env python3
# ---------------------------------------------------------------------------
# run_tests.py : runs top-level tests and prints the tally
# ---------------------------------------------------------------------------
"""Run the top-level testbench once per (test, seed) and tally the results.

A run passes when the simulator exits 0, prints the testbench's PASS line and
prints no simulator error, so a failed bound assertion fails its run. A
failing run that dv/known_issues.txt lists with its failure text does not
fail the tally when every failure it counts matches that text (known_failure).
With --unit the script judges one failing unit testbench log the same way.
"""
import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time

# Seeds, by readable name
SEEDS = {
    "regs_reset": [("ash", 11)],
    "desc_errors": [("birch", 23)],
    "dense_random": [("cedar", 101), ("elm", 202), ("fir", 303), ("hazel", 404)],
    "dense_target": [("juniper", 7)],
    "reset_mid": [("larch", 59)],
    "act_fill_rate": [("maple", 13)],
    "ring_wrap": [("quartz", 31), ("garnet", 37)],
    "irq_status": [("topaz", 41), ("beryl", 43)],
    "error_log": [("jasper", 47), ("onyx", 53)],
    "queue_meet": [("agate", 67), ("opal", 71)],
    "header_sync": [("mica", 73), ("flint", 79)],
    "bus_errors": [("granite", 41), ("basalt", 43)],
    "timeouts": [("slate", 47), ("chalk", 53)],
    "abort_reads": [("marble", 61), ("gneiss", 67)],
    "edge_shapes": [("feldspar", 89), ("gypsum", 97)],
    "no_hang": [("tuff", 103), ("shale", 107)],
    "fault_last_tile": [("obsidian", 71), ("pumice", 73)],
    "ram_double_errors": [("schist", 79), ("dolomite", 83)],
    "retry_third_failure": [("heron", 131), ("egret", 137)],
    "retry_weight_dbe": [("plover", 139), ("curlew", 149)],
    "retry_stages": [("godwit", 151)],
    "retry_target": [("sanderling", 313)],
    "retry_stream": [("kestrel", 307), ("bittern", 311)],
    "retry_chunks": [("sandpiper", 347), ("whimbrel", 349)],
    "retry_dropped_update": [("turnstone", 353), ("knot", 359)],
    "retry_dropped_first": [("ruff", 379), ("stint", 383)],
    "retry_bound": [("redshank", 367), ("greenshank", 373)],
    "detect_xform_addr": [("minnow", 157), ("roach", 163)],
    "detect_acc_tag": [("tench", 167), ("bream", 173)],
    "detect_decoded": [("dace", 179), ("rudd", 181)],
    "stride_limits": [("kite", 109)],
    "vfill_ready_hold": [("wren", 113), ("finch", 127)],
    "flip_no_hang": [("sedge", 191), ("bulrush", 193)],
    "flip_completion": [("rush", 317), ("reed", 331)],
    "fault_campaign": [("lichen", 113)],
    "detect_fill_overlap": [("perch", 191), ("chub", 193)],
    "detect_swap_skew": [("loach", 197), ("gudgeon", 199)],
    "detect_drain_addr": [("ide", 197), ("zander", 199)],
    "deep_channels": [("wren", 211)],
    "region_bounds": [("heron", 223)],
    "deep_extremes": [("osprey", 227), ("plover", 229)],
    "dim_limits": [("swift", 233)],
    "thin_layers": [("tern", 239), ("avocet", 241)],
    "wide_random": [("curlew", 251), ("dunlin", 257), ("egret", 263), ("godwit", 269),
                    ("lapwing", 271), ("merlin", 277)],
    "rate_c256": [("puffin", 281)],
    "rate_c512": [("shrike", 283)],
    "rate_c2048": [("siskin", 293)],
    "conv1_random": [("alder", 307), ("rowan", 311), ("aspen", 313), ("poplar", 317)],
    "conv1_clean": [("linden", 331), ("hornbeam", 337)],
    "conv1_limits": [("sorrel", 347)],
    "conv1_retry": [("teasel", 349), ("burdock", 353)],
    "conv1_campaign": [("bracken", 359)],
    "conv1_rate": [("yarrow", 367)],
    "sparse_random": [("spruce", 401), ("yew", 409), ("holly", 419), ("sloe", 421)],
    "sparse_dense_equal": [("bilberry", 431), ("cowberry", 433)],
    "sparse_conv1": [("nettle", 439), ("thistle", 443)],
    "sparse_format": [("quince", 449), ("medlar", 457)],
    "sparse_wfmt": [("damson", 461)],
    "sparse_target": [("larkspur", 463), ("foxglove", 467), ("campion", 479)],
    "spad_two_dbe": [("ptarmigan", 509), ("dotterel", 521)],
    "sparse_retry": [("bramble", 487), ("briar", 491)],
    "sparse_reset": [("hawthorn", 499), ("blackthorn", 503)],
    "state_flips": [("gorse", 509), ("broom", 521)],
    "act_refetch_deep": [("heather", 523)],
    "sparse_campaign": [("chanterelle", 509)],
    "sparse_recovery_cost": [("morel", 521)],
    "sparse_head_group": [("puffball", 523), ("inkcap", 541)],
    "sparse_head_repair": [("blewit", 547), ("parasol", 557)],
    "sparse_head_stop": [("oyster", 563), ("shiitake", 569)],
    "sparse_head_deep": [("porcini", 571), ("truffle", 577)],
    "sparse_lane_last": [("cep", 587), ("russula", 593)],
    "sparse_acc_group": [("milkcap", 599), ("amanita", 601)],
    "sparse_wrap": [("bolete", 607)],
    "sparse_space": [("stinkhorn", 613), ("earthstar", 617)],
    "sparse_space_long": [("jellyear", 619)],
    "sparse_conv1_limits": [("enoki", 631)],
    "sparse_unused_slots": [("chickweed", 641), ("groundsel", 643)],
    "slow_memory_deep": [("sluice", 653)],
    "slow_memory_sparse": [("culvert", 659)],
    "timeout_split_write": [("weir", 661), ("flume", 673)],
    "write_owed_stall": [("millrace", 677)],
    "timeout_lower": [("spillway", 683)],
    "timeout_raise": [("penstock", 691)],
}

# Seeds that only make test-long runs, by test
LONG_SEEDS = {
    "dense_random": ["fir", "hazel"],
    "wide_random": ["egret", "godwit", "lapwing", "merlin"],
    "conv1_random": ["aspen", "poplar"],
    "sparse_random": ["holly", "sloe"],
}

ROOT = pathlib.Path(__file__).resolve().parent.parent


def seeds_of(test, kind="ci"):
    """(name, seed) pairs of a test: ci, long or all."""
    long_names = LONG_SEEDS.get(test, ())
    return [(name, seed) for name, seed in SEEDS.get(test, [])
            if kind == "all" or (name in long_names) == (kind == "long")]


# ---------------------------------------------------------------------------
# Known issues
# ---------------------------------------------------------------------------
# A line is "name | reason", or "run | case CASE | reason" for a unit
# testbench run, or "run | fails /REGEX/ | reason" for a top-level run or
# test. Only the last two excuse a failing run.
ENTRY = re.compile(r"(\S+) \| (?:case (.+?)|fails /(.+?)/) \| (.+)")

# A unit FAIL line, less any time or cycle stamp
UNIT_FAIL = re.compile(r"FAIL(?::| cycle \d+:| \d+:)? (.*)")

# Failures that no entry excuses
NEVER_KNOWN = re.compile(r"watchdog\b|further failures not printed|the run checked nothing|"
                         r"\d+ protocol assertions failed")


def known_issues():
    """name -> (kind, what, reason); kind is None, "case" or "fails"."""
    names = {}
    path = ROOT / "dv" / "known_issues.txt"
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = ENTRY.fullmatch(line)
        if match:
            name, case, text, reason = match.groups()
            names[name] = ("case", case, reason) if case else ("fails", re.compile(text), reason)
        else:
            name, _, reason = line.partition("|")
            names[name.strip()] = (None, None, reason.strip())
    return names


def entry_of(known, run, test=None):
    """The entry that may excuse a run: its own, else its test's."""
    return known.get(run) or (known.get(test) if test else None)


def own_end(lines, tally, fatal):
    """(ended by its own $fatal, other simulator error lines). The testbench's
    $fatal after its tally and the $stop that follows it are its own end."""
    errors = [(n, text) for n, text in enumerate(lines) if "%Error" in text or "%Fatal" in text]
    own = [n for n, text in errors if n > tally and fatal.search(text)][:1]
    own += [n for n, text in errors if own and n > own[0] and text.endswith("Verilog $stop")][:1]
    return bool(own), [text.strip() for n, text in errors if n not in own]


def known_failure(entry, out, code, test, seed_name, seed):
    """(excused, reason) for a failing top-level run. It must end by the
    testbench's $fatal after its tally, with every failure that the tally
    counts printed and matched whole by the entry's text."""
    if not entry or entry[0] != "fails":
        return False, "no failure text listed"
    if "wall-clock time-out" in out or (code is not None and code != 1):
        return False, f"exit code {code}"
    lines = out.splitlines()
    run = f"{test} seed {seed_name} {seed}"
    tally = [n for n, text in enumerate(lines)
             if re.fullmatch(rf"FAIL {re.escape(run)}: \d+ passed, \d+ failed", text)]
    if len(tally) != 1:
        return False, "no tally line"
    failed = int(lines[tally[0]].split()[-2])
    ended, errors = own_end(lines, tally[0], re.compile(rf"%Fatal: .*: {re.escape(run)} failed$"))
    if errors or not ended:
        return False, f"simulator error: {errors[0] if errors else 'no $fatal after the tally'}"
    failures = [m.group(1) for m in map(re.compile(r"\[\d+\] FAIL (.*)").fullmatch, lines) if m]
    if len(failures) != failed:
        return False, f"{failed} failures counted, {len(failures)} printed"
    for text in failures:
        if NEVER_KNOWN.match(text) or not entry[1].fullmatch(text):
            return False, f"unlisted failure: {text}"
    return True, entry[2]


def known_unit_failure(entry, out, code):
    """(excused, reason) for a failing unit testbench run. Every FAIL line
    must carry the listed case ahead of its first colon after any stamp,
    their number must equal the tally's, and a non-zero exit must be the
    testbench's $fatal."""
    if not entry or entry[0] != "case":
        return False, "no case listed"
    lines = out.splitlines()
    tally = [n for n, text in enumerate(lines) if re.fullmatch(r"\d+ passed, \d+ failed", text)]
    if len(tally) != 1:
        return False, "no tally line"
    failed = int(lines[tally[0]].split()[2])
    ended, errors = own_end(lines, tally[0], re.compile(r"%Fatal: "))
    if errors or code != int(ended):
        return False, f"exit code {code}, {errors[0] if errors else 'no simulator error'}"
    failures = [text for text in lines if text.startswith("FAIL")]
    if failed == 0 or len(failures) != failed:
        return False, f"{failed} failures counted, {len(failures)} printed"
    for text in failures:
        match = UNIT_FAIL.fullmatch(text)
        if not match or not match.group(1).startswith(f"{entry[1]}: "):
            return False, f"unlisted failure: {text}"
    return True, f"{failed} failures of case {entry[1]}"


def judge_unit(name, code, log):
    """Exit status of make's run_unit for a unit run that did not pass."""
    excused, reason = known_unit_failure(entry_of(known_issues(), name),
                                         pathlib.Path(log).read_text(errors="replace"), code)
    print(f"KNOWN {name}: {reason}" if excused else f"FAIL {name}: {reason}")
    return 0 if excused else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", nargs=3, metavar=("NAME", "EXIT", "LOG"),
                        help="judge one failing unit testbench run against its known issue")
    parser.add_argument("--bin")
    parser.add_argument("--log-dir")
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--plusarg", action="append", default=[],
                        help="NAME=VALUE passed to every run as +NAME=VALUE")
    parser.add_argument("--seeds", choices=["ci", "long", "all"], default="ci",
                        help="the CI seeds, the seeds of make test-long, or both")
    parser.add_argument("--coverage-dir",
                        help="one coverage file per run (default: the log folder)")
    parser.add_argument("tests", nargs="*")
    args = parser.parse_args()
    if args.unit:
        return judge_unit(args.unit[0], int(args.unit[1]), args.unit[2])
    if not (args.bin and args.log_dir and args.tests):
        parser.error("--bin, --log-dir and at least one test are needed")

    log_dir = pathlib.Path(args.log_dir)
    log_dir.mkdir(parents=True, exist_ok=True)
    cov_dir = pathlib.Path(args.coverage_dir) if args.coverage_dir else log_dir
    cov_dir.mkdir(parents=True, exist_ok=True)
    known = known_issues()
    passed = failed = known_failed = 0

    runs = []
    for test in args.tests:
        if test not in SEEDS:
            print(f"FAIL {test}: no seed list")
            failed += 1
            continue
        runs += [(test, seed_name, seed) for seed_name, seed in seeds_of(test, args.seeds)]

    def simulate(test, seed_name, seed):
        start = time.time()
        coverage = cov_dir / f"{test}.{seed_name}.dat"
        if coverage.exists():
            coverage.unlink()
        cmd = [args.bin, f"+TEST={test}", f"+SEED={seed}", f"+SEED_NAME={seed_name}",
               "+verilator+error+limit+1000", "+verilator+rand+reset+2",
               f"+verilator+seed+{seed}", f"+verilator+coverage+file+{coverage.resolve()}"] + \
            [f"+{arg}" for arg in args.plusarg]
        try:
            proc = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                  timeout=args.timeout, text=True)
            out, code = proc.stdout, proc.returncode
        except subprocess.TimeoutExpired as exc:
            out, code = (exc.stdout or b"").decode(errors="replace") + "\nwall-clock time-out\n", -1
        return out, code, time.time() - start

    # Runs go in parallel and report in the order given
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(simulate, *run) for run in runs]
        for (test, seed_name, seed), future in zip(runs, futures):
            out, code, elapsed = future.result()
            run = f"{test}.{seed_name}"
            log = log_dir / f"{run}.log"
            log.write_text(out)
            errors = sum(1 for line in out.splitlines() if "%Error" in line)
            ok = code == 0 and f"PASS {test}" in out and errors == 0
            if errors:
                print(f"  {run}: {errors} simulator error lines (assertions)")
            for line in out.splitlines():
                if line.startswith("RESULT") or line.startswith("MEASURE"):
                    print(f"  {run}: {line}")
            verdict = "PASS" if ok else "FAIL"
            print(f"{verdict} {run} ({elapsed:.0f} s, log {log})", flush=True)
            if ok:
                passed += 1
                continue
            entry = entry_of(known, run, test)
            excused, reason = known_failure(entry, out, code, test, seed_name, seed)
            if excused:
                known_failed += 1
                print(f"  known issue: {reason}")
                continue
            failed += 1
            if entry:
                print(f"  listed, not excused: {reason}")
            print("\n".join(out.splitlines()[-15:]))

    if known_failed:
        print(f"{known_failed} known issues failed as listed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
