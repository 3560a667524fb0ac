#!/usr/bin/env bash
# Usage: dv/run_test.sh NAME LOG COMMAND
# Runs COMMAND through bash into LOG and prints "PASS NAME" or "FAIL NAME". The test passes only if
# COMMAND exits 0 and the last line of LOG that begins with "TEST" is "TEST PASSED". LOG.result
# holds the verdict. TEST_TIMEOUT (seconds, 1800 if unset) ends a run that hangs. The CPU time
# of COMMAND (user and system, in seconds) is written to LOG before the verdict line.
set -u

if [ $# -ne 3 ]; then
  echo "usage: $0 NAME LOG COMMAND" >&2
  exit 2
fi
name=$1
log=$2
command=$3

mkdir -p "$(dirname "$log")"
rm -f "$log.result"

TIMEFORMAT='run_test: cpu time %U s user, %S s system'
{ time timeout "${TEST_TIMEOUT:-1800}" bash -c "$command" >"$log" 2>&1; } 2>>"$log"
status=$?
last=$(grep -a -E '^TEST' "$log" | tail -n 1)

if [ "$status" -eq 0 ] && [ "$last" = "TEST PASSED" ]; then
  verdict=PASS
else
  verdict=FAIL
fi
printf 'run_test: exit status %d, last TEST line "%s", %s\n' "$status" "$last" "$verdict" >>"$log"
echo "$verdict" >"$log.result"
echo "$verdict $name"
