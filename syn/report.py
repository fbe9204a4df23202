#!/usr/bin/env python3
"""Print the size and timing of a synthesis run from its summary file."""

import json
import sys
from pathlib import Path


def slack(value):
    return "not timed" if value is None or abs(value) > 1e20 else f"{value:.0f} ps"


def main():
    summary_path = Path(sys.argv[1] if len(sys.argv) > 1 else "build/synth/summary.json")
    summary = json.loads(summary_path.read_text())

    print(f"Top:                  {summary['top']}")
    print(f"Cells:                {summary['cells']}")
    print(f"Registers:            {summary['registers']}")
    for name, count in summary["macros"].items():
        print(f"Macros {name}: {count}")
    print(f"Worst setup slack:    {slack(summary['setup_slack_estimate_ps'])} (layout estimate)")
    print(f"                      {slack(summary['setup_slack_ideal_ps'])} (ideal clock, before repair)")

    sections = (
        ("Worst paths by the layout estimate", "estimate_paths"),
        ("Worst endpoints with an ideal clock", "endpoints"),
        ("Worst paths with an ideal clock", "paths"),
    )
    for title, key in sections:
        print(f"\n{title}:")
        print(Path(summary[key]).read_text().rstrip())


if __name__ == "__main__":
    main()
