#!/usr/bin/env python3
# synth_report.py OUT_DIR TOP FILE_LIST STDCELL_LIB MACRO_LIB..: summary.txt of one gatesyn run
import json
import os
import re
import subprocess
import sys
from collections import Counter, defaultdict
from pathlib import Path

COPIES = ("copy0_q", "copy1_q", "copy2_q")
CORE = "ptd_link_fsm_core"
PATH_ROWS = 20
errors = []


def read_liberty(path, cells, tie_high, dly_pins, pins=None):
    text = Path(path).read_text()
    for chunk in re.split(r"\n\s*cell\s*\(", text)[1:]:
        name = re.match(r'\s*"?([\w$]+)"?\s*\)', chunk)
        area = re.search(r"\n\s*area\s*:\s*([\d.eE+-]+)", chunk)
        if not name or not area:
            errors.append(f"liberty {path}: cell without name or area")
            continue
        sequential = re.search(r"\n\s*(ff|latch)\s*\(", chunk) is not None
        cells[name.group(1)] = (float(area.group(1)), sequential)
        if pins is not None:
            # direction of every pin, and the pins named by an asynchronous clear or preset
            directions = {}
            for piece in re.split(r"\n\s*pin\s*\(", chunk)[1:]:
                pin = re.match(r'\s*"?(\w+)"?\s*\)', piece)
                direction = re.search(r'\n\s*direction\s*:\s*"?(\w+)"?', piece)
                if pin and direction:
                    directions[pin.group(1)] = direction.group(1)
            asynchronous = set()
            for expression in re.findall(r'\n\s*(?:clear|preset)\s*:\s*"([^"]*)"', chunk):
                asynchronous.update(re.findall(r"\w+", expression))
            pins[name.group(1)] = (directions, asynchronous & set(directions))
        for pin in re.findall(r'pin\s*\(\s*"?(\w+)"?\s*\)\s*\{[^{}]*function\s*:\s*"1"', chunk):
            tie_high.add((name.group(1), pin))
        dly_pins[name.group(1)] = set(re.findall(r'pin\s*\(\s*"?(\w+_DLY)"?\s*\)', chunk))


def read_netlist(text):
    modules = {}
    current = None
    for line in text.splitlines():
        head = re.match(r"\s*module\s+([\w$]+)\s*\(", line)
        if head:
            current = modules.setdefault(head.group(1), [])
            continue
        if re.match(r"\s*endmodule\b", line):
            current = None
            continue
        inst = re.match(r"\s*([\w$]+)\s+(\\\S+|[\w$]+)\s*\($", line)
        if inst and current is not None:
            current.append((inst.group(1), inst.group(2).lstrip("\\")))
    return modules


def flatten(modules, module, prefix, cells, out):
    for kind, name in modules[module]:
        if kind in modules:
            flatten(modules, kind, f"{prefix}{name}.", cells, out)
        elif kind in cells:
            out.append((kind, prefix + name))
        else:
            errors.append(f"netlist: cell {kind} of {prefix}{name} is in no library")


