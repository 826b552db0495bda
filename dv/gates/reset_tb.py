#!/usr/bin/env python3
"""Write an Icarus testbench that resets a gate-level netlist from unknown state."""

import argparse
import pathlib
import re
import sys

# outputs that carry handshakes, grants, credits, events and interrupts
CONTROL = re.compile(
    r"(valid|ready|grant|pop|credit|irq|done|idle|busy|event|hold|nonempty|start|"
    r"pslverr|pready|room|full|empty)")


def read_ports(netlist, design):
    text = netlist.read_text()
    match = re.search(r"\bmodule\s+\\?" + re.escape(design) + r"\s*\((.*?)\);(.*?)\bendmodule",
                      text, re.S)
    if not match:
        sys.exit(f"reset_tb: module {design} not found in {netlist}")
    order = [name.strip() for name in match.group(1).split(",") if name.strip()]
    body = match.group(2)
    ports = {}
    for direction, msb, lsb, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\\?\S+?)\s*;", body, re.M):
        width = int(msb) - int(lsb) + 1 if msb else 1
        ports[name] = (direction, width)
    missing = [name for name in order if name not in ports]
    if missing:
        sys.exit(f"reset_tb: no declaration for ports {missing}")
    return [(name, *ports[name]) for name in order]


def vector(width):
    return f"[{width - 1}:0] " if width > 1 else ""


def qualifier(name, outputs):
    # A field of an event (inst_done_entry beside inst_done, m_credit_count beside
    # m_credit_valid) is payload, so it must be known only while its event is asserted.
    names = {p[0] for p in outputs if p[2] == 1}
    words = name.split("_")
    for end in range(len(words) - 1, 0, -1):
        stem = "_".join(words[:end])
        for candidate in (stem, stem + "_valid"):
            if candidate in names and candidate != name and CONTROL.search(candidate):
                return candidate
    return None


def write_tb(design, ports, reset_cycles, check_cycles):
    inputs = [p for p in ports if p[1] == "input" and p[0] not in ("clk", "rst_n")]
    outputs = [p for p in ports if p[1] == "output"]
    control = [p for p in outputs if CONTROL.search(p[0])]
    if not control:
        sys.exit(f"reset_tb: {design} has no control output")
    qualifiers = {name: qualifier(name, outputs) for name, _, _ in control}

    lines = ["`timescale 1ns/10ps", "", "module tb_gates;", "",
             "  reg clk;", "  reg rst_n;"]
    lines += [f"  reg {vector(w)}{name};" for name, _, w in inputs]
    lines += [f"  wire {vector(w)}{name};" for name, _, w in outputs]
    lines += ["  integer cycle;", "  integer unknown;", ""]

    connections = ",\n".join(f"      .{name}({name})" for name, _, _ in ports)
    lines += [f"  {design} dut (", connections, "  );", ""]

    lines += ["  always #1 clk = !clk;", ""]

    # every input idle, reset held, then released
    lines += ["  initial begin", "    clk = 1'b0;", "    rst_n = 1'b0;"]
    lines += [f"    {name} = {w}'d0;" for name, _, w in inputs]
    lines += [f"    repeat ({reset_cycles}) @(posedge clk);",
              "    @(negedge clk);", "    rst_n = 1'b1;", "    unknown = 0;",
              f"    for (cycle = 0; cycle < {check_cycles}; cycle = cycle + 1) begin",
              "      @(negedge clk);"]
    for name, _, _ in control:
        known = f"((^{name}) === 1'bx)"
        if qualifiers[name]:
            known = f"({qualifiers[name]} !== 1'b0) && {known}"
        lines += [f"      if ({known}) begin",
                  "        unknown = unknown + 1;",
                  f"        $display(\"gates: {name} unknown %b, cycle %0d after reset\", {name}, cycle);",
                  "      end"]
    lines += ["    end",
              "    if (unknown == 0)",
              f"      $display(\"gates: pass, {len(control)} control outputs known for {check_cycles} cycles after reset\");",
              "    else",
              "      $display(\"gates: FAIL, %0d unknown samples\", unknown);",
              "    $finish;", "  end", "", "endmodule", ""]
    return "\n".join(lines), control


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, type=pathlib.Path)
    parser.add_argument("--design", required=True)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--reset-cycles", type=int, default=64)
    parser.add_argument("--check-cycles", type=int, default=32)
    args = parser.parse_args()

    ports = read_ports(args.netlist, args.design)
    text, control = write_tb(args.design, ports, args.reset_cycles, args.check_cycles)
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text(text)
    print(f"reset_tb: {args.design}, {len(ports)} ports, checking "
          + " ".join(name for name, _, _ in control))
    outputs = [p for p in ports if p[1] == "output"]
    qualified = [name for name, _, _ in control if qualifier(name, outputs)]
    if qualified:
        print("reset_tb: checked only while their event is asserted: " + " ".join(qualified))


if __name__ == "__main__":
    main()
