#!/usr/bin/env bash
# Prints the design's source files as absolute paths, expanding nested -f
# lists. Usage: filelist.sh ROOT [syn]; with "syn" the macro simulation models
# are left out (synthesis reads the macros' Liberty and LEF views).
root="$1"; mode="${2:-sim}"
expand() {
  while read -r line; do
    line="${line%%#*}"; line="${line%%//*}"
    set -- $line
    [ $# -eq 0 ] && continue
    if [ "$1" = "-f" ]; then
      if [ "$mode" = "syn" ] && [[ "$2" == *macro_models* ]]; then continue; fi
      expand < "$root/$2"
    else
      echo "$root/$1"
    fi
  done
}
expand < "$root/rtl/ogv_top.f"
