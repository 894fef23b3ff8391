#!/usr/bin/env python3
# ============================================================================
# report.py : merge test coverage and check the figures
# ============================================================================

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
EXCLUSIONS = ROOT / "dv/coverage/exclusions.txt"
COVER_FILE = ROOT / "dv/top/tb_cover.svh"

TARGET = 90.0
REDUCED = ["no_nonmin", "no_sleep", "no_counters"]

errors = []


def error(message):
    errors.append(message)
    print(f"coverage: {message}", file=sys.stderr)


def list_lines(path):
    lines = []
    for line in path.read_text().splitlines():
        if re.match(r"^\s*(#|$)", line):
            continue
        lines.append(line)
    return lines


# ----------------------------------------------------------------------------
# Test data
# ----------------------------------------------------------------------------

# Every model that make test builds, with its list
def expected_models():
    models = [("mid/tb_top", ROOT / "dv/top/tests_mid.txt")]
    for build in REDUCED:
        models.append((f"{build}/tb_top", ROOT / f"dv/top/tests_{build}.txt"))
    for tests in sorted(ROOT.glob("dv/unit/*/tests.txt")):
        models.append((f"mid/tb_{tests.parent.name}", tests))
    return models


# A passed test must leave its data file. A failed test ends at $fatal and
# writes none, so it is counted and named instead.
def collect_data(build):
    data_files = []
    failed = []
    for model, list_file in expected_models():
        run = build / model / "run"
        if not list_file.is_file():
            error(f"{list_file.relative_to(ROOT)} is missing")
            continue
        expected = len(list_lines(list_file))
        count_file = run / "count"
        if not count_file.is_file():
            error(f"{model}: no test results in {run}")
            continue
        count = int(count_file.read_text().strip() or 0)
        if count != expected:
            error(f"{model}: {count} results for {expected} tests in its list")
        for index in range(1, count + 1):
            args = (run / f"{index}.args").read_text().strip()
            result_file = run / f"{index}.result"
            result = result_file.read_text().strip() if result_file.is_file() else "FAIL no result"
            data = run / f"{index}.dat"
            if result == "PASS":
                if data.is_file() and data.stat().st_size > 0:
                    data_files.append(data)
                else:
                    error(f"{model} {args}: passed without a data file {data}")
            else:
                failed.append(f"{model} {args}")
    return data_files, failed


def merge(data_files, out):
    merged = out / "merged.dat"
    command = ["verilator_coverage", "--write", str(merged)] + [str(f) for f in data_files]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not merged.is_file():
        error(f"verilator_coverage --write failed: {result.stderr.strip()}")
        return None
    return merged


# ----------------------------------------------------------------------------
# Data file
# ----------------------------------------------------------------------------

# Keys are fields of a one-letter or word name and a value, each introduced
# by \001 and split by \002.
def parse_key(key):
    fields = {}
    for item in key.split("\001"):
        if not item:
            continue
        name, separator, value = item.partition("\002")
        if not separator:
            return None
        fields[name] = value
    return fields


def read_points(merged):
    points = defaultdict(int)
    lines = merged.read_text().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        error(f"{merged}: not a coverage data file")
        return points
    for number, line in enumerate(lines[1:], start=2):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        fields = parse_key(match.group(1)) if match else None
        if fields is None or not {"f", "l", "t"} <= fields.keys():
            error(f"{merged}:{number}: unparsed line")
            continue
        # Instances of one module share their points
        point = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""),
                 fields.get("S", ""))
        if fields["t"] == "user":
            point = point + (fields.get("h", ""),)
        points[point] += int(match.group(2))
    return points


def statement_lines(ranges, line):
    if not ranges:
        return {line}
    result = set()
    for part in ranges.split(","):
        first, _, last = part.partition("-")
        result.update(range(int(first), int(last or first) + 1))
    return result


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------

# Lines read "<file> | <source line> | <reason>". The source line is matched
# with blanks squeezed, and every point on a matching line is left out. A
# source field "<first> ... <last>" leaves out each block from a line reading
# <first> to the next line reading <last>.
def matching_lines(source_lines, text):
    squeezed = [" ".join(line.split()) for line in source_lines]
    first, separator, last = text.partition(" ... ")
    first = " ".join(first.split())
    last = " ".join(last.split())
    matches = []
    for index, line in enumerate(squeezed):
        if line != first:
            continue
        if not separator:
            matches.append(index + 1)
            continue
        end = next((later for later in range(index + 1, len(squeezed)) if squeezed[later] == last), None)
        if end is None:
            return []
        matches.extend(range(index + 1, end + 2))
    return matches


