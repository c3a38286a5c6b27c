#!/usr/bin/env bash
# Gate-level netlist test in Icarus (test plan, Gate-level netlist test).
# Usage: run_gls.sh [safety|edge] [--flat|--rtl]   (make gls: safety)
# By default the test runs on the netlists of the unit-by-unit synthesis
# (syn/run_units.sh, in build/syn/<config>-units/), the ones syn/run_pnr.sh
# lays out: the glue's netlist (module ogv_top) linked with every unit
# module's netlist listed in split/modules.txt (results/.../1_2_yosys.v of
# each module's folder), as syn/sta_netlists.tcl links them for timing. A
# module whose synthesis did not end well (its status file) or whose netlist
# is missing fails the run; nothing is synthesized here. With --flat it runs
# on the flat netlist of ogv_top in build/syn/<config>-ogv_top/ (from
# syn/run_synth.sh safety), which no layout uses.
# The netlists are compiled with the ASAP7 RVT standard-cell Verilog models
# of $FLOW_HOME/platforms/asap7 (read in place) and the macro models of
# rtl/common/macro_models.f, and dv/tests/gls/run.py runs the X check after
# reset and the command sequences against the reference model, in
# build/gls/<config>/ (build/gls/<config>-flat/ with --flat). The SHA-256 of
# every netlist file simulated is written to netlists.sha256 there and the
# verdict (PASS or FAIL) to result, for syn/run_pnr.sh to compare with the
# netlists it lays out. Fails when a netlist or a model file is missing, the
# compile fails, an output is unknown or a check mismatches.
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
flat=0
for arg in "$@"; do
  case "$arg" in
    --rtl) rtl=1 ;;
    --flat) flat=1 ;;
    safety|edge) cfg="$arg" ;;
    *) echo "gls: FAIL: unknown argument $arg"; exit 1 ;;
  esac
done
if [ "$rtl" -eq 1 ] && [ "$flat" -eq 1 ]; then
  echo "gls: FAIL: --rtl and --flat exclude each other"; exit 1
fi
root="$(cd "$(dirname "$0")/.." && pwd)"
PYTHON="${PYTHON:-python3}"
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
results() { echo "$1/results/asap7/ogv_${cfg}_$2/base/1_2_yosys.v"; }
netlists=()
if [ "$flat" -eq 1 ]; then
  out="$root/build/gls/$cfg-flat"
  work="$root/build/syn/$cfg-ogv_top"
  netlist="$(results "$work" ogv_top)"
  if [ ! -s "$netlist" ]; then
    echo "gls: FAIL: no flat netlist of ogv_top ($netlist)"
    echo "gls: run 'bash syn/run_synth.sh $cfg' first"
    exit 1
  fi
  netlists=("$netlist")
else
  out="$root/build/gls/$cfg"
  work="$root/build/syn/$cfg-units"
  list="$work/split/modules.txt"
  if [ ! -s "$list" ]; then
    echo "gls: FAIL: no unit list $list"
    echo "gls: run 'bash syn/run_units.sh $cfg netlists' (or make pnr) first"
    exit 1
  fi
  for m in ogv_top $(awk '{print $1}' "$list"); do
    st="$(cat "$work/$m/status" 2> /dev/null)"
    netlist="$(results "$work/$m" "$m")"
    if [ "$st" != ok ] || [ ! -s "$netlist" ]; then
      echo "gls: FAIL: $m: no finished synthesis (status ${st:-none}, netlist $netlist)"
      echo "gls: run 'bash syn/run_units.sh $cfg netlists' (or make pnr) first"
      exit 1
    fi
    # a netlist older than its split file is from another design
    src="$work/split/$m.v"
    [ "$m" = ogv_top ] && src="$work/split/glue.v"
    if [ "$src" -nt "$netlist" ]; then
      echo "gls: FAIL: $m: the netlist is older than $src"
      echo "gls: run 'bash syn/run_units.sh $cfg netlists' (or make pnr) first"
      exit 1
    fi
    netlists+=("$netlist")
  done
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
mkdir -p "$out"
rm -f "$out/result"
sha256sum "${netlists[@]}" > "$out/netlists.sha256"
total=0
for n in "${netlists[@]}"; do
  c="$(grep -c '_ASAP7_75t_R ' "$n")"
  total=$((total + c))
  echo "gls: netlist $n ($c standard-cell instances)"
done
echo "gls: ${#netlists[@]} netlist files, $total standard-cell instances (a unit module" \
  "instantiated twice counts once)"
"$PYTHON" "$root/dv/tests/gls/run.py" --netlist "${netlists[@]}" --cells "$cells" \
  --build "$out"
rc=$?
[ "$rc" -eq 0 ] && echo PASS > "$out/result" || echo FAIL > "$out/result"
exit "$rc"
