#!/usr/bin/env bash
# Place and route on ASAP7 (OpenROAD-flow-scripts, stock flow, one design
# configuration syn/config.mk and one SDC syn/constraints.sdc).
# Usage: run_pnr.sh safety|edge [module[,module...]]
# 1. syn/run_units.sh <config> netlists synthesizes every unit module of the
#    split and the glue of ogv_top, each once, in
#    build/syn/<config>-units/<module>/ (a module whose design did not change
#    keeps its netlist). The design's cell count is the sum of the unit
#    modules' cells, each times its instances in ogv_top, and the glue's own
#    cells.
# 2. Past 40,000 cells (both configurations): the gate-level test
#    (syn/run_gls.sh, safety-monitor configuration only) runs on the glue's
#    netlist linked with every unit module's netlist; then every unit module
#    (a repeated unit with other parameters is another module,
#    <unit>_1 ...) is laid out from that same netlist, in its synthesis
#    folder, smallest netlist first: the flow continues from the synthesis
#    result there (1_2_yosys.v) and does not synthesize again. Before and
#    after each layout the script checks that the flow's synthesis step is
#    up to date and that the netlist's SHA-256 is the one the gate-level
#    test simulated (build/gls/<config>/netlists.sha256); a module whose
#    netlist differs fails. The gate-level test is not run again when its
#    last result is a pass on the same netlist files. The glue (reset
#    synchronizers, injection decode, lane-compare merge and select, core
#    idle term) is simulated but not laid out (syn/config.mk).
#    Up to 40,000 cells: ogv_top is synthesized flat and laid out whole in
#    build/syn/<config>-ogv_top/, after the gate-level test on that flat
#    netlist (syn/run_gls.sh --flat).
# With modules named, only those are synthesized (no glue) and laid out; no
# gate-level test runs, and each layout says whether its netlist is one that
# the last gate-level test simulated.
# After each layout syn/pnr_check.tcl prints its figures: routing, DRC
# violations, clock periods, ports without an I/O delay, and worst setup and
# hold slack and total negative slack at the slow (WC) and fast (BC) corners
# (ps). Fails when a step fails, a figure is missing, a net is unrouted, the
# router leaves a DRC violation, a clock is not at its stated period, a port
# has no delay, a slack is negative, the gate-level test fails, or a laid-out
# netlist is not the simulated one. A layout resumes from its last finished
# step.
set -uo pipefail
cfg="${1:-safety}"
only="${2:-}"
root="$(cd "$(dirname "$0")/.." && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
case "$cfg" in edge | safety) ;; *) echo "pnr: FAIL: unknown configuration $cfg"; exit 1 ;; esac
max_cells=40000
clk_period=2500
pclk_period=10000
status=0
units_work="$root/build/syn/$cfg-units"
split="$units_work/split"
gls_dir="$root/build/gls/$cfg"

flow() {  # flow WORK_DIR TOP [make arguments]: the flow's make in WORK_DIR
  local work="$1" top="$2"
  shift 2
  make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    OGV_ROOT="$root" OGV_CONFIG="$cfg" OGV_TOP="$top" WORK_HOME="$work" \
    NUM_CORES="${NUM_CORES:-2}" "$@"
}
netlist_of() { echo "$1/results/asap7/ogv_${cfg}_$2/base/1_2_yosys.v"; }

synth_cells() {  # synth_cells WORK_DIR: standard cells after synthesis
  local stat
  stat="$(find "$1/reports" -name 'synth_stat.txt' 2> /dev/null | head -1)"
  [ -n "$stat" ] && grep -m1 -E "^ *[0-9]+ +[^ ]+ +cells$" "$stat" | awk '{print $1}'
}

# simulated WORK_DIR TOP: the netlist's SHA-256 is in the last gate-level
# test's list (prints PASS or FAIL, that test's verdict); fails otherwise
simulated() {
  local net sum
  net="$(netlist_of "$1" "$2")"
  [ -s "$net" ] && [ -s "$gls_dir/netlists.sha256" ] || return 1
  sum="$(sha256sum "$net" | awk '{print $1}')"
  awk -v s="$sum" -v n="$net" '$1 == s && $2 == n { f = 1 } END { exit !f }' \
    "$gls_dir/netlists.sha256" || return 1
  cat "$gls_dir/result" 2> /dev/null || echo "no verdict"
}

