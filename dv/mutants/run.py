#!/usr/bin/env python3
# Mutant runner

import argparse
import concurrent.futures
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
BUILD = ROOT / os.environ.get("BUILD", "build")
WORK = BUILD / "mutants"
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
EQUIVALENCE = ROOT / "dv" / "mutants" / "equivalence"
JOBS = int(os.environ.get("JOBS", os.cpu_count() or 2))
WALL_LIMIT = 1200
PROOF_LIMIT = 3600
POLL = 5

# Share the cache of the product's own testbench builds, whose flags keep every module
# in its own C++ files, so that a copy recompiles only the files of its faulted module
CACHE = pathlib.Path(os.environ.get("CCACHE_DIR", BUILD / "ccache"))


# Rows whose copies are being built or run, which share the JOBS cores
active_rows = 0
active_lock = threading.Lock()


def log(message):
    print(message, flush=True)


def build_jobs():
    # Give a copy at least half the cores, and the cores that the other running
    # rows leave once fewer run, because a copy keeps its job count to the end of
    # its build and the last rows would otherwise compile with one job on an idle
    # machine. The kernel shares the cores of this session among the copies.
    with active_lock:
        return max(1, JOBS // 2, JOBS // max(1, active_rows))


def load_rows():
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        row = dict(zip(["id", "unit", "file", "line", "class", "operator", "old", "new", "test"], fields))
        row["tests"] = row["test"].split(",")
        rows.append(row)
    return rows


def top_arguments():
    # Seeds and plusargs of each top-level test, as the suite runs it
    table = {}
    for line in (ROOT / "dv" / "tests" / "list.txt").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, *args = line.split()
            table[f"top_{name}"] = args
    return table


TOP_ARGS = top_arguments()


def named_table(path):
    table = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                table[name] = reason.strip()
    return table


def test_states(follow):
    # Take the final test results, or while the test stage runs, those it has recorded so far
    for name, final in [("test.json", True)] + [("test.partial.json", False)] * follow:
        try:
            records = json.loads((BUILD / "results" / name).read_text())
        except (FileNotFoundError, json.JSONDecodeError):
            continue
        return {r["name"]: r["state"] for r in records}, final
    return {}, not follow


def binary_of(test):
    if test.startswith("unit_"):
        return f"build/unit/{test.removeprefix('unit_')}/Vtb"
    if test.startswith("top_dual_"):
        return "build/dual/Vtb"
    return "build/top/Vtb"


def command_of(test):
    binary = binary_of(test)
    if test.startswith("unit_"):
        parts = ROOT / "dv" / "unit" / test.removeprefix("unit_") / "parts"
        if parts.exists():
            return ["bash", "dv/unit/run_parts.sh", binary, parts.read_text().strip()]
        return [binary, "+verilator+seed+1", "+verilator+rand+reset+2"]
    return [binary, f"+test={test.removeprefix('top_')}", "+verilator+rand+reset+2", *TOP_ARGS.get(test, [])]


def copy_design(work):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in ["rtl", "dv", "sw", "Makefile"]:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, work / item)
        else:
            shutil.copy2(source, work / item)


def build(work, binary, jobs):
    # Build one testbench of a copy with the shared cache
    env = dict(os.environ, CCACHE_DIR=str(CACHE), CCACHE_BASEDIR=str(work), CCACHE_NOHASHDIR="1")
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL"):
        env.pop(name, None)
    start = time.monotonic()
    result = subprocess.run(["make", "-s", "BUILD=build", f"JOBS={jobs}", binary],
                            cwd=work, capture_output=True, text=True, env=env)
    return result.returncode == 0, result.stdout + result.stderr, time.monotonic() - start


def fault_line(row):
    # The old text must stand at the row's own line, never found elsewhere
    path = ROOT / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines()
    number = int(row["line"])
    if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    return None


def apply_fault(row, work):
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))


