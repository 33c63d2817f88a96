#!/usr/bin/env bash
# =============================================================================
# gls.sh : netlist simulation in Poppy from X
# =============================================================================
set -euo pipefail

kind=$1
build=$2
netlist=$3
out=$4
test=${5:-}
limit=${GLS_TIMEOUT:-1800}
seed=${SEED:-1}
root=${ALB_ROOT:?ALB_ROOT must point at the repository}
kits=${PDK_ROOT:?PDK_ROOT must name the folder of the process kits}

case $build in
  large) param=0 ;;
  small) param=1 ;;
  *) echo "gls: unknown build $build" >&2; exit 2 ;;
esac

case $kind in
  top)
    top=tb_top
    name="gls $test $build"
    [[ -n $test ]] || { echo "gls: no test named" >&2; exit 2; }
    ;;
  reset)
    top=tb_gls_reset
    name="gls-reset $build"
    ;;
  *) echo "gls: unknown kind $kind" >&2; exit 2 ;;
esac

fail() {
  echo "$name: FAIL ($1)"
  exit 1
}

# =============================================================================
# Netlist
# =============================================================================

[[ -s $netlist ]] || fail "no netlist at $netlist"
grep -q '^module alb_top\b' "$netlist" || fail "no module alb_top in $netlist"
netlist=$(realpath "$netlist")

rm -rf "$out"
mkdir -p "$out"
cd "$out"

# =============================================================================
# File list
# =============================================================================

# Include folders and packages of an RTL list, in order, through -f and -F
rtl_packages() {
  local list=$1
  local -a words
  local line i word
  while IFS= read -r line || [[ -n $line ]]; do
    line=${line%%//*}
    line=${line//'${ALB_ROOT}'/$root}
    line=${line//'${PDK_ROOT}'/$kits}
    read -r -a words <<< "$line"
    for ((i = 0; i < ${#words[@]}; i++)); do
      word=${words[i]}
      case $word in
        +incdir+* | +define+*) echo "$word" ;;
        -f | -F)
          i=$((i + 1))
          word=${words[i]}
          [[ $word == /* ]] || word=$(dirname "$list")/$word
          rtl_packages "$word"
          ;;
        *_pkg.sv) echo "$word" ;;
      esac
    done
  done < "$list"
}

# The netlist stands in for the RTL, so the testbench lists take the RTL's
# packages alone
if [[ $kind == top ]]; then
  rtl_packages "$root/rtl/alb.f" > files.f
  grep -v -F '${ALB_ROOT}/rtl/alb.f' "$root/dv/tb/files.f" >> files.f
else
  echo "-f $root/dv/gls/reset.f" > files.f
fi
echo "-f $root/dv/gls/models.f" >> files.f

# =============================================================================
# Run
# =============================================================================

args=(-f files.f "$netlist" --top "$top" -GBUILD=$param +seed=$seed
      -nospecify --timescale 1ns/1ps)
[[ $kind == top ]] && args+=("+TEST=$test")
echo "poppy sim ${args[*]}" > command.txt

start=$SECONDS
status=0
timeout --kill-after=30 "$limit" poppy sim "${args[@]}" > run.log 2>&1 || status=$?
elapsed=$((SECONDS - start))

[[ $status -eq 124 || $status -eq 137 ]] && fail "time-out after $limit s, log in $out/run.log"

if [[ $kind == top ]]; then
  summary=$(grep -E "^tb_top $test $build: [0-9]+ passed, [0-9]+ failed$" run.log || true)
else
  summary=$(grep -E "^tb_gls_reset $build: [0-9]+ passed, [0-9]+ failed$" run.log || true)
  grep -E "^tb_gls_reset $build: .* first unknown" run.log || true
fi
[[ -n $summary ]] || fail "no summary line, exit code $status, log in $out/run.log"
echo "$summary"

if [[ $status -ne 0 || ! $summary =~ \ 0\ failed$ ]]; then
  fail "exit code $status after $elapsed s, log in $out/run.log"
fi
echo "$name: PASS ($elapsed s)"
