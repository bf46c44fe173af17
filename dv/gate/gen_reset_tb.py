#!/usr/bin/env python3
"""Writes a testbench that runs a synthesized netlist from unknown register values through reset.

Every input but the clock is held at zero. Reset is asserted for RESET_CYCLES and released, and
from SETTLE_CYCLES after the release to the end every control output must be known. Control
outputs are the valid, ready and request strobes, the interrupts and PPS, whatever their width.
A data output is paired with the valid whose stem is its longest prefix (o_cm_rsp_data with
o_cm_rsp_valid, o_m_awaddr with o_m_awvalid) and must be known whenever that valid is high. In an
array of structs that carry their own strobe (BUNDLES) every strobe must be known, and an element
whose strobe is high must be known whole. A one-bit output with no valid is checked like a control
output, and a wider one is a data word whose unknown bits are only counted.
Usage: gen_reset_tb.py NETLIST TOP OUT.sv
"""

import re
import sys
from pathlib import Path

RESET_CYCLES = 16
SETTLE_CYCLES = 2
RUN_CYCLES = 64
CONTROL = re.compile(r"^o_(\w+_)?(\w*valid|\w*ready|req|irq|pps)$")
AXI_CHANNELS = ("aw", "w", "b", "ar", "r")
# Ports that are arrays of a struct holding its own strobe: the element width and the strobe's
# bit in it. o_reg_req is 16 reg_req_t of 46 bits with req as the top bit.
BUNDLES = {"o_reg_req": (46, 45)}


def ports(netlist, top):
    text = Path(netlist).read_text()
    start = re.search(rf"^module {re.escape(top)}\(", text, flags=re.M)
    if not start:
        sys.exit(f"no module {top} in {netlist}")
    body = text[start.end():text.index("endmodule", start.end())]
    found = []
    for direction, width, name in re.findall(r"^\s*(input|output)\s+(\[\d+:\d+\]\s+)?(\w+);", body,
                                             flags=re.M):
        bits = 1
        if width:
            high, low = map(int, re.findall(r"\d+", width))
            bits = high - low + 1
        found.append((direction, bits, name))
    if not found:
        sys.exit(f"no ports found for {top}")
    return found


def qualifier(name, bits, valids):
    """The valid whose stem is the longest prefix of a data output's name, or None.

    The stem of o_cm_rsp_valid is o_cm_rsp, which must be followed by an underscore or end the
    name. The stem of an AXI valid such as o_m_awvalid ends in its channel and is followed directly
    by the field. A one-bit output is not paired with a bare o_valid, because such a module's flags
    are not fields of its stream.
    """
    best = None
    for valid in valids:
        stem = valid[:-len("valid")]
        if stem.endswith("_"):
            matches = (name + "_").startswith(stem) and not (bits == 1 and stem == "o_")
        else:
            matches = stem.endswith(AXI_CHANNELS) and name.startswith(stem)
        if matches and name != valid and (best is None or len(valid) > len(best)):
            best = valid
    return best


def testbench(top, port_list):
    lines = ["module tb_reset_x;", "  logic i_clk = 1'b0;", "  logic i_rst_n;"]
    inputs = [(bits, name) for direction, bits, name in port_list
              if direction == "input" and name not in ("i_clk", "i_rst_n")]
    outputs = [(bits, name) for direction, bits, name in port_list if direction == "output"]
    for bits, name in inputs + outputs:
        lines.append(f"  logic [{bits - 1}:0] {name};")
    lines += ["", "  always #5 i_clk = ~i_clk;", ""]
    lines.append(f"  {top} u_dut (")
    connections = [f"      .{name}({name})" for _, _, name in port_list]
    lines.append(",\n".join(connections))
    lines += ["  );", ""]
    lines += ["  int errors = 0;", "  int data_unknown = 0;", "", "  initial begin"]
    for bits, name in inputs:
        lines.append(f"    {name} = '0;")
    lines += [
        "    i_rst_n = 1'b0;",
        f"    repeat ({RESET_CYCLES}) @(posedge i_clk);",
        "    #1 i_rst_n = 1'b1;",
        f"    repeat ({SETTLE_CYCLES}) @(posedge i_clk);",
        f"    repeat ({RUN_CYCLES}) begin",
        "      @(negedge i_clk);",
    ]
    valids = [name for _, name in outputs if CONTROL.match(name) and name.endswith("valid")]
    for bits, name in outputs:
        pair = qualifier(name, bits, valids)
        if name in BUNDLES:
            width, strobe = BUNDLES[name]
            if bits % width:
                sys.exit(f"{name} has {bits} bits, not a multiple of {width}")
            for element in range(bits // width):
                low = element * width
                bit = low + strobe
                lines += [f"      if ($isunknown({name}[{bit}])) begin",
                          f"        $display(\"unknown strobe {name}[{bit}] at %0t\", $time);",
                          "        errors++;", "      end",
                          f"      if ({name}[{bit}] === 1'b1 && "
                          f"$isunknown({name}[{low + width - 1}:{low}])) begin",
                          f"        $display(\"unknown {name} element {element} at %0t\", $time);",
                          "        errors++;", "      end"]
        elif CONTROL.match(name) or (bits == 1 and pair is None):
            lines += [f"      if ($isunknown({name})) begin",
                      f"        $display(\"unknown control output {name} at %0t\", $time);",
                      "        errors++;", "      end"]
        elif pair is not None:
            lines += [f"      if ((|{pair}) === 1'b1 && $isunknown({name})) begin",
                      f"        $display(\"unknown {name} with {pair} high at %0t\", $time);",
                      "        errors++;", "      end"]
        else:
            lines.append(f"      if ($isunknown({name})) data_unknown++;")
    lines += [
        "    end",
        "    $display(\"data outputs unknown in %0d checks\", data_unknown);",
        "    if (errors == 0) $display(\"YF_TB PASS\");",
        "    else $display(\"YF_TB FAIL %0d unknown control outputs\", errors);",
        "    $finish;",
        "  end",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def main():
    netlist, top, out = sys.argv[1:4]
    Path(out).write_text(testbench(top, ports(netlist, top)))


if __name__ == "__main__":
    main()
