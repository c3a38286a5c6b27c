#!/usr/bin/env bash
# Equivalence check of the mutant m01 (dv/mutants/mutants.tsv) with eqy: the
# FMA aligner (ogv_fma_align) with its inputs constrained as the formatter
# drives them and its extension as the residue path reads it
# (ogv_fma_align_eqv), original against mutated, at one path width.
# Usage: run_eqy.sh p53|p24 WORKDIR [GATE]   (WORKDIR for example
#        build/common/formal/eqy_m01_p53; GATE: an aligner file to check in
#        place of the mutant, to see the check fail on a fault that is not
#        equivalent)
# The mutated aligner is written into WORKDIR from the table's old and new
# text (the one line of the file equal to the old text is replaced); the
# eqy configuration is ogv_fma_m01.eqy with the path width and the files
# filled in. Exits 0 only when eqy ends with DONE (PASS) and reports the
# designs equivalent; a missing tool or file, an old text found other than
# once, an unchanged copy, a failed, undecided or unfinished proof and a
# time-out (EQY_TIMEOUT seconds, default 300) exit non-zero. The last line
# is the verdict.
set -u
task="${1:-}"
work="${2:-}"
gate="${3:-}"
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
table="$root/dv/mutants/mutants.tsv"
timeout_s="${EQY_TIMEOUT:-300}"
case "$task" in
  p53) prec=53 ;;
  p24) prec=24 ;;
  *) echo "eqy m01: FAIL: unknown task '$task' (p53 or p24)"; exit 1 ;;
esac
[ -n "$work" ] || { echo "eqy m01: FAIL: no work folder given"; exit 1; }
for tool in eqy yosys sby yosys-abc; do
  command -v "$tool" > /dev/null || { echo "eqy m01: FAIL: missing tool $tool"; exit 1; }
done
rm -rf "$work"
mkdir -p "$work"
work="$(cd "$work" && pwd)"
# the table row: id, kind, file, line, old text, new text, ...
row="$(awk -F '\t' '$1 == "m01"' "$table")"
[ -n "$row" ] || { echo "eqy m01: FAIL: no row m01 in $table"; exit 1; }
file="$(printf '%s\n' "$row" | cut -f 3)"
orig="$root/$file"
[ -f "$orig" ] || { echo "eqy m01: FAIL: no file $file"; exit 1; }
if [ -n "$gate" ]; then
  [ -f "$gate" ] || { echo "eqy m01: FAIL: no file $gate"; exit 1; }
  mutated="$work/gate_$(basename "$file")"
  cp "$gate" "$mutated"
else
  mutated="$work/$(basename "$file")"
  if ! python3 - "$table" "$orig" "$mutated" << 'PY'
import sys
table, orig, mutated = sys.argv[1:4]
row = next(line.rstrip("\n").split("\t") for line in open(table)
           if line.split("\t", 1)[0] == "m01")
old, new = row[4], row[5]
lines = open(orig).read().split("\n")
hits = [i for i, x in enumerate(lines) if x.rstrip() == old.rstrip()]
if len(hits) != 1:
    sys.exit(f"eqy m01: FAIL: old text found {len(hits)} times in {orig}")
lines[hits[0]] = new
open(mutated, "w").write("\n".join(lines))
PY
  then
    exit 1
  fi
fi
if cmp -s "$orig" "$mutated"; then
  echo "eqy m01: FAIL: the mutated copy equals the original"
  exit 1
fi
sed -e "s#@PREC@#$prec#g" -e "s#@GOLD@#$orig#g" -e "s#@GATE@#$mutated#g" \
  -e "s#@WRAP@#$here/ogv_fma_align_eqv.sv#g" "$here/ogv_fma_m01.eqy" > "$work/m01_$task.eqy"
(cd "$work" && TMPDIR="${TMPDIR:-/tmp}" timeout "$timeout_s" eqy -f -j 1 \
  -d "$work/eqy" "m01_$task.eqy" > "$work/eqy.log" 2>&1)
rc=$?
if [ "$rc" -eq 0 ] && grep -q "DONE (PASS" "$work/eqy.log" \
  && grep -q "Successfully proved designs equivalent" "$work/eqy.log" \
  && ! grep -q "Failed to prove" "$work/eqy.log"; then
  echo "eqy m01 $task: PASS (equivalent)"
  exit 0
fi
[ "$rc" -eq 124 ] && echo "eqy m01 $task: time-out after $timeout_s s"
echo "eqy m01 $task: FAIL (rc=$rc, log: $work/eqy.log)"
exit 1
