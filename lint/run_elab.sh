#!/usr/bin/env bash
# Elaboration check: Yosys (read_slang) reads the whole design of each shipped
# configuration, flattens it and checks that there is no unintended latch, no
# combinational loop, no undriven and no multiply driven net. The one intended
# latch is the clock-gate cell's (ogv_clk_gate). The check fails when the log
# cannot be read or a step did not run.
set -uo pipefail
cd "$(dirname "$0")/.."
command -v yosys > /dev/null || { echo "elab: missing tool yosys"; exit 1; }
mkdir -p build/elab
status=0
for cfg in 0 1; do
  log="build/elab/elab_$cfg.log"
  yosys -q -l "$log" -p "
    read_slang -f rtl/ogv_top.f --top ogv_top -G CONFIG=$cfg;
    hierarchy -check -top ogv_top;
    proc;
    flatten;
    opt_clean;
    tee -o build/elab/check_$cfg.txt check;
    tee -o build/elab/stat_$cfg.txt stat;
    tee -o build/elab/latch_$cfg.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr;
  " > /dev/null 2>&1
  rc=$?
  if [ "$rc" -ne 0 ] || [ ! -s "build/elab/check_$cfg.txt" ]; then
    echo "elab: CONFIG=$cfg yosys failed (rc=$rc); see $log"; tail -20 "$log"; status=1; continue
  fi
  if ! grep -q "Found and reported 0 problems" "build/elab/check_$cfg.txt"; then
    echo "elab: CONFIG=$cfg check found problems:"; grep -iE "warning|problem" "build/elab/check_$cfg.txt" | head -40
    status=1
  fi
  latches=$(grep -v '^$' "build/elab/latch_$cfg.txt" | grep -v 'ogv_clk_gate' || true)
  if [ -n "$latches" ]; then
    echo "elab: CONFIG=$cfg unintended latches:"; echo "$latches"; status=1
  fi
  cells=$(grep -m1 -E "Number of cells" "build/elab/stat_$cfg.txt" | awk '{print $NF}')
  [ -n "$cells" ] || { echo "elab: CONFIG=$cfg no cell count in report"; status=1; }
  echo "elab: CONFIG=$cfg cells=$cells"
done
[ "$status" -eq 0 ] && echo "elab: PASS" || echo "elab: FAIL"
exit "$status"
