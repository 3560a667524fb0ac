#!/usr/bin/env bash
# Usage: dv/mutants/draw.sh UNIT...
#        dv/mutants/draw.sh --more N UNIT
# Adds the planned share of each unit to dv/mutants/mutants.tsv. A unit that already has rows is
# refused, so a later draw only adds rows. --more adds N rows to a unit that already has rows, as
# control faults while the unit has fewer than its planned control share and as datapath faults
# after that, on lines that no row of the table holds. Nothing is applied or run here.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
seed=amphibolite-mutants

# PLAN
# Shares of the 30 faults follow each unit's RTL lines (code lines, checkers left out).
plan() {
  case $1 in
    lane_checker)    echo "amp_lane_*|1|1" ;;
    instrument_ctrl) echo "amp_instr* amp_dir_hash.sv|3|2" ;;
    order_directory) echo "amp_order_directory* amp_dir_cam.sv|0|1" ;;
    order_store)     echo "amp_order_store* amp_store_*|1|1" ;;
    price_ladder)    echo "amp_price_ladder* amp_ladder_*|1|1" ;;
    publisher)       echo "amp_publisher*|1|0" ;;
    registers)       echo "amp_csr*|1|1" ;;
    sequencer)       echo "amp_sequencer* amp_seq_*|2|2" ;;
    match_core)      echo "amp_match_core* amp_core_* amp_mrt* amp_engine*|5|6" ;;
    timer_wheel)     echo "amp_mrt_wheel.sv|1|1" ;;
    walker)          echo "amp_core_walk.sv|1|1" ;;
    handle_cancel)   echo "amp_core_hc.sv|1|1" ;;
    self_trade)      echo "amp_core_stp.sv|1|0" ;;
    auction)         echo "amp_auction*|1|2" ;;
    *) return 1 ;;
  esac
}

# Each file's most direct test. Units without a registered test get theirs with their draw.
test_for() {
  case $1 in
    amp_instr_validate.sv | amp_instr_pkg.sv | amp_dir_hash.sv) echo instr_validate ;;
    amp_instr_admin.sv | amp_instr_recip.sv | amp_instr_table.sv) echo instr_commit ;;
    amp_instrument_ctrl.sv) echo instr_ordering ;;
    amp_order_directory.sv) echo dir_random ;;
    amp_dir_cam.sv) echo dir_collide ;;
    amp_order_store.sv) echo store_fields ;;
    amp_store_session.sv) echo store_sessions ;;
    amp_store_free_list.sv) echo store_free ;;
    amp_price_ladder.sv | amp_ladder_*) echo ladder_random ;;
    amp_publisher_beats.sv) echo pub_backpressure ;;
    amp_publisher.sv | amp_publisher_merge.sv) echo pub_basic ;;
    amp_csr.sv | amp_csr_write.sv) echo csr_registers ;;
    amp_csr_counters.sv) echo csr_counters ;;
    amp_lane_checker.sv) echo lane_random_1 ;;
    amp_lane_crc.sv) echo lane_crc_vectors ;;
    amp_lane_session_table.sv) echo lane_session ;;
    amp_seq_lane_buffer.sv) echo seq_merge_backpressure ;;
    amp_seq_liveness.sv) echo seq_random_timeouts ;;
    amp_seq_time_point.sv) echo seq_time_events ;;
    amp_sequencer.sv | amp_seq_select.sv) echo seq_merge_random ;;
    amp_mrt_wheel.sv) echo wheel_random ;;
    amp_auction.sv) echo auction_scan_narrow ;;
    amp_auction_exec.sv | amp_auction_side.sv) echo auction_exec_random ;;
    amp_auction_uncross.sv) echo book_auction_dr5 ;;
    amp_core_walk.sv) echo walk_scopes ;;
    amp_core_hc.sv) echo core_walk ;;
    amp_core_stp.sv) echo book_core_stp ;;
    amp_mrt.sv) echo book_core_mrt ;;
    amp_core_fill.sv | amp_core_fill_lookahead.sv) echo book_core_fills ;;
    amp_match_core.sv | amp_engine.sv | amp_core_*) echo book_core_random ;;
  esac
}

# Keyed stream for shuf, as the coreutils manual suggests for repeatable draws.
random_source() {
  openssl enc -aes-256-ctr -pass pass:"$seed $*" -nosalt </dev/zero 2>/dev/null
}

