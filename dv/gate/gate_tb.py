#!/usr/bin/env python3
"""Reset check of a synthesized netlist in Icarus Verilog."""

import argparse
import pathlib
import re
import subprocess
import sys

PERIOD_NS = 2.712
RESET_CYCLES = 16
CHECK_CYCLES = 64
CONTROL = re.compile(r"(valid|ready)$|^irq$")
PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+)\s*;")

# Handshake fields of the AXI structs, read from tce_pkg by tce_top_fields.sv
TOP_FIELDS = {
    "m_axi_req": ["aw_valid", "w_valid", "b_ready", "ar_valid", "r_ready"],
    "s_axil_rsp": ["aw_ready", "w_ready", "b_valid", "ar_ready", "r_valid"],
}
TOP_PORTS = ["s_axis_iq_tready", "m_axis_eq_tvalid", "irq"]


def read_ports(netlist, top):
    """Return [(direction, name, msb, lsb)] of the top module's ports."""
    ports = []
    inside = False
    header = re.compile(r"^\s*module\s+\\?" + re.escape(top) + r"\s*\(")
    with open(netlist) as lines:
        for line in lines:
            if not inside:
                inside = bool(header.match(line))
                continue
            if line.strip().startswith("endmodule"):
                break
            match = PORT.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                ports.append((direction, name, int(msb or 0), int(lsb or 0)))
    return ports


def read_fields(path):
    """Return {(port, field): bit} from the lines of tce_top_fields.sv."""
    fields = {}
    for line in pathlib.Path(path).read_text().splitlines():
        words = line.split()
        if len(words) == 4 and words[0] == "field:":
            fields[(words[1], words[2])] = int(words[3])
    return fields


def control_outputs(top, ports, fields):
    """Return [(label, expression)] of the outputs that must be known."""
    outputs = {name for direction, name, _, _ in ports if direction == "output"}
    if top != "tce_top":
        return [(name, name) for name in sorted(outputs) if CONTROL.search(name)]

    checks = []
    for name in TOP_PORTS:
        if name not in outputs:
            sys.exit(f"gate: FAIL, tce_top has no output {name}")
        checks.append((name, name))
    for port, names in TOP_FIELDS.items():
        if port not in outputs:
            sys.exit(f"gate: FAIL, tce_top has no output {port}")
        for field in names:
            if (port, field) not in fields:
                sys.exit(f"gate: FAIL, no bit position for {port}.{field}")
            bit = fields[(port, field)]
            checks.append((f"{port}.{field}", f"{port}[{bit}]"))
    return checks


def write_testbench(path, top, ports, checks):
    """Write a testbench that holds every input at zero through reset."""
    lines = ["`timescale 1ns / 10ps", "", "module tb_gate;", ""]
    for direction, name, msb, lsb in ports:
        width = f"[{msb}:{lsb}] " if (msb, lsb) != (0, 0) else ""
        if direction == "input":
            lines.append(f"  reg {width}{name} = '0;")
        else:
            lines.append(f"  wire {width}{name};")
    lines.append(f"  reg unknown_seen [{len(checks)}];")
    lines.append("  integer errors = 0;")
    lines.append("")
    connections = ",\n".join(f"      .{name}({name})" for _, name, _, _ in ports)
    lines += [f"  {top} u_dut (", connections, "  );", ""]
    lines.append(f"  always #{PERIOD_NS / 2:.3f} clk = ~clk;")
    lines.append("")

    lines.append("  // Flag each control output the first time it is unknown")
    lines.append("  task automatic check_outputs(input integer cycle);")
    for index, (label, expression) in enumerate(checks):
        lines.append(f"    if ((^{expression}) === 1'bx && !unknown_seen[{index}]) begin")
        lines.append(f"      unknown_seen[{index}] = 1'b1;")
        lines.append("      errors = errors + 1;")
        lines.append(f'      $display("gate: {label} is %b at cycle %0d after reset", '
                     f"{expression}, cycle);")
        lines.append("    end")
    lines += ["  endtask", ""]

    lines += [
        "  initial begin",
        "    integer cycle;",
        f"    for (cycle = 0; cycle < {len(checks)}; cycle = cycle + 1) unknown_seen[cycle] = 1'b0;",
        f'    $display("gate: {top} held in reset for {RESET_CYCLES} cycles from X");',
        f"    repeat ({RESET_CYCLES}) @(posedge clk);",
        "    #0.5 rst_n = 1'b1;",
        f'    $display("gate: reset released, checking {len(checks)} control outputs '
        f'for {CHECK_CYCLES} cycles");',
        f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin",
        "      @(negedge clk);",
        "      check_outputs(cycle);",
        "    end",
        "    if (errors == 0)",
        f'      $display("PASS {top}: every control output known after reset");',
        "    else",
        f'      $display("FAIL {top}: %0d control outputs unknown after reset", errors);',
        "    $finish;",
        "  end",
        "",
        "endmodule",
    ]
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--fields", help="output of tce_top_fields.sv, for tce_top")
    parser.add_argument("--models", nargs="+", required=True, help="cell and macro models")
    parser.add_argument("--work", required=True)
    args = parser.parse_args()

    # Read the ports and pick the control outputs
    ports = read_ports(args.netlist, args.top)
    if not ports:
        sys.exit(f"gate: FAIL, no module {args.top} in {args.netlist}")
    fields = read_fields(args.fields) if args.fields else {}
    checks = control_outputs(args.top, ports, fields)
    if not checks:
        sys.exit(f"gate: FAIL, {args.top} has no valid or ready output")
    print(f"gate: {args.top}, {len(ports)} ports, control outputs: "
          + " ".join(label for label, _ in checks), flush=True)

    # Build the testbench and the simulation
    work = pathlib.Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    testbench = work / "tb_gate.sv"
    write_testbench(testbench, args.top, ports, checks)
    image = work / "tb_gate.vvp"
    print(f"gate: compiling {args.netlist} with Icarus Verilog", flush=True)
    subprocess.run(["iverilog", "-g2012", "-s", "tb_gate", "-o", str(image),
                    str(testbench), args.netlist, *args.models], check=True)

    # Run it and keep the log
    print("gate: simulating", flush=True)
    result = subprocess.run(["vvp", "-n", str(image)], capture_output=True, text=True)
    (work / "sim.log").write_text(result.stdout + result.stderr)
    sys.stdout.write(result.stdout)
    passed = result.returncode == 0 and any(line.startswith("PASS") for line in
                                            result.stdout.splitlines())
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
