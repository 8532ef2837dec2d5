#!/usr/bin/env python3
# =============================================================================
# report.py : figures of one OpenROAD flow run
# =============================================================================

import argparse
import json
import re
import sys
from collections import Counter
from pathlib import Path

SLACKS = ["slack WC setup", "slack WC hold", "slack BC setup", "slack BC hold"]
GROUPS = {"owed": "owed matrix", "pick": "pass pick", "debt": "bucket debt",
          "bucket": "bucket level", "key": "admission key"}
DRC = "detailedroute__route__drc_errors"
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec.*Peak memory: (\d+)KB")


class Failure(Exception):
    pass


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
def read_run(work, run, stage, rams=False):
    reports, logs, results = (work / kind / "asap7" / "qld" / run
                              for kind in ["reports", "logs", "results"])
    files = {"stat": reports / "synth_stat.txt", "timing": reports / f"qld_timing_{stage}.txt",
             "setup": reports / f"qld_paths_{stage}.json"}
    if stage == "final":
        files.update(hold=reports / "qld_hold_final.json", route=logs / "5_2_route.json")
    if rams:
        files.update(tree=work / run / "ctxmem.json", netlist=results / "1_2_yosys.v")
    missing = [path.name for path in files.values() if not path.is_file()]
    if missing:
        raise Failure(f"missing report {', '.join(missing)} of {run} in {work}")
    text = {key: path.read_text(errors="replace") for key, path in files.items()}

    # Cell statistics of synthesis
    stat = re.search(r"^ +(\d+) +\S+ +cells\n(.*?)\n\n +Chip area for module .*: ([\d.]+)$",
                     text["stat"], re.S | re.M)
    if not stat:
        raise Failure("synth_stat.txt has no cell table followed by a chip area")
    types = Counter()
    for line in stat.group(2).splitlines():
        row = re.fullmatch(r" +(\d+) +\S+ +(\w+)", line)
        if not row:
            raise Failure(f"synth_stat.txt: unparsed line '{line.strip()}'")
        types[row.group(2)] += int(row.group(1))
    if types.total() != int(stat.group(1)):
        raise Failure("synth_stat.txt: the cell types do not add up to the cell count")
    figures = {"cells": int(stat.group(1)), "area": float(stat.group(3)),
               "flops": sum(n for cell, n in types.items() if re.match(r"(ASYNC_)?DFF", cell)),
               "latches": sum(n for cell, n in types.items() if re.match(r"D[HL]L", cell)),
               "macros": sorted((cell, n) for cell, n in types.items() if cell.startswith("fake"))}

    # Slack and counts of the timing step
    keys = SLACKS + ["violations setup", "violations hold"]
    keys += ["nets routed", "nets open"] if stage == "final" else []
    keys += [f"path {name} {way}" for name in GROUPS for way in ["to", "from"]] if stage == "synth" else []
    for line in text["timing"].splitlines():
        words = line.split()
        if line.startswith("path ") and len(words) in (4, 6):
            key = " ".join(words[:3])
            if key in keys and (words[3] == "none" or len(words) == 6):
                figures[key] = words[3:]
                continue
        key, _, value = line.rpartition(" ")
        try:
            number = float(value) if key in SLACKS else int(value)
        except ValueError:
            key = None
        if key not in keys:
            raise Failure(f"qld_timing_{stage}.txt: unparsed line '{line}'")
        figures[key] = number
    missing = [key for key in keys if key not in figures]
    if missing:
        raise Failure(f"qld_timing_{stage}.txt has no line for " + ", ".join(missing))

    # Worst paths, sorted by slack
    for check in ["setup", "hold"] if stage == "final" else ["setup"]:
        report = json.loads(text[check])
        if "checks" not in report:
            raise Failure(f"{files[check].name} has no checks")
        figures[check] = sorted(report["checks"], key=lambda path: path["slack"])

    # Router DRC count and sign-off
    if stage == "final":
        metrics = json.loads(text["route"])
        if DRC not in metrics:
            raise Failure(f"5_2_route.json has no {DRC}")
        figures["drc"] = int(metrics[DRC])
        found = [f"negative {key.split()[2]} slack at {key.split()[1]}" for key in SLACKS
                 if figures[key] < 0]
        if figures["nets routed"] == 0:
            found.append("no routed net")
        if figures["nets open"]:
            found.append(f"{figures['nets open']} unrouted nets")
        if figures["drc"]:
            found.append(f"{figures['drc']} router DRC violations")
        figures["failures"] = found

    # Run time and peak memory of each step, summed over restarts
    figures["steps"] = []
    for log in sorted(logs.glob("1_*.log" if stage == "synth" else "[1-6]_*.log")):
        times = ELAPSED.findall(log.read_text(errors="replace"))
        if not times:
            raise Failure(f"{log.name} has no elapsed time")
        seconds = sum(int(hours or 0) * 3600 + int(minutes) * 60 + float(rest)
                      for hours, minutes, rest, _ in times)
        peak = max(int(kilobytes) for _, _, _, kilobytes in times)
        figures["steps"].append([log.stem, round(seconds), round(peak / 1024)])
    if not figures["steps"]:
        raise Failure(f"no step logs in {logs}")
    if rams:
        figures["rams"] = context_rams(json.loads(text["tree"]), text["netlist"])
    return figures


