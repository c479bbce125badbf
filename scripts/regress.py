#!/usr/bin/env python3
"""Build the testbench for each build named in a run list and run every line of it."""
import argparse
import concurrent.futures
import os
import shutil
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


def verilator_command(name, mdir, jobs):
    dsp, mps = BUILDS[name]
    return [
        "verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--x-assign", "unique", "--x-initial", "unique", "-Irtl", "-Irtl/lib",
        f"+define+TLS_NUM_DSP={dsp}", f"+define+TLS_MPS={mps}",
        "-f", "rtl/tls.f", "-f", "dv/tb/tb.f", "--top-module", "tb_tls_switch",
        "-Mdir", mdir, "-j", str(jobs), "-O2", "--output-groups", "12",
    ]


def compile_env(cache_dir):
    """Compiler cache for the generated C++, so builds that differ in one module recompile little."""
    env = dict(os.environ)
    if shutil.which("ccache"):
        env.setdefault("CCACHE_DIR", os.path.abspath(cache_dir))
        env.setdefault("CCACHE_NOHASHDIR", "true")
        env.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,include_file_ctime")
        env["OBJCACHE"] = "ccache"
    return env


def build(name, out_dir, jobs, cache_dir):
    mdir = os.path.join(out_dir, name)
    cmd = verilator_command(name, mdir, jobs)
    log = os.path.join(out_dir, f"{name}.build.log")
    with open(log, "w") as handle:
        result = subprocess.run(cmd, stdout=handle, stderr=subprocess.STDOUT, env=compile_env(cache_dir))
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
    parser.add_argument("--cache", default="build/ccache", help="compiler cache folder")
    args = parser.parse_args()

    runs = read_list(args.list)
    known = read_known(args.known)
    os.makedirs(args.out, exist_ok=True)
    names = sorted({entry[3] for entry in runs}, key=lambda name: -BUILDS[name][0])

    # Two builds at a time, each with half of the jobs, and a build's runs start as soon as it is
    # done. One job would make Verilator put the whole model in one C++ file, which takes several
    # minutes in one compiler process.
    per_build = max(2, args.jobs // 2)
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as builders, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as runners:
        builds = {builders.submit(build, name, args.out, per_build, args.cache): name for name in names}
        futures = {}
        for done in concurrent.futures.as_completed(builds):
            binary = done.result()
            for (t, sn, s, b) in runs:
                if b == builds[done]:
                    futures[runners.submit(run, binary, t, sn, s, b, args.out, args.timeout)] = (t, sn, b)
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
