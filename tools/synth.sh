#!/usr/bin/env bash
# synth.sh TOP FILE_LIST OUT_DIR: full-size synthesis of one build for IHP SG13G2 and its summary
# SYNTH_THREADS sets the thread count (2), since the machine is shared
# SYNTH_KEEP_MODULES names modules kept whole with their ports, for the equivalence check unit by unit
set -u
top=$1
file_list=$2
out=$3
: "${PDK_ROOT:?PDK_ROOT must name the folder that holds ihp-sg13g2}"
kit=$PDK_ROOT/ihp-sg13g2/libs.ref
std_lib=$kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
[ -f "$std_lib" ] || { echo "FAIL no slow corner library at $std_lib"; exit 1; }

rm -rf "$out"
mkdir -p "$out"
start=$(date +%s)
if ! gatesyn --run-record "$out/run.json" tools/synth.tcl "$top" "$file_list" syn/ptd.sdc "$out" \
    "${SYNTH_THREADS:-$(nproc)}" >"$out/synth.log" 2>&1; then
  tail -n 30 "$out/synth.log"
  echo "FAIL synthesis of $top, log in $out/synth.log"
  exit 1
fi

# a constraint that matched nothing, or a port left without delays, only warns
if grep -E "\[SDC-00(2|6)\]" "$out/synth.log"; then
  echo "FAIL syn/ptd.sdc is not applied as written"
  exit 1
fi

# wires must come from the technology LEF, never from the library's wire load model
if grep -E "\[SDC-007\] wires go by the wire load model" "$out/synth.log"; then
  echo "FAIL wires were taken from the wire load model, not from the technology LEF"
  exit 1
fi

export SYNTH_WALL_S=$(($(date +%s) - start))

# a netlist with kept units gets no flat summary, only the check that every unit stayed whole
if [ -n "${SYNTH_KEEP_MODULES:-}" ]; then
  {
    echo "synthesis of $top with kept units, $SYNTH_WALL_S s"
    for unit in $SYNTH_KEEP_MODULES; do
      variants=$(awk -v unit="$unit" '$1 == "module" { name = $2; sub(/^\\/, "", name); sub(/\(.*/, "", name)
        if (name == unit || index(name, unit "__") == 1 || index(name, unit "$") == 1) print name }' \
        "$out/$top.v" | paste -sd' ')
      if [ -z "$variants" ]; then
        echo "FAIL unit $unit is not a module of the netlist"
      else
        echo "unit $unit: $variants"
      fi
    done
  } | tee "$out/summary.txt"
  ! grep -q '^FAIL' "$out/summary.txt"
  exit
fi

python3 tools/synth_report.py "$out" "$top" "$file_list" "$std_lib" \
  "$kit"/sg13g2_sram/lib/*_slow_1p08V_125C.lib
