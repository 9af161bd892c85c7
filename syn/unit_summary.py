#!/usr/bin/env python3
import collections
import json
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


def synth_stats(stat_file):
    cells = 0
    area = 0.0
    macros = collections.Counter()
    macro_area = 0.0
    for line in stat_file.read_text().splitlines():
        match = re.match(r"\s+(\d+)\s+([\d.E+]+)\s+(\S+)$", line)
        if not match:
            continue
        count, cell_area, name = int(match[1]), float(match[2]), match[3]
        if name == "cells":
            continue
        if name.startswith("fake"):
            macros[name] += count
            macro_area += cell_area
        else:
            cells += count
            area += cell_area
    return cells, area, macros, macro_area


def parse_sections(log_file):
    sections = {}
    label = None
    for line in log_file.read_text().splitlines():
        if line.startswith("== "):
            label = line[3:]
            sections[label] = []
        elif label:
            sections[label].append(line)
    return sections


def path_summary(lines):
    text = "\n".join(lines)
    slack = re.search(r"^\s*(-?[\d.]+)\s+slack", text, re.M)
    start = re.search(r"^Startpoint: (\S+)", text, re.M)
    end = re.search(r"^Endpoint: (\S+)", text, re.M)
    cells = re.findall(r"^\s+(\d+)\s+[\d.]+\s+[\d.]+ [v^] \S+ \((\w+?)_ASAP7\w*\)", text, re.M)
    logic = collections.Counter(cell for _, cell in cells)
    return {
        "slack": float(slack[1]) if slack else None,
        "start": start[1] if start else "?",
        "end": end[1] if end else "?",
        "logic": ", ".join(f"{count} {cell}" for cell, count in logic.most_common()),
    }


def split_parts(lines):
    parts = {}
    name = None
    for line in lines:
        if line in ("failing endpoints", "worst path", "worst register path"):
            name = line
            parts[name] = []
        elif name:
            parts[name].append(line)
    return parts


def print_section(label, lines):
    parts = split_parts(lines)
    failing = sum(1 for line in parts.get("failing endpoints", [])
                  if re.search(r"\s-\d+\.\d+\s*\(VIOLATED\)|\s-\d+\.\d+\s*$", line))
    print(f"[{label}] failing endpoints {failing}")
    for name in ("worst path", "worst register path"):
        if name not in parts:
            continue
        summary = path_summary(parts[name])
        print(f"  {name}: slack {summary['slack']}  {summary['start']} -> {summary['end']}")
        print(f"    {summary['logic']}")


def elapsed_seconds(log_dir):
    total = 0.0
    for log in sorted(log_dir.glob("*.log")):
        for match in re.finditer(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec", log.read_text()):
            total += int(match[1] or 0) * 3600 + int(match[2]) * 60 + float(match[3])
    return total


# Every line a layout must report, with the pattern that reads it
PNR_LINES = {
    "die": r"die [\d.]+ x [\d.]+ um",
    "core": r"core [\d.]+ x [\d.]+ um",
    "parasitics": r"parasitics: .+",
    **{f"{corner} {check}":
       rf"{corner} {check}\s+slack\s+-?[\d.]+ ps\s+tns\s+-?[\d.]+ ps\s+failing\s+\d+\s+\S+"
       for corner in ("WC", "BC") for check in ("setup", "hold")},
    "cells": r"cells logic \d+  fill and tap \d+  macros \d+",
    "area": r"area logic [\d.]+ um2  macros [\d.]+ um2  core [\d.]+ um2  utilization [\d.]+ %",
}


def pnr_summary(top, build):
    base = f"asap7/{top}_{build}/base"
    work = ROOT / "build" / "syn"
    log_dir = work / "logs" / base
    print(f"## {top}")
    timing_log = log_dir / "route_timing.log"
    route_json = log_dir / "5_2_route.json"
    missing = [path.name for path in (timing_log, route_json) if not path.exists()]
    if missing:
        print(f"no finished layout: missing {', '.join(missing)}")
        return False

    ok = True
    lines = timing_log.read_text().splitlines()
    for label, pattern in PNR_LINES.items():
        found = [line for line in lines if re.fullmatch(pattern, line.strip())]
        if not found:
            print(f"FAIL route_timing.log has no {label} line")
            ok = False
            continue
        line = found[-1].strip()
        print(line)
        slack = re.search(r"slack\s+(-?[\d.]+)", line)
        if slack and float(slack[1]) < 0:
            print(f"FAIL negative {label} slack")
            ok = False

    # Detailed router violations from the route stage's metrics
    drc = json.loads(route_json.read_text()).get("detailedroute__route__drc_errors")
    if isinstance(drc, int):
        print(f"router DRC violations {drc}")
        if drc:
            print("FAIL router DRC violations")
            ok = False
    else:
        print("FAIL 5_2_route.json has no detailedroute__route__drc_errors")
        ok = False

    stat_file = work / "reports" / base / "synth_stat.txt"
    if stat_file.exists():
        cells, _, macros, _ = synth_stats(stat_file)
        print(f"synthesis cells {cells}  macros {sum(macros.values())}")
    print(f"runtime {elapsed_seconds(log_dir) / 60:.1f} min (sum of stage logs)")
    return ok


def main():
    build = "default"
    if sys.argv[1:2] == ["--pnr"]:
        finished = [pnr_summary(top, build) for top in sys.argv[2:]]
        sys.exit(0 if all(finished) else 1)
    units = sys.argv[1:]
    ok = True
    for unit in units:
        work = ROOT / "build" / f"syn_{unit.removeprefix('sgr_')}"
        base = f"asap7/{unit}_{build}/base"
        stat_file = work / "reports" / base / "synth_stat.txt"
        log_file = work / "logs" / base / "slack_paths.log"
        print(f"## {unit}")
        if not stat_file.exists():
            print("no synthesis result")
            ok = False
            continue
        cells, area, macros, macro_area = synth_stats(stat_file)
        macro_list = ", ".join(f"{count} {name}" for name, count in macros.items()) or "none"
        print(f"cells {cells}  area {area:.0f} um2  macros {sum(macros.values())} ({macro_list})"
              f"  macro area {macro_area:.0f} um2")
        floorplan_json = work / "logs" / base / "2_1_floorplan.json"
        if floorplan_json.exists():
            metrics = json.loads(floorplan_json.read_text())
            print(f"floorplan setup ws {metrics.get('floorplan__timing__setup__ws')}"
                  f"  instances {metrics.get('floorplan__design__instance__count')}")
        if not log_file.exists():
            print("no timing report")
            ok = False
            continue
        sections = parse_sections(log_file)
        for label in ("floorplan", "floorplan with repair_timing"):
            if label not in sections:
                print(f"FAIL slack_paths.log has no {label} section")
                ok = False
        for label, lines in sections.items():
            print_section(label, lines)
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
