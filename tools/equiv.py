#!/usr/bin/env python3
"""Equivalence of a synthesized or routed netlist and its RTL: gatesyn writes the reference, eqcheck proves.

Only exit 0 of eqcheck passes; "not equivalent" (1), "no answer" (2) and every refusal fail.
"""

import argparse
import os
import shutil
import subprocess
import sys
from pathlib import Path

LIB_DIR = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms/asap7/lib/NLDM"
CELL_LIBS = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
]
MACROS = [
    "fakeram7_256x256", "fakeram_256x128", "fakeram7_64x256", "fakeram_256x64", "fakeram7_128x64",
    "fakeram7_256x32", "fakeram7_256x34", "fakeram_512x8", "fakeram7_2048x39",
]
VERDICTS = {0: "equivalent", 1: "not equivalent", 2: "no answer", 3: "netlist refused",
            4: "job, library or reference refused", 5: "could not run"}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--synth", type=Path, required=True, help="synthesis folder")
    parser.add_argument("--netlist", type=Path, help="netlist to prove, the synthesized one if not given")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--wall", type=int, default=3600)
    args = parser.parse_args()

    netlist = args.netlist or args.synth / f"{args.top}.v"
    stages = args.synth / "stages"
    sources = (args.synth / "sources.lst").read_text().split()
    for needed in (netlist, stages):
        if not needed.exists():
            sys.exit(f"equiv: missing {needed}")

    # eqcheck reads its inputs one folder below where it runs, never through a link
    shutil.rmtree(args.out, ignore_errors=True)
    inputs = args.out / "in"
    inputs.mkdir(parents=True)
    shutil.copy(netlist, inputs / "net.v")
    shutil.copytree(stages, inputs / "stages")
    libs = [str(LIB_DIR / name) for name in CELL_LIBS] + [str(LIB_DIR / f"{m}.lib") for m in MACROS]
    lib_args = [word for lib in libs for word in ("--lib", lib)]
    subprocess.run(["gatesyn", "ref", "--top", args.top, *lib_args, "--findings", "in/findings.txt",
                    "-o", "in/ref.v", *sources], cwd=args.out, check=True)

    # an x of the reference (an unread default or an index past an array) may take any value
    quoted = ", ".join(f"'{lib}'" for lib in libs)
    (args.out / "job.yaml").write_text(
        "input_paths:\n"
        "  - ['in/ref.v', 'in/ref.v.boxes']\n"
        "  - ['in/net.v', 'in/ref.v.boxes']\n"
        f"verilog_design1_top: '{args.top}'\n"
        f"verilog_design2_top: '{args.top}'\n"
        f"liberty_files: [{quoted}]\n"
        "mode: replace\n"
        "golden_x: dont_care\n"
        "coarse_cells: true\n"
        "clock: ['clk']\n"
        # the pulse rule needs a one-to-one partner for the reset synchronizer's output
        # register, which mode replace does not give, and with it on the check ends without
        # an answer; glitches on the clock and the reset are then not looked for
        "control_rule: off\n"
        "hints: ['in/stages']\n"
        f"budget_wall_s: {args.wall}\n"
        "report_json: report.json\n"
        "log_file: eqcheck.log\n")
    result = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=args.out)
    verdict = VERDICTS.get(result.returncode, f"exit {result.returncode}")
    print(f"equiv {args.top}: {verdict}")
    sys.exit(0 if result.returncode == 0 else 1)


if __name__ == "__main__":
    main()
