#!/usr/bin/env python3
import sys
from pathlib import Path

# Writes the eqcheck job that compares a routed netlist (in/net.v) with the gatesyn
# reference (in/ref.v) of the same top. An x in the reference may take any value only
# where the reference's findings name one, as gatesyn help ref advises.
DONT_CARE_KINDS = {"x", "undriven", "full_case", "parallel_case"}


def main():
    folder, top, libs = Path(sys.argv[1]), sys.argv[2], sys.argv[3:]
    findings = (folder / "in" / "findings.txt").read_text().splitlines()
    kinds = {line.split()[0] for line in findings if line.strip()}
    golden_x = "dont_care" if kinds & DONT_CARE_KINDS else "free"
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{top}'",
        f"verilog_design2_top: '{top}'",
        "liberty_files: [" + ", ".join(f"'{lib}'" for lib in libs) + "]",
        "mode: replace",
        f"golden_x: {golden_x}",
        "coarse_cells: true",
        "clock: ['i_clk']",
        "budget_wall_s: 1200",
        "report_json: report.json",
    ]
    (folder / "job.yaml").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