# -----------------------------------------------------------------------------
# RAM bits of context 0
# -----------------------------------------------------------------------------
# Instances with equal parameters share one body, which slang writes in full
# once and then names by its address.
def context_rams(tree, netlist):
    bodies = {}
    rams = []
    stack = [tree]
    while stack:
        node = stack.pop()
        if isinstance(node, list):
            stack += node
        if not isinstance(node, dict) or node.get("isUninstantiated"):
            continue
        stack += node.values()
        if node.get("kind") == "InstanceBody" and node["name"] == "qld_ram_sp":
            size = {member["name"]: int(member["value"].split("'d")[-1])
                    for member in node["members"] if member.get("name") in ["WORDS", "WIDTH"]}
            bodies[node["addr"]] = size["WORDS"] * size["WIDTH"]
        if node.get("kind") == "Instance":
            body = node["body"]
            address, module = ((body["addr"], body["name"]) if isinstance(body, dict) else
                               (int(body.split()[0]), body.split()[1]))
            if module == "qld_ram_sp":
                rams.append((re.sub(r"^u_|_ram$", "", node["name"]), address))
    if not rams:
        raise Failure("no qld_ram_sp instance in the context memory")
    arrays = Counter(kind for kind, _ in rams)
    logical = Counter()
    for kind, address in rams:
        logical[kind] += bodies[address]

    # Macros of context 0 in the netlist
    macro = re.compile(r"^\s*(fakeram7_(\d+)x(\d+))\s+\\?g_ctx\[0\]\.u_ctxmem\.\S*?u_(\w+?)_ram\.")
    macro_bits = Counter()
    macros = {kind: Counter() for kind in arrays}
    for line in netlist.splitlines():
        found = macro.match(line)
        if found and found.group(4) not in macros:
            raise Failure(f"macro of an unknown RAM: {line.strip()}")
        if found:
            macro_bits[found.group(4)] += int(found.group(2)) * int(found.group(3))
            macros[found.group(4)][found.group(1)] += 1

    rows = [["RAM", "Arrays", "Logical bits", "Macro bits", "Macros"]]
    rows += [[kind, arrays[kind], logical[kind], macro_bits[kind],
              ", ".join(f"{n} {cell}" for cell, n in sorted(macros[kind].items())) or "flops"]
             for kind in sorted(arrays)]
    rows.append(["total", len(rams), logical.total(), macro_bits.total(), ""])
    return rows


# -----------------------------------------------------------------------------
# Printing
# -----------------------------------------------------------------------------
def show_paths(title, paths):
    rows = [["Startpoint", "Endpoint", "Slack (ps)"]]
    seen = set()
    for path in paths:
        # One row per pair of buses, so one wide register does not fill the table
        bus = tuple(re.sub(r"\[\d+\]", "[*]", path[end]) for end in ["startpoint", "endpoint"])
        if bus not in seen and len(rows) <= 10:
            seen.add(bus)
            rows.append([path["startpoint"], path["endpoint"], f"{path['slack'] * 1e12:.1f}"])
    show(title, rows)


