#!/usr/bin/env bash
# Unit-by-unit synthesis of ogv_top on ASAP7 and static timing of the whole
# design from the units' netlists (OpenROAD-flow-scripts and its OpenSTA).
# Usage: run_units.sh edge|safety [netlists]
# 1. The flow elaborates ogv_top in build/syn/<config>-ogv_top/ (the folder
#    of syn/run_synth.sh).
# 2. syn/split_units.tcl writes every unit module (a repeated unit with other
#    parameters is another module) and the glue (ogv_top with the units as
#    black boxes) to build/syn/<config>-units/split/; a file that did not
#    change keeps its date, so that the flow redoes only the units whose
#    design changed.
# 3. The flow synthesizes each unit module and the glue on its own (flat),
#    OGV_SYNTH_JOBS of them at a time (default 3), largest first, each in
#    build/syn/<config>-units/<module>/, and OpenSTA times each unit alone
#    with the SDC (syn/sta_netlists.tcl).
# 4. OpenSTA links the glue's netlist with every unit's netlist and times the
#    whole design with the SDC at the flow's corners (slow WC, fast BC):
#    worst setup and hold slack, total negative slack, the worst endpoints and
#    the units the worst paths pass through (whole_sta.log); the link is
#    checked by syn/sta_log_check.sh (also on each unit's own timing log).
# With "netlists" the run stops after the synthesis of step 3, without the
# timing (syn/feedthrough.sh and syn/run_pnr.sh use it). The netlists of
# step 3 are the sign-off's: syn/run_gls.sh runs the gate-level test on the
# glue's linked with every unit's, and syn/run_pnr.sh lays out each unit
# module from its own, in its folder of step 3 (the flow continues from its
# synthesis result there). Each module is synthesized once; a run resumes
# from the modules already synthesized. OGV_UNITS="<module> ..." restricts
# step 3 to the modules named (no glue, no step 4).
# Prints one line per unit (cells, area, wall time of its synthesis, setup
# and hold slack alone) and the figures of the whole design. Fails when a
# step fails or a figure is missing.
set -uo pipefail
cfg="${1:-edge}"
mode="${2:-all}"
root="$(cd "$(dirname "$0")/.." && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
jobs="${OGV_SYNTH_JOBS:-3}"
case "$cfg" in edge | safety) ;; *) echo "units: FAIL: unknown configuration $cfg"; exit 1 ;; esac
case "$mode" in all | netlists) ;; *) echo "units: FAIL: unknown mode $mode"; exit 1 ;; esac
top_work="$root/build/syn/$cfg-ogv_top"
work="$root/build/syn/$cfg-units"
split="$work/split"
mkdir -p "$top_work" "$work" "$split"
t0=$(date +%s)

flow() {  # flow WORK_DIR TOP [make arguments]: the flow's make in WORK_DIR
  local w="$1" top="$2"
  shift 2
  make -C "$w" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    OGV_ROOT="$root" OGV_CONFIG="$cfg" OGV_TOP="$top" WORK_HOME="$w" \
    NUM_CORES="${NUM_CORES:-1}" "$@"
}
results() { echo "$1/results/asap7/ogv_${cfg}_$2/base"; }
reports() { echo "$1/reports/asap7/ogv_${cfg}_$2/base"; }

# 1. elaboration
elab="$(results "$top_work" ogv_top)/1_1_yosys_canonicalize.rtlil"
if ! flow "$top_work" ogv_top "$elab" > "$work/elab.log" 2>&1; then
  tail -20 "$work/elab.log"
  echo "units: FAIL: elaboration failed; see $work/elab.log"; exit 1
fi
echo "units: $cfg: elaborated ($(( $(date +%s) - t0 )) s)"

# 2. split
rm -rf "$split.new"
if ! OGV_RTLIL="$elab" OGV_UNITS_DIR="$split.new" \
    yosys -q -l "$work/split.log" -c "$root/syn/split_units.tcl" > /dev/null 2>&1 \
    || [ ! -s "$split.new/modules.txt" ] || [ ! -s "$split.new/glue.v" ]; then
  echo "units: FAIL: the split into units failed; see $work/split.log"; exit 1
