#!/usr/bin/env bash
# usage: eqcheck_units.sh TOP FILE_LIST NETLIST STAGES_DIR OUT_DIR UNIT..
# Proves a netlist synthesized with the units kept whole equal to the RTL of TOP with eqcheck, unit by unit:
# every module of the netlist that stands for a unit against the RTL of that unit with the parameters of its
# places, then the top with every unit as a black box on both sides. A unit kept inside another unit is a
# black box in the job of its parent, on both sides, and gets a job of its own with the parameters that the
# parent gives it. STAGES_DIR holds gatesyn's inner stages for the hints, or - for none: eqcheck reads no
# stage of the whole design into a job of one unit. Only exit 0 of eqcheck passes, and every job is run even
# after one fails. EQCHECK_JOBS names the jobs to run (unit_NAME or top), all by default.
set -u
top=$1
file_list=$2
netlist=$3
stages=$4
out=$5
shift 5
units="$*"
: "${PDK_ROOT:?PDK_ROOT must name the folder that holds ihp-sg13g2}"
kit=$PDK_ROOT/ihp-sg13g2/libs.ref
std_lib=$kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
unit_budget=${EQCHECK_UNIT_BUDGET_S:-300}
top_budget=${EQCHECK_TOP_BUDGET_S:-300}
threads=${EQCHECK_THREADS:-2}

[ -f "$netlist" ] || { echo "FAIL no netlist at $netlist"; exit 1; }
[ -n "$units" ] || { echo "FAIL no units named"; exit 1; }
[ "$stages" = - ] || [ -f "$stages/ladder.txt" ] || { echo "FAIL no stages in $stages"; exit 1; }
rm -rf "$out"
mkdir -p "$out"
summary=$out/summary.txt
: >"$summary"

macro_libs=()
for macro in $(grep -oE '\bRM_IHPSG13_[0-9A-Za-z_]+' "$netlist" | sort -u); do
  lib=$kit/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
  [ -f "$lib" ] || { echo "FAIL no library of $macro" | tee -a "$summary"; exit 1; }
  macro_libs+=("$lib")
done
lib_args=(--lib "$std_lib")
for lib in "${macro_libs[@]}"; do
  lib_args+=(--lib "$lib")
done

# the top with the units as boxes, whose file names the parameters of each box
mkdir -p "$out/top/in"
if ! gatesyn ref --top "$top" "${lib_args[@]}" --blackbox "$units" --boxes-by-parameters -D PTD_SRAM_MACROS \
    -f "$file_list" -o "$out/top/in/ref.v" --findings "$out/top/findings.txt" >"$out/top/ref.log" 2>&1; then
  tail -n 20 "$out/top/ref.log"
  echo "FAIL top $top (reference not written)" | tee -a "$summary"
  exit 1
fi

# the netlist cut into the top with boxes and one folder per unit module, each with the reference of its unit
# (the units below it as boxes, named by their parameters), its module with the same boxes, and its parameters
if ! python3 - "$netlist" "$top" "$out" "$file_list" "$units" "${lib_args[@]}" <<'PY' >"$out/cut.log"; then
import re
import subprocess
import sys
from pathlib import Path

netlist, top, out, file_list = Path(sys.argv[1]), sys.argv[2], Path(sys.argv[3]), sys.argv[4]
units, lib_args = sys.argv[5].split(), sys.argv[6:]
instance_line = re.compile(r"^\s*(\\?[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$\[\]]*)\s*\(")

modules, name, body = {}, None, []
for line in netlist.read_text().splitlines(keepends=True):
    if name is None:
        found = re.match(r"^module\s+\\?([\w$]+)", line)
        if found:
            name, body = found.group(1), [line]
        continue
    body.append(line)
    if line.startswith("endmodule"):
        modules[name] = "".join(body)
        name = None
if top not in modules:
    sys.exit(f"FAIL no module {top} in {netlist}")


def base_of(module):
    for unit in units:
        if module == unit or module.startswith(unit + "__") or module.startswith(unit + "$"):
            return unit
    return None


def instances(text):
    for line in text.splitlines():
        found = instance_line.match(line)
        if found and found.group(1).lstrip("\\") in modules:
            yield found.group(1).lstrip("\\"), found.group(2).lstrip("\\").rstrip()


def below(module, seen):
    for child, _ in instances(modules[module]):
        if child not in seen and base_of(child) is None:
            seen.add(child)
            below(child, seen)
    return seen


failures = []
unwritten = []


# the boxes of a reference by instance, and the parameters of each box
def read_boxes(folder):
    reference = (folder / "in" / "ref.v").read_text()
    boxes_file = folder / "in" / "ref.v.boxes"
    boxes_text = boxes_file.read_text() if boxes_file.exists() else ""
    params = {}
    for box, base, values in re.findall(r"^// ([\w$]+): ([\w$]+) #\((.*)\)\s*$", boxes_text, re.M):
        params[box] = tuple(re.findall(r"\.(\w+)\(([^()]*)\)", values))
    box_names = set(re.findall(r"^module\s+([\w$]+)", boxes_text, re.M))
    box_of_instance = {}
    for line in reference.splitlines():
        found = instance_line.match(line)
        if found and found.group(1) in box_names:
            box_of_instance[found.group(2).lstrip("\\").rstrip()] = found.group(1)
    return box_of_instance, params


