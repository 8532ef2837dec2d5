#!/usr/bin/env python3
# =============================================================================
# report.py : figures of one OpenROAD flow run
# =============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ["WC", "BC"]
CHECKS = ["setup", "hold"]
DRC_METRIC = "detailedroute__route__drc_errors"
PATHS_SHOWN = 10
ELAPSED = re.compile(r"Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")


class ReportError(Exception):
    pass


class Run:
    def __init__(self, work, build, unit):
        self.build = build
        self.name = build if unit == "qld_top" else f"{build}-{unit.removeprefix('qld_')}"
        for kind in ["reports", "results", "logs"]:
            setattr(self, kind, work / kind / "asap7" / "qld" / self.name)


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def show(title, rows):
    rows = [[str(value) for value in row] for row in rows]
    widths = [max(len(row[i]) for row in rows) for i in range(len(rows[0]))]
    print(f"\n{title}")
    for row in rows:
        print("  ".join(value.rjust(width) if re.fullmatch(r"-?[\d.]+", value) else
                        value.ljust(width) for value, width in zip(row, widths)).rstrip())


# -----------------------------------------------------------------------------
# Flow reports
# -----------------------------------------------------------------------------
def read_cells(run):
    table = re.search(r"^ +(\d+) +\S+ +cells\n(.*?)\n\n +Chip area for module .*: ([\d.]+)$",
                      read(run.reports / "synth_stat.txt"), re.S | re.M)
    if not table:
        raise ReportError("synth_stat.txt has no cell table")
    types = {}
    for line in table.group(2).splitlines():
        row = re.fullmatch(r" +(\d+) +\S+ +(\w+)", line)
        if not row:
            raise ReportError(f"synth_stat.txt: unparsed line '{line.strip()}'")
        types[row.group(2)] = int(row.group(1))
    cells = int(table.group(1))
    if sum(types.values()) != cells:
        raise ReportError("synth_stat.txt: the cell types do not add up to the cell count")
    return cells, float(table.group(3)), types


def read_timing(run, stage):
    name = f"qld_timing_{stage}.txt"
    figures = {}
    for line in read(run.reports / name).splitlines():
        words = line.split()
        if len(words) == 4 and words[0] == "slack" and words[1] in CORNERS and words[2] in CHECKS:
            figures[(words[1], words[2])] = float(words[3])
        elif len(words) == 3 and words[0] in ["violations", "nets"] and words[2].isdigit():
            figures[(words[0], words[1])] = int(words[2])
        else:
            raise ReportError(f"{name}: unparsed line '{line}'")
    needed = [(corner, check) for corner in CORNERS for check in CHECKS]
    needed += [("violations", check) for check in CHECKS]
    needed += [("nets", "routed"), ("nets", "open")] if stage == "final" else []
    for key in needed:
        if key not in figures:
            raise ReportError(f"{name} has no line for {' '.join(key)}")
    return figures


def read_drc(run):
    metrics = json.loads(read(run.logs / "5_2_route.json"))
    if DRC_METRIC not in metrics:
        raise ReportError(f"5_2_route.json has no {DRC_METRIC}")
    return int(metrics[DRC_METRIC])


def read_steps(run, stage):
    steps = []
    for log in sorted(run.logs.glob("1_*.log" if stage == "synth" else "[1-6]_*.log")):
        found = ELAPSED.findall(log.read_text(errors="replace"))
        if not found:
            raise ReportError(f"{log.name} has no elapsed time")
        seconds = sum(sum(float(part) * 60 ** i for i, part in enumerate(reversed(text.split(":"))))
                      for text, _ in found)
        steps.append([log.stem, round(seconds), round(max(int(kb) for _, kb in found) / 1024)])
    if not steps:
        raise ReportError(f"no step logs in {run.logs}")
    return steps


def failures(timing, drc):
    found = [f"negative {check} slack at {corner}" for corner in CORNERS for check in CHECKS
             if timing[(corner, check)] < 0]
    if timing[("nets", "routed")] == 0:
        found.append("no routed net")
    if timing[("nets", "open")]:
        found.append(f"{timing[('nets', 'open')]} unrouted nets")
    if drc:
        found.append(f"{drc} router DRC violations")
    return found


