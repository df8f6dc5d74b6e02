"""Reading and writing the mutant table."""

import csv
from pathlib import Path

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "in_ci",
           "waiver"]
MAX_WAIVERS = 2


class TableError(Exception):
    pass


def read_table(path: Path):
    if not path.exists():
        raise TableError(f"{path}: no such table")
    with open(path, newline="") as stream:
        reader = csv.DictReader(stream)
        if reader.fieldnames != COLUMNS:
            raise TableError(f"{path}: columns must be {','.join(COLUMNS)}")
        rows = list(reader)
    ids = set()
    for number, row in enumerate(rows, 2):
        where = f"{path}:{number}"
        if None in row.values() or None in row:
            raise TableError(f"{where}: wrong number of fields")
        if not row["id"].isdigit() or row["id"] in ids:
            raise TableError(f"{where}: id must be a new integer")
        ids.add(row["id"])
        if not row["line"].isdigit():
            raise TableError(f"{where}: line must be an integer")
        if row["class"] not in ("control", "data"):
            raise TableError(f"{where}: class must be control or data")
        if row["in_ci"] not in ("0", "1"):
            raise TableError(f"{where}: in_ci must be 0 or 1")
        if not row["old"].strip() or row["old"] == row["new"]:
            raise TableError(f"{where}: old text must be given and differ from new text")
    waivers = [row["id"] for row in rows if row["waiver"].strip()]
    if len(waivers) > MAX_WAIVERS:
        raise TableError(f"{path}: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return rows


def write_table(path: Path, rows):
    with open(path, "w", newline="") as stream:
        writer = csv.DictWriter(stream, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)
