#!/usr/bin/env bash
# =============================================================================
# testrun.sh : run one simulation, list top tests, summarize
# =============================================================================
set -uo pipefail

# =============================================================================
# Top-level test list
# =============================================================================

list_top() {
  local top_list=$1 builds=$2 long=$3
  [[ -f $top_list ]] || return 0
  awk -v builds="$builds" -v long="$long" '
    /^[[:space:]]*(#|$)/ { next }
    {
      tags = " "
      for (i = 2; i <= NF; i++) tags = tags $i " "
      gsub(/,/, " ", tags)
      if (long != 1 && tags ~ / long /) next
      n = split(builds, list, " ")
      for (i = 1; i <= n; i++) {
        if (list[i] == "large" && tags ~ / small-only /) continue
        if (list[i] == "small" && tags ~ / large-only /) continue
        print "top/" $1 "@" list[i]
      }
    }' "$top_list"
}

# =============================================================================
# One simulation
# =============================================================================

run_one() {
  local result=$1 test=$2 build=$3 sim=$4 tb=$5
  shift 6
  local log=run.log rc=0 reason=""

  if ! command -v "$1" > /dev/null; then
    reason="cannot run $1"
  else
    timeout --kill-after=10 "${TEST_TIMEOUT:-600}" "$@" > "$log" 2>&1 || rc=$?
    if (( rc == 124 || rc == 137 )); then
      reason="time-out after ${TEST_TIMEOUT:-600} s"
    elif (( rc != 0 )); then
      reason="exit code $rc"
    elif ! grep -q -E "^$tb( [^:]*)?: [0-9]+ passed, 0 failed[[:space:]]*$" "$log"; then
      if grep -q -E "^$tb( [^:]*)?: [0-9]+ passed, [0-9]+ failed" "$log"; then
        reason="failed checks"
      else
        reason="no summary line"
      fi
    fi
  fi

  # Known failures are listed as "test build simulator : reason"
  local known=""
  if [[ -f ${KNOWN_FAILURES:-} ]]; then
    known=$(awk -v t="$test" -v b="$build" -v s="$sim" \
      '$1 == t && $2 == b && $3 == s { print; exit }' "$KNOWN_FAILURES")
  fi

  local status
  if [[ -z $reason ]]; then
    status=$([[ -n $known ]] && echo fixed || echo pass)
  else
    status=$([[ -n $known ]] && echo known || echo fail)
  fi
  printf '%-6s %-28s %-6s %-10s %s\n' "$status" "$test" "$build" "$sim" "$reason" | tee "$result"
}

# =============================================================================
# Summary
# =============================================================================

summary() {
  local dir=$1
  find "$dir" -name '*.result' -print0 | sort -z | xargs -0 -r cat > "$dir/summary.txt"
  awk '
    $1 == "fail"  { failed++; list = list "  " $0 "\n" }
    $1 == "known" { known++ }
    $1 == "fixed" { passed++; fixed = fixed "  " $0 "\n" }
    $1 == "pass"  { passed++ }
    END {
      if (fixed != "") printf "known failures that now pass:\n%s", fixed
      if (list != "") printf "failures:\n%s", list
      printf "%d known failures\n", known
      printf "%d passed, %d failed\n", passed, failed
      exit (failed > 0)
    }' "$dir/summary.txt"
}

case ${1:-} in
  list) shift; list_top "$@" ;;
  run) shift; run_one "$@" ;;
  summary) shift; summary "$@" ;;
  *) echo "usage: testrun.sh list|run|summary ..." >&2; exit 2 ;;
esac
