#!/usr/bin/env python3
# Check runner for lint, elab, test, formal and mutants

import concurrent.futures
import json
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / os.environ.get("BUILD", "build")
JOBS = int(os.environ.get("JOBS", os.cpu_count() or 2))
BUILD_JOBS = int(os.environ.get("BUILD_JOBS", JOBS))
RESULTS = BUILD / "results"
FORMAL_TIMEOUT = int(os.environ.get("FORMAL_TIMEOUT", 600))
BUILD_REL = os.path.relpath(BUILD, ROOT)
COVERAGE = BUILD / "cov"
COVERAGE_DATA = COVERAGE / "data"
COVERAGE_TARGET = 90.0
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.vlt"

# Parameter sets of the shipped builds
SHIPPED_BUILDS = {
    "full": [],
    "reduced": ["-GRD_ENTRIES=16", "-GWR_ENTRIES=16"],
}

# Queue depth of the reduced build as the top-level tests read it
REDUCED_ENTRIES = ["+rd_entries=16", "+wr_entries=16"]

# Slang warnings switched off, each with its reason
SLANG_WAIVERS = {
}


def log(message):
    print(message, flush=True)


def known_failures():
    table = {}
    path = ROOT / "dv" / "tests" / "known_failures.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                table[name] = reason.strip()
    return table


# Keep an outer make's job server away from the builds this script starts
CLEAN_ENV = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}


# Each check runs in a session of its own, and the kernel shares the cores between sessions
# first. The top-level testbench build, which every top-level test and most mutants wait
# for, the proofs, whose limit is wall-clock time, and the scheduler unit test, the longest
# check and the one its mutant rows wait for, keep the default weight, and every other
# session gets a lower one. Without autogroup scheduling this changes nothing.
CHECK_NICE = 10
LEAD_CHECKS = {"unit_scheduler"}

# Wall-clock limit of a unit check, build included. The scheduler test needs about 980 s of CPU
# for its run alone, so it gets more room on a shared machine; its cycle watchdog still ends a hang.
UNIT_TIMEOUT = {"scheduler": 2400}


def session_nice(nice):
    def apply():
        try:
            with open("/proc/self/autogroup", "w") as handle:
                handle.write(str(nice))
        except OSError:
            pass
    return apply


def run(cmd, log_path, timeout, nice=CHECK_NICE):
    log_path.parent.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    with open(log_path, "w") as handle:
        # Start each check in its own process group so that a time-out also ends its solvers
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                shell=isinstance(cmd, str), env=CLEAN_ENV, start_new_session=True,
                                preexec_fn=session_nice(nice))
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            handle.write(f"\nTIMEOUT after {timeout} s\n")
            code = -1
    return code, time.monotonic() - start


def tool(name):
    if shutil.which(name) is None:
        raise SystemExit(f"missing tool: {name}")


def rtl_files():
    return ["-f", "rtl/lmc.f"]


def checker_files():
    return ["-f", "rtl/lmc.f", "-f", "rtl/lmc_checkers.f"]


def check_lint():
    tool("verilator")
    tool("slang")
    checks = []
    for build, params in SHIPPED_BUILDS.items():
        checks.append((f"lint_verilator_{build}",
                       ["verilator", "--lint-only", "-Wall", "-Irtl", "rtl/lint_waivers.vlt",
                        *rtl_files(), "--top-module", "lmc_top", *params], None))
        checks.append((f"lint_slang_{build}",
                       ["slang", "--top", "lmc_top", "-Irtl", *SLANG_WAIVERS.keys(),
                        "--error-limit", "50", *rtl_files(), *params], "0 errors, 0 warnings"))
        checks.append((f"lint_checkers_verilator_{build}",
                       ["verilator", "--lint-only", "-Wall", "-Werror-IMPLICIT", "-Irtl", "rtl/lint_waivers.vlt",
                        "rtl/lint_checker_waivers.vlt", *checker_files(), "--top-module", "lmc_top", *params], None))
        checks.append((f"lint_checkers_slang_{build}",
                       ["slang", "--top", "lmc_top", "-Irtl", "-Werror=unused-implicit-net", *SLANG_WAIVERS.keys(),
                        "--error-limit", "50", *checker_files(), *params], "0 errors, 0 warnings"))
    return [(name, cmd, 600, needle, None) for name, cmd, needle in checks]


def check_elab():
    tool("yosys")
    return [("elab_yosys", ["yosys", "-q", "-l", str(BUILD / "elab" / "yosys.log"), "-p",
                            f"script syn/elab.ys; tee -o {BUILD / 'elab' / 'stat.txt'} stat"],
             1200, None, None)]


