#!/usr/bin/env python3
"""Loimaa-MC timing and layout tables."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
MARKERS = {
    "synth": ("<!-- synth table begin -->", "<!-- synth table end -->"),
    "pnr": ("<!-- pnr table begin -->", "<!-- pnr table end -->"),
    "crossings": ("<!-- crossing table begin -->", "<!-- crossing table end -->"),
    "top units": ("<!-- top unit table begin -->", "<!-- top unit table end -->"),
}
SECTIONS = {
    "crossings": "Worst setup path between units at WC",
    "top units": "Worst setup path into each unit at WC",
}
TOP = "lmc_top RD_ENTRIES 64 WR_ENTRIES 64"


class ReportError(Exception):
    pass


def nickname(entry):
    return "_".join(entry.split())


def run_units(mode, extra=False):
    """Read the unit lists of the run script, so that the table follows it."""
    text = (ROOT / "syn" / "run").read_text()
    arrays = ["synth_units", "full_units"] if mode == "synth" else ["pnr_units"]
    if extra:
        arrays = ["reduced_units"]
    units = []
    for array in arrays:
        body = re.search(rf"^{array}=\(\n(.*?)^\)", text, re.S | re.M)
        if not body:
            raise ReportError(f"no {array} list in syn/run")
        units += re.findall(r'^\s*"([^"]+)"', body.group(1), re.M)
    return units


def find(pattern, text, what, path):
    match = re.search(pattern, text, re.M)
    if not match:
        raise ReportError(f"{path}: no {what}")
    return match.groups() if len(match.groups()) > 1 else match.group(1)


def commit_of(folder, name="commit"):
    path = folder / name
    if not path.is_file() or not path.read_text().strip():
        raise ReportError(f"{path}: missing")
    return path.read_text().strip()


def corner(text, name, check, path):
    block = find(rf"^Corner {name} {check}\n((?:  .*\n)+)", text, f"{name} {check}", path)
    wns = find(r"^  WNS (-?[0-9.]+) ps", block, f"{name} {check} WNS", path)
    failing = find(r"failing endpoints (\d+)$", block.splitlines()[0], f"{name} {check} count", path)
    return float(wns), int(failing)


def size(text, path):
    cells, macros = find(r"^Cells (\d+), of which macros (\d+)$", text, "cell count", path)
    area = find(r"^Area of standard cells ([0-9.]+) um\^2", text, "cell area", path)
    return int(cells), int(macros), float(area)


def worst_path(text, path):
    row = find(r"^Ten worst setup paths at WC\n.*\n\s*(-?[0-9.]+)\s+(\d+)\s+(\S+)\s+(.*)$",
               text, "worst setup path", path)
    return f"{row[3]} ({row[2]}, {row[1]} levels)"


def synth_minutes(folder, entry):
    """Add up the elapsed times that the flow logged for the synthesis steps."""
    logs = sorted((folder / "logs" / "asap7" / nickname(entry) / "base").glob("1_*.log"))
    seconds = 0.0
    found = False
    for log in logs:
        pattern = r"^Elapsed time: ([0-9:.]+)\[h:\]min:sec"
        for match in re.finditer(pattern, log.read_text(), re.M):
            parts = [float(part) for part in match.group(1).split(":")]
            value = 0.0
            for part in parts:
                value = value * 60 + part
            seconds += value
            found = True
    if not found:
        raise ReportError(f"{folder}: no elapsed time in the synthesis logs")
    return f"{seconds / 60:.0f}"


def top_section_rows(build, title):
    """Read one section of the top synthesis report that lists a path per line."""
    folder = build / nickname(TOP)
    path = folder / "synth.rpt"
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    text = path.read_text()
    block = find(rf"^{title}\n.*\n((?:.+\n?)+)", text, title.lower(), path)
    rows = []
    for line in block.splitlines():
        missing = re.match(r"^\s*-\s+-  (.{36}) (.*)$", line)
        if missing:
            rows.append([missing.group(1).strip(), "none", "-", missing.group(2), ""])
            continue
        match = re.match(r"^\s*(-?[0-9.]+)\s+(\d+)  (.{36}) (\S+) -> (\S+)$", line)
        if not match:
            raise ReportError(f"{path}: unparsed line in {title.lower()}: {line.strip()}")
        slack, levels, name, start, end = match.groups()
        rows.append([name.strip(), f"{float(slack):+,.0f}", levels, f"`{start}`", f"`{end}`"])
    return rows


def synth_row(build, entry):
    folder = build / nickname(entry)
    path = folder / "synth.rpt"
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    text = path.read_text()
    cells, macros, area = size(text, path)
    wns, failing = corner(text, "WC", "setup", path)
    internal = float(find(r"^  register-to-register WNS (-?[0-9.]+) ps", text,
                          "register-to-register WNS", path))
    words = entry.split()
    entries = f"{words[2]}+{words[4]}" if len(words) >= 5 else ""
    return [f"`{words[0]}`", entries, commit_of(folder), f"{cells:,}", f"{wns:+,.0f}",
            str(failing), f"{internal:+,.0f}", synth_minutes(folder, entry),
            worst_path(text, path)]


def pnr_row(build, entry):
    folder = build / nickname(entry)
    path = folder / "final.rpt"
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    text = path.read_text()
    cells, macros, area = size(text, path)
    setup_wc, _ = corner(text, "WC", "setup", path)
    setup_bc, _ = corner(text, "BC", "setup", path)
    hold_wc, _ = corner(text, "WC", "hold", path)
    hold_bc, _ = corner(text, "BC", "hold", path)
    unrouted = int(find(r"^Unrouted signal nets (\d+)$", text, "unrouted count", path))
    drc = int(find(r"^Router DRC violations (\d+)$", text, "DRC count", path))
    verdict = find(r"^Layout check (passed|failed.*)$", text, "layout verdict", path)
    words = entry.split()
    params = ", ".join(f"{words[i]} {words[i + 1]}" for i in range(1, len(words) - 1, 2))
    commit = commit_of(folder)
    if (folder / "eco_commit").is_file():
        commit += f", LVT swap {commit_of(folder, 'eco_commit')}"
    return [f"`{words[0]}`", params, commit, f"{cells:,}", f"{area:,.0f}",
            f"{setup_wc:+,.0f}", f"{setup_bc:+,.0f}", f"{hold_wc:+,.0f}", f"{hold_bc:+,.0f}",
            str(unrouted), str(drc), verdict]


HEADERS = {
    "synth": ["Unit", "Entries", "Commit", "Cells", "Worst slack", "Failing endpoints",
              "Register to register", "Minutes", "Worst path"],
    "crossings": ["Path", "Slack", "Levels", "Startpoint", "Endpoint"],
    "top units": ["Unit instance", "Slack", "Levels", "Startpoint", "Endpoint"],
    "pnr": ["Unit", "Parameters", "Commit", "Cells", "Cell area (um^2)", "Setup WC",
            "Setup BC", "Hold WC", "Hold BC", "Unrouted nets", "DRC", "Check"],
}


def markdown(header, rows):
    lines = ["| " + " | ".join(header) + " |", "|" + "---|" * len(header)]
    lines += ["| " + " | ".join(row) + " |" for row in rows]
    return "\n".join(lines)


def table_rows(readme, mode):
    """Read the rows of one table of the README, keyed by their first two cells."""
    begin, end = MARKERS[mode]
    text = readme.read_text()
    body = re.search(re.escape(begin) + r"\n(.*?)" + re.escape(end), text, re.S)
    if not body:
        raise ReportError(f"{readme}: no {begin} marker")
    rows = {}
    for line in body.group(1).splitlines()[2:]:
        cells = [cell.strip() for cell in line.strip().strip("|").split("|")]
        rows[(cells[0], cells[1])] = cells
    return rows


def merge_rows(readme, mode, units, rows):
    """Keep the rows of units that were not read, in the order of the run script."""
    kept = table_rows(readme, mode)
    for row in rows:
        kept[(row[0], row[1])] = row
    order = {}
    for index, unit in enumerate(units):
        words = unit.split()
        params = ", ".join(f"{words[i]} {words[i + 1]}" for i in range(1, len(words) - 1, 2))
        if mode == "synth":
            params = f"{words[2]}+{words[4]}" if len(words) >= 5 else ""
        order[(f"`{words[0]}`", params)] = index
    return sorted(kept.values(), key=lambda row: order.get((row[0], row[1]), len(order)))


def update_readme(readme, mode, table):
    begin, end = MARKERS[mode]
    text = readme.read_text()
    pattern = re.compile(re.escape(begin) + r"\n.*?" + re.escape(end), re.S)
    if not pattern.search(text):
        raise ReportError(f"{readme}: no {begin} marker")
    readme.write_text(pattern.sub(lambda _: f"{begin}\n{table}\n{end}", text))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=["synth", "pnr"])
    parser.add_argument("build", type=Path, help="folder that make synth or make pnr wrote")
    parser.add_argument("units", nargs="*", help="nicknames to report, default every unit")
    parser.add_argument("--readme", type=Path, help="replace the table in this README")
    args = parser.parse_args()

    units = run_units(args.mode)
    all_units = list(units)

    # Take the reduced top, which only a named run builds, when it is named
    if args.units and args.mode == "synth":
        units += [unit for unit in run_units(args.mode, extra=True) if nickname(unit) in args.units]
    if args.units:
        units = [unit for unit in units if nickname(unit) in args.units
                 or unit.split()[0] in args.units]
        if not units:
            print("table: no unit matches", file=sys.stderr)
            return 1

    rows, errors = [], []
    for unit in units:
        print(f"table: reading {nickname(unit)}", file=sys.stderr)
        try:
            rows.append((synth_row if args.mode == "synth" else pnr_row)(args.build, unit))
        except ReportError as error:
            errors.append(str(error))
            print(f"table: {error}", file=sys.stderr)

    # Keep the other rows of the README table when only some units are named
    if args.units and args.readme:
        try:
            rows = merge_rows(args.readme, args.mode, all_units, rows)
        except ReportError as error:
            errors.append(str(error))
            print(f"table: {error}", file=sys.stderr)

    table = markdown(HEADERS[args.mode], rows)
    print(table)

    # Add the paths between and into units when the full-size top was read
    sections = {}
    if args.mode == "synth" and TOP in units:
        for key, title in SECTIONS.items():
            print(f"table: reading {title.lower()}", file=sys.stderr)
            try:
                sections[key] = markdown(HEADERS[key], top_section_rows(args.build, title))
                print(sections[key])
            except ReportError as error:
                errors.append(str(error))
                print(f"table: {error}", file=sys.stderr)

    if errors:
        print(f"table: {len(errors)} of {len(units)} reports missing or unparsed",
              file=sys.stderr)
        return 1
    if args.readme:
        update_readme(args.readme, args.mode, table)
        for key, section in sections.items():
            update_readme(args.readme, key, section)
        print(f"table: updated {args.readme}", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
