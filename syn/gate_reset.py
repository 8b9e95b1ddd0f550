#!/usr/bin/env python3
"""Check that a synthesized unit leaves reset from X with every control output known.

The testbench starts every flop and RAM word at X, holds rst_n low for
{reset} cycles with every other input at 0, releases it and then checks
that each control output is 0 or 1 in each of the {check} cycles that
follow. A control output is an output of one bit, or a wider output whose
last name word (after the last underscore) is one of:
{words}.
Wider outputs named *_req or *_grant carry the fields of a request or a
grant beside their own *_valid, so they are data. The clock is clk and the
reset rst_n. Icarus reads the netlist with the ASAP7 RVT cell models of the
platform and the macro models of dv/models.
"""

import argparse
import os
import pathlib
import re
import shutil
import subprocess
import sys

REPO = pathlib.Path(__file__).resolve().parent.parent
MODELS = REPO / "dv" / "models"
RESET_CYCLES = 16
CHECK_CYCLES = 1000
CONTROL_WORDS = ("valid", "ready", "en", "enable", "busy", "irq", "ack", "done", "full",
                 "empty", "stall", "hold")
IDENT = r"[A-Za-z_][A-Za-z0-9_$]*"
PORT = re.compile(rf"^\s*(input|output|inout)\s*(?:\[(\d+):(\d+)\])?\s*({IDENT})\s*;\s*$")
INSTANCE = re.compile(rf"^\s*({IDENT}|\\\S+)\s+({IDENT}|\\\S+)\s*\(")
MODULE = re.compile(rf"^\s*module\s+({IDENT}|\\\S+)")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule",
            "supply0", "supply1", "tri"}


def fail(text):
    print(f"reset from X: FAILED, {text}", flush=True)
    sys.exit(1)


def progress(text):
    print(f"gate_reset: {text}", flush=True)


def is_control(name, width):
    return width == 1 or name.rsplit("_", 1)[-1] in CONTROL_WORDS


def read_ports(text, unit):
    """Return [(direction, name, width)] of the unit's module, in header order."""
    header = re.search(rf"^\s*module\s+{re.escape(unit)}\s*\((.*?)\)\s*;", text, re.M | re.S)
    if not header:
        fail(f"no module {unit} in the netlist")
    names = [name.strip() for name in header.group(1).split(",")]
    body = text[header.end():text.find("endmodule", header.end())]
    declared = {}
    for line in body.splitlines():
        if not re.match(r"^\s*(input|output|inout)\b", line):
            continue
        found = PORT.match(line)
        if not found:
            fail(f"unparsed port declaration '{line.strip()}'")
        direction, high, low, name = found.groups()
        if direction == "inout":
            fail(f"inout port {name}")
        width = abs(int(high) - int(low)) + 1 if high is not None else 1
        if high is not None and int(low) != 0:
            fail(f"port {name} does not start at bit 0")
        declared[name] = (direction, name, width)
    missing = [name for name in names if name not in declared]
    if missing or not names:
        fail(f"unparsed ports: {' '.join(missing) or 'empty port list'}")
    return [declared[name] for name in names]


def cell_types(text):
    """Return the modules the netlist instantiates and those it defines."""
    used, defined = set(), set()
    for line in text.splitlines():
        found = MODULE.match(line)
        if found:
            defined.add(found.group(1))
            continue
        found = INSTANCE.match(line)
        if found and found.group(1) not in KEYWORDS:
            used.add(found.group(1))
    return used, defined


def library_files():
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        fail("FLOW_HOME is not set")
    folder = pathlib.Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell"
    files = sorted(folder.glob("*RVT*.v")) + [folder / "empty.v"]
    if not folder.is_dir() or len(files) < 2 or not (folder / "empty.v").exists():
        fail(f"no ASAP7 RVT cell models in {folder}")
    cells = set()
    for path in files:
        cells.update(re.findall(rf"^\s*module\s+({IDENT})", path.read_text(errors="replace"),
                                re.M))
    return files, cells


