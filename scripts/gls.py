#!/usr/bin/env python3
"""Gate-level reset check of the unit netlists in Icarus, and top-level tests with netlists."""
import argparse
import fnmatch
import hashlib
import os
import re
import resource
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

BUILDS = {
    "ring": ("rtl/pnf_ring.f", "syn/elab_units.txt"),
    "stream": ("rtl/pnf_stream.f", "syn/elab_units_stream.txt"),
}

# parts synthesized on their own and read by their parent as black boxes
PARTS = {
    "pnf_sched": {
        "ring": ["pnf_sched_table", "pnf_sched_lun", "pnf_sched_chan", "pnf_sched_pick", "pnf_sched_event"],
        "stream": ["pnf_sched_table", "pnf_sched_chan", "pnf_sched_pick", "pnf_sched_event"],
    },
    "pnf_bch_dec_pool": {
        "ring": ["pnf_bch_dec"],
        "stream": ["pnf_bch_dec"],
    },
    "pnf_ldpc_dec_pool": {
        "ring": ["pnf_ldpc_dec"],
        "stream": ["pnf_ldpc_dec"],
    },
}
PART_PARAMS = {
    "pnf_sched_table": ["NUM_CH"],
    "pnf_sched_pick": ["NUM_CH"],
    "pnf_sched_event": ["NUM_CH"],
}

# runner and checker list of each build's top-level tests
TOP_RUNS = {
    "ring": ("dv/run_top.sh", "rtl/pnf_ring_chk.f"),
    "stream": ("dv/run_stream.sh", "rtl/pnf_stream_chk.f"),
}
TOP_TESTS = {"ring": ["smoke"], "stream": ["stream_main_path"]}

# units that need more than about 4 GB in Icarus at their build's size run smaller
REDUCED = {
    ("ring", "pnf_sched"): ["NUM_CH=4", "NUM_CE=4"],
    ("ring", "pnf_cfg"): ["NUM_CH=4"],
    ("ring", "pnf_bch_dec_pool"): ["NUM_DECODERS=1"],
    ("stream", "pnf_bch_dec_pool"): ["NUM_CH=4", "NUM_DECODERS=1"],
    ("ring", "pnf_ldpc_dec_pool"): ["NUM_DECODERS=1"],
    ("stream", "pnf_ldpc_dec_pool"): ["NUM_CH=4", "NUM_DECODERS=1"],
}

# a single LDPC decoder (about 620,000 cells) runs out of the default limit in the Icarus compile,
# so its pool gets more address space, in GB
MEMORY = {
    ("ring", "pnf_ldpc_dec_pool"): 10.0,
    ("stream", "pnf_ldpc_dec_pool"): 10.0,
}

RESET_CLOCKS = 4
PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+?)\s*;")


def read_units(path):
    units = []
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            line = line.split("#")[0].strip()
            if line:
                # a bare module name is a black box of the elaboration, which PARTS gives here
                words = line.split()
                units.append((words[0], [word for word in words[1:] if "=" in word]))
    return units


def run(command, log, env=None, limit_gb=None):
    """Run a command into a log and return its exit code, wall-clock seconds and peak memory in GB."""
    def limit():
        if limit_gb:
            size = int(limit_gb * 2**30)
            resource.setrlimit(resource.RLIMIT_AS, (size, size))

    start = time.time()
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, env=env,
                                   preexec_fn=limit)
        _, status, usage = os.wait4(process.pid, 0)
    return os.waitstatus_to_exitcode(status), time.time() - start, usage.ru_maxrss / 2**20


def synthesize(module, params, filelist, folder, reuse, blackboxes=()):
    netlist = os.path.join(folder, module + ".v")
    if reuse and os.path.exists(os.path.join(folder, "summary.txt")):
        return True, 0.0
    env = dict(os.environ, TMPDIR="/tmp", SYN_TIMING="0", SYN_DIR=folder, SYN_PARAMS=" ".join(params),
               SYN_ABC_FAST="1", SYN_BLACKBOX=" ".join(blackboxes))
    code, seconds, _ = run(["bash", "syn/syn_unit.sh", module, filelist], folder + ".synlog", env)
    if code != 0 or not os.path.exists(netlist):
        print(f"{module}: synthesis failed, see {folder}.synlog")
        return False, seconds
    return True, seconds