more=0
if [ "${1:-}" = --more ]; then
  more=${2:-}
  shift 2 || true
  if ! [[ $more =~ ^[1-9][0-9]*$ ]] || [ $# -ne 1 ]; then
    echo "usage: $0 --more N UNIT" >&2
    exit 2
  fi
fi
if [ $# -eq 0 ]; then
  echo "usage: $0 UNIT..." >&2
  echo "       $0 --more N UNIT" >&2
  exit 2
fi

# Tests as the Makefile registers them, some through a loop
registered=" $(make -s --no-print-directory --eval 'registered-tests: ; @echo $(TESTS)' registered-tests) "

if [ ! -f "$table" ]; then
  cat >"$table" <<'EOF'
# These are deliberate test bugs. Each row is a one-line fault that dv/mutants/run.sh applies only to a copy of the RTL in build/mutants/, never to rtl/.
# Planned shares of the 30 faults, by the code lines of each unit's RTL (control + datapath): lane_checker 2 (1+1), instrument_ctrl 5 (3+2), order_directory 1 (0+1), order_store 2 (1+1), price_ladder 2 (1+1), publisher 1 (1+0), registers 2 (1+1), sequencer 4 (2+2), match_core 11 (5+6).
# Code lines when the shares were set: lane_checker 569, instrument_ctrl 1247, order_directory 304, order_store 639, price_ladder 598, publisher 372, registers 660, match_core 3028. The sequencer had no RTL yet and its share assumes about 1000 lines.
# A unit's share is drawn once its own tests pass (dv/mutants/draw.sh UNIT), and a draw only adds rows. A row leaves the table only if it does not build or its line is gone.
# Status is the outcome of the last recorded run. A survivor passes only if eqy proves it equal to the unchanged RTL (dv/mutants/equiv/ID.eqy) or its note begins with "waived:", which two rows at most may use.
id	unit	file	line	old	new	class	fault	test	status	note
EOF
fi

for unit in "$@"; do
  if ! entry=$(plan "$unit"); then
    echo "draw: unknown unit $unit" >&2
    exit 1
  fi
  rows=$(awk -F'\t' -v unit="$unit" '$2 == unit' "$table" | wc -l)
  if [ "$more" -eq 0 ] && [ "$rows" -gt 0 ]; then
    echo "draw: $unit already has rows" >&2
    exit 1
  fi
  if [ "$more" -gt 0 ] && [ "$rows" -eq 0 ]; then
    echo "draw: $unit has no rows to add to" >&2
    exit 1
  fi
  IFS='|' read -r patterns control datapath <<<"$entry"

  # A later draw keys its stream by the rows already drawn, so it differs from the first one.
  stream=$unit
  if [ "$more" -gt 0 ]; then
    short=$((control - $(awk -F'\t' -v unit="$unit" '$2 == unit && $7 == "control"' "$table" | wc -l)))
    [ "$short" -gt 0 ] || short=0
    [ "$short" -le "$more" ] || short=$more
    control=$short
    datapath=$((more - short))
    stream="$unit more $rows"
  fi

  # LOGIC LINES
  files=()
  for pattern in $patterns; do
    for file in rtl/$pattern; do
      case $file in
        *_sva.sv | rtl/amp_ram_*) ;;
        *) [ -f "$file" ] && files+=("$file") ;;
      esac
    done
  done
  if [ ${#files[@]} -eq 0 ]; then
    echo "draw: $unit has no RTL" >&2
    exit 1
  fi
  candidates=$(python3 dv/mutants/faults.py lines "${files[@]}" |
    awk -F'\t' 'NR == FNR { if ($1 ~ /^M[0-9]+$/) taken[$3 "\t" $4] = 1; next }
      !(($1 "\t" $2) in taken)' "$table" -)

  # DRAW
  for class in control datapath; do
    count=$([ "$class" = control ] && echo "$control" || echo "$datapath")
    [ "$count" -gt 0 ] || continue
    drawn=$(awk -F'\t' -v class="$class" '$3 == class' <<<"$candidates" |
      shuf -n "$count" --random-source=<(random_source "$stream" "$class"))
    if [ "$(grep -c . <<<"$drawn")" -ne "$count" ]; then
      echo "draw: $unit has fewer than $count $class lines" >&2
      exit 1
    fi
    while IFS=$'\t' read -r file line _ operators; do
      choice=$(tr ',' '\n' <<<"$operators" | shuf -n 1 --random-source=<(random_source "$file" "$line"))
      fault=${choice%%:*}
      site=$(shuf -i "1-${choice##*:}" -n 1 --random-source=<(random_source "$file" "$line" "$fault"))
      test=$(test_for "$(basename "$file")")
      if [ -z "$test" ] || [[ $registered != *" $test "* ]]; then
        echo "draw: no registered test for $file" >&2
        exit 1
      fi
      change=$(python3 dv/mutants/faults.py apply "$file" "$line" "$fault" "$site")
      last=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\tdrawn\t-\n' "$((last + 1))" "$unit" "$file" \
        "$line" "$change" "$class" "$fault" "$test" >>"$table"
      echo "draw: $unit $file:$line $fault"
    done <<<"$drawn"
  done
done
