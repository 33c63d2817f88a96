#!/usr/bin/env bash
# =============================================================================
# pnr_unit.sh : synthesis, layout, netlist or equivalence run of one unit
# =============================================================================
#
# pnr_unit.sh synth|layout|netlist|equiv UNIT RINGS SPC RUN_DIR

set -euo pipefail

step=$1
unit=$2
rings=$3
spc=$4
run=$(realpath -m "$5")

: "${ALB_ROOT:?}"
: "${PDK_ROOT:?}"
: "${FLOW_HOME:?}"
threads=${SYNTH_THREADS:-2}
equiv_budget=${EQUIV_BUDGET:-3000}

kit=$PDK_ROOT/ihp-sg13g2/libs.ref
cells=$kit/sg13g2_stdcell
sram=$kit/sg13g2_sram

# =============================================================================
# Libraries
# =============================================================================

# The cell library goes first because it sets the units
libs=(--lib "$cells/lib/sg13g2_stdcell_slow_1p08V_125C.lib")
for lib in "$sram"/lib/RM_IHPSG13_*P_*_bm_bist_slow_1p08V_125C.lib; do
  libs+=(--lib "$lib")
done

lefs=(--lef "$cells/lef/sg13g2_tech.lef" --lef "$cells/lef/sg13g2_stdcell.lef")
for lef in "$sram"/lef/RM_IHPSG13_*P_*_bm_bist.lef; do
  lefs+=(--lef "$lef")
done

# Synthesis and the reference read one copy of the RTL, taken at synthesis
design=(--top "$unit" -G "NUM_RINGS=$rings" -G "SPC=$spc" -f "$run/source/rtl/alb.f")

# =============================================================================
# Synthesis
# =============================================================================

