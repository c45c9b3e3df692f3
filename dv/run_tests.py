#!/usr/bin/env python3
# ---------------------------------------------------------------------------
# run_tests.py : runs top-level tests and prints the tally
# ---------------------------------------------------------------------------
"""Run the top-level testbench once per (test, seed) and tally the results.

A run passes when the simulator exits 0, prints the testbench's PASS line and
prints no simulator error, so a failed bound assertion fails its run.
Runs named in dv/known_issues.txt are reported but do not fail the tally.
"""
import argparse
import concurrent.futures
import pathlib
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


def known_issues():
    names = {}
    path = ROOT / "dv" / "known_issues.txt"
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition("|")
        names[name.strip()] = reason.strip()
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bin", required=True)
    parser.add_argument("--log-dir", required=True)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--plusarg", action="append", default=[],
                        help="NAME=VALUE passed to every run as +NAME=VALUE")
    parser.add_argument("--seeds", choices=["ci", "long", "all"], default="ci",
                        help="the CI seeds, the seeds of make test-long, or both")
    parser.add_argument("--coverage-dir", help="one coverage file per run (default: the log folder)")
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()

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
        for (test, seed_name, _), future in zip(runs, futures):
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
            elif run in known or test in known:
                known_failed += 1
                print(f"  known issue: {known.get(run, known.get(test))}")
            else:
                failed += 1
                print("\n".join(out.splitlines()[-15:]))

    if known_failed:
        print(f"{known_failed} known issues failed as listed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
