#!/usr/bin/env bash
# usage: eqcheck_run.sh TOP REFERENCE NETLIST STAGES_DIR OUT_DIR
# Proves NETLIST equal to REFERENCE with eqcheck, the SRAM macros compared at their pins. REFERENCE is the file
# list of the RTL of TOP, or a netlist (.v) such as the synthesized one behind a routed netlist. STAGES_DIR is
# the folder of gatesyn's inner stages for the hints, or - for none. Only exit 0 of eqcheck passes.
set -u
top=$1
reference=$2
netlist=$3
stages=$4
out=$5
: "${PDK_ROOT:?PDK_ROOT must name the folder that holds ihp-sg13g2}"
kit=$PDK_ROOT/ihp-sg13g2/libs.ref
std_lib=$kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
name=$(basename "$out")
budget=${EQCHECK_BUDGET_S:-3600}

[ -f "$netlist" ] || { echo "FAIL $name (no netlist at $netlist)"; exit 1; }
[ "$stages" = - ] || [ -f "$stages/ladder.txt" ] || { echo "FAIL $name (no stages in $stages)"; exit 1; }

# eqcheck refuses symbolic links and inputs in its working folder, so every input is copied one folder down
rm -rf "$out"
mkdir -p "$out/in/lib"
cp "$netlist" "$out/in/netlist.v"
[ "$stages" = - ] || cp -r "$stages" "$out/in/stages"
cp "$std_lib" "$out/in/lib/"
macro_libs=""
for macro in $(grep -oE '\bRM_IHPSG13_[0-9A-Za-z_]+' "$netlist" | sort -u); do
  lib=$kit/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
  [ -f "$lib" ] || { echo "FAIL $name (no library of $macro)"; exit 1; }
  cp "$lib" "$out/in/lib/"
  macro_libs="$macro_libs $lib"
done

# the reference: the RTL as read, flat, with the macros as library cells, or a netlist as it stands
start=$(date +%s)
if [[ $reference == *.v ]]; then
  [ -f "$reference" ] || { echo "FAIL $name (no reference netlist at $reference)"; exit 1; }
  cp "$reference" "$out/in/ref.v"
  inputs=("  - ['in/ref.v']" "  - ['in/netlist.v']")
  coarse=false
elif gatesyn ref --top "$top" --lib "$std_lib" $(for l in $macro_libs; do echo --lib "$l"; done) \
    -D PTD_SRAM_MACROS -f "$reference" -o "$out/in/ref.v" --findings "$out/findings.txt" \
    >"$out/ref.log" 2>&1; then
  inputs=("  - ['in/ref.v', 'in/ref.v.boxes']" "  - ['in/netlist.v', 'in/ref.v.boxes']")
  coarse=true
else
  tail -n 20 "$out/ref.log"
  echo "FAIL $name (reference not written)"
  exit 1
fi

{
  echo "input_paths:"
  printf '%s\n' "${inputs[@]}"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$(cd "$out" && ls in/lib/*.lib | sed "s/.*/'&'/" | paste -sd, | sed 's/,/, /g')]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: $coarse"
  echo "clock: ['clk']"
  [ "$stages" = - ] || echo "hints: ['in/stages']"
  echo "threads: ${EQCHECK_THREADS:-2}"
  echo "budget_wall_s: $budget"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
} >"$out/job.yaml"

(cd "$out" && eqcheck --config job.yaml >run.log 2>&1)
rc=$?
echo "$name: $(($(date +%s) - start)) s of a $budget s budget, exit $rc" >"$out/time.txt"
case $rc in
0) verdict=proved ;;
1) verdict="not equivalent" ;;
2) verdict="undecided" ;;
3) verdict="netlist refused" ;;
4) verdict="job, library or reference refused" ;;
*) verdict="checker did not run" ;;
esac
tail -n 15 "$out/run.log"
if [ $rc -eq 0 ]; then
  echo "PASS $name: $verdict, $(cat "$out/time.txt")"
  exit 0
fi
echo "FAIL $name: $verdict, $(cat "$out/time.txt")"
exit 1
