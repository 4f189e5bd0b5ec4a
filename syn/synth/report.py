#!/usr/bin/env python3
"""Collect the synthesis and timing results of sme_top and check them."""

import json
import re
import sys
from pathlib import Path

UNITS = ["sme_axi_in", "sme_trk", "sme_keys", "sme_aes", "sme_xts",
         "sme_ghash", "sme_axi_out", "sme_csr"]
FLOP_BITS_MAX = 4096


def liberty_areas(paths):
    areas = {}
    for path in paths:
        cell = None
        for line in Path(path).read_text().splitlines():
            match = re.match(r"\s*cell\s*\(\s*\"?([\w]+)\"?\s*\)", line)
            if match:
                cell = match.group(1)
                continue
            match = re.match(r"\s*area\s*:\s*([0-9.eE+-]+)", line)
            if match and cell and cell not in areas:
                areas[cell] = float(match.group(1))
    return areas


def unit_totals(modules, areas, name, missing):
    """Leaf cells, area, macros and macro area of a module and everything below it."""
    cells = area = macros = macro_area = 0
    for cell_type, count in modules[name]["num_cells_by_type"].items():
        key = "\\" + cell_type if ("\\" + cell_type) in modules else cell_type
        if key in modules:
            sub = unit_totals(modules, areas, key, missing)
            cells += count * sub[0]
            area += count * sub[1]
            macros += count * sub[2]
            macro_area += count * sub[3]
        elif cell_type.startswith("fake"):
            macros += count
            macro_area += count * areas.get(cell_type, 0.0)
            if cell_type not in areas:
                missing.add(cell_type)
        else:
            cells += count
            area += count * areas.get(cell_type, 0.0)
            if cell_type not in areas:
                missing.add(cell_type)
    return cells, area, macros, macro_area


def sections(text):
    found = {}
    name = None
    for line in text.splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            found[name] = []
        elif name:
            found[name].append(line)
    return found


def port_groups(paths):
    """One line per pair of port names: path count and worst slack."""
    groups = {}
    for line in paths:
        fields = line.split()
        key = (fields[1].split("[")[0], fields[3].split("[")[0])
        slack = float(fields[0])
        count, worst = groups.get(key, (0, slack))
        groups[key] = (count + 1, min(worst, slack))
    return [f"  {start} -> {end}: {count} paths, worst slack {worst:.1f} ps"
            for (start, end), (count, worst) in sorted(groups.items())]


def check_timing(build, top, whole, out, detail, errors):
    log = build / f"sta_{top}.log"
    if not log.exists():
        errors.append(f"no timing report for {top}")
        return
    text = log.read_text()
    found = sections(text)
    wanted = ["worst paths", "worst path", "summary", "end"]
    if whole:
        wanted += ["input to output paths", "reset to output paths", "unit slack"]
    for name in wanted:
        if name not in found:
            errors.append(f"timing report of {top} has no section '{name}'")
    for line in text.splitlines():
        if re.match(r"^(Error|\[ERROR)", line):
            errors.append(f"sta on {top}: " + line.strip())

    out.append("")
    if whole:
        comb = [line[5:] for line in found.get("input to output paths", [])
                if line.startswith("comb ")]
        if not any(line.startswith("input to output path count")
                   for line in found.get("input to output paths", [])):
            errors.append("input to output check did not finish")
        out.append(f"Combinational paths from an input to an output port: {len(comb)}")
        out.extend(port_groups(comb))
        detail.append("Combinational paths from an input to an output port, slack in ps")
        detail.extend("  " + line.strip() for line in comb)
        if comb:
            errors.append(f"{len(comb)} combinational input to output paths")
        resets = [line[6:] for line in found.get("reset to output paths", [])
                  if line.startswith("reset ") and not line.startswith("reset to")]
        if not any(line.startswith("reset to output path count")
                   for line in found.get("reset to output paths", [])):
            errors.append("reset to output check did not finish")
        out.append("")
        out.append(f"Reset gates on output valids and readies (allowed): {len(resets)}")
        out.extend(port_groups(resets))
        out.append("")
        out.append("Worst setup slack per unit (ps, endpoints inside the unit)")
        for line in found.get("unit slack", []):
            if line.startswith("unit "):
                out.append("  " + line[5:])
        out.append("")
        out.append("Worst setup paths of sme_top at 1667 ps, ports with 333 ps outside")
    else:
        out.append(f"Worst setup paths of {top} at 1667 ps, ports flop to flop")
    worst = [line for line in found.get("worst paths", []) if line.strip()]
    out.extend(worst)
    if "worst paths" in found and len(worst) < 2:
        errors.append(f"no worst path listed for {top}")

    slack = None
    tns = None
    for line in found.get("summary", []):
        match = re.match(r"worst slack max\s+(\S+)", line)
        if match:
            slack = float(match.group(1))
        match = re.match(r"tns max\s+(\S+)", line)
        if match:
            tns = match.group(1)
    if slack is None:
        errors.append(f"no worst slack in the timing report of {top}")
    else:
        out.append(f"Worst setup slack of {top}: {slack:.1f} ps, total negative slack {tns} ps")
        if slack < 0:
            errors.append(f"negative setup slack {slack:.1f} ps in {top}")


