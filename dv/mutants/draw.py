#!/usr/bin/env python3
# Draw deliberate one-line RTL faults into the mutant table

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.tsv"

# Units, their RTL files and the tests that run.py --search tries on a new row, top-level
# tests first because every copy shares one top-level build
UNITS = {
    "scheduler":     ("rtl/lmc_scheduler.sv rtl/lmc_sched_*.sv",
                      "top_random_indep4,top_sched_write_stream_age_cap,unit_scheduler"),
    "slot_engine":   ("rtl/lmc_slot_*.sv rtl/lmc_ecc_*.sv",
                      "top_random_merged4,top_ecc_read_reports,unit_slot_engine"),
    "cmd_queue":     ("rtl/lmc_cmd_queue.sv rtl/lmc_queue_*.sv",
                      "top_ordering_merge_partial,top_random_indep4,unit_cmd_queue"),
    "axi_host":      ("rtl/lmc_axi_host.sv rtl/lmc_host_*.sv",
                      "top_random_indep4,top_ordering_many_ids,unit_axi_host"),
    "addr_map":      ("rtl/lmc_addr_map.sv rtl/lmc_map_*.sv",
                      "top_random_indep8,top_commit_addr_map,unit_addr_map"),
    "bank_timing":   ("rtl/lmc_bank_*.sv", "top_random_indep4,top_random_merged8,unit_bank_timing"),
    "refresh_power": ("rtl/lmc_refresh_power.sv",
                      "top_power_down_self_refresh,top_refresh_temperature_rate,unit_refresh_power"),
    "scrub":         ("rtl/lmc_scrub.sv", "top_scrub_under_traffic,top_scrub_poison_pattern,unit_scrub"),
    "reconfig_seq":  ("rtl/lmc_reconfig_seq.sv rtl/lmc_seq_*.sv",
                      "top_commit_addr_map,top_commit_sched_fields,unit_reconfig_seq"),
    "regs":          ("rtl/lmc_regs*.sv rtl/lmc_apb_cdc.sv",
                      "top_error_log_overflow,top_reset_apb_mid_traffic,unit_regs"),
    "phy_if":        ("rtl/lmc_phy_if.sv", "top_phy_retrain_mid_traffic,top_random_indep4,unit_phy_if"),
}

# Fixed operator list: pattern, replacement, name. The first that matches the
# code of a line is applied, once.
OPERATORS = [
    (r"==", "!=", "eq_to_ne"),
    (r"!=", "==", "ne_to_eq"),
    (r"&&", "||", "and_to_or"),
    (r"\|\|", "&&", "or_to_and"),
    (r"(?<![<>=!])>=(?!=)", ">", "ge_to_gt"),
    (r"(?<![<>=!-])>(?![=>])", ">=", "gt_to_ge"),
    (r"\+ 1\b", "+ 2", "off_by_one_up"),
    (r"- 1\b", "- 2", "off_by_one_down"),
    (r"1'b1", "1'b0", "true_to_false"),
    (r"1'b0", "1'b1", "false_to_true"),
    (r"!(?!=)", "", "drop_not"),
    (r"~", "", "drop_invert"),
]

# A line is control logic when it is a condition or names a handshake, state or
# enable signal, as a whole word or as one part of an underscored name
CONTROL_WORDS = re.compile(r"(?<![A-Za-z0-9])(if|case|valid|ready|state|pending|busy|grant|pick|enable|hold|full|"
                           r"empty|ok|stall|force|idle|fire|done|mode)(?![A-Za-z0-9])", re.I)
DECLARATION = re.compile(r"(input|output|inout|logic|wire|reg|bit|int|integer|genvar|localparam|parameter|typedef|"
                         r"module|endmodule|import|function|endfunction|package|endpackage|struct|enum)\b"
                         r"|(?!assign\b|else\b|return\b)\w+(::\w+)?\s+(\[[^]]*\]\s*)*\w+\s*(\[[^]]*\]\s*)*"
                         r"([;,]$|=)")
MEMBER = re.compile(r"^\w+\s*:\s*[^;]*$")
RESET_TEST = re.compile(r"\bif\s*\(\s*!\s*\w*(rst|reset)_n\w*\s*\)")


def code_of(text):
    # Drop a trailing comment so that no fault lands in it
    return re.sub(r"//.*$", "", text).rstrip()


def reset_lines(lines):
    # Mark each reset test and the statements of its branch, up to the end
    # that closes it (an "end else" line after it stays in the pool)
    marked = set()
    index = 0
    while index < len(lines):
        if not RESET_TEST.search(code_of(lines[index])):
            index += 1
            continue
        marked.add(index)
        depth = 0
        opened = False
        cursor = index
        while cursor < len(lines):
            code = code_of(lines[cursor])
            if cursor > index and not opened and code.strip().endswith(";"):
                marked.add(cursor)
                break
            closed = False
            for token in re.findall(r"\b(begin|end)\b", code):
                depth += 1 if token == "begin" else -1
                opened = True
                if depth == 0:
                    closed = True
                    break
            if closed:
                break
            if cursor > index:
                marked.add(cursor)
            cursor += 1
        index = cursor + 1 if cursor > index else index + 1
    return marked