def rtl_voted(top, file_list, ast):
    # copy registers with their widths, and the voting cores, as slang elaborates the RTL
    subprocess.run(["slang", "-q", "--top", top, "-f", file_list, "-DPTD_SRAM_MACROS",
                    "--ignore-unknown-modules", "--ast-json-detailed-types",
                    "--ast-json", str(ast)], check=True)
    root = json.loads(ast.read_text())
    by_addr = {}

    def index(node):
        if isinstance(node, dict):
            if "addr" in node:
                by_addr.setdefault(node["addr"], node)
            for value in node.values():
                index(value)
        elif isinstance(node, list):
            for value in node:
                index(value)

    index(root)

    def resolve(ref):
        return by_addr[int(ref.split()[0])] if isinstance(ref, str) else ref

    def width(ref):
        node = resolve(ref)
        kind = node["kind"]
        if kind == "ScalarType":
            return 1
        if kind == "TypeAlias":
            return width(node["target"])
        if kind == "EnumType":
            return width(node["baseType"])
        if kind == "PackedArrayType":
            high, low = map(int, re.fullmatch(r"\[(-?\d+):(-?\d+)\]", node["range"]).groups())
            return (abs(high - low) + 1) * width(node["elementType"])
        if kind == "PackedStructType":
            return sum(width(m["type"]) for m in node["members"] if m["kind"] == "Field")
        raise ValueError(f"type {kind} of a copy register")

    copies, cores = {}, []

    def walk(members, path):
        for node in members:
            kind, name = node.get("kind"), node.get("name", "")
            if kind == "Instance":
                body = resolve(node["body"])
                if body["name"] == CORE:
                    cores.append(".".join(path + [name]))
                walk(body.get("members", []), path + [name])
            elif kind == "InstanceArray":
                errors.append(f"rtl: instance array {'.'.join(path + [name])} is not followed")
            elif kind == "GenerateBlockArray":
                genvar = next(m["name"] for m in node["members"] if m["kind"] == "Genvar")
                for block in node["members"]:
                    if block["kind"] == "GenerateBlock" and not block.get("isUninstantiated"):
                        index_value = next(m["value"] for m in block["members"]
                                           if m["kind"] == "Parameter" and m["name"] == genvar)
                        walk(block["members"], path + [f"{name}[{index_value}]"])
            elif kind == "GenerateBlock":
                if not node.get("isUninstantiated"):
                    walk(node["members"], path + [name or "genblk?"])
            elif kind == "Variable" and name in COPIES:
                copies[(".".join(path), name)] = width(node["type"])

    tops = [m for m in root["design"]["members"] if m.get("kind") == "Instance" and m["name"] == top]
    if len(tops) != 1:
        raise ValueError(f"slang elaborated no single top {top}")
    walk(resolve(tops[0]["body"])["members"], [])
    return copies, cores


def unit_of(name):
    parts = name.split(".")[:-1]
    if not parts:
        return "(top)"
    if parts[0] != "u_link_core":
        return parts[0]
    for depth, part in enumerate(parts[1:], start=2):
        if part.startswith("u_"):
            return ".".join(parts[:depth])
    return "u_link_core"


OUT, TOP, FILE_LIST, STD_LIB, *MACRO_LIBS = sys.argv[1:]
out = Path(OUT)
log = (out / "synth.log").read_text()
lines = []

# cells, area, flops and macros from the netlist and the libraries
cells, macro_cells, tie_high, dly_pins, cell_pins = {}, {}, set(), {}, {}
read_liberty(STD_LIB, cells, tie_high, dly_pins, cell_pins)
for lib in MACRO_LIBS:
    read_liberty(lib, macro_cells, tie_high, dly_pins)
cells.update(macro_cells)
netlist = (out / f"{TOP}.v").read_text()
modules = read_netlist(netlist)
instances = []
flatten(modules, TOP, "", cells, instances)
kinds = Counter(kind for kind, _ in instances)
total_area = sum(cells[k][0] * n for k, n in kinds.items())
macro_area = sum(cells[k][0] * n for k, n in kinds.items() if k in macro_cells)
flops = [name for kind, name in instances if cells[kind][1]]

results = (out / "results.rpt").read_text()
cpu = re.search(r"^cpu\s+([\d.]+) s", results, re.M)
memory = re.search(r"^peak memory\s+(\d+) MB", results, re.M)
tool_area = re.search(r"^area\s+([\d.]+)\s*$", (out / "area.rpt").read_text(), re.M)
if not tool_area or abs(float(tool_area.group(1)) - total_area) > 1e-4 * total_area:
    errors.append(f"area {total_area:.1f} from the netlist does not match area.rpt")

lines += [f"build {TOP}", "",
          f"cells                {len(instances)}",
          f"cell area            {total_area:.0f} um2",
          f"  standard cells     {total_area - macro_area:.0f} um2",
          f"  SRAM macros        {macro_area:.0f} um2",
          f"flops                {len(flops)}",
          f"synthesis            {os.environ.get('SYNTH_WALL_S', '?')} s wall, "
          f"{cpu.group(1) if cpu else '?'} s cpu, {memory.group(1) if memory else '?'} MB", "",
          "SRAM macros          count  area um2"]