def prove_equivalent(row, work):
    # Compare the product RTL with the faulted copy in eqy, when the row has a configuration
    config = EQUIVALENCE / f"{row['id']}.eqy"
    if not config.exists():
        return None
    proof = work / "eqy"
    proof.mkdir()
    (proof / "gold").symlink_to(ROOT / "rtl")
    (proof / "gate").symlink_to(work / "rtl")
    files = (ROOT / "rtl" / "lmc.f").read_text()
    for side in ("gold", "gate"):
        (proof / f"{side}.f").write_text(re.sub(r"^rtl/", f"{side}/", files, flags=re.M))
    shutil.copy(config, proof / "equivalence.eqy")
    try:
        run = subprocess.run(["eqy", "-j", "2", "-f", "equivalence.eqy"], cwd=proof, capture_output=True,
                             text=True, timeout=PROOF_LIMIT)
        output = run.stdout + run.stderr
    except subprocess.TimeoutExpired as expired:
        output = f"{expired.stdout or ''}{expired.stderr or ''}\nwall-clock limit reached\n"
    (work / "eqy.log").write_text(output)
    return "DONE (PASS, rc=0)" in output


def run_test(work, test):
    # Only the cycle watchdog or a failing check kills, never a crash or the wall clock
    try:
        run = subprocess.run(command_of(test), cwd=work, capture_output=True, text=True, timeout=WALL_LIMIT)
        output, code = run.stdout + run.stderr, run.returncode
    except subprocess.TimeoutExpired as expired:
        output, code = f"{expired.stdout or ''}{expired.stderr or ''}\nwall-clock limit reached\n", None
    (work / f"{test}.log").write_text(output)
    if code not in (None, 0) and re.search(r"TEST FAILED|Assertion failed|%Error: .*(assert|Assertion)", output):
        return "killed"
    return "survived" if code is not None else "wall-clock limit"


def run_row(row, tests):
    # Keep the logs of a copy and drop its builds and proof files, which hold about
    # 360 MB per row and would fill the disk over a whole table
    global active_rows
    work = WORK / row["id"]
    with active_lock:
        active_rows += 1
    try:
        return faulted_run(row, tests, work)
    finally:
        with active_lock:
            active_rows -= 1
        for folder in ("build", "eqy"):
            shutil.rmtree(work / folder, ignore_errors=True)


def faulted_run(row, tests, work):
    start = time.monotonic()
    copy_design(work)
    apply_fault(row, work)

    # An equivalent fault cannot be caught, so a proof settles the row without tests
    proved = prove_equivalent(row, work)
    if proved:
        return row, "equivalent", "proved equivalent by eqy", None, time.monotonic() - start
    unproved = "eqy found no proof, " if proved is False else ""
    tried = []
    for test in tests:
        binary = binary_of(test)
        ok, output, _ = build(work, binary, build_jobs())
        if not ok:
            (work / f"{test}.build.log").write_text(output)
            return row, "nobuild", f"does not build for {test}", None, time.monotonic() - start
        state = run_test(work, test)
        if state == "killed":
            note = f"killed by {test}" + (f" after {', '.join(tried)} passed" if tried else "")
            return row, "killed", note, test, time.monotonic() - start
        tried.append(test if state == "survived" else f"{test} ({state})")
    return row, "survived", f"{unproved}{', '.join(tried)} passed", None, time.monotonic() - start


def cache_summary():
    # The builds use ccache only where it is installed, as the Makefile does
    if shutil.which("ccache") is None:
        log("ccache is not installed, so the copies were built without the shared cache")
        return
    stats = subprocess.run(["ccache", "--print-stats"], env=dict(os.environ, CCACHE_DIR=str(CACHE)),
                           capture_output=True, text=True).stdout
    counts = dict(line.split("\t", 1) for line in stats.splitlines() if "\t" in line)
    hits = sum(int(counts.get(key, 0)) for key in ("direct_cache_hit", "preprocessed_cache_hit"))
    misses = int(counts.get("cache_miss", 0))
    if hits + misses:
        log(f"ccache shared with the test builds: {hits} hits and {misses} misses, "
            f"{100 * hits / (hits + misses):.0f} % hit rate")


