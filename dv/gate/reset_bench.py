#!/usr/bin/env python3
"""Reset bench writer for a synthesized unit"""

import argparse
import re
import sys

# Inputs that the reset sets, with the value that their source gives in and after reset, per unit. Every
# other input except the clock and reset stays X for the whole run. The counted outputs are those that
# another unit or an AXI manager acts on without a qualifying VALID (handshakes, idle flags, the per-PC pop) and
# the response codes and RLAST, which the manager reads in every cycle of RVALID or BVALID.
UNITS = {
    "lk_axi_port": {
        "held": {
            "map_cfg_i": 0,
            "map_closed_i": 0,
            "hold_i": 0,
            "awvalid_i": 0,
            "wvalid_i": 0,
            "bready_i": 0,
            "arvalid_i": 0,
            "rready_i": 0,
            "req_ready_i": 0,
            "wdb_rd_valid_i": 0,
            "wr_accept_valid_i": 0,
            "rsp_valid_i": 0,
        },
        "control": [
            "idle_o",
            "awready_o",
            "wready_o",
            "bvalid_o",
            "bresp_o",
            "arready_o",
            "rvalid_o",
            "rresp_o",
            "rlast_o",
            "req_valid_o",
        ],
        "low_in_reset": ["awready_o", "wready_o", "arready_o", "bvalid_o", "rvalid_o"],
        "low_in_cycle_1": ["awready_o", "wready_o", "arready_o"],
    },
    "lk_xbar": {
        "held": {
            "req_valid_i": 0,
            "pc_host_credit_i": 0,
            "pc_wr_credit_i": 0,
            "pc_rsp_avail_i": 0,
            "pc_rsp_valid_i": 0,
        },
        "control": [
            "req_ready_o",
            "wdb_rd_valid_o",
            "wr_accept_valid_o",
            "rsp_valid_o",
            "pc_req_valid_o",
            "pc_wdata_valid_o",
            "pc_rsp_pop_o",
        ],
        "low_in_reset": [],
        "low_in_cycle_1": [],
    },
}

PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([A-Za-z_][A-Za-z_0-9]*)\s*;")

RESET_CYCLES = 16
CHECK_CYCLES = 32
HALF_PERIOD = 1042


def read_ports(path, module):
    ports = []
    inside = False
    with open(path) as handle:
        for line in handle:
            if line.startswith("module "):
                inside = line.split()[1].split("(")[0] == module
                continue
            if inside:
                if line.startswith("endmodule"):
                    break
                match = PORT.match(line)
                if match:
                    direction, msb, lsb, name = match.groups()
                    width = int(msb) - int(lsb) + 1 if msb is not None else 1
                    ports.append((direction, name, width))
    return ports


def declare(kind, name, width):
    return f"  {kind} {'[' + str(width - 1) + ':0] ' if width > 1 else ''}{name};"


