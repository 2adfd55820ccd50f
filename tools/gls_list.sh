#!/usr/bin/env bash
# =============================================================================
# gls_list.sh : testbench file list without the RTL
# =============================================================================
# The RTL list is replaced by its packages, and every list that reaches into
# the design's hierarchy is left out. A line of any other kind stops the run,
# because the netlist run must not silently lose or gain a file.
set -u
tb_list=$1
rtl_list=$2
status=0

[ -s "$tb_list" ] || { echo "gls: no testbench list $tb_list" >&2; exit 1; }
[ -s "$rtl_list" ] || { echo "gls: no RTL list $rtl_list" >&2; exit 1; }
grep -q "^-f $rtl_list\$" "$tb_list" || { echo "gls: $tb_list does not read $rtl_list" >&2; exit 1; }

packages=$(grep -E '^rtl/pkg/[A-Za-z0-9_]+\.sv$' "$rtl_list")
[ -n "$packages" ] || { echo "gls: no package in $rtl_list" >&2; exit 1; }

while IFS= read -r line || [ -n "$line" ]; do
  line=$(echo "$line" | sed 's/[[:space:]]*$//')
  case "$line" in
    ''|'#'*|'//'*)
      ;;
    "-f $rtl_list")
      echo "$packages"
      ;;
    '-f rtl/'*|'-f '*chk*.f|'-f '*sva*.f|'-f '*bind*.f)
      echo "gls: left out of the testbench: $line" >&2
      ;;
    '+incdir+dv/'*|'+define+'*)
      echo "$line"
      ;;
    dv/*chk*.sv|dv/*sva*.sv|dv/*bind*.sv|dv/cov/*)
      echo "gls: left out of the testbench: $line" >&2
      ;;
    dv/*.sv|dv/*.svh|dv/*.v)
      echo "$line"
      ;;
    *)
      echo "gls: unknown line in $tb_list: $line" >&2
      status=1
      ;;
  esac
done < "$tb_list"

exit $status
