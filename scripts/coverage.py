#!/usr/bin/env python3
import argparse
import collections
import functools
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TARGET = 90.0
COVER_LIST = "dv/cover/sgr_cover.f"

# BUILD OPTIONS
# Coverage models are compiled file by file. In the one-file build that
# scripts/run_test.sh asks for, the cold code is compiled at -O1 with the rest,
# and the function that registers every coverage point then takes most of a
# top-level model's build.
SIM_FLAGS = f"--coverage-line --coverage-user -f {COVER_LIST} -MAKEFLAGS VM_PARALLEL_BUILDS=1"

# Bodies of the generated table functions and the testbenches are not
# instrumented. Which table entries a test reads depends on its transform sizes
# and taper lengths, not on any logic, and the figures count rtl/ only.
TABLES = {
    "sgr_fft_twiddle_rom.sv": "sine",
    "sgr_repair_taper_rom.sv": "taper_gain",
}
TESTBENCH = ["dv/top/*", "dv/common/*", "dv/unit/*"]

# The RAM wrappers pick their macro kind with functions that only constant
# expressions call (localparams under SYNTHESIS). Verilator evaluates them at
# elaboration, so no simulation can count them. They are left out whole, the
# declaration line included, because Verilator counts that line too.
ELABORATION = {
    "sgr_ram_1p.sv": ["kind_depth", "kind_width", "kind_footprint", "best_kind"],
    "sgr_ram_1r1w.sv": ["kind_depth", "kind_width", "kind_footprint", "kind_pack", "best_kind"],
}

# UNITS
# The first pattern that matches an rtl/ file name picks its unit.
UNITS = [
    ("ingress", r"sgr_ingress"),
    ("repair", r"sgr_repair"),
    ("range_fft", r"sgr_(range_fft|fft_)"),
    ("cube_writer", r"sgr_(cube_writer|cube_stage|tile_buffer)"),
    ("mem_port", r"sgr_mem_port"),
    ("doppler", r"sgr_doppler"),
    ("cfar", r"sgr_cfar"),
    ("det_list", r"sgr_det_list"),
    ("angle", r"sgr_angle"),
    ("pcloud", r"sgr_pcloud"),
    ("ctrl", r"sgr_ctrl"),
    ("codec", r"sgr_bfp_"),
    ("top", r"sgr_top"),
    ("common", r"sgr_"),
]


def unit_of(path):
    name = pathlib.Path(path).name
    for unit, pattern in UNITS:
        if re.match(pattern, name):
            return unit
    return "other"


def function_lines(name, function):
    """Lines of the function and endfunction keywords of a function in an rtl/ file."""
    text = (ROOT / "rtl" / name).read_text().splitlines()
    first = next(
        n for n, line in enumerate(text, 1) if re.search(rf"\bfunction\b.*\b{function}\(", line)
    )
    last = next(n for n, line in enumerate(text, 1) if n > first and "endfunction" in line)
    return first, last


def exclusions(path):
    """Verilator configuration that leaves the tables, elaboration functions and testbenches out."""
    lines = ["`verilator_config"]
    for name, function in TABLES.items():
        first, last = function_lines(name, function)
        lines.append(f'coverage_off -file "*{name}" -lines {first + 1}-{last - 1}')
    for name, functions in ELABORATION.items():
        for function in functions:
            first, last = function_lines(name, function)
            lines.append(f'coverage_off -file "*{name}" -lines {first}-{last}')
    lines += [f'coverage_off -file "{pattern}"' for pattern in TESTBENCH]
    path.write_text("\n".join(lines) + "\n")


# DATA FILES
def read_points(path):
    """Points of one coverage.dat as (key fields, count)."""
    points = []
    for line in pathlib.Path(path).read_text().splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        points.append((fields, int(match.group(2))))
    return points


def cover_hits(path):
    """User cover points of one data file by name, summed over instances."""
    hits = collections.Counter()
    for fields, count in read_points(path):
        if fields.get("t") == "user" or fields.get("page", "").startswith("v_user"):
            hits[cover_name(fields)] += count
    return hits


