#!/usr/bin/env python3
"""Apply one deliberate test bug to a copy of the tree and require its proof to fail."""
import argparse
import csv
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "formal" / "test_bugs.tsv"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--id", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()

    with open(TABLE, newline="") as table:
        rows = [r for r in csv.DictReader(table, delimiter="\t", quoting=csv.QUOTE_NONE)]
    row = next((r for r in rows if r["id"] == args.id), None)
    if row is None:
        sys.exit(f"{args.id}: no such row in {TABLE.name}")

    # Copy of the RTL and the harnesses with the one line changed
    copy = Path(args.out) / args.id
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    shutil.copytree(ROOT / "dv" / "formal", copy / "dv" / "formal")
    target = copy / row["file"]
    text = target.read_text()
    if text.count(row["old"]) != 1:
        sys.exit(f"{args.id}: old text found {text.count(row['old'])} times in {row['file']}")
    target.write_text(text.replace(row["old"], row["new"]))

    # The proof must end in a counterexample to one of the row's assertions
    unit, _, task = row["proof"].partition("-")
    command = ["sby", "-f", "-d", "work", f"dv/formal/tls_fv_{unit}.sby"] + ([task] if task else [])
    log = copy / "sby.log"
    with open(log, "w") as out:
        try:
            subprocess.run(command, cwd=copy, stdout=out,
                           stderr=subprocess.STDOUT, timeout=args.timeout, check=False)
        except subprocess.TimeoutExpired:
            sys.exit(f"{args.id}: no result within {args.timeout} s, see {log}")
    result = log.read_text()
    # The label is the last part of the hierarchical name, a_, i_ or s_ alike
    failed = {name.rsplit(".", 1)[-1] for name in re.findall(r"failed assertion (\S+)", result)}
    if "DONE (FAIL" not in result or not failed:
        sys.exit(f"{args.id}: proof did not fail, see {log}")
    expected = set(row["assertions"].split(","))
    if not failed & expected:
        sys.exit(f"{args.id}: failed {sorted(failed)}, expected one of {sorted(expected)}")
    print(f"{args.id}: {row['proof']} proof fails on {', '.join(sorted(failed & expected))}")


if __name__ == "__main__":
    main()
