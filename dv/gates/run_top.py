"""Run one top-level cocotb case on the reduced build's netlist, or with --rtl on its RTL."""

import argparse
import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parent
TESTS = DV / "tests"

# cocotb hands this process's sys.path to the simulator
for path in (DV / "model", DV, TESTS):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

# a netlist has no line coverage to collect
os.environ["CRS_COVERAGE"] = "0"

import cocotb_tools.runner  # noqa: E402
from common import runner  # noqa: E402

# The C++ of a netlist bench is compiled two files at a time, because
# verilation alone already holds about 13 GB.
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2


REDUCED = runner.REDUCED
ENV = {"CRS_BUILD": "reduced", "COCOTB_REWRITE_ASSERTION_FILES": "top_*.py"}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", type=Path, nargs="?")
    parser.add_argument("cells", type=Path, nargs="*")
    parser.add_argument("--rtl", action="store_true", help="run the case on the RTL instead")
    parser.add_argument("--macros", action="store_true",
                        help="with --rtl, map the RAMs to the macro models as synthesis does")
    parser.add_argument("--module", default="top_gates")
    parser.add_argument("--testcase", default="reduced_run")
    args = parser.parse_args()

    if args.rtl:
        sources = (runner.filelist("rtl/crs_rsfec.f") + runner.filelist("rtl/crs_rsfec_chk.f")
                   + sorted((DV / "models").glob("*.sv")))
        runner.run("crs_rsfec_top", args.module, TESTS, sources,
                   "top_reduced_macros" if args.macros else "top_reduced", parameters=REDUCED,
                   testcase=args.testcase, extra_env=ENV,
                   build_args=["+define+CRS_ASAP7_MACROS"] if args.macros else None,
                   **runner.TOP_OPTIONS)
        return

    if args.netlist is None or not args.cells:
        sys.exit("a netlist and its cell models are needed without --rtl")
    sources = [args.netlist, *args.cells, DV / "models" / "fakeram7_256x256.sv"]
    missing = [str(path) for path in sources if not path.is_file()]
    if missing:
        sys.exit(f"missing {', '.join(missing)}")

    # Only the ports are made public, because the netlist with every signal public did not finish
    # verilating in 7 GB. The netlist's port list is not in ANSI form, so the ports are listed here
    # in a control file that the runner takes as the top's source.
    header = args.netlist.read_text().split("module crs_rsfec_top(", 1)[1].split(");", 1)[0]
    control = args.netlist.with_name("crs_rsfec_top.vlt")
    control.write_text("`verilator_config\n" + "".join(
        f'public_flat_rw -module "crs_rsfec_top" -var "{name.strip()}"\n' for name in header.split(",")))

    # the cell models' specify blocks carry no function, so their warnings are dropped
    runner.run("crs_rsfec_top", args.module, TESTS, [control.resolve(), *[path.resolve() for path in sources]],
               "gates_reduced", testcase=args.testcase, extra_env=ENV,
               build_args=["-Wno-SPECIFYIGN", "-Wno-TIMESCALEMOD"], **runner.TOP_OPTIONS)


if __name__ == "__main__":
    main()