def candidate_lines(unit, taken):
    globs = UNITS[unit][0].split()
    files = sorted({p for g in globs for p in ROOT.glob(g)
                    if not p.name.endswith("_checker.sv") and not p.name.startswith("lmc_cover_")})
    entries = []
    for path in files:
        relative = str(path.relative_to(ROOT))
        lines = path.read_text().splitlines()
        in_reset = reset_lines(lines)
        in_block_comment = False
        for index, text in enumerate(lines):
            code = code_of(text).strip()
            if in_block_comment:
                in_block_comment = "*/" not in code
                continue
            if code.startswith("/*"):
                in_block_comment = "*/" not in code
                continue
            if not code or code.startswith("`") or index in in_reset or DECLARATION.match(code):
                continue

            # Members of an assignment pattern are constants, mostly register reset values
            if MEMBER.match(code) and not code.endswith("begin"):
                continue
            if (relative, text.strip()) in taken:
                continue
            if not any(re.search(op[0], code) for op in OPERATORS):
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            entries.append((unit, relative, index + 1, text, kind))
    return entries


def mutate(text):
    code = code_of(text)
    comment = text[len(code):]
    for pattern, replacement, name in OPERATORS:
        if re.search(pattern, code):
            return re.sub(pattern, replacement, code, count=1) + comment, name
    return None, None


def diff_line(path, number):
    # Follow one line through the changes to its file since the table was last committed
    commit = subprocess.run(["git", "log", "-1", "--format=%H", "--", str(TABLE)], cwd=ROOT,
                            capture_output=True, text=True).stdout.strip()
    if not commit:
        return None
    diff = subprocess.run(["git", "diff", "-U0", commit, "--", path], cwd=ROOT,
                          capture_output=True, text=True).stdout
    shift = 0
    for match in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", diff, re.M):
        old_start, old_count = int(match.group(1)), int(match.group(2) or 1)
        new_count = int(match.group(4) or 1)
        if old_count and old_start <= number < old_start + old_count:
            return None
        if (old_start if old_count else old_start + 1) > number:
            break
        shift += new_count - old_count
    return number + shift


def repoint(dry_run):
    # Move each row whose old text is no longer at its line to the one line of
    # its file that holds that text, and list the rows that have no such line
    lines = TABLE.read_text().splitlines()
    moved, lost = [], []
    for position, line in enumerate(lines):
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        ident, path, number, old = fields[0], ROOT / fields[2], int(fields[3]), fields[6]
        source = path.read_text().splitlines() if path.exists() else []
        if 0 < number <= len(source) and source[number - 1].strip() == old:
            continue
        matches = [index + 1 for index, text in enumerate(source) if text.strip() == old]
        if len(matches) == 1:
            fields[3] = str(matches[0])
            lines[position] = "\t".join(fields)
            moved.append(f"{ident} {fields[2]}: line {number} -> {matches[0]}")
        elif matches:
            # Name the line that the diff leads to, for the reader to check and set
            hint = diff_line(fields[2], number)
            hint = f", the diff since the table's commit leads to line {hint}" if hint in matches else ""
            lost.append(f"{ident} {fields[2]}:{number}: ambiguous, old text on lines "
                        f"{', '.join(map(str, matches))}{hint}")
        else:
            lost.append(f"{ident} {fields[2]}:{number}: gone, old text not in the file")

    for note in moved:
        print(f"moved  {note}", flush=True)
    for note in lost:
        print(f"FAIL   {note}", flush=True)
    if moved and not dry_run:
        TABLE.write_text("\n".join(lines) + "\n")
    print(f"{len(moved)} rows {'to move' if dry_run else 'moved'}, {len(lost)} gone or ambiguous", flush=True)
    return 1 if lost else 0


def main():
    parser = argparse.ArgumentParser(description="Add drawn rows to the mutant table, or re-point its rows")
    parser.add_argument("--count", type=int, help="rows to add, at least half in control logic")
    parser.add_argument("--seed", help="random source for shuf")
    parser.add_argument("--repoint", action="store_true",
                        help="move rows whose old text left its line and list those whose text is gone or ambiguous")
    parser.add_argument("--dry-run", action="store_true", help="print the rows without writing the table")
    args = parser.parse_args()
    if args.repoint:
        sys.exit(repoint(args.dry_run))
    if args.count is None or args.seed is None:
        parser.error("a draw needs --count and --seed")

    header, rows, taken = [], [], set()
    for line in TABLE.read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            header.append(line)
            continue
        rows.append(line)
        fields = line.split("\t")
        taken.add((fields[2], fields[6]))
    next_id = max(int(row.split("\t")[0][1:]) for row in rows) + 1 if rows else 1

    # Pool every unit's lines and shuffle them once
    pool = [entry for unit in UNITS for entry in candidate_lines(unit, taken)]
    order = subprocess.run(["shuf", f"--random-source={args.seed}"],
                           input="\n".join(str(i) for i in range(len(pool))), text=True,
                           capture_output=True, check=True).stdout.split()
    print(f"pool of {len(pool)} lines, {sum(e[4] == 'control' for e in pool)} in control logic", flush=True)

    # Take lines in drawn order until each class has its share
    want = {"control": (args.count + 1) // 2, "data": args.count // 2}
    new_rows = []
    for position in order:
        unit, path, number, text, kind = pool[int(position)]
        if want[kind] == 0:
            continue
        new_text, operator = mutate(text)
        want[kind] -= 1
        new_rows.append("\t".join([f"M{next_id:02d}", unit, path, str(number), kind, operator,
                                   text.strip(), new_text.strip(), UNITS[unit][1]]))
        next_id += 1
        if not any(want.values()):
            break
    if any(want.values()):
        sys.exit(f"pool too small for {args.count} rows")

    for row in new_rows:
        print(row, flush=True)
    if not args.dry_run:
        TABLE.write_text("\n".join(header + rows + new_rows) + "\n")
    print(f"{len(new_rows)} mutants {'drawn' if args.dry_run else 'added'}, "
          f"{len(rows) + len(new_rows)} in the table", flush=True)


if __name__ == "__main__":
    main()