def write_bench(path, unit, ports, controls):
    lines = ["`timescale 1ns / 1ps", "", "module gdr_gate_reset_tb;", ""]
    lines.append("  // Inputs at 0, outputs watched")
    for direction, name, width in ports:
        vector = f"[{width - 1}:0] " if width > 1 else ""
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} {vector}{name};")
    lines += ["  integer cycle;", "  integer unknown;", ""]

    lines.append(f"  {unit} u_dut (")
    lines.append(",\n".join(f"      .{name}({name})" for _, name, _ in ports))
    lines += ["  );", ""]

    lines += ["  // Run the clock", "  initial clk = 1'b0;", "  always #1 clk = ~clk;", ""]

    lines += ["  // Hold reset, release it, then watch every control output", "  initial begin"]
    lines += [f"    {name} = '0;" for direction, name, _ in ports
              if direction == "input" and name != "clk"]
    lines += [f"    repeat ({RESET_CYCLES}) @(negedge clk);",
              "    rst_n = 1'b1;",
              '    $display("gate_reset: reset released");',
              "    unknown = 0;",
              f"    for (cycle = 1; cycle <= {CHECK_CYCLES}; cycle = cycle + 1) begin",
              "      @(negedge clk);"]
    for name in controls:
        lines.append(f'      if (^{name} === 1\'bx) begin $display("gate_reset: X %0d {name}", '
                     f"cycle); unknown = unknown + 1; end")
    lines += ["      if (cycle % 250 == 0) "
              '$display("gate_reset: cycle %0d, %0d X samples so far", cycle, unknown);',
              "    end",
              '    $display("gate_reset: done");',
              "    $finish;",
              "  end", "", "endmodule", ""]
    path.write_text("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(
        description=__doc__.format(reset=RESET_CYCLES, check=CHECK_CYCLES,
                                    words=", ".join(CONTROL_WORDS)),
        formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--unit", required=True, help="top module of the netlist")
    parser.add_argument("--netlist", required=True, type=pathlib.Path)
    parser.add_argument("--work", required=True, type=pathlib.Path, help="folder for the bench")
    args = parser.parse_args()

    # Check the tools and the netlist
    for tool in ("iverilog", "vvp"):
        if not shutil.which(tool):
            fail(f"{tool} not found")
    if not args.netlist.is_file():
        fail(f"no netlist {args.netlist}")
    text = args.netlist.read_text(errors="replace")
    library, cells = library_files()

    # Read the ports and pick the control outputs
    ports = read_ports(text, args.unit)
    inputs = {name for direction, name, _ in ports if direction == "input"}
    for name in ("clk", "rst_n"):
        if name not in inputs:
            fail(f"no input {name}")
    controls = [name for direction, name, width in ports
                if direction == "output" and is_control(name, width)]
    outputs = sum(direction == "output" for direction, _, _ in ports)
    progress(f"{args.unit}: {len(inputs)} inputs, {outputs} outputs, "
             f"{len(controls)} control outputs")
    if not controls:
        fail("no control output")

    # Find a model for every macro
    used, defined = cell_types(text)
    macros = sorted(used - defined - cells)
    models = []
    for macro in macros:
        model = MODELS / f"{macro}.sv"
        if not model.exists():
            fail(f"no model of {macro} in {MODELS.relative_to(REPO)}")
        models.append(model)
    if models:
        models.append(MODELS / "tb_fakeregfile_model.sv")
        progress(f"macros: {' '.join(macros)}")

    # Write and compile the bench
    args.work.mkdir(parents=True, exist_ok=True)
    bench = args.work / "gate_reset_tb.v"
    write_bench(bench, args.unit, ports, controls)
    compiled = args.work / "gate_reset_tb.vvp"
    command = ["iverilog", "-g2012", "-s", "gdr_gate_reset_tb", "-o", str(compiled), str(bench),
               str(args.netlist), *map(str, library), *map(str, models)]
    progress(f"compiling {bench}")
    result = subprocess.run(command, capture_output=True, text=True)
    (args.work / "compile.log").write_text(result.stdout + result.stderr)
    errors = [line for line in (result.stdout + result.stderr).splitlines()
              if "error" in line.lower() and "sorry" not in line.lower()]
    if result.returncode != 0 or errors:
        print(result.stdout + result.stderr, end="")
        fail("Icarus could not compile the bench")

    # Run it
    progress(f"running {RESET_CYCLES} reset cycles and {CHECK_CYCLES} checked cycles")
    result = subprocess.run(["vvp", "-n", str(compiled)], capture_output=True, text=True)
    (args.work / "sim.log").write_text(result.stdout + result.stderr)
    unknown = {}
    for line in result.stdout.splitlines():
        found = re.match(r"gate_reset: X (\d+) (\S+)", line)
        if found:
            unknown.setdefault(found.group(2), int(found.group(1)))
        elif line.startswith("gate_reset: cycle"):
            print(line, flush=True)
    if result.returncode != 0 or "gate_reset: done" not in result.stdout:
        print(result.stdout[-2000:] + result.stderr[-2000:], end="")
        fail("the simulation did not finish")
    if unknown:
        names = sorted(unknown, key=lambda name: (unknown[name], name))
        shown = ", ".join(f"{name} (cycle {unknown[name]})" for name in names[:20])
        more = f" and {len(names) - 20} more" if len(names) > 20 else ""
        fail(f"{len(names)} of {len(controls)} control outputs X after reset: {shown}{more}")
    print(f"reset from X: {len(controls)} control outputs known after {CHECK_CYCLES} cycles",
          flush=True)


if __name__ == "__main__":
    main()
