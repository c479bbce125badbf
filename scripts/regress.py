#!/usr/bin/env python3
"""Build the testbench for each build named in a run list and run every line of it."""
import argparse
import concurrent.futures
import contextlib
import heapq
import itertools
import os
import re
import select
import shutil
import subprocess
import sys
import tempfile
import threading
import time

BUILDS = {
    "n4_mps256": (4, 256),
    "n2_mps256": (2, 256),
    "n8_mps256": (8, 256),
    "n4_mps128": (4, 128),
    "n4_mps512": (4, 512),
}

REGRESSION_LIST = "dv/tests/cases/regression.list"

# The model's fast-path C++ is compiled at -O1 instead of Verilator's -Os. It compiles in about
# two thirds of the time and the tests run as fast.
CXX_OPT = "OPT_FAST=-O1"

# The longest runs (6 to 15 s of CPU, where most take one or two) take a free slot first
LONG_TESTS = ("random", "aer_enables", "clock_gate", "credit_rtt", "power_refuse", "pm_link_down")


class JobSlots:
    """Job slots shared with make's jobserver, or with a jobserver of our own when run alone.

    Every verilation, compiler and simulation takes a slot, and the compiler makes started here
    join the same jobserver, so make lint elab test mutants stays within one -j. Waiters are
    served in order of rank.
    """

    def __init__(self, count):
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        self.env = {}
        if match:
            path = match.group(1)
        else:
            path = os.path.join(tempfile.mkdtemp(prefix="tls-jobs."), "fifo")
            os.mkfifo(path)
            self.env["MAKEFLAGS"] = f"-j{count} --jobserver-auth=fifo:{path}"
        self.fd = os.open(path, os.O_RDWR | os.O_NONBLOCK)
        if not match:
            os.write(self.fd, b"+" * (count - 1))
        self.cond = threading.Condition()
        self.waiting = []
        self.tickets = itertools.count()
        self.own_free = True  # the slot make gave this process

    def _take(self, ticket):
        while True:
            with self.cond:
                while self.waiting[0] != ticket:
                    self.cond.wait()
                if self.own_free:
                    self.own_free = False
                    return b""
                try:
                    token = os.read(self.fd, 1)
                except BlockingIOError:
                    token = b""
                if token:
                    return token
            select.select([self.fd], [], [], 0.05)

    @contextlib.contextmanager
    def slot(self, rank=0):
        ticket = (rank, next(self.tickets))
        with self.cond:
            heapq.heappush(self.waiting, ticket)
        try:
            token = self._take(ticket)
        finally:
            with self.cond:
                self.waiting.remove(ticket)
                heapq.heapify(self.waiting)
                self.cond.notify_all()
        try:
            yield
        finally:
            if token:
                os.write(self.fd, token)
            else:
                with self.cond:
                    self.own_free = True
                    self.cond.notify_all()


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
    if not runs:
        sys.exit(f"{path}: no runs")
    keys = [(test, seed_name, build_name) for test, seed_name, _seed, build_name in runs]
    twice = sorted({" ".join(key) for key in keys if keys.count(key) > 1})
    if twice:
        sys.exit(f"{path}: listed twice: {', '.join(twice)}")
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


# Line and branch coverage of the RTL and the testbench's covergroups, with the testbench's own
# lines left out
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", "+define+TB_COVER", "dv/tb/tb_tls_cover.vlt"]


def verilator_command(name, mdir, coverage=False):
    dsp, mps = BUILDS[name]
    return ["verilator"] + (COVERAGE_ARGS if coverage else []) + [
        "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
        "-Wno-style", "--x-assign", "unique", "--x-initial", "unique", "-Irtl", "-Irtl/lib",
        f"+define+TLS_NUM_DSP={dsp}", f"+define+TLS_MPS={mps}",
        "-f", "rtl/tls.f", "-f", "dv/tb/tb.f", "--top-module", "tb_tls_switch",
        "-Mdir", mdir, "-O2", "--output-groups", "12",
    ]


def unit_command(name, mdir):
    return [
        "verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
        "-Wno-style", "-Irtl", "-Irtl/lib", "-f", "rtl/tls.f", f"dv/unit/{name}/tb_{name}.sv",
        "--top-module", f"tb_{name}", "-Mdir", mdir, "-O2",
    ]


def compile_env(cache_dir, slots):
    """Compiler cache for the generated C++, and the jobserver for the compiler make."""
    env = dict(os.environ)
    env.update(slots.env)
    if shutil.which("ccache"):
        env.setdefault("CCACHE_DIR", os.path.abspath(cache_dir))
        env.setdefault("CCACHE_NOHASHDIR", "true")
        env.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,include_file_ctime")
        env["OBJCACHE"] = "ccache"
    return env


