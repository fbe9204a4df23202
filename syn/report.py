#!/usr/bin/env python3
"""Print the size and timing of a synthesis run from its summary file."""

import argparse
import fnmatch
import json
import math
import re
import sys
from pathlib import Path

UNTIMED = 1e20
INDEX = re.compile(r"\[\d+\]")


class SummaryError(Exception):
    pass


def need(mapping, key, kind, where="summary"):
    if not isinstance(mapping, dict) or key not in mapping:
        raise SummaryError(f"{where} has no '{key}'")
    value = mapping[key]
    if kind is float and isinstance(value, int) and not isinstance(value, bool):
        value = float(value)
    if not isinstance(value, kind) or isinstance(value, bool):
        raise SummaryError(f"{where}: '{key}' is {value!r}, not a {kind.__name__}")
    return value


def slack_of(value, what):
    if value is None or not isinstance(value, (int, float)) or not math.isfinite(value) or abs(value) > UNTIMED:
        raise SummaryError(f"{what} was not timed ({value!r})")
    return float(value)


def read_path(item, where):
    return {
        "slack": slack_of(need(item, "slack_ps", float, where), where),
        "from": need(item, "from", str, where),
        "to": need(item, "to", str, where),
    }


def distinct(paths):
    """Paths with the copies of a generate loop folded into the worst one, and their count."""
    folded = {}
    for path in paths:
        key = (INDEX.sub("[*]", path["from"]), INDEX.sub("[*]", path["to"]))
        if key in folded:
            folded[key]["copies"] += 1
        else:
            folded[key] = dict(path, copies=1)
    return sorted(folded.values(), key=lambda path: path["slack"])


def path_line(path, unit=None):
    copies = f" (x{path['copies']})" if path.get("copies", 1) > 1 else ""
    label = f"{unit:<13} " if unit else ""
    return f"  {path['slack']:8.1f}  {label}{path['from']} -> {path['to']}{copies}"


def read_summary(path):
    try:
        summary = json.loads(path.read_text())
    except (OSError, ValueError) as error:
        raise SummaryError(f"cannot read {path}: {error}") from error

    result = {
        "top": need(summary, "top", str),
        "cells": need(summary, "cells", int),
        "registers": need(summary, "registers", int),
        "macros": need(summary, "macros", dict),
        "estimate": slack_of(summary.get("setup_slack_estimate_ps"), "the layout estimate"),
        "ideal": slack_of(summary.get("setup_slack_ideal_ps"), "the ideal-clock slack"),
    }
    for name, count in result["macros"].items():
        if not isinstance(count, int) or isinstance(count, bool):
            raise SummaryError(f"macro count of {name} is {count!r}")
    if result["cells"] <= 0:
        raise SummaryError("the netlist has no cells")

    estimate_paths = need(summary, "estimate_paths", list)
    if not estimate_paths:
        raise SummaryError("the layout estimate lists no path")
    result["estimate_paths"] = [read_path(item, "estimate path") for item in estimate_paths]

    unit_paths = need(summary, "unit_paths", dict)
    if not unit_paths:
        raise SummaryError("the summary has no paths by unit")
    result["units"] = {}
    for unit, paths in unit_paths.items():
        if not isinstance(paths, list) or not paths:
            raise SummaryError(f"unit {unit} has no timed path")
        result["units"][unit] = [read_path(item, f"path of {unit}") for item in paths]

    unit_registers = need(summary, "unit_registers", dict)
    for unit in result["units"]:
        if unit != "outputs":
            need(unit_registers, unit, int, "unit_registers")
    result["unit_registers"] = unit_registers
    return result


def unit_patterns(text):
    """Units given as name=cell pattern, as the synthesis takes them."""
    patterns = {}
    for pair in text.split():
        name, _, pattern = pair.partition("=")
        if not name or not pattern:
            raise SummaryError(f"cannot read the unit '{pair}'")
        patterns[name] = pattern
    return patterns


