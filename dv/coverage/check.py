#!/usr/bin/env python3
"""Check line and branch coverage of the RTL against the 90 % target, after the listed exclusions."""

import argparse
import re
import sys
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TARGET = 90.0
KNOWN_RECORDS = {"TN", "VER", "SF", "FN", "FNDA", "FNF", "FNH", "FNL", "FNA", "DA", "LF", "LH",
                 "BRDA", "BRF", "BRH", "end_of_record"}
RANGE = re.compile(r"^(\d+)(?:-(\d+))?$")
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.S)
COUNTED = re.compile(r"\b(?:always|always_ff|always_comb|always_latch|initial|final|function|task|if|case)\b|\?")


class InputError(Exception):
    pass


@dataclass
class FileCoverage:
    lines: dict = field(default_factory=dict)        # line -> count
    branches: dict = field(default_factory=dict)     # (line, block, name, occurrence) -> count


@dataclass
class Exclusion:
    path: str
    first: int
    last: int
    reason: str
    where: str
    points: int = 0
    missed: int = 0

    def holds(self, path, line):
        return path == self.path and self.first <= line <= self.last


# PARSING
def normal_path(text):
    path = Path(text)
    if path.is_absolute():
        try:
            path = path.resolve().relative_to(ROOT)
        except ValueError:
            pass
    return path.as_posix()


def read_info(path):
    if not path.is_file():
        raise InputError(f"{path}: no such file")
    files = {}
    current = None
    seen = {}
    for number, raw in enumerate(path.read_text(errors="replace").splitlines(), 1):
        line = raw.strip()
        if not line:
            continue
        kind, _, value = line.partition(":")
        if kind not in KNOWN_RECORDS:
            raise InputError(f"{path}:{number}: unknown record '{line[:40]}'")
        try:
            if kind == "SF":
                current = files.setdefault(normal_path(value), FileCoverage())
                seen = {}
            elif kind == "end_of_record":
                current = None
            elif kind == "DA":
                require(current, path, number)
                fields = value.split(",")
                line_number, count = int(fields[0]), int(fields[1])
                current.lines[line_number] = current.lines.get(line_number, 0) + count
            elif kind == "BRDA":
                require(current, path, number)
                line_number, block, name, taken = value.split(",", 3)
                base = (int(line_number), block, name)
                occurrence = seen.get(base, 0)
                seen[base] = occurrence + 1
                key = base + (occurrence,)
                count = 0 if taken == "-" else int(taken)
                current.branches[key] = current.branches.get(key, 0) + count
        except ValueError as error:
            raise InputError(f"{path}:{number}: cannot read '{line[:60]}' ({error})") from None
    if current is not None:
        raise InputError(f"{path}: the last record has no end_of_record")
    if not files:
        raise InputError(f"{path}: no source file records")
    return files


def require(current, path, number):
    if current is None:
        raise InputError(f"{path}:{number}: data outside a source file record")


def read_list(path):
    """The SystemVerilog sources a file list names, as paths from the repository root."""
    if not path.is_file():
        raise InputError(f"{path}: no such file")
    sources = []
    for raw in path.read_text().splitlines():
        line = raw.split("//")[0].strip()
        if line.endswith(".sv"):
            sources.append(normal_path(line))
    if not sources:
        raise InputError(f"{path}: names no source")
    return sources


def has_points(source):
    """Whether a source holds code that Verilator counts, so that it must appear in the data."""
    path = ROOT / source
    if not path.is_file():
        raise InputError(f"{source}: no such file")
    return bool(COUNTED.search(COMMENT.sub("", path.read_text())))


def read_exclusions(path):
    if not path.is_file():
        raise InputError(f"{path}: no such file")
    exclusions = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        where = f"{path.name}:{number}"
        if len(parts) < 3 or not parts[2].strip():
            raise InputError(f"{where}: an exclusion needs a file, a line or range, and a reason")
        match = RANGE.match(parts[1])
        if not match:
            raise InputError(f"{where}: '{parts[1]}' is not a line or a range such as 120-124")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        if last < first:
            raise InputError(f"{where}: the range {parts[1]} runs backwards")
        exclusions.append(Exclusion(normal_path(parts[0]), first, last, parts[2].strip(), where))
    return exclusions


