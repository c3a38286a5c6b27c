#!/usr/bin/env bash
# Feed-through check (architecture chapter, Timing between units): every
# combinational path from a unit input to a unit output in the unit's
# synthesized netlist must be listed in the unit chapter's feed-through table
# (".. feed-throughs: <module>" before an RST simple table with the columns
# input, output, budget, reason), within its budget; and every path from a
# top-level input port to a top-level output port of the whole ogv_top (its
# glue linked with every unit's netlist) in the table "ogv_top" of the
# integration guide.
# Usage: feedthrough.sh [--no-synth] [edge|safety ...]
#   (default: both configurations, synthesized first)
#   --no-synth      checks the netlists that the last unit-by-unit synthesis
#                   (syn/run_units.sh, make synth) left in
#                   build/syn/<config>-units/, without synthesizing; a
#                   missing netlist fails. OGV_UNITS_WORK=<folder> reads them
#                   from another folder of that layout (one configuration;
#                   nothing is written there).
#   OGV_UNITS="<module> ..." checks only the modules named: unit modules of
#                   the split (a repeated unit's second module is <unit>_1)
#                   and ogv_top (the whole design; it needs every unit's
#                   netlist). Without --no-synth, syn/run_units.sh then
#                   synthesizes only the unit modules named, or all of them
#                   and the glue when ogv_top is named.
# For each configuration OpenSTA lists each netlist's input-to-output paths
# with their delay at the slow corner (syn/feedthrough.tcl; ports as named at
# the unit's flat-port boundary, a bus as one port; for ogv_top the units
# each pair's worst path passes through), syn/sta_log_check.sh checks the
# link, and syn/feedthrough_check.py compares the lists with the tables in
# doc/. Prints every list (to copy into a table) and fails on a path not
# listed, a budget exceeded, a module without a table, a malformed table, a
# missing netlist, a link fault, an unparsed line or a step that did not run.
set -uo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
synth=1
if [ "${1:-}" = --no-synth ]; then
  synth=0
  shift
fi
configs="${*:-edge safety}"
jobs="${OGV_SYNTH_JOBS:-3}"
only="${OGV_UNITS:-}"
out="$root/build/syn/feedthrough"
mkdir -p "$out"
rm -f "$out/lists.txt"
if [ -n "${OGV_UNITS_WORK:-}" ] && { [ "$synth" = 1 ] || [ "$(wc -w <<< "$configs")" != 1 ]; }; then
  echo "feedthrough: FAIL: OGV_UNITS_WORK needs --no-synth and one configuration"; exit 1
fi
named() { [ -z "$only" ] || grep -qw -- "$1" <<< "$only"; }
status=0
lists=()
for cfg in $configs; do
  case "$cfg" in edge | safety) ;; *) echo "feedthrough: FAIL: unknown configuration $cfg"; exit 1 ;; esac
  work="${OGV_UNITS_WORK:-$root/build/syn/$cfg-units}"
  if [ "$synth" = 1 ]; then
    units="$only"
    named ogv_top && units=""  # the whole design needs every unit and the glue
    units="$(sed 's/\bogv_top\b//g' <<< "$units" | xargs)"
    echo "feedthrough: $cfg: unit synthesis (syn/run_units.sh $cfg netlists${units:+, $units})"
    if ! OGV_UNITS="$units" bash "$root/syn/run_units.sh" "$cfg" netlists \
        > "$out/$cfg-units.log" 2>&1; then
      tail -20 "$out/$cfg-units.log"
      echo "feedthrough: FAIL: $cfg: unit synthesis failed; see $out/$cfg-units.log"
      status=1
      continue
    fi
  else
    echo "feedthrough: $cfg: netlists of the last synthesis in $work (not synthesized)"
  fi
  if [ ! -s "$work/split/modules.txt" ]; then
    echo "feedthrough: FAIL: $cfg: no $work/split/modules.txt (no unit-by-unit synthesis)"
    status=1
    continue
  fi
  for m in $only; do
    if [ "$m" != ogv_top ] && ! awk -v m="$m" '$1 == m {f = 1} END {exit !f}' \
        "$work/split/modules.txt"; then
      echo "feedthrough: FAIL: $cfg: no unit module $m"; exit 1
    fi
  done
  libs="$(make -C "$out" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    OGV_ROOT="$root" OGV_CONFIG="$cfg" OGV_TOP=ogv_top WORK_HOME="$out/flow" \
    print-WC_LIB_FILES 2> /dev/null | sed -n 's/^WC_LIB_FILES: //p')"
  [ -n "$libs" ] || { echo "feedthrough: FAIL: no Liberty files from the flow"; exit 1; }
  res() { echo "$work/$1/results/asap7/ogv_${cfg}_$1/base/1_2_yosys.v"; }
  # every unit module on its own, then the whole ogv_top (its glue linked with
  # every unit's netlist: the paths between the top level's ports)
  all_nets="$(res ogv_top)"
  while read -r module unit _; do
    all_nets="$all_nets $(res "$module")"
    named "$module" && echo "$module $unit $(res "$module")"
  done < "$work/split/modules.txt" > "$out/$cfg-checks.txt"
  named ogv_top && echo "ogv_top ogv_top $all_nets" >> "$out/$cfg-checks.txt"
  while read -r module unit nets; do
    list="$out/$cfg-$module.txt"
    lists+=("$cfg $module $unit $list")
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    (
      rm -f "$list" "$list.log" "$list.check"
      for net in $nets; do
        [ -s "$net" ] || { echo "no netlist $net" > "$list.log"; exit 1; }
      done
      OGV_STA_LIBS_WC="$libs" OGV_FT_NETLISTS="$nets" OGV_FT_TOP="$module" \
        "${OPENSTA_EXE:-sta}" -no_init -no_splash -exit "$root/syn/feedthrough.tcl" \
        < /dev/null > "$list.log" 2>&1 && grep -E "^ogv_ft " "$list.log" > "$list"
      # a module, cell or port the link did not find, an error or an unknown
      # warning: no list
      bash "$root/syn/sta_log_check.sh" "$list.log" > "$list.check" || rm -f "$list"
    ) &
  done < "$out/$cfg-checks.txt"
done
wait
[ "${#lists[@]}" -gt 0 ] || { echo "feedthrough: FAIL: nothing checked"; exit 1; }
printf "%s\n" "${lists[@]}" > "$out/lists.txt"
python3 "$root/syn/feedthrough_check.py" --doc "$root/doc" --lists "$out/lists.txt" || status=1
for l in "${lists[@]}"; do  # missing netlists and the link checks that failed
  f="$(awk '{print $4}' <<< "$l")"
  grep -s "^no netlist" "$f.log"
  [ -f "$f.check" ] && ! grep -q "no link fault" "$f.check" && cat "$f.check"
done
[ "$status" -eq 0 ] && echo "feedthrough: PASS" || echo "feedthrough: FAIL"
exit "$status"
