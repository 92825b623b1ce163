#!/usr/bin/env bash
# Synthesis and slow-corner timing of one design: syn/synth.sh [oc|bc|UNIT]
set -euo pipefail

cd "$(dirname "$0")/.."
design=${1:-oc}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
export TMPDIR=/tmp

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG=syn/config.mk DESIGN="$design"
  NUM_CORES="${NUM_CORES:-$(nproc)}")

# synthesis, with make's own failures reported as a run failure
"${flow[@]}" synth || exit 1

# flow settings of this design
settings=$("${flow[@]}" -s print-DESIGN_NAME print-TECH_LEF print-SC_LEF print-ADDITIONAL_LEFS \
  print-SLOW_LIB_FILES print-RESULTS_DIR print-REPORTS_DIR) || exit 1
setting() { sed -n "s/^$1: //p" <<<"$settings"; }

export SQ_TOP=$(setting DESIGN_NAME)
export SQ_LEFS="$(setting TECH_LEF) $(setting SC_LEF) $(setting ADDITIONAL_LEFS)"
export SQ_SLOW_LIBS=$(setting SLOW_LIB_FILES)
export SQ_NETLIST=$(setting RESULTS_DIR)/1_2_yosys.v
export SQ_SDC=$PWD/syn/constraint.sdc
export SQ_REPORTS=build/syn_$design/timing
stat=$(setting REPORTS_DIR)/synth_stat.txt

for file in "$SQ_NETLIST" "$stat"; do
  [[ -s $file ]] || { echo "synth.sh: $file missing" >&2; exit 1; }
done

mkdir -p "$SQ_REPORTS"
cp "$stat" "$SQ_REPORTS/synth_stat.txt"

# timing
openroad -no_splash -exit syn/timing.tcl >"$SQ_REPORTS/timing.log" 2>&1 || {
  cat "$SQ_REPORTS/timing.log" >&2
  exit 1
}
summary=$SQ_REPORTS/timing_summary.txt
[[ -s $summary ]] || { echo "synth.sh: $summary missing" >&2; exit 1; }

# A hierarchical run ends its statistics with the totals of the whole
# design, after the per-module sections.
totals=$SQ_REPORTS/synth_totals.txt
awk '/=== design hierarchy ===/ {block = ""} {block = block $0 "\n"}
  END {printf "%s", block}' "$stat" >"$totals"
cells=$(awk '/ cells$/ {value = $1} END {print value}' "$totals")
macros=$(awk '/RM_IHPSG13_/ {count += $1} END {print count + 0}' "$totals")
area=$(awk '/Chip area for (top )?module/ {value = $NF} END {print value}' "$stat")
[[ -n $cells && -n $area ]] || { echo "synth.sh: no cell count or area in $stat" >&2; exit 1; }

# cells of each kept unit
units=$SQ_REPORTS/units.txt
awk '/=== design hierarchy ===/ {hier = 1; next} / wires$/ {hier = 0}
  hier && /^ +[0-9]+ +[0-9.E+-]+ +[a-z_]+\$/ {print $1, $3}' \
  "$stat" >"$units"

{
  echo "design $design top $SQ_TOP cells $cells macros $macros area $area"
  cat "$units"
  cat "$summary"
} | tee "$SQ_REPORTS/summary.txt"

worst=$(awk '/^worst/ {print $2}' "$summary")
if [[ -z $worst ]] || awk -v slack="$worst" 'BEGIN {exit !(slack < 0)}'; then
  echo "synth.sh: $design fails setup at the slow corner (worst slack ${worst:-unknown})" >&2
  exit 2
fi
