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
REGISTERS = {"owed": "owed matrix", "pick": "pass pick", "debt": "bucket debt",
             "bucket": "bucket level", "key": "admission key"}
NAMED = [f"path {name} {way}" for name in REGISTERS for way in ["to", "from"]]
DRC = "detailedroute__route__drc_errors"
STAT = re.compile(r"^ +(\d+) +\S+ +cells\n(.*?)\n\n"
                  r" +Chip area for (top )?module [^\n]*: ([\d.]+)$", re.S | re.M)
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec.*Peak memory: (\d+)KB")
MACRO = re.compile(r"^ *(fakeram7_(\d+)x(\d+)) +\\?g_ctx\[0\]\.u_ctxmem\.\S*?u_(\w+?)_ram\.", re.M)
RAM_MODULE = re.compile(r"^module \\qld_ram_sp\$qld_top\.g_ctx\[0\]\.u_ctxmem\.\S*?u_(\w+?)_ram "
                        r"(.*?)^endmodule", re.S | re.M)


class Failure(Exception):
    pass


def need(condition, message):
    if not condition:
        raise Failure(message)


def show(title, rows):
    rows = [[f"{value:.1f}" if isinstance(value, float) else str(value) for value in row]
            for row in rows]
    widths = [max(len(row[i]) for row in rows) for i in range(len(rows[0]))]
    print(f"\n{title}")
    for row in rows:
        print("  ".join(value.rjust(width) if re.fullmatch(r"-?[\d.]+", value) else
                        value.ljust(width) for value, width in zip(row, widths)).rstrip())


# -----------------------------------------------------------------------------
# Flow reports
# -----------------------------------------------------------------------------
def read_cells(text):
    # A hierarchical synthesis ends with the totals of the whole design
    table = STAT.search(text.split("=== design hierarchy ===")[-1])
    need(table, "synth_stat.txt has no cell table followed by a chip area")
    types = Counter()
    for line in table.group(2).splitlines():
        row = re.fullmatch(r" +(\d+) +\S+ +(\w+)", line)
        need(row, f"synth_stat.txt: unparsed line '{line.strip()}'")
        if row.group(2) == "submodules":
            break
        types[row.group(2)] += int(row.group(1))
    need(types.total() == int(table.group(1)), "synth_stat.txt: cell types do not add up")
    macros = {cell: n for cell, n in sorted(types.items()) if cell.startswith("fake")}
    figures = {"cells": int(table.group(1)),
               "flops": sum(n for cell, n in types.items() if re.match(r"(ASYNC_)?DFF", cell)),
               "latches": sum(n for cell, n in types.items() if re.match(r"D[HL]L", cell)),
               "macros": sum(macros.values())}
    figures.update(macros)
    figures["area (um2)"] = round(float(table.group(4)))
    return figures


# A named-register path reads "path NAME to|from SLACK START END", or "none"
# where the run lacks the register
def read_timing(name, text, keys):
    figures = {}
    for line in text.splitlines():
        words = line.split()
        if line.startswith("path "):
            key, value = " ".join(words[:3]), words[3:]
        else:
            key, value = " ".join(words[:-1]), words[-1:]
        need(key in keys, f"{name}: unparsed line '{line}'")
        try:
            if key in NAMED and value == ["none"]:
                figures[key] = None
            elif key in NAMED:
                slack, start, end = value
                figures[key] = [float(slack), start, end]
            else:
                figures[key] = float(value[0]) if key in SLACKS else int(value[0])
        except ValueError:
            raise Failure(f"{name}: unparsed line '{line}'") from None
    missing = [key for key in keys if key not in figures]
    need(not missing, f"{name} has no line for " + ", ".join(missing))
    return figures


