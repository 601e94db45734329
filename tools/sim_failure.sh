#!/usr/bin/env bash
# usage: sim_failure.sh BUILD_DIR NAME EXIT_CODE
# Prints "failed REPORT" only when the simulation ran and the testbench or a bound checker reported the failure,
# "refused LINE" when Poppy stopped on an error before the run, and "error REASON" otherwise.
set -u
log=$1/poppy/$2/run.log
rc=$3

if [ ! -f "$log" ]; then
  echo "error no run log"
  exit 1
fi

awk -v rc="$rc" '
  function message(line) { return line ~ /^[^ ]+:[0-9]+: (warning|note): / || line ~ /^poppy: (warning|note): / }
  function fault(line) { return line ~ /^[^ ]+:[0-9]+: error: / || line ~ /^poppy: error: / }

  # compile messages come ahead of everything else
  !started && message($0) { next }
  !started { started = 1; first = $0; refused = fault($0) }
  !message($0) { last = $0 }
  fault($0) && tool == "" { tool = $0 }

  # a runtime report is a header line and a line with its time and scope
  header != "" && /^ +Time: [0-9]+ +Scope: / {
    split(substr(header, index(header, " ") + 1), part, ":")
    if (report == "" && (part[1] ~ /^dv\// || part[1] ~ /_chk\.sv$/)) report = header
    if (other == "") other = header
  }
  { header = "" }
  /^(ERROR|FATAL): [^ :]+:[0-9]+: / { header = $0 }

  /^TEST FAILED/ && verdict == "" { verdict = $0 }

  END {
    if (refused) { print "refused " first; exit 1 }
    if (rc != 0 && rc != 1) { print "error exit " rc ", log ends: " (last == "" ? "(empty)" : last); exit 1 }
    if (tool != "") { print "error " tool; exit 1 }
    if (report != "") { print "failed " report; exit 0 }
    if (verdict != "") { print "failed " verdict; exit 0 }
    if (other != "") { print "error report outside the testbench and checkers: " other; exit 1 }
    print "error no failure report, exit " rc
    exit 1
  }
' "$log"