def estimate_by_unit(summary, patterns):
    """Worst path of the layout estimate that ends in each unit, or None."""
    worst = {unit: None for unit in summary["units"]}
    outputs = {path["to"] for path in summary["units"].get("outputs", [])}
    for path in summary["estimate_paths"]:
        cell = path["to"].split("/")[0]
        units = [unit for unit, pattern in patterns.items() if fnmatch.fnmatchcase(cell, pattern)]
        if not units and path["to"] in outputs:
            units = ["outputs"]
        for unit in units:
            if unit not in worst:
                raise SummaryError(f"unit {unit} of --units has no paths in the summary")
            if worst[unit] is None or path["slack"] < worst[unit]["slack"]:
                worst[unit] = path
    return worst


# A figure or section that is missing or cannot be read fails the report, so
# that a broken run never passes for a clean one.
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("summary", nargs="?", default="build/synth/summary.json", type=Path)
    parser.add_argument("--worst", type=int, default=10, help="distinct paths listed over the design")
    parser.add_argument("--per-unit", type=int, default=3, help="distinct paths listed for each unit")
    parser.add_argument("--units", default="", help="units as name=cell pattern, to place the estimate's paths")
    parser.add_argument("--plan-registers", type=int, help="register count of the plan, printed beside the result")
    args = parser.parse_args()

    try:
        summary = read_summary(args.summary)
        patterns = unit_patterns(args.units)
        estimates = estimate_by_unit(summary, patterns) if patterns else {}
    except SummaryError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1

    # SIZE
    print(f"Top:        {summary['top']}")
    print(f"Cells:      {summary['cells']}")
    print(f"Registers:  {summary['registers']}")
    for name, count in summary["macros"].items():
        print(f"Macros:     {count} of {name}")

    print("\nRegisters by unit:")
    for unit, count in summary["unit_registers"].items():
        print(f"  {unit:<13} {count:>9}")
    outside = summary["registers"] - sum(summary["unit_registers"].values())
    if outside:
        print(f"  {'other':<13} {outside:>9}")
    print(f"  {'total':<13} {summary['registers']:>9}")
    if args.plan_registers:
        ratio = summary["registers"] / args.plan_registers
        print(f"  {'plan':<13} {args.plan_registers:>9}  (the result is {ratio:.2f} times the plan)")

    # SLACK
    print("\nWorst setup slack:")
    print(f"  {summary['estimate']:8.1f} ps  layout estimate (clock tree and repair buffers)")
    print(f"  {summary['ideal']:8.1f} ps  ideal clock, before repair")

    print("\nLatest paths of the layout estimate (ps):")
    for path in sorted(summary["estimate_paths"], key=lambda item: item["slack"]):
        print(path_line(path))

    # BY UNIT
    print("\nWorst setup slack by unit, ideal clock (ps):")
    print(f"  {'unit':<13} {'worst':>8} {'failing':>8}")
    for unit, paths in summary["units"].items():
        failing = sum(1 for path in paths if path["slack"] < 0)
        more = "+" if failing == len(paths) else ""
        print(f"  {unit:<13} {min(path['slack'] for path in paths):8.1f} {failing:>7}{more}")

    # The estimate lists only the latest paths of the top, so a unit that
    # ends none of them has at least the slack of the whole.
    if estimates:
        print("\nWorst setup slack by unit, layout estimate (ps):")
        for unit, path in estimates.items():
            if path is None:
                print(f"  {unit:<13} >= {summary['estimate']:.1f}, ends none of the latest paths")
            else:
                print(path_line(path, unit))

    everything = [dict(path, unit=unit) for unit, paths in summary["units"].items() for path in paths]
    print(f"\n{args.worst} worst distinct paths, ideal clock (ps), copies of a generate loop folded:")
    for path in distinct(everything)[:args.worst]:
        print(path_line(path, path["unit"]))

    print("\nWorst distinct paths of each unit, ideal clock (ps):")
    for unit, paths in summary["units"].items():
        print(f"{unit}:")
        for path in distinct(paths)[:args.per_unit]:
            print(path_line(path))
    return 0


if __name__ == "__main__":
    sys.exit(main())
