#!/usr/bin/env python3
# ============================================================================
# draw.py : draw mutant lines and their faults
# ============================================================================

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"

HEADER = """\
# ============================================================================
# mutants.tsv : mutant table
# ============================================================================
#
# Every row is a deliberate bug planted in the RTL to show that the named test
# catches it. Mutants are applied only to copies under build/mutants/ by
# dv/mutants/run.sh, never to the product sources.
#
# Rows were drawn by dv/mutants/draw.py and are never redrawn. Later draws only
# add rows. A row is removed only when its mutant does not build or its line is
# gone from the RTL. The line number is the one at the draw, and the runner
# finds the line by its old text (blanks squeezed) nearest to that number.
#
"""
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "bench", "test"]

PER_FILE = 2

# ----------------------------------------------------------------------------
# Fault operators, in a fixed order
# ----------------------------------------------------------------------------


def swap_ternary(code):
    if code.count(" ? ") != 1 or code.count(" : ") != 1:
        return None
    match = re.match(r"^(.*?(?:<=|=) )(.+) \? (.+) : (.+);$", code)
    if not match:
        return None
    head, cond, yes, no = match.groups()
    return f"{head}{cond} ? {no} : {yes};"


def invert_if(code):
    match = re.match(r"^((?:end )?(?:else )?if) \((.+)\) begin$", code)
    if not match:
        return None
    return f"{match.group(1)} (!({match.group(2)})) begin"


def replace_first(pattern, repl):
    def apply(code):
        new, count = re.subn(pattern, repl, code, count=1)
        return new if count else None

    return apply


# Comparisons and arithmetic only where they cannot be an assignment.
def rhs_only(pattern, repl):
    def apply(code):
        match = re.match(r"^(.*?\S\s*(?:<=|=)\s)(.*)$", code)
        if code.startswith(("if ", "end else if ", "else if ", "return ")):
            match = re.match(r"^(\S+(?: else)?(?: if)? )(.*)$", code)
        if not match:
            return None
        head, tail = match.groups()
        new, count = re.subn(pattern, repl, tail, count=1)
        return head + new if count else None

    return apply


OPERATORS = [
    ("eq_to_ne", rhs_only(r" == ", " != ")),
    ("ne_to_eq", rhs_only(r" != ", " == ")),
    ("land_to_lor", replace_first(r" && ", " || ")),
    ("lor_to_land", replace_first(r" \|\| ", " && ")),
    ("lt_to_le", rhs_only(r" < ", " <= ")),
    ("le_to_lt", rhs_only(r" <= ", " < ")),
    ("gt_to_ge", rhs_only(r" > ", " >= ")),
    ("ge_to_gt", rhs_only(r" >= ", " > ")),
    ("plus_to_minus", rhs_only(r" \+ ", " - ")),
    ("minus_to_plus", rhs_only(r" - ", " + ")),
    ("one_to_zero", replace_first(r"1'b1\b", "1'b0")),
    ("zero_to_one", replace_first(r"1'b0\b", "1'b1")),
    ("drop_not", replace_first(r"!(?!=)", "")),
    ("swap_ternary", swap_ternary),
    ("invert_if", invert_if),
    ("band_to_bor", rhs_only(r" & ", " | ")),
    ("bor_to_band", rhs_only(r" \| ", " & ")),
    ("xor_to_xnor", rhs_only(r" \^ ", " ~^ ")),
    ("fill_zero_to_one", rhs_only(r"'0\b", "'1")),
    ("fill_one_to_zero", rhs_only(r"'1\b", "'0")),
]

# ----------------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------------

CONTROL = re.compile(
    r"valid|ready|crd|credit|gnt|grant|req|own|held|state|head|tail|ptr|busy|"
    r"ack|take|free|_ok|ok_|empty|full|advance|swap|sweep|mask|pop|push|"
    r"append|remove|discard|drop|squash|want|clash|occupied|wake|awake|pend|"
    r"sleep|copy|wait|load|open|start|done|first|last"
)
DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|int|localparam|parameter|input|output|inout|typedef|"
    r"import|genvar|module|endmodule|function|endfunction|task|for|case|unique|"
    r"priority|always|initial|assert|assume|cover|default:|\.|\)|\w+_t\s)"
)
RESET = re.compile(r"rst_n|presetn|rst_no")
RESET_BRANCH = re.compile(r"if \(!(\w*rst_n|presetn)\) begin$")
# A whole-vector default at the top of a block is mostly overwritten field by
# field, so filling it with ones is left out as a likely equivalent mutant.
DEFAULT_FILL = re.compile(r"^[\w.\[\]]+ = '0;$")
STATEMENT = re.compile(r"^(\w+\s*:\s+)?[A-Za-z_][\w.\[\]:'+\-* ]*\s(<=|=)\s.+;$")