def worst_paths(name, text):
    checks = json.loads(text).get("checks")
    need(isinstance(checks, list), f"{name} has no checks")
    rows = [["Startpoint", "Endpoint", "Slack (ps)"]]
    buses = set()
    for path in sorted(checks, key=lambda path: path["slack"]):
        # One row per pair of buses, so one wide register does not fill the table
        bus = tuple(re.sub(r"\[\d+\]", "[*]", path[end]) for end in ["startpoint", "endpoint"])
        if bus not in buses and len(rows) <= 10:
            buses.add(bus)
            rows.append([path["startpoint"], path["endpoint"], path["slack"] * 1e12])
    return rows


# A step that is run again appends its time to the same log, so the times add up
def read_steps(folder, pattern):
    rows = [["Step", "Elapsed (s)", "Peak memory (MB)"]]
    for log in sorted(folder.glob(pattern)):
        times = ELAPSED.findall(log.read_text(errors="replace"))
        need(times, f"{log.name} has no elapsed time")
        seconds = sum(int(hours or 0) * 3600 + int(minutes) * 60 + float(rest)
                      for hours, minutes, rest, _ in times)
        peak = max(int(time[3]) for time in times)
        rows.append([log.stem, round(seconds), round(peak / 1024)])
    need(len(rows) > 1, f"no step logs in {folder}")
    return rows + [["total", sum(row[1] for row in rows[1:]), max(row[2] for row in rows[1:])]]


def read_run(work, run, stage, rams=False):
    reports, logs, results = (work / kind / "asap7" / "qld" / run
                              for kind in ["reports", "logs", "results"])
    files = {"stat": reports / "synth_stat.txt", "timing": reports / f"qld_timing_{stage}.txt",
             "setup": reports / f"qld_paths_{stage}.json"}
    keys = SLACKS + ["violations setup", "violations hold"]
    if stage == "synth":
        keys += NAMED
    else:
        keys += ["nets routed", "nets open"]
        files.update(hold=reports / "qld_hold_final.json", route=logs / "5_2_route.json")
    if rams:
        files.update(tree=work / run / "ctxmem.json", netlist=results / "1_2_yosys.v")
    missing = [path.name for path in files.values() if not path.is_file()]
    need(not missing, f"missing report {', '.join(missing)} of {run} in {work}")
    text = {key: path.read_text(errors="replace") for key, path in files.items()}

    figures = read_cells(text["stat"])
    figures.update(read_timing(files["timing"].name, text["timing"], keys))
    tables = {"Worst setup paths at WC": worst_paths(files["setup"].name, text["setup"])}
    if stage == "synth":
        # qld_top holds every named register, so a pattern that finds none is an error
        unfound = [key for key in NAMED if figures[key] is None]
        need("-" in run or not unfound, f"{run} finds no cell for " + ", ".join(unfound))
        rows = [["Registers", "Way", "Slack (ps)", "Startpoint", "Endpoint"]]
        for key in NAMED:
            path = figures.pop(key) or ["", "none", ""]
            rows.append([REGISTERS[key.split()[1]], key.split()[2]] + path)
        tables["Worst setup paths to and from named registers"] = rows

        # Hold and the fast corner mean little before clock tree synthesis
        for key in SLACKS[1:] + ["violations hold"]:
            del figures[key]
    else:
        tables["Worst hold paths at BC"] = worst_paths(files["hold"].name, text["hold"])
        metrics = json.loads(text["route"])
        need(DRC in metrics, f"5_2_route.json has no {DRC}")
        figures["router DRC violations"] = int(metrics[DRC])
    if rams:
        tables["RAM bits of context 0"] = context_rams(json.loads(text["tree"]), text["netlist"])
    tables["Run time"] = read_steps(logs, "1_*.log" if stage == "synth" else "[1-6]_*.log")
    return figures, tables


def failures(figures):
    found = [f"negative {key.removeprefix('slack ')} slack" for key in SLACKS if figures[key] < 0]
    if figures["nets routed"] == 0:
        found.append("no routed net")
    if figures["nets open"]:
        found.append(f"{figures['nets open']} unrouted nets")
    if figures["router DRC violations"]:
        found.append(f"{figures['router DRC violations']} router DRC violations")
    return found


