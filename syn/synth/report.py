#!/usr/bin/env python3
"""Collect the unit and whole-design synthesis results of sme_top and check them."""

import json
import re
import sys
import time
from pathlib import Path

FLOP_BITS_MAX = 4096
EXCEPTION_TITLE = "Outputs not from a flop"
OUTPUT_CLASSES = ("input", "logic", "constant", "reset_only")
TIED = ("constant", "reset_only")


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


def module_totals(modules, areas, name, missing, skip=()):
    """Leaf cells, area, macros and macro area of a module and everything below it."""
    cells = area = macros = macro_area = 0
    for cell_type, count in modules[name]["num_cells_by_type"].items():
        key = "\\" + cell_type if ("\\" + cell_type) in modules else cell_type
        if cell_type.lstrip("\\") in skip:
            continue
        if key in modules:
            sub = module_totals(modules, areas, key, missing)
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


def summary(found):
    slack = tns = None
    for line in found.get("summary", []):
        match = re.match(r"worst slack max\s+(\S+)", line)
        if match:
            slack = float(match.group(1))
        match = re.match(r"tns max\s+(\S+)", line)
        if match:
            tns = float(match.group(1))
    return slack, tns


def read_timing(build, top, wanted, errors):
    log = build / f"sta_{top}.log"
    if not log.exists():
        errors.append(f"no timing report for {top}")
        return {}
    text = log.read_text()
    found = sections(text)
    for name in wanted:
        if name not in found:
            errors.append(f"timing report of {top} has no section '{name}'")
    for line in text.splitlines():
        if re.match(r"^(Error|\[ERROR)", line):
            errors.append(f"sta on {top}: " + line.strip())
    if summary(found)[0] is None:
        errors.append(f"no worst slack in the timing report of {top}")
    if "worst paths" in found and len([l for l in found["worst paths"] if l.strip()]) < 2:
        errors.append(f"no worst path listed for {top}")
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


def listed(found, section, tag, count_line, errors):
    lines = [line[len(tag) + 1:] for line in found.get(section, [])
             if line.startswith(tag + " ") and not line.startswith(count_line)]
    if not any(line.startswith(count_line) for line in found.get(section, [])):
        errors.append(f"section '{section}' did not finish")
    return lines


def output_exceptions(root, errors):
    """Unit outputs that the design document allows to leave from logic, by unit and port."""
    path = root / "doc" / "design.rst"
    if not path.exists():
        errors.append("doc/design.rst is missing, so no output exception could be read")
        return set()
    lines = path.read_text().splitlines()
    if EXCEPTION_TITLE not in lines:
        errors.append(f"doc/design.rst has no section '{EXCEPTION_TITLE}'")
        return set()

    # The first simple table of the section, if it has one: a rule, the header, a
    # rule, rows, a rule. Without a table no output is exempt.
    allowed = set()
    rules = 0
    body = lines[lines.index(EXCEPTION_TITLE) + 2:]
    for number, line in enumerate(body):
        if rules == 0 and number + 1 < len(body) and re.match(r"^[-~^]{3,}$", body[number + 1]):
            break
        if re.match(r"^\s*=+( +=+)+\s*$", line):
            rules += 1
            if rules == 3:
                break
            continue
        if rules != 2 or not line.strip():
            continue
        match = re.match(r"^\s*``(sme_\w+)``\s+``([\w.]+)``\s+\S", line)
        if match:
            allowed.add((match.group(1), match.group(2)))
        elif re.match(r"^\s*``", line):
            errors.append(f"unparsed row in the output exception table: {line.strip()}")
    if rules not in (0, 3):
        errors.append("the output exception table in doc/design.rst did not parse")
    return allowed


def unit_outputs(found, unit, errors):
    """Output bits of a unit alone that do not leave from a flop, grouped by port."""
    lines = found.get("outputs", [])
    ports = {}
    bits = 0
    total = None
    for line in lines:
        fields = line.split()
        if not fields:
            continue
        match = re.match(r"outputs not from a flop (\d+) of (\d+)$", line.strip())
        if match:
            total = int(match.group(1)), int(match.group(2))
            continue
        if len(fields) != 5 or fields[0] != "output" or fields[1] not in OUTPUT_CLASSES:
            errors.append(f"unparsed line in the output list of {unit}: {line.strip()}")
            continue
        _, kind, slack, port, start = fields
        name = port.split("[")[0]
        count, kinds, worst = ports.get(name, (0, set(), None))
        if slack != "-":
            worst = float(slack) if worst is None else min(worst, float(slack))
        ports[name] = (count + 1, kinds | {kind}, worst)
        bits += 1
    if total is None:
        errors.append(f"the output list of {unit} did not finish")
    elif total[0] != bits:
        errors.append(f"the output list of {unit} gives {total[0]} bits and lists {bits}")
    return ports, (total[1] if total else None)


def run_figures(build, unit):
    usage = build / f"synth_{unit}.time"
    text = usage.read_text() if usage.exists() else ""
    wall = re.search(r"Elapsed \(wall clock\) time.*: (\S+)", text)
    peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    if wall and peak:
        return wall.group(1), f"{int(peak.group(1)) / 1e6:.2f}"
    return None, None