def available_gb():
    with open("/proc/meminfo") as handle:
        for line in handle:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) / 2**20
    return 0.0


def summary_value(folder, key):
    with open(os.path.join(folder, "summary.txt")) as handle:
        for line in handle:
            if line.startswith(key + ":"):
                return line.split(":", 1)[1].strip()
    return ""


def instance_count(folder, part):
    with open(os.path.join(folder, "stat.txt")) as handle:
        for line in handle:
            words = line.split()
            if words and words[-1] == part and words[0].isdigit():
                return int(words[0])
    return 0


def read_ports(netlist, module):
    ports = []
    inside = False
    with open(netlist) as handle:
        for line in handle:
            if line.startswith("module "):
                inside = line.split()[1].split("(")[0] == module
            elif inside and line.startswith("endmodule"):
                break
            elif inside:
                match = PORT.match(line)
                if match:
                    width = 1 if match.group(2) is None else int(match.group(2)) - int(match.group(3)) + 1
                    ports.append((match.group(1), match.group(4), width))
    return ports


def read_rules(path):
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#")[0].strip()
            if not line:
                continue
            words = line.split()
            if words[0] not in ("hold", "check", "payload", "skip") or len(words) < 2:
                raise SystemExit(f"{path}:{number}: unknown rule")
            if words[0] in ("hold", "payload") and len(words) != 3:
                raise SystemExit(f"{path}:{number}: {words[0]} takes a name and a value")
            if words[0] == "skip" and len(words) < 3:
                raise SystemExit(f"{path}:{number}: skip needs a reason")
            rules.append(words)
    return rules


def classify(ports, rules):
    """Match every port to the first rule of its direction; an output without a rule is an error."""
    holds, checks, payloads, skips, missing = {}, [], [], [], []
    for direction, name, width in ports:
        if name in ("clk", "rst_n"):
            continue
        rule = None
        for words in rules:
            kinds = ("hold",) if direction == "input" else ("check", "payload", "skip")
            if words[0] in kinds and fnmatch.fnmatchcase(name, words[1]):
                rule = words
                break
        if direction == "input":
            holds[name] = rule[2] if rule else "x"
        elif rule is None:
            missing.append(name)
        elif rule[0] == "check":
            checks.append(name)
        elif rule[0] == "payload":
            payloads.append((name, rule[2]))
        else:
            skips.append(name)
    return holds, checks, payloads, skips, missing


def ram_shims(folders):
    text = []
    seen = set()
    for folder in folders:
        path = os.path.join(folder, "blackboxes.txt")
        if not os.path.exists(path):
            continue
        with open(path) as handle:
            for line in handle:
                macro = line.split()[0]
                if macro in seen:
                    continue
                seen.add(macro)
                base, shape = macro.rsplit("_", 1)
                depth, width = (int(value) for value in shape.split("x"))
                if base == "pnf_ram_1p":
                    names = ["clk", "ram_en", "ram_we", "ram_addr", "ram_wdata", "ram_rdata"]
                else:
                    names = ["clk", "ram_we", "ram_waddr", "ram_wdata", "ram_re", "ram_raddr", "ram_rdata"]
                address = max(1, (depth - 1).bit_length())
                text.append(f"module {macro} ({', '.join(names)});")
                for name in names:
                    direction = "output" if name == "ram_rdata" else "input"
                    bits = width if name in ("ram_wdata", "ram_rdata") else address if "addr" in name else 1
                    text.append(f"  {direction} [{bits - 1}:0] {name};")
                text.append(f"  {base} #(.DEPTH({depth}), .WIDTH({width})) u_ram (")
                text.append(",\n".join(f"    .{name}({name})" for name in names))
                text.append("  );")
                text.append("endmodule\n")
    return "\n".join(text)


