#!/usr/bin/env python3
import argparse
import concurrent.futures
import hashlib
import os
import queue
import random
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
# Survivors that are waived (at most two, each equivalent with its reason), proved equivalent
# ("id proved proof-file reason", not counted as a waiver) or still open (listed in the known
# issues until a test kills them), one "id kind reason" line each
SURVIVORS = ROOT / "dv/mutants/survivors.txt"
MAX_WAIVED = 2
WORK = ROOT / "build/mutants"
SEED = 20261220
UNITS = ["ingress", "repair", "range_fft", "cube_writer", "mem_port", "doppler",
         "cfar", "det_list", "angle", "pcloud", "ctrl", "tile_buffer", "ecc",
         "fft", "cmul", "secded", "fifo", "skid", "ram", "bfp", "cube_stage"]
# Catching tests of the shared modules, which have no folder of their own under dv/unit
SHARED_TESTS = {
    "tile_buffer": "dv/unit/cube_writer/cube_writer_ecc.f",
    "ecc": "dv/unit/cube_writer/cube_writer_ecc.f",
    "fft": "dv/unit/range_fft/fft_lane_max16.f",
    "cmul": "dv/unit/common/cmul_random.f",
    "secded": "dv/unit/common/secded_errors.f",
    "fifo": "dv/unit/common/fifo_random.f",
    "skid": "dv/unit/common/skid_random.f",
    "ram": "dv/unit/common/ram_wrappers.f",
    "cube_stage": "dv/unit/cube_writer/cube_writer_compress.f",
}
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test"]
HEADER = ("# Deliberate test bugs: every row is a one-line fault that the runner plants\n"
          "# in a copy of rtl/ to show that its test catches it. None of them belongs\n"
          "# in the design.\n")

CONTROL_WORDS = re.compile(
    r"state|valid|ready|count|ptr|busy|done|start|last|grant|req|ack|full|empty|"
    r"fire|pending|owner|credit|watermark|phase|_cnt")
SKIP_LINE = re.compile(
    r"^\s*(//|`|localparam|parameter|input|output|typedef|module|endmodule|import|"
    r"logic|wire|reg|int|genvar|function|endfunction|case|endcase|default:|end|begin|"
    r"always|assert|cover|\)|\()")

# FAULT OPERATORS
# Each takes the text right of the assignment and returns it changed, or None.
def swap_equality(rhs):
    match = re.search(r"==|!=", rhs)
    if not match:
        return None
    new = "!=" if match.group() == "==" else "=="
    return rhs[:match.start()] + new + rhs[match.end():]


def swap_less(rhs):
    match = re.search(r"(?<![<>=!])(<=|<|>=|>)(?![<>=])", rhs)
    if not match:
        return None
    new = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group()]
    return rhs[:match.start()] + new + rhs[match.end():]


def swap_plus(rhs):
    match = re.search(r"(?<![+\-\[:'])([+\-])(?![+\-:=])", rhs)
    if not match:
        return None
    new = "-" if match.group() == "+" else "+"
    return rhs[:match.start()] + new + rhs[match.end():]


def swap_and(rhs):
    match = re.search(r"&&|\|\||(?<![&|])[&|](?![&|])", rhs)
    if not match:
        return None
    new = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[match.group()]
    return rhs[:match.start()] + new + rhs[match.end():]


def invert_condition(rhs):
    match = re.match(r"(\s*(?:else\s+)?if\s*)\((.*)\)(\s*begin\s*)?$", rhs)
    if not match:
        return None
    return f"{match.group(1)}(!({match.group(2)})){match.group(3) or ''}"


def flip_constant(rhs):
    match = re.search(r"1'b[01]|'[01]\b", rhs)
    if not match:
        return None
    old = match.group()
    new = old[:-1] + ("1" if old[-1] == "0" else "0")
    return rhs[:match.start()] + new + rhs[match.end():]


def drop_term(rhs):
    match = re.search(r"\s*(&&|\|\||[+\-&|^])\s*(!?[\w.]+(\[[^\]]*\])?)(?=\s*[;),])", rhs)
    if not match or match.group(1) in "+-" and match.group(2).isdigit():
        return None
    return rhs[:match.start()] + rhs[match.end():]


OPERATORS = [swap_equality, swap_less, swap_plus, swap_and, invert_condition,
             flip_constant, drop_term]


