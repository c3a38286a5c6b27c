#!/usr/bin/env bash
# Place and route on ASAP7 (OpenROAD-flow-scripts, stock flow, one design
# configuration syn/config.mk and one SDC syn/constraints.sdc).
# Usage: run_pnr.sh safety|edge [unit[,unit...]]
# Synthesizes ogv_top in build/syn/<config>-ogv_top/ (the folder of
# run_synth.sh, so an existing synthesis is reused). Up to 40,000 cells the
# whole design is laid out there; past that, syn/split_units.tcl writes each
# unit of ogv_top (a repeated unit once) as elaborated in the configuration,
# and each unit, or only those named (then only the elaboration runs first,
# without the whole synthesis and the gate-level test), is laid out in
# build/pnr/<config>/<unit>/, smallest first. Before the layout the
# synthesized netlist runs the gate-level test (syn/run_gls.sh). After each layout
# syn/pnr_check.tcl prints its figures: routing, DRC violations, clock
# periods, ports without an I/O delay, and worst setup and hold slack and
# total negative slack at the slow (WC) and fast (BC) corners (ps). Fails
# when a step fails, a figure is missing, a net is unrouted, the router
# leaves a DRC violation, a clock is not at its stated period, a port has no
# delay, or a slack is negative.
set -uo pipefail
cfg="${1:-safety}"
only="${2:-}"
root="$(cd "$(dirname "$0")/.." && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
max_cells=40000
clk_period=2500
pclk_period=10000
status=0

flow() {  # flow WORK_DIR TOP [make arguments]: the flow's make in WORK_DIR
  local work="$1" top="$2"
  shift 2
  make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    OGV_ROOT="$root" OGV_CONFIG="$cfg" OGV_TOP="$top" WORK_HOME="$work" \
    NUM_CORES="${NUM_CORES:-2}" "$@"
}

synth_cells() {  # synth_cells WORK_DIR: standard cells after synthesis
  local stat
  stat="$(find "$1/reports" -name 'synth_stat.txt' 2> /dev/null | head -1)"
  [ -n "$stat" ] && grep -m1 -E "^ *[0-9]+ +[^ ]+ +cells$" "$stat" | awk '{print $1}'
}

# layout WORK_DIR TOP [OGV_FILES=...]: flow to the final step, then the
# figures; returns non-zero when the layout does not meet every requirement
layout() {
  local work="$1" top="$2" v bad=0
  shift 2
  mkdir -p "$work"
  echo "pnr: $top: layout in $work (log pnr_flow.log)"
  if ! flow "$work" "$top" "$@" finish > "$work/pnr_flow.log" 2>&1; then
    tail -20 "$work/pnr_flow.log"
    echo "pnr: $top: flow failed; see $work/pnr_flow.log"
    return 1
  fi
  flow "$work" "$top" "$@" RUN_SCRIPT="$root/syn/pnr_check.tcl" \
    RUN_LOG_NAME_STEM=ogv_pnr_check run > "$work/pnr_check.log" 2>&1
  grep -E "^ogv_pnr " "$work/pnr_check.log" > "$work/pnr_figures.txt"
  echo "ogv_pnr cells $(synth_cells "$work")" >> "$work/pnr_figures.txt"
  local drc_rpt
  drc_rpt="$(find "$work/reports" -name '5_route_drc.rpt' | head -1)"
  if [ -n "$drc_rpt" ]; then
    echo "ogv_pnr drc_violations $(grep -c 'violation type' "$drc_rpt")" >> "$work/pnr_figures.txt"
  fi
  sed "s/^ogv_pnr /pnr: $top: /" "$work/pnr_figures.txt"
  figure() { awk -v k="$1" '$2 == k {print $3}' "$work/pnr_figures.txt"; }
  need() {  # need FIGURE OP VALUE: the figure exists and compares as stated
    v="$(figure "$1")"
    if [ -z "$v" ]; then
      echo "pnr: $top: figure $1 missing"; bad=1
    elif ! awk -v v="$v" -v w="$3" -v op="$2" 'BEGIN {
        if (v !~ /^-?[0-9.]+$/) exit 1
        if (op == "==") exit !(v + 0 == w + 0)
        if (op == ">=") exit !(v + 0 >= w + 0) }'; then
      echo "pnr: $top: $1 = $v, required $2 $3"; bad=1
    fi
  }
  [ "$(figure parasitics)" = "spef" ] || { echo "pnr: $top: no extracted parasitics"; bad=1; }
  need routed == 1
  need drc_violations == 0
  need period_clk == "$clk_period"
  if [ "$top" = ogv_top ] || [ "$(figure period_pclk)" != none ]; then
    need period_pclk == "$pclk_period"
  fi
  need ports_without_delay == 0
  for corner in WC BC; do
    need "setup_ws_$corner" ">=" 0
    need "hold_ws_$corner" ">=" 0
  done
  [ "$bad" -eq 0 ] && echo "pnr: $top: PASS" || echo "pnr: $top: FAIL"
  return "$bad"
}

