"""Build one block's synthesized netlist with the kit's cell models in Icarus and run its
gate-level test (usage: gls.py BLOCK NETLIST; the tests are in tests/gls/blocks.py)."""

import os
import re
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

sys.path.insert(0, str(Path(__file__).resolve().parent))
from blocks import BLOCKS  # noqa: E402

REPO = Path(__file__).resolve().parents[2]
CELLS = Path(os.environ.get("PDK_ROOT", "/nonexistent"), "sky130A/libs.ref/sky130_fd_sc_hd/verilog")
FLOP = re.compile(r"^\s*sky130_fd_sc_hd__e?df\w+\s+(\S+)\s+\(")


def flop_probe(text, block):
    """A second simulation root that stops the run on any flop still X or Z after reset:
    every flop of the netlist, read at its Q pin, block["flop_clocks"] clocks after the
    release condition holds, or later for the groups of block["late"]; block["unreset"]
    names the data registers that the RTL leaves without reset."""
    groups = {block["flop_clocks"]: []}
    for clocks in block.get("late", {}).values():
        groups.setdefault(clocks, [])
    unreset = re.compile(block["unreset"]) if block.get("unreset") else None
    # The instance of each module type in its parent, as the netlist spells it: a
    # generate block's instance is one escaped name (\g_pair[0].u_filter).
    parents, module_type = {}, None
    for line in text.splitlines():
        module = re.match(r"^module (\S+)", line)
        if module:
            module_type = module.group(1)
            continue
        instance = re.match(r"^\s*(\\\S+\$\S+)\s+(\S+)\s*\(", line)
        if instance:
            parents[instance.group(1)] = (module_type, instance.group(2))

    def instance_path(name):
        if name not in parents:
            return block["root"]
        parent, instance = parents[name]
        return f"{instance_path(parent)}.{instance}{' ' if instance[0] == chr(92) else ''}"

    scope = pin_scope = None
    for line in text.splitlines():
        module = re.match(r"^module (\S+)", line)
        if module:  # hierarchical synthesis names each module type$path.to.instance
            path = module.group(1).lstrip("\\").partition("$")[2].removeprefix(block["top"])
            scope = block["root"] + path
            pin_scope = instance_path(module.group(1))
        flop = FLOP.match(line)
        if not flop:
            continue
        instance = flop.group(1)
        name = f"{scope}.{instance.lstrip(chr(92))}"
        if unreset and unreset.search(name):
            continue
        pin = f"{pin_scope}.{instance}{' ' if instance[0] == chr(92) else ''}.Q"
        clocks = next((late for pattern, late in block.get("late", {}).items()
                       if re.search(pattern, name)), block["flop_clocks"])
        groups[clocks].append(
            f"      if ({pin} !== 1'b0 && {pin} !== 1'b1) begin\n"
            f"        $display(\"gls: {name} = %b\", {pin});\n"
            "        unknown = unknown + 1;\n      end")
    if not all(groups.values()):
        sys.exit("gls: a flop group of the probe is empty (no flops found in the netlist)")
    body = []
    for clocks, lines in sorted(groups.items()):
        body += [f"    if (released == {clocks}) begin", *lines,
                 f"      if (unknown != 0) $fatal(1, \"gls: %0d flops unknown {clocks} clocks after"
                 " reset\", unknown);",
                 f"      $display(\"gls: {len(lines)} flops known {clocks} clocks after reset\");",
                 "    end"]
    return "\n".join(["module gls_flop_probe;", "  integer released = 0;", "  integer unknown = 0;",
                      f"  always @(negedge {block['clock']}) begin",
                      f"    released = ({block['released']}) ? released + 1 : 0;",
                      *body, "  end", "endmodule", ""])


def main(block_name, netlist):
    if block_name not in BLOCKS:
        sys.exit(f"gls: no gate-level test for block {block_name}")
    block = BLOCKS[block_name]
    netlist = Path(netlist)
    missing = [path for path in (netlist, CELLS / "primitives.v", CELLS / "sky130_fd_sc_hd.v")
               if not path.is_file()]
    if missing:
        sys.exit(f"gls: missing {', '.join(map(str, missing))}")
    build_dir = REPO / "build" / "gls" / block_name
    build_dir.mkdir(parents=True, exist_ok=True)
    text = netlist.read_text()
    if block.get("parameters"):
        # A harness passes the top's parameters; the netlist was built at their defaults,
        # which the copy declares so that the harness compiles.
        text, found = re.subn(rf"^module {block['top']}\s*\(",
                              f"module {block['top']} #({block['parameters']}) (", text,
                              count=1, flags=re.M)
        if not found:
            sys.exit(f"gls: no module {block['top']} in {netlist}")
    elif not re.search(rf"^module {block['top']}\s*\(", text, re.M):
        sys.exit(f"gls: no module {block['top']} in {netlist}")
    (build_dir / "netlist.v").write_text(text)
    (build_dir / "flop_probe.v").write_text(flop_probe(text, block))
    # The runner hands its own sys.path to the simulator's Python: models and benches.
    sys.path[:0] = [str(REPO / "tests"), str(REPO / "tests" / "top"), str(REPO / "tests" / "gls"),
                    *[str(REPO / path) for path in block.get("python_paths", [])]]
    runner = get_runner("icarus")
    runner.build(
        sources=[CELLS / "primitives.v", CELLS / "sky130_fd_sc_hd.v", build_dir / "netlist.v",
                 *[REPO / source for source in block.get("harness", [])],
                 build_dir / "flop_probe.v"],
        hdl_toplevel=block["toplevel"],
        build_args=["-g2012", "-DFUNCTIONAL", "-DUNIT_DELAY=#1", "-s", "gls_flop_probe"],
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        always=True,
    )
    results = runner.test(
        test_module=block["test"],
        hdl_toplevel=block["toplevel"],
        build_dir=build_dir,
        test_dir=Path(__file__).parent,
        results_xml=str(build_dir / "results.xml"),
        extra_env=block.get("environment", {}),
        seed=block.get("seed", 1),
    )
    tests, failed = get_results(Path(results))
    return 0 if tests and not failed else 1


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: gls.py BLOCK NETLIST")
    sys.exit(main(sys.argv[1], sys.argv[2]))
