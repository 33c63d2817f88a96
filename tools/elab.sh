#!/usr/bin/env bash
# =============================================================================
# elab.sh : synthesis lint of alb_top for one build
# =============================================================================
set -euo pipefail

build=$1
log=$2
root=${ALB_ROOT:?ALB_ROOT must point at the repository}
sram=${PDK_ROOT:?PDK_ROOT must name the folder of the process kits}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
waivers=$root/tools/elab.waive

case $build in
  large) param=0 ;;
  small) param=1 ;;
  *) echo "elab: unknown build $build" >&2; exit 2 ;;
esac

# Kit SRAM models, read as trusted sources
models=(--ours "$sram/RM_IHPSG13_1P_core_behavioral_bm_bist.v"
        --ours "$sram/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v")
for model in "$sram"/RM_IHPSG13_[12]P_[0-9]*_bm_bist.v; do
  models+=(--ours "$model")
done

# Lint run
status=0
gatesyn lint --top alb_top --rules chip --no-latches -GBUILD=$param \
  "${models[@]}" -f "$root/rtl/alb.f" > "$log" 2>&1 || status=$?

# Waivers, each with a comment line above it
patterns=$(mktemp)
trap 'rm -f "$patterns"' EXIT
awk -v file="$waivers" '
  /^[[:space:]]*$/ { reason = 0; next }
  /^#/ { reason = 1; next }
  !reason { printf "%s:%d: waiver without a reason\n", file, NR > "/dev/stderr"; bad = 1; next }
  { print }
  END { exit bad }
' "$waivers" > "$patterns"

# Findings
findings=$(grep -E '^(Warning|ERROR|Error)' "$log" | grep -v -E -f "$patterns" || true)
if [[ $status -ne 0 || -n $findings ]]; then
  echo "elab $build: FAIL (exit code $status, findings below, log in $log)"
  [[ -n $findings ]] && echo "$findings"
  exit 1
fi
echo "elab $build: clean"