# Units whose testbench takes longest to build and run, started ahead of the others
LONG_UNITS = ["scheduler", "slot_engine", "cmd_queue"]


def unit_parts(unit):
    # Number of processes that share the phases of a unit testbench
    path = ROOT / "dv" / "unit" / unit / "parts"
    return int(path.read_text().strip()) if path.exists() else 1


def unit_tests():
    units = sorted(p.name for p in (ROOT / "dv" / "unit").glob("*") if (p / "files.f").exists())
    return sorted(units, key=lambda unit: LONG_UNITS.index(unit) if unit in LONG_UNITS else len(LONG_UNITS))


def selected(name):
    # Checks named on the command line, all when none is named
    names = sys.argv[2:]
    return not names or name in names


def top_tests():
    path = ROOT / "dv" / "tests" / "list.txt"
    tests = []
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, *args = line.split()
                tests.append((name, args))
    return tests


def build_top(binary, label="top-level", log_name="build_top.log", group="test", jobs=JOBS, nice=0):
    # Build a top-level testbench once, beside the unit checks
    log(f"building the {label} testbench {binary} with {jobs} jobs")
    code, elapsed = run(["make", "-s", f"BUILD={BUILD_REL}", f"JOBS={jobs}", binary],
                        BUILD / "logs" / group / log_name, 3600, nice=nice)
    ok = code == 0 and (ROOT / binary).exists()
    log(f"{label} testbench {binary} {'built' if ok else 'FAILED to build'} ({elapsed:.0f} s)")
    return ok


def after_build(build, other):
    # Give the result of one build once another has ended as well
    concurrent.futures.wait([other])
    return build.result()


def check_test():
    tool("verilator")
    checks = []

    data_rel = os.path.relpath(COVERAGE_DATA, ROOT)

    # Build each unit testbench in the slot that then runs it. A unit whose folder names a count of
    # parts runs its phases in that many processes side by side, which merge their coverage.
    for unit in unit_tests():
        binary = f"{BUILD_REL}/unit/{unit}/Vtb"
        data = f"{data_rel}/unit_{unit}.dat"
        parts = unit_parts(unit)
        if parts > 1:
            command = f"make -s BUILD={BUILD_REL} {binary} && bash dv/unit/run_parts.sh {binary} {parts} {data}"
        else:
            command = (f"make -s BUILD={BUILD_REL} {binary} && {binary} +verilator+seed+1 +verilator+rand+reset+2"
                       f" +verilator+coverage+file+{data}")
        checks.append((f"unit_{unit}", command, UNIT_TIMEOUT.get(unit, 1500), "TEST PASSED", None))

    # Start every top-level test once its shared binary exists, built only when a test needs it
    tops = [(name, args) for name, args in top_tests() if selected(f"top_{name}")]
    if tops:
        binary = f"{BUILD_REL}/top/Vtb"
        builder = concurrent.futures.ThreadPoolExecutor(max_workers=4)
        built = None
        if any(not name.startswith(("dual_", "reduced_")) for name, _ in tops):
            built = builder.submit(build_top, binary, jobs=BUILD_JOBS)

        # Tests named dual_ run on the two-instance testbench, built beside the first one at the
        # lower weight. It has no counters, since its logic is the same top
        dual_binary = f"{BUILD_REL}/dual/Vtb"
        dual_built = None
        if any(name.startswith("dual_") for name, _ in tops):
            dual_built = builder.submit(build_top, dual_binary, "two-instance", "build_dual.log", nice=CHECK_NICE)

        # Tests named reduced_ run the named test on the testbench of 16 read and 16 write entries,
        # built beside the others at the lower weight. It has no counters either. Its tests start
        # only once the full-size build has ended too, because the proofs in CI wait for the first
        # top-level result so as not to compete with that build
        reduced_binary = f"{BUILD_REL}/reduced/Vtb"
        reduced_built = None
        if any(name.startswith("reduced_") for name, _ in tops):
            reduced_built = builder.submit(build_top, reduced_binary, "reduced", "build_reduced.log", nice=CHECK_NICE)
            if built is not None:
                reduced_built = builder.submit(after_build, reduced_built, built)
        for name, args in tops:
            if name.startswith("dual_"):
                checks.append((f"top_{name}", [dual_binary, f"+test={name}", "+verilator+rand+reset+2", *args],
                               900, "TEST PASSED", dual_built))
            elif name.startswith("reduced_"):
                checks.append((f"top_{name}", [reduced_binary, f"+test={name.removeprefix('reduced_')}",
                                               "+verilator+rand+reset+2", *REDUCED_ENTRIES, *args],
                               900, "TEST PASSED", reduced_built))
            else:
                checks.append((f"top_{name}", [binary, f"+test={name}", "+verilator+rand+reset+2", *args,
                                               f"+verilator+coverage+file+{data_rel}/top_{name}.dat"],
                               900, "TEST PASSED", built))
    return checks