def verilate_and_compile(verilate, top, root, mdir, log, slots, cache_dir, rank=0):
    """Verilate in one slot, then compile with a make that takes further slots. False on failure."""
    with open(log, "w") as handle:
        with slots.slot(rank):
            result = subprocess.run(verilate, cwd=root, stdout=handle, stderr=subprocess.STDOUT)
        if result.returncode != 0:
            return False
        with slots.slot(rank):
            result = subprocess.run(["make", "-C", mdir, "-f", f"V{top}.mk", CXX_OPT], cwd=root, stdout=handle,
                                    stderr=subprocess.STDOUT, env=compile_env(cache_dir, slots))
    return result.returncode == 0


def build(name, out_dir, slots, cache_dir, coverage=False):
    mdir = os.path.join(out_dir, name)
    log = os.path.join(out_dir, f"{name}.build.log")
    start = time.time()
    if not verilate_and_compile(verilator_command(name, mdir, coverage), "tb_tls_switch", ".", mdir, log, slots,
                                cache_dir):
        sys.exit(f"build {name} failed, see {log}")
    print(f"{name:10} build {time.time() - start:6.1f}s", flush=True)
    return os.path.join(mdir, "Vtb_tls_switch")


def execute(cmd, log, timeout, slots, cwd=None, rank=1):
    """Run one simulation into its log. It passes on exit 0 with TEST PASSED and no %Error or %Fatal line."""
    with slots.slot(rank):
        start = time.time()
        try:
            with open(log, "w") as handle:
                result = subprocess.run(cmd, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
        seconds = time.time() - start
    with open(log, errors="replace") as handle:
        lines = [line.strip() for line in handle if line.strip()]
    passed = code == 0 and "TEST PASSED" in lines and not any(
        line.startswith(("%Error", "%Fatal")) for line in lines)
    return passed, code, seconds


def run(binary, test, seed_name, seed, build_name, out_dir, timeout, slots, coverage=False):
    log = os.path.join(out_dir, f"{build_name}.{test}.{seed_name}.log")
    cmd = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+test={test}", f"+seed={seed}"]
    if coverage:
        cmd.append(f"+verilator+coverage+file+{os.path.join(out_dir, f'{build_name}.{test}.{seed_name}.dat')}")
    passed, code, seconds = execute(cmd, log, timeout, slots, rank=1 if test in LONG_TESTS else 2)
    return passed, code, seconds, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=REGRESSION_LIST)
    parser.add_argument("--known", default="dv/tests/cases/known_failures.list")
    parser.add_argument("--out", default="build/regress")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                        help="slots when no make jobserver is passed down")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--cache", default="build/ccache", help="compiler cache folder")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and covergroup coverage and keep a data file per run")
    args = parser.parse_args()

    runs = read_list(args.list)
    known = read_known(args.known)

    # Every known failure names a run of this list or of the regression list, so the list stays exact
    everything = runs if os.path.samefile(args.list, REGRESSION_LIST) else runs + read_list(REGRESSION_LIST)
    listed = {(test, seed_name, build_name) for test, seed_name, _seed, build_name in everything}
    stale = sorted(" ".join(key) for key in known if key not in listed)
    if stale:
        sys.exit(f"{args.known}: known failures that name no run of {args.list} or {REGRESSION_LIST}: "
                 f"{', '.join(stale)}")
    os.makedirs(args.out, exist_ok=True)
    names = sorted({entry[3] for entry in runs}, key=lambda name: -sum(entry[3] == name for entry in runs))
    slots = JobSlots(args.jobs)

    # Every build and run waits for a slot in its own thread, and a build's runs are queued as
    # soon as it is done.
    failed = []
    passing_known = []
    workers = len(names) + len(runs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        builds = {pool.submit(build, name, args.out, slots, args.cache, args.coverage): name for name in names}
        futures = {}
        for done in concurrent.futures.as_completed(builds):
            binary = done.result()
            for (test, seed_name, seed, build_name) in [entry for entry in runs if entry[3] == builds[done]]:
                future = pool.submit(run, binary, test, seed_name, seed, build_name, args.out, args.timeout, slots,
                                     args.coverage)
                futures[future] = (test, seed_name, build_name)
        for future in concurrent.futures.as_completed(futures):
            key = futures[future]
            passed, code, seconds, log = future.result()
            if passed and key in known:
                verdict = "PASS, but listed as a known failure"
                passing_known.append(" ".join(key))
            elif passed:
                verdict = "PASS"
            elif key in known:
                verdict = f"KNOWN FAILURE ({known[key]})"
            else:
                verdict = f"FAIL (exit {code}, {log})"
                failed.append(key)
            print(f"{key[2]:10} {key[0]:28} {key[1]:16} {seconds:6.1f}s {verdict}", flush=True)

    print(f"{len(runs)} runs, {len(failed)} unexpected failures")
    if passing_known:
        print(f"known failures that passed, to be taken off {args.known}: {', '.join(passing_known)}")
    return 1 if failed or passing_known else 0


if __name__ == "__main__":
    sys.exit(main())