def split_assignment(text):
    """Split a statement into its target and the expression that may change."""
    if re.match(r"\s*(else\s+)?if\s*\(", text):
        return "", text
    match = re.match(r"(\s*(assign\s+)?[\w.\[\]:+\- ]+?\s*(<=|=)\s*)(.*)$", text)
    if match:
        return match.group(1), match.group(4)
    return None, None


def mutations(text):
    head, rhs = split_assignment(text)
    if rhs is None:
        return []
    found = []
    for operator in OPERATORS:
        new = operator(rhs)
        if new is not None and new != rhs:
            found.append(head + new)
    return found


# CANDIDATE LINES
def unit_files():
    files = []
    for path in sorted((ROOT / "rtl").glob("sgr_*.sv")):
        for unit in UNITS:
            if path.stem == f"sgr_{unit}" or path.stem.startswith(f"sgr_{unit}_"):
                files.append((unit, path))
    return files


def parse_spans(files):
    """Map each "file" or "file:first-last" argument to its line span."""
    spans = {}
    for text in files or []:
        name, _, lines = text.partition(":")
        first, _, last = lines.partition("-")
        path = (ROOT / name).resolve()
        if not path.is_file():
            raise SystemExit(f"mutants: no such file {name}")
        spans.setdefault(path, []).append((int(first or 1), int(last or first or 1 << 30)))
    return spans


def candidates(units=None, files=None):
    control, datapath = [], []
    spans = parse_spans(files)
    for unit, path in unit_files():
        if units and unit not in units:
            continue
        if spans and path.resolve() not in spans:
            continue
        in_logic = False
        in_reset = False
        depth = 0
        reset_depth = 0
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//")[0].rstrip()
            if re.match(r"\s*(always_ff|always_comb)\b", code):
                in_logic = True
                depth = 0
            if in_logic:
                depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            # Reset branches and their constant values are left alone. The reset port
            # of the module header is no branch.
            if in_logic and "rst_ni" in code:
                in_reset = True
                reset_depth = depth
                continue
            if in_reset and (depth < reset_depth or
                             (depth == reset_depth and re.match(r"\s*end\b", code))):
                in_reset = False
                continue
            if in_reset:
                continue
            is_assign = re.match(r"\s*assign\b", code) is not None
            logic_line = in_logic or is_assign
            if in_logic and depth <= 0 and re.search(r"\bend\b", code):
                in_logic = False
            if not logic_line or not code.strip() or "SGR_" in code:
                continue
            if SKIP_LINE.match(code) and not re.match(r"\s*(else\s+)?if\b|\s*assign\b", code):
                continue
            if not code.rstrip().endswith((";", "begin", ")")) or not mutations(code):
                continue
            if spans and not any(first <= number <= last for first, last in spans[path.resolve()]):
                continue
            row = (unit, str(path.relative_to(ROOT)), number, code)
            if in_logic and CONTROL_WORDS.search(code):
                control.append(row)
            else:
                datapath.append(row)
    return control, datapath


def random_source(seed):
    path = WORK / f"random_source_{seed}"
    WORK.mkdir(parents=True, exist_ok=True)
    if not path.exists():
        blocks = (hashlib.sha256(f"{seed}:{i}".encode()).digest() for i in range(1 << 15))
        path.write_bytes(b"".join(blocks))
    return path


def shuf_pick(rows, count, seed):
    if count <= 0 or not rows:
        return []
    lines = [f"{index}" for index in range(len(rows))]
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={random_source(seed)}"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [rows[int(index)] for index in result.stdout.split()]


def catching_test(unit):
    if unit in SHARED_TESTS:
        return SHARED_TESTS[unit]
    tests = sorted((ROOT / "dv/unit" / unit).glob("*.f")) if (ROOT / "dv/unit" / unit).is_dir() else []
    tests = [t for t in tests if "--top-module" in t.read_text()]
    # The FFT lane tests share the range FFT's folder but not its top
    tests = [t for t in tests if t.stem.startswith(unit)] or tests
    return str(tests[0].relative_to(ROOT)) if tests else "-"


