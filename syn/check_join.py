#!/usr/bin/env python3
"""Check the split netlists before they are joined into lc_bridge."""

import re
import sys
from pathlib import Path

MODULE = re.compile(r"^module\s+(\S+)\s*\(", re.M)
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:(\[\d+:\d+\])\s+)?(\S+?)\s*;", re.M)


def modules(text):
    """Module name and body of every module in a yosys netlist."""
    found = {}
    starts = list(MODULE.finditer(text))
    for index, match in enumerate(starts):
        end = text.find("\nendmodule", match.end())
        if end < 0:
            sys.exit(f"module {match.group(1)} has no endmodule")
        found[match.group(1).lstrip("\\")] = text[match.end():end]
    return found


def ports(body):
    return {name.lstrip("\\"): (direction, width or "[0:0]")
            for direction, width, name in PORT.findall(body)}


def main():
    arguments = sys.argv[1:]
    stubs = set()
    while arguments and arguments[0] == "--stub":
        stubs.add(arguments[1])
        arguments = arguments[2:]
    if len(arguments) < 3:
        sys.exit("usage: check_join.py [--stub UNIT]... RESULTS_DIR TOP UNIT:CHILD,CHILD ...")
    results = Path(arguments[0])
    top = arguments[1]
    children = {}
    for item in arguments[2:]:
        unit, _, names = item.partition(":")
        children[unit] = [name for name in names.split(",") if name]

    netlists = {}
    owner = {}
    errors = []
    for unit in children:
        if unit in stubs:
            if children[unit]:
                errors.append(f"{unit}: only a unit without child units can be left empty")
            print(f"{unit}: left empty")
            continue
        path = results / unit / "split" / "1_2_yosys.v"
        if not path.is_file():
            errors.append(f"{unit}: no netlist at {path}")
            continue
        netlists[unit] = modules(path.read_text())
        if unit not in netlists[unit]:
            errors.append(f"{unit}: netlist has no module {unit}")
        for name in netlists[unit]:
            if name in owner:
                errors.append(f"module {name} is in the netlists of {owner[name]} and {unit}")
            owner.setdefault(name, unit)
    if errors:
        sys.exit("\n".join(errors))

    reached = {top}
    for unit, names in children.items():
        if not names:
            continue
        boxes = modules((results / unit / "split" / "1_1_unit_ports.v").read_text())
        text = "\n".join(netlists[unit].values())
        for child in names:
            reached.add(child)
            if child not in boxes:
                errors.append(f"{unit}: no port list for black box {child}")
                continue
            instances = re.findall(rf"^\s*\\?{re.escape(child)}\s+(\S+)\s*\(", text, re.M)
            if len(instances) != 1:
                errors.append(f"{unit}: {len(instances)} instances of {child}, expected one")
            if child in stubs:
                continue
            if child not in netlists:
                errors.append(f"{unit}: child {child} has no split run")
                continue
            expected = ports(boxes[child])
            actual = ports(netlists[child][child])
            for name in sorted(set(expected) | set(actual)):
                if expected.get(name) != actual.get(name):
                    errors.append(f"{unit}/{child}: port {name} is {expected.get(name)} "
                                  f"in the parent and {actual.get(name)} in the unit")
            print(f"{unit}: {child} instance {' '.join(instances)}, {len(expected)} ports match")
    for unit in children:
        if unit not in reached:
            errors.append(f"{unit}: not instantiated by any other unit")
    if errors:
        sys.exit("\n".join(errors))


if __name__ == "__main__":
    main()