def testbench(module, ports, holds, checks, payloads, clocks):
    widths = {name: width for _, name, width in ports}
    lines = ["`timescale 1ns/10ps", "module tb_gls;", "  reg clk = 1'b0;", "  reg rst_n = 1'b0;",
             "  integer clock = 0;", "  integer faults = 0;"]
    for direction, name, width in ports:
        if name in ("clk", "rst_n"):
            continue
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} [{width - 1}:0] {name};")
    lines.append("")
    lines.append(f"  {module} dut (")
    lines.append(",\n".join(f"    .{name}({name})" for _, name, _ in ports))
    lines.append("  );")
    lines.append("")
    lines.append("  always #5 clk = ~clk;")
    lines.append("")
    lines.append("  initial begin")
    for name, value in holds.items():
        if value in ("0", "1", "x"):
            value = f"{{{widths[name]}{{1'b{value}}}}}"
        lines.append(f"    {name} = {value};")
    lines.append(f"    repeat ({RESET_CLOCKS}) @(negedge clk);")
    lines.append("    rst_n = 1'b1;")
    lines.append(f"    repeat ({clocks}) begin")
    lines.append("      @(negedge clk);")
    lines.append("      clock = clock + 1;")
    for name in checks:
        lines.append(f"      if (^{name} === 1'bx) begin")
        lines.append(f"        $display(\"X %0d {name} %b\", clock, {name});")
        lines.append("        faults = faults + 1;")
        lines.append("      end")
    for name, valid in payloads:
        lines.append(f"      if ({valid} !== 1'b0 && ^{name} === 1'bx) begin")
        lines.append(f"        $display(\"X %0d {name} %b\", clock, {name});")
        lines.append("        faults = faults + 1;")
        lines.append("      end")
    lines.append("    end")
    lines.append(f"    $display(\"CHECKED {len(checks)} outputs, {len(payloads)} payloads, %0d clocks, %0d faults\", clock, faults);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def cell_models():
    folder = os.path.join(os.environ["FLOW_HOME"], "platforms/asap7/verilog/stdcell")
    models = sorted(os.path.join(folder, name) for name in os.listdir(folder) if "_RVT_" in name)
    return models + [os.path.join(folder, "empty.v")]


def unit_netlists(build_name, unit, params, folder, args):
    """Synthesize the unit and its parts, and return the part folders and netlists, or None on a failure."""
    filelist, _ = BUILDS[build_name]
    base = os.path.join(args.build, build_name)
    os.makedirs(base, exist_ok=True)
    seconds = 0.0
    part_folders = []
    netlists = []
    # with four CEs half of the scheduler's LUN slots are disabled, so its LUN logic is synthesized inside it
    parts = PARTS.get(unit, {}).get("stream" if "NUM_CE=4" in params else build_name, [])
    for part in parts:
        wanted = [param for param in params if param.split("=")[0] in PART_PARAMS.get(part, [])]
        # a part without parameters of its own serves both builds
        part_folder = os.path.join(base if wanted else os.path.join(args.build, "shared"), part)
        os.makedirs(os.path.dirname(part_folder), exist_ok=True)
        ok, part_seconds = synthesize(part, wanted, filelist, part_folder, args.reuse)
        seconds += part_seconds
        if not ok:
            return None, seconds
        part_folders.append(part_folder)
        netlists.append(os.path.join(part_folder, part + ".v"))
    ok, unit_seconds = synthesize(unit, params, filelist, folder, args.reuse, parts)
    seconds += unit_seconds
    if not ok:
        return None, seconds
    netlists.append(os.path.join(folder, unit + ".v"))
    return (part_folders, netlists), seconds


def check_unit(build_name, unit, params, args):
    folder = os.path.join(args.build, build_name, unit)
    result, synth_seconds = unit_netlists(build_name, unit, params, folder, args)
    if result is None:
        return [build_name, unit, " ".join(params) or "-", "-", "-", "-", "FAIL synthesis",
                f"{synth_seconds:.0f}", "-", "-"]
    part_folders, netlists = result
    netlist = netlists[-1]

    cells = int(summary_value(folder, "cells"))
    for part_folder in part_folders:
        count = instance_count(folder, os.path.basename(part_folder))
        cells += count * (int(summary_value(part_folder, "cells")) - 1)

    ports = read_ports(netlist, unit)
    rules = read_rules(os.path.join(ROOT, "syn", "gls", unit + ".txt"))
    holds, checks, payloads, skips, missing = classify(ports, rules)
    if missing:
        print(f"{build_name} {unit}: outputs without a rule: {' '.join(missing)}")
        return [build_name, unit, " ".join(params) or "-", str(cells), "-", "-", "FAIL list",
                f"{synth_seconds:.0f}", "-", "-"]

    sim = os.path.join(folder, "gls")
    os.makedirs(sim, exist_ok=True)
    with open(os.path.join(sim, "tb_gls.v"), "w") as handle:
        handle.write(testbench(unit, ports, holds, checks, payloads, args.clocks))
    with open(os.path.join(sim, "rams.v"), "w") as handle:
        handle.write(ram_shims([folder] + part_folders))
    sources = [os.path.join(sim, "tb_gls.v"), os.path.join(sim, "rams.v"),
               os.path.join(ROOT, "rtl/common/pnf_ram_1p.sv"), os.path.join(ROOT, "rtl/common/pnf_ram_1r1w.sv")]
    sources += netlists + cell_models()
    # the cell models' timing checks are left out, because Icarus cannot read some of them
    # the machine is shared, so a large compile waits for memory instead of pushing others out
    memory = max(args.memory, MEMORY.get((build_name, unit), 0.0))
    while available_gb() < memory + 2:
        time.sleep(30)
    code, compile_seconds, compile_gb = run(
        ["iverilog", "-g2012", "-s", "tb_gls", "-o", os.path.join(sim, "tb_gls.vvp")] + sources,
        os.path.join(sim, "compile.log"), limit_gb=memory)
    if code != 0:
        print(f"{build_name} {unit}: Icarus compile failed, see {sim}/compile.log")
        return [build_name, unit, " ".join(params) or "-", str(cells), "-", "-", "FAIL compile",
                f"{synth_seconds:.0f}", f"{compile_seconds:.0f}", f"{compile_gb:.1f}"]
    code, run_seconds, run_gb = run(["vvp", "-n", os.path.join(sim, "tb_gls.vvp")], os.path.join(sim, "run.log"),
                                    limit_gb=memory)
    with open(os.path.join(sim, "run.log")) as handle:
        log = handle.read()
    summary = re.search(r"CHECKED (\d+) outputs, (\d+) payloads, (\d+) clocks, (\d+) faults", log)
    if code != 0 or summary is None:
        verdict = "FAIL run"
    elif int(summary.group(4)) > 0:
        verdict = "FAIL X"
        first = {}
        for line in log.splitlines():
            if line.startswith("X "):
                _, clock, name, _ = line.split(" ", 3)
                first.setdefault(name, clock)
        for name, clock in first.items():
            print(f"{build_name} {unit}: {name} unknown from clock {clock}")
    else:
        verdict = "PASS"
    checked = f"{len(checks)}+{len(payloads)}"
    return [build_name, unit, " ".join(params) or "-", str(cells), str(args.clocks), checked, verdict,
            f"{synth_seconds:.0f}", f"{compile_seconds + run_seconds:.0f}", f"{max(compile_gb, run_gb):.1f}"]


BRACE = re.compile(r"[{}]")
LIBERTY_CELL = re.compile(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)\s*\{", re.M)
LIBERTY_GROUP = re.compile(r"\b(pin|ff|latch)\s*\(\s*\"?([\w,\s]+?)\"?\s*\)\s*\{")
FUNCTION_TOKEN = re.compile(r"\s*(?:(\w+)|(.))")
OPERATORS = {"!": "~", "*": " & ", "&": " & ", "+": " | ", "|": " | ", "^": " ^ ", "(": "(", ")": ")"}
CELL_HEADER = re.compile(r"^\s*(\w+)\s+(\\\S+ |\S+)\s*\($")
CELL_PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?$")


def group_end(text, start):
    depth = 1
    for match in BRACE.finditer(text, start):
        depth += 1 if match.group() == "{" else -1
        if depth == 0:
            return match.start()
    raise ValueError("unbalanced braces in a Liberty file")


def attribute(body, name):
    match = re.search(rf"(?<![\w.])\b{name}\s*:\s*\"?([^\";]*)\"?\s*;", body)
    return match.group(1).strip() if match else None


def liberty_cells(paths):
    """Input pins, output functions and flip-flop of every cell in the Liberty files."""
    cells = {}
    for path in paths:
        with open(path) as handle:
            text = handle.read()
        position = 0
        while True:
            match = LIBERTY_CELL.search(text, position)
            if not match:
                break
            position = group_end(text, match.end())
            body = text[match.end():position]
            cell = {"inputs": [], "outputs": {}, "ff": None, "latch": False}
            inner = 0
            while True:
                group = LIBERTY_GROUP.search(body, inner)
                if not group:
                    break
                inner = group_end(body, group.end())
                content = body[group.end():inner]
                kind, name = group.groups()
                if kind == "pin":
                    # the pin's own attributes, without its timing and power groups
                    while "{" in content:
                        content = re.sub(r"\{[^{}]*\}", "", content)
                    direction = attribute(content, "direction")
                    if direction == "input":
                        cell["inputs"].append(name)
                    elif direction == "output":
                        cell["outputs"][name] = attribute(content, "function")
                elif kind == "ff":
                    cell["ff"] = {"state": name.split(",")[0].strip(),
                                  "clocked_on": attribute(content, "clocked_on"),
                                  "next_state": attribute(content, "next_state"),
                                  "clear": attribute(content, "clear"),
                                  "preset": attribute(content, "preset")}
                else:
                    cell["latch"] = True
            cells[match.group(1)] = cell
    return cells


def expression(function, values):
    """A Liberty function as a Verilog expression of the nets on the cell's pins."""
    out = []
    operand = False
    for name, symbol in FUNCTION_TOKEN.findall(function.strip()):
        if name:
            if operand:
                raise ValueError(f"implicit and in {function}")
            out.append("1'b" + name if name in ("0", "1") else "(" + values[name] + ")")
            operand = True
        elif symbol:
            if symbol not in OPERATORS or (symbol == "(" and operand):
                raise ValueError(f"cannot translate {function}")
            operand = symbol == ")"
            out.append(OPERATORS[symbol])
    return "".join(out)


def read_instances(text, cells):
    """The netlist's lines, with every standard cell instance as (cell, instance, pins)."""
    lines = text.split("\n")
    items = []
    index = 0
    while index < len(lines):
        header = CELL_HEADER.match(lines[index])
        if not header or header.group(1) not in cells:
            items.append(lines[index])
            index += 1
            continue
        pins = {}
        index += 1
        while not lines[index].strip().startswith(");"):
            pin = CELL_PIN.match(lines[index])
            if pin is None:
                raise ValueError(f"cannot read {lines[index]}")
            if pin.group(2).strip():
                pins[pin.group(1)] = pin.group(2)
            index += 1
        index += 1
        items.append((header.group(1), header.group(2), pins))
    return items


def flop_controls(cell, pins, constants):
    """The asynchronous clear and preset of a flip-flop that are not tied off."""
    controls = []
    for kind in ("clear", "preset"):
        function = cell["ff"][kind]
        if not function:
            continue
        match = re.fullmatch(r"\s*(!?)\s*(\w+)\s*", function)
        if not match:
            raise ValueError(f"cannot translate {function}")
        net = pins.get(match.group(2), "1'bx").strip()
        low = match.group(1) == "!"
        level = constants.get(net, net[-1] if net.startswith("1'") else None)
        if level is None:
            controls.append((kind, net, low))
        elif level != ("1" if low else "0"):
            raise ValueError(f"{kind} of a flip-flop is tied active")
    return tuple(controls)


def flop_blocks(groups):
    """Declarations and always blocks of the flip-flops of one module."""
    declarations, blocks = [], []
    for (edge, clock, controls), group in groups.items():
        name, width = group["name"], len(group["next"])
        declarations.append(f"  reg [{width - 1}:0] {name};")
        events = [f"{edge} {clock}"] + [f"{'negedge' if low else 'posedge'} {net}" for _, net, low in controls]
        blocks.append(f"  always @({' or '.join(events)})")
        prefix = "    "
        # a clear and a preset at once leave the state at 0, as clear_preset_var1 gives
        for kind, net, low in sorted(controls):
            condition = f"!({net})" if low else f"({net})"
            blocks.append(f"{prefix}if ({condition}) {name} <= {{{width}{{1'b{0 if kind == 'clear' else 1}}}}};")
            prefix = "    else "
        blocks.append(f"{prefix}begin")
        blocks += [f"      {name}[{bit}] <= {value};" for bit, value in enumerate(group["next"])]
        blocks.append("    end")
    return declarations, blocks


def simulation_netlist(text, cells):
    """Replace each standard cell by an assignment of its Liberty function, and the flip-flops by registers.

    The flip-flops of a module that share a clock, clear and preset are one vector in one always block,
    because Verilator handles a few wide registers much faster than a hundred thousand small ones.
    """
    items = read_instances(text, cells)
    constants = {}
    for item in items:
        if isinstance(item, tuple) and not cells[item[0]]["inputs"]:
            for output, function in cells[item[0]]["outputs"].items():
                if output in item[2] and function in ("0", "1"):
                    constants[item[2][output].strip()] = function

    out = []
    groups = {}
    first = None
    for item in items:
        if isinstance(item, str):
            if item.startswith("endmodule"):
                declarations, blocks = flop_blocks(groups)
                out += blocks
                if first is not None:
                    out[first:first] = declarations
                groups, first = {}, None
            out.append(item)
            continue
        kind, instance, pins = item
        cell = cells[kind]
        if cell["latch"]:
            raise ValueError(f"latch {instance} has no model")
        if first is None:
            first = len(out)
        values = {name: pins.get(name, "1'bx") for name in cell["inputs"]}
        if cell["ff"]:
            clock = cell["ff"]["clocked_on"]
            edge = "negedge" if clock.startswith("!") else "posedge"
            key = (edge, pins[clock.lstrip("!").strip()], flop_controls(cell, pins, constants))
            group = groups.setdefault(key, {"name": f"flop_group_{len(groups)}", "next": []})
            values[cell["ff"]["state"]] = f"{group['name']}[{len(group['next'])}]"
            group["next"].append(expression(cell["ff"]["next_state"], values))
        for output, function in cell["outputs"].items():
            if output in pins and function:
                out.append(f"  assign {pins[output]} = {expression(function, values)};")
    return "\n".join(out)


def sim_netlist(unit, folder, netlists, out, cells):
    """The unit's netlist and those of its parts with the cells as assignments, for Verilator."""
    text = []
    for netlist in netlists:
        with open(netlist) as handle:
            text.append(simulation_netlist(handle.read(), cells))
    text = "\n".join(text)

    # the netlist takes the parameters that pnf_core passes, which were fixed at synthesis
    source = subprocess.run(["grep", "-rl", "--include=*.sv", rf"^module {unit}\b", os.path.join(ROOT, "rtl")],
                            capture_output=True, text=True).stdout.split()
    with open(source[0]) as handle:
        header = handle.read().split(f"module {unit}", 1)[1].split(") (", 1)[0]
    names = re.findall(r"^\s*parameter\s+(?:[\w:]+\s+)*(\w+)\s*=", header, re.M)
    start = text.index(f"module {unit}(")
    end = text.index(");", start) + 2
    text = text[:end] + "".join(f"\n  parameter {name} = 0;" for name in names) + text[end:]
    with open(out, "w") as handle:
        handle.write(text + "\n")


def read_runs(path):
    """Top-level runs as (name, build, tests, units), one a line: NAME BUILD TEST,TEST... UNIT..."""
    runs = []
    with open(os.path.join(ROOT, path)) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#")[0].split()
            if not words:
                continue
            if len(words) < 4 or words[1] not in BUILDS:
                raise SystemExit(f"{path}:{number}: expected NAME BUILD TESTS UNIT...")
            runs.append((words[0], words[1], words[2].split(","), words[3:]))
    return runs


def top_test(build_name, units, tests, args, name=None):
    """Build the chip with the named units as netlists and run the given tests.

    A unit is built at the build's own size unless its name carries parameters (UNIT:NAME=VALUE,...).
    """
    filelist, unit_list = BUILDS[build_name]
    runner, checker_list = TOP_RUNS[build_name]
    sizes = dict(read_units(unit_list))
    folder = os.path.join(args.build, name or ("top" if build_name == "ring" else "top_" + build_name))
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(ROOT, filelist)) as handle:
        rtl = [line.strip() for line in handle if line.strip()]
    with open(os.path.join(ROOT, checker_list)) as handle:
        checkers = [line.strip() for line in handle if line.strip()]
    ram_folders = []
    netlists = []
    covers = []
    cells = None
    for spec in units:
        # UNIT:NAME=VALUE,... builds the unit with those parameters over the build's own, which must
        # leave its ports unchanged
        unit, _, given = spec.partition(":")
        if unit not in sizes:
            print(f"top: {unit} is not a unit of the {build_name} build")
            return 1
        params = dict(param.split("=", 1) for param in sizes[unit])
        params.update(param.split("=", 1) for param in given.split(",") if param)
        params = [f"{key}={value}" for key, value in params.items()]
        # the reset check runs some units smaller, so the chip gets a netlist of its own size
        unit_folder = os.path.join(args.build, build_name, unit)
        if given:
            unit_folder += "_" + "_".join(param.replace("=", "") for param in given.split(",") if param)
        elif (build_name, unit) in REDUCED:
            unit_folder += "_full"
        result, _ = unit_netlists(build_name, unit, params, unit_folder, args)
        if result is None:
            return 1
        part_folders, unit_netlist_files = result
        if cells is None:
            lib_folder = os.path.join(unit_folder, "lib")
            cells = liberty_cells(sorted(os.path.join(lib_folder, name) for name in os.listdir(lib_folder)
                                         if name != "rams.lib"))
        out = os.path.join(folder, unit + ".v")
        sim_netlist(unit, unit_folder, unit_netlist_files, out, cells)
        netlists.append(out)
        ram_folders += [unit_folder] + part_folders
        modules = [unit] + [os.path.basename(part) for part in part_folders]
        rtl = [path for path in rtl if os.path.basename(path) not in {name + ".sv" for name in modules}]
        # a checker bound into a netlist module reads signals that the netlist no longer has, and one
        # bound into a module inside the unit binds nothing
        kept = []
        for path in checkers:
            with open(os.path.join(ROOT, path)) as handle:
                text = handle.read()
            if not any(re.search(rf"^bind\s+{name}\s", text, re.M) for name in modules):
                kept.append(path)
        checkers = kept
        for path in sorted(os.listdir(os.path.join(ROOT, "dv/tb"))):
            if path.endswith("_cover.sv"):
                with open(os.path.join(ROOT, "dv/tb", path)) as handle:
                    text = handle.read()
                if any(re.search(rf"^bind\s+{name}\s", text, re.M) for name in modules):
                    covers.append(path[:-3])
    with open(os.path.join(folder, "rams.v"), "w") as handle:
        handle.write(ram_shims(ram_folders))
    with open(os.path.join(folder, "rtl.f"), "w") as handle:
        handle.write("\n".join([os.path.join(ROOT, path) for path in rtl] + netlists + [os.path.join(folder, "rams.v")]) + "\n")
    with open(os.path.join(folder, "chk.f"), "w") as handle:
        handle.write("\n".join(os.path.join(ROOT, path) for path in checkers) + "\n")
    env = dict(os.environ, PNF_RTL_F=os.path.join(folder, "rtl.f"), PNF_CHK_F=os.path.join(folder, "chk.f"),
               PNF_COVER_SKIP=" ".join(covers), PNF_BUILD_JOBS=os.environ.get("PNF_BUILD_JOBS", "2"),
               PNF_OPT_FAST=os.environ.get("PNF_OPT_FAST", "-O0"), PNF_TIME_SCALE=os.environ.get("PNF_TIME_SCALE", "4"))
    # the build stamp of the runner does not cover the netlists, so a change of theirs removes it
    digest = hashlib.sha256()
    for path in netlists + [os.path.join(folder, "rams.v")]:
        with open(path, "rb") as handle:
            digest.update(handle.read())
    digest_path = os.path.join(folder, "netlists.sha256")
    previous = open(digest_path).read() if os.path.exists(digest_path) else ""
    stamp = os.path.join(folder, "run", "obj", "stamp")
    if previous != digest.hexdigest() and os.path.exists(stamp):
        os.remove(stamp)
    with open(digest_path, "w") as handle:
        handle.write(digest.hexdigest())
    log_path = os.path.join(folder, "tests.log")
    while available_gb() < args.top_memory:
        time.sleep(30)
    mode = ["--build-only"] if args.build_only else []
    code, seconds, peak_gb = run(["bash", runner] + mode + [os.path.join(folder, "run")] + tests, log_path, env,
                                 limit_gb=args.top_memory)
    with open(log_path) as handle:
        log = handle.read()
    print(log.strip())
    print(f"top: {' '.join(tests)} in the {build_name} build with {' '.join(units)} as netlists, "
          f"{seconds:.0f} s, peak {peak_gb:.1f} GB")
    return code


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/gls")
    parser.add_argument("--clocks", type=int, default=16, help="clocks checked after the release of reset")
    parser.add_argument("--reuse", action="store_true", help="keep netlists of an earlier run")
    parser.add_argument("--memory", type=float, default=3.8, help="address space limit of each Icarus run in GB")
    parser.add_argument("--top", nargs="+", metavar="UNIT",
                        help="run top-level tests with these units as netlists")
    parser.add_argument("--top-build", choices=sorted(BUILDS), default="ring", help="build of the top-level tests")
    parser.add_argument("--tests", nargs="+", metavar="TEST",
                        help="top-level tests, smoke or stream_main_path by default")
    parser.add_argument("units", nargs="*", help="BUILD or BUILD:UNIT, every unit of both builds by default")
    parser.add_argument("--runs", metavar="FILE", help="top-level runs, one a line: NAME BUILD TESTS UNIT...")
    parser.add_argument("--build-only", action="store_true",
                        help="build the chip of --top or --runs and run no test")
    parser.add_argument("--top-memory", type=float, default=8.0,
                        help="address space limit of each process of a top-level build and run in GB")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    if args.top:
        return top_test(args.top_build, args.top, args.tests or TOP_TESTS[args.top_build], args)
    if args.runs:
        failed = []
        for name, build_name, tests, units in read_runs(args.runs):
            print(f"top: run {name}", flush=True)
            if top_test(build_name, units, tests, args, name) != 0:
                failed.append(name)
        print(f"top: {len(failed)} of the runs failed{': ' + ' '.join(failed) if failed else ''}")
        return 1 if failed else 0

    selected = []
    for build_name, (_, unit_list) in BUILDS.items():
        for unit, params in read_units(unit_list):
            wanted = not args.units or build_name in args.units or f"{build_name}:{unit}" in args.units
            if wanted:
                selected.append((build_name, unit, REDUCED.get((build_name, unit), params)))
    if not selected:
        raise SystemExit("no unit selected")

    rows = [["build", "unit", "parameters", "cells", "clocks", "checked", "result", "synth_s", "sim_s", "sim_gb"]]
    for build_name, unit, params in selected:
        rows.append(check_unit(build_name, unit, params, args))
        print(" ".join(rows[-1]), flush=True)
    widths = [max(len(row[column]) for row in rows) for column in range(len(rows[0]))]
    table = "\n".join("  ".join(value.ljust(width) for value, width in zip(row, widths)) for row in rows)
    with open(os.path.join(args.build, "results.txt"), "w") as handle:
        handle.write(table + "\n")
    print(table)
    passed = sum(row[6] == "PASS" for row in rows[1:])
    print(f"{passed} passed, {len(rows) - 1 - passed} failed")
    return 0 if passed == len(rows) - 1 else 1


if __name__ == "__main__":
    sys.exit(main())
