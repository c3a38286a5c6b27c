#!/usr/bin/env bash
# Elaboration check: Yosys (read_slang) reads the whole design of each shipped
# configuration, flattens it and checks that there is no unintended latch, no
# combinational loop, no undriven and no multiply driven net. The one intended
# latch is the clock-gate cell's (ogv_clk_gate). Every flip-flop resets
# synchronously except those of the reset synchronizer (ogv_rst_sync), which
# asserts its output asynchronously; any other flip-flop with an asynchronous
# set, reset or load fails the check. The check also fails when the log cannot
# be read or a step did not run.
set -uo pipefail
cd "$(dirname "$0")/.."
command -v yosys > /dev/null || { echo "elab: missing tool yosys"; exit 1; }
mkdir -p build/elab
status=0
# flip-flops with an asynchronous set, reset or load (one selection), and the
# source of the reset synchronizer, whose flip-flops are the intended ones
async='t:$adff t:$adffe t:$aldff t:$aldffe t:$dffsr t:$dffsre %u %u %u %u %u'
rst_sync='a:src=*rtl/common/ogv_rst_sync.sv:*'
# latches (one selection), and the source of the clock-gate wrapper, whose
# latch is the intended one (flattening drops the instance names)
latch='t:$dlatch t:$adlatch t:$dlatchsr %u %u'
clk_gate='a:src=*rtl/common/ogv_clk_gate.sv:*'
# The two configurations are read side by side (one Yosys each); their
# reports are checked in order once both have finished. Each run's wall time
# goes to build/elab/time_<cfg>.txt and is printed with Yosys's own account
# of the time per pass (the log's "Time spent" line).
pids=()
for cfg in 0 1; do
  log="build/elab/elab_$cfg.log"
  rm -f "$log" build/elab/{check,stat,latch,latch_all,async,async_other,time}_"$cfg".txt
  (
    start=$SECONDS
    yosys -q -l "$log" -p "
      read_slang -f rtl/ogv_top.f --top ogv_top -G CONFIG=$cfg;
      hierarchy -check -top ogv_top;
      proc;
      flatten;
      opt_clean;
      tee -o build/elab/check_$cfg.txt check;
      tee -o build/elab/stat_$cfg.txt stat;
      tee -o build/elab/latch_all_$cfg.txt select -list $latch;
      tee -o build/elab/latch_$cfg.txt select -list $latch $clk_gate %d;
      tee -o build/elab/async_$cfg.txt select -list $async;
      tee -o build/elab/async_other_$cfg.txt select -list $async $rst_sync %d;
    " > /dev/null 2>&1
    rc=$?
    echo "$((SECONDS - start))" > "build/elab/time_$cfg.txt"
    exit "$rc"
  ) &
  pids+=("$!")
done
for cfg in 0 1; do
  log="build/elab/elab_$cfg.log"
  wait "${pids[$cfg]}"
  rc=$?
  echo "elab: CONFIG=$cfg yosys $(cat "build/elab/time_$cfg.txt" 2> /dev/null || echo '?') s"
  grep -m1 "^Time spent:" "$log" 2> /dev/null | sed "s/^/elab: CONFIG=$cfg /"
  if [ "$rc" -ne 0 ] || [ ! -s "build/elab/check_$cfg.txt" ]; then
    echo "elab: CONFIG=$cfg yosys failed (rc=$rc); see $log"; tail -20 "$log"; status=1; continue
  fi
  if ! grep -q "Found and reported 0 problems" "build/elab/check_$cfg.txt"; then
    echo "elab: CONFIG=$cfg check found problems:"
    grep -iE "warning|problem" "build/elab/check_$cfg.txt" | head -40
    status=1
  fi
  if [ ! -f "build/elab/latch_all_$cfg.txt" ] || [ ! -f "build/elab/latch_$cfg.txt" ]; then
    echo "elab: CONFIG=$cfg no latch list"; status=1
  fi
  latches=$(grep -v '^$' "build/elab/latch_$cfg.txt" 2> /dev/null || true)
  if [ -n "$latches" ]; then
    echo "elab: CONFIG=$cfg unintended latches:"; echo "$latches"; status=1
  fi
  nlatch=$(grep -c -v '^$' "build/elab/latch_all_$cfg.txt" 2> /dev/null || true)
  echo "elab: CONFIG=$cfg latch cells: ${nlatch:-0} (ogv_clk_gate allowed)"
  if [ ! -f "build/elab/async_$cfg.txt" ] || [ ! -f "build/elab/async_other_$cfg.txt" ]; then
    echo "elab: CONFIG=$cfg no asynchronous flip-flop list"; status=1
  fi
  asyncs=$(grep -v '^$' "build/elab/async_other_$cfg.txt" 2> /dev/null || true)
  if [ -n "$asyncs" ]; then
    echo "elab: CONFIG=$cfg asynchronous set/reset/load flip-flops outside ogv_rst_sync:"
    echo "$asyncs"; status=1
  fi
  nasync=$(grep -c -v '^$' "build/elab/async_$cfg.txt" 2> /dev/null || true)
  echo "elab: CONFIG=$cfg asynchronous flip-flop cells: ${nasync:-0} (ogv_rst_sync allowed)"
  cells=$(grep -m1 -E "^ *[0-9]+ +cells$" "build/elab/stat_$cfg.txt" | awk '{print $1}')
  [ -n "$cells" ] || { echo "elab: CONFIG=$cfg no cell count in report"; status=1; }
  echo "elab: CONFIG=$cfg cells=$cells"
done
[ "$status" -eq 0 ] && echo "elab: PASS" || echo "elab: FAIL"
exit "$status"