def cover_name(fields):
    """Hierarchy from the bound cover instance down, or module and label."""
    # Verilator joins a generate block and the label under it with __DOT__.
    parts = fields.get("h", "").replace("__DOT__", ".").split(".")
    for index, part in enumerate(parts):
        if part.startswith("cover_"):
            return ".".join(parts[index:])
    return f"{fields.get('page', '').split('/')[-1]}.{fields.get('o', '?')}"


# LCOV SUMMARY
# Lines that use the assertion macros are left out. Verilator counts the
# $fatal branch of every elaboration check and the line of every cover point,
# and neither is logic that a test should reach. Entries of the generated
# constant tables (twiddle and taper ROMs) are left out too, because which of
# them a test reads depends on its sizes and tapers, not on any logic.
CHECK_LINE = re.compile(r"`SGR_(ASSERT|COVER)|^\s*(\{[^}]*\}|\d+'d\d+)\s*:\s*return\s+\d+'d\d+;")


@functools.lru_cache(maxsize=None)
def source_lines(source):
    return pathlib.Path(source).read_text().splitlines()


def is_check(source, number):
    text = source_lines(source)
    return 0 < int(number) <= len(text) and bool(CHECK_LINE.search(text[int(number) - 1]))


def unit_figures(info):
    """Lines and branches hit per unit and per file, and the holes of each unit."""
    lines = collections.defaultdict(lambda: [0, 0])
    branches = collections.defaultdict(lambda: [0, 0])
    file_lines = collections.defaultdict(lambda: [0, 0])
    file_branches = collections.defaultdict(lambda: [0, 0])
    holes = collections.defaultdict(list)
    source = None
    for line in info.read_text().splitlines():
        if line.startswith("SF:"):
            source = line[3:] if line[3:].startswith("rtl/") else None
        elif source and line.startswith(("DA:", "BRDA:")) and is_check(
            source, line.split(":")[1].split(",")[0]
        ):
            continue
        elif source and line.startswith("DA:"):
            number, count = line[3:].split(",")[:2]
            unit = unit_of(source)
            lines[unit][0] += 1
            file_lines[source][0] += 1
            if int(count) > 0:
                lines[unit][1] += 1
                file_lines[source][1] += 1
            else:
                holes[unit].append(f"{source}:{number} line")
        elif source and line.startswith("BRDA:"):
            number, _, kind, count = line[5:].split(",")
            unit = unit_of(source)
            branches[unit][0] += 1
            file_branches[source][0] += 1
            if count not in ("-", "0"):
                branches[unit][1] += 1
                file_branches[source][1] += 1
            else:
                holes[unit].append(f"{source}:{number} {kind}")
    return lines, branches, holes, file_lines, file_branches


def figure_row(name, line_pair, branch_pair, width=12):
    return (
        f"{name:{width}} {f'{line_pair[1]}/{line_pair[0]}':>13} {percent(line_pair):6.1f}"
        f" {f'{branch_pair[1]}/{branch_pair[0]}':>13} {percent(branch_pair):6.1f}"
    )