def code_of(line):
    return re.sub(r"\s*//.*$", "", line).strip()


def squeeze(text):
    return " ".join(text.split())


def candidates(path):
    lines = path.read_text().splitlines()
    result = []
    # Each entry is True while that conditional branch is compiled in the
    # Verilator mid build and is not an assertion block.
    branches = []
    skip_indent = None
    for number, line in enumerate(lines, start=1):
        stripped = line.strip()
        directive = re.match(r"`(ifdef|ifndef|else|elsif|endif)\b\s*(\w*)", stripped)
        if directive:
            kind, name = directive.groups()
            if kind == "ifdef":
                branches.append(False)
            elif kind == "ifndef":
                branches.append(name != "SYNTHESIS")
            elif kind in ("else", "elsif"):
                branches[-1] = not branches[-1] and name != "SYNTHESIS"
            else:
                branches.pop()
            continue
        if not all(branches):
            continue

        # Reset branches and the ASAP7 macro paths are left out. The macro
        # generate branches never elaborate in simulation, so a fault there
        # could only survive.
        indent = len(line) - len(line.lstrip())
        if skip_indent is not None:
            if indent != skip_indent or not stripped.startswith("end"):
                continue
            skip_indent = None
        if RESET_BRANCH.search(stripped) or re.search(r"begin : g_\w*macro", stripped):
            skip_indent = indent
            continue

        code = code_of(line)
        if not code or code.startswith(("//", "/*", "*")) or RESET.search(code) or "$" in code:
            continue
        if DECLARATION.match(code):
            continue
        logic_line = (
            code.startswith("assign ") and code.endswith(";")
            or re.match(r"^(end )?(else )?if \(.+\) begin$", code)
            or code.startswith("return ") and code.endswith(";")
            or STATEMENT.match(code)
        )
        if not logic_line:
            continue
        applicable = []
        for name, operator in OPERATORS:
            if name.startswith("fill_") and DEFAULT_FILL.match(squeeze(code)):
                continue
            new = operator(squeeze(code))
            if new is not None and new != squeeze(code):
                applicable.append((name, new))
        if applicable:
            kind = "control" if CONTROL.search(code) else "other"
            result.append((number, squeeze(code), kind, applicable))
    return result


# ----------------------------------------------------------------------------
# Test for each unit
# ----------------------------------------------------------------------------

