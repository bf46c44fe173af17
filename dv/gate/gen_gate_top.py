#!/usr/bin/env python3
"""Puts a synthesized yf_top under a wrapper that the top-level testbench can instantiate.

The netlist's top module is renamed yf_top_netlist and written to OUT/netlist.v. OUT/yf_top.sv is a
module yf_top with the RTL's parameters, which stops the run when the testbench asks for values
other than those the netlist was synthesized with, and which declares the names inside the block
that tb_top reaches.
Usage: gen_gate_top.py NETLIST RTL_TOP.sv OUT [NAME=VALUE ...]
"""

import re
import sys
from pathlib import Path

from gen_reset_tb import ports

TOP = "yf_top"
NETLIST_TOP = "yf_top_netlist"
PROGRESS_CYCLES = 10000

# The netlist is flat, so these names drive nothing. tb_top uses them only to hold the update and
# dump handshakes inside the block, and make gate-test refuses a test whose configuration does.
INSIDE = """\
  logic kf_valid;
  logic kf_ready;
  logic upd_valid;

  if (1) begin : u_sched
    logic i_upd_ready;
    logic o_upd_valid;
  end

  if (1) begin : u_composer
    logic i_upd_valid;
    logic o_upd_ready;
  end

  if (1) begin : u_array
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      if (1) begin : u_lane
        logic o_dump_valid;
        logic i_dump_ready;
      end
    end
    if (1) begin : u_collect
      logic [NUM_LANES-1:0] o_lane_ready;
      logic [NUM_LANES-1:0] i_lane_valid;
    end
  end
"""


def rtl_parameters(path):
    text = Path(path).read_text()
    found = re.findall(r"parameter\s+int\s+unsigned\s+(\w+)\s*=\s*(\d+)", text)
    if not found:
        sys.exit(f"no integer parameters in {path}")
    return dict((name, int(value)) for name, value in found)


def wrapper(port_list, parameters):
    lines = [f"// Synthesized {TOP} under the RTL's name and parameters.",
             f"module {TOP} #("]
    lines.append(",\n".join(f"    parameter int unsigned {name} = {value}"
                            for name, value in parameters.items()))
    lines.append(") (")
    declarations = []
    for direction, bits, name in port_list:
        width = f"[{bits - 1}:0] " if bits > 1 else ""
        declarations.append(f"    {direction} logic {width}{name}")
    lines.append(",\n".join(declarations))
    lines += [");", "", f"  {NETLIST_TOP} u_netlist (.*);", ""]

    lines.append("  // SYNTHESIZED BUILD")
    lines.append("  initial begin")
    for name, value in parameters.items():
        lines += [f"    if ({name} != {value}) begin",
                  f"      $fatal(1, \"the netlist has {name} = {value}, the testbench asks for %0d\","
                  f" {name});",
                  "    end"]
    lines += ["  end", ""]

    lines += ["  // PROGRESS",
              "  longint unsigned cycles = 0;",
              "",
              "  always @(posedge i_clk) begin",
              "    cycles <= cycles + 1;",
              f"    if ((cycles + 1) % {PROGRESS_CYCLES} == 0) begin",
              "      $display(\"gate cycles %0d at %0t\", cycles + 1, $time);",
              "    end",
              "  end",
              ""]

    lines.append("  // NAMES INSIDE THE BLOCK")
    lines.append(INSIDE)
    lines += ["endmodule", ""]
    return "\n".join(lines)


def main():
    if len(sys.argv) < 4:
        sys.exit(__doc__)
    netlist, rtl, out = sys.argv[1:4]
    parameters = rtl_parameters(rtl)
    for word in sys.argv[4:]:
        name, value = word.split("=")
        if name not in parameters:
            sys.exit(f"{TOP} has no parameter {name}")
        parameters[name] = int(value)

    port_list = ports(netlist, TOP)
    text = Path(netlist).read_text()
    renamed, count = re.subn(rf"^module {TOP}\(", f"module {NETLIST_TOP}(", text, flags=re.M)
    if count != 1:
        sys.exit(f"{count} modules named {TOP} in {netlist}")

    Path(out).mkdir(parents=True, exist_ok=True)
    Path(out, "netlist.v").write_text(renamed)
    Path(out, f"{TOP}.sv").write_text(wrapper(port_list, parameters))


if __name__ == "__main__":
    main()