def main():
    build = Path(sys.argv[1])
    libs = sys.argv[2].split()
    whole = sys.argv[3] == "yes"
    start = int(sys.argv[4])
    units = sys.argv[5:]
    errors = []
    out = []
    detail = []
    version = (build / "version.txt").read_text().strip()
    areas = liberty_areas(libs)
    missing = set()

    # Where each netlist came from
    origins = {}
    for unit in units + (["sme_top"] if whole else []):
        path = build / f"origin_{unit}.txt"
        if path.exists():
            origins[unit] = path.read_text().split()
        else:
            errors.append(f"no netlist origin for {unit}")
            origins[unit] = ["?"]
    out.append(f"Design {version}, ASAP7 RVT slow corner, 1667 ps, before placement")
    skipped = [unit for unit in units if origins[unit][0] == "skipped"]
    if skipped:
        out.append("NOT A WHOLE-DESIGN RESULT: left out as black boxes (SYNTH_SKIP): "
                   + " ".join(skipped))
        errors.append("units left out: " + " ".join(skipped))
    prebuilt = [unit for unit in units if origins[unit][0] == "prebuilt"]
    for unit in prebuilt:
        rtl = {"same": "its RTL is the same as this design's",
               "differs": "its RTL differs from this design's",
               "unknown": "whether its RTL matches this design is unknown"}[origins[unit][2]]
        out.append(f"{unit} was NOT synthesized in this run: its netlist is prebuilt from "
                   f"design {origins[unit][1]}, and {rtl}")
    if not prebuilt:
        out.append("Every other unit was synthesized in this run" if skipped
                   else "Every unit was synthesized in this run")

    # Cells, area and run cost per unit
    found = {unit: read_timing(build, unit, ["outputs", "worst path", "worst paths", "summary", "end"],
                               errors)
             for unit in units if unit not in skipped}
    top_found = {}
    unit_slack = {}
    if whole:
        top_found = read_timing(build, "sme_top", [
            "input to output paths", "reset to output paths", "worst path", "worst paths",
            "paths between units", "unit slack", "summary", "end"], errors)
        log = build / "sta_sme_top.log"
        text = log.read_text() if log.exists() else ""
        for module in re.findall(r"module (\S+) not found", text):
            if module not in skipped:
                errors.append(f"no netlist for {module} in the timing run of sme_top")
        for line in top_found.get("unit slack", []):
            fields = line.split()
            if len(fields) > 3 and fields[0] == "unit":
                unit_slack[fields[1]] = float(fields[3])
    out.append("")
    out.append("Cells and area (um2), Yosys run and worst setup slack (ps) per unit")
    out.append(f"{'unit':<16} {'cells':>9} {'area':>10} {'macros':>6} {'macro area':>10} "
               f"{'Yosys':>9} {'GB':>5} {'alone':>8} {'in top':>8}  netlist")
    totals = [0, 0.0, 0, 0.0]
    rows = list(units) + (["sme_top"] if whole else [])
    for unit in rows:
        if unit in skipped:
            out.append(f"{unit:<16} left out")
            continue
        path = build / f"stat_{unit}.json"
        if not path.exists():
            errors.append(f"no cell statistics for {unit}")
            continue
        modules = json.loads(path.read_text())["modules"]
        name = "\\" + unit if "\\" + unit in modules else unit
        if name not in modules:
            errors.append(f"cell statistics of {unit} have no module {unit}")
            continue
        figures = module_totals(modules, areas, name, missing, skip=units)
        totals = [total + figure for total, figure in zip(totals, figures)]
        wall, peak = run_figures(build, unit)
        if wall is None:
            if origins.get(unit, ["?"])[0] == "own":
                errors.append(f"no Yosys run figures for {unit}")
            wall, peak = "-", "-"
        alone = summary(found.get(unit, {}))[0]
        alone = f"{alone:.1f}" if alone is not None else "-"
        joined = f"{unit_slack[unit]:.1f}" if unit in unit_slack else "-"
        origin = origins.get(unit, ["?"])
        source = "this run" if origin[0] == "own" else f"prebuilt, {origin[1]}"
        label = unit if unit != "sme_top" else "sme_top glue"
        out.append(f"{label:<16} {figures[0]:>9} {figures[1]:>10.1f} {figures[2]:>6} "
                   f"{figures[3]:>10.1f} {wall:>9} {peak:>5} {alone:>8} {joined:>8}  {source}")
    out.append(f"{'total':<16} {totals[0]:>9} {totals[1]:>10.1f} {totals[2]:>6} {totals[3]:>10.1f}")
    if missing:
        errors.append("cells without area: " + " ".join(sorted(missing)))
    for unit in rows:
        crash = build / f"synth_{unit}.crash"
        if crash.exists():
            signal = crash.read_text().splitlines()[0] if crash.read_text().strip() else "a signal"
            out.append(f"{unit}: the first Yosys run died on {signal} and was run again")
    for unit in units:
        shared = build / f"shared_{unit}.txt"
        if shared.exists():
            stages = [line.split() for line in shared.read_text().splitlines() if line.strip()]
            if stages:
                copies = sum(int(fields[1]) for fields in stages)
                out.append(f"{unit}: {copies} AES round stages mapped as {len(stages)} distinct modules")

    # Arrays left to flops
    big = []
    for unit in rows:
        memories = build / f"memories_{unit}.txt"
        if unit in skipped:
            continue
        if not memories.exists():
            errors.append(f"memory list of {unit} missing")
            continue
        for cell in re.split(r"\n\s*cell ", memories.read_text()):
            size = re.search(r"parameter \\SIZE (\d+)", cell)
            width = re.search(r"parameter \\WIDTH (\d+)", cell)
            if size and width and int(size.group(1)) * int(width.group(1)) > FLOP_BITS_MAX:
                big.append(f"{unit} {cell.split()[1]} {size.group(1)}x{width.group(1)}")
    out.append("")
    out.append(f"Arrays over {FLOP_BITS_MAX} bits left to flops: {len(big)}")
    out.extend("  " + line for line in big)
    if big:
        errors.append(f"{len(big)} arrays over {FLOP_BITS_MAX} bits became flops")

    # Unit outputs that do not leave from a flop
    allowed = output_exceptions(Path(__file__).resolve().parents[2], errors)
    out.append("")
    out.append("Unit outputs not driven from a flop, alone (bits, kind, worst slack in ps)")
    for unit in units:
        if unit in skipped:
            continue
        ports, total = unit_outputs(found.get(unit, {}), unit, errors)
        bad = [name for name, (_, kinds, _) in ports.items()
               if not kinds <= set(TIED) and (unit, name) not in allowed]
        tied = sum(count for count, kinds, _ in ports.values() if kinds <= set(TIED))
        out.append(f"{unit}: {sum(count for count, _, _ in ports.values())} of {total} output bits, "
                   f"{tied} of them tied, {len(bad)} ports not allowed")
        for name, (count, kinds, worst) in sorted(ports.items()):
            if kinds <= set(TIED):
                note = "tied"
            elif (unit, name) in allowed:
                note = "allowed by the design document"
            else:
                note = "NOT ALLOWED"
            slack = f"{worst:.1f}" if worst is not None else "-"
            out.append(f"  {name:<28} {count:>5} {'/'.join(sorted(kinds)):<14} {slack:>8}  {note}")
        if bad:
            errors.append(f"{unit} has outputs not from a flop: " + " ".join(sorted(bad)))

    # Whole design
    if whole:
        comb = listed(top_found, "input to output paths", "comb", "input to output path count", errors)
        out.append("")
        out.append(f"Combinational paths from an input to an output port: {len(comb)}")
        out.extend(port_groups(comb))
        detail.append("Combinational paths from an input to an output port, slack in ps")
        detail.extend("  " + line.strip() for line in comb)
        if comb:
            errors.append(f"{len(comb)} combinational input to output paths")
        resets = listed(top_found, "reset to output paths", "reset", "reset to output path count", errors)
        out.append("")
        out.append(f"Reset gates on output valids and readies (allowed): {len(resets)}")
        out.extend(port_groups(resets))

        out.append("")
        out.append("Worst setup paths of sme_top, ports with 333 ps outside")
        out.extend(line for line in top_found.get("worst paths", []) if line.strip())

        between = listed(top_found, "paths between units", "between", "paths between units listed",
                         errors)
        worst = {}
        for line in between:
            fields = line.split()
            worst.setdefault((fields[1], fields[3]), float(fields[0]))
        ranked = sorted(worst.items(), key=lambda item: item[1])
        failing = [item for item in ranked if item[1] < 0]
        out.append("")
        out.append(f"Worst paths into each unit from another unit or a port: {len(ranked)} listed, "
                   f"{len(failing)} with negative slack")
        out.extend(f"{slack:10.1f}  {start} -> {end}" for (start, end), slack in ranked[:20])

        slack, tns = summary(top_found)
        if slack is not None:
            out.append("")
            out.append(f"Worst setup slack of sme_top: {slack:.1f} ps, total negative slack {tns:.1f} ps")
            if slack < 0:
                errors.append(f"negative setup slack {slack:.1f} ps in sme_top")
    else:
        for unit in units:
            if unit in skipped:
                continue
            slack, tns = summary(found.get(unit, {}))
            out.append("")
            out.append(f"Worst setup paths of {unit} alone, ports flop to flop")
            out.extend(line for line in found.get(unit, {}).get("worst paths", []) if line.strip())
            if slack is not None:
                out.append(f"Worst setup slack of {unit}: {slack:.1f} ps, "
                           f"total negative slack {tns:.1f} ps")
                if slack < 0:
                    errors.append(f"negative setup slack {slack:.1f} ps in {unit}")

    elapsed = int(time.time()) - start
    out.append("")
    out.append(f"Run time {elapsed // 3600} h {elapsed % 3600 // 60:02d} min")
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
