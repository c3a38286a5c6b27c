#!/usr/bin/env bash
# Lint of the shipped configurations: Verilator -Wall and slang on the whole
# design (RTL, bound checkers), Verible's format check on every
# SystemVerilog file and a 100-column line check of the files under rtl/.
# Any tool missing or any finding fails. The Verilator and slang runs go side
# by side.
set -uo pipefail
cd "$(dirname "$0")/.."
status=0
for tool in verilator slang verible-verilog-format awk; do
  command -v "$tool" > /dev/null || { echo "lint: missing tool $tool"; exit 1; }
done
mkdir -p build/lint
# The four tool runs are independent: they run side by side, each with its log;
# the format check runs meanwhile, and the results are read in a fixed order.
pids=()
for cfg in 0 1; do
  verilator --lint-only -Wall --top-module ogv_top -GCONFIG="$cfg" \
    lint/*.vlt -f rtl/ogv_top.f -f rtl/ogv_chk.f > "build/lint/verilator_$cfg.log" 2>&1 &
  pids+=("$!")
  slang --top ogv_top -G CONFIG="$cfg" -f rtl/ogv_top.f -f rtl/ogv_chk.f \
    > "build/lint/slang_$cfg.log" 2>&1 &
  pids+=("$!")
done
echo "lint: verible format check"
nfmt=0
while IFS= read -r f; do
  nfmt=$((nfmt + 1))
  if ! verible-verilog-format --flagfile=lint/verible.flags "$f" | cmp -s - "$f"; then
    echo "lint: not formatted: $f"; status=1
  fi
done < <(git ls-files --cached --others --exclude-standard '*.sv' '*.svh' '*.v')
[ "$nfmt" -gt 0 ] || { echo "lint: no SystemVerilog file found"; status=1; }
echo "lint: $nfmt files format-checked"
# Line length (coding standard: 100 columns) of every source file under rtl/,
# comments included; the format check above does not flag long comments.
echo "lint: line length (100 columns) under rtl/"
nlen=0
while IFS= read -r f; do
  nlen=$((nlen + 1))
  if ! LC_ALL=C.UTF-8 awk -v max=100 'length($0) > max {
      printf "lint: line over %d columns: %s:%d (%d)\n", max, FILENAME, FNR, length($0); bad = 1
    } END { exit bad }' "$f"; then
    status=1
  fi
done < <(git ls-files --cached --others --exclude-standard \
  'rtl/*.sv' 'rtl/*.svh' 'rtl/*.v' 'rtl/*.f' 'rtl/*.py')
[ "$nlen" -gt 0 ] || { echo "lint: no file under rtl/ found"; status=1; }
echo "lint: $nlen files under rtl/ length-checked"
k=0
for cfg in 0 1; do
  for tool in verilator slang; do
    echo "lint: $tool CONFIG=$cfg"
    if ! wait "${pids[$k]}"; then
      cat "build/lint/${tool}_$cfg.log"; status=1
    fi
    k=$((k + 1))
  done
done
[ "$status" -eq 0 ] && echo "lint: PASS" || echo "lint: FAIL"
exit "$status"
