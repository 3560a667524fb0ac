#!/usr/bin/env bash
# Usage: dv/mutants/run.sh [--record] [ID...]
# Applies each row of dv/mutants/mutants.tsv (or only the named ones) to its own copy of rtl/ in
# build/mutants/ID and runs the row's test on that copy through make. The rows are targets of
# make (mutant-ID), so they run JOBS at a time or in the job pool of a calling make. Each
# row ends as killed, equivalent (a survivor that eqy proves equal to the unchanged RTL), survived,
# no-build, timeout or stale (its line is gone or no longer holds the old text). The run fails if
# a row survived without a waiver or did not build or run.
# --record writes the outcomes into the status column of the table. MUTANT_DIR moves the copies
# out of build/mutants.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
build=${MUTANT_DIR:-build/mutants}
timeout_s=${MUTANT_TIMEOUT:-900}
export MUTANT_DIR=$build

# A row calls make afresh, without the options or the job pool of the make that runs the rows.
row_make() {
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -s --no-print-directory "$@"
}

field() {
  awk -F'\t' -v id="$1" -v column="$2" '$1 == id { print $column }' "$table"
}

# Copies a file list with nested lists inlined and PREFIX put before every rtl/ path.
rewrite_list() {
  local list=$1 prefix=$2 entry
  while read -r entry || [ -n "$entry" ]; do
    case $entry in
      -f\ *) rewrite_list "${entry#-f }" "$prefix" ;;
      rtl/*) echo "$prefix$entry" ;;
      +incdir+rtl*) echo "+incdir+$prefix${entry#+incdir+}" ;;
      *) echo "$entry" ;;
    esac
  done <"$list"
}

# RTL part of a list, checked by slang so that a fault that breaks the source is told from a kill.
source_check() {
  grep -v -e '^dv/' -e '^+incdir+dv' "$1" >"$1.rtl"
  slang --quiet --timescale 1ns/1ps --allow-use-before-declare -f "$1.rtl" >"$1.rtl.log" 2>&1
}

# The unchanged RTL of a list is checked once, and its verdict is kept under a key made from the
# list and every file of rtl/. A check of the full build takes several CPU-seconds and many rows
# share a list. Rows run side by side, so the first one checks and the others wait on the lock.
unchanged_check() {
  local key
  key=$(cat "$1" $(find rtl -type f | sort) | sha1sum | cut -c1-16)
  unchanged=$build/unchanged/$key.f
  mkdir -p "$build/unchanged"
  (
    flock 9
    if [ ! -f "$unchanged.status" ]; then
      cp "$1" "$unchanged"
      source_check "$unchanged"
      echo $? >"$unchanged.status"
    fi
  ) 9>"$unchanged.lock"
  [ "$(cat "$unchanged.status" 2>/dev/null)" = 0 ]
}

run_one() {
  local id=$1 dir=$build/$1
  local file line old new test list copy current status last outcome detail unchanged
  file=$(field "$id" 3)
  line=$(field "$id" 4)
  old=$(field "$id" 5)
  new=$(field "$id" 6)
  test=$(field "$id" 9)
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  copy=$dir/$file

  # APPLY
  if [ ! -f "$copy" ] || [ "$(wc -l <"$copy")" -lt "$line" ]; then
    outcome=stale
    detail="line $line of $file is gone"
  else
    current=$(sed -n "${line}p" "$copy" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
    if [ "$current" != "$old" ]; then
      outcome=stale
      detail="line $line of $file no longer holds the old text"
    fi
  fi
  if [ -z "${outcome:-}" ]; then
    NEW_TEXT=$new awk -v target="$line" \
      'NR == target { match($0, /^[ ]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW_TEXT"] } { print }' \
      "$copy" >"$copy.new" && mv "$copy.new" "$copy"
    if cmp -s "$copy" "$file"; then
      outcome=error
      detail="the fault left the file unchanged"
    fi
  fi

  # FILE LIST
  if [ -z "${outcome:-}" ]; then
    list=$(row_make --eval "test-list: ; @echo \$(${test}_F)" test-list)
    if [ -z "$list" ] || [ ! -f "$list" ]; then
      outcome=error
      detail="test $test has no file list"
    else
      rewrite_list "$list" "$dir/" >"$dir/$test.f"
      rewrite_list "$list" "" >"$dir/$test.orig.f"
      if ! unchanged_check "$dir/$test.orig.f"; then
        outcome=error
        detail="the source check fails on the unchanged RTL (see $unchanged.rtl.log)"
      elif ! source_check "$dir/$test.f"; then
        outcome=no-build
        detail="see $dir/$test.f.rtl.log"
      fi
    fi
  fi

  # TEST
  if [ -z "${outcome:-}" ]; then
    TEST_TIMEOUT=$timeout_s row_make "test-$test" TEST_DIR="$dir" SIM_CACHE= \
      "${test}_F=$dir/$test.f" >/dev/null 2>&1
    status=$(sed -n 's/^run_test: exit status \([0-9]*\),.*/\1/p' "$dir/$test.log" | tail -n 1)
    last=$(grep -a -E '^TEST' "$dir/$test.log" | tail -n 1)
    if [ "$status" = 124 ]; then
      outcome=timeout
      detail="no end within ${timeout_s} s"
    elif [ "$(cat "$dir/$test.log.result" 2>/dev/null)" = PASS ]; then
      outcome=survived
      detail="$test passed"
    elif [ "$(cat "$dir/$test.log.result" 2>/dev/null)" = FAIL ]; then
      outcome=killed
      detail="${last:-no TEST line, exit status $status}"
    else
      outcome=error
      detail="$test left no verdict"
    fi
  fi

  # EQUIVALENCE
  # A survivor with a proof setup in equiv/ is compared with the unchanged RTL by eqy.
  proof=dv/mutants/equiv/$id.eqy
  if [ "$outcome" = survived ] && [ -f "$proof" ]; then
    grep -v -e '^dv/' -e '^+incdir+dv' "$dir/$test.orig.f" | sed "s|^rtl/|$PWD/rtl/|" >"$dir/gold.f"
    grep -v -e '^dv/' -e '^+incdir+dv' "$dir/$test.f" | sed "s|^$dir/|$PWD/$dir/|" >"$dir/gate.f"
    if (cd "$dir" && timeout "$timeout_s" eqy -f "$OLDPWD/$proof" -d equiv) >"$dir/equiv.log" 2>&1; then
      outcome=equivalent
      detail="eqy proved it equal to the unchanged RTL"
    else
      detail="$test passed, and eqy gave no proof (see $dir/equiv.log)"
    fi
  fi
  printf '%s\t%s\t%s\n' "$id" "$outcome" "$detail" >"$dir/outcome"
  printf '%-4s %-9s %-16s %-16s %.100s\n' "$id" "$outcome" "$(field "$id" 2)" "$test" "$detail"
}