def run_tests(checks):
    # Clear the coverage data of the tests about to run, so that none is left from an older build
    COVERAGE_DATA.mkdir(parents=True, exist_ok=True)
    for name, *_ in checks:
        (COVERAGE_DATA / f"{name}.dat").unlink(missing_ok=True)
    return execute("test", checks)


def formal_kind(sby):
    # Name what a run can conclude from its mode, engine and depth
    text = sby.read_text()
    mode = re.search(r"^mode\s+(\S+)", text, re.M)
    depth = re.search(r"^depth\s+(\d+)", text, re.M)
    engine = re.search(r"^\[engines\]\s*\n\s*(.+)$", text, re.M)
    mode = mode.group(1) if mode else "unknown"
    engine = engine.group(1).strip() if engine else "unknown"
    if mode == "prove":
        return f"proof, {engine}"
    if mode == "bmc":
        return f"bounded, depth {depth.group(1) if depth else 'unknown'}"
    return f"{mode}, depth {depth.group(1) if depth else 'unknown'}"


def check_formal():
    tool("sby")
    checks = []
    # Start the bounded runs first, since they take longest
    runs = sorted((ROOT / "formal").glob("*.sby"), key=lambda sby: (not formal_kind(sby).startswith("bounded"), sby.name))
    for sby in runs:
        log(f"formal_{sby.stem}: {formal_kind(sby)}")
        checks.append((f"formal_{sby.stem}",
                       ["sby", "-f", "-d", str(BUILD / "formal" / sby.stem), str(sby)], FORMAL_TIMEOUT,
                       "DONE (PASS, rc=0)", None))
    return checks


def check_coverage(from_test):
    # Take the figures from the data that the test runs leave, running them first unless a
    # finished test stage of this build is named
    tool("verilator_coverage")
    tool("lcov")
    if not from_test:
        shutil.rmtree(COVERAGE_DATA, ignore_errors=True)
        code = run_tests(check_test())
        log(f"coverage: the test runs ended with {'failures' if code else 'no failure'}")
    record = RESULTS / "test.json"
    if not record.exists():
        raise SystemExit("no test results to take coverage from")
    runs = json.loads(record.read_text())
    if not any(r["name"].startswith(("unit_", "top_")) for r in runs):
        raise SystemExit("the test results hold no test run")
    return runs


def coverage_exclusions():
    # Every exclusion names its files and gives its reason on the same line
    bad = []
    count = 0
    for line in EXCLUSIONS.read_text().splitlines():
        if line.startswith("coverage_off"):
            count += 1
            if not re.match(r'coverage_off\s+-file\s+"[^"]+"(\s+-lines\s+\d+(\s*-\s*\d+)?)?\s+//\s*\S', line):
                bad.append(line)
    for line in bad:
        log(f"exclusion without a file or a reason: {line}")
    return count > 0 and not bad, f"{count} exclusions"


def exclusion_patterns():
    return re.findall(r'^coverage_off\s+-file\s+"([^"]+)"\s+//', EXCLUSIONS.read_text(), re.M)


def coverage_points(path):
    # Read the user cover points of one data file as name and count
    points = {}
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        if fields.get("t") != "user" or ".u_cover" not in fields.get("h", ""):
            continue
        name = fields["o"]
        points[name] = points.get(name, 0) + int(match.group(2))
    return points


