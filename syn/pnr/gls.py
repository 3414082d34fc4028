#!/usr/bin/env python3
"""Netlist simulation of one laid-out block inside an existing testbench."""

import argparse
import os
import pathlib
import random
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tests"))
sys.path.insert(0, str(ROOT / "syn" / "pnr"))

import tables  # noqa: E402

PLATFORM = "ihp-sg13g2"

# bench of a block, by the unit its top module belongs to: runner module and its
# arguments, each naming exactly one case
UNIT_BENCHES = (
    ("hhb_dil", "unit_dil", ["--case", "dil_stall"]),
    ("hhb_tim", "unit_front", ["--unit", "tim", "--case", "front_short"]),
    ("hhb_acq", "unit_front", ["--unit", "acq", "--case", "front_short"]),
    ("hhb_ldpc", "run", ["--case", "ldpc_short", "--build", "hub", "--jobs", "1"]),
)
TOP_BENCH = ("run", ["--case", "short_qpsk", "--build", "hub", "--jobs", "1"])

# a netlist runs several times slower than its RTL, so its wall-clock limit is
# this many times the case's
WALL_FACTOR = 6

# X reports printed in full, the rest are only counted
X_REPORTS = 20

# outputs without a valid of their own: per-slot slices checked while the
# block's slot state says the slot holds a codeword, and outputs that the shell
# leaves to the bench's bit-exact comparison, because the state that uses them
# is not on the block's ports
SLOT_CHECKS = {
    "hhb_ldpc_group": {
        "hd_data": ("GROUP_LANES", "slot_done[slot]"),
    },
}
# stream data that the parent unit reads only on some beats: checked while
# the condition holds. The filter's data is read on data beats whose side
# carries the emit or loop flag of hhb_tim (bits 2 and 1), and the first beats
# after a reset, which carry neither, leave the filter before its delay line
# holds known samples.
USED_WHEN = {
    "hhb_tim_filter": {
        "m_data": "m_valid && m_side[KIND_LSB+:3] == `HHB_KIND_DATA && (m_side[2] || m_side[1])",
    },
}
# blocks whose flops start at defined values drawn from this seed instead of X,
# as in silicon. The flow folds the synchronous reset of the drain's lane count
# into the XOR of its adder, so the flop's own output reaches both terms of the
# cell that selects 0 in reset. The cell models give X there where the logic
# gives 0, and the flop never leaves X although the RTL resets it.
RANDOM_START = {
    "hhb_dil": 1,
}

# flop and latch cells, whose state net the random start forces
STATE_CELL = re.compile(r"^\s*(sg13g2_(?:s?df|dl[hl])\w*)\s+(\\\S+|\w+)\s*\(", re.M)

UNCHECKED = {
    "hhb_ldpc_group": ("min_shift", "upd_shift", "post_data", "upd_out"),
    "hhb_acq_corr_taps": ("out_corr",),
}

PORT_LINE = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(\[[^\]]+\]\s*)?\\?([\w$]+)\s*;")


def netlist_ports(text, top):
    match = re.search(r"^module\s+%s\s*\(" % re.escape(top), text, re.M)
    if not match:
        raise SystemExit(f"gls: no module {top} in the netlist")
    end = text.index("endmodule", match.end())
    ports = []
    for line in text[match.end():end].splitlines():
        port = PORT_LINE.match(line)
        if port:
            ports.append((port.group(1), (port.group(2) or "").strip(), port.group(3)))
    if not ports:
        raise SystemExit(f"gls: no ports found in module {top}")
    return ports


def stream_valid(name, outputs):
    # data registers are not reset, so a stream's data is checked while its valid is high
    stem = name.rsplit("_", 1)[0] + "_"
    for valid in (stem + "tvalid", stem + "valid"):
        if valid in outputs and valid != name:
            return valid
    return None


def rtl_parameters(rtl_path, top):
    text = rtl_path.read_text()
    match = re.search(r"^module\s+%s\s*#\s*\((.*?)\)\s*\(" % re.escape(top), text, re.M | re.S)
    if not match:
        return []
    return re.findall(r"parameter\s+(?:integer\s+)?(\w+)\s*=\s*([^,\n]+)", match.group(1))


