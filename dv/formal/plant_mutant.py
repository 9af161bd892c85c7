#!/usr/bin/env python3
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: plant_mutant.py <row id> <folder>")
    row_id, folder = sys.argv[1], Path(sys.argv[2])
    rows = [line.rstrip("\n").split("\t") for line in TABLE.read_text().splitlines()]
    row = next((r for r in rows if r[0] == row_id), None)
    if row is None:
        sys.exit(f"plant_mutant: no row {row_id} in the mutant table")
    file, number, old, new = row[2], int(row[3]), row[4], row[5]
    lines = (ROOT / file).read_text().split("\n")
    text = lines[number - 1]
    if text.split("//")[0].strip() != old:
        sys.exit(f"plant_mutant: row {row_id} no longer matches {file}:{number}")
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + new

    # The copy is renamed so that a miter can hold it next to the original.
    module = Path(file).stem
    source = "\n".join(lines)
    header = re.compile(rf"^module {module}\b", re.M)
    if not header.search(source):
        sys.exit(f"plant_mutant: no module {module} in {file}")
    folder.mkdir(parents=True, exist_ok=True)
    (folder / f"{module}_mutant.sv").write_text(header.sub(f"module {module}_mutant", source, 1))


if __name__ == "__main__":
    main()