# (unit pattern, text pattern, bench, test line); the first match wins
TESTS = [
    ("elh_arb_rr", "", "dv/unit/arb", "+test=rr_random +seed=1"),
    ("elh_arb_age", "", "dv/unit/arb", "+test=age_random +seed=3"),
    ("elh_ram_1p", "shutdown|up_q|wake|awake", "dv/unit/ram_1p", "+test=wake"),
    ("elh_ram_1p", "", "dv/unit/ram_1p", "+test=random +seed=1"),
    ("elh_secded", "dbe|double", "dv/unit/secded", "+test=double +seed=3"),
    ("elh_secded", "", "dv/unit/secded", "+test=single +seed=2"),
    ("elh_sync", "", "dv/unit/sync", "+test=sync +seed=1"),
    ("elh_rst_sync", "", "dv/unit/sync", "+test=rst_sync +seed=2"),
    ("elh_clk_gate", "", "dv/unit/sync", "+test=clk_gate +seed=3"),
    ("elh_credit_mirror", "", "dv/unit/vc_buf", "+test=fill +seed=3"),
    ("elh_vc_buf", "gate|early|clk_on", "dv/unit/vc_buf", "+test=gating +seed=6"),
    ("elh_vc_buf", "", "dv/unit/vc_buf", "+test=random +seed=1"),
    ("elh_adapt", "limit|open|full", "dv/unit/adapt", "+test=limit_random +seed=38"),
    ("elh_adapt", "", "dv/unit/adapt", "+test=adapt_random +seed=1"),
    ("elh_status", "count|commit|release|peak|full|limit", "dv/unit/adapt", "+test=count_random +seed=32"),
    ("elh_status", "routed|queue_flits|level_seen|global_hint", "dv/top", "+test=backlog_hint +seed=65"),
    ("elh_status", "", "dv/unit/adapt", "+test=adapt_random +seed=1"),
    ("elh_pwr_bank", "starved|blocked", "dv/unit/in_port", "+test=bank_return +seed=21"),
    ("elh_pwr_bank", "", "dv/unit/in_port", "+test=bank_margin +seed=20"),
    ("elh_pwr", "demand|window_first|restoring|still_waking|shed_commit|shed_more_q", "dv/unit/pwr",
     "+test=demand_random +seed=11"),
    ("elh_pwr", "shed|restore|class|window|flits", "dv/unit/pwr", "+test=shed +seed=6"),
    ("elh_pwr", "", "dv/unit/pwr", "+test=random +seed=1"),
    ("elh_col|elh_out_port", "sleep|link_asleep", "dv/unit/output", "+test=sleep +seed=8"),
    ("elh_col|elh_out_port", "", "dv/unit/output", "+test=random +seed=1"),
    ("elh_mark", "", "dv/unit/output", "+test=mark_ramp +seed=13"),
    ("elh_sub|elh_row", "", "dv/unit/sub", "+test=random +seed=1"),
    ("elh_in_", "commit|release|packet_port|routable|discard_dbe|dbe_discard", "dv/unit/in_port",
     "+test=release_dbe +seed=31"),
    ("elh_in_check", "room|no_credit", "dv/unit/in_port", "+test=nocredit +seed=5"),
    ("elh_in_check", "", "dv/unit/in_port", "+test=errors +seed=4"),
    ("elh_in_(free|port)", "usable|awake", "dv/unit/in_port", "+test=onebank +seed=6"),
    ("elh_in_", "check_cut|cut_data|cut_poison|_found", "dv/unit/in_port", "+test=dbe_cut +seed=27"),
    ("elh_in_", "cut|follow|column|leave", "dv/unit/in_port", "+test=cut_refill +seed=25"),
    ("elh_in_|elh_route", "ecc|sbe|dbe|secded|squash|poison|syndrome", "dv/unit/in_port", "+test=ecc +seed=8"),
    ("elh_in_|elh_route", "swap|copy|shadow|active|table_read|tbl_rd|rd_req|rd_rsp", "dv/unit/in_port", "+test=swap +seed=9"),
    ("elh_in_|elh_route", "sweep", "dv/unit/in_port", "+test=sweep +seed=10"),
    ("elh_in_|elh_route", "malformed|headless|overlong|level|miss|bad|role", "dv/unit/in_port", "+test=errors +seed=4"),
    ("elh_in_|elh_route", "no_credit|nocredit|link_ok|link_crd", "dv/unit/in_port", "+test=nocredit +seed=5"),
    ("elh_in_|elh_route", "", "dv/unit/in_port", "+test=random +seed=1"),
    ("elh_apb_bridge", "abandon", "dv/unit/csr", "+test=abandoned_write +seed=10"),
    ("elh_apb_bridge", "settle|ready_sync|busy_sync", "dv/unit/csr", "+test=apb_reset +seed=9"),
    ("elh_cnt", "snap|high|read", "dv/unit/csr", "+test=counter_snapshot +seed=17"),
    ("elh_cnt", "", "dv/unit/csr", "+test=counters +seed=16"),
    ("elh_csr_err", "", "dv/unit/csr", "+test=err_regs +seed=15"),
    ("elh_err", "wd_|tick|arm|queued|moved|sleep|stall", "dv/top", "+test=watchdog +seed=85"),
    ("elh_err", "route", "dv/top", "+test=route_capture +seed=84"),
    ("elh_err", "", "dv/top", "+test=ecc_traffic +seed=82"),
    ("elh_csr", "commit|limit", "dv/unit/csr", "+test=commit_regs +seed=20"),
    ("elh_csr", "ready|sweep", "dv/unit/csr", "+test=not_ready +seed=4"),
    ("elh_csr|elh_apb_bridge", "tbl_wr|TableWrite", "dv/unit/csr", "+test=table_write_wait +seed=6"),
    ("elh_csr|elh_apb_bridge", "swap|copy", "dv/unit/csr", "+test=swap_wait +seed=5"),
    ("elh_csr|elh_apb_bridge", "index_valid|port_valid|range|err", "dv/unit/csr", "+test=errors +seed=3"),
    ("elh_csr|elh_apb_bridge", "tbl|table|rd_rsp", "dv/unit/csr", "+test=table_read +seed=7"),
    ("elh_csr|elh_apb_bridge", "", "dv/unit/csr", "+test=random +seed=11"),
    ("elh_top", "", "dv/top", "+test=random +seed=3 +cycles=4000"),
]


def test_for(unit, code):
    for unit_pattern, text_pattern, bench, test in TESTS:
        if re.match(unit_pattern, unit) and (not text_pattern or re.search(text_pattern, code)):
            break
    else:
        sys.exit(f"draw: no test for {unit}")
    # A unit missing from its testbench's file list falls back to the top.
    listed = listed_files(ROOT / bench / "tb.f")
    if f"rtl/{unit}.sv" not in listed and f"rtl/common/{unit}.sv" not in listed:
        bench, test = "dv/top", "+test=random +seed=3 +cycles=4000"
    return bench, test


