#!/usr/bin/env bash
# Usage: dv/coverage_run.sh DIR JOBS < TESTS
# Each line of TESTS is "name top file-list plusargs...". Every testbench and file list is built
# once with line coverage, JOBS builds at a time, and then every test runs from its build with a
# random start state, JOBS at a time. A failed build fails each of its tests.
set -u

dir=$1
jobs=$2
mkdir -p "$dir"
tests="$dir/tests.txt"
cat >"$tests"

build_name() {
  local flist=${2%.f}
  echo "$1-${flist//\//-}"
}

# BUILDS
build() {
  local name
  name=$(build_name "$1" "$2")
  if ! $VERILATOR $VERILATOR_FLAGS -Mdir "$dir/$name" --top-module "$1" -f "$2" -o sim \
    >"$dir/$name.build.log" 2>&1; then
    echo "coverage: build of $name failed (see $dir/$name.build.log)"
  fi
}
export -f build build_name
export dir

awk '{ print $2, $3 }' "$tests" | sort -u |
  xargs -P "$jobs" -L 1 bash -c 'build "$0" "$1"'

# RUNS
while read -r name top flist args; do
  binary="$dir/$(build_name "$top" "$flist")/sim"
  printf '%s\0' "dv/run_test.sh $name $dir/$name.log '$binary +verilator+seed+1 \
+verilator+rand+reset+2 +verilator+coverage+file+$dir/$name.dat $args'"
done <"$tests" | xargs -0 -P "$jobs" -I{} bash -c {}
