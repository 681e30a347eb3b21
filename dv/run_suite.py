#!/usr/bin/env python3
# Check runner for lint, elab, test, formal and mutants

import concurrent.futures
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / os.environ.get("BUILD", "build")
JOBS = int(os.environ.get("JOBS", os.cpu_count() or 2))
RESULTS = BUILD / "results"
BUILD_REL = os.path.relpath(BUILD, ROOT)

# Parameter sets of the shipped builds
SHIPPED_BUILDS = {
    "full": [],
    "reduced": ["-GRD_ENTRIES=16", "-GWR_ENTRIES=16"],
}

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


def run(cmd, log_path, timeout):
    log_path.parent.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    with open(log_path, "w") as handle:
        try:
            proc = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout, shell=isinstance(cmd, str), env=CLEAN_ENV)
            code = proc.returncode
        except subprocess.TimeoutExpired:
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


def unit_tests():
    return sorted(p.name for p in (ROOT / "dv" / "unit").glob("*") if (p / "files.f").exists())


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


def build_top(binary):
    # Build the top-level testbench once, beside the unit checks
    log("building the top-level testbench")
    code, elapsed = run(["make", "-s", f"BUILD={BUILD_REL}", binary], BUILD / "logs" / "test" / "build_top.log", 3600)
    ok = code == 0 and (ROOT / binary).exists()
    log(f"top-level testbench {'built' if ok else 'FAILED to build'} ({elapsed:.0f} s)")
    return ok


def check_test():
    tool("verilator")
    checks = []

    # Build each unit testbench in the slot that then runs it
    for unit in unit_tests():
        binary = f"{BUILD_REL}/unit/{unit}/Vtb"
        checks.append((f"unit_{unit}",
                       f"make -s BUILD={BUILD_REL} {binary} && {binary} +verilator+seed+1 +verilator+rand+reset+2",
                       1500, "TEST PASSED", None))

    # Start every top-level test once its shared binary exists
    tops = top_tests()
    if tops:
        binary = f"{BUILD_REL}/top/Vtb"
        builder = concurrent.futures.ThreadPoolExecutor(max_workers=1)
        built = builder.submit(build_top, binary)
        for name, args in tops:
            checks.append((f"top_{name}", [binary, f"+test={name}", "+verilator+rand+reset+2", *args],
                           900, "TEST PASSED", built))
    return checks


def check_formal():
    tool("sby")
    checks = []
    for sby in sorted((ROOT / "formal").glob("*.sby")):
        checks.append((f"formal_{sby.stem}",
                       ["sby", "-f", "-d", str(BUILD / "formal" / sby.stem), str(sby)], 1800, "DONE (PASS", None))
    return checks


def check_mutants():
    table = ROOT / "dv" / "mutants" / "table.tsv"
    if not table.exists():
        raise SystemExit("missing mutant table")
    return []


def run_mutants():
    # The mutant runner records one result per mutant itself and prints its own count
    record = RESULTS / "mutants.json"
    if record.exists():
        record.unlink()
    code = subprocess.run(["python3", "dv/mutants/run.py"], cwd=ROOT, env=CLEAN_ENV).returncode
    if not record.exists():
        RESULTS.mkdir(parents=True, exist_ok=True)
        record.write_text(json.dumps([{"name": "mutants", "state": "FAIL"}]))
        log("FAIL   mutants: the mutant runner ended without recording results")
        code = code or 1
    return code


def execute(group, checks):
    known = known_failures()
    passed = failed = 0
    records = []

    def one(entry):
        name, cmd, timeout, needle, built = entry
        path = BUILD / "logs" / group / f"{name}.log"
        if built is not None and not built.result():
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text("testbench did not build\n")
            return name, False, 0.0
        code, elapsed = run(cmd, path, timeout)
        text = path.read_text(errors="replace")
        ok = code == 0 and (needle is None or needle in text)
        if ok and re.search(r"TEST FAILED|%Error|ERROR:", text):
            ok = False
        return name, ok, elapsed

    log(f"running {len(checks)} {group} checks")
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, JOBS)) as pool:
        for name, ok, elapsed in pool.map(one, checks):
            if name in known:
                state = "XPASS" if ok else "KNOWN"
                log(f"{state:6} {name} ({elapsed:.0f} s): known issue, {known[name]}")
                records.append({"name": name, "state": state})
                continue
            state = "PASS" if ok else "FAIL"
            passed += ok
            failed += not ok
            log(f"{state:6} {name} ({elapsed:.0f} s)")
            records.append({"name": name, "state": state})
    RESULTS.mkdir(parents=True, exist_ok=True)
    (RESULTS / f"{group}.json").write_text(json.dumps(records, indent=1))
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


def main():
    group = sys.argv[1] if len(sys.argv) > 1 else "test"
    if group == "summary":
        sys.exit(1 if summary(sys.argv[2:] or ["lint", "test", "elab", "mutants"]) else 0)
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
        RESULTS.mkdir(parents=True, exist_ok=True)
        (RESULTS / f"{group}.json").write_text(json.dumps([{"name": group, "state": "FAIL"}]))
        log(f"FAIL   {group}: {reason}")
        log(f"{group}: 0 passed, 1 failed")
        sys.exit(1)
    if group == "mutants":
        sys.exit(1 if run_mutants() else 0)
    if not checks:
        RESULTS.mkdir(parents=True, exist_ok=True)
        (RESULTS / f"{group}.json").write_text(json.dumps([{"name": group, "state": "FAIL"}]))
        log(f"FAIL   {group}: nothing to run")
        sys.exit(1)
    sys.exit(1 if execute(group, checks) else 0)


if __name__ == "__main__":
    main()