def rtl_ports(rtl_path, top):
    text = rtl_path.read_text()
    match = re.search(r"^module\s+%s\b(.*?)^\s*\);" % re.escape(top), text, re.M | re.S)
    if not match:
        raise SystemExit(f"gls: no port list of {top} in {rtl_path}")
    return re.findall(r"^\s*(input|output|inout)\s+(?:wire\s+|reg\s+)?(?:signed\s+)?"
                      r"(?:\[[^\]]*\]\s*)?(\w+)", match.group(1), re.M)


def bench_of(top):
    for unit, runner, arguments in UNIT_BENCHES:
        if top == unit or top.startswith(unit + "_"):
            return runner, arguments
    return TOP_BENCH


def state_cells(text):
    # hierarchical name of each flop's state net, an escaped name keeping its space
    names = []
    for _, instance in STATE_CELL.findall(text):
        if instance.startswith("\\"):
            names.append(f"u_gate.{instance} .int_fwire_IQ")
        else:
            names.append(f"u_gate.{instance}.int_fwire_IQ")
    return names


def write_wrapper(path, top, ports, parameters, slot_checks, used_when, unchecked, start_states=None):
    # the netlist runs as <top>_gate under a shell that flags X on its outputs
    # and a parameter that differs from the one the netlist was built with
    outputs = [name for direction, _, name in ports if direction == "output"]
    for name in list(slot_checks) + list(used_when) + list(unchecked):
        if name not in outputs:
            raise SystemExit(f"gls: {top} has no output {name}")
    lines = [f"module {top}"]
    if parameters:
        lines[0] += " #("
        lines.append(",\n".join(f"    parameter integer {name} = {value.strip()}"
                                for name, value in parameters))
        lines.append(")")
    lines.append("(")
    lines.append(",\n".join(f"    {direction} wire {width + ' ' if width else ''}{name}"
                            for direction, width, name in ports))
    lines.append(");")
    lines.append("")
    lines.append(f"  {top}_gate u_gate (")
    lines.append(",\n".join(f"      .{name}({name})" for _, _, name in ports))
    lines.append("  );")
    lines.append("")
    for name, value in parameters:
        lines.append(f"  initial if ({name} != {value.strip()}) "
                     f"$display(\"ERROR gls: {name} differs from the netlist's\");")
    names = [name for _, _, name in ports]
    checked = [name for name in outputs if name not in unchecked]
    if "rst_n" in names:
        in_reset = "!rst_n"
    elif "rst" in names:
        in_reset = "rst"
    elif checked:
        raise SystemExit(f"gls: {top} has no reset input, and no rule says when "
                         f"{', '.join(checked)} must be known")
    else:
        lines.append("")
        lines.append("endmodule")
        path.write_text("\n".join(lines) + "\n")
        return
    lines.append("  reg reset_done = 1'b0;")
    lines.append("  integer slot;")
    lines.append("  integer x_reports = 0;")
    lines.append(f"  always @(posedge clk) if ({in_reset}) reset_done <= 1'b1;")
    if start_states:
        # forced until the first clock edge in reset has loaded every flop
        lines.append("")
        lines.append("  initial begin")
        for name, value in start_states:
            lines.append(f"    force {name} = 1'b{value};")
        lines.append("    wait (reset_done);")
        lines.append("    @(negedge clk);")
        for name, _ in start_states:
            lines.append(f"    release {name};")
        lines.append("  end")
        lines.append("")
    lines.append("  always @(negedge clk) begin")
    lines.append(f"    if (reset_done && !({in_reset})) begin")
    for name in outputs:
        if name in unchecked:
            continue
        if name in slot_checks:
            width, condition = slot_checks[name]
            lines.append("      for (slot = 0; slot < SLOTS; slot = slot + 1)")
            lines.append(f"        if ({condition} && ^{name}[slot*{width}+:{width}] === 1'bx) begin")
            lines.append(f"          if (x_reports < {X_REPORTS}) $display(\"ERROR gls: X on {name} of slot %0d "
                         "of %m at %0t\", slot, $time);")
            lines.append("          x_reports = x_reports + 1;")
            lines.append("        end")
            continue
        valid = used_when.get(name, stream_valid(name, outputs))
        condition = f"^{name} === 1'bx" if valid is None else f"({valid}) && ^{name} === 1'bx"
        lines.append(f"      if ({condition}) begin")
        lines.append(f"        if (x_reports < {X_REPORTS}) $display(\"ERROR gls: X on {name} of %m at %0t\", "
                     "$time);")
        lines.append("        x_reports = x_reports + 1;")
        lines.append("      end")
    lines.append("    end")
    lines.append("  end")
    lines.append("")
    lines.append("  final if (x_reports > 0) $display(\"ERROR gls: %0d X reports in all\", x_reports);")
    lines.append("")
    lines.append("endmodule")
    path.write_text("\n".join(lines) + "\n")


