#!/usr/bin/env bash
# usage: model/run.sh [BUILD_DIR]
# Checks both retry models, then checks that each unsafe design variant is
# caught. Exits non-zero on any unexpected result or when rumur is missing.
set -u
here=$(cd "$(dirname "$0")" && pwd)
build=${1:-/tmp/ptd_model}
mkdir -p "$build"
command -v rumur >/dev/null || { echo "rumur not found"; exit 1; }

failed=0

# check NAME SOURCE pass|MESSAGE [SED_EXPRESSION...]
# A MESSAGE other than pass is the error the variant must report.
check() {
  local name=$1 source=$2 expect=$3
  shift 3
  local model="$build/$name.m"
  cp "$source" "$model"
  for expression in "$@"; do sed -i "$expression" "$model"; done
  if ! rumur "$model" --output "$build/$name.c" >"$build/$name.rumur.log" 2>&1 ||
    ! gcc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >"$build/$name.cc.log" 2>&1; then
    echo "FAIL $name (build)"
    failed=1
    return
  fi
  local start=$SECONDS
  "$build/$name" >"$build/$name.log" 2>&1
  local rc=$?
  local result=fail
  if [ $rc -eq 0 ] && grep -q "No error found" "$build/$name.log"; then
    result=pass
  elif [ "$expect" != pass ] && grep -qF "$expect" "$build/$name.log"; then
    result=$expect
  fi
  local states
  states=$(grep -o "[0-9]* states, [0-9]* rules fired" "$build/$name.log" | tail -n 1)
  if [ "$result" = "$expect" ]; then
    echo "ok   $name: $result, $states, $((SECONDS - start)) s"
  else
    echo "FAIL $name: $result, expected $expect, see $build/$name.log"
    failed=1
  fi
}

msg=$here/ptd_retry_msg.m
pipe=$here/ptd_retry_pipe.m

check msg "$msg" pass
check msg_window "$msg" pass 's/SEQ_MOD: 8;/SEQ_MOD: 4;/' 's/WINDOW: 4;/WINDOW: 2;/' \
  's/VALUE_MOD: 16;/VALUE_MOD: 8;/' 's/DEPTH: 2;/DEPTH: 3;/' 's/PROGRESS_VALUE: 9;/PROGRESS_VALUE: 5;/' \
  '/^liveness/,/;$/d'
check msg_stream "$msg" pass 's/KEEP_ENTRIES_AT_CUT: false;/KEEP_ENTRIES_AT_CUT: true;/' '/^liveness/,/;$/d'
check pipe "$pipe" pass

check msg_stale_credit "$msg" 'invariant "credits never negative" failed' 's/TAKE_FIELDS_WHEN_CUT: false;/TAKE_FIELDS_WHEN_CUT: true;/'
check msg_acked_replay "$msg" "replay of a free slot" 's/SKIP_ACKED_REPLAY: true;/SKIP_ACKED_REPLAY: false;/'
check pipe_no_idle "$pipe" "bank conflict between flit write and replay read" 's/IDLE_BEFORE_REPLAY: true;/IDLE_BEFORE_REPLAY: false;/'
check pipe_commit_window "$pipe" "slot overwritten before it was acknowledged" 's/WINDOW_ON_ALLOCATED: true;/WINDOW_ON_ALLOCATED: false;/'
check pipe_late_check "$pipe" "stale write-back" 's/CHECK_FROM_READ: true;/CHECK_FROM_READ: false;/'

exit $failed
