"""Build the synthesized netlist with the kit's cell models in Icarus and run test_gls."""

import os
import re
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[2]
CELLS = Path(os.environ.get("PDK_ROOT", "/nonexistent"), "sky130A/libs.ref/sky130_fd_sc_hd/verilog")


def main(netlist):
    netlist = Path(netlist)
    missing = [path for path in (netlist, CELLS / "primitives.v", CELLS / "sky130_fd_sc_hd.v")
               if not path.is_file()]
    if missing:
        sys.exit(f"gls: missing {', '.join(map(str, missing))}")
    build_dir = REPO / "build" / "gls"
    build_dir.mkdir(parents=True, exist_ok=True)
    # The harness passes the top's parameters; the netlist was built at their defaults
    # (RAM_BANKS 2, BAUD_DIV 20), which INFO and the bit timing confirm.
    text, found = re.subn(
        r"^module overseer_seq_top\s*\(",
        "module overseer_seq_top #(parameter RAM_BANKS = 2, parameter BAUD_DIV = 20) (",
        netlist.read_text(), count=1, flags=re.M)
    if not found:
        sys.exit(f"gls: no module overseer_seq_top in {netlist}")
    (build_dir / "netlist.v").write_text(text)
    # The runner hands its own sys.path to the simulator's Python: models and TopEnv.
    sys.path[:0] = [str(REPO / "tests"), str(REPO / "tests" / "top")]
    runner = get_runner("icarus")
    runner.build(
        sources=[CELLS / "primitives.v", CELLS / "sky130_fd_sc_hd.v", build_dir / "netlist.v",
                 REPO / "tests" / "tb" / "tb_overseer_seq.sv"],
        hdl_toplevel="tb_overseer_seq",
        build_args=["-g2012", "-DFUNCTIONAL", "-DUNIT_DELAY=#1"],
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        always=True,
    )
    results = runner.test(
        test_module="test_gls",
        hdl_toplevel="tb_overseer_seq",
        build_dir=build_dir,
        test_dir=Path(__file__).parent,
        results_xml=str(build_dir / "results.xml"),
    )
    tests, failed = get_results(Path(results))
    return 0 if tests and not failed else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
