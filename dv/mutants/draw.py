#!/usr/bin/env python3
# Draw deliberate one-line RTL faults into the mutant table

import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
SEED = ROOT / "dv" / "mutants" / "draw_seed.txt"

# Units, their RTL files and the test that must catch their faults
UNITS = {
    "scheduler":     ("rtl/lmc_scheduler*.sv rtl/lmc_sched_*.sv", "unit_scheduler"),
    "slot_engine":   ("rtl/lmc_slot_*.sv rtl/lmc_ecc_*.sv", "unit_slot_engine"),
    "cmd_queue":     ("rtl/lmc_cmd_queue*.sv rtl/lmc_queue_*.sv", "unit_cmd_queue"),
    "axi_host":      ("rtl/lmc_axi_host*.sv rtl/lmc_host_*.sv", "unit_axi_host"),
    "addr_map":      ("rtl/lmc_addr_map*.sv rtl/lmc_map_*.sv", "unit_addr_map"),
    "bank_timing":   ("rtl/lmc_bank_*.sv", "unit_bank_timing"),
    "refresh_power": ("rtl/lmc_refresh_*.sv", "unit_refresh_power"),
    "reconfig_seq":  ("rtl/lmc_reconfig_*.sv rtl/lmc_seq_*.sv", "unit_reconfig_seq"),
    "regs":          ("rtl/lmc_regs*.sv rtl/lmc_apb_cdc*.sv", "unit_regs"),
    "phy_if":        ("rtl/lmc_phy_if*.sv", "unit_phy_if"),
}

# Fixed operator list: pattern, replacement, name
OPERATORS = [
    (r"==", "!=", "eq_to_ne"),
    (r"!=", "==", "ne_to_eq"),
    (r"&&", "||", "and_to_or"),
    (r"\|\|", "&&", "or_to_and"),
    (r"(?<![<>=!])>=(?!=)", ">", "ge_to_gt"),
    (r"(?<![<>=!])>(?![=>])", ">=", "gt_to_ge"),
    (r"\+ 1\b", "+ 2", "off_by_one_up"),
    (r"- 1\b", "- 2", "off_by_one_down"),
    (r"1'b1", "1'b0", "true_to_false"),
    (r"1'b0", "1'b1", "false_to_true"),
    (r"!(?!=)", "", "drop_not"),
    (r"~", "", "drop_invert"),
]

CONTROL_WORDS = re.compile(r"\b(if|case|valid|ready|state|pending|busy|grant|pick|enable|hold|full|empty|ok|stall|force)\w*", re.I)


def candidate_lines(unit):
    globs = UNITS[unit][0].split()
    files = sorted({p for g in globs for p in ROOT.glob(g) if not p.name.endswith("_checker.sv")})
    control, data = [], []
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            stripped = text.strip()
            if not stripped or stripped.startswith("//") or stripped.startswith("`"):
                continue
            if re.match(r"(input|output|logic|localparam|parameter|typedef|module|import|end|begin)\b", stripped):
                continue
            operator = next((op for op in OPERATORS if re.search(op[0], text)), None)
            if operator is None:
                continue
            entry = (unit, str(path.relative_to(ROOT)), number, text)
            (control if CONTROL_WORDS.search(text) else data).append(entry)
    return control, data


def shuffle(entries, label):
    # Draw with shuf from a fixed random source so the draw can be repeated
    lines = "\n".join(f"{i}" for i in range(len(entries)))
    out = subprocess.run(["shuf", f"--random-source={SEED}"], input=lines, text=True,
                         capture_output=True, check=True).stdout.split()
    return [entries[int(i)] for i in out]


def mutate(text):
    for pattern, replacement, name in OPERATORS:
        if re.search(pattern, text):
            return re.sub(pattern, replacement, text, count=1), name
    return None, None


def main():
    units = sys.argv[1:] or list(UNITS)
    rows = []
    existing = set()
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line and not line.startswith("#") and not line.startswith("id\t"):
                rows.append(line)
                existing.add(tuple(line.split("\t")[2:4]))
    next_id = len(rows) + 1
    # Three lines a unit, alternating two control and one data line with the reverse
    new_rows = []
    for index, unit in enumerate(units):
        control, data = candidate_lines(unit)
        control_share = 2 if index % 2 == 0 else 1
        picks = shuffle(control, "control")[:control_share] + shuffle(data, "data")[:3 - control_share]
        for entry in picks:
            unit_name, path, number, text = entry
            if (path, str(number)) in existing:
                continue
            new_text, operator = mutate(text)
            kind = "control" if CONTROL_WORDS.search(text) else "data"
            new_rows.append("\t".join([f"M{next_id:02d}", unit_name, path, str(number), kind, operator,
                                       text.strip(), new_text.strip(), UNITS[unit_name][1]]))
            next_id += 1
    header = ("# Deliberate test bugs. Each row is one fault applied to a copy of the RTL, never to the product,\n"
              "# and run against the test named in its last column, which must fail.\n"
              "id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest")
    TABLE.write_text(header + "\n" + "\n".join(rows + new_rows) + "\n")
    print(f"{len(new_rows)} mutants added, {len(rows) + len(new_rows)} in the table")


if __name__ == "__main__":
    main()