def listed_files(list_file):
    files = []
    for entry in list_file.read_text().split():
        if entry == "-f":
            continue
        if entry.endswith(".f"):
            files += listed_files(ROOT / entry)
        else:
            files.append(entry)
    return files


# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------


def random_source(seed, size=1 << 20):
    handle = tempfile.NamedTemporaryFile(delete=False)
    counter = 0
    while handle.tell() < size:
        handle.write(hashlib.sha256(f"elh-mutants:{seed}:{counter}".encode()).digest())
        counter += 1
    handle.close()
    return handle.name


def shuffled(keys, source):
    text = "".join(key + "\n" for key in keys)
    out = subprocess.run(
        ["shuf", f"--random-source={source}"], input=text, capture_output=True, text=True, check=True
    )
    return out.stdout.splitlines()


def pick(seed, key, count):
    digest = hashlib.sha256(f"elh-mutants-operator:{seed}:{key}".encode()).digest()
    return int.from_bytes(digest[:8], "big") % count


# Lines of a file added or changed since a git revision
def changed_lines(relative, revision):
    out = subprocess.run(
        ["git", "diff", "-U0", revision, "--", relative],
        cwd=ROOT,
        capture_output=True,
        text=True,
        check=True,
    )
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", out.stdout, re.MULTILINE):
        start, count = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(start, start + count))
    return numbers


def read_table():
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line and not line.startswith("#"):
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Draw mutants into the mutant table.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--add", action="store_true", help="append rows to an existing table")
    parser.add_argument("--units", default="", help="regular expression of the units to draw from")
    parser.add_argument("--changed", default="", help="draw only lines changed since this git revision")
    parser.add_argument("--per-file", type=int, default=PER_FILE, help="rows a file over the whole table")
    args = parser.parse_args()

    rows = read_table()
    if rows and not args.add:
        sys.exit("draw: the table exists; rows are only added, with --add and a new --seed")
    if not rows and args.add:
        sys.exit("draw: no table to add to")

    files = sorted(ROOT.glob("rtl/*.sv")) + sorted(ROOT.glob("rtl/common/*.sv"))
    files = [path for path in files if path.name != "elh_pkg.sv"]
    if args.units:
        files = [path for path in files if re.fullmatch(args.units, path.stem)]
    taken = {(row["file"], row["old"]) for row in rows}
    per_file = {}
    for row in rows:
        per_file[row["file"]] = per_file.get(row["file"], 0) + 1

    pool = {"control": {}, "other": {}}
    for path in files:
        relative = str(path.relative_to(ROOT))
        changed = changed_lines(relative, args.changed) if args.changed else None
        for number, code, kind, applicable in candidates(path):
            if changed is not None and number not in changed:
                continue
            if (relative, code) not in taken:
                pool[kind][f"{relative}:{number}"] = (relative, number, code, kind, applicable)

    # Each class draws half, at most PER_FILE rows a file over the whole table.
    source = random_source(args.seed)
    try:
        chosen = []
        quota = {"control": (args.count + 1) // 2, "other": args.count // 2}
        for kind in ("control", "other"):
            added = 0
            for key in shuffled(sorted(pool[kind]), source):
                relative = pool[kind][key][0]
                if added == quota[kind]:
                    break
                if per_file.get(relative, 0) >= args.per_file:
                    continue
                per_file[relative] = per_file.get(relative, 0) + 1
                chosen.append(pool[kind][key])
                added += 1
    finally:
        os.unlink(source)

    next_id = max([int(row["id"][1:]) for row in rows], default=0) + 1
    lines = []
    for relative, number, code, kind, applicable in sorted(chosen, key=lambda item: (item[0], item[1])):
        name, new = applicable[pick(args.seed, f"{relative}:{number}", len(applicable))]
        unit = Path(relative).stem
        bench, test = test_for(unit, code)
        fields = [f"m{next_id:03d}", unit, relative, str(number), kind, name, code, new, bench, test]
        assert all("\t" not in field for field in fields)
        lines.append("\t".join(fields))
        next_id += 1

    if not rows:
        TABLE.write_text(HEADER + "# " + "\t".join(COLUMNS) + "\n" + "\n".join(lines) + "\n")
    else:
        with TABLE.open("a") as handle:
            handle.write("\n".join(lines) + "\n")
    print(f"draw: {len(lines)} rows written to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
