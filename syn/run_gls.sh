#!/usr/bin/env bash
# Gate-level netlist test in Icarus (test plan, Gate-level netlist test).
# Usage: run_gls.sh [safety|edge]   (make gls: safety)
# Takes the netlist the flow wrote for ogv_top in build/syn/<config>-ogv_top/
# (results/.../1_2_yosys.v, from syn/run_synth.sh or syn/run_pnr.sh), the
# ASAP7 RVT standard-cell Verilog models of $FLOW_HOME/platforms/asap7 (read
# in place) and the macro models of rtl/common/macro_models.f, and runs
# dv/tests/gls/run.py: the X check after reset and one command sequence
# against the reference model. Fails when the netlist or a model file is
# missing, the compile fails, an output is unknown or a check mismatches.
set -uo pipefail
cfg="${1:-safety}"
root="$(cd "$(dirname "$0")/.." && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
PYTHON="${PYTHON:-python3}"
work="$root/build/syn/$cfg-ogv_top"
if [ "$cfg" != safety ]; then
  echo "gls: FAIL: the test is written for the safety-monitor configuration (CONFIG 1)"
  exit 1
fi
netlist="$(find "$work/results" -name '1_2_yosys.v' 2> /dev/null | head -1)"
if [ -z "$netlist" ]; then
  echo "gls: FAIL: no synthesized netlist of ogv_top in $work/results"
  echo "gls: run 'bash syn/run_synth.sh $cfg' or 'make pnr' first"
  exit 1
fi
cell_dir="$FLOW_HOME/platforms/asap7/verilog/stdcell"
cells=""
for group in AO INVBUF OA SEQ SIMPLE; do
  f="$(find "$cell_dir" -maxdepth 1 -name "asap7sc7p5t_${group}_RVT_*.v" 2> /dev/null | head -1)"
  if [ -z "$f" ]; then
    echo "gls: FAIL: no ASAP7 $group RVT cell model in $cell_dir"
    exit 1
  fi
  cells="$cells${cells:+,}$f"
done
echo "gls: netlist $netlist ($(grep -c '_ASAP7_75t_R ' "$netlist") standard-cell instances)"
exec "$PYTHON" "$root/dv/tests/gls/run.py" --netlist "$netlist" --cells "$cells" \
  --build "$root/build/gls/$cfg"