# layout WORK_DIR TOP [make arguments]: flow to the final step, then the
# figures; returns non-zero when the layout does not meet every requirement
layout() {
  local work="$1" top="$2" v bad=0
  shift 2
  mkdir -p "$work"
  rm -f "$work/pnr_figures.txt"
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

# 1. unit-by-unit synthesis (all unit modules and the glue, or those named)
if [ -n "$only" ]; then
  echo "pnr: modules named ($only): synthesis and layout of those only, no gate-level test"
  OGV_UNITS="${only//,/ }" bash "$root/syn/run_units.sh" "$cfg" netlists \
    || { echo "pnr: FAIL: unit-by-unit synthesis failed"; exit 1; }
else
  env -u OGV_UNITS bash "$root/syn/run_units.sh" "$cfg" netlists \
    || { echo "pnr: FAIL: unit-by-unit synthesis failed"; exit 1; }
fi
[ -s "$split/modules.txt" ] || { echo "pnr: FAIL: no module list $split/modules.txt"; exit 1; }
modules="$(awk '{print $1}' "$split/modules.txt")"
if [ -n "$only" ]; then
  cells=$((max_cells + 1))
else
  # every unit module times its instances, and the glue's own cells (its
  # count includes one cell per unit instance)
  cells=0
  boxes=0
  while read -r m _ _ insts; do
    c="$(synth_cells "$units_work/$m")"
    [ -n "$c" ] || { echo "pnr: FAIL: no cell count of $m"; exit 1; }
    n="$(wc -w <<< "$insts")"
    cells=$((cells + c * n))
    boxes=$((boxes + n))
  done < "$split/modules.txt"
  c="$(synth_cells "$units_work/ogv_top")"
  [ -n "$c" ] || { echo "pnr: FAIL: no cell count of the glue"; exit 1; }
  cells=$((cells + c - boxes))
  echo "pnr: $cfg ogv_top: $cells cells after the unit-by-unit synthesis" \
    "(the glue $((c - boxes)))"
fi

if [ "$cells" -le "$max_cells" ]; then
  # 2'. small enough: the whole design, synthesized flat, tested and laid out
  top_work="$root/build/syn/$cfg-ogv_top"
  mkdir -p "$top_work"
  if ! flow "$top_work" ogv_top synth > "$top_work/pnr_synth.log" 2>&1; then
    tail -20 "$top_work/pnr_synth.log"
    echo "pnr: FAIL: synthesis failed; see $top_work/pnr_synth.log"; exit 1
  fi
  echo "pnr: $cfg ogv_top: $(synth_cells "$top_work") cells after flat synthesis"
  if [ "$cfg" = safety ]; then
    bash "$root/syn/run_gls.sh" "$cfg" --flat || { echo "pnr: gate-level test failed"; status=1; }
  else
    echo "pnr: gate-level test not run: it is written for the safety-monitor configuration"
  fi
  layout "$top_work" ogv_top || status=1
  [ "$status" -eq 0 ] && echo "pnr: PASS" || echo "pnr: FAIL"
  exit "$status"
fi

# 2. past max_cells: the gate-level test on the linked unit netlists, then
# each unit module laid out from its netlist
echo "pnr: past $max_cells cells: layout unit by unit"
if [ -z "$only" ]; then
  if [ "$cfg" != safety ]; then
    echo "pnr: gate-level test not run: it is written for the safety-monitor configuration"
  elif [ "$(cat "$gls_dir/result" 2> /dev/null)" = PASS ] \
      && [ -s "$gls_dir/netlists.sha256" ] \
      && [ "$(awk '{print $2}' "$gls_dir/netlists.sha256" | sort)" \
        = "$(for m in ogv_top $modules; do netlist_of "$units_work/$m" "$m"; done | sort)" ] \
      && sha256sum --quiet -c "$gls_dir/netlists.sha256" > /dev/null 2>&1; then
    echo "pnr: gate-level test: passed before on these netlist files (build/gls/$cfg);" \
      "not run again"
  else
    bash "$root/syn/run_gls.sh" "$cfg" || { echo "pnr: gate-level test failed"; status=1; }
  fi
fi
# smallest netlist first, so that figures come early
order="$(for m in ${only//,/ }; do echo "$m"; done)"
[ -n "$order" ] || order="$modules"
order="$(for m in $order; do
  echo "$(stat -c %s "$(netlist_of "$units_work/$m" "$m")" 2> /dev/null || echo 0) $m"
done | sort -n | awk '{print $2}')"
echo "pnr: modules: $(echo $order)"
for m in $order; do
  w="$units_work/$m"
  net="$(netlist_of "$w" "$m")"
  args=(OGV_FILES="$split/$m.v")
  # the flow must continue from this netlist, not synthesize again
  if ! flow "$w" "$m" "${args[@]}" -q "$net" > /dev/null 2>&1; then
    echo "pnr: $m: FAIL: the synthesis in $w is not up to date; not laid out"
    status=1; continue
  fi
  if verdict="$(simulated "$w" "$m")"; then
    echo "pnr: $m: the netlist is the one the last gate-level test simulated ($verdict)"
  elif [ -z "$only" ] && [ "$cfg" = safety ]; then
    echo "pnr: $m: FAIL: the netlist is not the one the gate-level test simulated; not laid out"
    status=1; continue
  else
    echo "pnr: $m: the netlist is not one that a gate-level test simulated"
  fi
  sum="$(sha256sum "$net" | awk '{print $1}')"
  layout "$w" "$m" "${args[@]}" || status=1
  if [ "$(sha256sum "$net" | awk '{print $1}')" != "$sum" ]; then
    echo "pnr: $m: FAIL: the flow changed the netlist during the layout"; status=1
  fi
done
echo "pnr: summary (ps)"
printf "%-16s %7s %6s %4s %9s %9s %9s %9s\n" module cells routed drc \
  setup_WC setup_BC hold_WC hold_BC
for m in $order; do
  f="$units_work/$m/pnr_figures.txt"
  g() { [ -f "$f" ] && awk -v k="$1" '$2 == k {print $3}' "$f"; }
  printf "%-16s %7s %6s %4s %9s %9s %9s %9s\n" "$m" "$(g cells)" "$(g routed)" \
    "$(g drc_violations)" "$(g setup_ws_WC)" "$(g setup_ws_BC)" "$(g hold_ws_WC)" \
    "$(g hold_ws_BC)"
done
echo "pnr: ogv_top's glue (reset synchronizers, injection decode, lane-compare merge" \
  "and select, core idle term) is not laid out"
[ "$status" -eq 0 ] && echo "pnr: PASS" || echo "pnr: FAIL"
exit "$status"