def show_run(work, run, stage, rams):
    figures = read_run(work, run, stage, rams)
    macros = figures["macros"]
    print(f"{run}, {'synthesis' if stage == 'synth' else 'layout'}")
    show("Cells", [["Cells", figures["cells"]], ["Flops", figures["flops"]],
                   ["Latches", figures["latches"]], ["Macros", sum(n for _, n in macros)],
                   ["Area (um2)", round(figures["area"])]] + macros)
    if rams:
        show("RAM bits of one context", figures["rams"])

    checks = ["setup", "hold"] if stage == "final" else ["setup"]
    rows = [["Corner", "Check", "Worst slack (ps)"]]
    rows += [key.split()[1:] + [f"{figures[key]:.1f}"] for key in SLACKS
             if stage == "final" or key == "slack WC setup"]
    rows += [["all", f"{check} violations", figures[f"violations {check}"]] for check in checks]
    show("Timing", rows)
    show_paths("Worst setup paths at WC", figures["setup"])
    if stage == "synth":
        rows = [["Registers", "Way", "Startpoint", "Endpoint", "Slack (ps)"]]
        for name, title in GROUPS.items():
            for way in ["to", "from"]:
                found = figures[f"path {name} {way}"]
                rows.append([title, way] + (found[1:] + [f"{float(found[0]):.1f}"]
                                            if len(found) == 3 else ["none", "", ""]))
        show("Worst setup paths to and from named registers", rows)
    if stage == "final":
        show_paths("Worst hold paths at BC", figures["hold"])
        show("Routing", [["Routed nets", figures["nets routed"]],
                         ["Unrouted nets", figures["nets open"]],
                         ["Router DRC violations", figures["drc"]]])
    steps = figures["steps"]
    show("Run time", [["Step", "Elapsed (s)", "Peak memory (MB)"]] + steps +
         [["total", sum(step[1] for step in steps), max(step[2] for step in steps)]])
    if stage == "synth":
        return []

    found = figures["failures"]
    print("\nSign-off: " + ("pass" if not found else "fail, " + ", ".join(found)))
    return found


def show_summary(work, runs):
    rows = [["Run", "Cells", "Routed", "Unrouted", "DRC", "WC setup", "WC hold", "BC setup",
             "BC hold", "Minutes", "Peak MB", "Result"]]
    errors = []
    for run in runs:
        try:
            figures = read_run(work, run, "final")
        except (Failure, KeyError, ValueError) as error:
            errors.append(f"{run}: {error}")
            rows.append([run] + ["-"] * 10 + ["missing"])
            continue
        found = figures["failures"]
        errors += [f"{run}: {text}" for text in found]
        steps = figures["steps"]
        rows.append([run] + [figures[key] for key in ["cells", "nets routed", "nets open", "drc"]] +
                    [f"{figures[key]:.1f}" for key in SLACKS] +
                    [round(sum(step[1] for step in steps) / 60), max(step[2] for step in steps),
                     "fail" if found else "pass"])
    show("Unit layouts (slack in ps, cells after synthesis)", rows)
    return errors


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Print the figures of OpenROAD flow runs")
    parser.add_argument("work", type=Path, help="flow WORK_HOME")
    parser.add_argument("stage", choices=["synth", "final", "summary"])
    parser.add_argument("runs", nargs="+", help="flow variant, such as layout-vnu")
    parser.add_argument("--rams", action="store_true", help="RAM bits of context 0 of qld_top")
    args = parser.parse_args()
    if args.stage != "summary" and len(args.runs) != 1:
        parser.error("synth and final take one run")

    try:
        if args.stage == "summary":
            errors = show_summary(args.work, args.runs)
        else:
            errors = show_run(args.work, args.runs[0], args.stage, args.rams)
    except (Failure, KeyError, ValueError) as error:
        errors = [str(error)]
    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