# -----------------------------------------------------------------------------
# RAM bits of one context
# -----------------------------------------------------------------------------
# Instances with equal parameters share one body, which slang writes in full
# once and then names by its address.
def find_rams(node, bodies, rams):
    if isinstance(node, list):
        for item in node:
            find_rams(item, bodies, rams)
        return
    if not isinstance(node, dict) or node.get("isUninstantiated"):
        return
    if node.get("kind") == "Instance":
        body = node["body"]
        body = bodies[int(body.split()[0])] if isinstance(body, str) else body
        if body["name"] == "qld_ram_sp":
            params = {member["name"]: int(re.sub(r"^\d+'d", "", member["value"]))
                      for member in body["members"] if member.get("name") in ["WORDS", "WIDTH"]}
            rams.append((node["name"], params["WORDS"] * params["WIDTH"]))
            return
        node = body
    for value in node.values():
        find_rams(value, bodies, rams)


def show_context_bits(work, build, run):
    tree = json.loads(read(work / build / "ctxmem.json"))
    bodies = {}
    stack = [tree]
    while stack:
        node = stack.pop()
        if isinstance(node, dict) and node.get("kind") == "InstanceBody":
            bodies[node["addr"]] = node
        stack.extend(node.values() if isinstance(node, dict) else
                     node if isinstance(node, list) else [])
    rams = []
    find_rams(tree, bodies, rams)

    groups = {}
    for name, bits in rams:
        group = groups.setdefault(re.sub(r"^u_|_ram$", "", name), [0, 0, 0, {}])
        group[0] += 1
        group[1] += bits
    macro = re.compile(r"^\s*(fakeram7_(\d+)x(\d+))\s+\\?g_ctx\[0\]\.u_ctxmem\.\S*?u_(\w+?)_ram\.")
    for line in read(run.results / "1_2_yosys.v").splitlines():
        found = macro.match(line)
        if found:
            if found.group(4) not in groups:
                raise ReportError(f"macro of an unknown RAM: {line.strip()}")
            group = groups[found.group(4)]
            group[2] += int(found.group(2)) * int(found.group(3))
            group[3][found.group(1)] = group[3].get(found.group(1), 0) + 1
    if not rams:
        raise ReportError("no qld_ram_sp instance in the context memory")

    rows = [["RAM", "Arrays", "Logical bits", "Macro bits", "Macros"]]
    for kind, (arrays, logical, macro_bits, macros) in sorted(groups.items()):
        rows.append([kind, arrays, logical, macro_bits,
                     ", ".join(f"{n} {cell}" for cell, n in sorted(macros.items())) or "flops"])
    rows.append(["total", len(rams), sum(g[1] for g in groups.values()),
                 sum(g[2] for g in groups.values()), ""])
    show("RAM bits of one context", rows)


# -----------------------------------------------------------------------------
# Printing
# -----------------------------------------------------------------------------
def show_paths(title, path):
    checks = json.loads(read(path))
    if "checks" not in checks:
        raise ReportError(f"{path.name} has no checks")
    rows = [["Startpoint", "Endpoint", "Slack (ps)"]]
    seen = set()
    for check in sorted(checks["checks"], key=lambda check: check["slack"]):
        # One row per pair of buses, so one wide register does not fill the table
        bus = tuple(re.sub(r"\[\d+\]", "[*]", check[end]) for end in ["startpoint", "endpoint"])
        if bus not in seen and len(rows) <= PATHS_SHOWN:
            seen.add(bus)
            rows.append([check["startpoint"], check["endpoint"], f"{check['slack'] * 1e12:.1f}"])
    show(title, rows)


