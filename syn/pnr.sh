#!/usr/bin/env bash
# Layout of one design with the stock flow and its sign-off checks: syn/pnr.sh UNIT
# With --check, the checks run again on the layout already in build/syn_UNIT.
set -uo pipefail

cd "$(dirname "$0")/.."
design=${1:?usage: syn/pnr.sh UNIT [--check]}
mode=${2:-}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
export TMPDIR=/tmp

# The flow gets 0.3 ns of extra hold at the output ports (see the SDC), the
# sign-off does not.
flow=(env SQ_OUTPUT_HOLD_GUARD=0.3 make -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG=syn/config.mk DESIGN="$design" NUM_CORES="${NUM_CORES:-4}")
fail() { echo "pnr.sh: $design: $*" >&2; exit 1; }

case $mode in
  "")
    start=$(date +%s)
    "${flow[@]}" finish || fail "flow did not finish"
    minutes=$(( ($(date +%s) - start + 59) / 60 ))
    ;;
  --check) minutes=- ;;
  *) fail "unknown option $mode" ;;
esac

settings=$("${flow[@]}" -s print-RESULTS_DIR print-REPORTS_DIR print-LOG_DIR \
  print-SLOW_LIB_FILES print-FAST_LIB_FILES) || fail "no flow settings"
setting() { sed -n "s/^$1: //p" <<<"$settings"; }

results=$(setting RESULTS_DIR)
reports=$(setting REPORTS_DIR)
logs=$(setting LOG_DIR)
export SLOW_LIB_FILES=$(setting SLOW_LIB_FILES)
export FAST_LIB_FILES=$(setting FAST_LIB_FILES)

# A corner without its own Liberty files would be timed with the other's.
for corner in slow fast; do
  files=$(setting ${corner^^}_LIB_FILES)
  [[ -n $files ]] || fail "no $corner Liberty files"
  for lib in $files; do
    [[ $(basename "$lib") == *_${corner}_* ]] || fail "$lib is not a $corner corner library"
  done
done
export SQ_RESULTS=$results
export SQ_SDC=$PWD/syn/constraint.sdc
export SQ_SIGNOFF_DIR=build/syn_$design/signoff
export SQ_SIGNOFF=$SQ_SIGNOFF_DIR/signoff.txt

for file in "$results/6_final.odb" "$results/6_final.spef" \
    "$logs/5_2_route.log"; do
  [[ -s $file ]] || fail "$file missing"
done

# router violations, from the last count of the detailed router
drc=$(sed -n 's/.*Number of violations = \([0-9][0-9]*\).*/\1/p' "$logs/5_2_route.log" | tail -1)
[[ -n $drc ]] || fail "no violation count in 5_2_route.log"

# routed nets and slack at both corners
mkdir -p "$SQ_SIGNOFF_DIR"
rm -f "$SQ_SIGNOFF"
env -u SQ_OUTPUT_HOLD_GUARD openroad -no_splash -exit syn/signoff.tcl \
    >"$SQ_SIGNOFF_DIR/signoff.log" 2>&1 ||
  { cat "$SQ_SIGNOFF_DIR/signoff.log" >&2; fail "sign-off step failed"; }
[[ -s $SQ_SIGNOFF ]] || fail "$SQ_SIGNOFF missing"

# Every figure must be there and parse, or the run fails.
declare -A figure
read_figure() {
  local number
  number=$(awk -v key="$1" -v corner="${2:-}" \
    '$1 == key && (corner == "" || $2 == corner) {print $NF}' "$SQ_SIGNOFF")
  [[ $number =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || fail "no figure for $1 ${2:-} in $SQ_SIGNOFF"
  figure[$1${2:+ $2}]=$number
}
read_figure nets
read_figure unrouted
read_figure antenna
read_figure unchecked
for check in setup hold; do
  for corner in slow fast; do
    read_figure $check $corner
  done
done
grep -q '^clock ' "$SQ_SIGNOFF" || fail "no clock in $SQ_SIGNOFF"

# Designs with the RX timestamp sampler or the DDMTD samplers must report
# their figures, so a check whose paths went missing fails here.
case $design in
  mac) measured=(toggle) ;;
  dmtd) measured=(dmtd_leg dmtd_skew) ;;
  oc | bc | oc_test) measured=(toggle dmtd_leg dmtd_skew) ;;
  *) measured=() ;;
esac
# The toggle gets 2.5 of its 4 ns, which leaves room for the setup time,
# the DDMTD leg mismatch and clk_dmtd skew, and the jitter of both clocks.
declare -A limit=([toggle]=2.5 [dmtd_leg]=0.4 [dmtd_skew]=0.1)
for check in "${measured[@]}"; do
  for corner in slow fast; do
    read_figure $check $corner
  done
done

# Every domain runs at 62.5 MHz, the DDMTD helper 1 ps per cycle slower.
clock_errors=$(awk '$1 == "clock" {
    period = ($2 == "clk_dmtd") ? "16.001" : "16.000"
    if ($3 != period) print $2 " " $3 " ns"
  }' "$SQ_SIGNOFF")

{
  echo "design $design nets ${figure[nets]} unrouted ${figure[unrouted]} drc $drc" \
    "antenna ${figure[antenna]} unchecked ${figure[unchecked]} minutes $minutes"
  grep '^clock ' "$SQ_SIGNOFF"
  for check in setup hold "${measured[@]}"; do
    for corner in slow fast; do
      echo "$check $corner ${figure[$check $corner]}"
    done
  done
} | tee "$SQ_SIGNOFF_DIR/summary.txt"

status=0
[[ ${figure[unrouted]} -eq 0 ]] || { echo "pnr.sh: $design: ${figure[unrouted]} unrouted nets" >&2; status=2; }
[[ $drc -eq 0 ]] || { echo "pnr.sh: $design: $drc router violations" >&2; status=2; }
[[ ${figure[antenna]} -eq 0 ]] || { echo "pnr.sh: $design: ${figure[antenna]} nets with antenna violations" >&2; status=2; }
[[ ${figure[unchecked]} -eq 0 ]] ||
  { echo "pnr.sh: $design: ${figure[unchecked]} untimed ports or endpoints, see $SQ_SIGNOFF_DIR/unchecked.txt" >&2; status=2; }
[[ -z $clock_errors ]] || { echo "pnr.sh: $design: clock period not 16 ns: $clock_errors" >&2; status=2; }
for check in setup hold; do
  for corner in slow fast; do
    slack=${figure[$check $corner]}
    if awk -v slack="$slack" 'BEGIN {exit !(slack < 0)}'; then
      echo "pnr.sh: $design: negative $check slack $slack ns at the $corner corner" >&2
      status=2
    fi
  done
done
for check in "${measured[@]}"; do
  for corner in slow fast; do
    value=${figure[$check $corner]}
    if awk -v value="$value" -v limit="${limit[$check]}" 'BEGIN {exit !(value > limit)}'; then
      echo "pnr.sh: $design: $check $value ns at the $corner corner, above ${limit[$check]} ns" >&2
      status=2
    fi
  done
done
exit $status
