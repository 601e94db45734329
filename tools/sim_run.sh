#!/usr/bin/env bash
# usage: sim_run.sh TEST_FILE poppy|verilator|primary BUILD_DIR
# primary names the simulator of record, for scripts outside this folder.
# A test passes only when the simulator exits 0 and the log holds "TEST PASSED"
# and no error line. SIM_COVERAGE=1 builds Verilator with line, branch and cover point counts.
set -u
test_file=$1
sim=$2
[ "$sim" = primary ] && sim=poppy
build=$(mkdir -p "$3" && cd "$3" && pwd)
name=$(basename "$test_file" .test)
root=$(cd "$(dirname "$0")/.." && pwd)

get() { sed -n "s/^$1=//p" "$test_file" | head -n 1; }
top=$(get top)
files=$(get files)
csrc=$(get csrc)
libs=$(get libs)
seed=$(get seed)
args=$(get args)
dut=$(get dut)
defines=$(get defines)
seed=${seed:-1}

out="$build/$sim/$name"
rm -rf "$out"
mkdir -p "$out"
log="$out/run.log"

cd "$root" || exit 2
c_files=""
for c in $csrc; do c_files="$c_files $root/$c"; done
def_args=""
for d in $defines; do def_args="$def_args +define+$d"; done

case "$sim" in
poppy)
  lib_args=""
  if [ -n "$c_files$libs" ]; then
    link=""
    for l in $libs; do link="$link -l$l"; done
    # dpi code goes into one shared object so that system libraries link in
    gcc -O2 -shared -fPIC -I"$(verilator --getenv VERILATOR_ROOT)/include/vltstd" -o "$out/libdpi.so" $c_files $link >"$out/cc.log" 2>&1 ||
      { cat "$out/cc.log"; echo "FAIL $name $sim (dpi compile)"; exit 1; }
    lib_args="-sv_lib $out/libdpi"
  fi
  two_state=""
  [ -n "$dut" ] && two_state="--two-state=random:$seed --two-state-module $dut"
  # one thread a run, because the suite runs as many tests as there are processors
  timeout 1200 poppy sim -f "$files" $def_args --top "$top" --seed "$seed" --threads 1 $lib_args $two_state \
    +seed=$seed $args >"$log" 2>&1
  rc=$?
  ;;
verilator)
  # tests that share a testbench share one build, keyed by everything that goes into it
  # line, branch and cover point counts per instance, so that dies and channels stay apart
  coverage=""
  cov_arg=""
  if [ "${SIM_COVERAGE:-0}" = 1 ]; then
    coverage="--coverage-line --coverage-user --coverage-per-instance"
    cov_arg="+verilator+coverage+file+$out/coverage.dat"
  fi
  key=$( {
    printf '%s\n' "$top" "$files" "$csrc" "$libs" "$defines" "$coverage"
    find rtl dv -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.c' -o -name '*.h' -o -name '*.f' \) -print0 |
      sort -z | xargs -0 cat
  } | md5sum | cut -c1-12)
  bin="$build/$sim/_build_$key"
  mkdir -p "$bin"
  (
    flock 9
    if [ ! -x "$bin/obj_dir/sim_bin" ]; then
      link=""
      for l in $libs; do link="$link -l$l"; done
      objs=""
      for c in $c_files; do
        obj="$bin/$(basename "$c" .c).o"
        gcc -O2 -c -I"$(verilator --getenv VERILATOR_ROOT)/include/vltstd" -o "$obj" "$c" >>"$bin/cc.log" 2>&1 ||
          { cat "$bin/cc.log"; echo "FAIL $name $sim (dpi compile)"; exit 1; }
        objs="$objs $obj"
      done
      # The testbench classes of a top-level build are one large file, which takes over twenty minutes at -O1
      # and a few at -O0. Top-level builds without coverage run only short tests, so they are compiled at -O0.
      opt=-O1
      case "$top" in tb_top_*) [ -z "$coverage" ] && opt=-O0 ;; esac
      # a coverage build of a top-level testbench took over an hour on a loaded machine
      build_limit=3600
      [ -n "$coverage" ] && build_limit=7200
      timeout "$build_limit" verilator --binary --timing --assert -O2 $coverage -Wno-fatal -Wno-lint -Wno-style \
          --x-assign unique --x-initial unique -j "$(nproc)" --output-split 3000 --output-split-cfuncs 3000 \
          -MAKEFLAGS "OPT_SLOW=$opt OPT_FAST=$opt OPT_GLOBAL=$opt" --top-module "$top" --Mdir "$bin/obj_dir" \
          -f "$files" $def_args $objs ${link:+-LDFLAGS "$link"} -o sim_bin >"$bin/build.log" 2>&1 ||
        { tail -n 30 "$bin/build.log"; rm -rf "$bin/obj_dir"; echo "FAIL $name $sim (build)"; exit 1; }
    fi
  ) 9>"$bin.lock" || exit 1
  timeout 1200 "$bin/obj_dir/sim_bin" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    $cov_arg +seed=$seed $args >"$log" 2>&1
  rc=$?
  ;;
*)
  echo "unknown simulator $sim"
  exit 2
  ;;
esac

if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -qiE "TEST FAILED|%Error|Assertion failed|^Error" "$log"; then
  echo "PASS $name $sim"
  exit 0
fi
tail -n 20 "$log"
echo "FAIL $name $sim (exit $rc)"
exit 1