def write_tests(found):
    # Name the killing test in the table, changing no other field
    lines = TABLE.read_text().splitlines()
    for position, line in enumerate(lines):
        fields = line.split("\t")
        if fields[0] in found:
            fields[8] = found[fields[0]]
            lines[position] = "\t".join(fields)
    TABLE.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Run the mutant table against its tests")
    parser.add_argument("ids", nargs="*", help="rows to run, all when none is given")
    parser.add_argument("--search", action="store_true",
                        help="try the tests of each row in order until one kills it, instead of its one test")
    parser.add_argument("--tests", help="comma-separated tests to try with --search, instead of the row's own")
    parser.add_argument("--write", action="store_true", help="with --search, name the killing test in the table")
    parser.add_argument("--follow", action="store_true",
                        help="start each row as soon as the test stage that runs beside it reports its test")
    args = parser.parse_args()
    if (args.tests or args.write) and not args.search:
        parser.error("--tests and --write need --search")
    rows = [row for row in load_rows() if not args.ids or row["id"] in args.ids]
    unknown = sorted(set(args.ids) - {row["id"] for row in rows})
    if unknown:
        parser.error(f"no row named {', '.join(unknown)}")
    waived = named_table(WAIVERS)
    known = named_table(ROOT / "dv" / "tests" / "known_failures.txt")
    WORK.mkdir(parents=True, exist_ok=True)

    # Check every row before any build, and fail those that cannot run as they stand
    results = []
    pending = []
    for row in rows:
        tests = args.tests.split(",") if args.tests else row["tests"]
        problem = None
        if fault_line(row) is None:
            problem = f"old text not at {row['file']}:{row['line']}, re-point with draw.py --repoint"
        elif not args.search and len(tests) != 1:
            problem = f"names {len(tests)} tests, choose the killing one with run.py --search --write"
        if problem:
            log(f"FAIL   mutant_{row['id']} {row['unit']}: not run, {problem}")
            results.append({"name": f"mutant_{row['id']}", "state": "FAIL"})
        else:
            pending.append((row, tests))

    def report(row, state, note, killer, elapsed):
        ident = row["id"]
        if killer:
            found[ident] = killer
        if state in ("killed", "equivalent"):
            verdict = "PASS"
        elif state == "survived" and ident in waived:
            verdict = "WAIVED"
            note += f", waived: {waived[ident]}"
        elif state == "survived" and f"mutant_{ident}" in known:
            verdict = "KNOWN"
            note += f", known issue: {known[f'mutant_{ident}']}"
        else:
            verdict = "FAIL"
        log(f"{verdict:6} mutant_{ident} {row['unit']} {row['file']}:{row['line']} {row['operator']}: "
            f"{note} ({elapsed:.0f} s)")
        results.append({"name": f"mutant_{ident}", "state": verdict, "outcome": state})

    # Start each row once its tests have passed on the product, whose builds fill the cache
    found = {}
    running = set()
    log(f"{'waiting for the tests of' if args.follow else 'running'} {len(pending)} mutants")
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, JOBS)) as pool:
        while pending:
            for future in [future for future in running if future.done()]:
                running.remove(future)
                report(*future.result())
            states, final = test_states(args.follow)
            waiting = []

            # Start the rows with an equivalence proof first, since the proofs take longest
            for row, tests in sorted(pending, key=lambda item: not (EQUIVALENCE / f"{item[0]['id']}.eqy").exists()):
                if not final and any(test not in states for test in tests):
                    waiting.append((row, tests))
                    continue
                failing = [test for test in tests if states.get(test) != "PASS"]
                if failing:
                    log(f"FAIL   mutant_{row['id']} {row['unit']}: not run, "
                        f"{', '.join(failing)} does not pass on the product")
                    results.append({"name": f"mutant_{row['id']}", "state": "FAIL"})
                else:
                    running.add(pool.submit(run_row, row, tests))
            pending = waiting
            if pending:
                time.sleep(POLL)
        for future in concurrent.futures.as_completed(running):
            report(*future.result())
    cache_summary()

    if args.search:
        for ident in sorted(found):
            log(f"{ident} {found[ident]}")
        if args.write and found:
            write_tests(found)
            log(f"named the killing test of {len(found)} rows in {TABLE.relative_to(ROOT)}")
        return

    results.sort(key=lambda record: record["name"])
    (BUILD / "results").mkdir(parents=True, exist_ok=True)
    (BUILD / "results" / "mutants.json").write_text(json.dumps(results, indent=1))
    killed = sum(r["state"] == "PASS" for r in results)
    failed = sum(r["state"] == "FAIL" for r in results)

    # Count the rows by how they ended, besides the pass and fail count of the stage
    count = {outcome: sum(r.get("outcome") == outcome and r["state"] == "PASS" for r in results)
             for outcome in ("killed", "equivalent")}
    waived = sum(r["state"] == "WAIVED" for r in results)
    listed = sum(r["state"] == "KNOWN" for r in results)
    log(f"mutants: {len(results)} rows, {count['killed']} killed by their test, {count['equivalent']} proved "
        f"equivalent, {waived} waived, {listed} known survivors, {failed} failed")
    log(f"mutants: {killed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