for kind in sorted(k for k in kinds if k in macro_cells):
    lines.append(f"  {kind:34} {kinds[kind]:5}  {cells[kind][0] * kinds[kind]:.0f}")

# every *_DLY pin of a macro at a constant 1
high_nets = {"1'b1", "1'h1"}
for kind, pin in tie_high:
    high_nets.update(re.findall(rf"\n\s*{kind}\s+\S+\s*\(\s*\.{pin}\((\S+?)\)", netlist))
dly_read, dly_low = 0, []
for block in re.finditer(r"\n[ \t]*(\w+)[ \t]+(\S+)[ \t]*\([ \t]*\n(.*?)\n[ \t]*\);", netlist, re.S):
    if block.group(1) in macro_cells:
        for pin, net in re.findall(r"\.(\w+_DLY)\(\s*(\S+?)\s*\)", block.group(3)):
            dly_read += 1
            if net not in high_nets:
                dly_low.append(f"{block.group(2)}.{pin}")
dly_expected = sum(len(dly_pins[k]) * n for k, n in kinds.items() if k in macro_cells)
lines.append(f"  *_DLY pins tied to 1: {dly_read - len(dly_low)} of {dly_expected}")
errors += [f"{name.lstrip(chr(92))} is not tied to 1" for name in dly_low]
if dly_read != dly_expected:
    errors.append(f"{dly_read} *_DLY pins read in the netlist, the macros have {dly_expected}")

# timing: the synthesis estimate of the layout, then the netlist under ideal clocks
verdict = re.search(r"\[FLOW-040\] (.*)", log)
spare = re.search(r"clock of [\d.]+ ns is met with ([\d.]+) ns to spare", verdict.group(1)) \
    if verdict else None
if not spare:
    errors.append("clock not met by the layout estimate, or its note was not read")
if "[FLOW-042]" in log:
    errors.append("clock out of reach (FLOW-042)")
worst = re.search(r"^worst slack\s+(\S+)", results, re.M)
total = re.search(r"^total negative slack\s+(\S+)", results, re.M)
ends = []
for line in (out / "setup_ends.rpt").read_text().splitlines():
    match = re.fullmatch(r"Endpoint (\S+), slack (\S+), from (\S+)", line.strip())
    if match:
        ends.append((float(match.group(2)), match.group(3), match.group(1)))
    elif line.strip() and not line.startswith("#"):
        errors.append(f"setup_ends.rpt: unread line: {line.strip()}")
if not worst or not total or len(ends) < 10:
    errors.append("setup slack or the worst ten paths were not read")
figures = re.search(r"wire_per_sink (\S+) wire_per_um (\S+)", (out / "estimate.rpt").read_text())
if not figures:
    errors.append("estimate.rpt: wire figures of the LEF not read")
latest = re.findall(r"^Path from (\S+) to (\S+): starts at \S+, arrives at \S+, "
                    r"is needed at \S+, slack (\S+)$", (out / "estimate.rpt").read_text(), re.M)
if not latest:
    errors.append("estimate.rpt: no path read")
lines += ["", "setup timing",
          f"  layout estimate    {verdict.group(1) if verdict else 'none'}",
          f"  netlist, ideal clock and fan-out wires: worst {worst.group(1) if worst else '?'} ns,"
          f" total {total.group(1) if total else '?'} ns",
          f"  wires of the technology LEF: {figures.group(1) if figures else '?'} fF per sink,"
          f" {figures.group(2) if figures else '?'} fF per um",
          "", "latest paths by the layout estimate, of each kind (register or port to register or port)",
          "   slack  start -> end"]
for start, end, slack in sorted(latest, key=lambda path: float(path[2])):
    lines.append(f"{float(slack):8.3f}  {start} -> {end}")
