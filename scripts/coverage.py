#!/usr/bin/env python3
"""Merge the coverage data of a regression run and print RTL line, branch, functional and cover window figures."""
import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from regress import read_known, read_list  # noqa: E402

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
BIN_TARGET = 90.0

# Functional area of each covergroup, as the verification document names them
AREAS = {
    "cg_tlp": "TLP kinds",
    "cg_order": "ordering",
    "cg_credit": "credits",
    "cg_owed": "credits",
    "cg_power_state": "power",
    "cg_power_step": "power",
    "cg_retry": "power",
    "cg_pme_mix": "power",
    "cg_d3hot": "power",
    "cg_aer": "errors",
    "cg_err_msg": "errors",
    "cg_poison": "errors",
    "cg_failed": "errors",
    "cg_reset": "resets",
    "cg_reset_access": "resets",
}

POINT = re.compile(r"^C '(.*)' (\d+)$")
USER_PAGE = "v_user/"


def fail(message):
    sys.exit(f"coverage: {message}")


def parse_point(text, where):
    fields = {}
    for item in text.split("\x01"):
        if not item:
            continue
        if "\x02" not in item:
            fail(f"{where}: cannot parse field '{item}'")
        key, value = item.split("\x02", 1)
        fields[key] = value
    return fields


def read_points(path):
    points = []
    with open(path, errors="strict") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if number == 1:
                if not line.startswith("# SystemC::Coverage"):
                    fail(f"{path}: not a coverage data file")
                continue
            match = POINT.match(line)
            if not match:
                fail(f"{path}:{number}: cannot parse '{line[:80]}'")
            fields = parse_point(match.group(1), f"{path}:{number}")
            for key in ("page", "f"):
                if key not in fields:
                    fail(f"{path}:{number}: no '{key}' field")
            points.append((fields, int(match.group(2))))
    if not points:
        fail(f"{path}: no coverage points")
    return points


def read_exclusions(path):
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            if len(fields) < 3 or fields[0] not in ("line", "bin") + tuple(BLOCK_RULES):
                fail(f"{path}:{number}: need 'line FILE:FIRST[-LAST] reason', 'simulation GLOB reason', "
                     "'function GLOB reason' or 'bin PATTERN reason'")
            if fields[0] in BLOCK_RULES:
                matched = sorted(glob.glob(fields[1], recursive=True))
                if not matched:
                    fail(f"{path}:{number}: no file matches '{fields[1]}'")
                for filename in matched:
                    for first, last in BLOCK_RULES[fields[0]](filename):
                        entries.append({"kind": "line", "file": filename, "first": first, "last": last,
                                        "reason": fields[2], "where": f"{path}:{number}", "used": 0})
            elif fields[0] == "line":
                match = re.fullmatch(r"(rtl/\S+):(\d+)(?:-(\d+))?", fields[1])
                if not match:
                    fail(f"{path}:{number}: cannot parse line range '{fields[1]}'")
                first = int(match.group(2))
                last = int(match.group(3) or first)
                entries.append({"kind": "line", "file": match.group(1), "first": first, "last": last,
                                "reason": fields[2], "where": f"{path}:{number}", "used": 0})
            else:
                entries.append({"kind": "bin", "pattern": fields[1], "reason": fields[2],
                                "where": f"{path}:{number}", "used": 0})
    return entries


def read_windows(path):
    """Cover properties of the window list, as (label, module, test), in file order."""
    windows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split()
            if len(fields) != 3 or not fields[0].startswith("c_"):
                fail(f"{path}:{number}: need 'LABEL MODULE TEST' with a label starting c_")
            windows.append(tuple(fields))
    if not windows:
        fail(f"{path}: no windows")
    if len({(label, module) for label, module, _test in windows}) != len(windows):
        fail(f"{path}: a window is listed twice")
    return windows


