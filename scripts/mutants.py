#!/usr/bin/env python3
"""Draws one-line RTL faults into the mutant table and runs them against their tests."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

# Fixed operator list: pattern, replacement, kind of change
OPERATORS = [
    (r"==", "!=", "relational"),
    (r"!=", "==", "relational"),
    (r"&&", "||", "logical"),
    (r"\|\|", "&&", "logical"),
    (r"(?<![<>=!-])>(?![=>])", ">=", "relational"),
    (r">=", ">", "relational"),
    (r"1'b1", "1'b0", "constant"),
    (r"1'b0", "1'b1", "constant"),
    (r"\+ 1", "- 1", "arithmetic"),
    (r"- 1", "+ 1", "arithmetic"),
    (r"!(?!=)", "", "negation"),
    (r"~(?![&|^])", "", "negation"),
    (r" & ", " | ", "bitwise"),
    (r" \| ", " & ", "bitwise"),
]

CONTROL_WORDS = re.compile(
    r"(?i)valid|ready|state|full|empty|pending|busy|grant|free|done|count|ptr|head|tail|fill|"
    r"stage|timer|commit|start|accept|taken|push|pop|lock|armed|hold|_we\b|_req\b"
)

CONDITIONS = re.compile(r"\bif\b|\bcase\b|==|!=|&&|\|\||\?")

FIELDS = ["id", "unit", "file", "line", "occurrence", "class", "old", "new", "test", "status", "reason"]


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(path, rows):
    with open(path, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def candidate_lines(path):
    """Lines of logic outside assertions and comments that an operator applies to."""
    lines = open(path).read().split("\n")
    result = []
    in_assertions = False
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_assertions = True
        if in_assertions:
            if stripped.startswith("`endif"):
                in_assertions = False
            continue
        code = stripped.split("//")[0]
        if not code or code.startswith(("import", "parameter", "localparam", "typedef", "module", "input", "output")):
            continue
        ops = [i for i, (pattern, _, _) in enumerate(OPERATORS) if re.search(pattern, code)]
        if ops:
            # Control logic decides a condition or drives a flag, state,
            # pointer or counter; data logic computes a value or a field
            target = re.split(r"<=|(?<![=!<>])=(?!=)", code, maxsplit=1)[0]
            control = bool(
                CONDITIONS.search(code)
                or CONTROL_WORDS.search(target)
                or re.search(r"<?= *1'b[01] *;", code)
            )
            result.append((number, text, ops, "control" if control else "data"))
    return result


def shuf_pick(items, seed, count):
    """Picks count items with shuf, seeded, so the draw can be repeated."""
    if not items or count <= 0:
        return []
    source = f"/tmp/lc_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    output = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input=text, capture_output=True, text=True, check=True,
    ).stdout.split()
    os.remove(source)
    return [items[int(i)] for i in output]


def occurrence_of(lines, index, old):
    """Which of the lines holding the old text the line at index is, as k/n."""
    matches = [i for i, text in enumerate(lines) if text.strip() == old]
    return f"{matches.index(index) + 1}/{len(matches)}" if index in matches else ""


def draw(args):
    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    for spec in args.unit:
        unit, files, test, control_count, data_count = spec.split(":")
        candidates = []
        for path in files.split(","):
            for number, text, ops, cls in candidate_lines(path):
                if (path, str(number)) not in taken:
                    candidates.append((path, number, text, ops, cls))
        control = [c for c in candidates if c[4] == "control"]
        data = [c for c in candidates if c[4] == "data"]
        picks = shuf_pick(control, args.seed + next_id, int(control_count))
        picks += shuf_pick(data, args.seed + next_id + 1, int(data_count))
        for path, number, text, ops, cls in picks:
            lines = open(path).read().split("\n")
            op_index = ops[(args.seed + number) % len(ops)]
            pattern, replacement, _ = OPERATORS[op_index]
            new = re.sub(pattern, replacement, text, count=1)
            rows.append({
                "id": str(next_id), "unit": unit, "file": path, "line": str(number),
                "occurrence": occurrence_of(lines, number - 1, text.strip()), "class": cls, "old": text.strip(), "new": new.strip(), "test": test, "status": "drawn",
                "reason": "",
            })
            next_id += 1
    write_table(args.table, rows)


# The flags of the test builds in the Makefile, without line coverage
BUILD_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique",
    "--output-split", "20000", "--output-split-cfuncs", "500", "--output-groups", "0",
    "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_SLOW=-O0", "-MAKEFLAGS", "OPT_GLOBAL=-O1",
]


def copy_rtl(workdir):
    if os.path.exists(workdir):
        shutil.rmtree(workdir)
    shutil.copytree("rtl", os.path.join(workdir, "rtl"))


def apply_mutant(row, workdir):
    copy_rtl(workdir)
    path = os.path.join(workdir, row["file"])
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Edits above the line move it, so we follow its text: the only line
        # holding it, or the same occurrence while the file holds as many
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        position, _, count = row.get("occurrence", "").partition("/")
        if len(matches) == 1:
            index = matches[0]
        elif count and len(matches) == int(count):
            index = matches[int(position) - 1]
        else:
            return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    return True


def build_copy(workdir, build, bench, jobs):
    """Verilates and compiles the RTL copy in workdir with the bench around it."""
    top, filelist, _ = bench
    # The build runs inside the copy with relative paths, so every mutant
    # generates the same code for the files it leaves alone
    root = os.path.relpath(os.getcwd(), workdir)
    with open(os.path.join(workdir, "rtl.f"), "w") as handle:
        for line in open("rtl/lc_bridge.f"):
            handle.write(line.strip() + "\n")
    with open(os.path.join(workdir, "tb.f"), "w") as handle:
        for line in open(filelist):
            line = line.strip()
            if line.startswith("+incdir+"):
                line = "+incdir+" + os.path.join(root, line[len("+incdir+"):])
            elif line and not line.startswith(("-", "+", "#", "//")):
                line = os.path.join(root, line)
            handle.write(line + "\n")
    # Verilator's parallel writer does not create the output folder itself
    os.makedirs(os.path.join(workdir, "obj"), exist_ok=True)
    command = ["verilator"] + BUILD_FLAGS + [
        "-j", str(jobs), "-f", "rtl.f", "-f", "tb.f", "--top-module", top, "-Mdir", "obj",
    ]
    # Each generated file is compiled on its own (no output groups), so the
    # compiler cache serves every file that a mutant leaves alone
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", os.path.abspath(os.path.join(build, "ccache")))
        env.setdefault("CCACHE_BASEDIR", os.path.abspath(build))
    return subprocess.run(command, capture_output=True, text=True, env=env, cwd=workdir)


def warm_cache(build, bench, jobs):
    """Builds the unchanged RTL once so that mutant builds find its objects cached."""
    workdir = os.path.abspath(os.path.join(build, f"base_{bench[0]}"))
    copy_rtl(workdir)
    result = build_copy(workdir, build, bench, jobs)
    if result.returncode != 0:
        raise SystemExit(f"unchanged {bench[0]} does not build:\n{result.stderr[-400:]}")


def run_one(row, build, bench):
    workdir = os.path.abspath(os.path.join(build, f"m{row['id']}"))
    if not apply_mutant(row, workdir):
        return row["id"], "line-gone", ""
    top, _, tests = bench
    test = row["test"]
    plusargs = ""
    for line in open(tests):
        parts = line.split(None, 1)
        if parts and parts[0] == test:
            plusargs = parts[1].strip() if len(parts) > 1 else ""
    # A mutant compiles few files, so each build takes one core
    result = build_copy(workdir, build, bench, 1)
    if result.returncode != 0:
        return row["id"], "no-build", result.stderr[-400:]
    try:
        sim = subprocess.run(
            [os.path.join(workdir, "obj", f"V{top}")] + plusargs.split() + ["+verilator+rand+reset+2"],
            capture_output=True, text=True, timeout=900,
        )
    except subprocess.TimeoutExpired:
        # A wall-clock time-out is no kill, only the testbench watchdog is
        return row["id"], "timeout", ""
    passed = sim.returncode == 0 and f"TEST PASSED {test}" in sim.stdout
    return row["id"], "survived" if passed else "killed", sim.stdout[-300:]


def bench_of(test, benches):
    """The testbench whose test list names the test."""
    for bench in benches:
        for line in open(bench[2]):
            parts = line.split(None, 1)
            if parts and parts[0] == test:
                return bench
    raise SystemExit(f"test {test} is in no test list")


def run(args):
    rows = read_table(args.table)
    benches = [
        ("tb_top", "dv/tb/tb.f", "dv/tb/tests.txt"),
        ("tb_link", "dv/link/tb.f", "dv/link/tests.txt"),
        ("tb_sf", "dv/sf/tb.f", "dv/sf/tests.txt"),
    ]
    joined = [row for row in rows if row["status"] in ("joined", "waived")]
    bench = {row["id"]: bench_of(row["test"], benches) for row in joined}
    os.makedirs(args.build, exist_ok=True)
    results = {}
    for used in [b for b in benches if b in bench.values()]:
        warm_cache(args.build, used, args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Top-level builds and tests take longest, so they start first
        futures = {}
        for row in sorted(joined, key=lambda row: benches.index(bench[row["id"]])):
            futures[pool.submit(run_one, row, args.build, bench[row["id"]])] = row
        for future in concurrent.futures.as_completed(futures):
            ident, outcome, detail = future.result()
            results[ident] = (outcome, detail)
    survivors = 0
    for row in joined:
        outcome, _ = results[row["id"]]
        waived = row["status"] == "waived"
        print(f"mutant {row['id']:>3} {row['unit']:<9} {outcome:<9} {'(waived) ' if waived else ''}{row['file']}:{row['line']}")
        if outcome == "survived" and not waived:
            survivors += 1
        if outcome in ("no-build", "line-gone", "timeout"):
            survivors += 1
    killed = sum(1 for row in joined if results[row["id"]][0] == "killed")
    waived = sum(1 for row in joined if row["status"] == "waived")
    print(f"mutants run {len(joined)}, killed {killed}, waived {waived}, "
          f"not killed and not waived {survivors}")
    return 1 if survivors else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--table", required=True)
    draw_parser.add_argument("--seed", type=int, default=20261220)
    draw_parser.add_argument("--unit", action="append", required=True,
                             help="unit:file[,file]:test:control_count:data_count")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--table", required=True)
    run_parser.add_argument("--build", required=True)
    run_parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