def main():
    build = Path(sys.argv[1])
    libs = sys.argv[2].split()
    standalone = [entry.split(":") for entry in sys.argv[3].split()]
    errors = []
    out = []
    detail = []

    # Cells and area per unit
    areas = liberty_areas(libs)
    missing = set()
    stats = {}
    for top in ["sme_top"] + [entry[1] for entry in standalone]:
        path = build / f"stat_{top}.json"
        if path.exists():
            stats[top] = json.loads(path.read_text())["modules"]
        else:
            errors.append(f"no cell statistics for {top}")
    own_run = {entry[0]: entry[1] for entry in standalone}
    out.append("Cells and area per unit (um2, ASAP7 RVT slow corner)")
    out.append(f"{'unit':<12} {'instance':<12} {'cells':>9} {'area':>11} {'macros':>7} {'macro area':>11}")
    for unit in UNITS:
        top = "sme_top"
        if unit in own_run:
            top = own_run[unit]
        modules = stats.get(top, {})
        names = [name for name in modules if name.lstrip("\\").startswith(unit + "$")]
        if not names:
            out.append(f"{unit:<12} {'-':<12} not found in {top}")
            errors.append(f"{unit} not found in {top}")
            continue
        instance = names[0].split("$", 1)[1].split(".", 1)[1]
        cells, area, macros, macro_area = unit_totals(modules, areas, names[0], missing)
        note = f"  (own run in {top})" if top != "sme_top" else ""
        out.append(f"{unit:<12} {instance:<12} {cells:>9} {area:>11.1f} {macros:>7} {macro_area:>11.1f}{note}")
    top = [name for name in stats.get("sme_top", {}) if name.lstrip("\\") == "sme_top"]
    if top:
        cells, area, macros, macro_area = unit_totals(stats["sme_top"], areas, top[0], missing)
        out.append(f"{'sme_top':<12} {'':<12} {cells:>9} {area:>11.1f} {macros:>7} {macro_area:>11.1f}")
    else:
        errors.append("cell statistics have no sme_top")
    if missing:
        errors.append("cells without area: " + " ".join(sorted(missing)))

    # Arrays left to flops
    big = []
    for top in ["sme_top"] + [entry[1] for entry in standalone]:
        memories = build / f"memories_{top}.txt"
        if not memories.exists():
            errors.append(f"memory list of {top} missing")
            continue
        for cell in re.split(r"\n\s*cell ", memories.read_text()):
            size = re.search(r"parameter \\SIZE (\d+)", cell)
            width = re.search(r"parameter \\WIDTH (\d+)", cell)
            if size and width and int(size.group(1)) * int(width.group(1)) > FLOP_BITS_MAX:
                big.append(f"{top} {cell.split()[1]} {size.group(1)}x{width.group(1)}")
    out.append("")
    out.append(f"Arrays over {FLOP_BITS_MAX} bits left to flops: {len(big)}")
    out.extend("  " + line for line in big)
    if big:
        errors.append(f"{len(big)} arrays over {FLOP_BITS_MAX} bits became flops")

    # Timing of the whole design, then of the units run on their own
    for top in ["sme_top"] + [entry[1] for entry in standalone]:
        check_timing(build, top, top == "sme_top", out, detail, errors)

    # Run cost
    out.append("")
    for top in ["sme_top"] + [entry[1] for entry in standalone]:
        usage = build / f"synth_{top}.time"
        text = usage.read_text() if usage.exists() else ""
        wall = re.search(r"Elapsed \(wall clock\) time.*: (\S+)", text)
        peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
        if wall and peak:
            out.append(f"Yosys on {top}: wall time {wall.group(1)}, peak memory "
                       f"{int(peak.group(1)) / 1e6:.2f} GB")
        else:
            errors.append(f"no Yosys run figures for {top}")

    out.append("")
    if errors:
        out.append("FAIL")
        out.extend("  " + error for error in errors)
    else:
        out.append("PASS")
    (build / "report.txt").write_text("\n".join(out + [""] + detail) + "\n")
    print("\n".join(out))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
