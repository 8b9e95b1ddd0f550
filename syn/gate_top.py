#!/usr/bin/env python3
"""Run one bench with the netlists of laid-out units in place of their RTL.

Each netlist is given as a path ending in <unit>/base/<file>.v, the layout
folder of make pnr, or as <unit>=<path>. Its top module is renamed
<unit>_netlist and every other module of it gets the prefix gate_<unit>__,
and a wrapper named <unit> with the RTL's own header connects it. The
wrapper packs each unpacked array port into the flat vector of the netlist,
element 0 in the top bits. The unit's RTL file and its bound checker are
left out of the build. Verilator reads the combinational ASAP7 RVT cell
models of the platform, its dff.v, the flop models of syn/gate_flops.v and
the macro models of dv/models. A two-engine test is built with TB_ONLY and
TB_NETLIST, which leaves out the receive stall probe, and runs in its CI
form. The last line is the result, and the exit status is 0 only on a pass.
"""

import argparse
import os
import pathlib
import re
import resource
import subprocess
import sys
import time

REPO = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(REPO / "dv" / "scripts"))
import run_tests  # noqa: E402

FLOPS = REPO / "syn" / "gate_flops.v"
MODELS = REPO / "dv" / "models"
IDENT = r"[A-Za-z_][A-Za-z0-9_$]*"
NAME = re.compile(rf"^(\s*module\s+|\s*)(\\\S+|{IDENT})(?=[\s(])")
NETLIST_PORT = re.compile(rf"^\s*(input|output|inout)\s*(?:\[(\d+):(\d+)\])?\s*({IDENT})\s*;")
RTL_PORT = re.compile(r"^\s*(input|output)\s+(.*?)\b([A-Za-z_]\w*)\s*(?:\[([^\]:]+)\])?\s*,?\s*$")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule",
            "supply0", "supply1", "tri"}


def fail(text):
    print(f"gate top: FAILED, {text}", flush=True)
    sys.exit(1)


def write(path, text):
    """Write a file only when its text changes, so Verilator can skip an up-to-date build."""
    if not path.exists() or path.read_text() != text:
        path.write_text(text)


def progress(text):
    print(f"gate top: {text}", flush=True)


def library():
    """Return the cell model files and the cells they define."""
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        fail("FLOW_HOME is not set")
    folder = pathlib.Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell"
    files = [path for path in sorted(folder.glob("*RVT*.v")) if "_SEQ_" not in path.name]
    files += [folder / "empty.v", folder / "dff.v", FLOPS]
    if len(files) < 4 or not all(path.exists() for path in files):
        fail(f"no ASAP7 RVT cell models in {folder}")
    cells, guards = set(), set()
    for path in files:
        text = path.read_text(errors="replace")
        cells.update(re.findall(rf"^\s*module\s+({IDENT})", text, re.M))
        guards.update(re.findall(r"^\s*`ifdef\s+(_udp_def_\w+)", text, re.M))
    return files, cells, guards


def rtl_header(unit):
    """Return the RTL file of the unit, its header text and its ports."""
    for line in (REPO / "rtl" / "gdr_engine.f").read_text().splitlines():
        path = REPO / line.strip()
        if line.strip().endswith(".sv") and path.exists():
            lines = path.read_text().splitlines()
            starts = [i for i, text in enumerate(lines) if re.match(rf"^module\s+{unit}\b", text)]
            if starts:
                break
    else:
        fail(f"no RTL module {unit} in rtl/gdr_engine.f")
    ends = [i for i in range(starts[0], len(lines)) if re.match(r"^\);", lines[i])]
    if not ends:
        fail(f"no end of the header of {unit} in {path.relative_to(REPO)}")
    header = lines[starts[0]:ends[0] + 1]
    ports = []
    for text in header:
        text = text.split("//")[0]
        if not re.match(r"^\s*(input|output|inout)\b", text):
            continue
        found = RTL_PORT.match(text)
        if not found:
            fail(f"unparsed RTL port of {unit}: '{text.strip()}'")
        direction, _, name, dim = found.groups()
        ports.append((direction, name, dim.strip() if dim else None))
    return path, "\n".join(header), ports


