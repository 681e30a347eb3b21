#!/usr/bin/env python3
# Apply each mutant to a copy of the design and run the test that must catch it

import concurrent.futures
import json
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
BUILD = ROOT / os.environ.get("BUILD", "build")
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
JOBS = int(os.environ.get("JOBS", os.cpu_count() or 2))
WALL_LIMIT = 1200


def load_rows():
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        rows.append(dict(zip(["id", "unit", "file", "line", "class", "operator", "old", "new", "test"], fields)))
    return rows


def passing_tests():
    path = BUILD / "results" / "test.json"
    if not path.exists():
        return set()
    return {r["name"] for r in json.loads(path.read_text()) if r["state"] == "PASS"}


def waivers():
    table = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, _, reason = line.partition(" ")
                table[ident] = reason.strip()
    return table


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

    test = row["test"]
    if test.startswith("unit_"):
        unit = test[len("unit_"):]
        binary = f"build/unit/{unit}/Vtb"
        args = [binary, "+verilator+seed+1", "+verilator+rand+reset+2"]
    else:
        binary = "build/top/Vtb"
        args = [binary, f"+test={test[len('top_'):]}", "+verilator+rand+reset+2"]
    # Every copy shares the product build's compiler cache
    env = dict(os.environ, CCACHE_DIR=str(BUILD / "ccache"))
    build = subprocess.run(["make", "-s", "BUILD=build", "JOBS=2", binary], cwd=work,
                           capture_output=True, text=True, env=env)
    if build.returncode != 0:
        return row, "nobuild", "does not build"
    try:
        run = subprocess.run(args, cwd=work, capture_output=True, text=True, timeout=WALL_LIMIT)
    except subprocess.TimeoutExpired:
        return row, "survived", "wall-clock limit reached, not a kill"
    output = run.stdout + run.stderr
    (work / "run.log").write_text(output)
    if run.returncode != 0 and ("TEST FAILED" in output or "Assertion failed" in output or "%Error" in output):
        return row, "killed", "test failed"
    return row, "survived", "test passed"


def main():
    rows = load_rows()
    passing = passing_tests()
    waived = waivers()
    runnable = [r for r in rows if r["test"] in passing]
    for row in rows:
        if row["test"] not in passing:
            print(f"NOT RUN {row['id']} ({row['unit']}): its test {row['test']} does not pass yet", flush=True)
    results = []
    print(f"running {len(runnable)} mutants", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, JOBS // 2)) as pool:
        for row, state, note in pool.map(run_one, runnable):
            ident = row["id"]
            if state == "killed":
                verdict = "PASS"
            elif state == "survived" and ident in waived:
                verdict = "WAIVED"
                note += f", waived: {waived[ident]}"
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
