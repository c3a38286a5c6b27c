#!/usr/bin/env bash
# Draws the mutant lines of dv/mutants/mutants.tsv (run once; the table
# records the result). Candidate lines: statements of the design files of
# rtl/ogv_top.f (not packages, interfaces, macro models or checkers) that
# assign or test a value. Two pools by file: datapath (arithmetic, encoders,
# residue generators and checkers, byte rotation) and control (everything
# else); 15 lines are drawn from each with shuf and a fixed random source.
#   bash dv/mutants/draw.sh SEED   prints "pool<TAB>file<TAB>line<TAB>text"
set -euo pipefail
cd "$(dirname "$0")/../.."
seed="${1:?seed}"
datapath='^rtl/(fpu_common/|fma/ogv_fma_(format|booth_enc|mul_pp|csa_tree|mul|align|lza|add|norm_amt|norm|res_mulop|res_path|lane_rnd|widen_cvt)\.sv|misc/ogv_misc_(cvt_slot|cvt|elem)\.sv|divsqrt/ogv_div_(step|prep|res_chk|lane)\.sv|common/ogv_(secded_enc|secded_dec|residue15|lzc)\.sv|lsu/ogv_lsu_rot\.sv)'
files="$(grep -v '^\s*//' rtl/ogv_top.f | grep -v '^-f' | grep '\.sv' || true)
$(grep -h '\.sv' $(grep '^-f' rtl/ogv_top.f | awk '{print $2}') | grep -v '^\s*//')"
files="$(echo "$files" | grep -v -E '^rtl/(pkg/|common/macro_models/)|_pkg\.sv$|_if\.sv$' | sort -u)"
pool() {
  for f in $1; do
    awk -v f="$f" '
      /^[[:space:]]*\/\// { next }
      /^[[:space:]]*(input|output|inout|logic|localparam|parameter|typedef|import|module|end|begin|else[[:space:]]*begin|\)|\.)/ { next }
      /g_chk|\$(error|fatal)/ { next }
      /(<=|[^=!<>]=[^=]|\?|if \(|case)/ { sub(/\r$/, ""); printf "%s\t%d\t%s\n", f, NR, $0 }
    ' "$f"
  done
}
dp_files="$(echo "$files" | grep -E "$datapath")"
ctl_files="$(echo "$files" | grep -v -E "$datapath")"
pool "$dp_files" | shuf -n 15 --random-source=<(yes "$seed") | sed 's/^/datapath\t/'
pool "$ctl_files" | shuf -n 15 --random-source=<(yes "$seed") | sed 's/^/control\t/'