def netlist_ports(text, unit):
    header = re.search(rf"^\s*module\s+{re.escape(unit)}\s*\(", text, re.M)
    if not header:
        fail(f"no module {unit} in its netlist")
    body = text[header.end():text.find("endmodule", header.end())]
    ports = {}
    for line in body.splitlines():
        found = NETLIST_PORT.match(line)
        if found:
            direction, high, low, name = found.groups()
            ports[name] = (direction, 1 if high is None else abs(int(high) - int(low)) + 1)
    return ports


def rename(text, unit, out):
    """Write the netlist with its modules renamed; return the cell types it uses."""
    defined = set(re.findall(rf"^\s*module\s+(\\\S+|{IDENT})", text, re.M))
    names = {}
    for name in defined:
        if name == unit:
            names[name] = f"{unit}_netlist"
        elif name.startswith("\\"):
            names[name] = f"\\gate_{unit}__{name[1:]}"
        else:
            names[name] = f"gate_{unit}__{name}"
    used, lines = set(), []
    for line in text.splitlines(keepends=True):
        found = NAME.match(line)
        if found and found.group(2) in names:
            line = found.group(1) + names[found.group(2)] + line[found.end():]
        elif found and not found.group(1).strip() and found.group(2) not in KEYWORDS and \
                re.match(r"\s*(\\\S+|[A-Za-z_][\w$]*)\s*\(", line[found.end():]):
            used.add(found.group(2))
        lines.append(line)
    write(out, "".join(lines))
    return used - defined


def wrapper(unit, header, rtl_ports, gate_ports, out):
    """Write the module that gives the netlist the RTL's ports."""
    names = {name for _, name, _ in rtl_ports}
    if names != set(gate_ports):
        extra = sorted(set(gate_ports) - names)
        missing = sorted(names - set(gate_ports))
        fail(f"ports of {unit} differ: netlist only {extra}, RTL only {missing}")
    lines = [f"// {unit} netlist behind its RTL ports", "", header, ""]
    flat = [(direction, name, dim) for direction, name, dim in rtl_ports if dim]
    for direction, name, dim in flat:
        lines.append(f"  logic [{gate_ports[name][1] - 1}:0] {name}_flat;")
    for direction, name, dim in flat:
        element = f"$bits({name}[0])"
        lines += [f"  for (genvar i = 0; i < {dim}; i++) begin : g_{name}",
                  f"    localparam int Low = ({dim} - 1 - i) * {element};"]
        if direction == "input":
            lines.append(f"    assign {name}_flat[Low+:{element}] = {name}[i];")
        else:
            lines.append(f"    assign {name}[i] = {name}_flat[Low+:{element}];")
        lines.append("  end")
    lines += ["", f"  {unit}_netlist u_netlist ("]
    connections = [f"      .{name}({name}_flat)" if dim else f"      .{name}({name})"
                   for _, name, dim in rtl_ports]
    lines += [",\n".join(connections), "  );", ""]

    # Fail the elaboration when a width differs
    for _, name, dim in rtl_ports:
        width = gate_ports[name][1]
        total = f"$bits({name}[0]) * {dim}" if dim else f"$bits({name})"
        lines += [f"  if ({total} != {width}) begin : g_{name}_width",
                  f'    $error("{unit}: port {name} is %0d bits in the RTL and {width} in the '
                  f'netlist", {total});',
                  "  end"]
    lines += ["", "endmodule", ""]
    write(out, "\n".join(lines))


