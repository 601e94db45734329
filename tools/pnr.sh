#!/usr/bin/env bash
# pnr.sh CONFIG OUT_DIR [FLOW_TARGET]: the layout flow of one build on laypnr, into OUT_DIR
set -u
config=$(realpath "$1")
out=$(realpath -m "$2")
target=${3:-finish}
: "${PDK_ROOT:?PDK_ROOT must name the folder that holds ihp-sg13g2}"
: "${FLOW_HOME:?FLOW_HOME must name the flow folder of OpenROAD-flow-scripts}"
laypnr=$(command -v laypnr) || { echo "FAIL laypnr is not on PATH"; exit 1; }
tools=$(cd "$(dirname "$0")" && pwd)

# PNR_RESUME=1 goes on from the last step that finished, instead of redoing every step
keep=()
if [ "${PNR_RESUME:-0}" = 1 ]; then
  keep=(-o "$out/results/1_2_yosys.v" -o "$out/results/1_2_yosys.sdc")
fi

mkdir -p "$out"
[ "${PNR_RESUME:-0}" = 1 ] || rm -f "$out/flow.log" "$out/wall.txt"
start=$(date +%s)
cd "$out"
export PTD_EXTRACT_TCL=$tools/pnr_extract.tcl
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$out" \
  RESULTS_DIR="$out/results" LOG_DIR="$out/logs" REPORTS_DIR="$out/reports" OBJECTS_DIR="$out/objects" \
  OPENROAD_EXE="$laypnr" NUM_CORES="${PNR_CORES:-4}" ${PNR_SYNTH_DIR:+PTD_SYNTH_DIR=$PNR_SYNTH_DIR} \
  "${keep[@]}" "$target" >>"$out/flow.log" 2>&1
status=$?
echo "flow_wall_s $(($(date +%s) - start)) $target" >>"$out/wall.txt"
if [ $status -ne 0 ]; then
  tail -n 30 "$out/flow.log"
  echo "FAIL layout flow of $config, log in $out/flow.log"
  exit 1
fi
