#!/usr/bin/env python3
# Reset bench for a netlist
import argparse
import re
import sys

PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([A-Za-z_][A-Za-z0-9_$]*)\s*;")


def read_ports(netlist, top):
    ports = []
    inside = False
    with open(netlist) as text:
        for line in text:
            if not inside:
                if re.match(rf"^\s*module\s+{re.escape(top)}\b", line):
                    inside = True
                continue
            if re.match(r"^\s*endmodule\b", line):
                break
            match = PORT.match(line)
            if match:
                direction, high, low, name = match.groups()
                width = abs(int(high) - int(low)) + 1 if high is not None else 1
                ports.append((direction, name, width))
    if not inside:
        sys.exit(f"reset_bench: module {top} not found in {netlist}")
    return ports


def is_control(name):
    # Handshakes, requests and interrupts; the other outputs are payload that a valid qualifies
    return re.search(r"(valid|ready|req|ack|irq)$", name) is not None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--reset-cycles", type=int, default=16)
    parser.add_argument("--idle-cycles", type=int, default=16)
    args = parser.parse_args()

    ports = read_ports(args.netlist, args.top)
    names = {name for _, name, _ in ports}
    for needed in ("clk", "rst_n"):
        if needed not in names:
            sys.exit(f"reset_bench: {args.top} has no port {needed}")

    lines = ["// Reset from unknown state", "", "`timescale 1ns / 10ps", "", "module gate_reset_tb;", ""]
    for _, name, width in ports:
        lines.append(f"  logic [{width - 1}:0] {name};")
    lines.append("")

    # Connect every port by name
    lines.append(f"  {args.top} dut (")
    lines.append(",\n".join(f"      .{name}({name})" for _, name, _ in ports))
    lines.append("  );")
    lines.append("")

    lines.append("  int unknown_control;")
    lines.append("  int unknown_data;")
    lines.append("  int cycles_after_reset;")
    lines.append("")
    lines.append("  always #5 clk = ~clk;")
    lines.append("")

    # Count each output that is unknown once, control and data apart
    lines.append("  bit seen[string];")
    lines.append("")
    lines.append("  task automatic check_outputs();")
    for direction, name, _ in ports:
        if direction != "output":
            continue
        kind = "control" if is_control(name) else "data"
        counter = "unknown_control" if kind == "control" else "unknown_data"
        lines.append(f"    if ($isunknown({name}) && !seen.exists(\"{name}\")) begin")
        lines.append(f"      seen[\"{name}\"] = 1'b1;")
        lines.append(f"      $display(\"gate_reset: {kind} output {name} is unknown %0d cycles after reset\", cycles_after_reset);")
        lines.append(f"      {counter}++;")
        lines.append("    end")
    lines.append("  endtask")
    lines.append("")

    # Hold every input at zero through reset and the idle cycles after it
    lines.append("  initial begin")
    lines.append("    clk = 1'b0;")
    for direction, name, _ in ports:
        if direction == "input" and name not in ("clk", "rst_n"):
            lines.append(f"    {name} = '0;")

    # Show that the registers start unknown before the reset is asserted
    lines.append("    rst_n = 1'b1;")
    lines.append("    #1 unknown_control = 0;")
    for direction, name, width in ports:
        if direction == "output":
            lines.append(f"    unknown_control += int'($isunknown({name}));")
    lines.append("    $display(\"gate_reset: %0d outputs unknown before reset\", unknown_control);")
    # Assert the reset just after a rising edge, as a reset launched from a clk flop is
    lines.append("    @(posedge clk);")
    lines.append("    #1 rst_n = 1'b0;")
    lines.append(f"    $display(\"gate_reset: {args.top}, reset for {args.reset_cycles} cycles\");")
    lines.append(f"    repeat ({args.reset_cycles}) @(posedge clk);")
    lines.append("    #1 rst_n = 1'b1;")
    lines.append("    unknown_control = 0;")
    lines.append("    unknown_data = 0;")
    lines.append("    cycles_after_reset = 0;")
    lines.append("    check_outputs();")
    lines.append(f"    repeat ({args.idle_cycles}) begin")
    lines.append("      @(posedge clk);")
    lines.append("      cycles_after_reset++;")
    lines.append("      #1 check_outputs();")
    lines.append("    end")
    outputs = [port for port in ports if port[0] == "output"]
    controls = sum(1 for port in outputs if is_control(port[1]))
    lines.append(
        f"    $display(\"gate_reset: %0d of {controls} control outputs unknown, "
        f"%0d of {len(outputs) - controls} data outputs with unknown bits, over {args.idle_cycles} cycles after reset\", "
        "unknown_control, unknown_data);"
    )
    lines.append("    if (unknown_control == 0) begin")
    lines.append("      $display(\"TEST PASSED\");")
    lines.append("    end else begin")
    lines.append("      $error(\"gate_reset: control outputs unknown after reset\");")
    lines.append("    end")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")

    with open(args.out, "w") as bench:
        bench.write("\n".join(lines) + "\n")
    print(f"reset_bench: {args.top}, {len(ports)} ports, {controls} control outputs, bench in {args.out}")


if __name__ == "__main__":
    main()