# The kept units that a module places become the boxes of its reference, named by instance. Returns the text
# with those boxes and every unit module placed, with the base and parameters of its place.
def cut(module, folder, where):
    box_of_instance, params = read_boxes(folder)
    text = modules[module]
    children = {}
    placed = []
    for child, instance in instances(modules[module]):
        base = base_of(child)
        if base is None:
            if module == top:
                failures.append(f"FAIL top {top} places {child} ({instance}), which is no unit")
            continue
        placed.append(instance)
        box = box_of_instance.get(instance)
        if box is None:
            failures.append(f"FAIL unit {child} placed as {instance} in {where}, which the reference lacks")
            continue
        if not re.fullmatch(rf"{re.escape(base)}(__\w+)?", box):
            failures.append(f"FAIL unit {child} placed as {instance} in {where} is the box {box}")
            continue
        children.setdefault(child, []).append((base, params.get(box, ()), box))
        text = re.sub(rf"^(\s*)\\?{re.escape(child)}(\s+\\?{re.escape(instance)}\s)", rf"\g<1>{box}\g<2>",
                      text, count=1, flags=re.M)
    for instance in sorted(set(box_of_instance) - set(placed)):
        failures.append(f"FAIL unit instance {instance} of the reference of {where} is not placed by the netlist")
    return text, children


# the reference of one unit with its parameters, the other units as boxes
def reference(module, base, values):
    folder = out / f"unit_{module}"
    (folder / "in").mkdir(parents=True)
    command = ["gatesyn", "ref", "--top", base]
    for key, value in values:
        command += ["-G", f"{key}={value}"]
    command += lib_args + ["--blackbox", " ".join(unit for unit in units if unit != base), "--boxes-by-parameters",
                           "-D", "PTD_SRAM_MACROS", "-f", file_list, "-o", str(folder / "in" / "ref.v"),
                           "--findings", str(folder / "findings.txt")]
    with open(folder / "ref.log", "w") as log:
        written = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode == 0
    if not written:
        log_lines = (folder / "ref.log").read_text().splitlines()
        print("\n".join(log_lines[-20:]), file=sys.stderr)
        shown = " ".join(f"{key}={value}" for key, value in values) or "at its defaults"
        unwritten.append(f"FAIL unit_{module}: reference of {base} {shown} not written")
    return folder, written


top_text, pending = cut(top, out / "top", f"top {top}")
(out / "top" / "in" / "netlist.v").write_text(top_text)

# every unit module once, from the top down, each with the one set of parameters of all its places
variants = {}
rows = []
while pending:
    module, places = pending.popitem()
    base, values, box = places[0]
    first = variants.setdefault(module, (base, values))
    if any((other_base, other_values) != first for other_base, other_values, _ in places):
        failures.append(f"FAIL unit {module} stands for several sets of parameters")
    if (out / f"unit_{module}").exists():
        continue
    folder, written = reference(module, base, values)
    if not written:
        continue
    text, children = cut(module, folder, f"unit {module}")
    inner = sorted(below(module, set()))
    for part in inner:
        for child, instance in instances(modules[part]):
            if base_of(child) is not None:
                failures.append(f"FAIL unit {child} placed as {instance} in {part}, which is no unit")
    parts = [text] + [modules[part] for part in inner]
    (folder / "in" / "netlist.v").write_text("".join(parts))
    for child, child_places in children.items():
        pending.setdefault(child, []).extend(child_places)
    boxes = 1 if children else 0
    shown = " ".join(f"{key}={value}" for key, value in values)
    rows.append(f"{module}\t{base}\t{boxes}\t{shown}\n")
(out / "units.tsv").write_text("".join(sorted(rows)))
for failure in unwritten + failures:
    print(failure)
sys.exit(1 if failures else 0)
PY
  tee -a "$summary" <"$out/cut.log"
  tee -a "$summary" <<<"FAIL the netlist does not match the units of the reference"
  exit 1
fi
tee -a "$summary" <"$out/cut.log"

