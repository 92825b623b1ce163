#!/usr/bin/env bash
# Reset from X of the synthesized ordinary clock top, in Icarus with the PDK cell models
set -euo pipefail

cd "$(dirname "$0")/../.."
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
: "${PDK_ROOT:?PDK_ROOT must point at the PDK}"

make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG=syn/config.mk DESIGN=oc synth

netlist=build/syn_oc/results/ihp-sg13g2/oc/base/1_2_yosys.v
cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
sram=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
out=build/gate
mkdir -p "$out"
[[ -s $netlist ]] || { echo "run_gate_reset.sh: $netlist missing" >&2; exit 1; }

# The PDK models print a "sorry" for every ifnone path, which -gno-specify
# leaves out anyway.
iverilog -g2012 -gno-specify -DFUNCTIONAL -s sq_gate_reset_tb -o "$out/reset.vvp" \
  dv/gate/sq_gate_reset_tb.v "$netlist" "$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v" \
  "$sram/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v" \
  "$sram/RM_IHPSG13_2P_1024x32_c2_bm_bist.v" "$sram/RM_IHPSG13_2P_1024x16_c2_bm_bist.v" \
  2>"$out/reset_compile.log" || {
  grep -v 'sorry: ifnone' "$out/reset_compile.log" >&2
  exit 1
}
vvp -n "$out/reset.vvp" | tee "$out/reset.log"
grep -q '^PASS' "$out/reset.log"