top_work="$root/build/syn/$cfg-ogv_top"
mkdir -p "$top_work"
if [ -n "$only" ]; then
  # named units only: the split needs the elaborated design, not the whole
  # synthesis; no gate-level test and no whole-design layout in this mode
  elab="$top_work/results/asap7/ogv_${cfg}_ogv_top/base/1_1_yosys_canonicalize.rtlil"
  if ! flow "$top_work" ogv_top "$elab" > "$top_work/pnr_elab.log" 2>&1; then
    tail -20 "$top_work/pnr_elab.log"
    echo "pnr: FAIL: elaboration failed; see $top_work/pnr_elab.log"; exit 1
  fi
  echo "pnr: units named ($only): layout of those units only"
  cells=$((max_cells + 1))
else
  if ! flow "$top_work" ogv_top synth > "$top_work/pnr_synth.log" 2>&1; then
    tail -20 "$top_work/pnr_synth.log"
    echo "pnr: FAIL: synthesis failed; see $top_work/pnr_synth.log"; exit 1
  fi
  cells="$(synth_cells "$top_work")"
  [ -n "$cells" ] || { echo "pnr: FAIL: no cell count after synthesis"; exit 1; }
  echo "pnr: $cfg ogv_top: $cells cells after synthesis"
  # gate-level netlist test of the synthesized netlist (syn/run_gls.sh): a
  # failure fails make pnr; the layout runs anyway
  if [ "$cfg" = safety ]; then
    bash "$root/syn/run_gls.sh" "$cfg" || { echo "pnr: gate-level test failed"; status=1; }
  else
    echo "pnr: gate-level test not run: it is written for the safety-monitor configuration"
  fi
fi

if [ "$cells" -le "$max_cells" ]; then
  layout "$top_work" ogv_top || status=1
else
  echo "pnr: past $max_cells cells: layout unit by unit"
  units_dir="$root/build/pnr/$cfg/units"
  mkdir -p "$units_dir"
  rtlil="$(find "$top_work/results" -name '1_1_yosys_canonicalize.rtlil' | head -1)"
  [ -n "$rtlil" ] || { echo "pnr: FAIL: no elaborated design of ogv_top"; exit 1; }
  # split into a fresh folder; only files that changed replace the old ones,
  # so that the flow redoes only the units whose design changed
  rm -rf "$units_dir.new"
  if ! OGV_RTLIL="$rtlil" OGV_UNITS_DIR="$units_dir.new" \
      yosys -q -l "$units_dir.log" -c "$root/syn/split_units.tcl" > /dev/null 2>&1 \
      || [ ! -s "$units_dir.new/units.txt" ]; then
    echo "pnr: FAIL: the split into units failed; see $units_dir.log"; exit 1
  fi
  for f in "$units_dir.new"/*; do
    cmp -s "$f" "$units_dir/$(basename "$f")" || cp "$f" "$units_dir/"
  done
  rm -rf "$units_dir.new"
  # smallest first (size of the elaborated file), so that figures come early
  units="$(awk '{print $1}' "$units_dir/units.txt" | while read -r u; do
    echo "$(stat -c %s "$units_dir/$u.v") $u"; done | sort -n | awk '{print $2}')"
  if [ -n "$only" ]; then
    for u in ${only//,/ }; do
      grep -qx "$u" <<< "$units" || { echo "pnr: FAIL: no unit $u"; exit 1; }
    done
    units="${only//,/ }"
  fi
  echo "pnr: units: $(echo $units)"
  for u in $units; do
    layout "$root/build/pnr/$cfg/$u" "$u" OGV_FILES="$units_dir/$u.v" || status=1
  done
  echo "pnr: summary (ps)"
  printf "%-14s %7s %6s %4s %9s %9s %9s %9s\n" unit cells routed drc \
    setup_WC setup_BC hold_WC hold_BC
  for u in $units; do
    f="$root/build/pnr/$cfg/$u/pnr_figures.txt"
    g() { [ -f "$f" ] && awk -v k="$1" '$2 == k {print $3}' "$f"; }
    printf "%-14s %7s %6s %4s %9s %9s %9s %9s\n" "$u" "$(g cells)" "$(g routed)" \
      "$(g drc_violations)" "$(g setup_ws_WC)" "$(g setup_ws_BC)" "$(g hold_ws_WC)" \
      "$(g hold_ws_BC)"
  done
fi
[ "$status" -eq 0 ] && echo "pnr: PASS" || echo "pnr: FAIL"
exit "$status"