def read_exclusions():
    entries = []
    if not EXCLUSIONS.is_file():
        error(f"{EXCLUSIONS.relative_to(ROOT)} is missing")
        return entries
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), start=1):
        if re.match(r"^\s*(#|$)", line):
            continue
        parts = [part.strip() for part in line.split(" | ")]
        if len(parts) != 3 or not all(parts) or not parts[0].startswith("rtl/"):
            error(f"exclusions line {number}: unparsed line")
            continue
        pattern, text, _reason = parts
        # A pattern with a wildcard applies to every RTL file it names
        sources = sorted(ROOT.glob(pattern)) if "*" in pattern else [ROOT / pattern]
        blocks = {}
        for source in sources:
            if not source.is_file():
                continue
            matches = matching_lines(source.read_text().splitlines(), text)
            if matches:
                blocks[str(source.relative_to(ROOT))] = set(matches)
        if not blocks:
            error(f"exclusions line {number}: no lines of {pattern} match '{text}'")
            continue
        entries.append((number, blocks))
    return entries


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------

def rtl_figures(points, entries):
    line_hits = defaultdict(lambda: defaultdict(int))
    branch_hits = defaultdict(dict)
    used = set()
    for (file_name, line, column, kind, comment, ranges, *_), count in points.items():
        if not file_name.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        matched = [number for number, blocks in entries if line in blocks.get(file_name, ())]
        if matched:
            used.update(matched)
            continue
        for number in statement_lines(ranges, line):
            line_hits[file_name][number] += count
        if kind == "branch":
            key = (line, column, comment)
            branch_hits[file_name][key] = branch_hits[file_name].get(key, 0) + count
    for number, _blocks in entries:
        if number not in used:
            error(f"exclusions line {number} matches no coverage point")
    return line_hits, branch_hits


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def print_figures(line_hits, branch_hits, out):
    files = sorted(set(line_hits) | set(branch_hits))
    if not files:
        error("no RTL coverage points in the data")
        return
    totals = [0, 0, 0, 0]
    print(f"{'File':<34} {'Lines':>15} {'%':>6} {'Branches':>15} {'%':>6}")
    with open(out / "missed.txt", "w") as missed:
        for file_name in files:
            lines = line_hits.get(file_name, {})
            branches = branch_hits.get(file_name, {})
            line_hit = sum(1 for count in lines.values() if count)
            branch_hit = sum(1 for count in branches.values() if count)
            totals[0] += line_hit
            totals[1] += len(lines)
            totals[2] += branch_hit
            totals[3] += len(branches)
            low = percent(line_hit, len(lines)) < TARGET or percent(branch_hit, len(branches)) < TARGET
            print(f"{file_name:<34} {line_hit:>7}/{len(lines):<7} {percent(line_hit, len(lines)):>6.1f} "
                  f"{branch_hit:>7}/{len(branches):<7} {percent(branch_hit, len(branches)):>6.1f}"
                  f"{'  below' if low else ''}")
            for number in sorted(line for line, count in lines.items() if not count):
                missed.write(f"{file_name}:{number}: line\n")
            for (number, column, comment), count in sorted(branches.items()):
                if not count:
                    missed.write(f"{file_name}:{number}:{column}: branch {comment}\n")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(f"{'Total':<34} {totals[0]:>7}/{totals[1]:<7} {line_total:>6.1f} "
          f"{totals[2]:>7}/{totals[3]:<7} {branch_total:>6.1f}")
    if line_total < TARGET:
        error(f"line coverage {line_total:.1f} % is under {TARGET:.0f} %")
    if branch_total < TARGET:
        error(f"branch coverage {branch_total:.1f} % is under {TARGET:.0f} %")


# ----------------------------------------------------------------------------
# Cover points
# ----------------------------------------------------------------------------

def print_covers(points):
    declared = re.findall(r"^\s*(\w+)\s*:\s*cover\s+property\b", COVER_FILE.read_text(), re.M) \
        if COVER_FILE.is_file() else []
    if not declared:
        error(f"no cover properties in {COVER_FILE.relative_to(ROOT)}")
    counts = defaultdict(int)
    for (file_name, _line, _column, kind, comment, *_), count in points.items():
        if kind == "user":
            counts[comment] += count
    print()
    for name in sorted(set(declared) | set(counts)):
        if name not in counts:
            error(f"cover {name}: not in the data")
            continue
        verdict = "HIT " if counts[name] else "MISS"
        print(f"{verdict} {name} {counts[name]}")
        if not counts[name]:
            error(f"cover {name} missed")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--out", default="build/coverage")
    options = parser.parse_args()
    build = Path(options.build).resolve()
    out = Path(options.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    data_files, failed = collect_data(build)
    exclusions = read_exclusions()
    merged = merge(data_files, out) if data_files else None
    if not data_files:
        error(f"no coverage data under {build}")
    if merged:
        points = read_points(merged)
        line_hits, branch_hits = rtl_figures(points, exclusions)
        print_figures(line_hits, branch_hits, out)
        print_covers(points)
        subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1",
                        str(merged)], capture_output=True)
    print()
    print(f"{len(data_files)} data files, {len(exclusions)} exclusions")
    for test in failed:
        print(f"no data from failed test {test}")
    if errors:
        print(f"coverage: FAIL, {len(errors)} errors")
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
