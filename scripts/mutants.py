#!/usr/bin/env python3
"""Draw, apply and run the one-line RTL mutants listed in dv/mutants/mutants.tsv."""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from regress import (BUILDS, JobSlots, execute, read_list, unit_command,  # noqa: E402
                     verilate_and_compile, verilator_command)

TABLE = "dv/mutants/mutants.tsv"
SEED_LIST = "dv/tests/cases/regression.list"
WAIVERS = "dv/mutants/waivers.tsv"
PROOFS = "dv/mutants/proofs"
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("plus-to-minus", r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
]

CONTROL = re.compile(r"\b(if|case|else if)\b|valid|ready|state|_q\s*<=|\?")
LOOP = re.compile(r"^\s*for\s*\(|\bfor \(genvar")
SKIP = re.compile(r"^\s*(//|`|assert|a_\w+\s*:|else \$|\$|module|import|parameter|localparam|input|output|typedef)")


def candidates(path):
    rows = []
    in_checks = False
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            # Assertions, loop headers and declarations are not faults of the logic.
            if line.strip().startswith("`ifndef SYNTHESIS"):
                in_checks = True
            if in_checks:
                if line.strip().startswith("`endif"):
                    in_checks = False
                continue
            if SKIP.search(line) or LOOP.search(line):
                continue
            for name, pattern, replacement in OPERATORS:
                if re.search(pattern, line):
                    kind = "control" if CONTROL.search(line) else "data"
                    new = re.sub(pattern, replacement, line, count=1)
                    rows.append((number, kind, name, line.rstrip("\n"), new.rstrip("\n")))
                    break
    return rows


def shuf(lines, count, seed_file):
    if count <= 0 or not lines:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={seed_file}"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def draw(args):
    if os.path.exists(TABLE) and not args.add:
        sys.exit(f"{TABLE} exists; rows are only added, with --add")
    existing = read_table() if os.path.exists(TABLE) else []
    taken = {(row["file"], row["line"]) for row in existing}
    shares = dict(item.split("=") for item in args.share)
    rows = list(existing)
    next_id = max((int(row["id"][1:]) for row in existing), default=0) + 1
    drawn = {"control": 0, "data": 0}
    for unit, count in shares.items():
        files = [os.path.join("rtl", name) for name in sorted(os.listdir("rtl"))
                 if name.startswith(unit) and name.endswith(".sv")]
        pools = {}
        for path in files:
            pools[path] = {"control": [], "data": []}
            for number, kind, op, old, new in candidates(path):
                if (path, str(number)) not in taken:
                    pools[path][kind].append("\t".join([path, str(number), kind, op, old, new]))

        # Per-file minimum first, control and data in turn, then the rest of the share unit-wide
        picks = []
        for path in files:
            have = sum(row["file"] == path for row in existing)
            need = args.min_per_file - have
            pool = pools[path]
            if need <= 0 or not (pool["control"] or pool["data"]):
                continue
            first = "data" if drawn["data"] < drawn["control"] else "control"
            second = "control" if first == "data" else "data"
            counts = {first: need - need // 2, second: need // 2}
            for kind, other in ((first, second), (second, first)):
                short = counts[kind] - len(pool[kind])
                if short > 0:
                    counts[kind] -= short
                    counts[other] += short
            for kind in ("control", "data"):
                chosen = shuf(pool[kind], counts[kind], args.seed_file)
                picks += chosen
                drawn[kind] += len(chosen)
        rest = int(count) - len(picks)
        chosen = set(picks)
        pool = {kind: [line for path in files for line in pools[path][kind] if line not in chosen]
                for kind in ("control", "data")}
        half = max(rest, 0) // 2
        picks += shuf(pool["control"], max(rest, 0) - half, args.seed_file)
        picks += shuf(pool["data"], half, args.seed_file)
        for pick in picks:
            path, number, kind, op, old, new = pick.split("\t")
            rows.append(dict(id=f"m{next_id:02d}", unit=unit, file=path, line=number, kind=kind,
                             operator=op, old=old.strip(), new=new.strip(), test=args.test.get(unit, "")))
            next_id += 1
    write_table(rows)


def read_table(path=TABLE):
    with open(path) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)


