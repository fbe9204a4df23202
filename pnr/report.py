#!/usr/bin/env python3
"""Print the layout and equivalence results of every unit and fail on any miss."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
STEPS = ("synth", "layout", "equivalence")
STEP_LOGS = {"synth": "synth/synth.log", "layout": "flow/flow.log", "equivalence": "equivalence/run.log"}
VERDICTS = {
    0: "equivalent",
    1: "not equivalent",
    2: "no answer",
    3: "netlist refused",
    4: "job refused",
    5: "could not run",
}
SIGNOFF_LINE = re.compile(r"^(setup_slack|hold_slack) (WC|BC) (-?\d+(?:\.\d+)?)$|^(cells|macros|unrouted_nets) (\d+)$|^(area_um2) (\d+(?:\.\d+)?)$")


class ReportError(Exception):
    pass


def read_text(path):
    try:
        return path.read_text()
    except OSError as error:
        raise ReportError(f"missing {path}") from error


def read_signoff(path):
    figures = {}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        match = SIGNOFF_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        if match.group(1):
            figures[(match.group(1), match.group(2))] = float(match.group(3))
        elif match.group(4):
            figures[match.group(4)] = int(match.group(5))
        else:
            figures[match.group(6)] = float(match.group(7))
    wanted = [(kind, corner) for kind in ("setup_slack", "hold_slack") for corner in CORNERS]
    wanted += ["cells", "macros", "area_um2", "unrouted_nets"]
    for key in wanted:
        if key not in figures:
            raise ReportError(f"{path} has no {' '.join(key) if isinstance(key, tuple) else key}")
    return figures


def router_drc(path):
    try:
        metrics = json.loads(read_text(path))
    except ValueError as error:
        raise ReportError(f"cannot read {path}: {error}") from error
    count = metrics.get("detailedroute__route__drc_errors")
    if not isinstance(count, int) or count < 0:
        raise ReportError(f"{path} has no DRC count")
    return count


def final_drc(path):
    """Violations in the check of the filled layout. Each starts with its type."""
    count = 0
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line[0].isspace():
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
    return count


def seconds(unit_folder, step):
    text = read_text(unit_folder / f"{step}.seconds").strip()
    if not text.isdigit():
        raise ReportError(f"{unit_folder / step}.seconds holds '{text}'")
    return int(text)


def unit_result(build, unit):
    folder = build / unit
    flow_reports = folder / "flow" / "reports" / "asap7" / unit / "base"
    flow_logs = folder / "flow" / "logs" / "asap7" / unit / "base"
    result = {"unit": unit, "size": "", "failures": [], "times": {}, "verdict": ""}

    size_file = folder / "size"
    result["size"] = size_file.read_text().strip() if size_file.exists() else "?"

    for step in STEPS:
        try:
            result["times"][step] = seconds(folder, step)
        except ReportError:
            result["times"][step] = None

    # A step that did not finish stops the unit, and its log tells why.
    for step in ("synth", "layout"):
        if not (folder / f"{step}.done").exists():
            log = folder / STEP_LOGS[step]
            errors = []
            if log.exists():
                errors = [line.strip() for line in log.read_text(errors="replace").splitlines() if "ERROR" in line]
            reason = f": {errors[0]}" if errors else ""
            result["failures"].append(f"{step} did not finish (see {log}){reason}")
            result["verdict"] = "not run"
            return result

    try:
        figures = read_signoff(flow_reports / "6_signoff.rpt")
        result.update(figures)
        result["drc"] = router_drc(flow_logs / "5_2_route.json")
        result["final_drc"] = final_drc(flow_reports / "6_drc.rpt")
    except ReportError as error:
        result["failures"].append(str(error))
    else:
        for kind in ("setup_slack", "hold_slack"):
            for corner in CORNERS:
                if figures[(kind, corner)] < 0:
                    result["failures"].append(f"{kind.replace('_', ' ')} at {corner} is {figures[(kind, corner)]} ps")
        if result["drc"]:
            result["failures"].append(f"{result['drc']} DRC violations after routing")
        if result["final_drc"]:
            result["failures"].append(f"{result['final_drc']} DRC violations in the filled layout")
        if figures["unrouted_nets"]:
            result["failures"].append(f"{figures['unrouted_nets']} unrouted nets")
    try:
        code = int(read_text(folder / "equivalence" / "exit_code").strip())
    except (ReportError, ValueError):
        result["verdict"] = "not run"
        result["failures"].append(f"the equivalence check left no exit code (see {folder / STEP_LOGS['equivalence']})")
        return result
    result["verdict"] = VERDICTS.get(code, f"exit {code}")
    if code != 0:
        result["failures"].append(f"equivalence: {result['verdict']} (see {folder / STEP_LOGS['equivalence']})")
    elif read_text(folder / "equivalence" / "golden_x").strip() != "free":
        result["verdict"] += " (x as don't care)"
    return result


def cell(value, digits=1):
    if value is None:
        return "-"
    if isinstance(value, float):
        return f"{value:.{digits}f}"
    return str(value)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    results = [unit_result(args.build, unit) for unit in args.units]
    header = ["unit", "size", "cells", "macros", "area um2", "setup WC", "hold WC", "setup BC", "hold BC",
              "DRC", "unrouted", "equivalence", "synth s", "layout s", "eq s", "result"]
    rows = []
    for result in results:
        rows.append([
            result["unit"], result["size"], cell(result.get("cells")), cell(result.get("macros")),
            cell(result.get("area_um2")),
            cell(result.get(("setup_slack", "WC"))), cell(result.get(("hold_slack", "WC"))),
            cell(result.get(("setup_slack", "BC"))), cell(result.get(("hold_slack", "BC"))),
            cell(result.get("drc")), cell(result.get("unrouted_nets")), result["verdict"],
            cell(result["times"]["synth"]), cell(result["times"]["layout"]), cell(result["times"]["equivalence"]),
            "FAIL" if result["failures"] else "pass",
        ])
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(value).ljust(width) for value, width in zip(row, widths)).rstrip())
    print("Slack in ps. Cells and area leave out fill, decap and tap cells.")

    failed = [result for result in results if result["failures"]]
    for result in failed:
        for failure in result["failures"]:
            print(f"{result['unit']}: {failure}")
    print(f"{len(results) - len(failed)} of {len(results)} units passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