def coverage_figures(runs):
    results = []
    ok, note = coverage_exclusions()
    results.append(("coverage_exclusions", ok, note))

    # Every passing run must leave a data file, except those of the two-instance and reduced
    # testbenches, which have no counters. A known failure may stop before it writes one, and its
    # data is merged when it does.
    runs = [r for r in runs if r["name"].startswith(("unit_", "top_"))
            and not r["name"].startswith(("top_dual_", "top_reduced_"))]
    names = {r["name"] for r in runs}
    files = sorted(path for path in COVERAGE_DATA.glob("*.dat") if path.stem in names) if COVERAGE_DATA.exists() else []
    present = {path.stem for path in files}
    passing = [r["name"] for r in runs if r["state"] in ("PASS", "XPASS")]
    missing = [name for name in passing if name not in present]
    failed_runs = len(runs) - len(passing)
    broken = [r["name"] for r in runs if r["state"] == "FAIL"]
    results.append(("coverage_runs", bool(runs) and not broken,
                    f"{len(runs)} test runs" + (f", failed: {', '.join(broken)}" if broken else "")))
    log(f"merging {len(files)} coverage data files of {len(runs)} runs, {failed_runs} of which did not pass")
    results.append(("coverage_data", not missing and len(passing) > 0,
                    f"{len(files)} data files" + (f", none from {', '.join(missing)}" if missing else "")))
    merged = COVERAGE / "merged.dat"
    info = COVERAGE / "merged.info"
    design = COVERAGE / "design.info"
    for stale in (merged, info, design):
        if stale.exists():
            stale.unlink()
    code = 1
    if files:
        code, _ = run(["verilator_coverage", "--write", str(merged), *map(str, files)],
                      BUILD / "logs" / "coverage" / "merge.log", 600)
    if code == 0:
        code, _ = run(["verilator_coverage", "--write-info", str(info), str(merged)],
                      BUILD / "logs" / "coverage" / "info.log", 600)

    # Drop the excluded files again, because cover points still appear as lines
    if code == 0:
        code, _ = run(["lcov", "--remove", str(info), *exclusion_patterns(), "--output-file", str(design),
                       "--rc", "branch_coverage=1", "--ignore-errors", "unused"],
                      BUILD / "logs" / "coverage" / "remove.log", 600)
    summary_log = BUILD / "logs" / "coverage" / "summary.log"
    if code == 0:
        code, _ = run(["lcov", "--summary", str(design), "--rc", "branch_coverage=1"], summary_log, 600)
    text = summary_log.read_text(errors="replace") if code == 0 and summary_log.exists() else ""

    # Take each figure from its own section of the summary
    for kind in ("lines", "branches"):
        match = re.search(rf"^\s*{kind}\.+:\s*([\d.]+)%\s*\((\d+) of (\d+)", text, re.M)
        if match is None:
            log(f"coverage summary has no readable {kind} section")
            results.append((f"coverage_{kind}", False, "no figure"))
            continue
        figure = float(match.group(1))
        note = f"{figure:.1f} % of {match.group(3)}, target {COVERAGE_TARGET:.0f} %"
        log(f"{kind} coverage {note}")
        results.append((f"coverage_{kind}", figure >= COVERAGE_TARGET and int(match.group(3)) > 0, note))

    # Report every cover point by name with the tests that hit it
    hits = {}
    for path in files:
        for name, count in coverage_points(path).items():
            hits.setdefault(name, [])
            if count:
                hits[name].append(path.stem)
    report = COVERAGE / "points.txt"
    with open(report, "w") as handle:
        for name in sorted(hits):
            handle.write(f"{name}\t{' '.join(hits[name]) or '-'}\n")
    log(f"cover point report written to {os.path.relpath(report, ROOT)}")
    if not hits:
        results.append(("cover_points", False, "no cover point in the data"))
    for name in sorted(hits):
        tests = hits[name]
        shown = ", ".join(tests[:4]) + (f" and {len(tests) - 4} more" if len(tests) > 4 else "")
        results.append((f"cover_{name}", bool(tests), f"hit by {shown}" if tests else "not hit"))
    return results


def check_mutants():
    table = ROOT / "dv" / "mutants" / "table.tsv"
    if not table.exists():
        raise SystemExit("missing mutant table")
    return []


def run_mutants(options):
    # The mutant runner records one result per mutant itself and prints its own count
    record = RESULTS / "mutants.json"
    if record.exists():
        record.unlink()
    # Run every mutant copy in one session of its own at the lower weight
    proc = subprocess.Popen(["python3", "dv/mutants/run.py", *options], cwd=ROOT, env=CLEAN_ENV,
                            start_new_session=True, preexec_fn=session_nice(CHECK_NICE))
    try:
        code = proc.wait()
    except KeyboardInterrupt:
        os.killpg(proc.pid, signal.SIGTERM)
        raise
    if not record.exists():
        RESULTS.mkdir(parents=True, exist_ok=True)
        record.write_text(json.dumps([{"name": "mutants", "state": "FAIL"}]))
        log("FAIL   mutants: the mutant runner ended without recording results")
        code = code or 1
    return code