def main():
    parser = argparse.ArgumentParser(description="Write an Icarus bench that checks a netlist's outputs after reset")
    parser.add_argument("netlist")
    parser.add_argument("module")
    parser.add_argument("unit", choices=sorted(UNITS))
    parser.add_argument("output")
    args = parser.parse_args()
    unit = UNITS[args.unit]

    ports = read_ports(args.netlist, args.module)
    if not ports:
        sys.exit(f"reset bench: no ports of {args.module} in {args.netlist}")
    names = {name: (direction, width) for direction, name, width in ports}

    # Every named port must exist with the right direction
    for name in unit["held"]:
        if names.get(name, ("",))[0] != "input":
            sys.exit(f"reset bench: {args.module} has no input {name}")
    for name in unit["control"] + unit["low_in_reset"] + unit["low_in_cycle_1"]:
        if names.get(name, ("",))[0] != "output":
            sys.exit(f"reset bench: {args.module} has no output {name}")
    for name in ("clk_i", "rst_ni"):
        if names.get(name, ("",))[0] != "input":
            sys.exit(f"reset bench: {args.module} has no input {name}")

    lines = ["// Reset check of a synthesized unit", "`timescale 1ps / 1ps", "module tb_gate_reset;"]

    # Declare the ports
    lines.append("  reg clk_i;")
    lines.append("  reg rst_ni;")
    lines.append("  wire unit_rst_n;")
    for direction, name, width in ports:
        if name in ("clk_i", "rst_ni"):
            continue
        lines.append(declare("reg" if direction == "input" else "wire", name, width))
    lines.append("  integer cycle;")
    lines.append("  integer errors;")
    lines.append("  integer unknown_samples;")
    lines.append("  integer known_at_release;")
    lines.append("  integer known_bits_at_release;")
    lines.append("")

    # Instantiate the synchronizer and the unit
    lines.append("  lk_sync_reset u_reset (")
    lines.append("      .clk_i (clk_i),")
    lines.append("      .rst_ni(rst_ni),")
    lines.append("      .rst_no(unit_rst_n)")
    lines.append("  );")
    lines.append("")
    connections = [f"      .{name}({'unit_rst_n' if name == 'rst_ni' else name})" for _, name, _ in ports]
    lines.append(f"  {args.module} u_unit (")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")

    # Run the clock from time 0
    lines.append("  initial clk_i = 1'b0;")
    lines.append(f"  always #{HALF_PERIOD} clk_i = ~clk_i;")
    lines.append("")

    # Check the counted outputs
    bits = sum(names[name][1] for name in unit["control"])
    lines.append("  task automatic check_known(input integer report);")
    lines.append("    integer unknown;")
    lines.append("    integer unknown_bits;")
    lines.append("    integer index;")
    lines.append("    begin")
    lines.append("      unknown = 0;")
    lines.append("      unknown_bits = 0;")
    for name in unit["control"]:
        lines.append(f"      if (^{name} === 1'bx) begin")
        lines.append("        unknown = unknown + 1;")
        if names[name][1] == 1:
            lines.append("        unknown_bits = unknown_bits + 1;")
        else:
            lines.append(f"        for (index = 0; index < {names[name][1]}; index = index + 1)")
            lines.append(f"          if ({name}[index] !== 1'b0 && {name}[index] !== 1'b1) unknown_bits = unknown_bits + 1;")
        lines.append(f"        if (report) $display(\"FAIL: cycle %0d: {name} is %b\", cycle, {name});")
        lines.append("      end")
    lines.append("      if (unknown != 0) begin")
    lines.append("        errors = errors + 1;")
    lines.append("        unknown_samples = unknown_samples + 1;")
    lines.append("      end")
    lines.append("      if (cycle == 1) begin")
    lines.append(f"        known_at_release = {len(unit['control'])} - unknown;")
    lines.append(f"        known_bits_at_release = {bits} - unknown_bits;")
    lines.append("      end")
    lines.append("    end")
    lines.append("  endtask")
    lines.append("")
    lines.append("  function automatic integer count_unknown();")
    lines.append("    begin")
    lines.append("      count_unknown = 0;")
    for name in unit["control"]:
        lines.append(f"      if (^{name} === 1'bx) count_unknown = count_unknown + 1;")
    lines.append("    end")
    lines.append("  endfunction")
    lines.append("")
    lines.append("  task automatic check_low(input integer in_reset);")
    lines.append("    begin")
    for name in unit["low_in_reset"]:
        lines.append(f"      if (in_reset && {name} !== 1'b0) begin")
        lines.append(f"        $display(\"FAIL: cycle %0d: {name} is %b in reset, expected 0\", cycle, {name});")
        lines.append("        errors = errors + 1;")
        lines.append("      end")
    for name in unit["low_in_cycle_1"]:
        lines.append(f"      if (!in_reset && cycle == 1 && {name} !== 1'b0) begin")
        lines.append(f"        $display(\"FAIL: cycle 1: {name} is %b, expected 0\", {name});")
        lines.append("        errors = errors + 1;")
        lines.append("      end")
    lines.append("    end")
    lines.append("  endtask")
    lines.append("")

    lines.append("  initial begin")
    lines.append("    errors = 0;")
    lines.append("    unknown_samples = 0;")
    lines.append("    known_at_release = -1;")
    lines.append("    known_bits_at_release = -1;")
    lines.append("    cycle = 0;")
    lines.append("    rst_ni = 1'bx;")
    lines.append("")

    # Power up with every input unknown
    lines.append(f"    $display(\"reset: {args.module}, {len(unit['control'])} counted outputs, power-up with every input X\");")
    lines.append("    repeat (4) @(posedge clk_i);")
    lines.append(f"    $display(\"reset: before reset %0d of {len(unit['control'])} counted outputs are unknown\", count_unknown());")
    lines.append("")

    # Assert the reset between edges, as an asynchronous source would
    lines.append("    #300;")
    lines.append("    rst_ni = 1'b0;")
    for name, value in unit["held"].items():
        lines.append(f"    {name} = {value};")
    lines.append(f"    $display(\"reset: rst_ni falls at %0t ps and stays low for {RESET_CYCLES} cycles\", $time);")
    lines.append(f"    repeat ({RESET_CYCLES}) begin")
    lines.append("      @(negedge clk_i);")
    lines.append("      check_known(1);")
    lines.append("      check_low(1);")
    lines.append("    end")
    lines.append("")

    # Release the reset between edges and count cycles from the second rising edge after it
    lines.append("    @(posedge clk_i);")
    lines.append("    #300;")
    lines.append("    rst_ni = 1'b1;")
    lines.append("    $display(\"reset: rst_ni rises at %0t ps\", $time);")
    lines.append("    repeat (2) begin")
    lines.append("      @(negedge clk_i);")
    lines.append("      check_known(1);")
    lines.append("      check_low(1);")
    lines.append("      @(posedge clk_i);")
    lines.append("    end")
    lines.append("    cycle = 1;")
    lines.append(f"    repeat ({CHECK_CYCLES}) begin")
    lines.append("      @(negedge clk_i);")
    lines.append("      check_known(1);")
    lines.append("      check_low(0);")
    lines.append("      @(posedge clk_i);")
    lines.append("      cycle = cycle + 1;")
    lines.append("    end")
    lines.append("")

    # Report the counts and the verdict
    lines.append(f"    $display(\"reset: cycle 1: %0d of {len(unit['control'])} counted outputs known, %0d of {bits} bits\", known_at_release, known_bits_at_release);")
    lines.append(f"    $display(\"reset: {RESET_CYCLES + 2} samples in reset and {CHECK_CYCLES} after it, %0d with an unknown output\", unknown_samples);")
    lines.append("    if (errors == 0) $display(\"PASS\");")
    lines.append("    else $display(\"FAIL: %0d failed checks\", errors);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")

    with open(args.output, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"reset bench: {args.output} for {args.module}, {len(ports)} ports, "
          f"{len(unit['control'])} counted outputs")


if __name__ == "__main__":
    main()
