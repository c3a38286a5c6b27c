#!/usr/bin/env bash
# Link check of an OpenSTA log (syn/sta_netlists.tcl, syn/feedthrough.tcl),
# run by syn/run_units.sh and syn/feedthrough.sh.
# Usage: sta_log_check.sh LOG
# Fails on any line that starts with "Error", on a link fault (OpenSTA's
# warning 198, a module or cell that no netlist or Liberty file defines, for
# which it makes a black box; warning 201, a port that the instantiated
# module or cell does not have), and on every other warning, except the three
# below, which come from reading the platform's Liberty files, not from the
# netlists, and which are matched by number and text:
# - 1111 "cell <FF library>/<cell> <pin> -> <pin> timing group combinational
#   not found in cell <SS library>/<cell>.": the fast-corner library of the
#   half adder and the XOR2/XNOR2 cells has an unconditional non-unate
#   A/B -> output group besides the positive- and negative-unate groups that
#   both corners' libraries have; OpenSTA maps each corner's arcs onto the
#   first library's (the slow corner's) and drops the one it lacks. The arcs
#   are timed at both corners through the unate groups.
# - 1212 "<Liberty file> line <n>, timing group from output port.": a group
#   related to an output pin (the half adder's CON -> SN), which OpenSTA
#   ignores; the pin's arcs from the inputs are there.
# - 1140 "<macro>.lib line 1, library <macro> already exists.": the macros'
#   Liberty files (one file for all corners) are read for each corner.
# A warning number not in this list fails and is printed as such; so does a
# listed number with another text.
# Prints every failing line (the first 20 of each kind), the number of
# known warnings per number, and exits 1 on a failure, 2 when LOG is missing.
set -uo pipefail
log="${1:?usage: sta_log_check.sh LOG}"
[ -s "$log" ] || { echo "sta_log_check: FAIL: no log $log"; exit 2; }
awk -v logf="$log" '
  function fail(kind, line) {
    n_fail[kind]++
    if (n_fail[kind] <= 20) print "sta_log_check: " kind ": " line
    failed = 1
  }
  /^Error/ { fail("error", $0); next }
  /^Warning/ {
    if (!match($0, /^Warning [0-9]+: /)) { fail("unparsed warning", $0); next }
    num = substr($0, 9, RLENGTH - 10)
    text = substr($0, RLENGTH + 1)
    if (num == 198) { fail("link fault (module or cell not found)", $0); next }
    if (num == 201) { fail("link fault (port not found)", $0); next }
    ok = 0
    if (num == 1111 && text ~ /^cell [^ ]+\/[^ ]+ [^ ]+ -> [^ ]+ timing group combinational not found in cell [^ ]+\/[^ ]+\.$/) {
      # the same cell in both libraries
      nw = split(text, w, " ")
      a = w[2]; sub(/^[^\/]*\//, "", a)
      b = w[nw]; sub(/^[^\/]*\//, "", b); sub(/\.$/, "", b)
      ok = (a == b)
    }
    if (num == 1212 && text ~ /^[^ ]+\.lib(\.gz)? line [0-9]+, timing group from output port\.$/) ok = 1
    if (num == 1140 && text ~ /^[^ ]+\.lib line [0-9]+, library [^ ]+ already exists\.$/) ok = 1
    if (ok) { known[num]++; next }
    fail("unknown warning " num, $0)
  }
  END {
    for (k in n_fail) if (n_fail[k] > 20) print "sta_log_check: " k ": " n_fail[k] - 20 " more"
    s = ""
    for (k in known) s = s " " k " (" known[k] ")"
    print "sta_log_check: " logf ": known Liberty warnings:" (s == "" ? " none" : s)
    if (failed) { print "sta_log_check: FAIL: " logf; exit 1 }
    print "sta_log_check: no link fault, no error, no unknown warning"
  }' "$log"
