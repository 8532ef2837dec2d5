#!/usr/bin/env python3
# =============================================================================
# report.py : figures from the OpenROAD flow reports
# =============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
DESIGN = "qld"
TOP = "qld_top"
CTX_SCOPE = "g_ctx[0].u_ctxmem"
PATHS_SHOWN = 10
DRC_METRIC = "detailedroute__route__drc_errors"


class ReportError(Exception):
    pass


def need(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path


def table(headers, rows, align):
    cells = [[str(value) for value in row] for row in [headers] + rows]
    widths = [max(len(row[i]) for row in cells) for i in range(len(headers))]
    lines = []
    for index, row in enumerate(cells):
        parts = []
        for i, value in enumerate(row):
            parts.append(value.rjust(widths[i]) if align[i] == "r" else value.ljust(widths[i]))
        lines.append("  ".join(parts).rstrip())
        if index == 0:
            lines.append("  ".join("-" * width for width in widths))
    return "\n".join(lines)


def section(title):
    print()
    print(title)
    print("=" * len(title))


# -----------------------------------------------------------------------------
# Cells, flops and macros
# -----------------------------------------------------------------------------
def read_cells(reports):
    text = need(reports / "synth_stat.txt").read_text()
    total = None
    area = None
    types = {}
    for line in text.splitlines():
        match = re.match(r"^\s+(\d+)\s+(\S+)\s+cells$", line)
        if match:
            total = int(match.group(1))
            continue
        match = re.match(r"^\s+(\d+)\s+\S+\s+(\w+)$", line)
        if match and total is not None:
            types[match.group(2)] = types.get(match.group(2), 0) + int(match.group(1))
        match = re.match(r"^\s+Chip area for module .*: ([\d.]+)$", line)
        if match:
            area = float(match.group(1))
    if total is None or area is None or not types:
        raise ReportError("synth_stat.txt has no cell table")
    return total, area, types


def print_cells(reports):
    total, area, types = read_cells(reports)
    flops = sum(n for name, n in types.items() if re.match(r"(ASYNC_)?DFF", name))
    latches = sum(n for name, n in types.items() if re.match(r"D[HL]L", name))
    macros = {name: n for name, n in types.items() if name.startswith("fake")}

    section("Cells")
    rows = [
        ["Cells", total],
        ["Flops", flops],
        ["Latches", latches],
        ["Macros", sum(macros.values())],
        ["Area (um2)", f"{area:.0f}"],
    ]
    print(table(["Item", "Count"], rows, "lr"))
    if macros:
        print()
        print(table(["Macro", "Count"], sorted(macros.items()), "lr"))


# -----------------------------------------------------------------------------
# Logical and macro bits of one context
# -----------------------------------------------------------------------------
def parse_value(text):
    match = re.match(r"^\d*'[sS]?([dhb])([0-9a-fA-F_]+)$", text)
    if not match:
        return int(text)
    base = {"d": 10, "h": 16, "b": 2}[match.group(1)]
    return int(match.group(2).replace("_", ""), base)


def collect_bodies(node, bodies):
    if isinstance(node, list):
        for item in node:
            collect_bodies(item, bodies)
    elif isinstance(node, dict):
        if node.get("kind") == "InstanceBody":
            bodies[node["addr"]] = node
        for value in node.values():
            collect_bodies(value, bodies)


# Instances with equal parameters share one body, which slang writes in full
# once and then names by its address.
def find_rams(node, path, rams, bodies):
    if isinstance(node, list):
        for item in node:
            find_rams(item, path, rams, bodies)
        return
    if not isinstance(node, dict) or node.get("isUninstantiated"):
        return
    kind = node.get("kind")
    members = node.get("members", [])
    if kind == "Instance":
        body = node.get("body", {})
        if isinstance(body, str):
            body = bodies[int(body.split()[0])]
        if body.get("name") == "qld_ram_sp":
            params = {m["name"]: m.get("value") for m in body.get("members", [])
                      if m.get("kind") == "Parameter"}
            rams.append((".".join(path + [node["name"]]), parse_value(params["WORDS"]),
                         parse_value(params["WIDTH"])))
        else:
            find_rams(body.get("members", []), path + [node["name"]], rams, bodies)
    elif kind == "GenerateBlockArray":
        blocks = [m for m in members if m.get("kind") == "GenerateBlock"]
        for index, block in enumerate(blocks):
            find_rams(block.get("members", []), path + [f"{node['name']}[{index}]"], rams,
                      bodies)
    elif kind == "GenerateBlock":
        find_rams(members, path + [node["name"]], rams, bodies)
    else:
        find_rams(members, path, rams, bodies)


def read_macros(netlist):
    macros = []
    pattern = re.compile(r"^\s*(fake\w+?_(\d+)x(\d+))\s+\\?(\S+)\s*\(")
    with open(need(netlist)) as handle:
        for line in handle:
            if "fake" not in line:
                continue
            match = pattern.match(line)
            if match:
                bits = int(match.group(2)) * int(match.group(3))
                macros.append((match.group(4), match.group(1), bits))
    return macros


def print_context_bits(work, build, results):
    tree = json.loads(need(work / build / "ctxmem.json").read_text())
    bodies = {}
    collect_bodies(tree, bodies)
    rams = []
    find_rams(tree.get("body", {}).get("members", []), [], rams, bodies)
    if not rams:
        raise ReportError("no qld_ram_sp instance found in the context memory")
    macros = read_macros(results / "1_2_yosys.v")

    groups = {}
    for path, words, width in rams:
        name = path.split(".")[-1]
        match = re.match(r"u_(\w+?)_ram$", name)
        kind = match.group(1) if match else name
        prefix = f"{CTX_SCOPE}.{path}."
        used = [(cell, bits) for inst, cell, bits in macros if inst.startswith(prefix)]
        group = groups.setdefault(kind, {"count": 0, "shape": set(), "logical": 0,
                                         "macros": {}, "macro_bits": 0, "flop_bits": 0})
        group["count"] += 1
        group["shape"].add(f"{words} x {width}")
        group["logical"] += words * width
        if used:
            for cell, bits in used:
                group["macros"][cell] = group["macros"].get(cell, 0) + 1
                group["macro_bits"] += bits
        else:
            group["flop_bits"] += words * width

    section(f"RAM bits of one context ({CTX_SCOPE})")
    rows = []
    for kind in sorted(groups):
        group = groups[kind]
        cells = ", ".join(f"{n} {cell}" for cell, n in sorted(group["macros"].items()))
        rows.append([kind, group["count"], " / ".join(sorted(group["shape"])),
                     group["logical"], group["macro_bits"], group["flop_bits"], cells or "flops"])
    rows.append(["total", sum(g["count"] for g in groups.values()), "",
                 sum(g["logical"] for g in groups.values()),
                 sum(g["macro_bits"] for g in groups.values()),
                 sum(g["flop_bits"] for g in groups.values()), ""])
    print(table(["RAM", "Arrays", "Words x bits", "Logical bits", "Macro bits", "Flop bits",
                 "Cells"], rows, "lrlrrrl"))


# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------
def read_timing(reports, stage):
    figures = {}
    for line in need(reports / f"qld_timing_{stage}.txt").read_text().splitlines():
        words = line.split()
        if len(words) == 4 and words[0] == "slack":
            figures[(words[1], words[2])] = float(words[3])
        elif len(words) == 3:
            figures[(words[0], words[1])] = int(words[2])
    return figures


def endpoint_group(name):
    name = re.sub(r"/\w+$", "", name)
    name = re.sub(r"\$_[A-Z0-9_]+_$", "", name)
    name = re.sub(r"\$\w+$", "", name)
    return re.sub(r"\[\d+\]", "[*]", name)


def read_paths(path):
    data = json.loads(need(path).read_text())
    if "checks" not in data:
        raise ReportError(f"{path} has no checks")
    return data["checks"]


def print_paths(title, checks):
    checks = sorted(checks, key=lambda check: check["slack"])
    buses = {}
    for check in checks:
        key = (check["path_group"], endpoint_group(check["startpoint"]),
               endpoint_group(check["endpoint"]))
        if key not in buses:
            buses[key] = {"check": check, "count": 0, "failing": 0}
        buses[key]["count"] += 1
        buses[key]["failing"] += check["slack"] < 0

    # One row per start and end bus, so one wide register does not fill the table
    rows = []
    for (group, start, end), bus in list(buses.items())[:PATHS_SHOWN]:
        check = bus["check"]
        rows.append([group, check["startpoint"], check["endpoint"],
                     f"{check['slack'] * 1e12:.1f}"])
    print()
    print(title)
    print(table(["Group", "Startpoint", "Endpoint", "Slack (ps)"], rows, "lllr"))

    failing = [(key, bus) for key, bus in buses.items() if bus["failing"]]
    if not failing:
        return
    rows = [[start, end, bus["failing"], f"{bus['check']['slack'] * 1e12:.1f}"]
            for (group, start, end), bus in failing]
    print()
    print(f"Failing endpoints by bus ({sum(bus['failing'] for _, bus in failing)} reported)")
    print(table(["Startpoint", "Endpoint", "Endpoints", "Worst (ps)"], rows, "llrr"))


def print_timing(reports, stage):
    figures = read_timing(reports, stage)
    scenes = ["WC"] if stage == "synth" else ["WC", "BC"]
    checks = ["setup"] if stage == "synth" else ["setup", "hold"]
    rows = []
    for scene in scenes:
        for check in checks:
            if (scene, check) not in figures:
                raise ReportError(f"no {check} slack at {scene}")
            rows.append([scene, check, f"{figures[(scene, check)]:.1f}"])

    section("Timing")
    print(table(["Corner", "Check", "Worst slack (ps)"], rows, "llr"))
    print_paths("Worst setup paths at WC", read_paths(reports / f"qld_paths_{stage}.json"))
    if stage != "synth":
        print_paths("Worst hold paths at BC", read_paths(reports / f"qld_hold_{stage}.json"))
    return figures


# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
def read_routing(logs, figures):
    metrics = json.loads(need(logs / "5_2_route.json").read_text())
    if DRC_METRIC not in metrics:
        raise ReportError(f"5_2_route.json has no {DRC_METRIC}")
    for key in [("nets", "routed"), ("nets", "open")]:
        if key not in figures:
            raise ReportError(f"no count of {key[1]} nets")
    return {"routed": figures[("nets", "routed")], "open": figures[("nets", "open")],
            "drc": int(metrics[DRC_METRIC])}


def print_routing(routing):
    section("Routing")
    rows = [
        ["Routed nets", routing["routed"]],
        ["Unrouted nets", routing["open"]],
        ["Router DRC violations", routing["drc"]],
    ]
    print(table(["Item", "Count"], rows, "lr"))


# -----------------------------------------------------------------------------
# Sign-off criteria
# -----------------------------------------------------------------------------
def failures(figures, routing):
    found = []
    if routing["routed"] == 0:
        found.append("no routed net")
    if routing["open"]:
        found.append(f"{routing['open']} unrouted nets")
    if routing["drc"]:
        found.append(f"{routing['drc']} router DRC violations")
    for scene in ["WC", "BC"]:
        for check in ["setup", "hold"]:
            if figures[(scene, check)] < 0:
                found.append(f"negative {check} slack at {scene}")
    return found


# -----------------------------------------------------------------------------
# Run time and memory
# -----------------------------------------------------------------------------
def seconds(text):
    value = 0.0
    for part in text.split(":"):
        value = value * 60 + float(part)
    return value


def print_runs(logs, stage):
    if stage == "synth":
        steps = ["1_1_yosys_canonicalize", "1_2_yosys", "1_synth"]
    else:
        steps = [log.stem for log in sorted(logs.glob("[2-6]_*.log"))]
    rows = []
    pattern = re.compile(r"Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")
    for step in steps:
        for line in need(logs / f"{step}.log").read_text(errors="replace").splitlines():
            match = pattern.search(line)
            if match:
                rows.append([step, f"{seconds(match.group(1)):.0f}",
                             f"{int(match.group(2)) / 1024:.0f}"])
    if not rows:
        raise ReportError(f"no step logs in {logs}")
    rows.append(["total", f"{sum(float(row[1]) for row in rows):.0f}",
                 f"{max(float(row[2]) for row in rows):.0f}"])

    section("Run time")
    print(table(["Step", "Elapsed (s)", "Peak memory (MB)"], rows, "lrr"))


# -----------------------------------------------------------------------------
# Summary of the unit layouts
# -----------------------------------------------------------------------------
def variant(build, unit):
    return build if unit == TOP else f"{build}-{unit.removeprefix('qld_')}"


def print_summary(work, build, units):
    rows = []
    errors = []
    for unit in units:
        name = variant(build, unit)
        reports = work / "reports" / PLATFORM / DESIGN / name
        logs = work / "logs" / PLATFORM / DESIGN / name
        try:
            total, _, _ = read_cells(reports)
            figures = read_timing(reports, "final")
            for scene in ["WC", "BC"]:
                for check in ["setup", "hold"]:
                    if (scene, check) not in figures:
                        raise ReportError(f"no {check} slack at {scene}")
            routing = read_routing(logs, figures)
        except (ReportError, KeyError, ValueError) as error:
            errors.append(f"{unit}: {error}")
            rows.append([unit] + ["-"] * 8 + ["missing"])
            continue
        found = failures(figures, routing)
        errors.extend(f"{unit}: {text}" for text in found)
        rows.append([unit, total, routing["routed"], routing["open"], routing["drc"]] +
                    [f"{figures[key]:.1f}" for key in
                     [("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold")]] +
                    ["fail" if found else "pass"])

    section(f"Unit layouts, build {build}")
    print(table(["Unit", "Cells", "Routed", "Unrouted", "DRC", "WC setup", "WC hold",
                 "BC setup", "BC hold", "Result"], rows, "lrrrrrrrrl"))
    print()
    print("Slack in ps. Cells are counted after synthesis.")
    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    return 1 if errors else 0


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Print the figures of an OpenROAD flow run")
    parser.add_argument("--work", type=Path, required=True, help="flow WORK_HOME")
    parser.add_argument("--build", required=True, help="build name from dv/builds.mk")
    parser.add_argument("--unit", default=TOP, help="design laid out, qld_top or one unit")
    parser.add_argument("--stage", choices=["synth", "final"])
    parser.add_argument("--summary", nargs="+", metavar="UNIT",
                        help="one line per unit layout instead of one run")
    args = parser.parse_args()

    if args.summary:
        return print_summary(args.work, args.build, args.summary)
    if not args.stage:
        parser.error("--stage or --summary is required")

    name = variant(args.build, args.unit)
    reports = args.work / "reports" / PLATFORM / DESIGN / name
    results = args.work / "results" / PLATFORM / DESIGN / name
    logs = args.work / "logs" / PLATFORM / DESIGN / name

    print(f"{args.unit}, build {args.build}, {'synthesis' if args.stage == 'synth' else 'layout'}")
    try:
        if args.stage == "synth":
            print_cells(reports)
            if args.unit == TOP:
                print_context_bits(args.work, args.build, results)
            print_timing(reports, "synth")
            print_runs(logs, args.stage)
            return 0

        print_cells(reports)
        figures = print_timing(reports, "final")
        routing = read_routing(logs, figures)
        print_routing(routing)
        print_runs(logs, args.stage)
    except (ReportError, KeyError, ValueError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 1

    found = failures(figures, routing)
    section("Sign-off")
    print("pass" if not found else "fail: " + ", ".join(found))
    return 1 if found else 0


if __name__ == "__main__":
    sys.exit(main())
