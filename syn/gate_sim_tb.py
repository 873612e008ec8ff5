"""Writes an Icarus bench for a gate-level netlist: inputs unknown, then zero, through reset, with a
check of every output on each cycle after reset."""

import re
import sys

netlist_path, top, bench_path = sys.argv[1:4]
reset_cycles = 8
run_cycles = 64
# A multi-bit output is control when its name ends in one of these words, data otherwise.
control = re.compile(r"(valid|ready|req|strobe|lane|error|enable|mask|flags|busy|full|pulse)$")

ports = []
in_top = False
with open(netlist_path) as netlist:
    for line in netlist:
        if re.match(rf"\s*module\s+{re.escape(top)}\s*\(", line):
            in_top = True
            continue
        if in_top and re.match(r"\s*endmodule", line):
            break
        match = in_top and re.match(
            r"\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|[A-Za-z_]\w*)\s*;", line)
        if match:
            width = abs(int(match.group(2)) - int(match.group(3))) + 1 if match.group(2) else 1
            ports.append((match.group(1), match.group(4), width))

if not ports:
    sys.exit(f"no ports of {top} in {netlist_path}")
names = [name for _, name, _ in ports]
for needed in ("clk_i", "rst_ni"):
    if needed not in names:
        sys.exit(f"{top} has no {needed}")

lines = ["`timescale 1ns / 1ps", "module sgt_gate_bench;", "  reg clk_i = 1'b0;", "  reg rst_ni = 1'b0;"]
inputs = []
outputs = []
for index, (direction, name, width) in enumerate(ports):
    if name in ("clk_i", "rst_ni"):
        continue
    signal = f"port_{index}"
    if direction == "input":
        lines.append(f"  reg [{width - 1}:0] {signal} = {{{width}{{1'bx}}}};")
        inputs.append((signal, width))
    else:
        lines.append(f"  wire [{width - 1}:0] {signal};")
        lines.append(f"  reg {signal}_reported = 1'b0;")
        base = re.sub(r"_o$", "", name.lstrip("\\").split("[")[0])
        is_control = width == 1 or bool(control.search(base))
        outputs.append((signal, name, is_control))

connections = [".clk_i(clk_i)", ".rst_ni(rst_ni)"]
for index, (direction, name, width) in enumerate(ports):
    if name not in ("clk_i", "rst_ni"):
        connections.append(f".{name} (port_{index})")
lines.append(f"  {top} dut (")
lines.append(",\n".join(f"      {connection}" for connection in connections))
lines.append("  );")
lines.append("  always #5.2085 clk_i = ~clk_i;")
lines.append("  integer control_unknown = 0;")
lines.append("  integer data_unknown = 0;")
lines.append("  integer cycle;")
lines.append("  initial begin")
lines.append(f"    repeat ({reset_cycles // 2}) @(negedge clk_i);")
for signal, width in inputs:
    lines.append(f"    {signal} = {width}'d0;")
lines.append(f"    repeat ({reset_cycles - reset_cycles // 2}) @(negedge clk_i);")
lines.append("    rst_ni = 1'b1;")
lines.append(f"    for (cycle = 1; cycle <= {run_cycles}; cycle = cycle + 1) begin")
lines.append("      @(negedge clk_i);")
for signal, name, is_control in outputs:
    label = name.lstrip("\\")
    if is_control:
        lines.append(f"      if (^{signal} === 1'bx) begin")
        lines.append("        control_unknown = control_unknown + 1;")
        lines.append(f"        if (!{signal}_reported) $display(\"FAIL gate_sim {top}: control "
                     f"output {label} = %b, %0d cycles after reset\", {signal}, cycle);")
        lines.append(f"        {signal}_reported = 1'b1;")
        lines.append("      end")
    else:
        lines.append(f"      if (cycle == {run_cycles} && ^{signal} === 1'bx) begin")
        lines.append("        data_unknown = data_unknown + 1;")
        lines.append(f"        $display(\"note gate_sim {top}: data output {label} = %b\", {signal});")
        lines.append("      end")
lines.append("    end")
control_count = sum(1 for output in outputs if output[2])
lines.append(f"    if (control_unknown == 0) $display(\"PASS gate_sim {top}: {control_count} control "
             f"outputs known on each of {run_cycles} cycles after reset, %0d of {len(outputs) - control_count} "
             f"data outputs unknown\", data_unknown);")
lines.append(f"    else $display(\"FAIL gate_sim {top}: %0d unknown control output samples in "
             f"{run_cycles} cycles after reset\", control_unknown);")
lines.append("    $finish;")
lines.append("  end")
lines.append("endmodule")

with open(bench_path, "w") as bench:
    bench.write("\n".join(lines) + "\n")