def locate(lines, row):
    """Index of the drawn line: at its number, or where the same text moved to if it is unique there."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def apply(row, root):
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.readlines()
    index = locate(lines, row)
    if index is None:
        return None
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return index + 1


def seed_numbers():
    """Seed number of every seed name in the regression list."""
    numbers = {}
    for _test, name, seed, _build in read_list(SEED_LIST):
        if numbers.setdefault(name, seed) != seed:
            sys.exit(f"{SEED_LIST}: seed name {name} stands for both {numbers[name]} and {seed}")
    return numbers


def parse_test(text, seeds):
    """('unit', name) or ('top', test, seed name, seed, build) of a row's test column."""
    fields = text.split(":")
    if len(fields) == 2 and fields[0] == "unit" and os.path.isfile(f"dv/unit/{fields[1]}/tb_{fields[1]}.sv"):
        return ("unit", fields[1])
    if len(fields) == 4 and fields[0] == "top" and fields[2] in seeds and fields[3] in BUILDS:
        return ("top", fields[1], fields[2], seeds[fields[2]], fields[3])
    sys.exit(f"cannot parse test '{text}': need unit:NAME of dv/unit, or top:TEST:SEED-NAME:BUILD "
             f"with a seed name of {SEED_LIST}")


def test_command(test, out):
    """Verilator command, top module and simulation arguments of a parsed test."""
    if test[0] == "unit":
        return unit_command(test[1], out), f"tb_{test[1]}", []
    _, name, _seed_name, seed, build_name = test
    return (verilator_command(build_name, out), "tb_tls_switch",
            [f"+test={name}", f"+seed={seed}", f"+verilator+seed+{seed}"])


# A check's failure as Verilator prints a $fatal, $error or failed assertion: simulation time,
# source line, scope, message. The cycle watchdogs are $fatal calls of this form too.
FAILURE = re.compile(r"^\[[^\]]+\] %(Fatal|Error): (\S+:\d+): Assertion failed in \S+: (.*)$")
# $fatal calls of the top-level testbench that stop it before any check could fail
NOT_CHECKS = {"no test named ": "unknown test", "build: testbench and design disagree": "build mismatch"}


def judge(test, log, code):
    """Verdict of one run from its exit and log: passed, killed, or why neither."""
    if code == "timeout":
        return "timeout", ""
    if not os.path.isfile(log):
        return "no log", ""
    with open(log, errors="replace") as handle:
        lines = [line.strip() for line in handle if line.strip()]
    if isinstance(code, int) and code < 0:
        return "crash", f"signal {-code}"
    if code == 0 and "TEST PASSED" in lines and not any(line.startswith(("%Error", "%Fatal")) for line in lines):
        return "passed", ""
    if test[0] == "top":
        # The testbench names its test and seed before reset, and stops on an unknown name after it
        header = f"test {test[1]} seed {test[3]} build "
        if not any(line.startswith(header) for line in lines):
            return "not started", lines[-1][:120] if lines else "empty log"
    errors = [line for line in lines if re.match(r"^(\[[^\]]+\] )?%(Error|Fatal)", line)]
    if not errors:
        return "no check failed", f"exit {code}, {lines[-1][:120] if lines else 'empty log'}"
    match = FAILURE.match(errors[0])
    if not match:
        return "no check failed", errors[0][:160]
    for prefix, verdict in NOT_CHECKS.items():
        if match.group(3).startswith(prefix):
            return verdict, match.group(3)[:120]
    if code == 0:
        return "no check failed", f"exit 0 after {errors[0][:120]}"
    return "killed", f"{match.group(2)} {match.group(3)[:120]}"


