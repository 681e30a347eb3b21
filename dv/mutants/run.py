#!/usr/bin/env python3
# Apply each mutant to a copy of the design and run the test that must catch it

import argparse
import concurrent.futures
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
BUILD = ROOT / os.environ.get("BUILD", "build")
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
EQUIVALENCE = ROOT / "dv" / "mutants" / "equivalence"
JOBS = int(os.environ.get("JOBS", os.cpu_count() or 2))
WALL_LIMIT = 1200
PROOF_LIMIT = 3600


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


def passing_tests():
    path = BUILD / "results" / "test.json"
    if not path.exists():
        return set()
    return {r["name"] for r in json.loads(path.read_text()) if r["state"] == "PASS"}


def known_failures():
    table = {}
    path = ROOT / "dv" / "tests" / "known_failures.txt"
    for line in path.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, _, reason = line.partition(" ")
            table[name] = reason.strip()
    return table


def waivers():
    table = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, _, reason = line.partition(" ")
                table[ident] = reason.strip()
    return table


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


def run_one(row):
    work = BUILD / "mutants" / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in ["rtl", "dv", "sw", "Makefile"]:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, work / item)
        else:
            shutil.copy(source, work / item)

    # Apply the fault to the copy only
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1

    # Follow a line that edits above it have moved, when its text is still unique
    if number >= len(lines) or lines[number].strip() != row["old"]:
        matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "gone", "line no longer matches the table"
        number = matches[0]
    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))

    # An equivalent fault cannot be caught, so a proof settles the row without tests
    proved = prove_equivalent(row, work)
    if proved:
        return row, "equivalent", "proved equivalent by eqy"
    tried = []
    unproved = "eqy found no proof, " if proved is False else ""

    # Every copy shares the product build's compiler cache
    env = dict(os.environ, CCACHE_DIR=str(BUILD / "ccache"))
    for test in row["tests"]:
        if test.startswith("unit_"):
            binary = f"build/unit/{test[len('unit_'):]}/Vtb"
            args = [binary, "+verilator+seed+1", "+verilator+rand+reset+2"]
        else:
            binary = "build/top/Vtb"
            args = [binary, f"+test={test[len('top_'):]}", "+verilator+rand+reset+2", *TOP_ARGS.get(test, [])]
        build = subprocess.run(["make", "-s", "BUILD=build", "JOBS=2", binary], cwd=work,
                               capture_output=True, text=True, env=env)
        if build.returncode != 0:
            (work / f"{test}.build.log").write_text(build.stdout + build.stderr)
            return row, "nobuild", f"does not build for {test}"
        try:
            run = subprocess.run(args, cwd=work, capture_output=True, text=True, timeout=WALL_LIMIT)
            output = run.stdout + run.stderr
            code = run.returncode
        except subprocess.TimeoutExpired as expired:
            output = f"{expired.stdout or ''}{expired.stderr or ''}\nwall-clock limit reached\n"
            code = None
        (work / f"{test}.log").write_text(output)

        # Only the cycle watchdog or a failing check kills, never a crash or the wall clock
        if code not in (None, 0) and re.search(r"TEST FAILED|Assertion failed|%Error: .*(assert|Assertion)", output):
            return row, "killed", f"killed by {test}" + (f" after {', '.join(tried)} passed" if tried else "")
        tried.append(test if code is not None else f"{test} (wall-clock limit)")
    return row, "survived", f"{unproved}{', '.join(tried)} passed"


def main():
    parser = argparse.ArgumentParser(description="Run the mutant table against its tests")
    parser.add_argument("ids", nargs="*", help="rows to run, all when none is given")
    args = parser.parse_args()
    rows = [row for row in load_rows() if not args.ids or row["id"] in args.ids]
    passing = passing_tests()
    waived = waivers()
    known = known_failures()
    # Run each mutant against those of its tests that pass on the product
    runnable = []
    results = []
    for row in rows:
        row["tests"] = [test for test in row["tests"] if test in passing]
        if row["tests"] or (EQUIVALENCE / f"{row['id']}.eqy").exists():
            runnable.append(row)
            continue
        print(f"FAIL   mutant_{row['id']} {row['unit']}: not run, none of {row['test']} passes on the product",
              flush=True)
        results.append({"name": f"mutant_{row['id']}", "state": "FAIL"})
    print(f"running {len(runnable)} mutants", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, JOBS // 2)) as pool:
        for row, state, note in pool.map(run_one, runnable):
            ident = row["id"]
            if state in ("killed", "equivalent"):
                verdict = "PASS"
            elif state == "survived" and ident in waived:
                verdict = "WAIVED"
                note += f", waived: {waived[ident]}"
            elif f"mutant_{ident}" in known:
                verdict = "KNOWN"
                note += f", known issue: {known[f'mutant_{ident}']}"
            else:
                verdict = "FAIL"
            print(f"{verdict:6} mutant_{ident} {row['unit']} {row['file']}:{row['line']} {row['operator']}: {note}",
                  flush=True)
            results.append({"name": f"mutant_{ident}", "state": verdict})
    (BUILD / "results").mkdir(parents=True, exist_ok=True)
    (BUILD / "results" / "mutants.json").write_text(json.dumps(results, indent=1))
    killed = sum(r["state"] == "PASS" for r in results)
    failed = sum(r["state"] == "FAIL" for r in results)
    print(f"mutants: {killed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
