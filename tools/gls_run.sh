#!/usr/bin/env bash
# usage: gls_run.sh TEST_FILE NETLIST OUT_DIR
# Runs one test of the netlist configuration on a synthesized or routed netlist in Poppy, four-state from
# unknown values, with the kit's cell and SRAM models and no timing. It passes as sim_run.sh does.
set -u
test_file=$1
netlist=$2
out=$(mkdir -p "$3" && cd "$3" && pwd)
root=$(cd "$(dirname "$0")/.." && pwd)
: "${PDK_ROOT:?PDK_ROOT must name the folder that holds ihp-sg13g2}"
kit=$PDK_ROOT/ihp-sg13g2/libs.ref
cells=$kit/sg13g2_stdcell/verilog
srams=$kit/sg13g2_sram/verilog

get() { sed -n "s/^$1=//p" "$test_file" | head -n 1; }
name=$(basename "$test_file" .test)
top=$(get top)
files=$(get files)
csrc=$(get csrc)
libs=$(get libs)
seed=$(get seed)
args=$(get args)
seed=${seed:-1}
log="$out/run.log"

cd "$root" || exit 2
[ -f "$netlist" ] || { echo "FAIL $name (no netlist at $netlist)"; exit 1; }
for f in "$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v"; do
  [ -f "$f" ] || { echo "FAIL $name (no cell model $f)"; exit 1; }
done

# one model for each SRAM macro that the netlist places, and the behavioral cores they share
models=""
for macro in $(grep -oE '\bRM_IHPSG13_[0-9A-Za-z_]+' "$netlist" | sort -u); do
  [ -f "$srams/$macro.v" ] || { echo "FAIL $name (no model of $macro)"; exit 1; }
  models="$models $srams/$macro.v"
done
[ -n "$models" ] && models="$models $(ls "$srams"/RM_IHPSG13_*_core_behavioral*.v | tr '\n' ' ')"

c_files=""
for c in $csrc; do c_files="$c_files $root/$c"; done
link=""
for l in $libs; do link="$link -l$l"; done
lib_args=""
if [ -n "$c_files" ]; then
  gcc -O2 -shared -fPIC -I"$(verilator --getenv VERILATOR_ROOT)/include/vltstd" -o "$out/libdpi.so" $c_files $link \
    >"$out/cc.log" 2>&1 || { cat "$out/cc.log"; echo "FAIL $name (dpi compile)"; exit 1; }
  lib_args="-sv_lib $out/libdpi"
fi

# FUNCTIONAL selects the SRAM models' behavioral core, which needs no timing checks
start=$(date +%s)
timeout "${GLS_TIMEOUT_S:-7200}" poppy sim -nospecify +define+FUNCTIONAL -f "$files" "$netlist" \
  -v "$cells/sg13g2_stdcell.v" -v "$cells/sg13g2_udp.v" $(for m in $models; do echo -v "$m"; done) \
  --top "$top" --seed "$seed" $lib_args +seed=$seed $args >"$log" 2>&1
rc=$?
echo "$name: $(($(date +%s) - start)) s, exit $rc" >"$out/time.txt"

if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -qiE "TEST FAILED|%Error|Assertion failed|^Error" "$log"; then
  grep -E "control outputs known" "$log"
  echo "PASS $name netlist $netlist"
  exit 0
fi
tail -n 20 "$log"
echo "FAIL $name netlist $netlist (exit $rc)"
exit 1