def percent(pair):
    return 100.0 * pair[1] / pair[0] if pair[0] else 0.0


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover point figures")
    parser.add_argument("tests", nargs="*", help="test lists, every test of make test and make regress if none")
    parser.add_argument(
        "--units", default="", help="comma-separated units held to the target, every unit if empty"
    )
    parser.add_argument(
        "--points",
        default="",
        help="comma-separated name prefixes of the cover points held to the target, all if empty",
    )
    parser.add_argument("--report", action="store_true", help="report the data of the last run")
    parser.add_argument(
        "--keep", action="store_true", help="keep the data and models of the last run and add to them"
    )
    args = parser.parse_args()

    os.chdir(ROOT)
    build_root = pathlib.Path(os.environ.get("BUILD_ROOT", "build/coverage"))
    excluded = build_root / "excluded.vlt"
    env = dict(os.environ, BUILD_ROOT=str(build_root), SIM_FLAGS=f"{SIM_FLAGS} {excluded}", WITH_REGRESS="1")

    # RUN
    # The runner decides which models are current by their sources, not by
    # SIM_FLAGS, so a run starts from an empty build root unless it adds to a
    # run of this script.
    failed = False
    if not args.report:
        if not (args.keep and excluded.exists()):
            subprocess.run(["rm", "-rf", str(build_root)], check=True)
            build_root.mkdir(parents=True)
        exclusions(excluded)
        run = subprocess.run(["scripts/run_tests.sh", *args.tests], env=env, check=False)
        failed = run.returncode != 0

    data = sorted(build_root.glob("*/coverage.dat"))
    if not data:
        print("coverage: no coverage data written")
        return 1

    # MERGE
    merged = build_root / "merged.dat"
    info = build_root / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)

    # UNIT TABLE
    lines, branches, holes, file_lines, file_branches = unit_figures(info)
    units = [unit for unit, _ in UNITS if unit in lines or unit in branches]
    total_lines = [sum(lines[unit][0] for unit in units), sum(lines[unit][1] for unit in units)]
    total_branches = [
        sum(branches[unit][0] for unit in units),
        sum(branches[unit][1] for unit in units),
    ]
    # A run of part of the suite names the units it aims at. The others are
    # listed, but their figures say little about them and fail nothing.
    judged = [unit for unit in args.units.split(",") if unit] or units
    absent = [unit for unit in judged if unit not in units]
    short = False
    report = [f"{'unit':12} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}"]
    for unit, line_pair, branch_pair in [(u, lines[u], branches[u]) for u in units] + [
        ("block", total_lines, total_branches)
    ]:
        below = percent(line_pair) < TARGET or percent(branch_pair) < TARGET
        if unit == "block":
            note = ""
        elif unit not in judged:
            note = "  not judged"
        else:
            note = "  below target" if below else ""
            short |= below
        report.append(figure_row(unit, line_pair, branch_pair) + note)
    report.append(f"{len(data)} data files from {build_root}")
    (build_root / "units.txt").write_text("\n".join(report) + "\n")
    sources = sorted(set(file_lines) | set(file_branches))
    width = max((len(source) for source in sources), default=12)
    file_report = [f"{'file':{width}} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}"]
    file_report += [
        figure_row(source, file_lines[source], file_branches[source], width) for source in sources
    ]
    (build_root / "files.txt").write_text("\n".join(file_report) + "\n")
    with open(build_root / "holes.txt", "w") as out:
        for unit in units:
            for hole in holes[unit]:
                out.write(f"{unit} {hole}\n")

    # COVER POINTS
    totals = collections.Counter()
    hit_by = collections.defaultdict(list)
    for path in data:
        test = path.parent.name
        for name, count in cover_hits(path).items():
            totals[name] += count
            if count:
                hit_by[name].append(test)
    width = max((len(name) for name in totals), default=10)
    cover_report = [f"{'cover point':{width}} {'hits':>10}  tests"]
    for name in sorted(totals):
        tests = " ".join(sorted(hit_by[name])) or "none"
        cover_report.append(f"{name:{width}} {totals[name]:>10}  {tests}")
    prefixes = tuple(prefix for prefix in args.points.split(",") if prefix)
    held = [name for name in totals if not prefixes or name.startswith(prefixes)]
    missed = [name for name in held if totals[name] == 0]
    unmatched = [
        prefix for prefix in prefixes if not any(name.startswith(prefix) for name in totals)
    ]
    cover_report.append(
        f"{len(held) - len(missed)} of {len(held)} cover points hit"
        + (f", of {len(totals)} in the run" if prefixes else "")
    )
    (build_root / "cover_points.txt").write_text("\n".join(cover_report) + "\n")

    print("\n".join(report))
    print(cover_report[-1], f"(per point in {build_root / 'cover_points.txt'})")
    print(f"holes in {build_root / 'holes.txt'}")
    if failed:
        print("coverage: a test failed")
        return 1
    if unmatched:
        print(f"coverage: no cover point named {', '.join(prefix + '*' for prefix in unmatched)}")
        return 1
    if absent:
        print(f"coverage: no data of the units {', '.join(absent)}")
        return 1
    if short or missed:
        print("coverage: below the 90% target or cover points missed")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
