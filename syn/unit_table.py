#!/usr/bin/env python3
"""Print the table of split units from the timing summaries of make synth."""

import sys
from pathlib import Path

KEYS = ("cells", "flops", "macros", "stdcell_area_um2", "macro_area_um2", "setup_WC_wns_ps")


def summary(path):
    """Leading figures of a synth_summary.txt and its table of units."""
    figures = {}
    units = {}
    section = None
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            section = "end"
            continue
        if len(words) == 1:
            section = words[0]
            continue
        if section is None and len(words) == 2:
            figures[words[0]] = words[1]
        elif section == "units" and words[0] != "unit" and len(words) == len(KEYS) + 1:
            units[words[0]] = dict(zip(KEYS, words[1:]))
    return figures, units


def main():
    reports = Path(sys.argv[1])
    names = sys.argv[2:]
    joined_path = reports / "lc_bridge" / "base" / "synth_summary.txt"
    joined, joined_units = summary(joined_path) if joined_path.is_file() else ({}, {})

    header = ("unit",) + KEYS + ("setup_WC_wns_ps_joined",)
    print(" ".join(header))
    for name in names:
        path = reports / name / "unit" / "synth_summary.txt"
        if path.is_file():
            figures, _ = summary(path)
            row = [figures.get(key, "missing") for key in KEYS]
        else:
            row = ["not_finished"] * len(KEYS)
        row.append(joined_units.get(name, {}).get("setup_WC_wns_ps", "none"))
        print(" ".join([name] + row))
    if joined:
        print(f"whole design: setup WC {joined.get('setup_WC_wns_ps')} ps, "
              f"hold BC {joined.get('hold_BC_wns_ps')} ps, {joined.get('cells')} cells")
    else:
        print("whole design: no joined timing")


if __name__ == "__main__":
    main()
