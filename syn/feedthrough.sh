#!/usr/bin/env bash
# Feed-through check (architecture chapter, Timing between units): every
# combinational path from a unit input to a unit output in the unit's
# synthesized netlist must be listed in the unit chapter's feed-through table
# (".. feed-throughs: <module>" before an RST simple table with the columns
# input, output, budget, reason), within its budget.
# Usage: feedthrough.sh [edge|safety ...]   (default: both configurations)
#   OGV_UNITS="<module> ..." checks only the unit modules named (not the
#   whole ogv_top); syn/run_units.sh then synthesizes only those.
# For each configuration syn/run_units.sh synthesizes every unit of ogv_top
# (the units of the split, each module of a repeated unit) and the glue,
# then OpenSTA lists each unit netlist's input-to-output paths with their
# delay at the slow corner (syn/feedthrough.tcl; ports as named at the unit's
# flat-port boundary, a bus as one port), and the same for the whole ogv_top
# (glue and units linked: the top level's port-to-port paths, table
# "ogv_top"), and syn/feedthrough_check.py compares them with the tables in
# doc/. Prints every unit's list (to copy into a table)
# and fails on a path not listed, a budget exceeded, a unit without a table,
# a malformed table or a step that did not run.
set -uo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
configs="${*:-edge safety}"
jobs="${OGV_SYNTH_JOBS:-3}"
out="$root/build/syn/feedthrough"
mkdir -p "$out"
status=0
lists=()
for cfg in $configs; do
  case "$cfg" in edge | safety) ;; *) echo "feedthrough: FAIL: unknown configuration $cfg"; exit 1 ;; esac
  work="$root/build/syn/$cfg-units"
  echo "feedthrough: $cfg: unit synthesis (syn/run_units.sh $cfg netlists)"
  if ! bash "$root/syn/run_units.sh" "$cfg" netlists > "$out/$cfg-units.log" 2>&1; then
    tail -20 "$out/$cfg-units.log"
    echo "feedthrough: FAIL: $cfg: unit synthesis failed; see $out/$cfg-units.log"
    status=1
    continue
  fi
  libs="$(make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    OGV_ROOT="$root" OGV_CONFIG="$cfg" OGV_TOP=ogv_top WORK_HOME="$work" \
    print-WC_LIB_FILES 2> /dev/null | sed -n 's/^WC_LIB_FILES: //p')"
  [ -n "$libs" ] || { echo "feedthrough: FAIL: no Liberty files from the flow"; exit 1; }
  res() { echo "$work/$1/results/asap7/ogv_${cfg}_$1/base/1_2_yosys.v"; }
  # every unit module on its own, then the whole ogv_top (its glue linked with
  # every unit's netlist: the paths between the top level's ports)
  all_nets="$(res ogv_top)"
  while read -r module unit _; do
    all_nets="$all_nets $(res "$module")"
    if [ -z "${OGV_UNITS:-}" ] || grep -qw "$module" <<< "$OGV_UNITS"; then
      echo "$module $unit $(res "$module")"
    fi
  done < "$work/split/modules.txt" > "$out/$cfg-checks.txt"
  [ -z "${OGV_UNITS:-}" ] && echo "ogv_top ogv_top $all_nets" >> "$out/$cfg-checks.txt"
  while read -r module unit nets; do
    list="$out/$cfg-$module.txt"
    lists+=("$cfg $module $unit $list")
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    (
      rm -f "$list"
      for net in $nets; do
        [ -s "$net" ] || { echo "no netlist $net" > "$list.log"; exit 1; }
      done
      OGV_STA_LIBS_WC="$libs" OGV_FT_NETLISTS="$nets" OGV_FT_TOP="$module" \
        "${OPENSTA_EXE:-sta}" -no_init -no_splash -exit "$root/syn/feedthrough.tcl" \
        < /dev/null > "$list.log" 2>&1 && grep -E "^ogv_ft " "$list.log" > "$list"
      # a module or port the link did not find (OpenSTA makes a black box)
      if grep -qiE "^(Warning|Error).*(not found|no port|unknown)" "$list.log"; then
        rm -f "$list"
      fi
    ) &
  done < "$out/$cfg-checks.txt"
done
wait
[ "${#lists[@]}" -gt 0 ] || { echo "feedthrough: FAIL: no unit checked"; exit 1; }
printf "%s\n" "${lists[@]}" > "$out/lists.txt"
python3 "$root/syn/feedthrough_check.py" --doc "$root/doc" --lists "$out/lists.txt" || status=1
[ "$status" -eq 0 ] && echo "feedthrough: PASS" || echo "feedthrough: FAIL"
exit "$status"
