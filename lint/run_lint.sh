#!/usr/bin/env bash
# Lint of the shipped configurations: Verilator -Wall and slang on the whole
# design (RTL, bound checkers), and Verible's format check on every
# SystemVerilog file. Any tool missing or any finding fails.
set -uo pipefail
cd "$(dirname "$0")/.."
status=0
for tool in verilator slang verible-verilog-format; do
  command -v "$tool" > /dev/null || { echo "lint: missing tool $tool"; exit 1; }
done
mkdir -p build/lint
for cfg in 0 1; do
  echo "lint: verilator -Wall CONFIG=$cfg"
  if ! verilator --lint-only -Wall --top-module ogv_top -GCONFIG="$cfg" \
      lint/*.vlt -f rtl/ogv_top.f -f rtl/ogv_chk.f > "build/lint/verilator_$cfg.log" 2>&1; then
    cat "build/lint/verilator_$cfg.log"; status=1
  fi
  echo "lint: slang CONFIG=$cfg"
  if ! slang --top ogv_top -G CONFIG="$cfg" -f rtl/ogv_top.f -f rtl/ogv_chk.f \
      > "build/lint/slang_$cfg.log" 2>&1; then
    cat "build/lint/slang_$cfg.log"; status=1
  fi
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
[ "$status" -eq 0 ] && echo "lint: PASS" || echo "lint: FAIL"
exit "$status"
