#!/usr/bin/env bash
# Runs every SymbiYosys proof of the common cells (all tasks of each .sby).
# Work folders go under build/common/formal/. Exits non-zero when any task does not
# prove (FAIL, UNKNOWN, ERROR or timeout all count as failures).
set -u
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
out="$root/build/common/formal"
mkdir -p "$out"
status=0
for sby_file in "$here"/*/*.sby; do
  cell="$(basename "$sby_file" .sby)"
  dir="$(dirname "$sby_file")"
  tasks="$(sed -n '/^\[tasks\]/,/^\[/p' "$sby_file" | grep -v '^\[' | grep -v '^\s*$')"
  for task in $tasks; do
    work="$out/${cell}_${task}"
    rm -rf "$work"
    if (cd "$dir" && timeout 600 sby -f -d "$work" "$(basename "$sby_file")" "$task" \
        > "$work.log" 2>&1) && grep -q "DONE (PASS" "$work.log"; then
      echo "PASS ${cell} ${task}"
    else
      echo "FAIL ${cell} ${task} (log: ${work}.log)"
      status=1
    fi
  done
done
exit $status
