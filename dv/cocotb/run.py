#!/usr/bin/env python3
import argparse
import os
import sys
from pathlib import Path

from cocotb_tools.runner import Verilator, get_results

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TOPLEVEL = "tls_cocotb_top"


def rtl_sources():
    sources = []
    for line in (ROOT / "rtl" / "tls.f").read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("//", "#")):
            sources.append(ROOT / line)
    return sources


class SharedJobsVerilator(Verilator):
    """Verilator runner whose compiler make joins the jobserver of the make that started it.

    The model is compiled at -O1 like the testbenches, which builds faster than -Os and runs
    as fast.
    """

    def _build_command(self):
        commands = super()._build_command()
        compile_command = commands[-1]
        compile_command.append("OPT_FAST=-O1")
        # A -j of its own would start a second jobserver beside the one in MAKEFLAGS
        if "--jobserver-auth=" in os.environ.get("MAKEFLAGS", "") and "-j" in compile_command:
            index = compile_command.index("-j")
            del compile_command[index : index + 2]
        return commands


def main():
    parser = argparse.ArgumentParser(
        description="Build the switch with Verilator and run the cocotb test."
    )
    parser.add_argument(
        "--build-dir",
        default=os.environ.get("TLS_COCOTB_BUILD", "/tmp/build_cocotb"),
        help="build folder, outside the repository (TLS_COCOTB_BUILD)",
    )
    parser.add_argument("--num-dsp", type=int, choices=(2, 4, 8), default=4)
    parser.add_argument("--mps", type=int, choices=(128, 256, 512), default=256)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--testcase", help="run only this test")
    parser.add_argument("--waves", action="store_true")
    args = parser.parse_args()

    build_root = Path(args.build_dir).resolve()
    build_dir = build_root / f"dsp{args.num_dsp}_mps{args.mps}"

    # The control file goes first because the runner takes the top's language from the last source
    runner = SharedJobsVerilator()
    runner.build(
        sources=[HERE / f"{TOPLEVEL}.vlt"] + rtl_sources() + [HERE / f"{TOPLEVEL}.sv"],
        hdl_toplevel=TOPLEVEL,
        defines={"TLS_NUM_DSP": args.num_dsp, "TLS_MPS": args.mps},
        build_args=[
            # Module search covers units whose new files the list does not name yet
            "-y",
            str(ROOT / "rtl"),
            "-y",
            str(ROOT / "rtl" / "lib"),
            "--assert",
            "--no-public-flat-rw",
            "-Wno-fatal",
            "-Wno-lint",
            "-Wno-style",
        ],
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        waves=args.waves,
    )

    results = runner.test(
        test_module="test_switch",
        hdl_toplevel=TOPLEVEL,
        testcase=args.testcase,
        seed=args.seed,
        build_dir=build_dir,
        test_dir=build_dir,
        waves=args.waves,
        extra_env={
            "TLS_NUM_DSP": str(args.num_dsp),
            "TLS_MPS": str(args.mps),
            "TLS_SEED": str(args.seed),
            "PYTHONPYCACHEPREFIX": str(build_dir / "pycache"),
        },
    )
    total, failed = get_results(results)
    if total == 0 or failed:
        sys.exit(f"{failed} of {total} cocotb tests failed")


if __name__ == "__main__":
    main()