# one eqcheck job: FOLDER DESIGN1_TOP DESIGN2_TOP BUDGET BOXES RESET SUFFIX, with $golden_x
write_job() {
  local folder=$1 golden_top=$2 candidate_top=$3 budget=$4 boxes=$5 reset=$6 suffix=$7
  {
    echo "input_paths:"
    if [ "$boxes" = 1 ]; then
      echo "  - ['in/ref.v', 'in/ref.v.boxes']"
      echo "  - ['in/netlist.v', 'in/ref.v.boxes']"
    else
      echo "  - ['in/ref.v']"
      echo "  - ['in/netlist.v']"
    fi
    echo "verilog_design1_top: '$golden_top'"
    echo "verilog_design2_top: '$candidate_top'"
    echo "liberty_files: [$(cd "$folder" && ls in/lib/*.lib | sed "s/.*/'&'/" | paste -sd, | sed 's/,/, /g')]"
    echo "mode: replace"
    echo "golden_x: $golden_x"
    echo "coarse_cells: true"
    # a unit of logic alone, such as a code or CRC, has no clock
    if grep -qE '^\s*input\s+clk;' "$folder/in/ref.v"; then
      echo "clock: ['clk']"
    fi
    if [ -n "$reset" ]; then
      echo "reset: {$reset}"
      echo "reset_cycles: 2"
    fi
    [ "$stages" = - ] || echo "hints: ['in/stages']"
    echo "threads: $threads"
    echo "budget_wall_s: $budget"
    echo "report_json: report$suffix.json"
    echo "log_file: eqcheck$suffix.log"
  } >"$folder/job$suffix.yaml"
}

run_eqcheck() {
  local folder=$1 suffix=$2
  (cd "$folder" && eqcheck --config "job$suffix.yaml" >"run$suffix.log" 2>&1)
  rc=$?
  case $rc in
  0) verdict=proved ;;
  1) verdict="not equivalent" ;;
  2) verdict=undecided ;;
  3) verdict="netlist refused" ;;
  4) verdict="job, library or reference refused" ;;
  *) verdict="checker did not run" ;;
  esac
}

# The netlist first has to agree with every value of an x of the reference. A job that fails so, where the
# findings of the reference name a value that the language leaves open (a read past an end, an x, an undriven
# net, a broken case), is run once more with such values free to be any value, as synthesis takes them. A job
# that still ends undecided is run once more from the reset (every bit of rst_n low for two clocks), which
# claims less: the two sides agree from the end of a reset on, not from any power-up.
run_job() {
  local folder=$1 golden_top=$2 candidate_top=$3 budget=$4 boxes=$5
  local name start line reset width last=""
  name=$(basename "$folder")
  mkdir -p "$folder/in/lib"
  cp "$std_lib" "${macro_libs[@]}" "$folder/in/lib/"
  [ "$stages" = - ] || cp -r "$stages" "$folder/in/stages"
  golden_x=free
  write_job "$folder" "$golden_top" "$candidate_top" "$budget" "$boxes" "" ""
  start=$(date +%s)
  run_eqcheck "$folder" ""
  line="$name: $verdict (exit $rc), $(($(date +%s) - start)) s of a $budget s budget"
  if [ $rc -ne 0 ] && grep -qE '^(x|undriven|full_case|parallel_case) ' "$folder/findings.txt"; then
    golden_x=dont_care
    write_job "$folder" "$golden_top" "$candidate_top" "$budget" "$boxes" "" _dont_care
    start=$(date +%s)
    run_eqcheck "$folder" _dont_care
    last=_dont_care
    line="$line; x of the reference as don't care: $verdict (exit $rc), $(($(date +%s) - start)) s"
  fi
  if [ $rc -eq 2 ]; then
    width=$(sed -nE 's/^\s*input\s+(\[([0-9]+):0\]\s+)?rst_n;.*/\2/p' "$folder/in/ref.v" | head -n 1)
    if grep -qE '^\s*input\s+(\[[0-9]+:0\]\s+)?rst_n;' "$folder/in/ref.v"; then
      if [ -z "$width" ]; then
        reset="rst_n: 0"
      else
        reset=$(for bit in $(seq 0 "$width"); do printf "'rst_n[%d]': 0, " "$bit"; done | sed 's/, $//')
      fi
      write_job "$folder" "$golden_top" "$candidate_top" "$budget" "$boxes" "$reset" _reset
      start=$(date +%s)
      run_eqcheck "$folder" _reset
      line="$line; from reset: $verdict (exit $rc), $(($(date +%s) - start)) s"
      last=_reset
    fi
  fi
  if [ $rc -eq 0 ]; then
    echo "PASS $line" | tee -a "$summary"
  else
    tail -n 8 "$folder/run$last.log"
    echo "FAIL $line" | tee -a "$summary"
  fi
}

# the job is asked for, or no job is named
wanted() {
  [ -z "${EQCHECK_JOBS:-}" ] || [[ " $EQCHECK_JOBS " == *" $1 "* ]]
}

# every unit module against the RTL of its unit, the units below it as boxes
while IFS=$'\t' read -r module base boxes values; do
  folder=$out/unit_$module
  wanted "unit_$module" || continue
  echo "unit_$module: $base ${values:-at its defaults}" >"$folder/unit.txt"
  run_job "$folder" "$base" "$module" "$unit_budget" "$boxes"
done <"$out/units.tsv"

# the wiring of the top, every unit a box
if wanted top; then
  run_job "$out/top" "$top" "$top" "$top_budget" 1
fi

echo "$(grep -c '^PASS' "$summary") proved, $(grep -c '^FAIL' "$summary") failed" | tee -a "$summary"
! grep -q '^FAIL' "$summary"
