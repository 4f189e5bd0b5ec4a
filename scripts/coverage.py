#!/usr/bin/env python3
"""Merge the coverage data of a make test run, report it per unit and check the targets."""

import argparse
import glob
import os
import re
import subprocess
import sys

UNITS = [
    "sme_axi_in", "sme_trk", "sme_keys", "sme_aes", "sme_xts", "sme_ghash", "sme_mcache",
    "sme_walk", "sme_rekey", "sme_axi_out", "sme_csr",
]
LINE_TARGET = 90.0

# Suites whose data must be there: the top-level builds and every unit testbench
SUITES = ["top_default", "top_min", "unit_aes", "unit_ghash", "unit_rekey", "unit_meta"]

# Verilator merges the points of every instance of a module, so a file of rtl/common is
# counted in every unit that instantiates it, and a line of it counts as covered when any
# instance covered it
COMMON = re.compile(r"^\s*(sme_[a-z0-9_]+)\s*(?:#|u_)", re.M)

# Branch points (both arms of an if, every case item) are counted with the lines
LINE_KINDS = ("line", "branch")

POINT = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    print(f"FAIL coverage: {message}")
    sys.exit(1)


def parse_point(text):
    fields = {}
    for item in text.split("\x01")[1:]:
        key, _, value = item.partition("\x02")
        fields[key] = value
    return fields


def common_users(root):
    # Units that instantiate each module of rtl/common
    common = {os.path.basename(path)[:-3]
              for path in glob.glob(os.path.join(root, "rtl", "common", "*.sv"))}
    users = {}
    for unit in UNITS:
        for path in glob.glob(os.path.join(root, "rtl", unit[4:], "*.sv")):
            with open(path) as text:
                for module in COMMON.findall(text.read()):
                    if module in common:
                        users.setdefault(module, set()).add(unit)
    return users


def units_of(path, users):
    match = re.search(r"(?:^|/)rtl/([a-z_]+)/([a-z0-9_]+)\.sv$", path)
    if not match:
        return None
    folder, module = match.groups()
    if folder == "common":
        return sorted(users.get(module, {"other"}))
    if "sme_" + folder in UNITS:
        return ["sme_" + folder]
    return ["other"]


def merge(files, target, jobs):
    # Groups of files in parallel, then the groups, because one verilator_coverage reads
    # about 25 MB of data a second
    groups = [files[k:k + 12] for k in range(0, len(files), 12)]
    parts = [f"{target}.part{k}" for k in range(len(groups))]
    running = []
    for group, part in zip(groups, parts):
        running.append(subprocess.Popen(["verilator_coverage", "--write", part] + group,
                                        stdout=subprocess.DEVNULL, stderr=subprocess.PIPE,
                                        text=True))
        if len(running) >= jobs:
            wait_merge(running.pop(0))
    for process in running:
        wait_merge(process)
    process = subprocess.Popen(["verilator_coverage", "--write", target] + parts,
                               stdout=subprocess.DEVNULL, stderr=subprocess.PIPE, text=True)
    wait_merge(process)
    for part in parts:
        os.remove(part)


def wait_merge(process):
    _, error = process.communicate()
    if process.returncode != 0:
        fail(f"verilator_coverage --write failed: {error.strip()[-400:]}")


def bin_of(fields):
    # Cover properties by file and label, or by line where a cover has no label
    module = os.path.basename(fields["f"])[:-3]
    label = fields.get("o", "cover")
    if label == "cover":
        label = f"line{fields['l']}"
    return f"cover.{module}.{label}"


def listed_bins(plan):
    # Bins named in the test plan's section on uncovered bins, up to its next heading
    with open(plan) as text:
        lines = text.read().splitlines()
    names = set()
    inside = False
    for index, line in enumerate(lines):
        underline = index + 1 < len(lines) and re.match(r"^[-~=^]{4,}$", lines[index + 1])
        if underline and line.strip():
            inside = line.strip() == "Uncovered bins"
            continue
        if inside:
            names.update(re.findall(r"``([a-z_0-9.\[\]]+)``", line))
    return names


