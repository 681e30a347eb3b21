#!/usr/bin/env python3
"""Check that every port of the Loimaa-MC blocks has a timing budget."""

import argparse
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUDGETS = ROOT / "syn" / "budgets.tcl"
LISTS = ["synth_units", "full_units", "reduced_units", "pnr_units"]


class CheckError(Exception):
    pass


def nickname(name, params):
    return "_".join([name] + params.split())


def run_blocks():
    """Read every block that syn/run builds, in the order of its lists."""
    text = (ROOT / "syn" / "run").read_text()
    blocks = []
    for array in LISTS:
        body = re.search(rf"^{array}=\(\n(.*?)^\)", text, re.S | re.M)
        if not body:
            raise CheckError(f"no {array} list in syn/run")
        for entry in re.findall(r'^\s*"([^"]+)"', body.group(1), re.M):
            name, _, params = entry.partition(" ")
            if (name, params) not in blocks:
                blocks.append((name, params))
    return blocks


def elaborate(name, params):
    """Elaborate one block as the flow reads it and return its ports."""
    files = [line.strip() for line in (ROOT / "rtl" / "lmc.f").read_text().splitlines()
             if line.strip() and not line.lstrip().startswith("#")]
    words = params.split()
    overrides = " ".join(f"-G {words[i]}={words[i + 1]}" for i in range(0, len(words) - 1, 2))
    with tempfile.TemporaryDirectory() as folder:
        listing = Path(folder) / "ports.txt"
        script = (f"read_slang -D SYNTHESIS --compat=vcs --ignore-assertions --top {name} "
                  f"{overrides} -I rtl {' '.join(files)}; tee -q -o {listing} portlist {name}")
        result = subprocess.run(["yosys", "-q", "-p", script], cwd=ROOT, capture_output=True,
                                text=True)
        if result.returncode != 0 or not listing.is_file():
            lines = (result.stdout + result.stderr).strip().splitlines()[-5:]
            raise CheckError(f"{nickname(name, params)}: elaboration failed\n  "
                             + "\n  ".join(lines))
        ports = []
        for line in listing.read_text().splitlines():
            match = re.match(r"^(input|output|inout) \[(\d+):(\d+)\] (\S+)$", line)
            if match:
                direction, high, low, port = match.groups()
                ports.append((direction, port, abs(int(high) - int(low)) + 1))
    if not ports:
        raise CheckError(f"{nickname(name, params)}: no ports found")
    return ports


def classify(names):
    """Ask the budget table for the rules of each port name."""
    script = f"source {{{BUDGETS}}}\n"
    script += "foreach name {" + " ".join(names) + "} { puts \"$name [port_rules $name]\" }\n"
    script += "puts \"problems [llength [unmatched_ports {" + " ".join(names) + "}]]\"\n"
    result = subprocess.run(["tclsh"], input=script, capture_output=True, text=True)
    if result.returncode != 0:
        raise CheckError(f"budget table: {result.stderr.strip()}")
    rules = {}
    for line in result.stdout.splitlines():
        name, _, rest = line.partition(" ")
        rules[name] = rest.split()
    return rules


def check(name, params):
    """Print the coverage of one block and return its unmatched ports."""
    ports = elaborate(name, params)
    rules = classify([port for _, port, _ in ports])
    counts = {"clock": 0, "reset": 0, "pin": 0, "row": 0}
    bits = 0
    problems = []
    for direction, port, width in ports:
        found = rules[port]
        bits += width
        if found in (["clock"], ["reset"]):
            counts[found[0]] += 1
        elif len(found) == 1:
            counts["pin" if found[0] == "pin" else "row"] += 1
        else:
            problems.append((direction, port, found))
    print(f"ports: {nickname(name, params)} has {len(ports)} ports ({bits} bits): "
          f"{counts['row']} on budget rows, {counts['pin']} pins, "
          f"{counts['clock'] + counts['reset']} clocks and resets, {len(problems)} unmatched")
    for direction, port, found in problems:
        what = "no row" if not found else "rows " + ", ".join(found)
        print(f"ports:   {direction} {port} matches {what}")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="*",
                        help="module names or build names from syn/run, default every block")
    parser.add_argument("--block", action="append", default=[],
                        help="a module and its top parameters, as syn/run lists them")
    args = parser.parse_args()

    try:
        if args.block:
            blocks = [(entry.split(" ", 1) + [""])[:2] for entry in args.block]
            blocks = [(name, params.strip()) for name, params in blocks]
        else:
            blocks = run_blocks()
            if args.units:
                blocks = [block for block in blocks
                          if block[0] in args.units or nickname(*block) in args.units]
                if not blocks:
                    print("ports: no block matches", file=sys.stderr)
                    return 2
        failed = []
        for name, params in blocks:
            if check(name, params):
                failed.append(nickname(name, params))
    except CheckError as error:
        print(f"ports: {error}", file=sys.stderr)
        return 2

    print(f"ports: {len(blocks)} blocks checked, {len(failed)} with unmatched ports")
    if failed:
        print("ports: failed " + " ".join(failed))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