# TABLE
def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for text in TABLE.read_text().splitlines():
        if not text or text.startswith("#") or text.startswith("id\t"):
            continue
        rows.append(dict(zip(COLUMNS, text.split("\t"))))
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w") as table:
        table.write(HEADER)
        table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def draw(count, units=None, files=None):
    rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}
    control, datapath = candidates(units, files)
    control = [row for row in control if (row[1], row[2]) not in taken]
    datapath = [row for row in datapath if (row[1], row[2]) not in taken]
    seed = SEED + len(rows)
    # Half control lines, the other pool making up for a short one
    data_count = min(count - min(count // 2, len(control)), len(datapath))
    control_count = min(count - data_count, len(control))
    picked = shuf_pick(control, control_count, seed) + shuf_pick(datapath, data_count, seed + 1)
    chooser = random.Random(seed)
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    for unit, file, line, code in picked:
        new = chooser.choice(mutations(code))
        rows.append({"id": next_id, "unit": unit, "file": file, "line": line,
                     "old": code.strip(), "new": new.strip(), "test": catching_test(unit)})
        next_id += 1
    write_table(rows)
    print(f"drew {len(picked)} rows ({len(control)} control and {len(datapath)} datapath "
          f"candidates), table has {len(rows)}")


# RUN
# Mutant models are short-lived, so they are compiled at -O0, without module inlining and one
# object per generated file. Rows of one model run in turn in one slot folder, so that their
# file names, which Verilator writes into the assertion messages, stay the same. ccache then
# takes every unmutated module's object from the row before, and only the mutated module is
# compiled again. Loops of more than 3,000 statements stay rolled (--unroll-stmts), because
# unrolling took 17 of the 19 s that Verilator spent on the cube writer testbench, on every row.
# A row's simulation stops at the first error that its testbench prints, because the rest of
# the run cannot save the row. MUTANT_OPT=1 builds them as the test step does.
FAST_FLAGS = ("-fno-inline --unroll-stmts 3000 -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 "
              "-MAKEFLAGS VM_PARALLEL_BUILDS=1")
# These tests simulate for minutes at -O0, so their models keep the test step's -O1
LONG_TESTS = {"dv/unit/cfar/cfar_modes.f", "dv/unit/cfar/cfar_modes_list64.f",
              "dv/unit/cfar/cfar_list.f", "dv/unit/cfar/cfar_list_depth64.f",
              "dv/unit/ingress/ingress_framing.f"}
LONG_FLAGS = "-fno-inline -MAKEFLAGS VM_PARALLEL_BUILDS=1"
# A hung mutant that the testbench's cycle watchdog misses ends here, as a time-out
TIMEOUT = 900


def cpu_seconds(path):
    try:
        wall, user, system = path.read_text().split()
        return float(user) + float(system)
    except (OSError, ValueError):
        return 0.0


def run_one(row, test=None, slot="slot0"):
    test = test or row["test"]
    tree = WORK / slot
    logs = WORK / row["id"]
    shutil.rmtree(tree / "rtl", ignore_errors=True)
    shutil.rmtree(tree / "test", ignore_errors=True)
    shutil.rmtree(logs, ignore_errors=True)
    logs.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", tree / "rtl")
    target = tree / row["file"]
    lines = target.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].split("//")[0].strip() != row["old"]:
        return row, "line gone", 0.0
    if test == "-":
        return row, "no test", 0.0
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    target.write_text("\n".join(lines))
    env = dict(os.environ, RTL_ROOT=str((tree / "rtl").relative_to(ROOT)),
               BUILD_ROOT=str((tree / "test").relative_to(ROOT)), BUILD_JOBS="1",
               TEST_TIMEOUT=os.environ.get("MUTANT_TIMEOUT", str(TIMEOUT)), STOP_ON_ERROR="1")
    # Top-level models built with the fast flags wrote an empty axi_writes.txt, which fails the
    # checker on unmutated RTL, so they are built as the test step builds them.
    if os.environ.get("MUTANT_OPT") != "1" and not test.startswith("dv/top/"):
        flags = LONG_FLAGS if test in LONG_TESTS else FAST_FLAGS
        env["SIM_FLAGS"] = (env.get("SIM_FLAGS", "") + " " + flags).strip()
    times = logs / "run.time"
    result = subprocess.run(
        ["bash", "-c", 'TIMEFORMAT="%R %U %S"; { time scripts/run_test.sh "$1"; } 2>"$2"',
         "_", test, str(times)], cwd=ROOT, env=env, capture_output=True, text=True)
    log = result.stdout + result.stderr
    (logs / "run.log").write_text(log)
    for kept in (tree / "test" / Path(test).stem).glob("*.log"):
        shutil.copy(kept, logs / kept.name)
    cpu = cpu_seconds(times)
    if result.returncode == 0:
        return row, "survived", cpu
    if result.returncode == 2:
        return row, "build error", cpu
    # A wall-clock time-out or a failed stimulus generator says nothing about the fault.
    if "simulation exit 124" in log:
        return row, "time-out", cpu
    if "pre command failed" in log:
        return row, "pre error", cpu
    return row, "killed", cpu


def model_of(test):
    """Tests with the same build and the same list body share one model."""
    text = (ROOT / test).read_text() if (ROOT / test).is_file() else test
    build = re.findall(r"^\s*//\s*build:\s*(\S+)", text, re.M)
    body = [line for line in text.splitlines() if not re.match(r"\s*//", line)]
    return (build[0] if build else "default", "\n".join(body))


def read_survivors():
    listed = {}
    if SURVIVORS.exists():
        for text in SURVIVORS.read_text().splitlines():
            if not text.strip() or text.startswith("#"):
                continue
            number, kind, reason = text.split(None, 2)
            if kind not in ("waived", "proved", "open"):
                raise SystemExit(f"mutants: {SURVIVORS.name}: unknown kind {kind}")
            if kind == "proved" and not (ROOT / reason.split()[0]).is_file():
                raise SystemExit(f"mutants: {SURVIVORS.name}: row {number} proof {reason.split()[0]} not found")
            listed[number] = (kind, reason)
    waived = sum(1 for kind, _ in listed.values() if kind == "waived")
    if waived > MAX_WAIVED:
        raise SystemExit(f"mutants: {waived} waived survivors, at most {MAX_WAIVED} allowed")
    return listed


def run(units, ids=None, test=None):
    listed = read_survivors()
    table = read_table()
    if ids is not None:
        # Ids split by commas or spaces, and an id missing from the table fails the run
        ids = [number for text in ids for number in text.split(",") if number]
        missing = sorted(set(ids) - {row["id"] for row in table})
        if missing:
            print(f"mutants: no row {', '.join(missing)} in {TABLE.name}")
            return 1
    rows = [row for row in table if (units is None or row["unit"] in units) and
            (ids is None or row["id"] in ids)]
    if not rows:
        print("mutants: no row selected")
        return 0
    jobs = int(os.environ.get("MUTANT_JOBS", len(os.sched_getaffinity(0))))
    # Rows of one model run in turn in one slot, which the model's tests share
    groups = {}
    for row in rows:
        groups.setdefault(model_of(test or row["test"]), []).append(row)
    slots = queue.Queue()
    for number in range(jobs):
        slots.put(f"slot{number}")

    def run_group(group):
        slot = slots.get()
        try:
            return [run_one(row, test, slot) for row in group]
        finally:
            slots.put(slot)

    # The groups with the most rows start first, so that no long group runs alone at the end
    ordered = sorted(groups.values(), key=len, reverse=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        results = [result for group in pool.map(run_group, ordered) for result in group]
    results.sort(key=lambda result: int(result[0]["id"]))
    tally = {}
    failed = False
    total = 0.0
    for row, outcome, cpu in results:
        total += cpu
        if test:
            pass
        elif outcome == "survived" and row["id"] in listed:
            outcome = listed[row["id"]][0]
        elif outcome == "killed" and row["id"] in listed:
            print(f"mutants: row {row['id']} is killed now, remove it from {SURVIVORS.name}")
            failed = True
        if outcome not in ("killed", "waived", "proved", "open"):
            failed = True
        tally[outcome] = tally.get(outcome, 0) + 1
        simulated = re.findall(r"Verilator: cpu ([0-9.]+) s", (WORK / row["id"] / "sim.log").read_text()
                               if (WORK / row["id"] / "sim.log").is_file() else "")
        simulated = f", sim {float(simulated[-1]):.1f} s" if simulated else ""
        print(f"{outcome:12} {row['id']:>3} {row['file']}:{row['line']}  {test or row['test']}  "
              f"{cpu:.1f} s{simulated}")
    print("mutants: " + ", ".join(f"{number} {outcome}" for outcome, number in sorted(tally.items())) +
          f", {total:.0f} CPU s for {len(results)} rows")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description="one-line RTL faults and their catching tests")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="add rows to the table")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--unit", "--units", dest="units", nargs="*", action="extend")
    draw_parser.add_argument("--file", "--files", dest="files", nargs="*", action="extend",
                             help="draw only from these files, each optionally file:first-last")
    run_parser = commands.add_parser("run", help="apply each row to a copy of rtl/ and run its test")
    run_parser.add_argument("--unit", "--units", dest="units", nargs="*", action="extend")
    run_parser.add_argument("--id", "--ids", dest="ids", nargs="*", action="extend")
    run_parser.add_argument("--test", help="run the selected rows against this test instead")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count, args.units, args.files)
        return 0
    return run(args.units, args.ids, args.test)


if __name__ == "__main__":
    sys.exit(main())