def execute(group, checks, after=None):
    known = known_failures()
    passed = failed = 0
    records = []

    def one(entry):
        name, cmd, timeout, needle, built = entry
        path = BUILD / "logs" / group / f"{name}.log"
        if built is not None and not built.result():
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text("testbench did not build\n")
            return name, False, "0 s"
        code, elapsed = run(cmd, path, timeout, nice=0 if group == "formal" or name in LEAD_CHECKS else CHECK_NICE)
        text = path.read_text(errors="replace")
        ok = code == 0 and (needle is None or needle in text)
        if ok and re.search(r"TEST FAILED|%Error|ERROR:", text):
            ok = False
        return name, ok, f"{elapsed:.0f} s"

    def record(name, ok, note):
        nonlocal passed, failed
        reason = known.get(name) or known.get(name.removeprefix("cov_"))
        if reason is not None:
            state = "XPASS" if ok else "KNOWN"
            log(f"{state:6} {name} ({note}): known issue, {reason}")
        else:
            state = "PASS" if ok else "FAIL"
            passed += ok
            failed += not ok
            log(f"{state:6} {name} ({note})")
        records.append({"name": name, "state": state})

    def publish(name):
        # Replace the file whole, so that a reader beside this run never sees half of it
        RESULTS.mkdir(parents=True, exist_ok=True)
        scratch = RESULTS / f".{name}"
        scratch.write_text(json.dumps(records, indent=1))
        os.replace(scratch, RESULTS / name)

    # Start a check only when a slot is free, those on a finished shared testbench first, and
    # record each check as it ends, so that the mutants can start on the tests that passed
    (RESULTS / f"{group}.json").unlink(missing_ok=True)
    log(f"running {len(checks)} {group} checks")
    pending = list(checks)
    running = set()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, JOBS)) as pool:
        while pending or running:
            ready = [check for check in pending if check[4] is None or check[4].done()]
            ready.sort(key=lambda check: check[4] is None)
            for check in ready[:max(1, JOBS) - len(running)]:
                pending.remove(check)
                running.add(pool.submit(one, check))
            done, running = concurrent.futures.wait(running, timeout=1,
                                                    return_when=concurrent.futures.FIRST_COMPLETED)
            if not done and not running:
                time.sleep(1)
            for future in done:
                record(*future.result())
                publish(f"{group}.partial.json")
    if after is not None:
        for name, ok, note in after(records):
            record(name, ok, note)
    publish(f"{group}.json")
    (RESULTS / f"{group}.partial.json").unlink(missing_ok=True)
    log(f"{group}: {passed} passed, {failed} failed")
    return failed


def summary(groups):
    # A group named on the command line that left no record counts as one failure
    passed = failed = 0
    for group in groups:
        path = RESULTS / f"{group}.json"
        if not path.exists():
            print(f"FAIL   {group}: no results recorded")
            failed += 1
            continue
        for record in json.loads(path.read_text()):
            passed += record["state"] == "PASS"
            failed += record["state"] == "FAIL"
    print(f"{passed} passed, {failed} failed")
    return failed


def fail_group(group, reason):
    # Record a group that could not start as one failure
    RESULTS.mkdir(parents=True, exist_ok=True)
    (RESULTS / f"{group}.json").write_text(json.dumps([{"name": group, "state": "FAIL"}]))
    log(f"FAIL   {group}: {reason}")
    log(f"{group}: 0 passed, 1 failed")
    sys.exit(1)


def main():
    group = sys.argv[1] if len(sys.argv) > 1 else "test"
    if group == "summary":
        sys.exit(1 if summary(sys.argv[2:] or ["lint", "test", "elab", "coverage", "mutants", "formal"]) else 0)
    if group == "coverage":
        try:
            runs = check_coverage("--from-test" in sys.argv[2:])
        except SystemExit as reason:
            fail_group("coverage", reason)
        sys.exit(1 if execute("coverage", [], lambda records: coverage_figures(runs)) else 0)
    makers = {
        "lint": check_lint,
        "elab": check_elab,
        "test": check_test,
        "formal": check_formal,
        "mutants": check_mutants,
    }
    try:
        checks = makers[group]()
    except SystemExit as reason:
        fail_group(group, reason)
    if group == "mutants":
        sys.exit(1 if run_mutants(sys.argv[2:]) else 0)

    # Run only the named checks, when some are named
    names = sys.argv[2:]
    if names:
        unknown = sorted(set(names) - {check[0] for check in checks})
        if unknown:
            log(f"FAIL   {group}: no check named {', '.join(unknown)}")
            sys.exit(1)
        checks = [check for check in checks if check[0] in names]
    if not checks:
        RESULTS.mkdir(parents=True, exist_ok=True)
        (RESULTS / f"{group}.json").write_text(json.dumps([{"name": group, "state": "FAIL"}]))
        log(f"FAIL   {group}: nothing to run")
        sys.exit(1)
    sys.exit(1 if (run_tests(checks) if group == "test" else execute(group, checks)) else 0)


if __name__ == "__main__":
    main()
