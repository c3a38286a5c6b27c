#!/usr/bin/env bash
# Equivalence check of the mutant m01 (dv/mutants/mutants.tsv) with eqy: the
# FMA lane's addend path (ogv_fma_addend_eqv: formatter, aligner, residue
# path) with the original ogv_fma_align against the same path with the
# mutated one, for one element path.
# Usage: run_eqy.sh p53|p24 WORKDIR   (for example build/common/formal/eqy_m01_p24)
# Not part of make formal: the check has not proved the mutant equivalent
# (test plan, Mutants).
# The mutated aligner is written into WORKDIR from the table's old and new
# text (the one line of the file equal to the old text is replaced); the
# eqy configuration is ogv_fma_m01.eqy with the path width, the file list and
# the two aligner files filled in. Exits 0 only when eqy ends with DONE (PASS)
# and reports the designs equivalent; a missing tool or file, an old text
# found other than once, an unchanged copy, a failed, undecided or unfinished
# proof and a time-out exit non-zero. The last line is the verdict.
set -u
task="${1:-}"
work="${2:-}"
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
table="$root/dv/mutants/mutants.tsv"
timeout_s="${EQY_TIMEOUT:-600}"
case "$task" in
  p53) prec=53 ;;
  p24) prec=24 ;;
  *) echo "eqy m01: FAIL: unknown task '$task' (p53 or p24)"; exit 1 ;;
esac
[ -n "$work" ] || { echo "eqy m01: FAIL: no work folder given"; exit 1; }
for tool in eqy yosys sby yosys-smtbmc yices-smt2; do
  command -v "$tool" > /dev/null || { echo "eqy m01: FAIL: missing tool $tool"; exit 1; }
done
rm -rf "$work"
mkdir -p "$work"
# the table row: id, kind, file, line, old text, new text, ...
row="$(awk -F '\t' '$1 == "m01"' "$table")"
[ -n "$row" ] || { echo "eqy m01: FAIL: no row m01 in $table"; exit 1; }
file="$(printf '%s\n' "$row" | cut -f 3)"
orig="$root/$file"
mutated="$work/$(basename "$file")"
[ -f "$orig" ] || { echo "eqy m01: FAIL: no file $file"; exit 1; }
if ! python3 - "$table" "$orig" "$mutated" << 'EOF'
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
EOF
then
  exit 1
fi
if cmp -s "$orig" "$mutated"; then
  echo "eqy m01: FAIL: the mutated copy equals the original"
  exit 1
fi
files=""
for f in rtl/pkg/ogv_pkg.sv rtl/fpu_common/ogv_fpu_pkg.sv rtl/common/ogv_lzc.sv \
  rtl/common/ogv_residue15.sv rtl/fpu_common/ogv_fp_unpack.sv rtl/fpu_common/ogv_fp_add_pp.sv \
  rtl/fpu_common/ogv_fp_res_chk.sv rtl/fma/ogv_fma_format.sv rtl/fma/ogv_fma_res_path.sv; do
  [ -f "$root/$f" ] || { echo "eqy m01: FAIL: no file $f"; exit 1; }
  files="$files $root/$f"
done
files="$files $here/ogv_fma_addend_eqv.sv"
sed -e "s#@PREC@#$prec#g" -e "s#@FILES@#$files#g" -e "s#@GOLD@#$orig#g" \
  -e "s#@GATE@#$mutated#g" "$here/ogv_fma_m01.eqy" > "$work/m01_$task.eqy"
(cd "$work" && TMPDIR="${TMPDIR:-/tmp}" timeout "$timeout_s" eqy -f -j 1 \
  -d "$work/eqy" "m01_$task.eqy" > "$work/eqy.log" 2>&1)
rc=$?
if [ "$rc" -eq 0 ] && grep -q "DONE (PASS" "$work/eqy.log" \
  && grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
  echo "eqy m01 $task: PASS (equivalent)"
  exit 0
fi
[ "$rc" -eq 124 ] && echo "eqy m01 $task: time-out after $timeout_s s"
echo "eqy m01 $task: FAIL (rc=$rc, log: $work/eqy.log)"
exit 1