fi
for f in "$split.new"/*; do
  cmp -s "$f" "$split/$(basename "$f")" || cp "$f" "$split/"
done
for f in "$split"/*.v; do  # a module that is no longer there
  [ -e "$split.new/$(basename "$f")" ] || rm -f "$f"
done
rm -rf "$split.new"
# largest first (size of the elaborated file), so that the longest runs start
modules="$(awk '{print $1}' "$split/modules.txt" | while read -r m; do
  echo "$(stat -c %s "$split/$m.v") $m"; done | sort -rn | awk '{print $2}')"
[ -n "$modules" ] || { echo "units: FAIL: no unit module"; exit 1; }
only="${OGV_UNITS:-}"
if [ -n "$only" ]; then  # named modules only: no glue, no whole-design timing
  for m in $only; do
    grep -qx "$m" <<< "$modules" || { echo "units: FAIL: no unit module $m"; exit 1; }
  done
  modules="$(for m in $modules; do grep -qw "$m" <<< "$only" && echo "$m"; done)"
fi
echo "units: $cfg: modules: $(echo $modules)"

# Liberty files of the flow's corners, for OpenSTA
libs="$(flow "$work" ogv_top print-WC_LIB_FILES print-BC_LIB_FILES 2> /dev/null)"
export OGV_STA_LIBS_WC OGV_STA_LIBS_BC
OGV_STA_LIBS_WC="$(sed -n "s/^WC_LIB_FILES: //p" <<< "$libs")"
OGV_STA_LIBS_BC="$(sed -n "s/^BC_LIB_FILES: //p" <<< "$libs")"
if [ -z "$OGV_STA_LIBS_WC" ] || [ -z "$OGV_STA_LIBS_BC" ]; then
  echo "units: FAIL: no Liberty files from the flow"; exit 1
fi
sta_run() {  # sta_run LOG TOP NETLIST...: syn/sta_netlists.tcl
  local log="$1" top="$2"
  shift 2
  OGV_STA_TOP="$top" OGV_STA_NETLISTS="$*" OGV_STA_SDC="$root/syn/constraints.sdc" \
    OGV_STA_REPORT="$(dirname "$log")/$(basename "$log" .log).rpt" \
    "${OPENSTA_EXE:-sta}" -no_init -no_splash -exit "$root/syn/sta_netlists.tcl" > "$log" 2>&1
}

# 3. one job per unit module and one for the glue
unit_job() {  # unit_job MODULE
  local m="$1" w="$work/$1" s rc extra=()
  mkdir -p "$w"
  rm -f "$w/status"
  s=$(date +%s)
  if [ "$m" = ogv_top ]; then
    extra=(OGV_FILES="$split/glue.v" SYNTH_BLACKBOXES="$(awk '{print $1}' "$split/modules.txt" | tr '\n' ' ')")
  else
    extra=(OGV_FILES="$split/$m.v")
  fi
  local net
  net="$(results "$w" "$m")/1_2_yosys.v"
  flow "$w" "$m" "${extra[@]}" "$net" > "$w/flow.log" 2>&1
  rc=$?
  echo "$(( $(date +%s) - s ))" > "$w/synth_seconds"
  if [ "$rc" -ne 0 ] || [ ! -s "$net" ]; then
    echo "synth_failed" > "$w/status"; return 1
  fi
  if [ "$m" != ogv_top ] && [ "$mode" = all ]; then
    sta_run "$w/sta.log" "$m" "$net" || { echo "sta_failed" > "$w/status"; return 1; }
    # a link fault, an error or an unknown warning (syn/sta_log_check.sh)
    bash "$root/syn/sta_log_check.sh" "$w/sta.log" > "$w/sta_check.log" \
      || { echo "sta_link_failed (see $w/sta_check.log)" > "$w/status"; return 1; }
  fi
  echo ok > "$w/status"
}
jobs_list="$modules"
[ -z "$only" ] && jobs_list="$modules ogv_top"
for m in $jobs_list; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  echo "units: $cfg: $m: synthesis started"
  unit_job "$m" &
done
wait

status=0
fig() { awk -v k="$2" '$1 == "ogv_sta" && $2 == k {print $3}' "$1" 2> /dev/null; }
stat_cells() {  # standard cells and macros of a flat netlist
  grep -m1 -E "^ *[0-9]+ +[^ ]+ +cells$" "$1" 2> /dev/null | awk '{print $1}'
}
stat_area() { grep -m1 "Chip area" "$1" 2> /dev/null | awk '{print $NF}'; }
printf "%-16s %9s %11s %7s %10s %10s\n" module cells area_um2 synth_s setup_ws hold_ws
total_cells=0
for m in $jobs_list; do
  w="$work/$m"
  st="$(cat "$w/status" 2> /dev/null)"
  stat="$(reports "$w" "$m")/synth_stat.txt"
  cells="$(stat_cells "$stat")"
  area="$(stat_area "$stat")"
  ws="-"; hs="-"
  if [ "$m" != ogv_top ] && [ "$mode" = all ]; then
    ws="$(fig "$w/sta.log" setup_ws)"; hs="$(fig "$w/sta.log" hold_ws)"
  fi
  printf "%-16s %9s %11s %7s %10s %10s\n" "$m" "${cells:-?}" "${area:-?}" \
    "$(cat "$w/synth_seconds" 2> /dev/null)" "${ws:-?}" "${hs:-?}"
  if [ "$st" != ok ] || [ -z "$cells" ] || [ -z "$area" ] || [ -z "$ws" ] || [ -z "$hs" ]; then
    echo "units: FAIL: $m: ${st:-no status}; see $w/flow.log and $w/sta.log"; status=1
  else
    total_cells=$((total_cells + cells))
  fi
done
[ "$status" -eq 0 ] || exit 1
echo "units: $cfg: $total_cells cells in the netlists above (the glue's count includes its unit instances), synthesis done after $(( $(date +%s) - t0 )) s"
[ "$mode" = netlists ] || [ -n "$only" ] && exit 0

# 4. the whole design: the glue's netlist and every unit's
nets="$(results "$work/ogv_top" ogv_top)/1_2_yosys.v"
for m in $modules; do nets="$nets $(results "$work/$m" "$m")/1_2_yosys.v"; done
s=$(date +%s)
if ! sta_run "$work/whole_sta.log" ogv_top $nets; then
  tail -20 "$work/whole_sta.log"
  echo "units: FAIL: timing of the whole design failed; see $work/whole_sta.log"; exit 1
fi
echo "units: $cfg: whole-design timing $(( $(date +%s) - s )) s (report $work/whole_sta.rpt)"
grep -E "^ogv_sta " "$work/whole_sta.log"
for k in unlinked setup_ws setup_tns hold_ws setup_ws_WC setup_ws_BC hold_ws_WC hold_ws_BC \
    setup_tns_WC cdc_bounded cdc_unbounded; do
  v="$(fig "$work/whole_sta.log" "$k")"
  if ! [[ "$v" =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
    echo "units: FAIL: figure $k missing or not a number in $work/whole_sta.log"; status=1
  fi
done
[ "$(fig "$work/whole_sta.log" cdc_unbounded)" = 0 ] || {
  echo "units: FAIL: a path between the clock domains without a crossing bound"; status=1; }
[ "$(fig "$work/whole_sta.log" done)" = 1 ] || { echo "units: FAIL: timing run incomplete"; status=1; }
# The link: a module or cell that no netlist defines (a black box), a port of
# a unit that the glue names but the unit's netlist has not, an error, or a
# warning that syn/sta_log_check.sh does not know fails. A plain grep for
# "not found" would also match the Liberty warnings that the fast- and
# slow-corner libraries' different timing arcs give (warning 1111), which
# say nothing about the netlists; the script lists the warnings it accepts,
# by number and text, with the reason for each. The leaf instances without
# a Liberty cell are counted too (figure unlinked).
if ! bash "$root/syn/sta_log_check.sh" "$work/whole_sta.log"; then
  echo "units: FAIL: the netlists do not link cleanly"; status=1
fi
[ "$(fig "$work/whole_sta.log" unlinked)" = 0 ] || {
  echo "units: FAIL: instances without a Liberty cell (ogv_sta unlinked_instance lines)"; status=1; }
# the targets of the architecture chapter (Timing between units): reported,
# not a failure of the run
ws="$(fig "$work/whole_sta.log" setup_ws)"
awk -v v="$ws" 'BEGIN { exit !(v >= 0) }' && verdict=met || verdict="NOT MET"
echo "units: $cfg: whole design: no negative setup slack: $verdict (setup WS $ws ps)"
for m in $modules; do
  v="$(fig "$work/$m/sta.log" setup_ws)"
  awk -v v="$v" 'BEGIN { exit !(v >= 250) }' && verdict=met || verdict="NOT MET"
  echo "units: $cfg: $m alone: at least 250 ps of setup slack: $verdict ($v ps)"
done
echo "units: $cfg: done after $(( $(date +%s) - t0 )) s"
exit "$status"