class Tee:
    """Standard output that is also kept, to read the runner's tally."""

    def __init__(self, stream):
        self.stream = stream
        self.text = []

    def write(self, text):
        self.text.append(text)
        return self.stream.write(text)

    def flush(self):
        self.stream.flush()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", required=True)
    parser.add_argument("--run", required=True, help="layout run folder of the block")
    parser.add_argument("--build-dir", required=True)
    args = parser.parse_args()

    run_dir = pathlib.Path(args.run).resolve()
    result_dir = run_dir / "results" / PLATFORM / args.block / "base"
    netlist = result_dir / "1_2_yosys.v"
    if not netlist.is_file():
        print(f"gls: missing {netlist}", file=sys.stderr)
        return 1
    text = netlist.read_text()

    # a parent's netlist instantiates its children, which Yosys writes as black
    # boxes without a module, and the netlists of the children's own runs fill them
    child_modules = {}
    for child in tables.children(args.block):
        module = tables.top_module(child)
        child_netlist = run_dir.parent / child / "results" / PLATFORM / child / "base" / "1_2_yosys.v"
        if not child_netlist.is_file():
            print(f"gls: missing {child_netlist} of the child {child}", file=sys.stderr)
            return 1
        child_text = child_netlist.read_text()
        if re.findall(r"^module\s+(\w+)", child_text, re.M) != [module]:
            print(f"gls: expected the one module {module} in {child_netlist}", file=sys.stderr)
            return 1
        child_modules[module] = child_netlist
    modules = re.findall(r"^module\s+(\w+)", text, re.M)
    if len(modules) != 1:
        print(f"gls: expected one flat module in {netlist}, found {modules}", file=sys.stderr)
        return 1
    top = modules[0]
    for module in child_modules:
        if not re.search(r"^\s*%s\s" % re.escape(module), text, re.M):
            print(f"gls: the child {module} has no instance in {netlist}", file=sys.stderr)
            return 1
    rtl_path = ROOT / "rtl" / f"{top}.v"
    if not rtl_path.is_file():
        print(f"gls: no RTL file {rtl_path} for the netlist's module {top}", file=sys.stderr)
        return 1

    # widths are compared by the compiler, names and directions here
    ports = netlist_ports(text, top)
    netlist_names = sorted((name, direction) for direction, _, name in ports)
    rtl_names = sorted((name, direction) for direction, name in rtl_ports(rtl_path, top))
    if netlist_names != rtl_names:
        print(f"gls: ports of {netlist} differ from {rtl_path}: netlist only "
              f"{sorted(set(netlist_names) - set(rtl_names))}, RTL only "
              f"{sorted(set(rtl_names) - set(netlist_names))}", file=sys.stderr)
        return 1

    out_dir = pathlib.Path(args.build_dir).resolve()
    out_dir.mkdir(parents=True, exist_ok=True)
    gate = out_dir / f"{top}_gate.v"
    gate.write_text(re.sub(r"^module\s+%s\b" % top, f"module {top}_gate", text, count=1, flags=re.M))
    wrapper = out_dir / f"{top}_wrapper.v"
    slot_checks = SLOT_CHECKS.get(args.block, {})
    unchecked = UNCHECKED.get(args.block, ())
    start_states = None
    if args.block in RANDOM_START:
        draw = random.Random(RANDOM_START[args.block])
        start_states = [(name, draw.randint(0, 1)) for name in state_cells(text)]
        if not start_states:
            print(f"gls: no flop found in {netlist} for the random start", file=sys.stderr)
            return 1
        print(f"gls: {len(start_states)} flops start at random values, seed {RANDOM_START[args.block]}")
    write_wrapper(wrapper, top, ports, rtl_parameters(rtl_path, top), slot_checks,
                  USED_WHEN.get(args.block, {}), unchecked, start_states)
    if unchecked:
        print(f"gls: X on {', '.join(unchecked)} left to the bench's comparison")

    cells = pathlib.Path(os.environ["PDK_ROOT"]) / "ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog"
    cell_models = [cells / "sg13g2_stdcell.v", cells / "sg13g2_udp.v"]
    for model in cell_models:
        if not model.is_file():
            print(f"gls: missing cell models {model}", file=sys.stderr)
            return 1
    rtl_file = f"rtl/{top}.v"
    child_files = [f"rtl/{module}.v" for module in child_modules]
    if child_modules:
        print(f"gls: children from their own netlists, {', '.join(map(str, child_modules.values()))}")
    runner_name, runner_args = bench_of(top)
    print(f"gls: {netlist} in place of {rtl_file}, bench {runner_name} {' '.join(runner_args)}")
    runner = __import__(runner_name)
    plain_run = subprocess.run
    counts = {"builds": 0, "runs": 0}
    width_warning = re.compile(r"warning: Port \d+ \(\w+\) of module %s expects" % re.escape(top))

    def gate_level_run(command, *positional, **keywords):
        # Icarus builds only: the unit's RTL file gives way to the netlist
        if isinstance(command, list) and command and command[0] == "iverilog":
            for source in [rtl_file] + child_files:
                if source not in command:
                    raise SystemExit(f"gls: {source} is not in the bench's sources")
            command = [word for word in command if word != rtl_file and word not in child_files]
            command[1:1] = ["-gno-specify"]
            command += [str(wrapper), str(gate)] + [str(path) for path in child_modules.values()]
            command += [str(model) for model in cell_models]
            result = plain_run(command, *positional, **keywords)
            # a port of another width is only a warning to Icarus
            log = keywords.get("stdout")
            if hasattr(log, "name"):
                log.flush()
                mismatches = [line for line in pathlib.Path(log.name).read_text().splitlines()
                              if width_warning.search(line)]
                if mismatches:
                    log.write("".join(f"ERROR gls: {line}\n" for line in mismatches))
                    log.flush()
                    pathlib.Path(command[command.index("-o") + 1]).unlink(missing_ok=True)
                    return subprocess.CompletedProcess(command, 1)
            counts["builds"] += 1
            return result
        if isinstance(command, list) and command and command[0] == "vvp":
            counts["runs"] += 1
            if keywords.get("timeout") is not None:
                keywords["timeout"] *= WALL_FACTOR
        return plain_run(command, *positional, **keywords)

    # the benches start their tools through subprocess.run, whichever module holds the call
    subprocess.run = gate_level_run
    sys.argv = [runner_name, "--sim", "icarus", "--build-dir", str(out_dir)] + runner_args
    tee = Tee(sys.stdout)
    sys.stdout = tee
    try:
        status = runner.main()
    finally:
        sys.stdout = tee.stream

    # a known issue, a run left out or a build without the netlist is no pass
    tally = re.findall(r"^(\d+) passed, (\d+) failed$", "".join(tee.text), re.M)
    known = re.findall(r"^KNOWN ", "".join(tee.text), re.M)
    if (status != 0 or not tally or tally[-1] != ("1", "0") or known
            or counts["builds"] == 0 or counts["runs"] != 1):
        print(f"gls: FAIL {args.block}, {counts['builds']} netlist builds, {counts['runs']} runs")
        return 1
    print(f"gls: PASS {args.block}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