synth() {
  local dir=$run/synth
  rm -rf "$dir" "$run/source" "$run/flow" "$run/equiv"
  mkdir -p "$dir" "$run/source"
  cp -r "$ALB_ROOT/rtl" "$run/source/rtl"
  git -C "$ALB_ROOT" rev-parse HEAD > "$run/source/revision.txt"
  git -C "$ALB_ROOT" diff --stat -- rtl >> "$run/source/revision.txt"
  cd "$dir"

  # Synthesis aims at 12 ns as the full-size run does, and the layout is timed
  # at the real period
  ALB_ROOT=$run/source ALB_SYNTH_PERIOD=12.0 gatesyn "${design[@]}" "${libs[@]}" "${lefs[@]}" \
    --sdc "$ALB_ROOT/syn/alb.sdc" --reset rst_ni --same-polarity \
    --tie-cells sg13g2_tielo L_LO sg13g2_tiehi L_HI \
    --dont-use sg13g2_lgcp_1 --dont-use sg13g2_sighold \
    --dont-use sg13g2_slgcp_1 --dont-use sg13g2_dfrbp_2 \
    --ignore-assertions --effort medium --threads "$threads" \
    --stages "$dir/stages" --stat "$dir/stat.txt" -o "$dir/$unit.v" > synth.log 2>&1

  grep -o 'RM_IHPSG13_[A-Za-z0-9_]*' "$unit.v" | sort -u > macros.txt || true
  python3 - "$dir/stat.txt" "$sram/lef" macros.txt > core.txt <<'EOF'
import math, re, sys
stat, lef_dir, macro_list = sys.argv[1:]
text = open(stat).read()
total = float(re.search(r"^\s*\d+\s+([\d.]+)\s+cells$", text, re.M).group(1))
port_bits = int(re.search(r"^\s*(\d+)\s+- port bits$", text, re.M).group(1))
macros = []
for name in open(macro_list).read().split():
    size = re.search(r"SIZE\s+([\d.]+)\s+BY\s+([\d.]+)", open(f"{lef_dir}/{name}.lef").read())
    count = sum(int(m) for m in re.findall(rf"^\s*(\d+)\s+[\d.]+\s+{name}$", text, re.M))
    macros += [(float(size.group(1)), float(size.group(2)))] * count
cell_area = total - sum(width * height for width, height in macros)

# Macros sit in a grid of the largest one with its halo and a channel, and
# the rest of the core holds the cells at 45 % of the rows
halo = 50.0
width = max((w for w, _ in macros), default=0.0) + halo
height = max((h for _, h in macros), default=0.0) + halo
blocked = len(macros) * width * height


def fits(side):
    if side * side - blocked < cell_area / 0.45:
        return False
    return not macros or (side // width) * (side // height) >= len(macros)


# Pins take every track of Metal2 and Metal3, with a fifth to spare
side = max(100.0, port_bits * 1.2 / (2 / 0.48 + 2 / 0.42))
while not fits(side):
    side += 10.0
print(int(math.ceil(side / 10.0) * 10))
EOF
}

# =============================================================================
# Layout
# =============================================================================

flow_results() {
  echo "$run/flow/results/ihp-sg13g2/$unit/r${rings}s${spc}"
}

# The flow runs as a make of its own, serial, with no settings of the calling
# make. The netlist and constraints stand in for the flow's own synthesis, so
# make is told they are up to date.
flow_make() {
  local results
  results=$(flow_results)
  cd "$run/flow"
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -j1 -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$ALB_ROOT/syn/pnr/config.mk" WORK_HOME="$run/flow" \
    ALB_UNIT="$unit" ALB_RINGS="$rings" ALB_SPC="$spc" \
    ALB_NETLIST="$run/synth/$unit.v" ALB_CORE="$(cat "$run/synth/core.txt")" \
    ALB_MACROS="$(tr '\n' ' ' < "$run/synth/macros.txt")" \
    OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$threads" \
    -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" "$@"
}

layout() {
  local results
  results=$(flow_results)
  rm -rf "$run/flow"
  mkdir -p "$results"
  cp "$run/synth/$unit.v" "$results/1_2_yosys.v"
  cp "$ALB_ROOT/syn/alb.sdc" "$results/1_2_yosys.sdc"

  # The last stage of the flow merges the kit's cell and macro GDS
  flow_make "$results/6_final.v" "$results/6_final.sdc" "$results/6_final.gds" \
    "$run/flow/logs/ihp-sg13g2/$unit/r${rings}s${spc}/6_report.log" > "$run/layout.log" 2>&1
}

# Routed netlist as CDL with the cell and macro netlists appended, for LVS
netlist() {
  flow_make run RUN_SCRIPT="$ALB_ROOT/syn/pnr/lvs_netlist.tcl" RUN_LOG_NAME_STEM=6_lvs_netlist \
    > "$run/netlist.log" 2>&1
}

# =============================================================================
# Equivalence
# =============================================================================

equiv() {
  local dir=$run/equiv
  rm -rf "$dir"
  mkdir -p "$dir/in"
  cd "$dir"

  ALB_ROOT=$run/source gatesyn ref "${design[@]}" "${libs[@]}" --ignore-assertions \
    -o in/ref.v --findings in/ref.found > ref.log 2>&1
  cp "$(flow_results)/6_final.v" in/net.v
  cp -r "$run/synth/stages" in/st

  # Where the reference holds x, the netlist may take any value for it, as
  # the reference writer asks
  local golden_x=free
  if grep -qE '^(x|undriven|full_case|parallel_case) ' in/ref.found; then
    golden_x=dont_care
  fi

  local lib_list
  lib_list=$(printf "'%s', " "$cells/lib/sg13g2_stdcell_slow_1p08V_125C.lib" \
    "$sram"/lib/RM_IHPSG13_*P_*_bm_bist_slow_1p08V_125C.lib)
  cat > job.yaml <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
hints: ['in/st']
budget_wall_s: $equiv_budget
threads: $threads
report_json: 'report.json'
log_file: 'equiv.log'
EOF

  local status=0
  eqcheck --config job.yaml > run.log 2>&1 || status=$?
  echo "$status" > exit_code
  return "$status"
}

"$step"
