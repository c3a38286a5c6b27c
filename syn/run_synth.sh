#!/usr/bin/env bash
# Synthesis and post-synthesis timing on ASAP7 (OpenROAD-flow-scripts).
# Usage: run_synth.sh edge|safety [top_module]
#   top_module may be a wrapper in syn/wrap/ (e.g. ogv_misc_syn).
#   OGV_SYNTH_EXTRA="<synth arguments>" (syn/config.mk) adds arguments to
#   Yosys's synth command, e.g. -noshare.
# ogv_top of the main configuration (edge, make synth) is synthesized unit by
# unit and timed whole by syn/run_units.sh (syn/config.mk says why). ogv_top
# of the safety-monitor configuration is synthesized flat here; that netlist
# is laid out nowhere (make pnr lays out the unit-by-unit netlists) and only
# the gate-level test's --flat mode (syn/run_gls.sh safety --flat) runs on it.
# Otherwise runs the flow's synth and synth-report steps in
# build/syn/<config>-<top>/ and prints the worst negative slack and total
# negative slack of the slow corner. Fails when a step fails or the report
# has no timing figures.
set -uo pipefail
cfg="${1:-edge}"
top="${2:-ogv_top}"
root="$(cd "$(dirname "$0")/.." && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
if [ "$cfg" = edge ] && [ "$top" = ogv_top ]; then
  exec bash "$root/syn/run_units.sh" edge
fi
# a run with extra synth arguments (OGV_SYNTH_EXTRA, syn/config.mk) in a
# folder of its own: build/syn/<config>-<top>-<arguments without the dashes>
extra="$(tr -dc 'a-z0-9_' <<< "${OGV_SYNTH_EXTRA:-}")"
work="$root/build/syn/$cfg-$top${extra:+-$extra}"
mkdir -p "$work"
# A unit with interface ports is synthesized through its flat-port wrapper in
# syn/wrap/ (named as the top), read after the design files.
if [ -f "$root/syn/wrap/$top.sv" ]; then
  OGV_FILES="$(bash "$root/syn/filelist.sh" "$root" syn | tr '\n' ' ') $root/syn/wrap/$top.sv"
  export OGV_FILES
fi
make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  OGV_ROOT="$root" OGV_CONFIG="$cfg" OGV_TOP="$top" \
  WORK_HOME="$work" NUM_CORES="${NUM_CORES:-2}" synth-report > "$work/flow.log" 2>&1
rc=$?
log="$(find "$work/logs" -name '1_2_yosys_metrics.log' 2>/dev/null | head -1)"
if [ "$rc" -ne 0 ] || [ -z "$log" ]; then
  echo "synth: flow failed (rc=$rc); see $work/flow.log"; tail -30 "$work/flow.log"; exit 1
fi
make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  OGV_ROOT="$root" OGV_CONFIG="$cfg" OGV_TOP="$top" \
  WORK_HOME="$work" RUN_SCRIPT="$root/syn/sta.tcl" RUN_LOG_NAME_STEM=ogv_sta run \
  > "$work/sta.log" 2>&1 || { echo "synth: timing run failed; see $work/sta.log"; exit 1; }
stat="$(find "$work/reports" -name 'synth_stat.txt' | head -1)"
[ -n "$stat" ] || { echo "synth: no synthesis statistics"; exit 1; }
if grep -q "=== design hierarchy ===" "$stat"; then
  # hierarchical synthesis: the top's count and area include its submodules
  cells="$(awk -v top="$top" '/=== design hierarchy ===/ { h = 1 }
    h && $3 == top { print $1; exit }' "$stat")"
  [ -n "$cells" ] || { echo "synth: no cell count of $top in $stat"; exit 1; }
  echo "   $cells cells (including submodules)"
  grep -m1 "Chip area for top module" "$stat" || { echo "synth: no top area"; exit 1; }
else
  grep -m1 -E "cells$" "$stat"
  grep -m1 -iE "Chip area" "$stat"
fi
grep -E "^ogv_sta" "$work/sta.log" || { echo "synth: no timing figures in $work/sta.log"; exit 1; }
grep -qx "ogv_sta cdc_unbounded 0" "$work/sta.log" || {
  echo "synth: a path between the clock domains without a crossing bound (or no count)"; exit 1; }
