#!/usr/bin/env python3
"""Add up JUnit results files, weigh failures against the known-failures list and print one line."""

import argparse
import sys
import xml.etree.ElementTree as ET
from pathlib import Path


def test_name(testcase):
    return f"{testcase.get('classname')}.{testcase.get('name')}"


def outcome(testcase):
    for kind in ("error", "failure", "skipped"):
        element = testcase.find(kind)
        if element is not None:
            return kind, element.get("message") or ""
    return "passed", ""


def read_known(paths):
    known = {}
    problems = []
    for path in paths:
        if not path.exists():
            continue
        for number, line in enumerate(path.read_text().splitlines(), 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            name, *rest = text.split(None, 1)
            reason = rest[0].lstrip("#").strip() if rest else ""
            if not reason:
                problems.append(f"{path}:{number}: {name} has no reason")
            known[name] = reason
    return known, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("results", nargs="*", type=Path)
    parser.add_argument("--known", action="append", default=[], type=Path)
    parser.add_argument("--title", default="tests")
    parser.add_argument("--save", type=Path, help="also write the last line here")
    args = parser.parse_args()

    known, problems = read_known(args.known)
    counts = {"passed": 0, "failed": 0, "skipped": 0}
    unlisted = []
    expected = []
    seen = set()

    for path in args.results:
        if not path.exists():
            problems.append(f"{path} is missing")
            continue
        try:
            root = ET.parse(path).getroot()
        except ET.ParseError as error:
            problems.append(f"{path} cannot be read: {error}")
            continue
        for testcase in root.iter("testcase"):
            name = test_name(testcase)
            seen.add(name)
            kind, message = outcome(testcase)
            if kind == "passed":
                counts["passed"] += 1
                if name in known:
                    print(f"listed as failing but passed: {name}")
            elif kind == "skipped":
                counts["skipped"] += 1
                print(f"skipped: {name}: {message.splitlines()[0] if message else ''}")
            else:
                counts["failed"] += 1
                log = testcase.get("log", str(path))
                first = message.splitlines()[0] if message else kind
                if name in known:
                    expected.append(f"  {name}: {known[name]}")
                else:
                    unlisted.append(f"  {name}: {first} ({log})")

    for name in sorted(set(known) - seen):
        print(f"listed as failing but not run: {name}")
    if expected:
        print("Known failures, which do not fail the run:")
        print("\n".join(expected))
    if unlisted:
        print("Failures:")
        print("\n".join(unlisted))
    for problem in problems:
        print(f"error: {problem}")
    total = counts["passed"] + counts["failed"]
    if total == 0:
        print(f"error: no {args.title} ran")
    if counts["skipped"]:
        print(f"{counts['skipped']} {args.title} skipped")

    line = f"{counts['passed']} passed, {counts['failed']} failed"
    if args.save:
        args.save.parent.mkdir(parents=True, exist_ok=True)
        args.save.write_text(line + "\n")
    print(line)
    sys.exit(1 if unlisted or problems or total == 0 else 0)


if __name__ == "__main__":
    main()
