#!/usr/bin/env bash
# Runs every SymbiYosys proof under dv/formal (the common cells, the FMA
# addend-path invariant and the residue path's far-addend check, the
# clock-gate region controller's hold counter, the quiesce sequencer's states
# and the scrubber's read-wait bound; all tasks of each .sby) and the eqy
# equivalence check of the mutant m01 at both path widths
# (dv/formal/fma_m01/run_eqy.sh p53 and p24).
# Work folders go under build/common/formal/. Exits non-zero when a tool is
# missing, when no task is found, or when any task does not prove (FAIL,
# UNKNOWN, ERROR or time-out all count as failures). The last line is the
# verdict: "formal: N proved, N not proved".
set -u
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
out="$root/build/common/formal"
for tool in sby yosys yosys-smtbmc yices-smt2 eqy yosys-abc; do
  command -v "$tool" > /dev/null || { echo "formal: FAIL missing tool $tool"; exit 1; }
done
mkdir -p "$out"
status=0
proved=0
failed=0
start=$SECONDS
for sby_file in "$here"/*/*.sby; do
  [ -f "$sby_file" ] || continue
  cell="$(basename "$sby_file" .sby)"
  dir="$(dirname "$sby_file")"
  tasks="$(sed -n '/^\[tasks\]/,/^\[/p' "$sby_file" | grep -v '^\[' | grep -v '^\s*$')"
  if [ -z "$tasks" ]; then
    echo "FAIL ${cell}: no task in $(basename "$sby_file")"
    failed=$((failed + 1))
    status=1
    continue
  fi
  for task in $tasks; do
    work="$out/${cell}_${task}"
    rm -rf "$work"
    if (cd "$dir" && timeout 600 sby -f -d "$work" "$(basename "$sby_file")" "$task" \
        > "$work.log" 2>&1) && grep -q "DONE (PASS" "$work.log"; then
      echo "PASS ${cell} ${task}"
      proved=$((proved + 1))
    else
      echo "FAIL ${cell} ${task} (log: ${work}.log)"
      failed=$((failed + 1))
      status=1
    fi
  done
done
# eqy: the mutant m01 against the original aligner, each path width
for task in p53 p24; do
  work="$out/eqy_m01_${task}"
  if EQY_TIMEOUT=300 bash "$here/fma_m01/run_eqy.sh" "$task" "$work" > "$work.log" 2>&1 \
      && tail -n 1 "$work.log" | grep -q "^eqy m01 ${task}: PASS (equivalent)$"; then
    echo "PASS eqy_m01 ${task}"
    proved=$((proved + 1))
  else
    echo "FAIL eqy_m01 ${task} (log: ${work}.log)"
    failed=$((failed + 1))
    status=1
  fi
done
if [ $((proved + failed)) -eq 0 ]; then
  echo "formal: FAIL no proof found under dv/formal"
  status=1
fi
echo "formal: $((SECONDS - start)) s"
echo "formal: ${proved} proved, ${failed} not proved"
exit $status
