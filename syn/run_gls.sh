#!/usr/bin/env bash
# Gate-level netlist test in Icarus (test plan, Gate-level netlist test).
# Usage: run_gls.sh [safety|edge] [--rtl]   (make gls: safety)
# Takes the netlist the flow wrote for ogv_top in build/syn/<config>-ogv_top/
# (results/.../1_2_yosys.v, from syn/run_synth.sh or syn/run_pnr.sh), the
# ASAP7 RVT standard-cell Verilog models of $FLOW_HOME/platforms/asap7 (read
# in place) and the macro models of rtl/common/macro_models.f, and runs
# dv/tests/gls/run.py: the X check after reset and one command sequence
# against the reference model. Fails when the netlist or a model file is
# missing, the compile fails, an output is unknown or a check mismatches.
# With --rtl the same test runs on the RTL instead of a netlist: Icarus does
# not read the RTL's SystemVerilog (assignment patterns of the package's
# structures), so Yosys reads rtl/ogv_top.f with the synthesis front end
# (read_slang, CONFIG 1), elaborates processes and memories without
# synthesis or optimization (bit-wise multiplexers written as gates, which
# write_verilog cannot print) and writes one flat Verilog model, the macro
# simulation models of the file list included, to build/gls/<config>-rtl/,
# which Icarus runs. A failed elaboration fails the run.
set -uo pipefail
cfg="safety"
rtl=0
for arg in "$@"; do
  case "$arg" in
    --rtl) rtl=1 ;;
    safety|edge) cfg="$arg" ;;
    *) echo "gls: FAIL: unknown argument $arg"; exit 1 ;;
  esac
done
root="$(cd "$(dirname "$0")/.." && pwd)"
PYTHON="${PYTHON:-python3}"
work="$root/build/syn/$cfg-ogv_top"
if [ "$cfg" != safety ]; then
  echo "gls: FAIL: the test is written for the safety-monitor configuration (CONFIG 1)"
  exit 1
fi
if [ "$rtl" -eq 1 ]; then
  command -v yosys > /dev/null || { echo "gls: FAIL: missing tool yosys"; exit 1; }
  out="$root/build/gls/$cfg-rtl"
  mkdir -p "$out"
  model="$out/ogv_top_rtl.v"
  rm -f "$model"
  echo "gls: elaborating the RTL of rtl/ogv_top.f (CONFIG 1) with Yosys (log $out/elab.log)"
  (cd "$root" && TMPDIR="${TMPDIR:-/tmp}" yosys -q -l "$out/elab.log" -p "
    read_slang -f rtl/ogv_top.f --top ogv_top -G CONFIG=1;
    hierarchy -check -top ogv_top;
    proc;
    bwmuxmap;
    opt_clean;
    chformal -remove;
    write_verilog -noattr $model") > /dev/null 2>&1
  if [ ! -s "$model" ]; then
    echo "gls: FAIL: Yosys wrote no RTL model; see $out/elab.log"
    exit 1
  fi
  echo "gls: RTL model $model"
  exec "$PYTHON" "$root/dv/tests/gls/run.py" --netlist "$model" --rtl --build "$out"
fi
: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts/flow}"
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