lines += ["", f"worst setup paths (netlist timing, {PATH_ROWS} of {len(ends)} read)",
          "   slack  start -> end"]
for slack, start, end in ends[:PATH_ROWS]:
    lines.append(f"{slack:8.3f}  {start} -> {end}")

# flops by unit
lines += ["", "flops by unit", " flops  unit"]
for unit, count in sorted(Counter(unit_of(name) for name in flops).items()):
    lines.append(f"{count:6}  {unit}")

# reset nets: the source of every flop's asynchronous clear or preset, traced back through buffers,
# inverters and the voter to a flop of the reset synchronizer or to a port
SYNC = "u_reset_sync"
TREE_OF = {f"{SYNC}.copy{k}_q[1]": f"copy_n[{k}]" for k in range(3)}


def net_name(text):
    return text.strip().lstrip("\\").strip()


drivers, reset_pins, assigns, placed = {}, {}, {}, set()
for block in re.finditer(r"\n[ \t]*(\w+)[ \t]+(\S+)[ \t]*\([ \t]*\n(.*?)\n[ \t]*\);", netlist, re.S):
    kind, inst = block.group(1), net_name(block.group(2))
    if kind not in cell_pins:
        continue
    directions, asynchronous = cell_pins[kind]
    placed.add(inst)
    inputs = []
    for pin, net in re.findall(r"\.(\w+)\(\s*(.*?)\s*\)\s*(?:,|$)", block.group(3), re.M):
        if directions.get(pin) == "output":
            drivers[net_name(net)] = (kind, inst) if (kind, pin) not in tie_high else ("1", inst)
        elif directions.get(pin) == "input":
            inputs.append(net_name(net))
            if pin in asynchronous:
                reset_pins.setdefault(inst, []).append(net_name(net))
    drivers.setdefault(("inputs", inst), inputs)
for left, right in re.findall(r"\n\s*assign\s+(.+?)\s*=\s*(.+?)\s*;", netlist):
    assigns[net_name(left)] = net_name(right)
ports = set(re.findall(r"\n\s*input\s+(?:\[[^]]*\]\s*)?(\w+)\s*;", netlist))


def reset_leaves(net, depth=0):
    # the flops and ports in the logic cone of a net, or None where it cannot be followed
    while net in assigns:
        net = assigns[net]
    if net in ports:
        return {net}
    if net in ("1'b1", "1'h1"):
        return {"1"}
    if net not in drivers or depth > 6:
        return None
    kind, inst = drivers[net]
    if kind == "1":
        return {"1"}
    if cells[kind][1]:
        bit = re.sub(r"\$.*", "", inst)
        return {TREE_OF.get(bit, bit)}
    leaves = set()
    for source in drivers[("inputs", inst)]:
        found = reset_leaves(source, depth + 1)
        if found is None:
            return None
        leaves |= found
    return leaves


def reset_source(net):
    # a flop output or port through buffers and inverters, or the vote of the three copies
    leaves = reset_leaves(net)
    if leaves is None:
        return None
    if leaves == {"1"}:
        return "(no reset)"
    if len(leaves) == 1:
        return leaves.pop()
    if leaves == set(TREE_OF.values()):
        return "voted_n"
    return None


flop_names = {name.lstrip("\\") for name in flops}
register_bit = {name: re.sub(r"\$.*", "", name) for name in flop_names}
by_source = defaultdict(list)
for name in sorted(flop_names):
    if name not in placed:
        # a flop inside a kept submodule would need its ports followed, which this report does not do
        by_source["(not in the top module)"].append(name)
        continue
    sources = {reset_source(net) or f"(untraced {net})" for net in reset_pins.get(name, [])}
    if len(sources) > 1:
        sources.discard("(no reset)")
    for source in sources or {"(no reset)"}:
        by_source[source].append(name)
lines += ["", "reset nets and the flops they clear",
          " flops  net"]
for source in ["rst_n", "copy_n[0]", "copy_n[1]", "copy_n[2]", "voted_n", "(no reset)"] + \
        sorted(set(by_source) - {"rst_n", "copy_n[0]", "copy_n[1]", "copy_n[2]", "voted_n", "(no reset)"}):
    lines.append(f"{len(by_source.get(source, [])):6}  {source}")
