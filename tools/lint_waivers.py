#!/usr/bin/env python3
"""Check that every lint waiver gives a reason, and apply the waivers of slang."""

import argparse
import fnmatch
import json
import sys
from pathlib import Path


def waivers(path):
    """Yield (line number, text, has reason) for each waiver of a Verilator or slang waiver file."""
    comment = "//" if path.suffix == ".vlt" else "#"
    reason = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text:
            reason = False
        elif text.startswith(comment):
            reason = len(text.lstrip(comment).strip()) > 0
        elif path.suffix == ".vlt" and not text.startswith("lint_off"):
            reason = False
        else:
            yield number, text, reason or comment in text


def check(paths):
    bad = 0
    for path in paths:
        for number, text, has_reason in waivers(path):
            if not has_reason:
                print(f"{path}:{number}: waiver without a reason comment: {text}")
                bad += 1
    return bad


def apply_slang(diagnostics_path, waiver_path):
    rules = []
    for number, text, _ in waivers(waiver_path):
        fields = text.split("#", 1)[0].split()
        if len(fields) != 2:
            print(f"{waiver_path}:{number}: expected a warning name and a place")
            return 1
        rules.append([fields[0], fields[1], 0, number])

    diagnostics = json.loads(Path(diagnostics_path).read_text() or "[]")
    left = 0
    for diagnostic in diagnostics:
        severity = diagnostic.get("severity", "")
        if severity == "note":
            continue
        option = diagnostic.get("optionName", "")
        places = [diagnostic.get("symbolPath", ""), diagnostic.get("location", "")]
        rule = next(
            (
                rule
                for rule in rules
                if severity == "warning"
                and rule[0] == option
                and any(place and fnmatch.fnmatchcase(place, rule[1]) for place in places)
            ),
            None,
        )
        if rule:
            rule[2] += 1
            continue
        where = diagnostic.get("location", "")
        print(f"{where}: {severity}: {diagnostic.get('message', '')} [-W{option}]")
        left += 1

    for name, place, used, number in rules:
        if not used:
            print(f"{waiver_path}:{number}: note: waiver {name} {place} matched nothing")
    return left


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    check_parser = commands.add_parser("check", help="every waiver has a reason")
    check_parser.add_argument("files", nargs="+", type=Path)
    slang_parser = commands.add_parser("slang", help="drop waived diagnostics, fail on the rest")
    slang_parser.add_argument("diagnostics")
    slang_parser.add_argument("waivers", type=Path)
    args = parser.parse_args()

    if args.command == "check":
        sys.exit(1 if check(args.files) else 0)
    left = apply_slang(args.diagnostics, args.waivers)
    sys.exit(1 if left else 0)


if __name__ == "__main__":
    main()