def build_model(test, root, log_stem, args, slots, rank):
    """Testbench binary of a parsed test on the tree at root, or None and the build log."""
    out = os.path.join(root, "build")
    verilate, top, _ = test_command(test, out)
    log = f"{log_stem}.build.log"
    binary = os.path.join(out, f"V{top}")
    if not verilate_and_compile(verilate, top, root, out, log, slots, args.cache, rank) or \
            not os.path.isfile(binary):
        return None, log
    return binary, log


def run_test(test, binary, root, log, args, slots, rank):
    """Verdict and detail of one run of a built testbench."""
    _, _, plusargs = test_command(test, os.path.join(root, "build"))
    _, code, _ = execute([binary, "+verilator+rand+reset+2"] + plusargs, log, args.timeout, slots, cwd=root,
                         rank=rank)
    return judge(test, log, code)


def baseline(model, tests, args, slots):
    """Each test of one testbench model on the unmutated tree. A kill means something only where it passes."""
    stem = os.path.join(args.out, "baseline", "_".join(model))
    root = stem + ".tree"
    shutil.rmtree(root, ignore_errors=True)
    shutil.copytree(".", root, ignore=shutil.ignore_patterns("build", ".git"))
    binary, log = build_model(tests[0][1], root, stem, args, slots, (False, -1))
    results = {}
    for text, test in tests:
        if binary is None:
            results[text] = ("no build", log)
        else:
            test_log = "{}.{}.test.log".format(stem, re.sub(r"\W+", "_", text))
            results[text] = run_test(test, binary, root, test_log, args, slots, (False, -1))
    shutil.rmtree(root, ignore_errors=True)
    return results


def prove(row, root, slots, rank):
    """Run the row's equivalence proof, the original RTL as gold and the mutated copy as gate."""
    proof = os.path.join(root, "build", "proof")
    shutil.copytree(os.path.join(PROOFS, row["id"]), proof)
    shutil.copytree("rtl", os.path.join(proof, "gold"), ignore=shutil.ignore_patterns("lib", "lint"))
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(proof, "gate"),
                    ignore=shutil.ignore_patterns("lib", "lint"))
    with slots.slot(rank):
        result = subprocess.run(["sby", "-f", "equiv.sby"], cwd=proof, capture_output=True, text=True)
    return result.returncode == 0 and "DONE (PASS" in result.stdout


def run_one(row, test, index, args, slots):
    root = os.path.join(args.out, row["id"])
    shutil.rmtree(root, ignore_errors=True)
    shutil.copytree(".", root, ignore=shutil.ignore_patterns("build", ".git"))
    line = apply(row, root)
    # A mutant's later steps go ahead of the next mutant's first, and unit testbench mutants
    # wait behind the top-level ones, so the unit target has usually filled the compiler cache
    # with the files they leave unchanged by the time they build.
    rank = (row["test"].startswith("unit:"), index)
    detail = ""
    if line is None:
        verdict = "line gone"
    else:
        stem = os.path.join(args.out, row["id"])
        binary, log = build_model(test, root, stem, args, slots, rank)
        if binary is None:
            verdict, detail = "no build", log
        else:
            verdict, detail = run_test(test, binary, root, f"{stem}.test.log", args, slots, rank)
        if verdict == "passed":
            verdict = "survived"
            if os.path.isdir(os.path.join(PROOFS, row["id"])):
                verdict = "proved equivalent" if prove(row, root, slots, rank) else "survived, proof failed"
    shutil.rmtree(root, ignore_errors=True)
    return row, line, verdict, detail


def read_waivers():
    waivers = {}
    with open(WAIVERS) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if len(fields) != 2 or not fields[1].strip():
                sys.exit(f"{WAIVERS}:{number}: need a mutant and a reason")
            waivers[fields[0]] = fields[1]
    if len(waivers) > 2:
        sys.exit(f"{WAIVERS}: at most two mutants may be waived")
    return waivers