def show_run(work, build, unit, stage):
    run = Run(work, build, unit)
    cells, area, types = read_cells(run)
    timing = read_timing(run, stage)
    steps = read_steps(run, stage)
    drc = read_drc(run) if stage == "final" else None

    flops = sum(n for name, n in types.items() if re.match(r"(ASYNC_)?DFF", name))
    latches = sum(n for name, n in types.items() if re.match(r"D[HL]L", name))
    macros = {name: n for name, n in types.items() if name.startswith("fake")}
    print(f"{unit}, build {build}, {'synthesis' if stage == 'synth' else 'layout'}")
    show("Cells", [["Cells", cells], ["Flops", flops], ["Latches", latches],
                   ["Macros", sum(macros.values())], ["Area (um2)", round(area)]] +
         [[name, n] for name, n in sorted(macros.items())])
    if stage == "synth" and unit == "qld_top":
        show_context_bits(work, build, run)

    rows = [["Corner", "Check", "Worst slack (ps)"]]
    rows += [[corner, check, f"{timing[(corner, check)]:.1f}"] for corner in CORNERS
             for check in CHECKS if stage == "final" or (corner, check) == ("WC", "setup")]
    rows += [["all", f"{check} violations", timing[("violations", check)]] for check in CHECKS
             if stage == "final" or check == "setup"]
    show("Timing", rows)
    show_paths("Worst setup paths at WC", run.reports / f"qld_paths_{stage}.json")
    if stage == "final":
        show_paths("Worst hold paths at BC", run.reports / f"qld_hold_{stage}.json")
        show("Routing", [["Routed nets", timing[("nets", "routed")]],
                         ["Unrouted nets", timing[("nets", "open")]],
                         ["Router DRC violations", drc]])
    show("Run time", [["Step", "Elapsed (s)", "Peak memory (MB)"]] + steps +
         [["total", sum(step[1] for step in steps), max(step[2] for step in steps)]])
    if stage == "synth":
        return []

    found = failures(timing, drc)
    print("\nSign-off: " + ("pass" if not found else "fail, " + ", ".join(found)))
    return found


def show_summary(work, build, units):
    rows = [["Unit", "Build", "Cells", "Routed", "Unrouted", "DRC", "WC setup", "WC hold",
             "BC setup", "BC hold", "Minutes", "Peak MB", "Result"]]
    errors = []
    for entry in units:
        unit, _, unit_build = entry.partition(":")
        run = Run(work, unit_build or build, unit)
        try:
            cells = read_cells(run)[0]
            timing = read_timing(run, "final")
            drc = read_drc(run)
            steps = read_steps(run, "final")
        except (ReportError, KeyError, ValueError) as error:
            errors.append(f"{unit}: {error}")
            rows.append([unit, run.build] + ["-"] * 10 + ["missing"])
            continue
        found = failures(timing, drc)
        errors += [f"{unit}: {text}" for text in found]
        rows.append([unit, run.build, cells, timing[("nets", "routed")],
                     timing[("nets", "open")], drc] +
                    [f"{timing[(corner, check)]:.1f}" for corner in CORNERS for check in CHECKS] +
                    [round(sum(step[1] for step in steps) / 60), max(step[2] for step in steps),
                     "fail" if found else "pass"])
    show("Unit layouts (slack in ps, cells after synthesis)", rows)
    return errors


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Print the figures of an OpenROAD flow run")
    parser.add_argument("--work", type=Path, required=True, help="flow WORK_HOME")
    parser.add_argument("--build", required=True, help="build name from dv/builds.mk")
    parser.add_argument("--unit", default="qld_top", help="design laid out, qld_top or one unit")
    parser.add_argument("--stage", choices=["synth", "final"])
    parser.add_argument("--summary", nargs="+", metavar="UNIT[:BUILD]",
                        help="one line per unit layout instead of one run")
    args = parser.parse_args()
    if not args.summary and not args.stage:
        parser.error("--stage or --summary is required")

    try:
        if args.summary:
            errors = show_summary(args.work, args.build, args.summary)
        else:
            errors = show_run(args.work, args.build, args.unit, args.stage)
    except (ReportError, KeyError, ValueError) as error:
        errors = [str(error)]
    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