def cover_key(fields, where):
    """(label, module) of a cover property point. Verilator adds parameter suffixes to the module."""
    label = fields.get("o")
    module = fields["page"][len(USER_PAGE):].split("__")[0]
    if not label or not module:
        fail(f"{where}: cover property point without a label or module")
    return label, module


def run_window_hits(path, listed):
    """Counts of the listed cover properties in one run's data file, read without a full parse."""
    hits = defaultdict(int)
    with open(path, errors="strict") as handle:
        for line in handle:
            if "\x02" + USER_PAGE not in line:
                continue
            match = POINT.match(line.rstrip("\n"))
            if not match:
                fail(f"{path}: cannot parse '{line[:80]}'")
            key = cover_key(parse_point(match.group(1), path), path)
            if key in listed:
                hits[key] += int(match.group(2))
    return hits


def window_report(windows, covers, run_files):
    """Print a line per window and return the problems: missing, never hit, or not listed."""
    listed = {(label, module) for label, module, _test in windows}
    per_run = {}
    for name, path in run_files:
        for key, count in run_window_hits(path, listed).items():
            if count:
                per_run.setdefault(key, []).append(f"{name} {count}")
    problems = []
    print("coverage: cover windows (label, module, test written for it, count, runs that hit it)")
    for label, module, test in windows:
        key = (label, module)
        if key not in covers:
            print(f"coverage:   {label:32} {module:16} {test:16} missing from the data")
            problems.append(f"{label} missing")
            continue
        count = covers[key]
        runs = ", ".join(per_run.get(key, [])) or "none"
        print(f"coverage:   {label:32} {module:16} {test:16} {count:6d}  {runs}")
        if count == 0:
            problems.append(f"{label} never hit")
    for label, module in sorted(set(covers) - listed):
        print(f"coverage:   {label:32} {module:16} not in the window list")
        problems.append(f"{label} not listed")
    if problems:
        print(f"coverage: windows failing: {', '.join(problems)}")
    return problems


def simulation_blocks(path):
    """Line ranges of the `ifndef SYNTHESIS blocks of a file, their directives included."""
    blocks = []
    depth = 0
    start = 0
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if text.startswith(("`ifdef", "`ifndef")):
                if depth == 0 and text.split()[:2] == ["`ifndef", "SYNTHESIS"]:
                    start = number
                    depth = 1
                elif depth:
                    depth += 1
            elif text.startswith("`endif") and depth:
                depth -= 1
                if depth == 0:
                    blocks.append((start, number))
    if depth:
        fail(f"{path}: `ifndef SYNTHESIS without its `endif")
    return blocks


def function_blocks(path):
    """Line ranges of the functions of a file, from function to endfunction."""
    blocks = []
    start = 0
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if re.match(r"\s*function\b", line):
                if start:
                    fail(f"{path}:{number}: function inside a function")
                start = number
            elif re.match(r"\s*endfunction\b", line):
                if not start:
                    fail(f"{path}:{number}: endfunction without its function")
                blocks.append((start, number))
                start = 0
    if start:
        fail(f"{path}: function without its endfunction")
    return blocks


BLOCK_RULES = {"simulation": simulation_blocks, "function": function_blocks}


def line_excluded(exclusions, filename, line):
    for entry in exclusions:
        if entry["kind"] == "line" and entry["file"] == filename and entry["first"] <= line <= entry["last"]:
            entry["used"] += 1
            return entry
    return None


def bin_excluded(exclusions, name):
    for entry in exclusions:
        if entry["kind"] == "bin" and fnmatch.fnmatchcase(name, entry["pattern"]):
            entry["used"] += 1
            return entry
    return None


def source_lines(fields):
    """Lines of a statement block: its S field (ranges and single lines), else its line."""
    spans = fields.get("S")
    if not spans:
        return [int(fields["l"])]
    lines = []
    for part in spans.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.extend(range(int(first), int(last) + 1))
        else:
            lines.append(int(part))
    return lines