for net in ("voted_n", "(no reset)"):
    lines += ["", f"flops on {net} by unit", " flops  unit"]
    for unit, count in sorted(Counter(unit_of(name) for name in by_source.get(net, [])).items()):
        lines.append(f"{count:6}  {unit}")

# copy k of every voted register and the synchronizer alone on tree k, nothing else on any tree
for k in range(3):
    tree = f"copy_n[{k}]"
    for name in by_source.get(tree, []):
        match = re.fullmatch(r"(.*)\.copy(\d)_q(\[\d+\])?", register_bit[name])
        if not match or int(match.group(2)) != k or match.group(1) == SYNC:
            errors.append(f"{name} is cleared by {tree}")
for name in flop_names:
    match = re.fullmatch(r"(.*)\.copy(\d)_q(\[\d+\])?", register_bit[name])
    if not match:
        continue
    want = "rst_n" if match.group(1) == SYNC else f"copy_n[{match.group(2)}]"
    got = [reset_source(net) for net in reset_pins.get(name, [])]
    if got != [want]:
        errors.append(f"{name}: reset from {got or 'nothing'}, expected {want}")
for source in set(by_source) - {"rst_n", "copy_n[0]", "copy_n[1]", "copy_n[2]", "voted_n", "(no reset)"}:
    errors.append(f"{len(by_source[source])} flops reset from {source}, first {by_source[source][0]}")
if len(by_source.get("rst_n", [])) != 6:
    errors.append(f"{len(by_source.get('rst_n', []))} flops on rst_n, the synchronizer has 6")
if not by_source.get("voted_n"):
    errors.append("no flop on voted_n")

# three copies of every voted register, and the three voting cores
found = Counter()
for name in flops:
    match = re.match(r"(.*)\.(copy[012]_q)(\[\d+\])?(\$|$)", name)
    if match:
        found[(match.group(1), match.group(2))] += 1
try:
    expected, cores = rtl_voted(TOP, FILE_LIST, out / "rtl_ast.json")
except (OSError, subprocess.CalledProcessError, ValueError, KeyError, StopIteration) as problem:
    errors.append(f"rtl widths not read: {problem}")
    expected, cores = {}, []
if not expected or len(cores) < 3:
    errors.append("rtl: no voted register or fewer than three voting cores found")
lines += ["", "voted registers: rtl bits, then flops of copy0_q, copy1_q and copy2_q",
          "   rtl  copy0  copy1  copy2  instance"]
groups = defaultdict(dict)
for (inst, copy), bits in expected.items():
    groups[inst][copy] = bits
for inst in sorted(groups):
    widths = {groups[inst].get(copy) for copy in COPIES}
    bits = widths.pop() if len(widths) == 1 else None
    kept = [found.get((inst, copy), 0) for copy in COPIES]
    if bits is None or any(count != bits for count in kept):
        errors.append(f"{inst}: copies of {sorted(groups[inst].items())} rtl bits, {kept} flops")
    lines.append(f"{bits if bits is not None else '?':>6}  {kept[0]:5}  {kept[1]:5}  {kept[2]:5}  {inst}")
for inst, copy in sorted(set(found) - set(expected)):
    errors.append(f"{inst}.{copy}: flops in the netlist but no such register in the RTL")
core_cells = Counter(name.rsplit(".", 1)[0] for _, name in instances)
lines += ["", "voting cores", " cells  instance"]
for core in sorted(cores):
    lines.append(f"{core_cells.get(core, 0):6}  {core}")
    if core_cells.get(core, 0) == 0:
        errors.append(f"{core}: no kept instance with cells in the netlist")

lines += [""] + [f"FAIL {error}" for error in errors] + ["PASS" if not errors else "FAILED"]
(out / "summary.txt").write_text("\n".join(lines) + "\n")
print("\n".join(lines))
sys.exit(1 if errors else 0)