def known_units(path):
    units = set()
    if os.path.exists(path):
        with open(path) as text:
            for line in text:
                match = re.match(r"^coverage_(sme_[a-z_]+)\s", line)
                if match:
                    units.add(match.group(1))
    return units


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", help="build folder of make test")
    parser.add_argument("--suites", default=",".join(SUITES),
                        help="suites to read, every one by default")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", os.cpu_count())))
    parser.add_argument("--root", default=os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    args = parser.parse_args()

    build = os.path.abspath(args.build)
    out = os.path.join(build, "coverage")
    os.makedirs(out, exist_ok=True)

    # Data files, every suite present
    data = []
    bins_files = []
    suites = args.suites.split(",")
    print("suites read: " + " ".join(suites))
    for suite in suites:
        found = sorted(glob.glob(os.path.join(build, suite, "cov", "*.dat")))
        if not found:
            fail(f"no coverage data from {suite} (run make test with COVERAGE=1)")
        data += found
        bins_files += sorted(glob.glob(os.path.join(build, suite, "cov", "*.bins")))
    if not bins_files:
        fail("no functional coverage bins written")

    merged = os.path.join(out, "merged.dat")
    merge(data, merged, args.jobs)
    if not os.path.exists(merged):
        fail("verilator_coverage wrote no merged file")
    result = subprocess.run(["verilator_coverage", "--annotate", os.path.join(out, "annotated"),
                             "--annotate-min", "1", merged], capture_output=True, text=True,
                            cwd=args.root)
    if result.returncode != 0:
        fail(f"verilator_coverage --annotate failed: {result.stderr.strip()[-400:]}")

    # Points: a line or toggle point counts once per unit, covered if any instance hit it
    users = common_users(args.root)
    points = {"line": {}, "toggle": {}}
    cover_bins = {}
    with open(merged, encoding="latin-1") as text:
        for number, line in enumerate(text, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = POINT.match(line)
            if not match:
                fail(f"unparsed line {number} of {merged}: {line[:120]}")
            fields = parse_point(match.group(1))
            count = int(match.group(2))
            kind = fields.get("t")
            if kind == "user":
                name = bin_of(fields)
                cover_bins[name] = cover_bins.get(name, 0) + count
                continue
            if kind in LINE_KINDS:
                kind = "line"
            if kind not in points:
                fail(f"unknown point type {kind} on line {number} of {merged}")
            units = units_of(fields["f"], users)
            if units is None:
                fail(f"point outside rtl on line {number}: {fields.get('f')}")
            path = re.search(r"(?:^|/)(rtl/.*)$", fields["f"]).group(1)
            for unit in units:
                key = (unit, path, fields["l"], fields.get("n", ""), fields.get("o", ""))
                points[kind][key] = points[kind].get(key, 0) + count

    # Per unit figures
    status = 0
    known = known_units(os.path.join(args.root, "dv", "known_issues.txt"))
    rows = []
    for unit in UNITS + ["other"]:
        figures = []
        for kind in ("line", "toggle"):
            mine = [count for key, count in points[kind].items() if key[0] == unit]
            hit = sum(1 for count in mine if count > 0)
            figures.append((hit, len(mine)))
        rows.append((unit, figures))

    uncovered = os.path.join(out, "uncovered_lines.txt")
    with open(uncovered, "w") as listing:
        for key in sorted(points["line"]):
            if points["line"][key] == 0:
                unit, path, line, column, what = key
                listing.write(f"{unit} {path}:{line} {what}\n")

    print(f"{'Unit':<14} {'Lines':>15} {'Line %':>7} {'Toggles':>17} {'Toggle %':>8}  Verdict")
    for unit, ((line_hit, lines), (toggle_hit, toggles)) in rows:
        if lines == 0 and unit != "other":
            print(f"FAIL coverage: unit {unit} has no line points")
            status = 1
            continue
        line_pct = 100.0 * line_hit / lines if lines else 0.0
        toggle_pct = 100.0 * toggle_hit / toggles if toggles else 0.0
        verdict = ""
        if unit != "other":
            if line_pct >= LINE_TARGET:
                verdict = "pass"
            elif unit in known:
                verdict = "known issue"
            else:
                verdict = "FAIL"
                status = 1
        print(f"{unit:<14} {line_hit:>7}/{lines:<7} {line_pct:>6.1f}% {toggle_hit:>8}/{toggles:<8} "
              f"{toggle_pct:>7.1f}%  {verdict}")

    # Functional bins: harness counters and cover properties
    bins = {}
    for path in bins_files:
        with open(path) as text:
            for number, line in enumerate(text, 1):
                parts = line.split()
                if len(parts) != 2 or not parts[1].isdigit():
                    fail(f"unparsed line {number} of {path}: {line.strip()[:120]}")
                bins[parts[0]] = bins.get(parts[0], 0) + int(parts[1])
    bins.update(cover_bins)
    listed = listed_bins(os.path.join(args.root, "doc", "test_plan.rst"))
    missed = [name for name, count in sorted(bins.items()) if count == 0]
    print()
    print(f"functional bins: {len(bins) - len(missed)} of {len(bins)} hit")
    for name, count in sorted(bins.items()):
        print(f"BIN {name} {count}")
    for name in missed:
        if name in listed:
            print(f"UNCOVERED {name} (listed in the test plan)")
        else:
            print(f"FAIL coverage: bin {name} was never hit and is not listed in the test plan")
            status = 1
    print(f"uncovered line points: {uncovered}")
    missing = [suite for suite in SUITES if suite not in suites]
    if missing:
        print("FAIL coverage: partial report, suites not read: " + " ".join(missing))
        status = 1
    print("coverage: " + ("pass" if status == 0 else "FAIL"))
    return status


if __name__ == "__main__":
    sys.exit(main())