def parse_netlists(values):
    netlists = {}
    for value in values:
        unit, _, path = value.rpartition("=")
        path = pathlib.Path(path)
        if not unit:
            parts = path.resolve().parts
            if len(parts) < 3 or parts[-2] != "base":
                fail(f"cannot tell the unit of {path}; give it as <unit>={path}")
            unit = parts[-3]
        if not path.is_file():
            fail(f"no netlist {path}")
        if unit in netlists:
            fail(f"two netlists of {unit}")
        netlists[unit] = path
    return netlists


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("netlists", nargs="+", help="netlists, <unit>=<path> or .../<unit>/base/*.v")
    parser.add_argument("--bench", default="latency",
                        help="two-engine test or unit bench to run (default: latency)")
    parser.add_argument("--build", default="build/gate_top", type=pathlib.Path)
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--seed", default="1")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds of simulation")
    args = parser.parse_args()
    args.build_timeout = 3 * 3600
    os.chdir(REPO)

    # Find the bench
    units, tops = run_tests.find_benches([args.bench])
    folder = (tops or units)[args.bench]
    netlists = parse_netlists(args.netlists)
    files, cells, guards = library()
    work = args.build.resolve() / args.bench
    gates = work / "netlists"
    gates.mkdir(parents=True, exist_ok=True)

    # Rename each netlist and wrap it in the RTL's ports
    dropped, generated, used = set(), [], set()
    for unit, path in sorted(netlists.items()):
        rtl, header, rtl_ports = rtl_header(unit)
        text = path.read_text(errors="replace")
        gate_ports = netlist_ports(text, unit)
        used |= rename(text, unit, gates / f"{unit}.v")
        wrapper(unit, header, rtl_ports, gate_ports, gates / f"{unit}_wrapper.sv")
        dropped |= {rtl, REPO / "rtl" / "chk" / f"{unit}_chk.sv"}
        generated += [gates / f"{unit}.v", gates / f"{unit}_wrapper.sv"]
        progress(f"{unit}: {len(gate_ports)} ports, {sum(1 for p in rtl_ports if p[2])} "
                 f"unpacked, netlist {path}")

    # Find a model for every cell and macro
    models = []
    for cell in sorted(used - cells):
        model = MODELS / f"{cell}.sv"
        if not model.exists():
            fail(f"no model of cell {cell}")
        models.append(model)
    if models:
        models.append(MODELS / "tb_fakeregfile_model.sv")

    # Expand the bench's file list without the replaced units
    def expand(list_file):
        options = []
        for line in (REPO / list_file).read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("//"):
                continue
            if line.startswith("-f "):
                options += expand(line[3:].strip())
            elif (REPO / line).resolve() not in dropped:
                options.append(line)
        return options

    options = expand(folder / "files.f")
    if tops:
        options += ["+define+TB_ONLY", "+define+TB_NETLIST"]
    options += [f"+define+{guard}" for guard in sorted(guards)]
    options += [str(path) for path in files + models + generated]
    options += ["-Wno-TIMESCALEMOD", "-Wno-SPECIFYIGN", "-Werror-USERERROR", "--timescale",
                "1ns/1ps"]

    # Compile the model at -O0, because the -O1 compile of the part that holds a netlist takes
    # about three times as long as the Verilator front end and needs 3 GB
    options += ["-MAKEFLAGS", "OPT_FAST=-O0"]
    write(work / "files.f", "\n".join(options) + "\n")

    # Build the model
    top = "tb_top" if tops else f"tb_{args.bench}"
    progress(f"building {top} with {len(netlists)} netlists into {work}")
    start = time.monotonic()
    model = run_tests.build(top, ["-f", str(work / "files.f")], work, args.build_jobs, args)
    seconds = time.monotonic() - start
    peak = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 1024 / 1024
    if model is None:
        subprocess.run(["tail", "-20", str(work / "build.log")])
        fail(f"build of {args.bench} failed after {seconds:.0f} s, see {work / 'build.log'}")
    progress(f"built in {seconds:.0f} s{run_tests.build_split(work)}, "
             f"peak {peak:.1f} GB in one process")

    # Run the bench
    plusargs = [f"+test={args.bench}", "+ci"] if tops else []
    progress(f"running {args.bench} {' '.join(plusargs)}")
    start = time.monotonic()
    status, detail = run_tests.simulate(args.bench, folder, work, model, plusargs, args)
    seconds = time.monotonic() - start
    if status != "pass":
        if isinstance(detail, pathlib.Path) and detail.exists():
            subprocess.run(["tail", "-15", str(detail)])
        fail(f"{args.bench} {status} after {seconds:.0f} s with netlists of "
             f"{' '.join(sorted(netlists))}")
    print(f"gate top: {args.bench} passed in {seconds:.0f} s with netlists of "
          f"{' '.join(sorted(netlists))}", flush=True)


if __name__ == "__main__":
    main()