def run(args):
    rows = [row for row in read_table(args.table) if (not args.units or row["unit"] in args.units)
            and (not args.ids or row["id"] in args.ids)]
    if args.ids:
        rows.sort(key=lambda row: args.ids.index(row["id"]))
    if not rows:
        sys.exit("no mutant selected")
    seeds = seed_numbers()
    tests = {row["test"]: parse_test(row["test"], seeds) for row in rows}
    waivers = read_waivers()
    os.makedirs(os.path.join(args.out, "baseline"), exist_ok=True)
    slots = JobSlots(args.jobs)

    # Every test of the selection runs once unmutated, ahead of the mutants, and each mutant waits
    # for slots in its own thread, so builds, runs and proofs share one -j.
    models = {}
    for text, test in tests.items():
        models.setdefault(("top", test[4]) if test[0] == "top" else test, []).append((text, test))
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(rows) + len(models)) as pool:
        base_futures = [pool.submit(baseline, model, items, args, slots) for model, items in models.items()]
        row_futures = [pool.submit(run_one, row, tests[row["test"]], index, args, slots)
                       for index, row in enumerate(rows)]
        base = {}
        for future in base_futures:
            for text, (verdict, detail) in future.result().items():
                base[text] = verdict
                print(f"baseline {text:36} {'passed' if verdict == 'passed' else f'FAILED: {verdict} {detail}'}",
                      flush=True)
        verdicts = {"killed": [], "proved equivalent": [], "waived": [], "survived": [], "not judged": []}
        for future in row_futures:
            row, line, verdict, detail = future.result()
            if verdict == "survived" and row["id"] in waivers:
                verdict, detail = "waived", waivers[row["id"]]
            if verdict == "killed" and base[row["test"]] != "passed":
                verdict, detail = "baseline failed", f"{row['test']}: {base[row['test']]}"
            group = verdict if verdict in verdicts else "not judged"
            if verdict == "survived, proof failed":
                group = "survived"
            verdicts[group].append(row["id"] if group != "not judged" else f"{row['id']} ({verdict})")
            print(f"{row['id']} {row['unit']:12} {row['file']}:{line or row['line']:<5} {verdict:18} {detail}",
                  flush=True)
    bad_base = sorted(text for text, verdict in base.items() if verdict != "passed")
    print(f"{len(rows)} mutants, {len(verdicts['killed'])} killed, "
          f"proved equivalent: {' '.join(verdicts['proved equivalent']) or 'none'}, "
          f"waived: {' '.join(verdicts['waived']) or 'none'}, "
          f"survived: {' '.join(verdicts['survived']) or 'none'}, "
          f"not judged: {', '.join(verdicts['not judged']) or 'none'}, "
          f"failing baselines: {', '.join(bad_base) or 'none'}")
    return 1 if verdicts["survived"] or verdicts["not judged"] or bad_base else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_cmd = sub.add_parser("draw")
    draw_cmd.add_argument("--share", nargs="+", required=True, help="unit=count")
    draw_cmd.add_argument("--seed-file", required=True)
    draw_cmd.add_argument("--add", action="store_true")
    draw_cmd.add_argument("--min-per-file", type=int, default=0,
                          help="rows each file of a drawn unit holds at least, counting earlier rows")
    draw_cmd.add_argument("--test", type=lambda text: dict(item.split("=", 1) for item in text.split(",")),
                          default={}, help="unit=test,...")
    run_cmd = sub.add_parser("run")
    run_cmd.add_argument("--table", default=TABLE)
    run_cmd.add_argument("--units", nargs="*")
    run_cmd.add_argument("--ids", nargs="*", help="run only these rows, in this order")
    run_cmd.add_argument("--out", default="build/mutants")
    run_cmd.add_argument("--timeout", type=int, default=600)
    run_cmd.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                         help="slots when no make jobserver is passed down")
    run_cmd.add_argument("--cache", default="build/ccache", help="compiler cache folder")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
