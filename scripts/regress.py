#!/usr/bin/env python3
"""Build the testbench for each build named in a run list and run every line of it."""
import argparse
import concurrent.futures
import os
import subprocess
import sys
import time

BUILDS = {
    "n4_mps256": (4, 256),
    "n2_mps256": (2, 256),
    "n8_mps256": (8, 256),
    "n4_mps128": (4, 128),
    "n4_mps512": (4, 512),
}


def read_list(path):
    runs = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            fields = text.split()
            if len(fields) != 4 or fields[3] not in BUILDS:
                sys.exit(f"{path}:{number}: cannot parse '{line.rstrip()}'")
            runs.append((fields[0], fields[1], int(fields[2], 0), fields[3]))
    return runs


def read_known(path):
    known = {}
    if not os.path.exists(path):
        sys.exit(f"missing known-failure list {path}")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 3)
            if len(fields) < 4:
                sys.exit(f"{path}:{number}: need test, seed name, build and reason")
            known[(fields[0], fields[1], fields[2])] = fields[3]
    return known


def build(name, out_dir, jobs):
    dsp, mps = BUILDS[name]
    mdir = os.path.join(out_dir, name)
    cmd = [
        "verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--x-assign", "unique", "--x-initial", "unique", "-Irtl", "-Irtl/lib",
        f"+define+TLS_NUM_DSP={dsp}", f"+define+TLS_MPS={mps}",
        "-f", "rtl/tls.f", "-f", "dv/tb/tb.f", "--top-module", "tb_tls_switch",
        "-Mdir", mdir, "-j", str(jobs), "-O2",
    ]
    log = os.path.join(out_dir, f"{name}.build.log")
    with open(log, "w") as handle:
        result = subprocess.run(cmd, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        sys.exit(f"build {name} failed, see {log}")
    return os.path.join(mdir, "Vtb_tls_switch")


def run(binary, test, seed_name, seed, build_name, out_dir, timeout):
    log = os.path.join(out_dir, f"{build_name}.{test}.{seed_name}.log")
    cmd = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+test={test}", f"+seed={seed}"]
    start = time.time()
    try:
        with open(log, "w") as handle:
            result = subprocess.run(cmd, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    with open(log) as handle:
        lines = [line.strip() for line in handle if line.strip()]
    passed = code == 0 and "TEST PASSED" in lines and not any(
        line.startswith(("%Error", "%Fatal")) for line in lines)
    return passed, code, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests/cases/regression.list")
    parser.add_argument("--known", default="dv/tests/cases/known_failures.list")
    parser.add_argument("--out", default="build/regress")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    runs = read_list(args.list)
    known = read_known(args.known)
    os.makedirs(args.out, exist_ok=True)
    names = sorted({entry[3] for entry in runs})
    per_build = max(1, args.jobs // len(names))
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(names)) as pool:
        binaries = dict(zip(names, pool.map(lambda name: build(name, args.out, per_build), names)))

    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {
            pool.submit(run, binaries[b], t, sn, s, b, args.out, args.timeout): (t, sn, b)
            for (t, sn, s, b) in runs
        }
        for future in concurrent.futures.as_completed(futures):
            key = futures[future]
            passed, code, seconds, log = future.result()
            if passed and key in known:
                verdict = "PASS (listed as a known failure)"
            elif passed:
                verdict = "PASS"
            elif key in known:
                verdict = f"KNOWN FAILURE ({known[key]})"
            else:
                verdict = f"FAIL (exit {code}, {log})"
                failed.append(key)
            print(f"{key[2]:10} {key[0]:28} {key[1]:16} {seconds:6.1f}s {verdict}", flush=True)

    print(f"{len(runs)} runs, {len(failed)} unexpected failures")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