# -----------------------------------------------------------------------------
# RAM bits of context 0
# -----------------------------------------------------------------------------
# Instances with equal parameters share one body, which slang writes in full
# once and then names by its address.
def context_rams(tree, netlist):
    bits = {}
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
            size = {item["name"]: int(item["value"].split("'d")[-1])
                    for item in node["members"] if item.get("name") in ["WORDS", "WIDTH"]}
            bits[node["addr"]] = size["WORDS"] * size["WIDTH"]
        if node.get("kind") == "Instance":
            body = node["body"]
            body = [body["addr"], body["name"]] if isinstance(body, dict) else body.split()
            if body[1] == "qld_ram_sp":
                rams.append([re.sub(r"^u_|_ram$", "", node["name"]), int(body[0])])
    need(rams, "no qld_ram_sp instance in the context memory")
    arrays = Counter(kind for kind, _ in rams)
    logical = Counter()
    for kind, address in rams:
        need(address in bits, f"ctxmem.json has no qld_ram_sp body at {address}")
        logical[kind] += bits[address]

    # Macros of context 0, flattened into the netlist or, after a hierarchical
    # synthesis, in one module for each RAM named by its instance path
    if re.search(r"^ *\w+ +\\g_ctx\[0\]\.u_ctxmem\.\S+ +\(", netlist, re.M):
        macros = MACRO.findall(netlist)
    else:
        modules = RAM_MODULE.findall(netlist)
        need(modules, "1_2_yosys.v has no flat cell and no RAM module of g_ctx[0].u_ctxmem")
        macros = [found + (kind,) for kind, body in modules
                  for found in re.findall(r"^ *(fakeram7_(\d+)x(\d+)) ", body, re.M)]
    macro_bits = Counter()
    shapes = {kind: Counter() for kind in arrays}
    for cell, words, width, kind in macros:
        need(kind in shapes, f"macro of an unknown RAM {kind}")
        macro_bits[kind] += int(words) * int(width)
        shapes[kind][cell] += 1

    rows = [["RAM", "Arrays", "Logical bits", "Macro bits", "Macros"]]
    for kind in sorted(arrays):
        cells = ", ".join(f"{n} {cell}" for cell, n in sorted(shapes[kind].items()))
        rows.append([kind, arrays[kind], logical[kind], macro_bits[kind], cells or "flops"])
    rows.append(["total", arrays.total(), logical.total(), macro_bits.total(), ""])
    return rows


# -----------------------------------------------------------------------------
# Printing
# -----------------------------------------------------------------------------
def show_run(work, run, stage, rams):
    figures, tables = read_run(work, run, stage, rams)
    print(f"{run}, {'synthesis' if stage == 'synth' else 'layout'}")
    show("Figures", figures.items())
    for title, rows in tables.items():
        show(title, rows)
    if stage == "synth":
        return []
    found = failures(figures)
    print("\nSign-off: " + ("fail, " + ", ".join(found) if found else "pass"))
    return found


def show_summary(work, runs):
    keys = ["cells", "nets routed", "nets open", "router DRC violations"] + SLACKS
    rows = [["Run", "Cells", "Routed", "Unrouted", "DRC", "WC setup", "WC hold", "BC setup",
             "BC hold", "Minutes", "Peak MB", "Result"]]
    errors = []
    for run in runs:
        try:
            figures, tables = read_run(work, run, "final")
        except (Failure, KeyError, ValueError) as error:
            errors.append(f"{run}: {error}")
            rows.append([run] + ["-"] * 10 + ["missing"])
            continue
        found = failures(figures)
        errors += [f"{run}: {text}" for text in found]
        total = tables["Run time"][-1]
        rows.append([run] + [figures[key] for key in keys] +
                    [round(total[1] / 60), total[2], "fail" if found else "pass"])
    show("Unit layouts (slack in ps, cells after synthesis)", rows)
    return errors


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
