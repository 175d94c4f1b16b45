"""Build the synthesized netlist with the kit's cell models in Icarus and run test_gls."""

import os
import re
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[2]
CELLS = Path(os.environ.get("PDK_ROOT", "/nonexistent"), "sky130A/libs.ref/sky130_fd_sc_hd/verilog")
# Every flop of the netlist must be 0 or 1 this many clocks after the reset pin rises, the
# RAM's once the initialization has cleared it (256 words at RAM_BANKS 2), except the data
# registers that the RTL leaves without reset: the request payload and the response buffer.
FLOP_CLOCKS = 8
RAM_CLOCKS = 2 * 128 + 10
RAM_PATH = ".u_core.u_data_ram."
UNRESET_DATA = re.compile(r"u_frame_rx\.cmd_out\.payload|u_cmd_exec\.(rsp_buf_q|rsp_out\.byte_data)")


def flop_probe(text):
    """A second simulation root that stops the run on any flop still X or Z after reset."""
    checks = {FLOP_CLOCKS: [], RAM_CLOCKS: []}
    scope = None
    for line in text.splitlines():
        module = re.match(r"^module (\S+)", line)
        if module:  # hierarchical synthesis names each module type$path.to.instance
            scope = "u_top" + module.group(1).partition("$")[2].removeprefix("overseer_seq_top")
        flop = re.match(r"^\s*sky130_fd_sc_hd__e?df\w+\s+(\S+)\s+\(", line)
        if flop:
            instance = flop.group(1)
            name = f"{scope}.{instance.lstrip(chr(92))}"
            if UNRESET_DATA.search(name):
                continue
            pin = f"tb_overseer_seq.{scope}.{instance}{' ' if instance[0] == chr(92) else ''}.Q"
            checks[RAM_CLOCKS if RAM_PATH in f".{name}" else FLOP_CLOCKS].append(
                f"      if ({pin} !== 1'b0 && {pin} !== 1'b1) begin\n"
                f"        $display(\"gls: {name} = %b\", {pin});\n"
                "        unknown = unknown + 1;\n      end")
    if not all(checks.values()):
        sys.exit("gls: no flops or no RAM flops found in the netlist")
    body = []
    for clocks, lines in checks.items():
        body += [f"    if (released == {clocks}) begin", *lines,
                 f"      if (unknown != 0) $fatal(1, \"gls: %0d flops unknown {clocks} clocks after"
                 " reset\", unknown);",
                 f"      $display(\"gls: {len(lines)} flops known {clocks} clocks after reset\");",
                 "    end"]
    return "\n".join(["module gls_flop_probe;", "  integer released = 0;", "  integer unknown = 0;",
                      "  always @(negedge tb_overseer_seq.clk) begin",
                      "    released = (tb_overseer_seq.rst_n === 1'b1) ? released + 1 : 0;",
                      *body, "  end", "endmodule", ""])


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
    (build_dir / "flop_probe.v").write_text(flop_probe(text))
    # The runner hands its own sys.path to the simulator's Python: models and TopEnv.
    sys.path[:0] = [str(REPO / "tests"), str(REPO / "tests" / "top")]
    runner = get_runner("icarus")
    runner.build(
        sources=[CELLS / "primitives.v", CELLS / "sky130_fd_sc_hd.v", build_dir / "netlist.v",
                 REPO / "tests" / "tb" / "tb_overseer_seq.sv", build_dir / "flop_probe.v"],
        hdl_toplevel="tb_overseer_seq",
        build_args=["-g2012", "-DFUNCTIONAL", "-DUNIT_DELAY=#1", "-s", "gls_flop_probe"],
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