# FIGURES
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def measure(files, exclusions, prefix):
    rows = []
    for path in sorted(files):
        if not path.startswith(prefix):
            continue
        data = files[path]
        row = {"path": path, "lines": [0, 0], "branches": [0, 0], "excluded": 0,
               "line_holes": [], "branch_holes": []}
        for line, count in sorted(data.lines.items()):
            if excluded(exclusions, path, line, count):
                row["excluded"] += 1
                continue
            row["lines"][1] += 1
            if count:
                row["lines"][0] += 1
            else:
                row["line_holes"].append(line)
        for key, count in sorted(data.branches.items()):
            if excluded(exclusions, path, key[0], count):
                row["excluded"] += 1
                continue
            row["branches"][1] += 1
            if count:
                row["branches"][0] += 1
            else:
                row["branch_holes"].append(f"{key[0]}:{key[2]}")
        rows.append(row)
    return rows


def excluded(exclusions, path, line, count):
    found = False
    for exclusion in exclusions:
        if exclusion.holds(path, line):
            exclusion.points += 1
            exclusion.missed += not count
            found = True
    return found


def ranges(numbers):
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("info", type=Path, help="coverage data in lcov format")
    parser.add_argument("--exclusions", type=Path, default=Path(__file__).with_name("exclusions.txt"))
    parser.add_argument("--prefix", default="rtl/", help="paths of the RTL sources in the data")
    parser.add_argument("--list", type=Path, help="file list whose every source must be in the data")
    parser.add_argument("--target", type=float, default=TARGET)
    parser.add_argument("--holes", action="store_true", help="list the lines and branches never hit")
    args = parser.parse_args()

    try:
        files = read_info(args.info)
        exclusions = read_exclusions(args.exclusions)
        # A source of plain wiring has nothing to count, and Verilator writes
        # no record for it. Any other source without a record was not simulated.
        sources = read_list(args.list) if args.list else []
        absent = [source for source in sources if source not in files and has_points(source)]
        wiring = [source for source in sources if source not in files and source not in absent]
    except InputError as error:
        print(f"error: {error}", file=sys.stderr)
        return 2
    for source in absent:
        print(f"error: {args.info} holds no data for {source} of {args.list}", file=sys.stderr)
    if absent:
        return 2
    rows = measure(files, exclusions, args.prefix)
    if not rows:
        print(f"error: {args.info} holds no file under {args.prefix}", file=sys.stderr)
        return 2
    # An exclusion that finds nothing, or only points that were hit, has
    # most likely been left behind by a change of the source.
    stale = [exclusion for exclusion in exclusions if not exclusion.missed]
    for exclusion in stale:
        found = "only hit points" if exclusion.points else "nothing"
        print(f"error: {exclusion.where}: {exclusion.path} {exclusion.first}-{exclusion.last} "
              f"excludes {found}, so the file or its line numbers have changed", file=sys.stderr)

    width = max(len(row["path"]) for row in rows)
    print(f"{'file':<{width}}  {'lines':>17}  {'branches':>17}  excluded")
    totals = {"lines": [0, 0], "branches": [0, 0], "excluded": 0}
    for row in rows:
        cells = []
        for kind in ("lines", "branches"):
            hit, total = row[kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append(f"{hit:>5}/{total:<5} {percent(hit, total):5.1f}")
        totals["excluded"] += row["excluded"]
        print(f"{row['path']:<{width}}  {cells[0]}  {cells[1]}  {row['excluded']:>8}")
        if args.holes:
            if row["line_holes"]:
                print(f"    lines never hit: {ranges(row['line_holes'])}")
            if row["branch_holes"]:
                print(f"    branches never hit: {', '.join(row['branch_holes'])}")
    line_figure = percent(*totals["lines"])
    branch_figure = percent(*totals["branches"])
    print(f"{'total':<{width}}  {totals['lines'][0]:>5}/{totals['lines'][1]:<5} {line_figure:5.1f}  "
          f"{totals['branches'][0]:>5}/{totals['branches'][1]:<5} {branch_figure:5.1f}  {totals['excluded']:>8}")
    for source in wiring:
        print(f"{source} holds no procedural code or conditional, so it has no points")
    print(f"{len(exclusions)} exclusions, target {args.target:.0f} % for lines and for branches")

    status = 0
    for name, figure in (("line", line_figure), ("branch", branch_figure)):
        if figure < args.target:
            print(f"FAIL: {name} coverage {figure:.1f} % is below {args.target:.0f} %")
            status = 1
    if stale:
        status = 1
    if status == 0:
        print("PASS")
    return status


if __name__ == "__main__":
    sys.exit(main())