if [ "${1:-}" = --one ]; then
  run_one "$2"
  exit 0
fi

record=0
if [ "${1:-}" = --record ]; then
  record=1
  shift
fi
if [ $# -gt 0 ]; then
  ids=("$@")
else
  mapfile -t ids < <(awk -F'\t' '$1 ~ /^M[0-9]+$/ { print $1 }' "$table")
fi
if [ ${#ids[@]} -eq 0 ]; then
  echo "mutants: no rows in $table"
  exit 1
fi
for id in "${ids[@]}"; do
  if [ -z "$(field "$id" 1)" ]; then
    echo "mutants: no row $id in $table"
    exit 1
  fi
done

# RUN
mkdir -p "$build"
start=$(date +%s)
make -s --no-print-directory "${ids[@]/#/mutant-}"
elapsed=$(($(date +%s) - start))

# SUMMARY
results=$build/results.tsv
for id in "${ids[@]}"; do
  if [ -f "$build/$id/outcome" ]; then
    cat "$build/$id/outcome"
  else
    printf '%s\terror\tno outcome\n' "$id"
  fi
done >"$results"

status=0
waived=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ && $11 ~ /^waived:/' "$table" | wc -l)
if [ "$waived" -gt 2 ]; then
  echo "mutants: $waived rows are waived, two at most"
  status=1
fi
while IFS=$'\t' read -r id outcome detail; do
  note=$(field "$id" 11)
  case $outcome in
    killed | equivalent) ;;
    survived)
      case $note in
        waived:*) ;;
        *) echo "mutants: $id survived"; status=1 ;;
      esac
      ;;
    *) echo "mutants: $id did not run to a verdict ($outcome: $detail)"; status=1 ;;
  esac
done <"$results"

echo "unit              rows  killed  equivalent  waived  survived  other"
awk -F'\t' 'NR == FNR { if ($1 ~ /^M[0-9]+$/) { unit[$1] = $2; waiver[$1] = ($11 ~ /^waived:/) }; next }
  { u = unit[$1]; rows[u]++
    if ($2 == "killed") k[u]++; else if ($2 == "equivalent") e[u]++
    else if ($2 == "survived" && waiver[$1]) w[u]++; else if ($2 == "survived") s[u]++; else o[u]++ }
  END { for (u in rows) printf "%-17s %4d  %6d  %10d  %6d  %8d  %5d\n", u, rows[u], k[u], e[u], w[u], s[u], o[u] }' \
  "$table" "$results" | sort
echo "mutants: ${#ids[@]} rows in ${elapsed} s"

if [ "$record" -eq 1 ]; then
  awk -F'\t' -v OFS='\t' 'NR == FNR { outcome[$1] = $2; next }
    $1 in outcome { $10 = outcome[$1] } { print }' "$results" "$table" >"$table.new" &&
    mv "$table.new" "$table"
fi
exit $status