def rtl_file(path, root):
    rel = os.path.relpath(os.path.abspath(os.path.join(root, path)), root)
    return rel if rel.startswith("rtl/") else None


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", default="build/coverage/regress", help="folder of the per-run data files")
    parser.add_argument("--list", default="dv/tests/cases/regression.list")
    parser.add_argument("--known", default="dv/tests/cases/known_failures.list")
    parser.add_argument("--exclusions", default="dv/tests/cases/coverage_exclusions.list")
    parser.add_argument("--windows", default="dv/tests/cases/cover_windows.list",
                        help="cover properties that must be hit")
    parser.add_argument("--out", default="build/coverage", help="folder of the merged data and the hole report")
    args = parser.parse_args()
    root = os.getcwd()

    # Every run of the list must have left its data file. A failing run writes none, so a known
    # failure is merged without and still fails the target.
    runs = read_list(args.list)
    known = read_known(args.known)
    windows = read_windows(args.windows)
    files = []
    run_files = []
    unmeasured = []
    for test, seed_name, _seed, build_name in runs:
        path = os.path.join(args.data, f"{build_name}.{test}.{seed_name}.dat")
        if os.path.isfile(path):
            files.append(path)
            run_files.append((f"{build_name} {test} {seed_name}", path))
        elif (test, seed_name, build_name) in known:
            unmeasured.append(f"{build_name} {test} {seed_name}")
        else:
            fail(f"no coverage data from {build_name} {test} {seed_name}: {path}")
    if not files:
        fail(f"no coverage data in {args.data}")

    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + files, capture_output=True, text=True)
    if result.returncode != 0 or not os.path.isfile(merged):
        fail(f"verilator_coverage --write failed: {result.stderr.strip()[-400:]}")
    points = read_points(merged)
    exclusions = read_exclusions(args.exclusions)

    # RTL lines and branches, summed over instances and builds
    line_count = defaultdict(int)
    branch_count = defaultdict(int)
    other_pages = set()
    bins = {}
    covers = defaultdict(int)
    for fields, count in points:
        page = fields["page"]
        if page.startswith(USER_PAGE):
            covers[cover_key(fields, merged)] += count
        elif page.startswith(("v_line/", "v_branch/")):
            filename = rtl_file(fields["f"], root)
            if filename is None:
                continue
            if page.startswith("v_line/"):
                for line in source_lines(fields):
                    line_count[(filename, line)] += count
            else:
                key = (filename, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
                branch_count[key] += count
        elif page.startswith("v_covergroup/"):
            if fields.get("bin_type") in ("ignore", "illegal", "default"):
                continue
            name = fields.get("h", "")
            match = re.fullmatch(r"(?:\S*?)(cg_\w+)\.(\w+)\.(\S+)", name)
            if not match:
                fail(f"cannot place covergroup bin '{name}'")
            group = match.group(1)
            if group not in AREAS:
                fail(f"covergroup {group} of bin '{name}' has no functional area")
            key = f"{group}.{match.group(2)}.{match.group(3)}"
            bins[key] = bins.get(key, 0) + count
        else:
            other_pages.add(page.split("/")[0])
    if other_pages:
        fail(f"coverage points of unexpected kinds: {', '.join(sorted(other_pages))}")
    if not line_count or not bins:
        fail("no RTL line or no covergroup bin in the merged data")
    absent = sorted(set(AREAS) - {name.split(".")[0] for name in bins})
    if absent:
        fail(f"covergroups missing from the merged data: {', '.join(absent)}")
    print(f"coverage: {len(files)} runs merged into {merged}")
    window_problems = window_report(windows, covers, run_files)

    report = []
    lines_total = lines_hit = 0
    missed_lines = defaultdict(list)
    excluded_lines = []
    for (filename, line), count in sorted(line_count.items()):
        entry = line_excluded(exclusions, filename, line)
        if entry:
            excluded_lines.append((filename, line, count, entry["reason"]))
            continue
        lines_total += 1
        if count:
            lines_hit += 1
        else:
            missed_lines[filename].append(line)
    branches_total = branches_hit = 0
    missed_branches = defaultdict(list)
    for (filename, line, _column, kind), count in sorted(branch_count.items()):
        if line_excluded(exclusions, filename, line):
            continue
        branches_total += 1
        if count:
            branches_hit += 1
        else:
            missed_branches[filename].append(f"{line}{kind[:1]}")

    area_total = defaultdict(int)
    area_hit = defaultdict(int)
    missed_bins = []
    excluded_bins = []
    for name, count in sorted(bins.items()):
        entry = bin_excluded(exclusions, name)
        if entry:
            excluded_bins.append((name, count, entry["reason"]))
            continue
        area = AREAS[name.split(".")[0]]
        area_total[area] += 1
        if count:
            area_hit[area] += 1
        else:
            missed_bins.append(name)
    # a simulation rule is stale only when none of its blocks holds a coverage point
    used = defaultdict(int)
    for entry in exclusions:
        used[entry["where"]] += entry["used"]
    stale = sorted(where for where, count in used.items() if count == 0)
    if stale:
        fail(f"exclusions that match nothing: {', '.join(stale)}")

    bins_total = sum(area_total.values())
    bins_hit = sum(area_hit.values())
    line_pct = percent(lines_hit, lines_total)
    branch_pct = percent(branches_hit, branches_total)
    bin_pct = percent(bins_hit, bins_total)

    report.append("RTL lines not hit:")
    for filename, lines in sorted(missed_lines.items()):
        report.append(f"  {filename}: {' '.join(map(str, lines))}")
    report.append("RTL branches not taken (line, i for if, e for else, c for case):")
    for filename, lines in sorted(missed_branches.items()):
        report.append(f"  {filename}: {' '.join(lines)}")
    report.append("Functional bins not hit:")
    report.extend(f"  {name}" for name in missed_bins)
    report.append("Excluded lines (hit count, reason):")
    report.extend(f"  {f}:{line} {count} {reason}" for f, line, count, reason in excluded_lines)
    report.append("Excluded bins (hit count, reason):")
    report.extend(f"  {name} {count} {reason}" for name, count, reason in excluded_bins)
    report_path = os.path.join(args.out, "holes.txt")
    with open(report_path, "w") as handle:
        handle.write("\n".join(report) + "\n")

    print(f"coverage: RTL lines     {lines_hit:6d} of {lines_total:6d} hit  {line_pct:5.1f}%  "
          f"(target {LINE_TARGET:.0f}%, {len(excluded_lines)} excluded)")
    print(f"coverage: RTL branches  {branches_hit:6d} of {branches_total:6d} hit  {branch_pct:5.1f}%  "
          f"(target {BRANCH_TARGET:.0f}%)")
    print(f"coverage: functional bins {bins_hit:4d} of {bins_total:6d} hit  {bin_pct:5.1f}%  "
          f"(target {BIN_TARGET:.0f}%, {len(excluded_bins)} excluded)")
    for area in sorted(area_total):
        print(f"coverage:   {area:10} {area_hit[area]:5d} of {area_total[area]:5d}  "
              f"{percent(area_hit[area], area_total[area]):5.1f}%")
    print(f"coverage: holes and exclusions in {report_path}")
    missed = [name for name, value, target in (("lines", line_pct, LINE_TARGET),
                                              ("branches", branch_pct, BRANCH_TARGET),
                                              ("functional bins", bin_pct, BIN_TARGET)) if value < target]
    if unmeasured:
        print(f"coverage: no data from {len(unmeasured)} known failures: {', '.join(unmeasured)}")
    if missed:
        print(f"coverage: below target: {', '.join(missed)}")
    if window_problems:
        print(f"coverage: {len(window_problems)} cover windows failing (listed above)")
    return 1 if missed or unmeasured or window_problems else 0


if __name__ == "__main__":
    sys.exit(main())
